# Lemma proof of one unit alone: the including Makefile sets ROOT and NAME,
# which names the wrapper fv_$(NAME).sv, its lemma checker fv_$(NAME)_lemma.sv
# and the task file $(NAME).sby.
BUILD := $(ROOT)/build/formal_$(notdir $(CURDIR))
RTL   := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*.f)

# sby tasks; each run must end in PASS
TASKS ?= prove cover

.PHONY: formal clean

formal: $(BUILD)/$(NAME)_cut.il
	@status=0; for task in $(TASKS); do \
	  start=$$(date +%s); \
	  sby -f -d $(BUILD)/$(NAME)_$$task $(NAME).sby $$task > $(BUILD)/$(NAME)_$$task.log 2>&1; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if grep -q "DONE (PASS" $(BUILD)/$(NAME)_$$task.log; then \
	    echo "PASS: $(NAME) $$task, $$seconds s"; \
	  else \
	    echo "FAIL: $(NAME) $$task, $$seconds s (see $(BUILD)/$(NAME)_$$task.log)"; status=1; \
	  fi; \
	done; exit $$status

$(BUILD)/$(NAME)_cut.il: fv_$(NAME).sv fv_$(NAME)_lemma.sv ../fv_claim.sv ../fv_start_in_reset.sv \
  ../top/fv_fifo_inv*.sv ../top/fv_skid_inv*.sv cut.ys ../top/cone.ys $(RTL)
	@mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/$(NAME)_elab.log -p "\
	  read_slang -D SYNTHESIS -D FORMAL -F $(ROOT)/rtl/ckd_top.f -F $(ROOT)/dv/macros/macros.f \
	    fv_$(NAME).sv fv_$(NAME)_lemma.sv ../fv_claim.sv ../fv_start_in_reset.sv \
	    ../top/fv_fifo_inv.sv ../top/fv_fifo_inv_bind.sv ../top/fv_skid_inv.sv ../top/fv_skid_inv_bind.sv --top fv_$(NAME); \
	  hierarchy -top fv_$(NAME); proc; flatten; opt_clean; \
	  script cut.ys; tee -q -o $(BUILD)/$(NAME)_cut_stat.txt stat; write_rtlil $@"

clean:
	rm -rf $(BUILD)
