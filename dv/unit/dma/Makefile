ROOT    := $(abspath ../../..)
BUILD   := $(ROOT)/build/unit_dma
SEEDS   := 1 2 3
RTL     := $(addprefix $(ROOT)/rtl/,ckd_pkg.sv ckd_fifo.sv ckd_ram_1r1w.sv ckd_ram_sp.sv ckd_round_robin.sv \
             ckd_dma_read.sv ckd_dma_lanes.sv ckd_dma_gather.sv ckd_dma_seq.sv ckd_dma_ptrs.sv ckd_dma_pack.sv ckd_dma_write.sv ckd_dma.sv)
MACROS  := $(wildcard $(ROOT)/dv/macros/fake*.v)
SOURCES := $(RTL) $(MACROS) tb_dma.sv
BINARY  := $(BUILD)/obj/Vtb_dma

VERILATOR ?= verilator
# lint warnings are checked by the lint target on the rtl, not on the bench build
VFLAGS  := --binary --timing --assert -j 2 --top-module tb_dma \
           --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
           -O2 -CFLAGS -O1

.PHONY: test build lint clean

test: $(BINARY)
	@status=0; for seed in $(SEEDS); do \
	  timeout 300 $(BINARY) +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	    > $(BUILD)/seed_$$seed.log 2>&1; \
	  grep -E "^(PASS|FAIL|ERROR)|Assertion" $(BUILD)/seed_$$seed.log | head -n 20; \
	  grep -q "^PASS: tb_dma seed $$seed" $(BUILD)/seed_$$seed.log || status=1; \
	done; exit $$status

build: $(BINARY)

$(BINARY): $(SOURCES) Makefile
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/obj $(SOURCES)

# UNUSEDPARAM: ckd_pkg constants that only other units use
# SYNCASYNCNET: disable iff on the asynchronous reset in concurrent assertions
lint:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET --top-module ckd_dma \
	  $(RTL) $(MACROS)

clean:
	rm -rf $(BUILD)
