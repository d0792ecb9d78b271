// =============================================================================
// crn_act_account.sv : RAA counters, ceiling block and RFM candidates
// =============================================================================

module crn_act_account
  import crn_pkg::*;
#(
    parameter bit TRACKER_EN = 1'b0
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
           crn_cfg_if.account                     cfg,
           crn_rank_if.observer                   rank,
           crn_act_if.sink                        act,
           crn_issue_if.sink                      issue,
           crn_cand_if.source                     cand,
           crn_block_if.account                   block,
    output logic                [TOTAL_BANKS-1:0] vrr_ok,
    output logic                                  shadow_moved
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int ACTS_WIDTH = $clog2(ACT_LANES + 1);
  localparam int SUM_WIDTH = RAA_WIDTH + 1;
  localparam int DIFF_WIDTH = RAA_WIDTH + 2;

  localparam logic [RAA_WIDTH-1:0] RAA_MAX = '1;

  // The check runs a cycle ahead of the candidate, so beyond the VRR itself
  // it leaves room for an ACT and a reservation in that cycle and one more ACT.
  localparam int VRR_HEADROOM = 3;

  typedef logic [RAA_WIDTH-1:0] raa_t;
  typedef logic [DIFF_WIDTH-1:0] diff_t;

  // Tracker build: a count that keeps vrr_ok low with no VRR in flight
  // also needs RFM, so a held bank waiting for vrr_ok always has a way down
  function automatic raa_t vrr_floor(input raa_t threshold);
    return (threshold > RAA_WIDTH'(VRR_HEADROOM)) ? threshold - RAA_WIDTH'(VRR_HEADROOM) : '0;
  endfunction

  function automatic raa_t lower(input raa_t a, input raa_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic raa_t saturate(input logic [SUM_WIDTH-1:0] value);
    return value[RAA_WIDTH] ? RAA_MAX : value[RAA_WIDTH-1:0];
  endfunction

  // A shortfall is two's complement, and a negative one is already reached
  function automatic logic reached(input logic [ACTS_WIDTH-1:0] hits, input diff_t shortfall);
    return shortfall[DIFF_WIDTH-1] || (diff_t'(hits) >= shortfall);
  endfunction

  // ---------------------------------------------------------------------------
  // Per-rank terms
  // ---------------------------------------------------------------------------
  raa_t                 imt            [NUM_RANKS];
  raa_t                 rfm_threshold_q[NUM_RANKS];
  raa_t                 mmt            [NUM_RANKS];
  raa_t                 decrement      [NUM_RANKS];
  logic [NUM_RANKS-1:0] hold;
  logic [NUM_RANKS-1:0] active;
  logic [NUM_RANKS-1:0] all_bank;
  logic [NUM_RANKS-1:0] refresh_event_q;
  logic [NUM_RANKS-1:0] rfm_event_q;
  logic [NUM_RANKS-1:0] vrr_event_q;
  logic [NUM_RANKS-1:0] vrr_reserved;
  logic [NUM_RANKS-1:0] rfm_set_issued;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      imt[r]       = TRACKER_EN ? rfm_threshold_q[r] : cfg.active[r].raa_imt;
      mmt[r]       = cfg.active[r].raa_mmt;
      hold[r]      = (rank.state[r] == RANK_DISABLED) || (rank.state[r] == RANK_OPENING);
      active[r]    = rank.state[r] == RANK_ACTIVE;
      all_bank[r]  = cfg.active[r].rfm_all_bank && !cfg.active[r].ref_per_bank;

      decrement[r] = '0;
      if (refresh_event_q[r]) begin
        decrement[r] = cfg.active[r].ref_dec;
      end else if (rfm_event_q[r]) begin
        decrement[r] = cfg.active[r].rfm_dec;
      end

      vrr_reserved[r]   = issue.req_valid && (issue.req_rank == r[RANK_WIDTH-1:0]) &&
                          (issue.req_cmd == CMD_VRR);
      rfm_set_issued[r] = issue.ev_valid && (issue.ev_rank == r[RANK_WIDTH-1:0]) &&
                          (issue.ev_cmd == CMD_RFMSB);
    end
  end

  // Tracker build: RFM threshold of the next cycle, registered to keep the
  // compares off the counter paths
  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (!rst_n) begin
        rfm_threshold_q[r] <= lower(RAA_IMT_RESET, vrr_floor(RAA_MMT_RESET));
      end else begin
        rfm_threshold_q[r] <= lower(cfg.active[r].raa_imt,
                                    vrr_floor(lower(cfg.active[r].raa_mmt, cfg.shadow_mmt)));
      end
    end
  end

  // Issue event kinds per rank, decoded from the handshake a cycle early so
  // that only the decrement mux stands before the counters. They equal the
  // rank's issue event of the cycle they are used in.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refresh_event_q <= '0;
      rfm_event_q     <= '0;
      vrr_event_q     <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        refresh_event_q[r] <= issue.hs && (issue.req_rank == r[RANK_WIDTH-1:0])
                           && is_refresh(issue.req_cmd);
        rfm_event_q[r]     <= issue.hs && (issue.req_rank == r[RANK_WIDTH-1:0])
                           && is_rfm(issue.req_cmd);
        vrr_event_q[r]     <= issue.hs && (issue.req_rank == r[RANK_WIDTH-1:0])
                           && (issue.req_cmd == CMD_VRR);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ACT lane decode
  // ---------------------------------------------------------------------------
  logic [ACT_LANES-1:0][TOTAL_BANKS-1:0] lane_hit;

  always_comb begin
    for (int lane = 0; lane < ACT_LANES; lane++) begin
      lane_hit[lane] = '0;
      if (act.valid[lane]) begin
        lane_hit[lane][{act.rank[lane], act.bank[lane]}] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counter state
  // ---------------------------------------------------------------------------
  raa_t                   count_q    [TOTAL_BANKS];
  raa_t                   count_d    [TOTAL_BANKS];
  logic [TOTAL_BANKS-1:0] imt_flag_q;
  logic [TOTAL_BANKS-1:0] imt_flag_d;
  logic [TOTAL_BANKS-1:0] mmt_flag_q;
  logic [TOTAL_BANKS-1:0] mmt_flag_d;
  logic [TOTAL_BANKS-1:0] vrr_ok_d;

  // ---------------------------------------------------------------------------
  // Per-bank counters
  // ---------------------------------------------------------------------------
  // Each threshold's shortfall, the ACTs still missing to reach it, is formed
  // from registers alone. The lanes then add only a small compare against it,
  // which keeps the path from the ACT ports to the guard's mask register short.
  // A rank that is DISABLED or OPENING holds every count at its RAA_MMT.
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      localparam int B = r * BANKS + bank;

      raa_t                   lowered;
      raa_t                   remainder;
      logic                   borrow;
      raa_t                   floored;
      logic                   vrr;
      logic                   reserved;
      logic  [           1:0] pending;
      diff_t                  mmt_short;
      diff_t                  imt_short;
      diff_t                  ceiling_short;
      logic  [ SUM_WIDTH-1:0] vrr_reach;
      logic  [ACTS_WIDTH-1:0] acts;
      logic  [ SUM_WIDTH-1:0] raised;

      // Decrement first, floored at zero
      assign lowered = issue.ev_banks[bank] ? decrement[r] : '0;
      assign {borrow, remainder} = {1'b0, count_q[B]} - {1'b0, lowered};
      assign floored = borrow ? '0 : remainder;

      assign vrr = vrr_event_q[r] && issue.ev_banks[bank];
      assign reserved = vrr_reserved[r] && issue.req_banks[bank];
      assign pending = {1'b0, vrr} + {1'b0, reserved};

      // Shortfalls, zero or negative once a threshold is reached
      assign mmt_short = diff_t'(mmt[r]) - diff_t'(floored) - diff_t'(vrr);
      assign imt_short = diff_t'(imt[r]) - diff_t'(floored) - diff_t'(vrr);
      assign ceiling_short = diff_t'(mmt[r]) - diff_t'(floored) - diff_t'(pending);

      // VRR eligibility of the next cycle, on the undecremented count
      // The shadow RAA_MMT is checked as well because a commit can load in
      // the cycles between this check and the output register, after which
      // no load can happen until the VRR is counted. Two parallel compares
      // keep a min mux off the path.
      assign vrr_reach = {1'b0, count_q[B]} + SUM_WIDTH'(pending) + SUM_WIDTH'(VRR_HEADROOM);
      assign vrr_ok_d[B] = !hold[r] && (vrr_reach < {1'b0, mmt[r]})
          && (vrr_reach < {1'b0, cfg.shadow_mmt});

      // Lane count
      always_comb begin
        acts = '0;
        for (int lane = 0; lane < ACT_LANES; lane++) begin
          acts = acts + ACTS_WIDTH'(lane_hit[lane][B]);
        end
      end

      assign raised                = {1'b0, floored} + SUM_WIDTH'(vrr) + SUM_WIDTH'(acts);
      assign count_d[B]            = hold[r] ? mmt[r] : saturate(raised);
      assign block.ceiling_next[B] = hold[r] || reached(acts, ceiling_short);
      assign mmt_flag_d[B]         = hold[r] || reached(acts, mmt_short);
      assign imt_flag_d[B]         = hold[r] || reached(acts, imt_short);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < TOTAL_BANKS; b++) begin
        count_q[b] <= RAA_MMT_RESET;
      end
      mmt_flag_q <= '1;
      imt_flag_q <= '1;
    end else begin
      count_q    <= count_d;
      mmt_flag_q <= mmt_flag_d;
      imt_flag_q <= imt_flag_d;
    end
  end

  // ---------------------------------------------------------------------------
  // VRR eligibility
  // ---------------------------------------------------------------------------
  // vrr_ok leaves from a register because the tracker's bank choice behind
  // it fills the cycle. A shadow write that lands between the check and the
  // candidate is caught by shadow_moved, which hides every VRR candidate for
  // that cycle: a commit written two cycles after it could otherwise load
  // the lower RAA_MMT before the VRR reaches the output register.
  logic [TOTAL_BANKS-1:0] vrr_ok_q;
  raa_t                   shadow_mmt_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vrr_ok_q     <= '0;
      shadow_mmt_q <= RAA_MMT_RESET;
    end else begin
      vrr_ok_q     <= vrr_ok_d;
      shadow_mmt_q <= cfg.shadow_mmt;
    end
  end

  assign vrr_ok       = vrr_ok_q;
  assign shadow_moved = cfg.shadow_mmt != shadow_mmt_q;

  // ---------------------------------------------------------------------------
  // RFM set rotation
  // ---------------------------------------------------------------------------
  logic [SET_WIDTH-1:0] rotate_q[NUM_RANKS];

  function automatic logic [SET_WIDTH-1:0] mask_set(input logic [BANKS-1:0] banks);
    logic [SET_WIDTH-1:0] set;
    set = '0;
    for (int s = REFRESH_SETS - 1; s >= 0; s--) begin
      if (banks[s]) begin
        set = s[SET_WIDTH-1:0];
      end
    end
    return set;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        rotate_q[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (rfm_set_issued[r]) begin
          rotate_q[r] <= mask_set(issue.ev_banks) + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RFM candidates
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_cand
    logic [       BANKS-1:0] at_ceiling;
    logic [       BANKS-1:0] needs_rfm;
    logic [REFRESH_SETS-1:0] set_ceiling;
    logic [REFRESH_SETS-1:0] set_needed;
    logic [REFRESH_SETS-1:0] wanted;
    logic [   SET_WIDTH-1:0] chosen;

    assign at_ceiling = mmt_flag_q[r*BANKS+:BANKS];
    assign needs_rfm  = imt_flag_q[r*BANKS+:BANKS] | at_ceiling;

    always_comb begin
      for (int s = 0; s < REFRESH_SETS; s++) begin
        set_ceiling[s] = |(at_ceiling & set_banks(s[SET_WIDTH-1:0]));
        set_needed[s]  = |(needs_rfm & set_banks(s[SET_WIDTH-1:0]));
      end
    end

    // Ceiling sets first, then the first wanted set from the pointer on
    assign wanted = (|set_ceiling) ? set_ceiling : set_needed;

    always_comb begin
      chosen = rotate_q[r];
      for (int step = REFRESH_SETS - 1; step >= 0; step--) begin
        if (wanted[rotate_q[r]+step[SET_WIDTH-1:0]]) begin
          chosen = rotate_q[r] + step[SET_WIDTH-1:0];
        end
      end
    end

    assign cand.valid[r] = active[r] && (|set_needed);
    assign cand.klass[r] = (|set_ceiling) ? CLASS_CEILING : CLASS_DUE;
    assign cand.cmd[r]   = all_bank[r] ? CMD_RFMAB : CMD_RFMSB;
    assign cand.banks[r] = all_bank[r] ? '1 : set_banks(chosen);
    assign cand.row[r]   = '0;
  end

endmodule
