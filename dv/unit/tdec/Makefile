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
# a build for at most 5 prbs leaves out stage slots 2 to 4, which samples pass through
REDUCED_PRBS   ?= 5
REDUCED_BINARY := $(BUILD)/obj_reduced/Vtb_ckd_tdec

.PHONY: test lint clean

# run one bench binary on one seed: binary, seed, name of the run, options of tdec_ref.py
define run_bench
	@echo "$(3) seed $(2)"
	@$(PYTHON) tdec_ref.py gen --seed $(2) $(4) \
	  --stim $(BUILD)/stim_$(3)_$(2).txt --expect $(BUILD)/expect_$(3)_$(2).txt
	@rm -f $(BUILD)/got_$(3)_$(2).txt
	@$(1) +stim=$(BUILD)/stim_$(3)_$(2).txt +out=$(BUILD)/got_$(3)_$(2).txt \
	  +verilator+seed+$(2) +verilator+rand+reset+2 > $(BUILD)/sim_$(3)_$(2).log 2>&1; status=$$?; \
	tail -n 2 $(BUILD)/sim_$(3)_$(2).log; \
	if [ $$status -ne 0 ] || ! grep -q '^PASS' $(BUILD)/sim_$(3)_$(2).log; then \
	  echo "ckd_tdec bench failed with seed $(2), see $(BUILD)/sim_$(3)_$(2).log"; exit 1; \
	fi
	@$(PYTHON) tdec_ref.py check $(4) --stim $(BUILD)/stim_$(3)_$(2).txt \
	  --expect $(BUILD)/expect_$(3)_$(2).txt --got $(BUILD)/got_$(3)_$(2).txt

endef

test: $(BINARY) $(REDUCED_BINARY)
	$(PYTHON) $(RTL)/gen/ckd_tdec_twiddle_gen.py --check
	$(foreach seed,$(SEEDS),$(call run_bench,$(BINARY),$(seed),default,))
	$(call run_bench,$(REDUCED_BINARY),1,reduced,--max-prbs $(REDUCED_PRBS))

verilate = verilator --binary --timing --assert -j 2 --x-assign unique --x-initial unique \
  -CFLAGS -O1 -Wno-fatal --top-module tb_ckd_tdec

$(BINARY): $(SOURCES) $(BENCH) | $(BUILD)
	$(verilate) --Mdir $(BUILD)/obj_dir $(SOURCES) $(BENCH) > $(BUILD)/build.log 2>&1 || \
	  (cat $(BUILD)/build.log; exit 1)

$(REDUCED_BINARY): $(SOURCES) $(BENCH) | $(BUILD)
	$(verilate) -GMaxPrbs=$(REDUCED_PRBS) --Mdir $(BUILD)/obj_reduced $(SOURCES) $(BENCH) \
	  > $(BUILD)/build_reduced.log 2>&1 || (cat $(BUILD)/build_reduced.log; exit 1)

# waivers: SYNCASYNCNET because disable iff names the asynchronous reset;
# UNUSEDPARAM because the package holds constants that only other units use
lint:
	verilator --lint-only -Wall -Wno-SYNCASYNCNET -Wno-UNUSEDPARAM --top-module ckd_tdec $(SOURCES)
	slang --top ckd_tdec -Weverything $(SOURCES)
	slang --top ckd_tdec -Weverything -G "Cfg=ckd_layout_pkg::CfgLayoutTdec" $(SOURCES) \
	  $(ROOT)/syn/ckd_layout_pkg.sv

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
