# =============================================================================
# sched.sdc : command scheduler timing constraints, one 480 MHz clock
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
# ASAP7 libraries use picoseconds
set clk_period 2083

create_clock -name clk -period $clk_period [get_ports clk]

# As in the engine's constraints, setup keeps 50 ps for the jitter of the
# clock source and the on-chip variation that the flow does not derate, and
# hold keeps 20 ps for the variation of the skew between two registers.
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
# Registered ports
# -----------------------------------------------------------------------------
# The front end, command encoder, power manager, APB master and engine launch
# from and capture into their own flops on the same clock. Thirty percent of
# the period is budgeted for the outside logic on each side, as in the
# engine's constraints. The minimum of zero assumes a flop right at the port,
# the hardest hold case.
set io_max [expr {0.30 * $clk_period}]
set io_min 0

set_input_delay  -max $io_max -clock clk [all_inputs -no_clocks]
set_input_delay  -min $io_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# -----------------------------------------------------------------------------
# Combinational paths to and from the engine
# -----------------------------------------------------------------------------
# The late kill (from blocked) and the maintenance handshake (from the
# request port) cross the scheduler in one cycle to row_valid, maint_ready
# and the ACT monitor. The delays below replace the ones above on these
# ports and match the engine's constraints, so that each path through both
# blocks sums to one period:
#
#   blocked  16.5 % engine + 18.5 % scheduler + 65 % engine (ACT lane 0)
#   request  20 % engine   + 15 % scheduler   + 65 % engine (req_ready)
#
# row_valid keeps the 30 % output delay above, which leaves 53.5 % from
# blocked and 50 % from the request port.

# blocked and the request port leave the engine's registers, and its clock
# tree, clock-to-output delay and port buffers take about 300 ps at the slow
# corner. The engine's constraints hold them to these arrivals.
set blocked_in_max [expr {0.165 * $clk_period}]
set request_in_max [expr {0.20 * $clk_period}]

set_input_delay -max $blocked_in_max -clock clk [get_ports {blocked[*]}]
set_input_delay -min $io_min         -clock clk [get_ports {blocked[*]}]

set request_inputs [get_ports {
  maint_valid
  maint_urgent
  maint_cmd[*]
  maint_rank[*]
  maint_banks[*]
  maint_row[*]
}]

set_input_delay -max $request_in_max -clock clk $request_inputs
set_input_delay -min $io_min         -clock clk $request_inputs

# rst_n must leave a flop on this clock, such as the reset synchronizer's,
# within 10 % of the period. The engine's constraints assume the same. It
# gates maint_ready, the ACT monitor and the slot valids in the cycle it
# falls, because no port may accept a transfer while the logic behind it is
# in reset.
set reset_in_max [expr {0.10 * $clk_period}]

set_input_delay -max $reset_in_max -clock clk [get_ports rst_n]
set_input_delay -min $io_min       -clock clk [get_ports rst_n]

# The engine's constraints give its logic behind req_ready and the ACT lanes
# 65 % of the cycle, so these outputs must settle within the first 35 %.
set engine_out_max [expr {0.65 * $clk_period}]

set engine_outputs [get_ports {
  maint_ready
  act_valid
  act_rank[*]
  act_bank[*]
  act_row[*]
}]

set_output_delay -max $engine_out_max -clock clk $engine_outputs
set_output_delay -min $io_min         -clock clk $engine_outputs
