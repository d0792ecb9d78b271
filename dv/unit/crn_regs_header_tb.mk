# =============================================================================
# crn_regs_header_tb.mk : C++ options of the register header testbench
# =============================================================================

# Every task with a delay is inlined into the one coroutine of the test, so
# the compiler spends minutes on it at -Os while the test runs for about a
# second. The whole model is compiled without optimization.
OPT_FAST = -O0
