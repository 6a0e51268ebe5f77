ROOT := $(abspath ../../..)
BUILD_DIR := $(ROOT)/build/unit_regs
HEADER := $(ROOT)/sw/ckd_regs.h
NAMES := $(BUILD_DIR)/header_names.txt
BINARY := $(BUILD_DIR)/obj/Vtb_ckd_regs

.PHONY: test clean

test: $(BINARY) $(NAMES)
	$(BINARY) +names=$(NAMES)

# every macro the header defines, the include guard aside
$(NAMES): $(HEADER)
	mkdir -p $(BUILD_DIR)
	grep -oE '^#define CKD_[A-Z0-9_]+' $< | cut -d' ' -f2 | grep -vx 'CKD_REGS_H' > $@

$(BINARY): $(ROOT)/rtl/ckd_pkg.sv tb_ckd_regs.sv regs_dpi.c $(HEADER)
	mkdir -p $(BUILD_DIR)
	verilator --binary --assert -Wno-fatal -j 2 -CFLAGS "-I$(ROOT)/sw -Wall -Werror" \
	  --top-module tb_ckd_regs -Mdir $(BUILD_DIR)/obj \
	  $(ROOT)/rtl/ckd_pkg.sv tb_ckd_regs.sv $(abspath regs_dpi.c)

clean:
	rm -rf $(BUILD_DIR)
