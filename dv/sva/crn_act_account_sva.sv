// =============================================================================
// crn_act_account_sva.sv : activation accounting checker
// =============================================================================

/* verilator lint_off UNUSEDSIGNAL */
module crn_act_account_sva
  import crn_pkg::*;
#(
    parameter bit TRACKER_EN = 1'b0
) (
    input logic                                  clk,
    input logic                                  rst_n,
          crn_cfg_if.account                     cfg,
          crn_rank_if.observer                   rank,
          crn_act_if.sink                        act,
          crn_issue_if.sink                      issue,
          crn_cand_if.source                     cand,
          crn_block_if.account                   block,
    input logic                [TOTAL_BANKS-1:0] vrr_ok,
    input logic                                  shadow_moved,
    input logic                [  RAA_WIDTH-1:0] count_q[TOTAL_BANKS]
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int RAA_LIMIT = (1 << RAA_WIDTH) - 1;
  localparam int VRR_HEADROOM = 3;
  localparam int GAP_WIDTH = $clog2(TRK_ACT_SPACING + 1);
  localparam int FLAT_WIDTH = RANK_WIDTH + BANK_WIDTH;

  localparam logic [GAP_WIDTH-1:0] GAP_FULL = GAP_WIDTH'(TRK_ACT_SPACING);

  // Counts with room for two ACTs and a VRR above saturation. Unsigned, so
  // that no compare needs a sign.
  typedef logic [RAA_WIDTH+1:0] wide_t;

  localparam wide_t RAA_LIMIT_W = wide_t'(RAA_LIMIT);

  // Clear an excuse only well below the ceiling with no VRR in flight
  localparam int CLEAR_MARGIN = 3;

  // ---------------------------------------------------------------------------
  // Per-rank terms
  // ---------------------------------------------------------------------------
  wide_t                ceiling      [NUM_RANKS];
  wide_t                ceiling_held [NUM_RANKS];
  wide_t                imt_held     [NUM_RANKS];
  wide_t                ref_lowered  [NUM_RANKS];
  wide_t                rfm_lowered  [NUM_RANKS];
  logic [NUM_RANKS-1:0] held;
  logic [NUM_RANKS-1:0] act_off;
  logic                 past_valid_q;
  logic [RAA_WIDTH-1:0] shadow_held;

  wide_t vrr_floor[NUM_RANKS];
  wide_t threshold_held[NUM_RANKS];

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      vrr_floor[r] = (cfg.active[r].raa_mmt < cfg.shadow_mmt) ? wide_t'(cfg.active[r].raa_mmt)
                                                               : wide_t'(cfg.shadow_mmt);
      vrr_floor[r] = (vrr_floor[r] > wide_t'(VRR_HEADROOM)) ? vrr_floor[r] - wide_t'(VRR_HEADROOM)
                                                             : '0;
      ceiling[r]     = wide_t'(cfg.active[r].raa_mmt);
      ref_lowered[r] = wide_t'(cfg.active[r].ref_dec);
      rfm_lowered[r] = wide_t'(cfg.active[r].rfm_dec);
      held[r]        = (rank.state[r] == RANK_DISABLED) || (rank.state[r] == RANK_OPENING);
      act_off[r]     = (rank.state[r] == RANK_DISABLED) || (rank.state[r] == RANK_SELF_REFRESH);
    end
  end

  // The RFM candidate is built from flags registered against the previous
  // cycle's thresholds, and the ceiling of a lowered RAA_MMT reaches the mask
  // one cycle after the commit loads.
  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      imt_held[r]     <= TRACKER_EN ? threshold_held[r] : wide_t'(cfg.active[r].raa_imt);
      // Tracker build: the lower of RAA_IMT and the count at which vrr_ok is
      // low with nothing in flight, one cycle further back
      threshold_held[r] <= (vrr_floor[r] < wide_t'(cfg.active[r].raa_imt)) ?
          vrr_floor[r] : wide_t'(cfg.active[r].raa_imt);
      ceiling_held[r] <= ceiling[r];
    end
    shadow_held <= cfg.shadow_mmt;
  end

  // The shadow RAA_MMT of the previous cycle, against this one
  a_shadow_moved :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid_q |-> shadow_moved == (cfg.shadow_mmt != shadow_held));

  c_shadow_moved :
  cover property (@(posedge clk) disable iff (!rst_n) shadow_moved);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane and issue decode
  // ---------------------------------------------------------------------------
  logic [FLAT_WIDTH-1:0] flat      [ACT_LANES];
  logic                  same_rank;
  logic                  ev_ref;
  logic                  ev_rfm;
  logic                  ev_vrr;
  logic                  req_vrr;

  always_comb begin
    for (int lane = 0; lane < ACT_LANES; lane++) begin
      flat[lane] = {act.rank[lane], act.bank[lane]};
    end
    same_rank = act.valid[0] && act.valid[1] && (act.rank[0] == act.rank[1]);
    ev_ref    = issue.ev_valid && ((issue.ev_cmd == CMD_REFAB) || (issue.ev_cmd == CMD_REFSB));
    ev_rfm    = issue.ev_valid && ((issue.ev_cmd == CMD_RFMAB) || (issue.ev_cmd == CMD_RFMSB));
    ev_vrr    = issue.ev_valid && (issue.ev_cmd == CMD_VRR);
    req_vrr   = issue.req_valid && (issue.req_cmd == CMD_VRR);
  end

  // ---------------------------------------------------------------------------
  // Per-bank reference and counter assertions
  // ---------------------------------------------------------------------------
  // Rank and bank of each generate block are constants, so the per-cycle work
  // holds no division and no loop. Each block sets its bit of the mismatch
  // vectors, and each rule is asserted once over all banks, because every
  // assertion evaluation costs the simulator two calls to its assertion
  // controls.
  logic  [      TOTAL_BANKS-1:0] step_wrong;
  logic  [      TOTAL_BANKS-1:0] ceiling_wrong;
  logic  [      TOTAL_BANKS-1:0] vrr_ok_wrong;
  logic  [      TOTAL_BANKS-1:0] raise_wrong;
  wide_t                         expect_q      [TOTAL_BANKS];
  logic  [        RAA_WIDTH-1:0] count_before_q[TOTAL_BANKS];
  wide_t                         acts_q        [TOTAL_BANKS];
  logic  [      TOTAL_BANKS-1:0] vrr_q;

  function automatic int first_bank(input logic [TOTAL_BANKS-1:0] banks);
    for (int b = 0; b < TOTAL_BANKS; b++) begin
      if (banks[b]) return b;
    end
    return -1;
  endfunction

  for (genvar b = 0; b < TOTAL_BANKS; b++) begin : g_bank
    localparam int R = b / BANKS;
    localparam int BANK = b % BANKS;
    localparam logic [FLAT_WIDTH-1:0] FLAT = FLAT_WIDTH'(b);

    logic                 hit0;
    logic                 hit1;
    logic                 ev_here;
    wide_t                count;
    wide_t                acts;
    wide_t                lowered;
    wide_t                floored;
    wide_t                raised;
    wide_t                expect_count;
    logic                 vrr_now;
    logic                 vrr_waiting;
    logic                 expect_ceiling;
    logic                 expect_vrr_ok;
    logic                 expect_vrr_ok_q;
    logic                 dec_with_act;
    logic                 saturated;
    logic                 rule_break;
    logic [GAP_WIDTH-1:0] gap_q;
    logic                 excused_q;
    logic                 at_ceiling_q;

    // Reference count: decrement first, floored at zero, then ACTs and VRR
    always_comb begin
      hit0        = act.valid[0] && (flat[0] == FLAT);
      hit1        = act.valid[1] && (flat[1] == FLAT);
      acts        = wide_t'(hit0) + wide_t'(hit1);
      count       = wide_t'(count_q[b]);
      ev_here     = (issue.ev_rank == RANK_WIDTH'(R)) && issue.ev_banks[BANK];
      vrr_now     = ev_vrr && ev_here;
      vrr_waiting = req_vrr && (issue.req_rank == RANK_WIDTH'(R)) && issue.req_banks[BANK];
      if (ev_ref && ev_here) begin
        lowered = ref_lowered[R];
      end else if (ev_rfm && ev_here) begin
        lowered = rfm_lowered[R];
      end else begin
        lowered = '0;
      end

      floored      = (lowered > count) ? '0 : count - lowered;
      dec_with_act = (lowered > count) && (acts != '0);
      raised       = floored + acts + wide_t'(vrr_now);
      saturated    = raised > RAA_LIMIT_W;
      if (held[R]) begin
        expect_count = ceiling[R];
      end else if (saturated) begin
        expect_count = RAA_LIMIT_W;
      end else begin
        expect_count = raised;
      end
      expect_ceiling = held[R] || (expect_count + wide_t'(vrr_waiting) >= ceiling[R]);
      expect_vrr_ok  = !held[R]
                    && (count + wide_t'(vrr_now) + wide_t'(vrr_waiting) + wide_t'(VRR_HEADROOM) <
                        ceiling[R])
                    && (count + wide_t'(vrr_now) + wide_t'(vrr_waiting) + wide_t'(VRR_HEADROOM) <
                        wide_t'(cfg.shadow_mmt));

      // An ACT that breaks a lane rule may legally raise a count at the
      // ceiling, and a VRR already on its way can then add one more
      rule_break = (hit0 || hit1) && (block.blocked[b] || (gap_q < GAP_FULL) || act_off[R]);
      rule_break = rule_break || (hit1 && (hit0 || same_rank));
    end

    // The excuse lasts until the count is well below the ceiling with no VRR
    // in flight
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        gap_q     <= GAP_FULL;
        excused_q <= 1'b0;
      end else begin
        if (hit0 || hit1) begin
          gap_q <= GAP_WIDTH'(1'b1);
        end else if (gap_q < GAP_FULL) begin
          gap_q <= gap_q + 1'b1;
        end
        if (rule_break) begin
          excused_q <= 1'b1;
        end else if ((count + wide_t'(CLEAR_MARGIN) <= ceiling[R]) && !vrr_now && !vrr_waiting) begin
          excused_q <= 1'b0;
        end
      end
    end

    // Previous-cycle views
    always_ff @(posedge clk) begin
      expect_q[b]       <= expect_count;
      count_before_q[b] <= count_q[b];
      acts_q[b]         <= acts;
      vrr_q[b]          <= vrr_now;
      expect_vrr_ok_q   <= expect_vrr_ok;
      at_ceiling_q   <= past_valid_q && !held[R] && !rule_break && !excused_q &&
                        (count >= ceiling[R]) && (count >= ceiling_held[R]);
    end

    assign step_wrong[b]    = count != expect_q[b];
    assign ceiling_wrong[b] = block.ceiling_next[b] != expect_ceiling;
    assign vrr_ok_wrong[b]  = vrr_ok[b] != expect_vrr_ok_q;

    // Nothing but a rule-breaking ACT raises a count at the ceiling in force
    assign raise_wrong[b]   = at_ceiling_q && (count_q[b] > count_before_q[b]);

    c_dec_with_act :
    cover property (@(posedge clk) disable iff (!rst_n) dec_with_act && !held[R]);

    c_saturated :
    cover property (@(posedge clk) disable iff (!rst_n) saturated && !held[R]);
  end

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> step_wrong == '0)
  else
    $error(
        "bank %0d count %0d, expected %0d",
        first_bank(step_wrong),
        count_q[first_bank(step_wrong)],
        expect_q[first_bank(step_wrong)]
    );

  a_ceiling_next :
  assert property (@(posedge clk) disable iff (!rst_n) ceiling_wrong == '0)
  else
    $error(
        "bank %0d ceiling_next %0b, expected %0b",
        first_bank(ceiling_wrong),
        block.ceiling_next[first_bank(ceiling_wrong)],
        !block.ceiling_next[first_bank(ceiling_wrong)]
    );

  // Eligibility is registered: checked on this cycle, shown in the next
  a_vrr_ok :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> vrr_ok_wrong == '0)
  else
    $error(
        "bank %0d vrr_ok %0b, expected %0b",
        first_bank(vrr_ok_wrong),
        vrr_ok[first_bank(vrr_ok_wrong)],
        !vrr_ok[first_bank(vrr_ok_wrong)]
    );

  a_no_raise :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> raise_wrong == '0)
  else
    $error(
        "bank %0d raised at the ceiling from %0d to %0d, ACTs %0d, VRR %0b",
        first_bank(raise_wrong),
        count_before_q[first_bank(raise_wrong)],
        count_q[first_bank(raise_wrong)],
        acts_q[first_bank(raise_wrong)],
        vrr_q[first_bank(raise_wrong)]
    );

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
        at_ceiling[bank] = wide_t'(count_q[r*BANKS+bank]) >= ceiling_held[r];
        needs_rfm[bank]  = (wide_t'(count_q[r*BANKS+bank]) >= imt_held[r]) || at_ceiling[bank];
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

bind crn_act_account crn_act_account_sva #(.TRACKER_EN(TRACKER_EN)) u_sva (.*);
