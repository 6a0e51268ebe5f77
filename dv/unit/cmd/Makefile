ROOT := $(abspath ../../..)
BUILD_DIR := $(ROOT)/build/unit_cmd
SEEDS ?= 1 2 3 4

RTL := $(ROOT)/rtl/ckd_pkg.sv $(ROOT)/rtl/ckd_ram_sp.sv \
  $(addprefix $(ROOT)/dv/macros/,$(shell cat $(ROOT)/dv/macros/macros.f)) \
  $(ROOT)/rtl/ckd_cmd_positions.sv $(ROOT)/rtl/ckd_cmd_ptrs_rules.sv \
  $(ROOT)/rtl/ckd_cmd_ptrs_symbols.sv $(ROOT)/rtl/ckd_cmd_decode.sv \
  $(ROOT)/rtl/ckd_cmd_regs.sv $(ROOT)/rtl/ckd_cmd_ring.sv $(ROOT)/rtl/ckd_cmd_seq.sv \
  $(ROOT)/rtl/ckd_cmd.sv
TB := tb_ckd_cmd.sv
BINARY := $(BUILD_DIR)/obj/Vtb_ckd_cmd

.PHONY: test clean

test: $(BINARY)
	@for seed in $(SEEDS); do $(BINARY) +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 || exit 1; done

$(BINARY): $(RTL) $(TB)
	mkdir -p $(BUILD_DIR)
	verilator --binary --assert --timing --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -j 2 \
	  --top-module tb_ckd_cmd -Mdir $(BUILD_DIR)/obj $(RTL) $(TB)

clean:
	rm -rf $(BUILD_DIR)
