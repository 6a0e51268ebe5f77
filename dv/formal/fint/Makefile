ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/formal_fint
RTL   := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*.f)

# sby tasks; each run must end in PASS
TASKS := prove cover

.PHONY: formal clean

formal: $(BUILD)/fint_cut.il
	@status=0; for task in $(TASKS); do \
	  start=$$(date +%s); \
	  sby -f -d $(BUILD)/fint_$$task fint.sby $$task > $(BUILD)/fint_$$task.log 2>&1; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if grep -q "DONE (PASS" $(BUILD)/fint_$$task.log; then \
	    echo "PASS: fint $$task, $$seconds s"; \
	  else \
	    echo "FAIL: fint $$task, $$seconds s (see $(BUILD)/fint_$$task.log)"; status=1; \
	  fi; \
	done; exit $$status

$(BUILD)/fint_cut.il: fv_fint.sv fv_fint_lemma.sv \
  ../top/fv_fifo_inv*.sv ../top/fv_skid_inv*.sv cut.ys ../top/cone.ys $(RTL)
	@mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/fint_elab.log -p "\
	  read_slang -D SYNTHESIS -F $(ROOT)/rtl/ckd_top.f -F $(ROOT)/dv/macros/macros.f \
	    fv_fint.sv fv_fint_lemma.sv ../top/fv_fifo_inv.sv ../top/fv_fifo_inv_bind.sv \
	    ../top/fv_skid_inv.sv ../top/fv_skid_inv_bind.sv --top fv_fint; \
	  hierarchy -top fv_fint; proc; flatten; opt_clean; \
	  script cut.ys; tee -q -o $(BUILD)/fint_cut_stat.txt stat; write_rtlil $@"

clean:
	rm -rf $(BUILD)
