// =============================================================================
// crn_act_account_cover.sv : RAA count and reservation cover points
// =============================================================================

module crn_act_account_cover
  import crn_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input rank_state_e                     state       [  NUM_RANKS],
    input logic        [   RAA_WIDTH-1:0]  count_q     [TOTAL_BANKS],
    input logic        [   RAA_WIDTH-1:0]  count_d     [TOTAL_BANKS],
    input logic        [   RAA_WIDTH-1:0]  mmt         [  NUM_RANKS],
    input logic                            req_valid,
    input logic                            req_hs,
    input cmd_e                            req_cmd,
    input logic        [  RANK_WIDTH-1:0]  req_rank,
    input logic        [       BANKS-1:0]  req_banks
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic reach_ceiling;
  logic above_ceiling;
  logic reserve_blocks;
  int   rank;

  always_comb begin
    reach_ceiling  = 1'b0;
    above_ceiling  = 1'b0;
    reserve_blocks = 1'b0;
    for (int b = 0; b < TOTAL_BANKS; b++) begin
      rank = b / BANKS;
      if (state[rank] == RANK_ACTIVE) begin
        if ((count_d[b] == mmt[rank]) && (count_q[b] < mmt[rank])) reach_ceiling = 1'b1;
        if (count_q[b] > mmt[rank]) above_ceiling = 1'b1;
      end
    end
    // The reserved count alone brings the waiting VRR's bank to the ceiling
    for (int b = 0; b < BANKS; b++) begin
      if (req_valid && (req_cmd == CMD_VRR) && req_banks[b]
          && ({1'b0, count_q[int'(req_rank)*BANKS+b]} + 1'b1 >= {1'b0, mmt[req_rank]})
          && (count_q[int'(req_rank)*BANKS+b] < mmt[req_rank])) begin
        reserve_blocks = 1'b1;
      end
    end
  end

  c_raa_reach_ceiling :
  cover property (reach_ceiling);

  c_vrr_reservation :
  cover property (req_valid && !req_hs && (req_cmd == CMD_VRR));

  // A commit lowered RAA_MMT below a live count
  c_dr12_above_ceiling :
  cover property (above_ceiling);

  c_rv6_reservation_blocks :
  cover property (reserve_blocks);

endmodule

bind crn_act_account crn_act_account_cover u_crn_act_account_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .state    (rank.state),
    .count_q  (count_q),
    .count_d  (count_d),
    .mmt      (mmt),
    .req_valid(issue.req_valid),
    .req_hs   (issue.hs),
    .req_cmd  (issue.req_cmd),
    .req_rank (issue.req_rank),
    .req_banks(issue.req_banks)
);
