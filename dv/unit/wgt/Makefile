ROOT    := $(abspath ../../..)
BUILD   ?= $(ROOT)/build/unit_wgt
RTL     ?= $(ROOT)/rtl
PYTHON  ?= python3
SEEDS   ?= 1 2 3
JOBS    ?= 8

SOURCES := $(RTL)/ckd_pkg.sv $(RTL)/ckd_wgt_pkg.sv $(RTL)/ckd_lzc.sv \
           $(RTL)/ckd_recip.sv $(RTL)/ckd_fifo.sv $(RTL)/ckd_ram_1r1w.sv $(RTL)/ckd_wgt_mul.sv \
           $(RTL)/ckd_wgt_cmul_wide.sv $(RTL)/ckd_wgt_shift.sv $(RTL)/ckd_wgt_ctrl.sv \
           $(RTL)/ckd_wgt_seq.sv $(RTL)/ckd_wgt_build.sv $(RTL)/ckd_wgt_ldl_pkg.sv \
           $(RTL)/ckd_wgt_ldl.sv $(RTL)/ckd_wgt_subst.sv \
           $(RTL)/ckd_wgt_mean.sv $(RTL)/ckd_wgt_out.sv $(RTL)/ckd_wgt.sv
MACROS  := $(ROOT)/dv/macros/fakeregfile_64x64.v
BENCH   := tb_ckd_wgt.sv
BINARY  := $(BUILD)/obj_dir/Vtb_ckd_wgt

.PHONY: test lint elab clean

# a run is seed:layers of the first job:initial state (2 random, 1 all ones). The last two runs
# start with a one-layer job, from all ones and from random state, so three layer lanes are
# unwritten at the first solve. From random state their operand registers differ from their
# accumulators, so a load of a disabled lane changes them.
RUNS    ?= $(foreach seed,$(SEEDS),$(seed):4:2) 4:1:1 5:1:2

test: $(BINARY)
	@for run in $(RUNS); do \
	  seed=$${run%%:*}; rest=$${run#*:}; layers=$${rest%%:*}; state=$${rest#*:}; \
	  name=$$seed; [ "$$layers:$$state" = "4:2" ] || name=$$seed.$$layers.$$state; \
	  echo "seed $$seed, first job with $$layers layers, initial state $$state"; \
	  $(PYTHON) wgt_ref.py gen --seed $$seed --jobs $(JOBS) --first-layers $$layers \
	    --stim $(BUILD)/stim_$$name.txt --expect $(BUILD)/expect_$$name.txt || exit 1; \
	  rm -f $(BUILD)/got_$$name.txt; \
	  $(BINARY) +stim=$(BUILD)/stim_$$name.txt +out=$(BUILD)/got_$$name.txt \
	    +verilator+seed+$$seed +verilator+rand+reset+$$state > $(BUILD)/sim_$$name.log 2>&1; \
	  status=$$?; \
	  grep '^tb:' $(BUILD)/sim_$$name.log; tail -n 1 $(BUILD)/sim_$$name.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(BUILD)/sim_$$name.log; then \
	    echo "ckd_wgt bench failed in run $$run, see $(BUILD)/sim_$$name.log"; exit 1; \
	  fi; \
	  $(PYTHON) wgt_ref.py check --seed $$seed --jobs $(JOBS) --first-layers $$layers \
	    --expect $(BUILD)/expect_$$name.txt --got $(BUILD)/got_$$name.txt || exit 1; \
	done

$(BINARY): $(SOURCES) $(MACROS) $(BENCH) | $(BUILD)
	verilator --binary --timing --assert -j 2 --x-assign unique --x-initial unique -O3 \
	  -CFLAGS -O1 \
	  -Wno-fatal --top-module tb_ckd_wgt --Mdir $(BUILD)/obj_dir \
	  $(SOURCES) $(MACROS) $(BENCH) > $(BUILD)/build.log 2>&1 || (cat $(BUILD)/build.log; exit 1)

# waivers: the shared package holds constants of every unit (UNUSEDPARAM), and
# the assertions sample the asynchronous reset (SYNCASYNCNET). The LDL op table
# must match its generator.
lint:
	verilator --lint-only -Wall -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET --top-module ckd_wgt $(SOURCES) $(MACROS)
	slang --top ckd_wgt -Weverything $(SOURCES) $(MACROS)
	python3 $(RTL)/gen/ckd_wgt_ldl_gen.py --check

# no latch, no combinational loop, no undriven or multiply driven net
ELAB    := read_slang -D SYNTHESIS -f $(BUILD)/elab.f --top ckd_wgt; hierarchy -check -top ckd_wgt;
ELAB    += proc; flatten; opt_clean; check -assert;
ELAB    += select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr

elab: | $(BUILD)
	printf '%s\n' $(SOURCES) $(MACROS) > $(BUILD)/elab.f
	yosys -q -l $(BUILD)/elab.log -p '$(ELAB)'

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
