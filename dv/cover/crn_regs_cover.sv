// =============================================================================
// crn_regs_cover.sv : register, commit and error cover points
// =============================================================================

module crn_regs_cover
  import crn_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  shadow_write,
    input logic [ NUM_RANKS-1:0] window_open,
    input logic [ NUM_RANKS-1:0] commit_load,
    input logic [ NUM_RANKS-1:0] pending_q,
    input logic                  req_valid,
    input logic [NUM_ERRORS-1:0] raise
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Register writes against refresh in flight
  // ---------------------------------------------------------------------------
  c_reg_write_inflight :
  cover property (shadow_write && (|window_open));

  c_commit_in_window :
  cover property (|(commit_load & window_open));

  c_commit_boundary_waiting :
  cover property ((|(commit_load & pending_q)) && req_valid);

  // ---------------------------------------------------------------------------
  // Error bits
  // ---------------------------------------------------------------------------
  c_err_act_blocked :
  cover property (raise[ERR_ACT_BLOCKED]);

  c_err_act_same_rank :
  cover property (raise[ERR_ACT_SAME_RANK]);

  c_err_act_spacing :
  cover property (raise[ERR_ACT_SPACING]);

  c_err_act_rank_off :
  cover property (raise[ERR_ACT_RANK_OFF]);

  c_err_late_refresh :
  cover property (raise[ERR_LATE_REFRESH]);

  c_err_urgent_late :
  cover property (raise[ERR_URGENT_LATE]);

endmodule

bind crn_regs crn_regs_cover u_crn_regs_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .shadow_write(|write_en[SEL_ROW_MAX:SEL_TREFI]),
    .window_open (rank.window_open),
    .commit_load (commit_load),
    .pending_q   (pending_q),
    .req_valid   (issue.req_valid),
    .raise       (raise)
);
