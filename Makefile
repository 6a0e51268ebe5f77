BUILD   ?= build
export PYTHON := $(abspath build/pyenv)/bin/python
TOP     := ckd_top
TOP_F   := rtl/ckd_top.f
JOBS    ?= $(shell nproc)

UNIT_DIRS := $(sort $(patsubst %/Makefile,%,$(wildcard dv/unit/*/Makefile)))

.PHONY: all lint elab test unit-test formal clean

all: lint elab test

include dv/model/Makefile.inc
include dv/tb/Makefile.inc

# SYNCASYNCNET is waived because assertions name the asynchronous reset in
# disable iff, which Verilator reports as a reset net used as data. slang's
# unused-def is waived because the macro models cover every platform macro and
# a build instantiates only some of them.
lint:
	verilator --lint-only -Wall -Wno-SYNCASYNCNET --top-module $(TOP) dv/lint/verilator.vlt -F $(TOP_F) -F dv/macros/macros.f
	slang --top $(TOP) -F $(TOP_F) -F dv/macros/macros.f -Weverything -Wno-unused-def
	@for dir in $(UNIT_DIRS); do \
	  if grep -q '^lint:' $$dir/Makefile; then $(MAKE) -C $$dir lint || exit 1; fi; \
	done
	python3 rtl/gen/ckd_dmrs_jump_gen.py --check
	python3 rtl/gen/ckd_tdec_twiddle_gen.py --check

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

unit-test: model-deps
	@dv/run_suite.sh $(UNIT_DIRS)

test: model-deps
	@dv/run_suite.sh model-test $(UNIT_DIRS) tb-test

FORMAL_DIRS := $(sort $(patsubst %/Makefile,%,$(wildcard dv/formal/*/Makefile)))

formal:
	@for dir in $(FORMAL_DIRS); do $(MAKE) -C $$dir formal || exit 1; done

clean:
	rm -rf $(BUILD)
