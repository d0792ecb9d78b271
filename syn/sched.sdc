# =============================================================================
# sched.sdc : command scheduler timing constraints, one 480 MHz clock
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
# ASAP7 libraries use picoseconds
set clk_period 2083

create_clock -name clk -period $clk_period [get_ports clk]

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
# ports. Within the cycle they leave the scheduler 20 % of the period from
# blocked and 15 % from the request port to maint_ready and the ACT monitor,
# and 60 % and 55 % to row_valid.

# blocked leaves the engine straight from its bank guard's registers, so it
# arrives one clock-to-output and one wire after the edge.
set blocked_in_max [expr {0.10 * $clk_period}]

set_input_delay -max $blocked_in_max -clock clk [get_ports {blocked[*]}]
set_input_delay -min $io_min         -clock clk [get_ports {blocked[*]}]

# rst_n leaves the reset synchronizer's flop, so it arrives like blocked.
# It gates maint_ready, the ACT monitor and the slot valids in the cycle it
# falls, because no port may accept a transfer while the logic behind it is
# in reset.
set_input_delay -max $blocked_in_max -clock clk [get_ports rst_n]
set_input_delay -min $io_min         -clock clk [get_ports rst_n]

# The request port leaves the engine's arbiter registers, which also feed the
# arbiter's own candidate compares, so their fan-out makes it later than
# blocked.
set request_in_max [expr {0.15 * $clk_period}]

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

# The engine's constraints give its logic behind req_ready and ACT lane 0
# 70 % of the cycle, so these outputs must settle within the first 30 %.
set engine_out_max [expr {0.70 * $clk_period}]

set engine_outputs [get_ports {
  maint_ready
  act_valid
  act_rank[*]
  act_bank[*]
  act_row[*]
}]

set_output_delay -max $engine_out_max -clock clk $engine_outputs
set_output_delay -min $io_min         -clock clk $engine_outputs
