BUILD   ?= build
PYENV   := $(BUILD)/pyenv
export PYTHON := $(abspath $(PYENV))/bin/python
TOP     := ckd_top
TOP_F   := rtl/ckd_top.f
JOBS    ?= $(shell nproc)

UNIT_DIRS := $(sort $(patsubst %/Makefile,%,$(wildcard dv/unit/*/Makefile)))

.PHONY: all lint elab test unit-test pydeps clean

all: lint elab test

# python environment with the packages the model and benches import
pydeps: $(PYENV)/.done
$(PYENV)/.done: dv/requirements.txt
	python3 -m venv --system-site-packages $(PYENV)
	$(PYTHON) -m pip install --quiet --disable-pip-version-check -r dv/requirements.txt
	touch $@

include dv/model/Makefile.inc
include dv/tb/Makefile.inc

lint:
	verilator --lint-only -Wall --top-module $(TOP) -f $(TOP_F)
	slang --top $(TOP) -f $(TOP_F) -Weverything
	@for dir in $(UNIT_DIRS); do \
	  if grep -q '^lint:' $$dir/Makefile; then $(MAKE) -C $$dir lint || exit 1; fi; \
	done

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

unit-test: pydeps
	@dv/run_suite.sh $(UNIT_DIRS)

test: pydeps
	@dv/run_suite.sh model-test $(UNIT_DIRS) tb-test

clean:
	rm -rf $(BUILD)
