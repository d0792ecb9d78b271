// =============================================================================
// crn_bank_guard_cover.sv : bank guard cover points
// =============================================================================

module crn_bank_guard_cover
  import crn_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [TOTAL_BANKS-1:0] window_q,
    input logic [  ACT_LANES-1:0] lane_spacing
);

  logic rst_n_q;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
  end

  // Engine reset in the first cycle, with a refresh window still open
  c_dr6_reset_in_window :
  cover property (@(posedge clk) !rst_n && rst_n_q && (|window_q));

  c_dr10_spacing :
  cover property (@(posedge clk) disable iff (!rst_n) |lane_spacing);

endmodule

bind crn_bank_guard crn_bank_guard_cover u_crn_bank_guard_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .window_q    (window_q),
    .lane_spacing(lane_spacing)
);
