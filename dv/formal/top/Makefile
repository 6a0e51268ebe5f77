ROOT    := $(abspath ../../..)
BUILD   := $(ROOT)/build/formal_top
SOURCES := fv_icg.sv fv_axi_mem.sv fv_lite_script.sv fv_top.sv
RTL     := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*.f)

# proof, its extra sources and its parameters
gate_SOURCES       := fv_gate_check.sv fv_gate_bind.sv
gate_PARAMS        := -G Completion=0 -G MaxPrbs=2
completion_SOURCES :=
completion_PARAMS  := -G Completion=1 -G MaxPrbs=2 -G MaxWait=2 -G Bound=2000

PROOFS ?= gate completion

.PHONY: formal clean

formal: $(foreach proof,$(PROOFS),$(BUILD)/$(proof).il)
	@status=0; for proof in $(PROOFS); do \
	  start=$$(date +%s); \
	  sby -f -d $(BUILD)/top_$$proof top.sby $$proof > $(BUILD)/top_$$proof.log 2>&1; \
	  seconds=$$(( $$(date +%s) - start )); \
	  depth=$$(grep -o 'Checking assertions in step [0-9]*' $(BUILD)/top_$$proof.log | tail -1 | grep -o '[0-9]*$$'); \
	  if grep -q "DONE (PASS" $(BUILD)/top_$$proof.log; then \
	    echo "PASS: top $$proof, $${seconds} s"; \
	  else \
	    echo "FAIL: top $$proof, last step checked $${depth:-none}, $${seconds} s (see $(BUILD)/top_$$proof.log)"; \
	    status=1; \
	  fi; \
	done; exit $$status

# elaborate once per proof; clock gates become enables so that one clock drives the model
$(BUILD)/%.il: $(SOURCES) fv_gate_check.sv fv_gate_bind.sv $(RTL) declock_memory.py Makefile
	@mkdir -p $(BUILD)
	cd $(ROOT)/rtl && yosys -q -l $(BUILD)/$*_elab.log -p "\
	  read_slang -D SYNTHESIS -F ckd_top.f -F ../dv/macros/macros.f \
	    $(addprefix $(CURDIR)/,$(SOURCES) $($*_SOURCES)) --top fv_top $($*_PARAMS); \
	  hierarchy -top fv_top; proc; flatten; opt_clean; formalff -declockgate; opt_clean; \
	  write_rtlil $(BUILD)/$*_gated.il"
	python3 declock_memory.py $(BUILD)/$*_gated.il $@

clean:
	rm -rf $(BUILD)
