ROOT      := $(abspath ../../..)
BUILD     ?= $(ROOT)/build/unit_lib
OUT       := $(abspath $(BUILD))
PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang
SEED      ?= 20261220

LEAVES    := $(basename $(shell cat $(ROOT)/rtl/ckd_lib.f))
# the RAM wrappers take their macro tables from ckd_pkg
LIB_F     := $(ROOT)/rtl/ckd_pkg.sv -F $(ROOT)/rtl/ckd_lib.f -F $(ROOT)/dv/macros/macros.f
LIB_SRC   := $(ROOT)/rtl/ckd_pkg.sv $(addprefix $(ROOT)/rtl/,$(shell cat $(ROOT)/rtl/ckd_lib.f)) \
             $(addprefix $(ROOT)/dv/macros/,$(shell cat $(ROOT)/dv/macros/macros.f))
BENCHES   := lib
# the binary that dv/mutants/run.py builds on a mutated copy
BINARY    := $(OUT)/lib/tb_lib

# tb_clock waits on random non-zero delays only
SIM_FLAGS  = --binary --assert --x-assign unique --x-initial unique --no-sched-zero-delay -j 2 $(CPP_OPT)
RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED) +vectors=$(OUT)/vectors

# one binary, so the Verilator runtime is compiled once
lib_SRC   := tb_finish.sv tb_cmul_case.sv tb_sincos_case.sv tb_cordic_case.sv tb_recip_case.sv \
             tb_lzc_case.sv tb_round_robin_case.sv tb_arith.sv tb_stream_case.sv tb_stream.sv tb_ram_case.sv tb_ram.sv \
             tb_clock.sv tb_lib.sv
# a quick C++ build, because each run lasts about a second
CPP_OPT   := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Lint waivers, each with its reason:
#   SYNCASYNCNET: the concurrent assertions name rst_ni in disable iff, which
#     Verilator counts as a synchronous use of the asynchronous reset.
#   unused-def: every run reads the whole file list, including macro models
#     and leaves that the chosen top does not instantiate.
#   unused-package-parameter, -typedef, -subroutine: the RAM wrappers read
#     only the macro tables and their choice function
#     from ckd_pkg (UNUSEDPARAM of Verilator is waived in dv/lint/verilator.vlt).
VERILATOR_LINT := --lint-only -Wall -Wno-SYNCASYNCNET $(ROOT)/dv/lint/verilator.vlt
SLANG_LINT     := -Weverything -Wno-unused-def -Wno-unused-package-parameter \
                  -Wno-unused-package-typedef -Wno-unused-package-subroutine -Werror

.PHONY: test lint vectors clean

test: $(foreach bench,$(BENCHES),$(OUT)/$(bench)/tb_$(bench))
	@failed=0; \
	for bench in $(BENCHES); do \
	  log=$(OUT)/$$bench/run.log; \
	  if ! timeout 120 $(OUT)/$$bench/tb_$$bench $(RUN_FLAGS) > $$log 2>&1; then \
	    failed=1; \
	    grep -E '^(PASS|FAIL) ' $$log; \
	    echo "FAIL $$bench: bench stopped, see $$log"; \
	    grep -E '%(Error|Fatal)' $$log | head -5; \
	  else \
	    grep -E '^(PASS|FAIL) ' $$log; \
	    if grep -q '^FAIL ' $$log || ! grep -q '^PASS ' $$log; then failed=1; fi; \
	  fi; \
	done; \
	exit $$failed

vectors: $(OUT)/vectors/.done

$(OUT)/vectors/.done: leaf_ref.py
	$(PYTHON) leaf_ref.py $(OUT)/vectors
	touch $@

define bench_rule
$(OUT)/$(1)/tb_$(1): $$($(1)_SRC) $(LIB_SRC) $(OUT)/vectors/.done
	mkdir -p $(OUT)/$(1)
	$(VERILATOR) $(SIM_FLAGS) --top-module tb_$(1) -Mdir $(OUT)/$(1) -o tb_$(1) \
	  $(LIB_F) $$($(1)_SRC) > $(OUT)/$(1).build.log 2>&1 || (tail -30 $(OUT)/$(1).build.log; exit 1)
endef
$(foreach bench,$(BENCHES),$(eval $(call bench_rule,$(bench))))

lint:
	@for top in $(LEAVES) lint_leaves; do \
	  $(VERILATOR) $(VERILATOR_LINT) --top-module $$top $(LIB_F) lint_leaves.sv || exit 1; \
	  $(SLANG) $(SLANG_LINT) -q --top $$top $(LIB_F) lint_leaves.sv || exit 1; \
	  echo "lint $$top: clean"; \
	done

clean:
	rm -rf $(OUT)
