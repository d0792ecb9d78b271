// =============================================================================
// crn_act_account.sv : RAA counters, ceiling block and RFM candidates
// =============================================================================

module crn_act_account
  import crn_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
           crn_cfg_if.unit                        cfg,
           crn_rank_if.observer                   rank,
           crn_act_if.sink                        act,
           crn_issue_if.sink                      issue,
           crn_cand_if.source                     cand,
           crn_block_if.account                   block,
    output logic                [TOTAL_BANKS-1:0] vrr_ok
);

  // ---------------------------------------------------------------------------
  // Widths and steps
  // ---------------------------------------------------------------------------
  localparam int ACTS_WIDTH = $clog2(ACT_LANES + 1);
  localparam int SUM_WIDTH = RAA_WIDTH + 1;
  localparam int DIFF_WIDTH = RAA_WIDTH + 2;

  // Increments past the floored count: VRR, lane ACTs and the reserved VRR
  localparam int SUM_STEPS = ACT_LANES + 2;
  localparam int IMT_STEPS = ACT_LANES + 2;
  localparam int MMT_STEPS = ACT_LANES + 3;
  localparam int VRR_STEPS = 3;

  localparam logic [RAA_WIDTH-1:0] RAA_MAX = '1;

  // A VRR must leave room for one legal ACT between the eligibility check
  // and the cycle in which its reservation reaches the blocked mask.
  localparam int VRR_HEADROOM = 1;

  typedef logic [RAA_WIDTH-1:0] raa_t;
  typedef logic signed [DIFF_WIDTH-1:0] diff_t;

  // ---------------------------------------------------------------------------
  // Per-rank terms
  // ---------------------------------------------------------------------------
  raa_t                 imt            [NUM_RANKS];
  raa_t                 mmt            [NUM_RANKS];
  raa_t                 decrement      [NUM_RANKS];
  logic [NUM_RANKS-1:0] hold;
  logic [NUM_RANKS-1:0] active;
  logic [NUM_RANKS-1:0] all_bank;
  logic [NUM_RANKS-1:0] vrr_counted;
  logic [NUM_RANKS-1:0] vrr_reserved;
  logic [NUM_RANKS-1:0] rfm_set_issued;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      imt[r]       = cfg.active[r].raa_imt;
      mmt[r]       = cfg.active[r].raa_mmt;
      hold[r]      = (rank.state[r] == RANK_DISABLED) || (rank.state[r] == RANK_OPENING);
      active[r]    = rank.state[r] == RANK_ACTIVE;
      all_bank[r]  = cfg.active[r].rfm_all_bank && !cfg.active[r].ref_per_bank;

      decrement[r] = '0;
      if (issue.ev_valid && (issue.ev_rank == r[RANK_WIDTH-1:0])) begin
        if (is_refresh(issue.ev_cmd)) begin
          decrement[r] = cfg.active[r].ref_dec;
        end else if (is_rfm(issue.ev_cmd)) begin
          decrement[r] = cfg.active[r].rfm_dec;
        end
      end

      vrr_counted[r]    = issue.ev_valid && (issue.ev_rank == r[RANK_WIDTH-1:0]) &&
                          (issue.ev_cmd == CMD_VRR);
      vrr_reserved[r]   = issue.req_valid && (issue.req_rank == r[RANK_WIDTH-1:0]) &&
                          (issue.req_cmd == CMD_VRR);
      rfm_set_issued[r] = issue.ev_valid && (issue.ev_rank == r[RANK_WIDTH-1:0]) &&
                          (issue.ev_cmd == CMD_RFMSB);
    end
  end

  // ---------------------------------------------------------------------------
  // Counter state
  // ---------------------------------------------------------------------------
  raa_t                   count_q       [TOTAL_BANKS];
  raa_t                   count_d       [TOTAL_BANKS];
  logic [TOTAL_BANKS-1:0] imt_flag_q;
  logic [TOTAL_BANKS-1:0] imt_flag_d;
  logic [TOTAL_BANKS-1:0] mmt_flag_q;
  logic [TOTAL_BANKS-1:0] mmt_flag_d;

  // ---------------------------------------------------------------------------
  // Precomputed choices
  // ---------------------------------------------------------------------------
  // Everything here comes from registers. The lanes only pick one of the
  // ACT_LANES + 1 prepared results per bank, which keeps the path from the
  // ACT ports to the guard's mask register down to a decode and a mux.
  raa_t                   count_option  [TOTAL_BANKS] [ACT_LANES+1];
  logic [    ACT_LANES:0] ceiling_option[TOTAL_BANKS];
  logic [    ACT_LANES:0] mmt_option    [TOTAL_BANKS];
  logic [    ACT_LANES:0] imt_option    [TOTAL_BANKS];

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        automatic logic [FLAT_BANK_WIDTH-1:0] b = {r[RANK_WIDTH-1:0], bank[BANK_WIDTH-1:0]};
        automatic raa_t lowered;
        automatic raa_t floored;
        automatic logic borrow;
        automatic logic vrr;
        automatic logic reserved;
        automatic logic [1:0] pending;
        automatic diff_t over_mmt;
        automatic diff_t over_imt;
        automatic diff_t count_over_mmt;
        automatic logic [SUM_WIDTH-1:0] sum;
        automatic raa_t sums[SUM_STEPS];
        automatic logic [MMT_STEPS-1:0] ge_mmt;
        automatic logic [IMT_STEPS-1:0] ge_imt;
        automatic logic [VRR_STEPS-1:0] vrr_fits;

        // Decrement first, floored at zero
        lowered = issue.ev_banks[bank] ? decrement[r] : '0;
        {borrow, floored} = {1'b0, count_q[b]} - {1'b0, lowered};
        if (borrow) begin
          floored = '0;
        end

        vrr      = vrr_counted[r] && issue.ev_banks[bank];
        reserved = vrr_reserved[r] && issue.req_banks[bank];
        pending  = {1'b0, vrr} + {1'b0, reserved};

        // Saturating sums
        for (int step = 0; step < SUM_STEPS; step++) begin
          sum        = {1'b0, floored} + step[SUM_WIDTH-1:0];
          sums[step] = sum[RAA_WIDTH] ? RAA_MAX : sum[RAA_WIDTH-1:0];
        end

        // Threshold compares
        over_mmt = diff_t'(floored) - diff_t'(mmt[r]);
        over_imt = diff_t'(floored) - diff_t'(imt[r]);
        for (int step = 0; step < MMT_STEPS; step++) begin
          ge_mmt[step] = over_mmt >= -diff_t'(step);
        end
        for (int step = 0; step < IMT_STEPS; step++) begin
          ge_imt[step] = over_imt >= -diff_t'(step);
        end

        // Options per ACT count
        for (int hits = 0; hits <= ACT_LANES; hits++) begin
          count_option[b][hits] = vrr ? sums[hits+1] : sums[hits];
          mmt_option[b][hits] = vrr ? ge_mmt[hits+1] : ge_mmt[hits];
          imt_option[b][hits] = vrr ? ge_imt[hits+1] : ge_imt[hits];
          ceiling_option[b][hits] = ge_mmt[hits+int'(pending)];
        end

        // VRR eligibility on the undecremented count
        count_over_mmt = diff_t'(count_q[b]) - diff_t'(mmt[r]);
        for (int step = 0; step < VRR_STEPS; step++) begin
          vrr_fits[step] = count_over_mmt < -diff_t'(step + VRR_HEADROOM);
        end
        vrr_ok[b] = vrr_fits[pending];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ACT lane decode
  // ---------------------------------------------------------------------------
  logic [ ACT_LANES-1:0][TOTAL_BANKS-1:0] lane_hit;
  logic [ACTS_WIDTH-1:0]                  acts     [TOTAL_BANKS];

  always_comb begin
    for (int lane = 0; lane < ACT_LANES; lane++) begin
      lane_hit[lane] = '0;
      if (act.valid[lane]) begin
        lane_hit[lane][{act.rank[lane], act.bank[lane]}] = 1'b1;
      end
    end

    for (int b = 0; b < TOTAL_BANKS; b++) begin
      acts[b] = '0;
      for (int lane = 0; lane < ACT_LANES; lane++) begin
        acts[b] = acts[b] + ACTS_WIDTH'(lane_hit[lane][b]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Next state and ceiling
  // ---------------------------------------------------------------------------
  // A rank that is DISABLED or OPENING holds every count at its RAA_MMT.
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        automatic logic [FLAT_BANK_WIDTH-1:0] b = {r[RANK_WIDTH-1:0], bank[BANK_WIDTH-1:0]};

        if (hold[r]) begin
          count_d[b]            = mmt[r];
          block.ceiling_next[b] = 1'b1;
          mmt_flag_d[b]         = 1'b1;
          imt_flag_d[b]         = 1'b1;
        end else begin
          count_d[b]            = count_option[b][acts[b]];
          block.ceiling_next[b] = ceiling_option[b][acts[b]];
          mmt_flag_d[b]         = mmt_option[b][acts[b]];
          imt_flag_d[b]         = imt_option[b][acts[b]];
        end
      end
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
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      automatic logic [       BANKS-1:0] at_ceiling = mmt_flag_q[r*BANKS+:BANKS];
      automatic logic [       BANKS-1:0] needs_rfm = imt_flag_q[r*BANKS+:BANKS] | at_ceiling;
      automatic logic [REFRESH_SETS-1:0] set_ceiling;
      automatic logic [REFRESH_SETS-1:0] set_needed;
      automatic logic [REFRESH_SETS-1:0] wanted;
      automatic logic [   SET_WIDTH-1:0] offset;
      automatic logic [   SET_WIDTH-1:0] chosen;
      automatic logic                    found;

      for (int s = 0; s < REFRESH_SETS; s++) begin
        set_ceiling[s] = |(at_ceiling & set_banks(s[SET_WIDTH-1:0]));
        set_needed[s]  = |(needs_rfm & set_banks(s[SET_WIDTH-1:0]));
      end

      // Ceiling sets first, then rotate
      wanted = (|set_ceiling) ? set_ceiling : set_needed;
      chosen = rotate_q[r];
      found  = 1'b0;
      for (int step = 0; step < REFRESH_SETS; step++) begin
        offset = rotate_q[r] + step[SET_WIDTH-1:0];
        if (!found && wanted[offset]) begin
          chosen = offset;
          found  = 1'b1;
        end
      end

      cand.valid[r] = active[r] && (|set_needed);
      cand.klass[r] = (|set_ceiling) ? CLASS_CEILING : CLASS_DUE;
      cand.cmd[r]   = all_bank[r] ? CMD_RFMAB : CMD_RFMSB;
      cand.banks[r] = all_bank[r] ? '1 : set_banks(chosen);
      cand.row[r]   = '0;
    end
  end

endmodule
