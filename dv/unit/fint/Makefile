ROOT    := $(abspath ../../..)
BUILD   := $(ROOT)/build/unit_fint
RTL     := $(ROOT)/rtl
MACROS  := $(ROOT)/dv/macros
PYTHON  ?= python3
SEEDS   ?= 1 2 3
FINT_JOBS ?= 16

SOURCES := $(RTL)/ckd_pkg.sv $(RTL)/ckd_sincos.sv \
           $(RTL)/ckd_lzc.sv $(RTL)/ckd_cordic.sv $(RTL)/ckd_ram_1r1w.sv $(RTL)/ckd_fifo.sv \
           $(RTL)/ckd_fint_slope.sv $(RTL)/ckd_fint_resid.sv $(RTL)/ckd_fint_rotate.sv $(RTL)/ckd_fint_ramp.sv \
           $(RTL)/ckd_fint_filter.sv $(RTL)/ckd_fint.sv
MODELS  := $(MACROS)/fakeregfile_32x46.v $(MACROS)/fakeregfile_64x64.v \
           $(MACROS)/fakeregfile_128x64.v
BENCH   := tb_ckd_fint.sv
BINARY  := $(BUILD)/obj_dir/Vtb_ckd_fint

.PHONY: test lint clean

test: $(BINARY)
	@for seed in $(SEEDS); do \
	  echo "seed $$seed"; \
	  $(PYTHON) fint_ref.py gen --seed $$seed --jobs $(FINT_JOBS) \
	    --stim $(BUILD)/stim_$$seed.txt --expect $(BUILD)/expect_$$seed.txt || exit 1; \
	  rm -f $(BUILD)/got_$$seed.txt; \
	  $(BINARY) +stim=$(BUILD)/stim_$$seed.txt +out=$(BUILD)/got_$$seed.txt \
	    +verilator+seed+$$seed +verilator+rand+reset+2 > $(BUILD)/sim_$$seed.log 2>&1; status=$$?; \
	  tail -n 2 $(BUILD)/sim_$$seed.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(BUILD)/sim_$$seed.log; then \
	    echo "ckd_fint bench failed with seed $$seed, see $(BUILD)/sim_$$seed.log"; exit 1; \
	  fi; \
	  $(PYTHON) fint_ref.py check --stim $(BUILD)/stim_$$seed.txt \
	    --expect $(BUILD)/expect_$$seed.txt --got $(BUILD)/got_$$seed.txt || exit 1; \
	done

$(BINARY): $(SOURCES) $(MODELS) $(BENCH) | $(BUILD)
	verilator --binary --timing --assert -j 2 --x-assign unique --x-initial unique \
	  -Wno-fatal --top-module tb_ckd_fint --Mdir $(BUILD)/obj_dir \
	  $(SOURCES) $(MODELS) $(BENCH) > $(BUILD)/build.log 2>&1 || (cat $(BUILD)/build.log; exit 1)

lint:
	verilator --lint-only -Wall -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET --top-module ckd_fint \
	  $(SOURCES) $(MODELS)
	slang --top ckd_fint -Weverything $(SOURCES) $(MODELS)

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
