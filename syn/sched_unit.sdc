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

# The block's margins: setup keeps 50 ps for the jitter of the clock source
# and the on-chip variation that the flow does not derate, and hold keeps
# 20 ps for the variation of the skew between two registers.
set setup_uncertainty 50
set hold_uncertainty  20

set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold  $hold_uncertainty  [get_clocks clk]

# -----------------------------------------------------------------------------
# Port drive and load
# -----------------------------------------------------------------------------
# Every input is driven by a BUFx2, which stands for the other unit's cell
# behind it as it stands for the neighbouring block's port buffer
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]

# A unit output sees a BUFx2 input (0.51 fF) and about 10 um of wire
# (0.16 fF/um), as a block output does
set_load -pin_load 2.0 [all_outputs]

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
# the delays of the block's constraints: blocked after 16.5 % of the period,
# the maintenance request after 20 %, rst_n after 10 %, and maint_ready and
# the ACT monitor settled within the first 35 %. The engine's constraints
# hold its side to the same budgets. Units without these ports match nothing.
set blocked_in_max [expr {0.165 * $clk_period}]
set request_in_max [expr {0.20 * $clk_period}]
set reset_in_max   [expr {0.10 * $clk_period}]
set engine_out_max [expr {0.65 * $clk_period}]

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

# rst_n must leave a flop on this clock, as in the block's constraints
set reset_inputs [get_ports -quiet rst_n]

if {[llength $reset_inputs] > 0} {
  set_input_delay -max $reset_in_max -clock clk $reset_inputs
  set_input_delay -min $io_min       -clock clk $reset_inputs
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
