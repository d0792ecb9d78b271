# =============================================================================
# flow.mk : gatesyn and Poppy steps of the Makefile
# =============================================================================

FLOW_DIR  := $(BUILD_DIR)/flow
SYNTH_SDC := syn/crn.sdc syn/crn_synth.sdc

# Command scheduler: one build, no macros, no parameter
SCHED_TOP       ?= crn_sched
SCHED_F         ?= rtl/sched.f
SCHED_SYNTH_SDC := syn/sched.sdc syn/sched_synth.sdc

.PHONY: elab elab-sched synth synth-sched test-sim test-long

# -----------------------------------------------------------------------------
# Elaboration check: no latch, loop, undriven or multiply driven net
# -----------------------------------------------------------------------------
elab: $(BUILDS:%=elab-%) elab-sched

elab-%:
	@mkdir -p $(FLOW_DIR)
	gatesyn lint --top $(TOP) -G TRACKER_EN=$(TRACKER_EN_$*) --rules chip --no-latches \
	  $(MACROS:%=--blackbox %) -f $(RTL_F_$*) $(MODELS_$*) 2>&1 | tee $(FLOW_DIR)/elab_$*.log
	@echo "elab $*: gatesyn lint --rules chip --no-latches passed"

elab-sched:
	@mkdir -p $(FLOW_DIR)
	gatesyn lint --top $(SCHED_TOP) --rules chip --no-latches \
	  -f $(SCHED_F) 2>&1 | tee $(FLOW_DIR)/elab_sched.log
	@echo "elab sched: gatesyn lint --rules chip --no-latches passed"

# -----------------------------------------------------------------------------
# Synthesis: ASAP7 slow corner, 480 MHz
# -----------------------------------------------------------------------------
synth: $(BUILDS:%=synth-%) synth-sched

synth-%:
	@[[ -n "$${FLOW_HOME:-}" ]] \
	  || { echo "synth $*: FLOW_HOME, the flow folder of OpenROAD-flow-scripts, is not set"; exit 1; }
	@mkdir -p $(FLOW_DIR)
	@rm -rf $(FLOW_DIR)/synth_$* $(FLOW_DIR)/synth_$*.rpt
	@echo "synth $*: gatesyn, log in $(FLOW_DIR)/synth_$*.log"
	@GATESYN_VERSION="$$(gatesyn --version | head -n 1)" \
	  gatesyn tools/synth.tcl $* $(TRACKER_EN_$*) $(RTL_F_$*) $(FLOW_DIR)/synth_$* \
	  $(FLOW_DIR)/synth_$*.rpt $(JOBS) $(SYNTH_SDC) > $(FLOW_DIR)/synth_$*.log 2>&1 \
	  || { tail -n 30 $(FLOW_DIR)/synth_$*.log; echo "synth $*: gatesyn failed"; exit 1; }
	@if grep 'SDC-002' $(FLOW_DIR)/synth_$*.log; then \
	  echo "synth $*: a constraint was not applied"; exit 1; fi
	@grep -q '^worst setup slack ' $(FLOW_DIR)/synth_$*.rpt \
	  || { echo "synth $*: no slack line in $(FLOW_DIR)/synth_$*.rpt"; exit 1; }
	@sed -n '1,/^area/p' $(FLOW_DIR)/synth_$*.rpt

# SYNTH_TOP names the scheduler's top, so the TRACKER_EN word is left as -
synth-sched:
	@[[ -n "$${FLOW_HOME:-}" ]] \
	  || { echo "synth sched: FLOW_HOME, the flow folder of OpenROAD-flow-scripts, is not set"; exit 1; }
	@mkdir -p $(FLOW_DIR)
	@rm -rf $(FLOW_DIR)/synth_sched $(FLOW_DIR)/synth_sched.rpt
	@echo "synth sched: gatesyn, log in $(FLOW_DIR)/synth_sched.log"
	@GATESYN_VERSION="$$(gatesyn --version | head -n 1)" SYNTH_TOP=$(SCHED_TOP) \
	  gatesyn tools/synth.tcl sched - $(SCHED_F) $(FLOW_DIR)/synth_sched \
	  $(FLOW_DIR)/synth_sched.rpt $(JOBS) $(SCHED_SYNTH_SDC) > $(FLOW_DIR)/synth_sched.log 2>&1 \
	  || { tail -n 30 $(FLOW_DIR)/synth_sched.log; echo "synth sched: gatesyn failed"; exit 1; }
	@if grep 'SDC-002' $(FLOW_DIR)/synth_sched.log; then \
	  echo "synth sched: a constraint was not applied"; exit 1; fi
	@grep -q '^worst setup slack ' $(FLOW_DIR)/synth_sched.rpt \
	  || { echo "synth sched: no slack line in $(FLOW_DIR)/synth_sched.rpt"; exit 1; }
	@sed -n '1,/^area/p' $(FLOW_DIR)/synth_sched.rpt

# -----------------------------------------------------------------------------
# Test list on Poppy
# -----------------------------------------------------------------------------
test-sim:
	dv/run_tests.sh tools/poppy_tests.sh

# The 64 ms acceptance tests run 30,720,000 cycles each, which the simulator
# finishes several times faster than Verilator
test-long:
	TEST_LIST=dv/tests/long.txt KNOWN_ISSUES=/dev/null TEST_OUT=$(BUILD_DIR)/tests/long \
	  TEST_TIMEOUT=2400 \
	  dv/run_tests.sh tools/poppy_tests.sh

# -----------------------------------------------------------------------------
# Layout: gatesyn, then laypnr under OpenROAD-flow-scripts, then eqcheck
# -----------------------------------------------------------------------------
# The base build is laid out whole. The tracker build, above the size that
# the flow takes whole, is laid out unit by unit: the table pipeline of one
# rank with its register-file macros, and the victim generator of one rank.
# doc/layout.rst gives the reasons.
PNR_RUNS   := base trk_pipe vrr_gen
PNR_DIR    := $(BUILD_DIR)/pnr
PNR_CONFIG := syn/pnr/config.mk
LAYPNR     ?= $(shell command -v laypnr)

PNR_TOP_base         := crn_rfm_engine
PNR_TOP_trk_pipe     := crn_trk_pipe
PNR_TOP_vrr_gen      := crn_vrr_gen
PNR_UNIT_base        :=
PNR_UNIT_trk_pipe    := crn_trk_pipe
PNR_UNIT_vrr_gen     := crn_vrr_gen
PNR_F_base           := $(BASE_F)
PNR_F_trk_pipe       := $(TRACKER_F)
PNR_F_vrr_gen        := $(TRACKER_F)
PNR_MACROS_base      :=
PNR_MACROS_trk_pipe  := $(MACROS)
PNR_MACROS_vrr_gen   :=
PNR_TRACKER_base     := 0
PNR_TRACKER_trk_pipe := 1
PNR_TRACKER_vrr_gen  := 1

# The base build's outputs leave from registers with 16.5 % and 20 % of the
# period (section 2.1 of the interface specification), so its clock tree may
# bring those registers' clocks forward by up to 10 % of the period where
# their input paths have slack to give (doc/layout.rst section 1)
PNR_USEFUL_SKEW_base := 10%

# The command scheduler (crn_sched), far above the size that the flow takes
# whole, is laid out unit by unit from syn/sched_unit.sdc, each unit behind a
# layout wrapper of syn/pnr/sched/ that gives its interfaces flat ports. The
# queues run at 16 entries through DEPTH. The bank table has no size
# parameter and is not laid out. doc/sched/layout.rst gives the reasons.
# The two longest runs are listed first. Under make -j the order in which
# the layouts start is make's own, and it did not follow this list.
PNR_SCHED_RUNS := sched_rq16 sched_wq16 sched_pick sched_hazard sched_regs \
                  sched_maint sched_issue
PNR_SCHED_UNITS := pick hazard regs maint issue

$(foreach u,$(PNR_SCHED_UNITS),$(eval PNR_TOP_sched_$(u) := crn_sched_$(u)_flat))
PNR_TOP_sched_rq16    := crn_sched_queue_flat
PNR_TOP_sched_wq16    := crn_sched_queue_flat
PNR_PARAMS_sched_rq16 := DEPTH=16 WRITE=0
PNR_PARAMS_sched_wq16 := DEPTH=16 WRITE=1

# The hazard unit holds no register, so its check names no clock
PNR_CLOCKS_sched_hazard := none

# Core utilization of the units whose ports, not cells, set the die
PNR_UTIL_sched_pick   := 8
PNR_UTIL_sched_hazard := 10
PNR_UTIL_sched_maint  := 8
PNR_UTIL_sched_rq16   := 30
PNR_UTIL_sched_wq16   := 30

$(foreach r,$(PNR_SCHED_RUNS), \
  $(eval PNR_UNIT_$(r)      := $(PNR_TOP_$(r))) \
  $(eval PNR_TRACKER_$(r)   := -) \
  $(eval PNR_F_$(r)         := $(SCHED_F)) \
  $(eval PNR_WRAP_$(r)      := syn/pnr/sched/$(PNR_TOP_$(r)).sv) \
  $(eval PNR_SDC_$(r)       := syn/sched_unit.sdc) \
  $(eval PNR_PIN_TRACKS_$(r) := 1) \
  $(eval PNR_SYNTH_SDC_$(r) := syn/sched_unit.sdc syn/sched_unit_synth.sdc))

# Per-run settings left unset take the engine's
pnr_sdc       = $(or $(PNR_SDC_$(1)),syn/crn.sdc)
pnr_synth_sdc = $(or $(PNR_SYNTH_SDC_$(1)),$(SYNTH_SDC))
pnr_clocks    = $(filter-out none,$(or $(PNR_CLOCKS_$(1)),clk))
pnr_files     = $(if $(PNR_WRAP_$(1)),$(PNR_DIR)/$(1)/files.f,$(PNR_F_$(1)))

# Slow-corner Liberty files of the equivalence check, unpacked
EQ_LIBS := $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)

.PHONY: pnr pnr-sched pnr-report netlist-checks

# Every run is checked and proved even when another one misses
pnr: $(PNR_RUNS:%=pnr-layout-%)
	$(MAKE) -k pnr-report $(PNR_RUNS:%=pnr-eq-%)

pnr-sched: $(PNR_SCHED_RUNS:%=pnr-layout-%)
	$(MAKE) -k pnr-report PNR_REPORT_RUNS="$(PNR_SCHED_RUNS)" $(PNR_SCHED_RUNS:%=pnr-eq-%)

PNR_REPORT_RUNS ?= $(PNR_RUNS)

pnr-report:
	python3 syn/pnr/figures.py $(foreach r,$(PNR_REPORT_RUNS),$(r)=$(PNR_DIR)/$(r)/flow/reports/asap7/$(r)/base)

# A run with a layout wrapper reads its block's file list and the wrapper
pnr-synth-%:
	@[[ -n "$${FLOW_HOME:-}" ]] || { echo "pnr $*: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(PNR_DIR)/$*/synth && mkdir -p $(PNR_DIR)/$*
	@$(if $(PNR_WRAP_$*),cat $(PNR_F_$*) > $(PNR_DIR)/$*/files.f \
	  && echo $(PNR_WRAP_$*) >> $(PNR_DIR)/$*/files.f,true)
	@echo "pnr $*: gatesyn, log in $(PNR_DIR)/$*/synth.log"
	@start=$$(date +%s); \
	  GATESYN_VERSION="$$(gatesyn --version | head -n 1)" SYNTH_TOP=$(PNR_UNIT_$*) \
	  SYNTH_PARAMS="$(PNR_PARAMS_$*)" SYNTH_STAGES=$(abspath $(PNR_DIR)/$*/synth/stages) \
	  gatesyn tools/synth.tcl $* $(PNR_TRACKER_$*) $(call pnr_files,$*) $(PNR_DIR)/$*/synth \
	  $(PNR_DIR)/$*/synth.rpt $(JOBS) $(call pnr_synth_sdc,$*) > $(PNR_DIR)/$*/synth.log 2>&1 \
	  || { tail -n 30 $(PNR_DIR)/$*/synth.log; echo "pnr $*: gatesyn failed"; exit 1; }; \
	  echo "pnr $*: synthesis took $$(( $$(date +%s) - start )) s"
	@if grep 'SDC-002' $(PNR_DIR)/$*/synth.log; then \
	  echo "pnr $*: a constraint was not applied"; exit 1; fi
	@sed -n '1,/^area/p' $(PNR_DIR)/$*/synth.rpt

# Every stage is redone on each call: a layout run starts from its netlist.
# The flow's own Makefile names a stage's .sdc as a target without a rule,
# so it stops under make -j. Its stages therefore run one after another
# (-j1), while make -j can still run several layouts side by side.
pnr-layout-%: pnr-synth-%
	@[[ -x "$(LAYPNR)" ]] || { echo "pnr $*: laypnr not found"; exit 1; }
	@rm -rf $(PNR_DIR)/$*/flow && mkdir -p $(PNR_DIR)/$*/flow
	@echo "pnr $*: laypnr under OpenROAD-flow-scripts, log in $(PNR_DIR)/$*/flow.log"
	@start=$$(date +%s); \
	  $(MAKE) -j1 -C $(PNR_DIR)/$*/flow -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(abspath $(PNR_DIR)/$*/flow) \
	  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(JOBS) \
	  PNR_RUN=$* PNR_TOP=$(PNR_TOP_$*) PNR_MACROS="$(PNR_MACROS_$*)" \
	  PNR_NETLIST=$(abspath $(PNR_DIR)/$*/synth/netlist.v) \
	  PNR_SDC=$(abspath $(call pnr_sdc,$*)) PNR_UTILIZATION=$(PNR_UTIL_$*) \
	  PNR_PIN_TRACKS=$(PNR_PIN_TRACKS_$*) PNR_USEFUL_SKEW=$(PNR_USEFUL_SKEW_$*) \
	  > $(PNR_DIR)/$*/flow.log 2>&1 \
	  || { tail -n 40 $(PNR_DIR)/$*/flow.log; echo "pnr $*: layout flow failed"; exit 1; }; \
	  echo "pnr $*: layout took $$(( $$(date +%s) - start )) s"
	@echo "pnr $*: layout done, judged by make pnr-report"

# eqcheck runs in the real folder, with its inputs one folder below. The
# macros are boxes of both designs, so their Liberty file stays out.
comma := ,
space := $(subst ,, )
pnr_clock_list = $(subst $(space),$(comma)$(space),$(strip $(foreach c,$(call pnr_clocks,$(1)),'$(c)')))

pnr-eq-%:
	@rm -rf $(PNR_DIR)/$*/eq && mkdir -p $(PNR_DIR)/$*/eq/in
	@cd $(PNR_DIR)/$*/eq/in && cp $(abspath $(PNR_DIR)/$*/flow/results/asap7/$*/base/6_final.v) net.v \
	  && cp -r $(abspath $(PNR_DIR)/$*/synth/stages) stages \
	  && for lib in $(EQ_LIBS); do \
	       name=$$(basename $$lib .gz); \
	       if [[ $$lib == *.gz ]]; then gzip -dc $$lib > $$name; else cp $$lib $$name; fi; done
	gatesyn ref --top $(PNR_TOP_$*) $(if $(PNR_UNIT_$*),,-G TRACKER_EN=$(PNR_TRACKER_$*)) \
	  $(PNR_PARAMS_$*:%=-G %) \
	  $(PNR_MACROS_$*:%=--blackbox %) --findings $(PNR_DIR)/$*/eq/in/findings.txt \
	  -o $(PNR_DIR)/$*/eq/in/ref.v -f $(call pnr_files,$*) $(if $(PNR_MACROS_$*),$(MACRO_MODELS)) > $(PNR_DIR)/$*/eq/ref.log 2>&1 \
	  || { tail -n 20 $(PNR_DIR)/$*/eq/ref.log; echo "pnr $*: reference not written"; exit 1; }
	@cd $(PNR_DIR)/$*/eq && { \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(PNR_TOP_$*)'"; \
	  echo "verilog_design2_top: '$(PNR_TOP_$*)'"; \
	  echo "liberty_files: [$$(ls in/*.lib | sed 's/.*/'"'"'&'"'"'/' | paste -sd, -)]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: [$(call pnr_clock_list,$*)]"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: 1800"; \
	  echo "threads: $(JOBS)"; \
	  echo "report_json: eq_report.json"; \
	  } > job.yaml
	@echo "pnr $*: eqcheck, log in $(PNR_DIR)/$*/eq/eq.log"
	@cd $(PNR_DIR)/$*/eq && status=0 && start=$$(date +%s) \
	  && { eqcheck --config job.yaml > eq.log 2>&1 || status=$$?; }; \
	  tail -n 5 eq.log; \
	  echo "pnr $*: equivalence check took $$(( $$(date +%s) - start )) s"; \
	  if [[ $$status -eq 0 ]]; then echo "pnr $*: routed netlist equal to the RTL"; \
	  else echo "pnr $*: equivalence not proved (exit $$status)"; exit 1; fi

# -----------------------------------------------------------------------------
# Netlist checks on Poppy: a top-level test and the start from X
# -----------------------------------------------------------------------------
# The synthesized netlist of the base build (make synth) is renamed so that
# the wrapper in dv/gate/ stands in for the RTL top. Registers of the netlist
# start at X with the platform's cell models and no specify blocks.
GATE_DIR     := $(BUILD_DIR)/gate
GATE_NETLIST := $(FLOW_DIR)/synth_base/netlist.v
GATE_CELLS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
GATE_TEST    ?= deadline_ab_short
GATE_SEED    ?= 1
POPPY_GATE    = poppy sim --timescale 1ns/1ps -nospecify $(GATE_DIR)/netlist.v $(GATE_CELLS)

.PHONY: gate-netlist gate-test gate-xstart

netlist-checks: gate-test gate-xstart

gate-netlist:
	@[[ -f $(GATE_NETLIST) ]] || $(MAKE) synth-base
	@[[ -n "$(GATE_CELLS)" ]] || { echo "gate: no ASAP7 cell models under FLOW_HOME"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@sed 's/^module $(TOP)(/module $(TOP)_netlist(/' $(GATE_NETLIST) > $(GATE_DIR)/netlist.v
	@grep -q '^module $(TOP)_netlist(' $(GATE_DIR)/netlist.v \
	  || { echo "gate: no module $(TOP) in $(GATE_NETLIST)"; exit 1; }

gate-test: gate-netlist
	@echo "gate-test: $(GATE_TEST) seed $(GATE_SEED) on the base netlist, log in $(GATE_DIR)/test.log"
	@status=0; $(POPPY_GATE) -f dv/gate/gate.f --top crn_tb --seed $(GATE_SEED) \
	  +TEST=$(GATE_TEST) +SEED=$(GATE_SEED) > $(GATE_DIR)/test.log 2>&1 || status=$$?; \
	  grep -E '^TEST ' $(GATE_DIR)/test.log || true; \
	  if [[ $$status -eq 0 ]] && grep -q '^TEST $(GATE_TEST) PASSED' $(GATE_DIR)/test.log; then \
	    echo "gate-test: passed"; else tail -n 20 $(GATE_DIR)/test.log; echo "gate-test: FAILED"; exit 1; fi

gate-xstart: gate-netlist
	@echo "gate-xstart: base netlist from X, log in $(GATE_DIR)/xstart.log"
	@status=0; $(POPPY_GATE) -f dv/gate/xstart.f --top crn_xstart_tb --seed 1 \
	  > $(GATE_DIR)/xstart.log 2>&1 || status=$$?; \
	  if [[ $$status -eq 0 ]] && grep -q '^TEST xstart PASSED' $(GATE_DIR)/xstart.log; then \
	    echo "gate-xstart: every control output known after reset"; \
	  else tail -n 20 $(GATE_DIR)/xstart.log; echo "gate-xstart: FAILED"; exit 1; fi
