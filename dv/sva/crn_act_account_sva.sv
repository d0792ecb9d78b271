// =============================================================================
// crn_act_account_sva.sv : activation accounting checker
// =============================================================================

// Model integers use only their low bits
/* verilator lint_off UNUSEDSIGNAL */
module crn_act_account_sva
  import crn_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
          crn_cfg_if.account                     cfg,
          crn_rank_if.observer                   rank,
          crn_act_if.sink                        act,
          crn_issue_if.sink                      issue,
          crn_cand_if.source                     cand,
          crn_block_if.account                   block,
    input logic                [TOTAL_BANKS-1:0] vrr_ok,
    input logic                [  RAA_WIDTH-1:0] count_q[TOTAL_BANKS]
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int RAA_LIMIT = (1 << RAA_WIDTH) - 1;
  localparam int VRR_HEADROOM = 1;
  localparam int GAP_WIDTH = $clog2(TRK_ACT_SPACING + 1);

  localparam logic [GAP_WIDTH-1:0] GAP_FULL = GAP_WIDTH'(TRK_ACT_SPACING);

  // Clear an excuse only well below the ceiling with no VRR in flight
  localparam int CLEAR_MARGIN = 3;

  // ---------------------------------------------------------------------------
  // Reference terms
  // ---------------------------------------------------------------------------
  int                     ceiling        [  NUM_RANKS];
  int                     ceiling_held   [  NUM_RANKS];
  logic [  NUM_RANKS-1:0] held;
  int                     acts           [TOTAL_BANKS];
  int                     expect_count   [TOTAL_BANKS];
  logic [TOTAL_BANKS-1:0] expect_ceiling;
  logic [TOTAL_BANKS-1:0] expect_vrr_ok;
  logic [TOTAL_BANKS-1:0] vrr_now;
  logic [TOTAL_BANKS-1:0] vrr_waiting;
  logic [TOTAL_BANKS-1:0] dec_with_act;
  logic [TOTAL_BANKS-1:0] saturated;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      ceiling[r] = int'(cfg.active[r].raa_mmt);
      held[r]    = (rank.state[r] == RANK_DISABLED) || (rank.state[r] == RANK_OPENING);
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
      automatic int reserve;

      vrr_now[b]     = 1'b0;
      vrr_waiting[b] = 1'b0;
      if (issue.ev_valid && (int'(issue.ev_rank) == r) && issue.ev_banks[bank]) begin
        case (issue.ev_cmd)
          CMD_REFAB, CMD_REFSB: lowered = int'(cfg.active[r].ref_dec);
          CMD_RFMAB, CMD_RFMSB: lowered = int'(cfg.active[r].rfm_dec);
          CMD_VRR:              vrr_now[b] = 1'b1;
          default:              lowered = 0;
        endcase
      end
      if (issue.req_valid && (issue.req_cmd == CMD_VRR) && (int'(issue.req_rank) == r) &&
          issue.req_banks[bank]) begin
        vrr_waiting[b] = 1'b1;
      end
      reserve = vrr_waiting[b] ? 1 : 0;

      value   = int'(count_q[b]) - lowered;
      if (value < 0) begin
        value = 0;
      end
      dec_with_act[b] = (lowered > int'(count_q[b])) && (acts[b] > 0);
      value = value + acts[b] + (vrr_now[b] ? 1 : 0);
      saturated[b] = value > RAA_LIMIT;
      if (value > RAA_LIMIT) begin
        value = RAA_LIMIT;
      end
      if (held[r]) begin
        value = ceiling[r];
      end
      expect_count[b] = value;
      expect_ceiling[b] = held[r] || (value + reserve >= ceiling[r]);
      expect_vrr_ok[b]  = (int'(count_q[b]) + (vrr_now[b] ? 1 : 0) + reserve + VRR_HEADROOM <
                           ceiling[r])
                       && (int'(count_q[b]) + (vrr_now[b] ? 1 : 0) + reserve + VRR_HEADROOM <
                           int'(cfg.shadow_mmt));
    end
  end

  // ---------------------------------------------------------------------------
  // Lane rule breaks
  // ---------------------------------------------------------------------------
  // An ACT that breaks a lane rule may legally raise a count at the ceiling,
  // and a VRR already on its way can then add one more. The excuse lasts
  // until the count is well below the ceiling with no VRR in flight.
  logic [  GAP_WIDTH-1:0] gap_q        [TOTAL_BANKS];
  logic [TOTAL_BANKS-1:0] rule_break;
  logic [TOTAL_BANKS-1:0] excused_q;
  logic [TOTAL_BANKS-1:0] act_seen;
  logic                   past_valid_q;

  always_comb begin
    rule_break = '0;
    act_seen   = '0;
    for (int lane = 0; lane < ACT_LANES; lane++) begin
      if (act.valid[lane]) begin
        automatic int   b = int'(act.rank[lane]) * BANKS + int'(act.bank[lane]);
        automatic logic broken;

        broken = block.blocked[b] || (gap_q[b] < GAP_FULL) || act_seen[b] ||
                 (rank.state[act.rank[lane]] == RANK_DISABLED) ||
                 (rank.state[act.rank[lane]] == RANK_SELF_REFRESH);
        for (int other = 0; other < lane; other++) begin
          if (act.valid[other] && (act.rank[other] == act.rank[lane])) begin
            broken = 1'b1;
          end
        end
        rule_break[b] = rule_break[b] || broken;
        act_seen[b]   = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < TOTAL_BANKS; b++) begin
        gap_q[b] <= GAP_FULL;
      end
      excused_q    <= '0;
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
      for (int b = 0; b < TOTAL_BANKS; b++) begin
        automatic int r = b / BANKS;
        if (act_seen[b]) begin
          gap_q[b] <= GAP_WIDTH'(1'b1);
        end else if (gap_q[b] < GAP_FULL) begin
          gap_q[b] <= gap_q[b] + 1'b1;
        end
        if (rule_break[b]) begin
          excused_q[b] <= 1'b1;
        end else if ((int'(count_q[b]) + CLEAR_MARGIN <= ceiling[r]) && !vrr_now[b] &&
                     !vrr_waiting[b]) begin
          excused_q[b] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Thresholds of the previous cycle
  // ---------------------------------------------------------------------------
  // The RFM candidate is built from flags registered against the previous
  // cycle's thresholds, and the ceiling of a lowered RAA_MMT reaches the mask
  // one cycle after the commit loads.
  int imt_held[NUM_RANKS];

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      imt_held[r]     <= int'(cfg.active[r].raa_imt);
      ceiling_held[r] <= ceiling[r];
    end
  end

  // ---------------------------------------------------------------------------
  // Previous-cycle views
  // ---------------------------------------------------------------------------
  int                     expect_q      [TOTAL_BANKS];
  logic [  RAA_WIDTH-1:0] count_before_q[TOTAL_BANKS];
  logic [TOTAL_BANKS-1:0] at_ceiling_q;
  int                     acts_q        [TOTAL_BANKS];
  logic [TOTAL_BANKS-1:0] vrr_q;

  always_ff @(posedge clk) begin
    for (int b = 0; b < TOTAL_BANKS; b++) begin
      automatic int r = b / BANKS;
      expect_q[b] <= expect_count[b];
      count_before_q[b] <= count_q[b];
      acts_q[b] <= acts[b];
      vrr_q[b] <= vrr_now[b];
      at_ceiling_q[b]   <= past_valid_q && !held[r] && !rule_break[b] && !excused_q[b] &&
                           (int'(count_q[b]) >= ceiling[r]) &&
                           (int'(count_q[b]) >= ceiling_held[r]);
    end
  end

  // ---------------------------------------------------------------------------
  // Counter assertions
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < TOTAL_BANKS; b++) begin : g_bank
    localparam int R = b / BANKS;

    // Decrement first, floored at zero, then ACTs and VRR, saturating
    a_count_step :
    assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q |-> int'(count_q[b]) == expect_q[b]);

    a_ceiling_next :
    assert property (@(posedge clk) disable iff (!rst_n)
      block.ceiling_next[b] == expect_ceiling[b]);

    a_vrr_ok :
    assert property (@(posedge clk) disable iff (!rst_n) vrr_ok[b] == expect_vrr_ok[b]);

    // Nothing but a rule-breaking ACT raises a count at the ceiling in force
    a_no_raise :
    assert property (@(posedge clk) disable iff (!rst_n)
      (past_valid_q && at_ceiling_q[b]) |-> (count_q[b] <= count_before_q[b]))
    else
      $error(
          "bank %0d raised at the ceiling from %0d to %0d, ACTs %0d, VRR %0b",
          b,
          count_before_q[b],
          count_q[b],
          acts_q[b],
          vrr_q[b]
      );

    c_dec_with_act :
    cover property (@(posedge clk) disable iff (!rst_n) dec_with_act[b] && !held[R]);

    c_saturated :
    cover property (@(posedge clk) disable iff (!rst_n) saturated[b] && !held[R]);
  end

  // ---------------------------------------------------------------------------
  // Candidate assertions
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    logic [BANKS-1:0] needs_rfm;
    logic [BANKS-1:0] at_ceiling;
    logic [BANKS-1:0] covered;
    logic             all_bank;
    logic             one_set;

    always_comb begin
      for (int bank = 0; bank < BANKS; bank++) begin
        automatic int count = int'(count_q[r*BANKS+bank]);
        at_ceiling[bank] = count >= ceiling_held[r];
        needs_rfm[bank]  = (count >= imt_held[r]) || at_ceiling[bank];
      end
      all_bank = cfg.active[r].rfm_all_bank && !cfg.active[r].ref_per_bank;
      covered  = cand.banks[r];
      one_set  = 1'b0;
      for (int s = 0; s < REFRESH_SETS; s++) begin
        if (covered == set_banks(s[SET_WIDTH-1:0])) begin
          one_set = 1'b1;
        end
      end
    end

    a_valid_active :
    assert property (@(posedge clk) disable iff (!rst_n)
      cand.valid[r] |-> rank.state[r] == RANK_ACTIVE);

    a_valid_need :
    assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |->
      cand.valid[r] == ((rank.state[r] == RANK_ACTIVE) && (|needs_rfm)));

    a_cmd :
    assert property (@(posedge clk) disable iff (!rst_n)
      cand.valid[r] |-> cand.cmd[r] == (all_bank ? CMD_RFMAB : CMD_RFMSB));

    a_row_zero :
    assert property (@(posedge clk) disable iff (!rst_n) cand.valid[r] |-> cand.row[r] == '0);

    a_banks_shape :
    assert property (@(posedge clk) disable iff (!rst_n)
      cand.valid[r] |-> (all_bank ? (covered == '1) : one_set));

    a_covers_need :
    assert property (@(posedge clk) disable iff (!rst_n) cand.valid[r] |-> |(covered & needs_rfm));

    a_ceiling_first :
    assert property (@(posedge clk) disable iff (!rst_n)
      (cand.valid[r] && (|at_ceiling)) |-> |(covered & at_ceiling));

    a_class :
    assert property (@(posedge clk) disable iff (!rst_n) cand.valid[r] |->
      cand.klass[r] == ((|(covered & at_ceiling)) ? CLASS_CEILING : CLASS_DUE));

    c_class_ceiling :
    cover property (@(posedge clk) disable iff (!rst_n)
      cand.valid[r] && (cand.klass[r] == CLASS_CEILING));

    c_class_due :
    cover property (@(posedge clk) disable iff (!rst_n)
      cand.valid[r] && (cand.klass[r] == CLASS_DUE));
  end

endmodule

/* verilator lint_on UNUSEDSIGNAL */

bind crn_act_account crn_act_account_sva u_sva (.*);
