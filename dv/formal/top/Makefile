ROOT    := $(abspath ../../..)
BUILD   := $(ROOT)/build/formal_top
SOURCES := fv_icg.sv fv_axi_mem.sv fv_lite_script.sv fv_top.sv
RTL     := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*.f)

# proof, its extra sources and its parameters
gate_SOURCES       := fv_gate_check.sv fv_gate_bind.sv
gate_PARAMS        := -G Completion=0 -G MaxPrbs=2
completion_SOURCES :=
completion_PARAMS  := -G Completion=1 -G MaxPrbs=1 -G MaxWait=2 -G Bound=1100
# the light job class of fv_top, with a record that must not come LateCount cycles or later
light_SOURCES      :=
light_PARAMS       := -G Completion=1 -G MaxPrbs=1 -G MaxWait=2 -G Bound=740 -G LightJob=1 \
  -G LateCount=700
light_placed_SOURCES :=
light_placed_PARAMS  := $(light_PARAMS) -G LightPlaced=1
# pass 2 alone, with the record assertion left out of the model
phase_SOURCES      := fv_phase_check.sv fv_phase_bind.sv
phase_PARAMS       := -G Completion=1 -G MaxPrbs=1 -G MaxWait=2 -G RecordCheck=0

PROOFS ?= inv est gate completion

# assertions of fv_gate_check.sv that formal-inv leaves open, one sby task each; the other
# sixteen (gather desc_req record pilot_cmd seq_fill chan_req chan_rsp cov_req cov_rsp weights
# grid_data ptrs_ref eq_llr eq_tdec tdec_llr llr) can be named here too
GATE_ASSERTIONS ?= grid_est pilot slope ls resid resid_est chan
GATE_JOBS ?= 2

.PHONY: formal formal-gate formal-completion formal-light formal-light-placed formal-phase formal-undefined formal-inv formal-est sim clean

# a failing proof does not stop the others
formal:
	@status=0; for proof in $(PROOFS); do \
	  $(MAKE) --no-print-directory formal-$$proof || status=1; \
	done; exit $$status

# Each assertion is first tried unbounded on its own, GATE_JOBS at a time. The bounded task
# then runs if any is left, and the proof passes only if every assertion is proved one way or
# the other. The tasks run as separate sby calls because the time limit of a task in a shared
# sby call counts from the start of the call.
formal-gate: $(BUILD)/gate_cut.il
	@printf '%s\n' $(GATE_ASSERTIONS:%=%_clocked) | xargs -P $(GATE_JOBS) -I @ \
	  sh -c 'start=$$(date +%s); sby -f -d $(BUILD)/gate_@ gate.sby @ > $(BUILD)/gate_@.log 2>&1; \
	    echo $$(( $$(date +%s) - start )) > $(BUILD)/gate_@.seconds'; \
	open=0; \
	for assertion in $(GATE_ASSERTIONS:%=%_clocked); do \
	  set -- $$(cat $(BUILD)/gate_$$assertion/status 2>/dev/null) none; \
	  seconds=$$(cat $(BUILD)/gate_$$assertion.seconds); \
	  if [ "$$1" = PASS ]; then \
	    echo "PASS: top gate $$assertion, unbounded, $$seconds s"; \
	  else \
	    echo "undecided: top gate $$assertion, $$1 after $$seconds s"; \
	    open=$$((open + 1)); \
	  fi; \
	done; \
	if [ $$open = 0 ]; then exit 0; fi; \
	start=$$(date +%s); \
	sby -f -d $(BUILD)/gate_bounded gate.sby bounded > $(BUILD)/gate_bounded.log 2>&1; \
	seconds=$$(( $$(date +%s) - start )); \
	set -- $$(cat $(BUILD)/gate_bounded/status 2>/dev/null) none; \
	depth=$$(sed -n 's/^depth *//p' $(BUILD)/gate_bounded/config.sby); \
	frame=$$(sed -n 's/.*engine_0: *\([0-9]*\) + : .*/\1/p' $(BUILD)/gate_bounded.log | tail -1); \
	if [ "$$1" = PASS ]; then \
	  echo "PASS: top gate, $$open assertions bounded to depth $$depth, $$seconds s"; \
	else \
	  echo "FAIL: top gate, $$open assertions undecided, bounded task $$1 at frame $${frame:-none} of $$depth after $$seconds s (see $(BUILD)/gate_bounded.log)"; \
	  exit 1; \
	fi

comma := ,

# address-space limit of the completion run, in bytes; a run that hits it fails
COMPLETION_LIMIT ?= 7000000000

# one task of completion.sby, or of the file $(5), under an address-space limit: $(1) run name,
# $(2) task, $(3) limit, $(4) label
define run_completion_task
	@start=$$(date +%s); \
	prlimit --as=$(3) sby -f -d $(BUILD)/$(1) $(or $(5),completion.sby) $(2) \
	  > $(BUILD)/$(1).log 2>&1; \
	seconds=$$(( $$(date +%s) - start )); \
	frame=$$(sed -n 's/.*engine_0: *\([0-9]*\) [:+] .*/\1/p' $(BUILD)/$(1).log | sort -n | tail -1); \
	if grep -q "DONE ([A-Z]*, rc=0)" $(BUILD)/$(1).log; then \
	  echo "PASS: top $(4), $${seconds} s"; \
	else \
	  done_status=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(BUILD)/$(1).log); \
	  echo "FAIL: top $(4), $${done_status:-no result}, last frame $${frame:-none}, $${seconds} s (see $(BUILD)/$(1).log)"; \
	  exit 1; \
	fi
endef

formal-completion: $(BUILD)/completion_cut.il
	$(call run_completion_task,completion,bmc,$(COMPLETION_LIMIT),completion)

# pass 2 alone, under its own limit; not part of make formal
PHASE_LIMIT ?= 5000000000
$(BUILD)/phase_cut.il: cut_completion.ys
formal-phase: $(BUILD)/phase_cut.il
	$(call run_completion_task,phase,phase,$(PHASE_LIMIT),phase$(comma) pass 2 to depth 500)

# the light job class, its bound and then a record at LateCount or later, which must be found
LIGHT_LIMIT ?= 4500000000
formal-light: $(BUILD)/light_cut.il
	$(call run_completion_task,light_bound,bound,$(LIGHT_LIMIT),light job bound,light.sby)
	$(call run_completion_task,light_late,late,$(LIGHT_LIMIT),light job record at LateCount,light.sby)

# the same on the one descriptor of LightPlaced
formal-light-placed: $(BUILD)/light_placed_cut.il
	$(call run_completion_task,light_placed_bound,placed_bound,$(LIGHT_LIMIT),placed light job bound,light.sby)
	$(call run_completion_task,light_placed_late,placed_late,$(LIGHT_LIMIT),placed light job record at LateCount,light.sby)

# flip-flop bits of the completion model with neither reset nor initial value, by instance
formal-undefined: $(BUILD)/completion_cut.il list_undefined.py
	yosys -q -p "read_rtlil $<; write_json $(BUILD)/completion_cut.json"
	python3 list_undefined.py $(BUILD)/completion_cut.json $(BUILD)/completion_undefined.txt

# elaborate once per model; clock gates become enables so that one clock drives the model
MODELS  := gate completion gate_inv gate_est phase light light_placed
HARNESS := $(wildcard *.sv)

$(MODELS:%=$(BUILD)/%.il): $(BUILD)/%.il: $(HARNESS) $(RTL) declock_memory.py Makefile
	@mkdir -p $(BUILD)
	cd $(ROOT)/rtl && yosys -q -l $(BUILD)/$*_elab.log -p "\
	  read_slang -D SYNTHESIS -D FORMAL -F ckd_top.f -F ../dv/macros/macros.f \
	    $(addprefix $(CURDIR)/,$(SOURCES) $($*_SOURCES)) --top fv_top $($*_PARAMS); \
	  hierarchy -top fv_top; proc; flatten; opt_clean; formalff -declockgate; opt_clean; \
	  write_rtlil $(BUILD)/$*_gated.il"
	python3 declock_memory.py $(BUILD)/$*_gated.il $@

# cut points, then only the cone of the properties is kept
$(MODELS:%=$(BUILD)/%_cut.il): $(BUILD)/%_cut.il: $(BUILD)/%.il cut_%.ys cone.ys
	cd $(CURDIR) && yosys -q -l $(BUILD)/$*_cut.log -p "read_rtlil $(BUILD)/$*.il; script cut_$*.ys; \
	  tee -q -o $(BUILD)/$*_cut_stat.txt stat; write_rtlil $@"

# the harness in simulation: a Verilator build per proof with that proof's parameters, random
# seeds per stall mode, every assertion and assumption checked, and the latency summary in
# $(SIM_BUILD)/latency.txt
SIM_BUILD      := $(ROOT)/build/formal_sim
SIM_SOURCES    := fv_axi_mem.sv fv_lite_script.sv fv_top.sv fv_gate_check.sv fv_gate_bind.sv \
	sim/fv_sim_tb.sv
SIM_SEEDS      ?= 40
SIM_GATE_SEEDS ?= 10
# Verilator optimization is off (-O0) because it took the build past 19 GB on this model
SIM_FLAGS      := --binary --timing --assert --timescale 1ns/1ps --x-assign unique \
	--x-initial unique -Wno-fatal -Wno-lint -Wno-style --top-module fv_sim_tb -O0
SIM_MACROS     := $(wildcard $(ROOT)/dv/macros/*.v $(ROOT)/dv/macros/*.f)
SIM_BINS       := $(SIM_BUILD)/completion/Vfv_sim_tb $(SIM_BUILD)/gate/Vfv_sim_tb \
	$(SIM_BUILD)/light/Vfv_sim_tb

sim: $(SIM_BINS)
	python3 sim/run_seeds.py --completion $(SIM_BUILD)/completion/Vfv_sim_tb \
	  --gate $(SIM_BUILD)/gate/Vfv_sim_tb --light $(SIM_BUILD)/light/Vfv_sim_tb \
	  --seeds $(SIM_SEEDS) --gate-seeds $(SIM_GATE_SEEDS) --out $(SIM_BUILD) $(SIM_OPTIONS)

$(SIM_BINS): $(SIM_BUILD)/%/Vfv_sim_tb: $(SIM_SOURCES) $(RTL) $(SIM_MACROS) Makefile
	@mkdir -p $(SIM_BUILD)
	verilator $(SIM_FLAGS) $(filter-out -GLateCount=%,$(subst -G ,-G,$($*_PARAMS))) \
	  -F $(ROOT)/rtl/ckd_top.f \
	  -F $(ROOT)/dv/macros/macros.f $(SIM_SOURCES) --Mdir $(SIM_BUILD)/$* -j 2 \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" > $(SIM_BUILD)/$*_build.log 2>&1 \
	  || { tail -20 $(SIM_BUILD)/$*_build.log; exit 1; }

# gate assertions with hand-written invariants
gate_inv_SOURCES := fv_gate_check.sv fv_gate_bind.sv fv_fifo_inv.sv fv_fifo_inv_bind.sv \
  fv_skid_inv.sv fv_skid_inv_bind.sv \
  fv_gate_inv.sv fv_gate_inv_bind.sv
gate_inv_PARAMS  := $(gate_PARAMS)
INV_TASKS ?= gate_inv gate_rest

formal-inv: $(BUILD)/gate_inv_cut.il
	@status=0; for task in $(INV_TASKS); do \
	  start=$$(date +%s); \
	  sby -f -d $(BUILD)/$$task gate_inv.sby $$task > $(BUILD)/$$task.log 2>&1; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if grep -q "DONE (PASS" $(BUILD)/$$task.log; then \
	    echo "PASS: top $$task, $${seconds} s"; \
	  else \
	    echo "FAIL: top $$task, $${seconds} s (see $(BUILD)/$$task.log)"; \
	    status=1; \
	  fi; \
	done; exit $$status

# the estimation streams, with the unit lemmas assumed and what gate_inv proves assumed
LEMMAS := ../fv_claim.sv ../ls/fv_ls_lemma.sv ../fint/fv_fint_lemma.sv \
  ../dmrs_gate/fv_dmrs_lemma.sv ../dma_grid/fv_gather_lemma.sv
gate_est_SOURCES := $(gate_inv_SOURCES) $(LEMMAS) fv_gate_lemmas.sv fv_gate_est.sv \
  fv_gate_est_bind.sv
gate_est_PARAMS  := $(gate_PARAMS)
EST_TASKS ?= est_chain est_order
# a cover task passes when bmc3 finds its witness failing, which is the handshake's trace
EST_COVERS ?= cover_grid_est cover_ls cover_slope cover_chan

$(BUILD)/gate_est.il: $(LEMMAS)

formal-est: $(BUILD)/gate_est_cut.il
	@status=0; for task in $(EST_TASKS); do \
	  start=$$(date +%s); \
	  sby -f -d $(BUILD)/$$task gate_est.sby $$task > $(BUILD)/$$task.log 2>&1; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if grep -q "DONE (PASS" $(BUILD)/$$task.log; then \
	    echo "PASS: top $$task, $${seconds} s"; \
	  else \
	    echo "FAIL: top $$task, $${seconds} s (see $(BUILD)/$$task.log)"; \
	    status=1; \
	  fi; \
	done; \
	for task in $(EST_COVERS); do \
	  start=$$(date +%s); \
	  sby -f -d $(BUILD)/$$task gate_est.sby $$task > $(BUILD)/$$task.log 2>&1; \
	  seconds=$$(( $$(date +%s) - start )); \
	  step=$$(sed -n 's/.*failed assertion .* step \([0-9]*\)$$/\1/p' $(BUILD)/$$task.log | head -1); \
	  if [ -n "$$step" ]; then \
	    echo "PASS: top $$task, reached in step $$step, $${seconds} s"; \
	  else \
	    echo "FAIL: top $$task, not reached, $${seconds} s (see $(BUILD)/$$task.log)"; \
	    status=1; \
	  fi; \
	done; exit $$status

clean:
	rm -rf $(BUILD) $(SIM_BUILD)
