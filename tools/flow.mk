# =============================================================================
# flow.mk : gatesyn and Poppy steps of the Makefile
# =============================================================================

FLOW_DIR  := $(BUILD_DIR)/flow
SYNTH_SDC := syn/crn.sdc syn/crn_synth.sdc

.PHONY: elab synth test-sim test-long

# -----------------------------------------------------------------------------
# Elaboration check: no latch, loop, undriven or multiply driven net
# -----------------------------------------------------------------------------
elab: $(BUILDS:%=elab-%)

elab-%:
	@mkdir -p $(FLOW_DIR)
	gatesyn lint --top $(TOP) -G TRACKER_EN=$(TRACKER_EN_$*) --rules chip --no-latches \
	  $(MACROS:%=--blackbox %) -f $(RTL_F_$*) $(MODELS_$*) 2>&1 | tee $(FLOW_DIR)/elab_$*.log
	@echo "elab $*: gatesyn lint --rules chip --no-latches passed"

# -----------------------------------------------------------------------------
# Synthesis: ASAP7 slow corner, 480 MHz
# -----------------------------------------------------------------------------
synth: $(BUILDS:%=synth-%)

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
