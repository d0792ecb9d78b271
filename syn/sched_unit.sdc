# =============================================================================
# sched_unit.sdc : scheduler unit layout constraints, one 480 MHz clock
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
# ASAP7 libraries use picoseconds
set clk_period 2083

# The hazard unit has no register and no clock port, so its paths are timed
# from and to a virtual clock of the same period.
set clock_ports [get_ports -quiet clk]

if {[llength $clock_ports] > 0} {
  create_clock -name clk -period $clk_period $clock_ports
} else {
  create_clock -name clk -period $clk_period
}

# -----------------------------------------------------------------------------
# Unit ports
# -----------------------------------------------------------------------------
# A unit port is an internal net of the block, driven by or driving another
# unit on the same clock. Thirty percent of the period is left on each side
# for the other unit's logic and the wire between them, as at the block's
# own ports. The minimum of zero assumes a flop right at the port.
set io_max [expr {0.30 * $clk_period}]
set io_min 0

set_input_delay  -max $io_max -clock clk [all_inputs -no_clocks]
set_input_delay  -min $io_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# -----------------------------------------------------------------------------
# Block ports on a unit
# -----------------------------------------------------------------------------
# Where a unit port is also a port of the block under the same name, it keeps
# the delays of the block's constraints: blocked after 10 % of the period,
# the maintenance request after 15 %, and maint_ready and the ACT monitor
# settled within the first 30 %. Units without these ports match nothing.
set blocked_in_max [expr {0.10 * $clk_period}]
set request_in_max [expr {0.15 * $clk_period}]
set engine_out_max [expr {0.70 * $clk_period}]

set blocked_inputs [get_ports -quiet {blocked[*]}]

set request_inputs [get_ports -quiet {
  maint_valid
  maint_urgent
  maint_cmd[*]
  maint_rank[*]
  maint_banks[*]
  maint_row[*]
}]

set engine_outputs [get_ports -quiet {
  maint_ready
  act_valid
  act_rank[*]
  act_bank[*]
  act_row[*]
}]

# rst_n leaves the reset synchronizer's flop and arrives like blocked, as in
# the block's constraints
set reset_inputs [get_ports -quiet rst_n]

if {[llength $reset_inputs] > 0} {
  set_input_delay -max $blocked_in_max -clock clk $reset_inputs
  set_input_delay -min $io_min         -clock clk $reset_inputs
}

if {[llength $blocked_inputs] > 0} {
  set_input_delay -max $blocked_in_max -clock clk $blocked_inputs
  set_input_delay -min $io_min         -clock clk $blocked_inputs
}

if {[llength $request_inputs] > 0} {
  set_input_delay -max $request_in_max -clock clk $request_inputs
  set_input_delay -min $io_min         -clock clk $request_inputs
}

if {[llength $engine_outputs] > 0} {
  set_output_delay -max $engine_out_max -clock clk $engine_outputs
  set_output_delay -min $io_min         -clock clk $engine_outputs
}
