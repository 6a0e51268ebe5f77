# one top-level test on the RTL under ROOT, as a bench for dv/mutants/run.py
# (make -C dv/tb test ROOT=<copy> TESTS=<name pattern> CASES=<case names>)

HERE := $(abspath ../..)
ROOT ?= $(HERE)
PYTHON ?= python3
BUILD_DIR := $(ROOT)/build/tb_bench
BINARY := $(BUILD_DIR)/obj/Vtb_top
TESTS ?= ^irq_wrap\.1$$
CASES ?= irq_wrap_jobs
OPT_FAST ?= -O1
OPT_SLOW ?= -O0
OPT_GLOBAL ?= -O1

SOURCES := $(addprefix $(HERE)/dv/tb/,ckd_tb_pkg.sv ckd_tb_axi_mem.sv ckd_tb_lite_driver.sv \
	ckd_tb_pilot_monitor.sv ckd_tb_coverage.sv ckd_tb_sram_probe.sv tb_top.sv)

.PHONY: test

# no known failures here, so a failing test fails the bench
test: $(BINARY)
	rm -rf $(BUILD_DIR)/cases
	$(PYTHON) $(HERE)/dv/model/gen_cases.py --cases $(HERE)/dv/tests/cases \
		--out $(BUILD_DIR)/cases $(CASES)
	$(PYTHON) $(HERE)/dv/tb/run_tests.py --bin $(BINARY) --cases $(BUILD_DIR)/cases \
		--known $(BUILD_DIR)/none --logs $(BUILD_DIR)/logs --only '$(TESTS)'

$(BINARY): $(SOURCES) $(wildcard $(HERE)/dv/tb/*.svh) $(wildcard $(ROOT)/rtl/*.sv)
	mkdir -p $(BUILD_DIR)
	verilator --binary --timing --assert --timescale 1ns/1ps --x-assign unique --x-initial unique \
		-Wno-fatal -Wno-lint -Wno-style --top-module tb_top -I$(HERE)/dv/tb \
		-F $(ROOT)/rtl/ckd_top.f -F $(ROOT)/dv/macros/macros.f $(SOURCES) \
		--Mdir $(BUILD_DIR)/obj -j 2 \
		-MAKEFLAGS "OPT_FAST=$(OPT_FAST) OPT_SLOW=$(OPT_SLOW) OPT_GLOBAL=$(OPT_GLOBAL)"
