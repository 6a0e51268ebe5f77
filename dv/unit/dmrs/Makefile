ROOT    := $(abspath ../../..)
BUILD   := $(ROOT)/build/unit_dmrs
RTL     := $(ROOT)/rtl
PYTHON  ?= python3
SEEDS   ?= 1 7

SOURCES := $(RTL)/ckd_pkg.sv $(RTL)/ckd_skid.sv $(RTL)/ckd_dmrs_jump_pkg.sv \
           $(RTL)/ckd_dmrs_cinit.sv $(RTL)/ckd_dmrs_jump.sv $(RTL)/ckd_dmrs_gold.sv \
           $(RTL)/ckd_ram_sp.sv $(RTL)/ckd_dmrs_seq.sv $(RTL)/ckd_dmrs_ptrs.sv $(RTL)/ckd_dmrs.sv \
           $(ROOT)/dv/macros/fakeram7_256x256.v
BENCH   := tb_ckd_dmrs.sv
VECTORS := $(BUILD)/vectors.txt
BINARY  := $(BUILD)/obj_dir/Vtb_ckd_dmrs

.PHONY: test lint jump-check jump-pkg pydeps clean

test: jump-check $(BINARY) $(VECTORS)
	@for seed in $(SEEDS); do \
	  echo "seed $$seed"; \
	  $(BINARY) +vectors=$(VECTORS) +verilator+seed+$$seed +verilator+rand+reset+2 \
	    > $(BUILD)/sim_$$seed.log 2>&1; status=$$?; \
	  grep -E "^(cases|command to|PT-RS|PASS|FAIL)|error" $(BUILD)/sim_$$seed.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(BUILD)/sim_$$seed.log; then \
	    echo "ckd_dmrs bench failed with seed $$seed, see $(BUILD)/sim_$$seed.log"; exit 1; \
	  fi; \
	done

pydeps:
	$(PYTHON) -m pip install --quiet --disable-pip-version-check py3gpp==0.6.0
	$(PYTHON) -c "import py3gpp.nrPRBS"

$(VECTORS): gen_vectors.py | $(BUILD)
	$(MAKE) --no-print-directory pydeps
	$(PYTHON) gen_vectors.py --output $@.tmp
	mv $@.tmp $@

$(BINARY): $(SOURCES) $(BENCH) | $(BUILD)
	verilator --binary --assert -j 2 --x-assign unique --x-initial unique \
	  -Wno-fatal --top-module tb_ckd_dmrs --Mdir $(BUILD)/obj_dir \
	  $(SOURCES) $(BENCH) > $(BUILD)/build.log 2>&1 || (cat $(BUILD)/build.log; exit 1)

# the committed jump table must equal the generator output
jump-check:
	$(PYTHON) $(RTL)/gen/ckd_dmrs_jump_gen.py --check

jump-pkg:
	$(PYTHON) $(RTL)/gen/ckd_dmrs_jump_gen.py

# Lint waivers, each with its reason:
#   UNUSEDPARAM, unused-package-parameter, unused-package-typedef: ckd_pkg
#     holds constants and types that only other units use.
#   SYNCASYNCNET: the concurrent assertions name rst_ni in disable iff, which
#     Verilator counts as a synchronous use of the asynchronous reset.
lint:
	verilator --lint-only -Wall -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET --top-module ckd_dmrs $(SOURCES)
	slang --top ckd_dmrs -Weverything -Wno-unused-package-parameter -Wno-unused-package-typedef -Werror $(SOURCES)

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
