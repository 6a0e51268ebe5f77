ROOT := $(abspath ../../..)
BUILD_DIR := $(ROOT)/build/unit_decode
PYTHON ?= python3
SEED ?= 1
COUNT ?= 4000
# a second build below the carrier size, so the MaxPrbs rule can be broken inside the carrier
REDUCED_PRBS := 100

RTL := $(ROOT)/rtl/ckd_pkg.sv $(ROOT)/rtl/ckd_cmd_positions.sv $(ROOT)/rtl/ckd_cmd_ptrs_rules.sv \
  $(ROOT)/rtl/ckd_cmd_ptrs_symbols.sv $(ROOT)/rtl/ckd_cmd_decode.sv
TB := tb_ckd_cmd_decode.sv
VECTORS := $(BUILD_DIR)/vectors.txt
REDUCED_VECTORS := $(BUILD_DIR)/vectors_reduced.txt
BINARY := $(BUILD_DIR)/obj/Vtb_ckd_cmd_decode
REDUCED_BINARY := $(BUILD_DIR)/obj_reduced/Vtb_ckd_cmd_decode

.PHONY: test clean

test: $(BINARY) $(VECTORS) $(REDUCED_BINARY) $(REDUCED_VECTORS)
	$(BINARY) +vectors=$(VECTORS) +verilator+seed+$(SEED) +verilator+rand+reset+2
	$(REDUCED_BINARY) +vectors=$(REDUCED_VECTORS) +verilator+seed+$(SEED) +verilator+rand+reset+2

$(VECTORS): decode_ref.py
	mkdir -p $(BUILD_DIR)
	$(PYTHON) decode_ref.py --seed $(SEED) --count $(COUNT) --out $@

$(REDUCED_VECTORS): decode_ref.py
	mkdir -p $(BUILD_DIR)
	$(PYTHON) decode_ref.py --seed $(SEED) --count $(COUNT) --max-prbs $(REDUCED_PRBS) --out $@

$(BINARY): $(RTL) $(TB)
	mkdir -p $(BUILD_DIR)
	verilator --binary --assert --timing --x-assign unique --x-initial unique -Wno-fatal -j 2 \
	  --top-module tb_ckd_cmd_decode -Mdir $(BUILD_DIR)/obj $(RTL) $(TB)

$(REDUCED_BINARY): $(RTL) $(TB)
	mkdir -p $(BUILD_DIR)
	verilator --binary --assert --timing --x-assign unique --x-initial unique -Wno-fatal -j 2 -GMaxPrbs=$(REDUCED_PRBS) \
	  --top-module tb_ckd_cmd_decode -Mdir $(BUILD_DIR)/obj_reduced $(RTL) $(TB)

clean:
	rm -rf $(BUILD_DIR)
