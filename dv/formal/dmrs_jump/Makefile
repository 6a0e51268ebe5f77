ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/formal_dmrs

.PHONY: formal clean

# sby exits non-zero unless every task passes
formal:
	mkdir -p $(BUILD)
	sby -f --prefix $(BUILD)/dmrs_jump dmrs_jump.sby jump table > $(BUILD)/sby.log 2>&1; \
	  status=$$?; grep -E 'DONE|summary: engine' $(BUILD)/sby.log; \
	  if [ $$status -ne 0 ]; then echo "dmrs_jump proof failed, see $(BUILD)/sby.log"; exit 1; fi

clean:
	rm -rf $(BUILD)/dmrs_jump_jump $(BUILD)/dmrs_jump_table
