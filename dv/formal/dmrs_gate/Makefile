ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/formal_dmrs_gate
RTL   := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*.f)

# sby tasks; each run must end in PASS
TASKS := prove cover

.PHONY: formal clean

formal: $(BUILD)/dmrs_cut.il
	@status=0; for task in $(TASKS); do \
	  start=$$(date +%s); \
	  sby -f -d $(BUILD)/dmrs_$$task dmrs.sby $$task > $(BUILD)/dmrs_$$task.log 2>&1; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if grep -q "DONE (PASS" $(BUILD)/dmrs_$$task.log; then \
	    echo "PASS: dmrs $$task, $$seconds s"; \
	  else \
	    echo "FAIL: dmrs $$task, $$seconds s (see $(BUILD)/dmrs_$$task.log)"; status=1; \
	  fi; \
	done; exit $$status

$(BUILD)/dmrs_cut.il: fv_dmrs.sv fv_dmrs_lemma.sv \
  ../top/fv_fifo_inv*.sv ../top/fv_skid_inv*.sv cut.ys ../top/cone.ys $(RTL)
	@mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/dmrs_elab.log -p "\
	  read_slang -D SYNTHESIS -F $(ROOT)/rtl/ckd_top.f -F $(ROOT)/dv/macros/macros.f \
	    fv_dmrs.sv fv_dmrs_lemma.sv ../top/fv_fifo_inv.sv ../top/fv_fifo_inv_bind.sv \
	    ../top/fv_skid_inv.sv ../top/fv_skid_inv_bind.sv --top fv_dmrs; \
	  hierarchy -top fv_dmrs; proc; flatten; opt_clean; \
	  script cut.ys; tee -q -o $(BUILD)/dmrs_cut_stat.txt stat; write_rtlil $@"

clean:
	rm -rf $(BUILD)
