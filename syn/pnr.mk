# Every unit of ckd_top, smallest first. A layout is named by its top module,
# or by the module and a flow variant joined by a dot where one module is laid
# out with several parameter sets (syn/pnr_config.mk gives them).
PNR_TOPS  ?= ckd_dmrs ckd_cmd ckd_dma ckd_tint ckd_llr ckd_ls ckd_eq ckd_cov ckd_fint \
  ckd_tdec $(addprefix ckd_tdec_stage.slot,1 2 3 4 5) \
  ckd_wgt_seq ckd_wgt_build ckd_wgt_ldl ckd_wgt_subst ckd_wgt_out
PNR_CORES ?= 4
PNR_STAGE ?= finish
PNR_DIR   := $(abspath $(BUILD))/pnr

pnr_module = $(firstword $(subst ., ,$(1)))
pnr_variant = $(or $(word 2,$(subst ., ,$(1))),base)

# every top takes the same canonicalization script
pnr_flow = $(MAKE) -j1 --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(abspath syn/pnr_config.mk) WORK_HOME=$(PNR_DIR) \
  SYNTH_CANONICALIZE_TCL=$(SYNTH_DIR)/scripts/ckd_top_canonicalize.tcl \
  DESIGN_NAME=$(call pnr_module,$(1)) FLOW_VARIANT=$(call pnr_variant,$(1)) NUM_CORES=$(PNR_CORES)

pnr_report = $(PNR_DIR)/logs/asap7/$(call pnr_module,$(1))/$(call pnr_variant,$(1))/6_report.log

.PHONY: pnr $(addprefix pnr-,$(PNR_TOPS)) $(addprefix pnr-report-,$(PNR_TOPS))

# Every layout runs, one at a time because detailed routing takes most of the
# memory, and the target fails at the end if any of them failed.
pnr:
	@failed=""; for top in $(PNR_TOPS); do \
	  $(MAKE) --no-print-directory pnr-$$top || failed="$$failed $$top"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed" >&2; exit 1; fi; \
	echo "pnr: passed: $(PNR_TOPS)"

# synthesis, floorplan, placement, clock tree, routing and the final report
$(addprefix pnr-,$(PNR_TOPS)): pnr-%: synth-check-flow synth-scripts
	$(call pnr_flow,$*) synth
	$(call pnr_flow,$*) $(call pnr_report,$*)
	syn/pnr_report.py $(PNR_DIR) finish $*

$(addprefix pnr-report-,$(PNR_TOPS)): pnr-report-%:
	syn/pnr_report.py $(PNR_DIR) $(PNR_STAGE) $*
