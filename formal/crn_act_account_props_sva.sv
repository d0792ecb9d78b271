// =============================================================================
// crn_act_account_props_sva.sv : proven accounting properties as concurrent SVA
// =============================================================================

// Model integers use only their low bits
/* verilator lint_off UNUSEDSIGNAL */
module crn_act_account_props_sva
  import crn_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
          crn_cfg_if.account                     cfg,
          crn_rank_if.observer                   rank,
          crn_act_if.sink                        act,
          crn_issue_if.sink                      issue,
          crn_block_if.account                   block,
    input logic                [TOTAL_BANKS-1:0] vrr_ok
);

  localparam int RAA_LIMIT = (1 << RAA_WIDTH) - 1;
  localparam int GAP_WIDTH = $clog2(TRK_ACT_SPACING + 1);

  localparam logic [GAP_WIDTH-1:0] GAP_FULL = GAP_WIDTH'(TRK_ACT_SPACING);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Count model from the ports
  // ---------------------------------------------------------------------------
  int                     mmt         [  NUM_RANKS];
  int                     mmt_q       [  NUM_RANKS];
  logic [  NUM_RANKS-1:0] held;
  int                     acts        [TOTAL_BANKS];
  int                     model_q     [TOTAL_BANKS];
  int                     model_next  [TOTAL_BANKS];
  logic [TOTAL_BANKS-1:0] vrr_now;
  logic [TOTAL_BANKS-1:0] vrr_waiting;
  logic [TOTAL_BANKS-1:0] at_both;
  logic                   started_q;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      mmt[r]  = int'(cfg.active[r].raa_mmt);
      held[r] = (rank.state[r] == RANK_DISABLED) || (rank.state[r] == RANK_OPENING);
    end

    for (int b = 0; b < TOTAL_BANKS; b++) begin
      acts[b] = 0;
    end
    for (int lane = 0; lane < ACT_LANES; lane++) begin
      if (act.valid[lane]) begin
        acts[int'(act.rank[lane])*BANKS+int'(act.bank[lane])] += 1;
      end
    end

    for (int b = 0; b < TOTAL_BANKS; b++) begin
      automatic int r = b / BANKS;
      automatic int bank = b % BANKS;
      automatic int lowered = 0;
      automatic int value;

      vrr_now[b] = 1'b0;
      if (issue.ev_valid && (int'(issue.ev_rank) == r) && issue.ev_banks[bank]) begin
        if (is_refresh(issue.ev_cmd)) begin
          lowered = int'(cfg.active[r].ref_dec);
        end else if (is_rfm(issue.ev_cmd)) begin
          lowered = int'(cfg.active[r].rfm_dec);
        end else begin
          vrr_now[b] = 1'b1;
        end
      end
      vrr_waiting[b] = issue.req_valid && (issue.req_cmd == CMD_VRR) &&
                       (int'(issue.req_rank) == r) && issue.req_banks[bank];

      value = model_q[b] - lowered;
      if (value < 0) begin
        value = 0;
      end
      value = value + acts[b] + int'(vrr_now[b]);
      if (value > RAA_LIMIT) begin
        value = RAA_LIMIT;
      end
      model_next[b] = held[r] ? mmt[r] : value;
      at_both[b]    = started_q && !held[r] && (model_q[b] >= mmt[r]) && (model_q[b] >= mmt_q[r]);
    end
  end

  // ---------------------------------------------------------------------------
  // Lane rule breaks and lowered ceilings
  // ---------------------------------------------------------------------------
  // A bank hit by a rule-breaking ACT, and a rank whose RAA_MMT was lowered,
  // are excused from the ceiling bound until the rank is next held.
  logic [  GAP_WIDTH-1:0] gap_q     [TOTAL_BANKS];
  logic [TOTAL_BANKS-1:0] broken;
  logic [TOTAL_BANKS-1:0] excused_q;
  logic [  NUM_RANKS-1:0] lowered_q;

  always_comb begin
    broken = '0;
    for (int lane = 0; lane < ACT_LANES; lane++) begin
      if (act.valid[lane]) begin
        automatic int b = int'(act.rank[lane]) * BANKS + int'(act.bank[lane]);
        if (block.blocked[b] || (gap_q[b] != GAP_FULL) || (acts[b] > 1) ||
            (rank.state[act.rank[lane]] == RANK_DISABLED) ||
            (rank.state[act.rank[lane]] == RANK_SELF_REFRESH)) begin
          broken[b] = 1'b1;
        end
        for (int other = 0; other < lane; other++) begin
          if (act.valid[other] && (act.rank[other] == act.rank[lane])) begin
            broken[b] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      excused_q <= '0;
      lowered_q <= '0;
      for (int b = 0; b < TOTAL_BANKS; b++) begin
        model_q[b] <= int'(RAA_MMT_RESET);
        gap_q[b]   <= GAP_FULL;
      end
    end else begin
      started_q <= 1'b1;
      for (int b = 0; b < TOTAL_BANKS; b++) begin
        automatic int r = b / BANKS;
        model_q[b] <= model_next[b];
        if (acts[b] != 0) begin
          gap_q[b] <= GAP_WIDTH'(1);
        end else if (gap_q[b] != GAP_FULL) begin
          gap_q[b] <= gap_q[b] + 1'b1;
        end
        if (held[r]) begin
          excused_q[b] <= 1'b0;
        end else if (broken[b]) begin
          excused_q[b] <= 1'b1;
        end
      end
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (held[r]) begin
          lowered_q[r] <= 1'b0;
        end else if (started_q && (mmt[r] < mmt_q[r])) begin
          lowered_q[r] <= 1'b1;
        end
      end
    end
    mmt_q <= mmt;
  end

  // ---------------------------------------------------------------------------
  // Per-bank properties
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < TOTAL_BANKS; b++) begin : g_bank
    localparam int R = b / BANKS;

    // Every ACT and VRR counted once and every decrement applied, as seen
    // through the ceiling cause and the VRR eligibility
    p_ceiling_exact :
    assert property (block.ceiling_next[b] ==
                     (held[R] || (model_next[b] + int'(vrr_waiting[b]) >= mmt[R])));

    // Registered: the check of this cycle is the eligibility of the next
    p_vrr_ok_exact :
    assert property (started_q |=> vrr_ok[b] == $past(
        !held[R]
        && (model_q[b] + int'(vrr_now[b]) + int'(vrr_waiting[b]) + 3 < mmt[R])
        && (model_q[b] + int'(vrr_now[b]) + int'(vrr_waiting[b]) + 3 < int'(cfg.shadow_mmt))
    ));

    // A count at or above both ceilings is blocked, so no legal ACT raises it
    p_ceiling_blocked :
    assert property (at_both[b] |-> $past(block.ceiling_next[b]));

    p_no_raise_act :
    assert property (at_both[b] && (acts[b] == 0) |=> model_q[b] <= $past(
        model_q[b] + int'(vrr_now[b])
    ));

    // Section 5.3 of the specification, a VRR included
    p_no_raise :
    assert property (at_both[b] && !broken[b] && !excused_q[b] |=> model_q[b] <= $past(model_q[b]));

    // No count passes RAA_MMT while the ceiling has not been lowered
    p_below_ceiling :
    assert property (started_q && !held[R] && !lowered_q[R] && (mmt[R] >= mmt_q[R]) &&
                     !excused_q[b] && !broken[b]
                     |-> model_q[b] <= mmt[R]);
  end

endmodule

/* verilator lint_on UNUSEDSIGNAL */

bind crn_act_account crn_act_account_props_sva u_crn_act_account_props_sva (
    .clk   (clk),
    .rst_n (rst_n),
    .cfg   (cfg),
    .rank  (rank),
    .act   (act),
    .issue (issue),
    .block (block),
    .vrr_ok(vrr_ok)
);
