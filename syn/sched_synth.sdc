# =============================================================================
# sched_synth.sdc : scheduler exceptions that hold only before placement
# =============================================================================

# Read after sched.sdc by synthesis only. The synchronous reset reaches every
# control register and stays unbuffered until placement, so its fan-out would
# set the slack of the whole block. It is timed again in layout, where the
# tree has been built.
set_false_path -from [get_ports rst_n]

# Synthesis times an ideal clock, so setup keeps 30 ps for the skew of the
# tree that layout builds on top of the 50 ps that layout keeps
set_clock_uncertainty -setup 80 [get_clocks clk]
