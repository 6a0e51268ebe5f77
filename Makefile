BUILD   ?= build
export PYTHON := $(abspath build/pyenv)/bin/python
TOP     := ckd_top
TOP_F   := rtl/ckd_top.f
export FLOW_HOME ?= /opt/orfs/flow

UNIT_DIRS := $(sort $(patsubst %/Makefile,%,$(wildcard dv/unit/*/Makefile)))

.PHONY: all lint elab test unit-test formal formal-ci formal-sim mutants clean

all: lint elab test

include dv/model/Makefile.inc
include dv/tb/Makefile.inc
include syn/Makefile.inc
include syn/pnr.mk
include dv/gate/Makefile.inc

# Verilator waivers with their reasons are in dv/lint/verilator.vlt, except
# SYNCASYNCNET, waived because assertions name the asynchronous reset in
# disable iff, which Verilator reports as a reset net used as data.
#
# slang waivers:
#   unused-def: the macro models cover every platform macro, a build uses some
#   sign-conversion, arith-op-mismatch, bitwise-op-mismatch, sign-compare,
#   useless-cast, packed-array-conv: the datapath mixes signed and unsigned
#     operands of stated widths on purpose and casts explicitly
#   unused-package-parameter: ckd_pkg also serves the register header check
#   unused-parameter: every unit takes Cfg for a uniform interface
#   unused-but-set-variable, empty-output-connection: leaf outputs that a
#     user does not need (CORDIC x and y, leading-zero flags) are left unread
#   case-enum-explicit: state cases end in a default branch
SLANG_WAIVERS := -Wno-unused-def -Wno-sign-conversion -Wno-arith-op-mismatch \
	-Wno-bitwise-op-mismatch -Wno-sign-compare -Wno-useless-cast -Wno-packed-array-conv \
	-Wno-unused-package-parameter -Wno-unused-parameter -Wno-unused-but-set-variable \
	-Wno-empty-output-connection -Wno-case-enum-explicit

lint:
	verilator --lint-only -Wall -Wno-SYNCASYNCNET --top-module $(TOP) dv/lint/verilator.vlt -F $(TOP_F) -F dv/macros/macros.f
	slang --top $(TOP) -F $(TOP_F) -F dv/macros/macros.f -Weverything -Werror $(SLANG_WAIVERS)
	@for dir in $(UNIT_DIRS); do \
	  if grep -q '^lint:' $$dir/Makefile; then $(MAKE) -C $$dir lint || exit 1; fi; \
	done
	python3 rtl/gen/ckd_dmrs_jump_gen.py --check
	python3 rtl/gen/ckd_tdec_twiddle_gen.py --check
	python3 rtl/gen/ckd_wgt_ldl_gen.py --check

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

unit-test: model-deps
	@dv/run_suite.sh $(UNIT_DIRS)

# the cases are made once here, because two suite items read them
test: model-deps cases
	@dv/run_suite.sh tb-all coverage model-test $(UNIT_DIRS) formal-ci formal-sim mutants

# one suite item, so the testbench is built once for both
.PHONY: tb-all
tb-all: tb-test tb-init accuracy-test

FORMAL_DIRS := $(sort $(patsubst %/Makefile,%,$(wildcard dv/formal/*/Makefile)))

# proofs of the listed folders; a failing proof does not stop the others
run_proofs = @status=0; for dir in $(1); do $(MAKE) -C $$dir formal || status=1; done; $(2) exit $$status

# every proof; doc/verification.rst gives each one's run time
formal:
	$(call run_proofs,$(FORMAL_DIRS))

# the proofs that fit in CI: the proofs of these folders, the top-level gate assertions that
# the invariants prove and the est_chain proof; the rest of the top level, the est_chain witness
# covers included, runs only under make formal
FORMAL_CI_DIRS := dv/formal/dmrs_jump dv/formal/dma dv/formal/cmd dv/formal/ls dv/formal/fint \
  dv/formal/dmrs_gate dv/formal/dma_grid

formal-ci:
	$(call run_proofs,$(FORMAL_CI_DIRS),$(MAKE) -C dv/formal/top formal-inv INV_TASKS=gate_inv || status=1; \
	  $(MAKE) -C dv/formal/top formal-est EST_TASKS=est_chain EST_COVERS= || status=1;)

# the top-level proof harness in simulation, with its latency summary in
# build/formal_sim/latency.txt
formal-sim:
	$(MAKE) -C dv/formal/top sim

# every row of dv/mutants/mutants.tsv, which make test runs too
MUTANT_JOBS ?= $(shell n=$$(nproc); echo $$(( n > 2 ? n / 2 : 1 )))

mutants: model-deps
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) --out $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
