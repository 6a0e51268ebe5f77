# the abort and flush sweeps on their own build, for the mutant runs; ROOT names the RTL copy

REPO := $(abspath ../../..)
ROOT := $(REPO)
BUILD_DIR := $(ROOT)/build/tb_sweep
BINARY := $(BUILD_DIR)/obj/Vtb_top
TB := $(REPO)/dv/tb
CASES := $(REPO)/build/cases
SEEDS ?= 1 2 3
# empty keeps each test's own point count
POINTS ?=
OPT_FAST ?= -O1
OPT_SLOW ?= -O0
OPT_GLOBAL ?= -O1

SOURCES := $(addprefix $(TB)/,ckd_tb_pkg.sv ckd_tb_axi_mem.sv ckd_tb_lite_driver.sv \
	ckd_tb_pilot_monitor.sv ckd_tb_coverage.sv ckd_tb_sram_probe.sv tb_top.sv)
INCLUDES := $(wildcard $(TB)/*.svh)
RTL := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*.f)

.PHONY: test clean

# an empty known-failure list, so that every failing run counts; a missing case folder is no
# kill, so its message avoids the words that mark a failed check
test: $(BINARY)
	@test -f $(CASES)/.stamp || { echo "sweep bench: $(CASES) is missing, run make cases in $(REPO) first"; exit 1; }
	python3 $(TB)/run_tests.py --bin $(BINARY) --cases $(CASES) --known /dev/null \
		--logs $(BUILD_DIR)/logs --only '^(abort_sweep|flush_sweep)' --sweep-seeds $(SEEDS) \
		$(if $(POINTS),--sweep-points $(POINTS))

$(BINARY): $(SOURCES) $(INCLUDES) $(RTL)
	mkdir -p $(BUILD_DIR)
	verilator --binary --timing --assert --timescale 1ns/1ps --x-assign unique --x-initial unique \
		-Wno-fatal -Wno-lint -Wno-style --top-module tb_top -I$(TB) \
		-F $(ROOT)/rtl/ckd_top.f -F $(ROOT)/dv/macros/macros.f $(SOURCES) \
		--Mdir $(BUILD_DIR)/obj -j 2 \
		-MAKEFLAGS "OPT_FAST=$(OPT_FAST) OPT_SLOW=$(OPT_SLOW) OPT_GLOBAL=$(OPT_GLOBAL)"

clean:
	rm -rf $(BUILD_DIR)
