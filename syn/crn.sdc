# =============================================================================
# crn.sdc : Cornet-RFM timing constraints, one 480 MHz clock
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
# ASAP7 libraries use picoseconds
set clk_period 2083

create_clock -name clk -period $clk_period [get_ports clk]

# Layout times the built tree, so these cover what it does not model. Setup
# keeps 50 ps (2.4 % of the period) for the cycle jitter of the clock source,
# about 20 ps, and for on-chip variation, which the flow does not derate.
# Hold keeps 20 ps for the variation of the skew between two registers.
set setup_uncertainty 50
set hold_uncertainty  20

set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold  $hold_uncertainty  [get_clocks clk]

# -----------------------------------------------------------------------------
# Port drive and load
# -----------------------------------------------------------------------------
# Every input is driven by a BUFx2, the buffer the flow puts at each output
# port of the neighbouring block
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]

# Every output sees the neighbour's BUFx2 input (0.51 fF) and about 10 um
# of wire between the blocks (0.16 fF/um)
set_load -pin_load 2.0 [all_outputs]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# The scheduler, power manager and APB master sit on the same clock and launch
# from and capture into their own flops, so a port sees the other block's
# clock-to-output and wiring on one side of the cycle. Thirty percent of the
# period is budgeted for that outside logic. The ports that the scheduler
# reaches through its own logic in the same cycle are budgeted below. The
# minimum of zero assumes a launching flop right at the port, the hardest
# hold case.
set io_max [expr {0.30 * $clk_period}]
set io_min 0

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $io_max -clock clk $data_inputs
set_input_delay  -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# -----------------------------------------------------------------------------
# Paths through the scheduler
# -----------------------------------------------------------------------------
# Two paths cross both blocks in one cycle: blocked through the scheduler's
# late kill into the ACT lanes, and the request through its handshake compare
# into req_ready. The delays below replace the ones above on these ports and
# match the scheduler's constraints, so that each path sums to one period:
#
#   blocked  16.5 % engine + 18.5 % scheduler + 65 % engine (ACT lanes)
#   req_*    20 % engine   + 15 % scheduler   + 65 % engine (req_ready)
#
# A registered output is valid only after the clock tree, the clock-to-output
# delay and the port buffer, about 300 ps at the slow corner, so blocked and
# the request port cannot arrive before about 15 % of the period.
set blocked_out_max [expr {(1.0 - 0.165) * $clk_period}]
set request_out_max [expr {(1.0 - 0.20) * $clk_period}]
set lane_in_max     [expr {0.35 * $clk_period}]

# The tracker's unit runs have none of these ports and match nothing
set blocked_outputs [get_ports -quiet {blocked[*]}]

set request_outputs [get_ports -quiet {
  req_valid
  req_urgent
  req_cmd[*]
  req_rank[*]
  req_banks[*]
  req_row[*]
}]

set lane_inputs [get_ports -quiet {
  req_ready
  act_valid[*]
  act_rank[*]
  act_bank[*]
  act_row[*]
}]

if {[llength $blocked_outputs] > 0} {
  set_output_delay -max $blocked_out_max -clock clk $blocked_outputs
}

if {[llength $request_outputs] > 0} {
  set_output_delay -max $request_out_max -clock clk $request_outputs
}

if {[llength $lane_inputs] > 0} {
  set_input_delay -max $lane_in_max -clock clk $lane_inputs
}

# rst_n must come from a flop on this clock, as the scheduler's constraints
# also assume. req_valid is gated by it, so the gate has 10 % of the period.
set reset_in_max [expr {0.10 * $clk_period}]

set_input_delay -max $reset_in_max -clock clk [get_ports rst_n]
