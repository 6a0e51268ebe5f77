ROOT    := $(abspath ../../..)
BUILD   := $(ROOT)/build/unit_eq
RTL     := $(ROOT)/rtl
PYTHON  ?= python3
SEEDS   ?= 1 2 3
JOBS    ?= 8

SOURCES := $(RTL)/ckd_pkg.sv $(RTL)/ckd_sincos.sv $(RTL)/ckd_skid.sv \
           $(RTL)/ckd_ram_sp.sv $(addprefix $(ROOT)/dv/macros/,$(shell cat $(ROOT)/dv/macros/macros.f)) \
           $(RTL)/ckd_lzc.sv $(RTL)/ckd_cordic.sv $(RTL)/ckd_eq_layer.sv $(RTL)/ckd_eq_cpe.sv \
           $(RTL)/ckd_eq_meta.sv $(RTL)/ckd_eq.sv
BENCH   := tb_ckd_eq.sv
BINARY  := $(BUILD)/obj_dir/Vtb_ckd_eq

.PHONY: test lint clean

test: $(BINARY)
	@for seed in $(SEEDS); do \
	  echo "seed $$seed"; \
	  $(PYTHON) eq_ref.py gen --seed $$seed --jobs $(JOBS) \
	    --stim $(BUILD)/stim_$$seed.txt --expect $(BUILD)/expect_$$seed.txt || exit 1; \
	  rm -f $(BUILD)/got_$$seed.txt; \
	  $(BINARY) +stim=$(BUILD)/stim_$$seed.txt +out=$(BUILD)/got_$$seed.txt \
	    +verilator+seed+$$seed +verilator+rand+reset+2 > $(BUILD)/sim_$$seed.log 2>&1; status=$$?; \
	  tail -n 2 $(BUILD)/sim_$$seed.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(BUILD)/sim_$$seed.log; then \
	    echo "ckd_eq bench failed with seed $$seed, see $(BUILD)/sim_$$seed.log"; exit 1; \
	  fi; \
	  $(PYTHON) eq_ref.py check --expect $(BUILD)/expect_$$seed.txt \
	    --got $(BUILD)/got_$$seed.txt || exit 1; \
	done

$(BINARY): $(SOURCES) $(BENCH) | $(BUILD)
	verilator --binary --timing --assert -j 2 --x-assign unique --x-initial unique \
	  -Wno-fatal --top-module tb_ckd_eq --Mdir $(BUILD)/obj_dir \
	  $(SOURCES) $(BENCH) > $(BUILD)/build.log 2>&1 || (cat $(BUILD)/build.log; exit 1)

# waivers: SYNCASYNCNET because disable iff names the asynchronous reset;
# UNUSEDPARAM because the package holds constants that only other units use
lint:
	verilator --lint-only -Wall -Wno-SYNCASYNCNET -Wno-UNUSEDPARAM --top-module ckd_eq $(SOURCES)
	slang --top ckd_eq -Weverything $(SOURCES)

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
