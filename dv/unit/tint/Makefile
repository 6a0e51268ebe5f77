ROOT    := $(abspath ../../..)
BUILD   := $(ROOT)/build/unit_tint
RTL     := $(ROOT)/rtl
PYTHON  ?= python3
SEEDS   ?= 1 2 3 4
JOBS    ?= 24

MACROS  := $(addprefix $(ROOT)/dv/macros/,$(filter %.v,$(shell cat $(ROOT)/dv/macros/macros.f)))
SOURCES := $(RTL)/ckd_pkg.sv $(RTL)/ckd_lzc.sv $(RTL)/ckd_ram_sp.sv $(RTL)/ckd_cmul.sv \
           $(RTL)/ckd_cordic.sv $(RTL)/ckd_tint_cfo.sv $(RTL)/ckd_tint.sv
BENCH   := tb_ckd_tint.sv
BINARY  := $(BUILD)/obj_dir/Vtb_ckd_tint

.PHONY: test lint clean

test: $(BINARY)
	@for seed in $(SEEDS); do \
	  echo "seed $$seed"; \
	  $(PYTHON) tint_ref.py gen --seed $$seed --jobs $(JOBS) \
	    --stim $(BUILD)/stim_$$seed.txt --expect $(BUILD)/expect_$$seed.txt || exit 1; \
	  rm -f $(BUILD)/got_$$seed.txt; \
	  $(BINARY) +stim=$(BUILD)/stim_$$seed.txt +out=$(BUILD)/got_$$seed.txt \
	    +verilator+seed+$$seed +verilator+rand+reset+2 > $(BUILD)/sim_$$seed.log 2>&1; status=$$?; \
	  tail -n 2 $(BUILD)/sim_$$seed.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(BUILD)/sim_$$seed.log; then \
	    echo "ckd_tint bench failed with seed $$seed, see $(BUILD)/sim_$$seed.log"; exit 1; \
	  fi; \
	  $(PYTHON) tint_ref.py check --expect $(BUILD)/expect_$$seed.txt \
	    --got $(BUILD)/got_$$seed.txt || exit 1; \
	done

$(BINARY): $(SOURCES) $(BENCH) | $(BUILD)
	verilator --binary --timing --assert -j 2 --x-assign unique --x-initial unique \
	  -Wno-fatal --top-module tb_ckd_tint --Mdir $(BUILD)/obj_dir \
	  $(SOURCES) $(MACROS) $(BENCH) > $(BUILD)/build.log 2>&1 || (cat $(BUILD)/build.log; exit 1)

lint:
	verilator --lint-only -Wall -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET --top-module ckd_tint \
	  $(SOURCES) $(MACROS)
	slang --top ckd_tint -Weverything $(SOURCES) $(MACROS)
	# a one-PRB build, which keeps a spare CFO word
	verilator --lint-only -Wall -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-SYNCASYNCNET \
	  --top-module tint_one_prb $(SOURCES) $(MACROS) tint_one_prb.sv
	slang --top tint_one_prb -Weverything $(SOURCES) $(MACROS) tint_one_prb.sv

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
