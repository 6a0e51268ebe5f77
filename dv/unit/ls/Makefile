ROOT    := $(abspath ../../..)
BUILD   := $(ROOT)/build/unit_ls
RTL     := $(ROOT)/rtl
PYTHON  ?= python3
SEEDS   ?= 1 2 3
JOBS    ?= 24

SOURCES := $(RTL)/ckd_pkg.sv $(RTL)/ckd_cmul.sv $(RTL)/ckd_sincos.sv $(RTL)/ckd_skid.sv \
           $(RTL)/ckd_ram_1r1w.sv $(RTL)/ckd_ls_despread.sv $(RTL)/ckd_ls_rotate.sv \
           $(RTL)/ckd_ls.sv
BENCH   := tb_ckd_ls.sv
BINARY  := $(BUILD)/obj_dir/Vtb_ckd_ls

.PHONY: test lint clean

test: $(BINARY)
	@for seed in $(SEEDS); do \
	  echo "seed $$seed"; \
	  $(PYTHON) ls_ref.py gen --seed $$seed --jobs $(JOBS) \
	    --stim $(BUILD)/stim_$$seed.txt --expect $(BUILD)/expect_$$seed.txt || exit 1; \
	  rm -f $(BUILD)/got_$$seed.txt; \
	  $(BINARY) +stim=$(BUILD)/stim_$$seed.txt +out=$(BUILD)/got_$$seed.txt \
	    +verilator+seed+$$seed +verilator+rand+reset+2 > $(BUILD)/sim_$$seed.log 2>&1; status=$$?; \
	  tail -n 2 $(BUILD)/sim_$$seed.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(BUILD)/sim_$$seed.log; then \
	    echo "ckd_ls bench failed with seed $$seed, see $(BUILD)/sim_$$seed.log"; exit 1; \
	  fi; \
	  $(PYTHON) ls_ref.py check --stim $(BUILD)/stim_$$seed.txt \
	    --expect $(BUILD)/expect_$$seed.txt --got $(BUILD)/got_$$seed.txt || exit 1; \
	done

$(BINARY): $(SOURCES) $(BENCH) | $(BUILD)
	verilator --binary --timing --assert -j 2 --x-assign unique --x-initial unique \
	  -Wno-fatal --top-module tb_ckd_ls --Mdir $(BUILD)/obj_dir \
	  $(SOURCES) $(BENCH) > $(BUILD)/build.log 2>&1 || (cat $(BUILD)/build.log; exit 1)

lint:
	verilator --lint-only -Wall -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET --top-module ckd_ls $(SOURCES)
	slang --top ckd_ls -Weverything $(SOURCES)

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
