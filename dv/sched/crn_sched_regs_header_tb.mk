# =============================================================================
# crn_sched_regs_header_tb.mk : C++ options of the register header testbench
# =============================================================================

# Every task with a delay is inlined into the one coroutine of the test, which
# grows to about 16 MB of C++. At -Os the compiler spent over 800 s of
# processor time on it, while the test runs for a fraction of a second, so
# the whole model is compiled without optimization.
OPT_FAST = -O0
