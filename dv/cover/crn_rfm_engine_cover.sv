// =============================================================================
// crn_rfm_engine_cover.sv : issued commands by rate and mode, reset
// =============================================================================

module crn_rfm_engine_cover
  import crn_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 hs,
    input cmd_e                 cmd,
    input logic                 rate,
    input logic                 per_bank,
    input logic [ACT_LANES-1:0] act_valid,
    input logic                 any_active
);

  default clocking cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Each command at each rate and in each refresh mode
  // ---------------------------------------------------------------------------
  // Rate and mode are those of the target rank in the handshake cycle. REFab
  // belongs to all-bank mode and REFsb to per-bank mode, so the two are not
  // crossed with the other mode.
`define CRN_ISSUE_COVER(NAME, CMD, RATE, MODE) \
  NAME : cover property (disable iff (!rst_n) hs && (cmd == CMD) && (rate == RATE) \
                         && (per_bank == MODE));

  `CRN_ISSUE_COVER(c_issue_refab_1x_ab, CMD_REFAB, 1'b0, 1'b0)
  `CRN_ISSUE_COVER(c_issue_refab_2x_ab, CMD_REFAB, 1'b1, 1'b0)
  `CRN_ISSUE_COVER(c_issue_refsb_1x_pb, CMD_REFSB, 1'b0, 1'b1)
  `CRN_ISSUE_COVER(c_issue_refsb_2x_pb, CMD_REFSB, 1'b1, 1'b1)
  `CRN_ISSUE_COVER(c_issue_rfmab_1x_ab, CMD_RFMAB, 1'b0, 1'b0)
  `CRN_ISSUE_COVER(c_issue_rfmab_2x_ab, CMD_RFMAB, 1'b1, 1'b0)
  `CRN_ISSUE_COVER(c_issue_rfmab_1x_pb, CMD_RFMAB, 1'b0, 1'b1)
  `CRN_ISSUE_COVER(c_issue_rfmab_2x_pb, CMD_RFMAB, 1'b1, 1'b1)
  `CRN_ISSUE_COVER(c_issue_rfmsb_1x_ab, CMD_RFMSB, 1'b0, 1'b0)
  `CRN_ISSUE_COVER(c_issue_rfmsb_2x_ab, CMD_RFMSB, 1'b1, 1'b0)
  `CRN_ISSUE_COVER(c_issue_rfmsb_1x_pb, CMD_RFMSB, 1'b0, 1'b1)
  `CRN_ISSUE_COVER(c_issue_rfmsb_2x_pb, CMD_RFMSB, 1'b1, 1'b1)
  `CRN_ISSUE_COVER(c_issue_vrr_1x_ab, CMD_VRR, 1'b0, 1'b0)
  `CRN_ISSUE_COVER(c_issue_vrr_2x_ab, CMD_VRR, 1'b1, 1'b0)
  `CRN_ISSUE_COVER(c_issue_vrr_1x_pb, CMD_VRR, 1'b0, 1'b1)
  `CRN_ISSUE_COVER(c_issue_vrr_2x_pb, CMD_VRR, 1'b1, 1'b1)

`undef CRN_ISSUE_COVER

  // ---------------------------------------------------------------------------
  // Reset under traffic
  // ---------------------------------------------------------------------------
  logic rst_n_q;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
  end

  c_reset_under_traffic :
  cover property (!rst_n && rst_n_q && any_active && (|act_valid));

endmodule

bind crn_rfm_engine crn_rfm_engine_cover u_crn_rfm_engine_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .hs        (issue_bus.hs),
    .cmd       (issue_bus.req_cmd),
    .rate      (rate_2x_q[issue_bus.req_rank]),
    .per_bank  (cfg_bus.active[issue_bus.req_rank].ref_per_bank),
    .act_valid (act_valid),
    .any_active((rank_bus.state[0] == RANK_ACTIVE) || (rank_bus.state[1] == RANK_ACTIVE)
                || (rank_bus.state[2] == RANK_ACTIVE) || (rank_bus.state[3] == RANK_ACTIVE))
);
