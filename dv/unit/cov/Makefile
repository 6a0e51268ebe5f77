ROOT    := $(abspath ../../..)
BUILD   := $(ROOT)/build/unit_cov
RTL     := $(ROOT)/rtl
PYTHON  ?= python3
SEEDS   ?= 1 2 3 4
JOBS    ?= 24

MACROS  := $(addprefix $(ROOT)/dv/macros/,$(filter %.v,$(shell cat $(ROOT)/dv/macros/macros.f)))
SOURCES := $(RTL)/ckd_pkg.sv $(RTL)/ckd_lzc.sv $(RTL)/ckd_ram_sp.sv \
           $(RTL)/ckd_recip.sv $(RTL)/ckd_cov_resid.sv $(RTL)/ckd_cov_norm.sv $(RTL)/ckd_cov.sv
BENCH   := tb_ckd_cov.sv
BINARY  := $(BUILD)/obj_dir/Vtb_ckd_cov
# a one-PRB build, where the group index and the covariance RAM are at their smallest
SMALL   := $(BUILD)/obj_small/Vtb_ckd_cov
SMALL_SEEDS ?= 1 2

.PHONY: test lint clean

test: $(BINARY) $(SMALL)
	@for seed in $(SEEDS); do \
	  echo "seed $$seed"; \
	  $(PYTHON) cov_ref.py gen --seed $$seed --jobs $(JOBS) \
	    --stim $(BUILD)/stim_$$seed.txt --expect $(BUILD)/expect_$$seed.txt || exit 1; \
	  rm -f $(BUILD)/got_$$seed.txt; \
	  $(BINARY) +stim=$(BUILD)/stim_$$seed.txt +out=$(BUILD)/got_$$seed.txt \
	    +verilator+seed+$$seed +verilator+rand+reset+2 > $(BUILD)/sim_$$seed.log 2>&1; status=$$?; \
	  tail -n 2 $(BUILD)/sim_$$seed.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(BUILD)/sim_$$seed.log; then \
	    echo "ckd_cov bench failed with seed $$seed, see $(BUILD)/sim_$$seed.log"; exit 1; \
	  fi; \
	  $(PYTHON) cov_ref.py check --expect $(BUILD)/expect_$$seed.txt \
	    --got $(BUILD)/got_$$seed.txt || exit 1; \
	done
	@for seed in $(SMALL_SEEDS); do \
	  echo "one-PRB build, seed $$seed"; \
	  $(PYTHON) cov_ref.py gen --seed $$seed --jobs $(JOBS) --max-prbs 1 \
	    --stim $(BUILD)/small_stim_$$seed.txt --expect $(BUILD)/small_expect_$$seed.txt || exit 1; \
	  rm -f $(BUILD)/small_got_$$seed.txt; \
	  $(SMALL) +stim=$(BUILD)/small_stim_$$seed.txt +out=$(BUILD)/small_got_$$seed.txt \
	    +verilator+seed+$$seed +verilator+rand+reset+2 > $(BUILD)/small_sim_$$seed.log 2>&1; status=$$?; \
	  tail -n 2 $(BUILD)/small_sim_$$seed.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(BUILD)/small_sim_$$seed.log; then \
	    echo "ckd_cov one-PRB bench failed with seed $$seed, see $(BUILD)/small_sim_$$seed.log"; exit 1; \
	  fi; \
	  $(PYTHON) cov_ref.py check --expect $(BUILD)/small_expect_$$seed.txt \
	    --got $(BUILD)/small_got_$$seed.txt || exit 1; \
	done

$(BINARY): $(SOURCES) $(BENCH) | $(BUILD)
	verilator --binary --timing --assert -j 2 --x-assign unique --x-initial unique \
	  -Wno-fatal --top-module tb_ckd_cov --Mdir $(BUILD)/obj_dir \
	  $(SOURCES) $(MACROS) $(BENCH) > $(BUILD)/build.log 2>&1 || (cat $(BUILD)/build.log; exit 1)

$(SMALL): $(SOURCES) $(BENCH) | $(BUILD)
	verilator --binary --timing --assert -j 2 --x-assign unique --x-initial unique \
	  -Wno-fatal --top-module tb_ckd_cov -GMaxPrbs=1 --Mdir $(BUILD)/obj_small \
	  $(SOURCES) $(MACROS) $(BENCH) > $(BUILD)/build_small.log 2>&1 || (cat $(BUILD)/build_small.log; exit 1)

lint:
	verilator --lint-only -Wall -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET --top-module ckd_cov \
	  $(SOURCES) $(MACROS)
	slang --top ckd_cov -Weverything $(SOURCES) $(MACROS)

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
