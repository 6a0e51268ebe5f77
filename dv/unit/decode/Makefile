ROOT := $(abspath ../../..)
BUILD_DIR := $(ROOT)/build/unit_decode
PYTHON ?= python3
SEED ?= 1
COUNT ?= 4000

RTL := $(ROOT)/rtl/ckd_pkg.sv $(ROOT)/rtl/ckd_cmd_positions.sv $(ROOT)/rtl/ckd_cmd_decode.sv
TB := tb_ckd_cmd_decode.sv
VECTORS := $(BUILD_DIR)/vectors.txt
BINARY := $(BUILD_DIR)/obj/Vtb_ckd_cmd_decode

.PHONY: test clean

test: $(BINARY) $(VECTORS)
	$(BINARY) +vectors=$(VECTORS)

$(VECTORS): decode_ref.py
	mkdir -p $(BUILD_DIR)
	$(PYTHON) decode_ref.py --seed $(SEED) --count $(COUNT) --out $@

$(BINARY): $(RTL) $(TB)
	mkdir -p $(BUILD_DIR)
	verilator --binary --assert --timing -Wno-fatal -j 2 \
	  --top-module tb_ckd_cmd_decode -Mdir $(BUILD_DIR)/obj $(RTL) $(TB)

clean:
	rm -rf $(BUILD_DIR)
