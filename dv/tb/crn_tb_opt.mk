# =============================================================================
# crn_tb_opt.mk : C++ optimization of the top-level testbench build
# =============================================================================

# Model and run-time library at -O2 with link-time optimization. Every
# assertion asks the run-time library twice whether it is enabled, and only
# the link can inline that call and fold it to one mask test. -O2 also
# inlines Verilator's small arithmetic helpers, which -Os leaves as calls.
# The model's code is then generated at the link, in parallel jobs.
OPT_FAST   = -O2 -flto
OPT_GLOBAL = -O2 -flto
LDFLAGS   += -O2 -flto=auto

# The test sequences become one coroutine of about 180,000 lines. At -Os the
# compiler spends minutes on it on one core, while the simulation spends
# little time in it, so the test classes are compiled at -O0 and outside the
# link-time optimization. The precompiled header is built with the model's options and
# would be refused, so these files read the header itself.
Vcrn_tb_crn_tb_tests%.o: OPT_FAST = -O0
Vcrn_tb_crn_tb_tests%.o: VK_PCH_I_FAST = -include Vcrn_tb__pch.h
