# =============================================================================
# sched_unit_synth.sdc : unit exceptions that hold only before placement
# =============================================================================

# Read after sched_unit.sdc by synthesis only, for the reason given in
# sched_synth.sdc: the reset stays unbuffered until placement. The hazard
# unit has no reset port.
set reset_ports [get_ports -quiet rst_n]

if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

# Synthesis times an ideal clock, so setup keeps 30 ps for the skew of the
# tree that layout builds on top of the 50 ps that layout keeps
set_clock_uncertainty -setup 80 [get_clocks clk]
