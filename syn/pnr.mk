PNR_TOPS  ?= ckd_dmrs ckd_cmd
PNR_CORES ?= 4
PNR_STAGE ?= finish
PNR_DIR   := $(abspath $(BUILD))/pnr

pnr_flow = $(MAKE) -j1 --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(abspath syn/pnr_config.mk) WORK_HOME=$(PNR_DIR) \
  SYNTH_CANONICALIZE_TCL=$(SYNTH_DIR)/scripts/$(1)_canonicalize.tcl \
  DESIGN_NAME=$(1) NUM_CORES=$(PNR_CORES)

pnr_report = $(PNR_DIR)/logs/asap7/$(1)/base/6_report.log

.PHONY: pnr $(addprefix pnr-,$(PNR_TOPS)) $(addprefix pnr-report-,$(PNR_TOPS))

pnr: $(addprefix pnr-,$(PNR_TOPS))

# synthesis, floorplan, placement, clock tree, routing and the final report
$(addprefix pnr-,$(PNR_TOPS)): pnr-%: synth-check-flow synth-scripts
	$(call pnr_flow,$*) synth
	$(call pnr_flow,$*) $(call pnr_report,$*)
	syn/pnr_report.py $(PNR_DIR) finish $*

$(addprefix pnr-report-,$(PNR_TOPS)): pnr-report-%:
	syn/pnr_report.py $(PNR_DIR) $(PNR_STAGE) $*
