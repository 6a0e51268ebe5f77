ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/formal_ls
RTL   := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*.f)

# sby tasks; each run must end in PASS
TASKS := prove cover

.PHONY: formal clean

formal: $(BUILD)/ls_cut.il
	@status=0; for task in $(TASKS); do \
	  start=$$(date +%s); \
	  sby -f -d $(BUILD)/ls_$$task ls.sby $$task > $(BUILD)/ls_$$task.log 2>&1; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if grep -q "DONE (PASS" $(BUILD)/ls_$$task.log; then \
	    echo "PASS: ls $$task, $$seconds s"; \
	  else \
	    echo "FAIL: ls $$task, $$seconds s (see $(BUILD)/ls_$$task.log)"; status=1; \
	  fi; \
	done; exit $$status

$(BUILD)/ls_cut.il: fv_ls.sv fv_ls_lemma.sv \
  ../top/fv_fifo_inv*.sv ../top/fv_skid_inv*.sv cut.ys ../top/cone.ys $(RTL)
	@mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/ls_elab.log -p "\
	  read_slang -D SYNTHESIS -F $(ROOT)/rtl/ckd_top.f -F $(ROOT)/dv/macros/macros.f \
	    fv_ls.sv fv_ls_lemma.sv ../top/fv_fifo_inv.sv ../top/fv_fifo_inv_bind.sv \
	    ../top/fv_skid_inv.sv ../top/fv_skid_inv_bind.sv --top fv_ls; \
	  hierarchy -top fv_ls; proc; flatten; opt_clean; \
	  script cut.ys; tee -q -o $(BUILD)/ls_cut_stat.txt stat; write_rtlil $@"

clean:
	rm -rf $(BUILD)
