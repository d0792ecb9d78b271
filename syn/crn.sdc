# =============================================================================
# crn.sdc : Cornet-RFM timing constraints, one 480 MHz clock
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
# ASAP7 libraries use picoseconds
set clk_period 2083

create_clock -name clk -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# The scheduler, power manager and APB master sit on the same clock and launch
# from and capture into their own flops, so a port sees the other block's
# clock-to-output and wiring on one side of the cycle. Thirty percent of the
# period is budgeted for that outside logic, which leaves the engine 70 % for
# the two port-to-register paths the architecture allows (ACT lanes and
# req_ready into the blocked mask and the handshake). The minimum of zero
# assumes a launching flop right at the port, the hardest hold case.
set io_max [expr {0.30 * $clk_period}]
set io_min 0

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $io_max -clock clk $data_inputs
set_input_delay  -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]
