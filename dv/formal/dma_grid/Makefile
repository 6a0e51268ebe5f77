ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/formal_dma_grid
RTL   := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*.f)

# sby tasks; each run must end in PASS
TASKS := prove cover

.PHONY: formal clean

formal: $(BUILD)/gather_cut.il
	@status=0; for task in $(TASKS); do \
	  start=$$(date +%s); \
	  sby -f -d $(BUILD)/gather_$$task gather.sby $$task > $(BUILD)/gather_$$task.log 2>&1; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if grep -q "DONE (PASS" $(BUILD)/gather_$$task.log; then \
	    echo "PASS: gather $$task, $$seconds s"; \
	  else \
	    echo "FAIL: gather $$task, $$seconds s (see $(BUILD)/gather_$$task.log)"; status=1; \
	  fi; \
	done; exit $$status

$(BUILD)/gather_cut.il: fv_gather.sv fv_gather_lemma.sv \
  ../top/fv_fifo_inv*.sv ../top/fv_skid_inv*.sv cut.ys ../top/cone.ys $(RTL)
	@mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/gather_elab.log -p "\
	  read_slang -D SYNTHESIS -F $(ROOT)/rtl/ckd_top.f -F $(ROOT)/dv/macros/macros.f \
	    fv_gather.sv fv_gather_lemma.sv ../top/fv_fifo_inv.sv ../top/fv_fifo_inv_bind.sv \
	    ../top/fv_skid_inv.sv ../top/fv_skid_inv_bind.sv --top fv_gather; \
	  hierarchy -top fv_gather; proc; flatten; opt_clean; \
	  script cut.ys; tee -q -o $(BUILD)/gather_cut_stat.txt stat; write_rtlil $@"

clean:
	rm -rf $(BUILD)
