ROOT    := $(abspath ../../..)
BUILD   := $(ROOT)/build/unit_tdec
RTL     := $(ROOT)/rtl
PYTHON  ?= python3
SEEDS   ?= 1 2

SOURCES := $(RTL)/ckd_pkg.sv $(RTL)/ckd_tdec_twiddle_pkg.sv $(RTL)/ckd_tdec_pkg.sv \
           $(RTL)/ckd_ram_sp.sv $(RTL)/ckd_ram_1r1w.sv $(RTL)/ckd_fifo.sv $(RTL)/ckd_skid.sv \
           $(addprefix $(ROOT)/dv/macros/,$(shell cat $(ROOT)/dv/macros/macros.f)) \
           $(RTL)/ckd_tdec_bfly.sv \
           $(RTL)/ckd_tdec_twiddle.sv $(RTL)/ckd_tdec_stage.sv $(RTL)/ckd_tdec_point.sv \
           $(RTL)/ckd_tdec_plan.sv $(RTL)/ckd_tdec_reorder.sv $(RTL)/ckd_tdec.sv
BENCH   := tb_ckd_tdec.sv
BINARY  := $(BUILD)/obj_dir/Vtb_ckd_tdec

.PHONY: test lint clean

test: $(BINARY)
	$(PYTHON) $(RTL)/gen/ckd_tdec_twiddle_gen.py --check
	@for seed in $(SEEDS); do \
	  echo "seed $$seed"; \
	  $(PYTHON) tdec_ref.py gen --seed $$seed \
	    --stim $(BUILD)/stim_$$seed.txt --expect $(BUILD)/expect_$$seed.txt || exit 1; \
	  rm -f $(BUILD)/got_$$seed.txt; \
	  $(BINARY) +stim=$(BUILD)/stim_$$seed.txt +out=$(BUILD)/got_$$seed.txt \
	    +verilator+seed+$$seed +verilator+rand+reset+2 > $(BUILD)/sim_$$seed.log 2>&1; status=$$?; \
	  tail -n 2 $(BUILD)/sim_$$seed.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(BUILD)/sim_$$seed.log; then \
	    echo "ckd_tdec bench failed with seed $$seed, see $(BUILD)/sim_$$seed.log"; exit 1; \
	  fi; \
	  $(PYTHON) tdec_ref.py check --stim $(BUILD)/stim_$$seed.txt \
	    --expect $(BUILD)/expect_$$seed.txt --got $(BUILD)/got_$$seed.txt || exit 1; \
	done

$(BINARY): $(SOURCES) $(BENCH) | $(BUILD)
	verilator --binary --timing --assert -j 2 --x-assign unique --x-initial unique -CFLAGS -O1 \
	  -Wno-fatal --top-module tb_ckd_tdec --Mdir $(BUILD)/obj_dir \
	  $(SOURCES) $(BENCH) > $(BUILD)/build.log 2>&1 || (cat $(BUILD)/build.log; exit 1)

# waivers: SYNCASYNCNET because disable iff names the asynchronous reset;
# UNUSEDPARAM because the package holds constants that only other units use
lint:
	verilator --lint-only -Wall -Wno-SYNCASYNCNET -Wno-UNUSEDPARAM --top-module ckd_tdec $(SOURCES)
	slang --top ckd_tdec -Weverything $(SOURCES)

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
