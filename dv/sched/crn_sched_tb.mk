# =============================================================================
# crn_sched_tb.mk : C++ options of the scheduler top-level testbench
# =============================================================================

# The test sequences become one coroutine of about 100,000 lines, on which
# the compiler spends minutes at -Os while the runs spend little time in it.
# They are compiled at -O0, and the model at the default -Os. The precompiled
# header is built with the model's options and would be refused, so these
# files read the header itself.
Vcrn_sched_tb_crn_sched_tb_tests%.o: OPT_FAST = -O0
Vcrn_sched_tb_crn_sched_tb_tests%.o: VK_PCH_I_FAST = -include Vcrn_sched_tb__pch.h

# A coverage build is compiled without optimization. At -Os its counters made
# the model's files take several times the processor time of the plain build,
# more than the slower runs give back.
ifeq ($(COVERAGE),1)
OPT_FAST = -O0
endif
