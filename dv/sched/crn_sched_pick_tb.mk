# =============================================================================
# crn_sched_pick_tb.mk : C++ options of the queue-with-pick testbench
# =============================================================================

# A coverage build is compiled without optimization, as the top-level
# testbench's is
ifeq ($(COVERAGE),1)
OPT_FAST = -O0
endif
