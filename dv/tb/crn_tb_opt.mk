# =============================================================================
# crn_tb_opt.mk : C++ optimization of the top-level testbench build
# =============================================================================

# The test sequences become one coroutine, and the tracker device model one
# cycle function, each of about 100,000 lines. At -Os the compiler spends
# minutes on each on one core, while the simulation spends little time in
# them, so their classes are compiled at -O0. The precompiled header is built
# at -Os and would be refused, so these files read the header itself.
Vcrn_tb_crn_tb_tests%.o: OPT_FAST = -O0
Vcrn_tb_crn_tb_tests%.o: VK_PCH_I_FAST = -include Vcrn_tb__pch.h
