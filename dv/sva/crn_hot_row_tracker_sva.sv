// =============================================================================
// crn_hot_row_tracker_sva.sv : assertions at the tracker's ports
// =============================================================================

module crn_hot_row_tracker_sva
  import crn_pkg::*;
#(
    parameter int VICTIMS = 2 * RADIUS_MAX
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [  NUM_RANKS-1:0]                 trk_en,
    input logic [  NUM_RANKS-1:0]                 active,
    input logic [  ACT_LANES-1:0]                 act_valid,
    input logic [  ACT_LANES-1:0][RANK_WIDTH-1:0] act_rank,
    input logic [  ACT_LANES-1:0][BANK_WIDTH-1:0] act_bank,
    input logic [TOTAL_BANKS-1:0]                 vrr_ok,
    input logic                                   shadow_moved,
    input logic [  NUM_RANKS-1:0]                 cand_valid,
    input logic [  NUM_RANKS-1:0]                 cand_ceiling,
    input logic [  NUM_RANKS-1:0]                 cand_is_vrr,
    input logic [  NUM_RANKS-1:0][     BANKS-1:0] cand_banks,
    input logic [  NUM_RANKS-1:0][ ROW_WIDTH-1:0] cand_row,
    input logic [  NUM_RANKS-1:0]                 cand_held,
    input logic [TOTAL_BANKS-1:0]                 hold_next,
    input logic [  NUM_RANKS-1:0]                 vrr_valid,
    input logic [ BANK_WIDTH-1:0]                 vrr_bank,
    input logic [  NUM_RANKS-1:0][     BANKS-1:0] vrr_banks,
    input logic [  NUM_RANKS-1:0]                 mit_valid,
    input logic [  NUM_RANKS-1:0][BANK_WIDTH-1:0] mit_bank,
    input logic [  NUM_RANKS-1:0][   VICTIMS-1:0] new_victims,
    input logic [  NUM_RANKS-1:0][     BANKS-1:0] pending
);

  // Lane-rule checks are switched off by +crn_act_errors in tests that break
  // the lane rules on purpose.
  bit lane_rules;
  initial lane_rules = !$test$plusargs("crn_act_errors");

  localparam int AGE_WIDTH = $clog2(TRK_ACT_SPACING + 1);

  function automatic int first_bank(input logic [BANKS-1:0] banks);
    for (int b = 0; b < BANKS; b++) begin
      if (banks[b]) return b;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Lane rules the table pipeline relies on
  // ---------------------------------------------------------------------------
  logic [  AGE_WIDTH-1:0] act_age_q[TOTAL_BANKS];
  logic [TOTAL_BANKS-1:0] act_now;

  always_comb begin
    act_now = '0;
    for (int l = 0; l < ACT_LANES; l++) begin
      if (act_valid[l]) act_now[{act_rank[l], act_bank[l]}] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < TOTAL_BANKS; i++) begin
      if (!rst_n) begin
        act_age_q[i] <= AGE_WIDTH'(TRK_ACT_SPACING);
      end else if (act_now[i]) begin
        act_age_q[i] <= AGE_WIDTH'(1);
      end else if (act_age_q[i] < AGE_WIDTH'(TRK_ACT_SPACING)) begin
        act_age_q[i] <= act_age_q[i] + 1'b1;
      end
    end
  end

  for (genvar l = 0; l < ACT_LANES; l++) begin : g_lane
    a_act_spacing :
    assert property (@(posedge clk) disable iff (!rst_n || !lane_rules)
                     act_valid[l] |-> (act_age_q[{act_rank[l], act_bank[l]}]
                                       >= AGE_WIDTH'(TRK_ACT_SPACING)));
  end

  a_one_act_per_rank :
  assert property (@(posedge clk) disable iff (!rst_n || !lane_rules)
                   (&act_valid) |-> (act_rank[0] != act_rank[1]));

  // ---------------------------------------------------------------------------
  // Candidate
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    logic [BANKS-1:0] hold_q;

    always_ff @(posedge clk) begin
      hold_q <= hold_next[r*BANKS+:BANKS];
    end

    a_cand_shape :
    assert property (@(posedge clk) disable iff (!rst_n) cand_valid[r] |-> ($onehot(
        cand_banks[r]
    ) && cand_is_vrr[r]));

    a_cand_enabled :
    assert property (@(posedge clk) disable iff (!rst_n)
                     cand_valid[r] |-> (trk_en[r] && active[r]
                                        && |(cand_banks[r] & vrr_ok[r*BANKS+:BANKS])));

    // The generator takes the issued mask as is, so it must be the one bank
    // of the encoded event
    a_vrr_banks :
    assert property (@(posedge clk) disable iff (!rst_n)
                     vrr_banks[r] == (vrr_valid[r] ? (BANKS'(1) << vrr_bank) : '0));

    // No candidate in a cycle whose shadow RAA_MMT has just changed
    a_cand_shadow :
    assert property (@(posedge clk) disable iff (!rst_n) shadow_moved |-> !cand_valid[r]);

    a_cand_class :
    assert property (@(posedge clk) disable iff (!rst_n)
                     cand_valid[r] |-> (cand_ceiling[r] == |(cand_banks[r] & hold_q)));

    // While the arbiter holds the candidate it moves only to a held bank
    a_cand_stable_held :
    assert property (@(posedge clk) disable iff (!rst_n) (cand_held[r] && $past(
        cand_held[r]
    ) && $past(
        cand_valid[r]
    ) && cand_valid[r] && ((cand_banks[r] != $past(
        cand_banks[r]
    )) || (cand_row[r] != $past(
        cand_row[r]
    )))) |-> (cand_ceiling[r] && !$past(
        cand_ceiling[r]
    )));

    a_no_hold_when_off :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !trk_en[r] |-> (hold_next[r*BANKS+:BANKS] == '0));

    c_hold :
    cover property (@(posedge clk) disable iff (!rst_n) cand_valid[r] && cand_ceiling[r]);

    // -------------------------------------------------------------------------
    // Mitigations across rank state and configuration changes
    // -------------------------------------------------------------------------
    // Victims left per bank, counted from the mitigation alone: each issued
    // VRR takes one, TRK_EN clears them, and nothing else changes them. Each
    // rule is asserted once over the rank's banks, because every assertion
    // evaluation costs the simulator two calls to its assertion controls.
    logic [BANKS-1:0] left_some;
    logic [BANKS-1:0] made_here;

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      localparam int LeftWidth = $clog2(VICTIMS + 1);

      logic [LeftWidth-1:0] left_q;
      logic [LeftWidth-1:0] left_after;
      logic                 taken;
      logic                 made;

      assign taken        = vrr_valid[r] && (vrr_bank == BANK_WIDTH'(b)) && (left_q != '0);
      assign made         = mit_valid[r] && (mit_bank[r] == BANK_WIDTH'(b));
      assign left_after   = left_q - LeftWidth'(taken);
      assign left_some[b] = left_after != '0;
      assign made_here[b] = made;

      always_ff @(posedge clk) begin
        if (!rst_n || !trk_en[r]) begin
          left_q <= '0;
        end else if (made) begin
          left_q <= LeftWidth'($countones(new_victims[r]));
        end else begin
          left_q <= left_after;
        end
      end

      c_pending_off_active :
      cover property (@(posedge clk) disable iff (!rst_n)
                      trk_en[r] && !active[r] && (left_q != '0));
    end

    a_victims_fixed :
    assert property (@(posedge clk) disable iff (!rst_n)
                     trk_en[r] |-> (pending[r] == left_some))
    else
      $error("rank %0d bank %0d pending %0b, victims left %0b", r,
             first_bank(pending[r] ^ left_some), pending[r][first_bank(pending[r] ^ left_some)],
             left_some[first_bank(pending[r] ^ left_some)]);

    a_hold_until_last_victim :
    assert property (@(posedge clk) disable iff (!rst_n)
                     trk_en[r] |-> ((hold_q & left_some & ~made_here
                                     & ~hold_next[r*BANKS+:BANKS]) == '0))
    else
      $error("rank %0d bank %0d hold released with victims left", r,
             first_bank(hold_q & left_some & ~made_here & ~hold_next[r*BANKS+:BANKS]));

    a_hold_only_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (hold_next[r*BANKS+:BANKS] & ~(made_here | left_some)) == '0)
    else
      $error("rank %0d bank %0d held with no victim left", r,
             first_bank(hold_next[r*BANKS+:BANKS] & ~(made_here | left_some)));
  end

endmodule

bind crn_hot_row_tracker crn_hot_row_tracker_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .trk_en({g_rank[3].trk_en, g_rank[2].trk_en, g_rank[1].trk_en, g_rank[0].trk_en}),
    .active({g_rank[3].active, g_rank[2].active, g_rank[1].active, g_rank[0].active}),
    .act_valid(act.valid),
    .act_rank(act.rank),
    .act_bank(act.bank),
    .vrr_ok(vrr_ok),
    .shadow_moved(shadow_moved),
    .cand_valid(cand.valid),
    .cand_ceiling({
      cand.klass[3] == crn_pkg::CLASS_CEILING,
      cand.klass[2] == crn_pkg::CLASS_CEILING,
      cand.klass[1] == crn_pkg::CLASS_CEILING,
      cand.klass[0] == crn_pkg::CLASS_CEILING
    }),
    .cand_is_vrr({
      cand.cmd[3] == crn_pkg::CMD_VRR,
      cand.cmd[2] == crn_pkg::CMD_VRR,
      cand.cmd[1] == crn_pkg::CMD_VRR,
      cand.cmd[0] == crn_pkg::CMD_VRR
    }),
    .cand_banks(cand.banks),
    .cand_row(cand.row),
    .cand_held(cand.held),
    .hold_next(block.hold_next),
    .vrr_valid({
      g_rank[3].vrr_valid, g_rank[2].vrr_valid, g_rank[1].vrr_valid, g_rank[0].vrr_valid
    }),
    .vrr_bank(ev_bank),
    .vrr_banks({
      g_rank[3].vrr_banks, g_rank[2].vrr_banks, g_rank[1].vrr_banks, g_rank[0].vrr_banks
    }),
    .mit_valid({
      g_rank[3].mit_valid, g_rank[2].mit_valid, g_rank[1].mit_valid, g_rank[0].mit_valid
    }),
    .mit_bank({g_rank[3].mit_bank, g_rank[2].mit_bank, g_rank[1].mit_bank, g_rank[0].mit_bank}),
    .new_victims({
      g_rank[3].u_gen.new_victims,
      g_rank[2].u_gen.new_victims,
      g_rank[1].u_gen.new_victims,
      g_rank[0].u_gen.new_victims
    }),
    .pending({g_rank[3].pending, g_rank[2].pending, g_rank[1].pending, g_rank[0].pending})
);
