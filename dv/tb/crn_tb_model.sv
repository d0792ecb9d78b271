// =============================================================================
// crn_tb_model.sv : transaction-level reference model of credit and registers
// =============================================================================

module crn_tb_model
  import crn_tb_pkg::*;
#(
    parameter bit TRACKER_EN = 1'b0
) (
    input logic                        clk,
    input int                          cycle,
    input logic                        rst_n,
    input logic [           1:0]       act_valid,
    input logic [           1:0][ 1:0] act_rank,
    input logic [           1:0][ 4:0] act_bank,
    input logic [           1:0][17:0] act_row,
    input logic                        req_valid,
    input logic                        req_ready,
    input logic                        req_urgent,
    input logic [           2:0]       req_cmd,
    input logic [           1:0]       req_rank,
    input logic [          31:0]       req_banks,
    input logic [          17:0]       req_row,
    input logic [FLAT_BANKS-1:0]       blocked,
    input logic [           3:0]       rate_2x,
    input logic [           3:0]       sr_req,
    input logic [           3:0]       sr_ack,
    input logic                        psel,
    input logic                        penable,
    input logic                        pwrite,
    input logic [          11:0]       paddr,
    input logic [          31:0]       pwdata,
    input logic [           3:0]       pstrb,
    input logic [          31:0]       prdata,
    input logic                        pready,
    input logic                        pslverr,
    input logic                        irq
);

  // ---------------------------------------------------------------------------
  // Configuration and register state
  // ---------------------------------------------------------------------------
  cfg_t        shadow;
  cfg_t        active          [     RANKS];
  bit          pend            [     RANKS];
  logic [ 3:0] rank_en;
  logic [ 5:0] irq_en;
  logic [ 5:0] err;
  logic [31:0] capture         [NUM_ERRORS];
  bit          irq_exp;

  // ---------------------------------------------------------------------------
  // Rank state and credit
  // ---------------------------------------------------------------------------
  int          state           [     RANKS];
  int          prev_state      [     RANKS];
  int          open_left       [     RANKS];
  bit          from_disabled   [     RANKS];
  bit          settle_sr       [     RANKS];
  int          acc             [     RANKS];
  int          owed            [     RANKS];
  int          age             [     RANKS] [SETS];
  logic [ 3:0] round_done      [     RANKS];
  bit          rate_q          [     RANKS];
  int          slots_since_exit[     RANKS];
  int          earned          [     RANKS];
  int          issued          [     RANKS];
  int          start_credit    [     RANKS];
  int          ref_cnt         [     RANKS];
  int          rfm_cnt         [     RANKS];
  int          vrr_cnt         [     RANKS];
  int          win_end_rank    [     RANKS];
  int          last_earn       [     RANKS];
  int          last_hs         [     RANKS];
  int          last_state_chg  [     RANKS];
  int          last_forced     [     RANKS];
  int          last_settling   [     RANKS];
  int          last_load       [     RANKS];
  bit          start_pend      [     RANKS];
  int          start_hs        [     RANKS];
  int          commit_load     [     RANKS];
  int          last_ceiling    [     RANKS] [SETS];
  int          mmt_prev        [     RANKS];
  logic        late_q;
  bit          over_q          [     RANKS];
  bit          over_now        [     RANKS];
  logic [31:0] late_cap_q;
  int          last_err_event;
  int          max_owed        [     RANKS];
  bit          limit_check;
  int          min_owed        [     RANKS];

  // Lowest balance allowed in the next cycle. It is -4 * PULLIN_MAX, or the
  // balance itself while a commit that lowered PULLIN_MAX left it below that
  // limit, because the engine cannot undo a pull-in (sections 6.2 and 8.1).
  // Only a refresh handshaken while an age of its rank was at or above
  // 4 * POSTPONE_MAX, or a settling REFsb that completes a round, may take
  // the balance further down (section 6.2).
  int          pull_floor      [     RANKS];
  int          max_age         [     RANKS];
  int          sr_entries      [     RANKS];
  int          sr_aborts       [     RANKS];
  int          active_since    [     RANKS];
  int          m_earned        [     RANKS];

  // Commit hold (section 6.1): cycles left, the largest TREFI replaced since
  // the hold began, and the slots earned by an accumulator that restarts
  // from zero at the end of a hold
  int          hold_left       [     RANKS];
  int          hold_trefi      [     RANKS];
  int          restarts        [     RANKS];
  int          last_restart    [     RANKS];
  int          holds           [     RANKS];

  // A slot of a restart may take a rank one slot past its limits until the
  // rank is back within them and no longer forced (section 6.2)
  bit          hold_slack      [     RANKS];

  // Slots the balance lost (positive) or kept (negative) at the bounds of
  // its register, and slots that a set's age lost at its bound
  int          sat_lost        [     RANKS];
  int          age_sat         [     RANKS];

  // ---------------------------------------------------------------------------
  // Activation accounting
  // ---------------------------------------------------------------------------
  int          raa             [FLAT_BANKS];
  int          last_act        [FLAT_BANKS];
  int          max_raa;

  // ---------------------------------------------------------------------------
  // Port history
  // ---------------------------------------------------------------------------
  bit          hsp_valid;
  int          hsp_cmd;
  int          hsp_rank;
  logic [31:0] hsp_banks;
  bit          hsp_gap;
  logic [ 3:0] sr_d1;
  logic [ 3:0] sr_d2;
  int          urgent_wait;

  // ---------------------------------------------------------------------------
  // APB expectations and check counters
  // ---------------------------------------------------------------------------
  logic [31:0] exp_rdata;
  logic [31:0] exp_rmask;
  bit          exp_owed_valid  [     RANKS];
  int          owed_checks     [     RANKS];
  int          count_checks    [     RANKS];
  int          reg_checks;
  bit          read_active;

  // ---------------------------------------------------------------------------
  // Exact state from reset
  // ---------------------------------------------------------------------------
  // A rank that has stayed DISABLED since reset and an error not raised since
  // reset hold their reset values, so reads of them are compared in full
  logic [ 3:0] fresh;
  logic [ 5:0] err_quiet;
  bit          sweep_read;
  int          sweep_checks;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  localparam int URGENT_BUDGET = 2 * RANKS * URGENT_MAX;
  localparam int OWED_MIN = -128;
  localparam int OWED_MAX = 127;
  localparam int AGE_MAX = 127;

  function automatic bit credit_state(input int st);
    return (st == S_ACTIVE) || (st == S_SETTLING);
  endfunction

  // TREFI the accumulator is compared with in this cycle (section 6.1)
  function automatic int trefi_in_force(input int r);
    if ((hold_left[r] > 0) && (hold_trefi[r] > active[r].trefi)) return hold_trefi[r];
    return active[r].trefi;
  endfunction

  function automatic int owed_clamp(input int v);
    if (v > OWED_MAX) return OWED_MAX;
    if (v < OWED_MIN) return OWED_MIN;
    return v;
  endfunction

  function automatic int age_step(input int a, input bit e);
    return (a + int'(e) > AGE_MAX) ? AGE_MAX : a + int'(e);
  endfunction

  function automatic int max_age_of(input int r);
    int m;
    m = 0;
    for (int s = 0; s < SETS; s++) if (age[r][s] > m) m = age[r][s];
    return m;
  endfunction

  // Sets a round still needs: four in all-bank mode, the open sets in
  // per-bank mode
  function automatic int sets_left(input int r);
    if (active[r].ref_per_bank == 0) return SETS;
    return SETS - $countones(round_done[r]);
  endfunction

  // Balance, ages and round as the registers would show them in this cycle.
  // An age of FORCE_LEVEL + 4 forces the rank only while the round left
  // keeps the balance within the pull-in limit, and an age of
  // 4 * POSTPONE_MAX forces it at any balance (section 6.3). A settling rank
  // with nothing owed and an empty round has no refresh candidate whatever
  // its ages (section 7.3).
  function automatic bit forced_now(input int r);
    if (!credit_state(state[r])) return 1'b0;
    if (start_pend[r]) return 1'b1;
    if ((state[r] == S_SETTLING) && (owed[r] <= 0) && (round_done[r] == 4'b0)) return 1'b0;
    if (owed[r] >= active[r].force_level) return 1'b1;
    if ((max_age_of(r) >= active[r].force_level + 4) &&
        (owed[r] - sets_left(r) >= -4 * active[r].pullin_max))
      return 1'b1;
    if (max_age_of(r) >= 4 * active[r].postpone_max) return 1'b1;
    if (state[r] == S_SETTLING) begin
      if (owed[r] > 0) return 1'b1;
      if (round_done[r] != 4'b0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Per-bank balance below which a due REFsb waits for a set with nothing
  // pending (section 6.3)
  function automatic int due_level(input int r);
    return (active[r].force_level - 4 > 1) ? active[r].force_level - 4 : 1;
  endfunction

  function automatic bit quiet_credit(input int r, input int s, input bit earn_now);
    if (earn_now) return 1'b0;
    if (last_earn[r] >= s - 3) return 1'b0;
    if (last_hs[r] >= s - 4) return 1'b0;
    if (last_state_chg[r] >= s - 3) return 1'b0;
    return 1'b1;
  endfunction

  task automatic do_fail(input string msg);
    crn_tb.fail({"model: ", msg});
  endtask

  // ---------------------------------------------------------------------------
  // Initial state of the testbench side
  // ---------------------------------------------------------------------------
  initial begin
    reg_checks   = 0;
    read_active  = 1'b0;
    limit_check  = 1'b1;
    sweep_read   = 1'b0;
    sweep_checks = 0;
    fresh        = '1;
    err_quiet    = '1;
    max_raa      = 0;
    for (int r = 0; r < RANKS; r++) begin
      owed_checks[r]  = 0;
      count_checks[r] = 0;
      earned[r]       = 0;
      issued[r]       = 0;
      start_credit[r] = 0;
      max_owed[r]     = -100;
      min_owed[r]     = 100;
      max_age[r]      = 0;
      sr_entries[r]   = 0;
      sr_aborts[r]    = 0;
      active_since[r] = 0;
      m_earned[r]     = 0;
      start_pend[r]   = 1'b0;
      start_hs[r]     = -100;
      commit_load[r]  = -100;
      pull_floor[r]   = -4 * cfg_reset().pullin_max;
      hold_left[r]    = 0;
      hold_trefi[r]   = 0;
      restarts[r]     = 0;
      last_restart[r] = -100;
      holds[r]        = 0;
      hold_slack[r]   = 1'b0;
      sat_lost[r]     = 0;
      age_sat[r]      = 0;
    end
    for (int b = 0; b < FLAT_BANKS; b++) last_act[b] = -1000;
  end

  // ---------------------------------------------------------------------------
  // Cycle step
  // ---------------------------------------------------------------------------
  // ---------------------------------------------------------------------------
  // Step temporaries
  // ---------------------------------------------------------------------------
  cfg_t        shadow_n;
  int          state_n    [     RANKS];
  bit          earn       [     RANKS];
  int          acc_n      [     RANKS];
  int          owed_n     [     RANKS];
  int          slots      [     RANKS];
  bit          en_set     [     RANKS];
  bit          en_clr     [     RANKS];

  // A RANK_EN write with access phase w moves the rank from w + 2 (section
  // 7.2), so the state step takes the change of the previous cycle
  bit          en_set_q   [     RANKS];
  bit          en_clr_q   [     RANKS];
  bit          commit_req;
  bit          hs;
  int          rr;
  int          w;
  logic [ 5:0] raised;
  logic [ 5:0] clr;
  logic [31:0] cap_n      [NUM_ERRORS];
  bit          apb_done;
  bit          exp_err;
  logic [31:0] merged;
  logic [31:0] sb;
  logic [ 3:0] rank_en_n;
  int          dec        [FLAT_BANKS];
  int          inc        [FLAT_BANKS];
  int          s;
  int          floor_n;
  int          tin;
  int          hold_n;
  int          owed_raw;
  int          n_sat;
  int          tr;
  int          tv;
  int          tf;
  int          te;
  logic [ 5:0] tle;
  logic [31:0] tcw;
  logic [ 3:0] act_raised_n;
  logic [ 3:0] act_raised_q;
  logic [31:0] act_cap_n    [4];
  logic [31:0] act_cap_q    [4];
  logic [31:0] td;
  logic [31:0] tm;

  always @(posedge clk) begin : step

    if (!rst_n) begin
      // -----------------------------------------------------------------------
      // Engine reset
      // -----------------------------------------------------------------------
      shadow      <= cfg_reset();
      rank_en     <= '0;
      irq_en      <= '0;
      err         <= '0;
      irq_exp     <= 1'b0;
      hsp_valid   <= 1'b0;
      hsp_gap     <= 1'b0;
      sr_d1       <= '0;
      sr_d2       <= '0;
      urgent_wait <= 0;
      late_q      <= 1'b0;
      for (int r = 0; r < RANKS; r++) begin
        over_q[r]   <= 1'b0;
        en_set_q[r] <= 1'b0;
        en_clr_q[r] <= 1'b0;
      end
      act_raised_q <= '0;
      read_active <= 1'b0;
      sweep_read  <= 1'b0;
      fresh       <= '1;
      err_quiet   <= '1;
      for (int e = 0; e < NUM_ERRORS; e++) capture[e] <= '0;
      for (int r = 0; r < RANKS; r++) begin
        active[r] <= cfg_reset();
        pend[r]   <= 1'b0;
        if (state[r] != S_DISABLED) last_state_chg[r] <= cycle;
        state[r]            <= S_DISABLED;
        prev_state[r]       <= S_DISABLED;
        open_left[r]        <= 0;
        from_disabled[r]    <= 1'b0;
        settle_sr[r]        <= 1'b0;
        acc[r]              <= 0;
        owed[r]             <= 0;
        round_done[r]       <= '0;
        rate_q[r]           <= 1'b0;
        slots_since_exit[r] <= 0;
        ref_cnt[r]          <= 0;
        rfm_cnt[r]          <= 0;
        vrr_cnt[r]          <= 0;
        win_end_rank[r]     <= 0;
        last_earn[r]        <= -100;
        last_hs[r]          <= -100;
        last_forced[r]      <= -100;
        last_settling[r]    <= -100;
        last_load[r]        <= cycle;
        pull_floor[r]       <= -4 * cfg_reset().pullin_max;
        start_pend[r]       <= 1'b0;
        commit_load[r]      <= -100;
        hold_left[r]        <= 0;
        hold_slack[r]       <= 1'b0;
        for (int st = 0; st < SETS; st++) begin
          age[r][st]          <= 0;
          last_ceiling[r][st] <= -100;
        end
      end
      for (int b = 0; b < FLAT_BANKS; b++) raa[b] <= 192;
      last_err_event <= cycle;
    end else begin
      hs         = req_valid && req_ready;

      // -----------------------------------------------------------------------
      // APB decode
      // -----------------------------------------------------------------------
      shadow_n   = shadow;
      rank_en_n  = rank_en;
      commit_req = 1'b0;
      clr        = '0;
      apb_done   = psel && penable && pready;
      for (int r = 0; r < RANKS; r++) begin
        en_set[r] = 1'b0;
        en_clr[r] = 1'b0;
      end
      if (apb_done) begin
        sb      = strobe_bits(pstrb);
        exp_err = !addr_mapped(paddr);
        merged  = '0;
        if (pwrite && !exp_err) begin
          if (addr_read_only(paddr)) exp_err = 1'b1;
          else if (is_shadow(paddr)) begin
            merged = ((cfg_word(shadow, paddr) & ~sb) | (pwdata & sb)) & write_mask(paddr);
            for (int r = 0; r < RANKS; r++) if (pend[r]) exp_err = 1'b1;
            if (!cfg_legal(cfg_apply(shadow, paddr, merged), TRACKER_EN)) exp_err = 1'b1;
          end
        end
        if (pslverr !== exp_err) begin
          do_fail($sformatf(
                  "APB %s 0x%03h data 0x%08h: PSLVERR expected %0d seen %0d",
                  pwrite ? "write" : "read",
                  paddr,
                  pwdata,
                  exp_err,
                  pslverr
                  ));
        end
        if (pwrite && !exp_err) begin
          case (paddr)
            A_CTRL:       commit_req = pstrb[0] && pwdata[0];
            A_RANK_EN: begin
              rank_en_n = ((rank_en & ~sb[3:0]) | (pwdata[3:0] & sb[3:0]));
              for (int r = 0; r < RANKS; r++) begin
                en_set[r] = rank_en_n[r] && !rank_en[r];
                en_clr[r] = !rank_en_n[r] && rank_en[r];
              end
            end
            A_IRQ_EN:     irq_en <= (irq_en & ~sb[5:0]) | (pwdata[5:0] & sb[5:0]);
            A_ERR_STATUS: clr = pwdata[5:0] & sb[5:0];
            default: begin
              if (is_shadow(paddr)) shadow_n = cfg_apply(shadow, paddr, merged);
            end
          endcase
        end
        if (!pwrite && read_active) begin
          if (((prdata ^ exp_rdata) & exp_rmask) != 0) begin
            do_fail($sformatf(
                    "APB read 0x%03h: expected 0x%08h mask 0x%08h seen 0x%08h",
                    paddr,
                    exp_rdata,
                    exp_rmask,
                    prdata
                    ));
          end
          reg_checks <= reg_checks + 1;
          if (sweep_read) begin
            if (exp_rmask != '1) begin
              do_fail($sformatf("APB read 0x%03h after reset without a full expectation (mask 0x%08h)",
                                paddr, exp_rmask));
            end
            sweep_checks <= sweep_checks + 1;
          end
          for (int r = 0; r < RANKS; r++) begin
            if (exp_owed_valid[r] && (paddr == A_RANK_STATUS + 12'(r * RANK_STRIDE))) begin
              owed_checks[r] <= owed_checks[r] + 1;
            end
            if ((exp_rmask != 0) && (paddr == A_REF_COUNT + 12'(r * RANK_STRIDE))) begin
              count_checks[r] <= count_checks[r] + 1;
            end
          end
        end
        read_active <= 1'b0;
      end
      shadow  <= shadow_n;
      rank_en <= rank_en_n;

      // -----------------------------------------------------------------------
      // Credit per rank
      // -----------------------------------------------------------------------
      for (int r = 0; r < RANKS; r++) begin
        earn[r]  = 1'b0;
        acc_n[r] = acc[r];
        tin      = trefi_in_force(r);
        if (credit_state(state[r])) begin
          // An accumulator left at or above a lower TREFI by the end of a
          // hold earns its slot and restarts from zero
          if (acc[r] >= tin) begin
            acc_n[r] = 0;
            earn[r]  = 1'b1;
            restarts[r]     <= restarts[r] + 1;
            last_restart[r] <= cycle;
          end else begin
            acc_n[r] = acc[r] + (rate_q[r] ? 8 : 4) * FRAC_ONE;
            if (acc_n[r] >= tin) begin
              acc_n[r] = acc_n[r] - tin;
              earn[r]  = 1'b1;
            end
          end
        end
        slots[r]  = (hsp_valid && (hsp_rank == r)) ? cmd_slots(hsp_cmd) : 0;
        owed_raw  = owed[r] + int'(earn[r]) - slots[r];
        owed_n[r] = owed_clamp(owed_raw);
        if (owed_raw != owed_n[r]) sat_lost[r] <= sat_lost[r] + owed_raw - owed_n[r];
        acc[r]    <= acc_n[r];
        rate_q[r] <= rate_2x[r];
        if (earn[r]) last_earn[r] <= cycle;
        if (earn[r] && (cycle >= crn_tb.u_chk.m_from[r]) && (cycle < crn_tb.u_chk.m_to[r])) begin
          m_earned[r] <= m_earned[r] + 1;
        end
        earned[r] <= earned[r] + int'(earn[r]);
        issued[r] <= issued[r] + int'(slots[r]);
        slots_since_exit[r] <= slots_since_exit[r] + slots[r];
        n_sat = 0;
        for (int st = 0; st < SETS; st++) begin
          if (hsp_valid && (hsp_rank == r) && cmd_is_ref(
                  hsp_cmd
              ) && ((hsp_cmd == C_REFAB) || hsp_banks[st])) begin
            age[r][st] <= int'(earn[r]);
          end else begin
            age[r][st] <= age_step(age[r][st], earn[r]);
            if (earn[r] && (age[r][st] == AGE_MAX)) n_sat++;
          end
        end
        if (n_sat != 0) age_sat[r] <= age_sat[r] + n_sat;
        if (hsp_valid && (hsp_rank == r)) begin
          if (hsp_cmd == C_REFAB) round_done[r] <= '0;
          else if (hsp_cmd == C_REFSB) begin
            for (int st = 0; st < SETS; st++) begin
              if (hsp_banks[st]) begin
                if ((round_done[r] | (4'b1 << st)) == 4'hF) round_done[r] <= '0;
                else round_done[r] <= round_done[r] | (4'b1 << st);
              end
            end
          end
        end
        owed[r] <= owed_n[r];

        // Balance and gap limits
        if (credit_state(state[r])) begin
          if (owed[r] > max_owed[r]) max_owed[r] <= owed[r];
          if (owed[r] < min_owed[r]) min_owed[r] <= owed[r];
          if (max_age_of(r) > max_age[r]) max_age[r] <= max_age_of(r);
          if (limit_check && (owed[r] > 4 * active[r].postpone_max + int'(hold_slack[r]))) begin
            do_fail($sformatf(
                    "rank %0d balance %0d above %0d", r, owed[r], 4 * active[r].postpone_max));
          end
          if (owed[r] < pull_floor[r]) begin
            do_fail($sformatf("rank %0d balance %0d below %0d (PULLIN_MAX %0d)", r, owed[r],
                              pull_floor[r], active[r].pullin_max));
          end
          for (int st = 0; st < SETS; st++) begin
            if (limit_check &&
                (age[r][st] > 4 * (active[r].postpone_max + 1) + int'(hold_slack[r]))) begin
              do_fail($sformatf(
                      "rank %0d set %0d gap %0d slots above %0d",
                      r,
                      st,
                      age[r][st],
                      4 * (active[r].postpone_max + 1)
                      ));
            end
          end
        end
        if (forced_now(r)) last_forced[r] <= cycle;
        if (state[r] == S_SETTLING) last_settling[r] <= cycle;
        if (credit_state(state[r]) && (acc[r] >= tin)) hold_slack[r] <= 1'b1;
        else if (!forced_now(r) && (owed[r] <= 4 * active[r].postpone_max) &&
                 (max_age_of(r) <= 4 * (active[r].postpone_max + 1)))
          hold_slack[r] <= 1'b0;
      end

      // -----------------------------------------------------------------------
      // Rank life cycle
      // -----------------------------------------------------------------------
      for (int r = 0; r < RANKS; r++) begin
        state_n[r] = state[r];
        case (state[r])
          S_DISABLED: begin
            if (en_set_q[r]) begin
              if (sr_ack[r]) begin
                state_n[r] = S_SELF_REFRESH;
                from_disabled[r] <= 1'b1;
              end else begin
                state_n[r] = S_OPENING;
                open_left[r] <= cfg_longest(shadow_n);
              end
            end
          end
          S_OPENING: begin
            if (en_clr_q[r]) state_n[r] = S_DISABLED;
            else if (open_left[r] <= 1) begin
              state_n[r] = S_ACTIVE;
              active_since[r] <= cycle + 1;
              start_credit[r] <= start_credit[r] + active[r].force_level;
              owed_n[r] = active[r].force_level;
              owed[r] <= active[r].force_level;
              acc[r] <= 0;
              round_done[r] <= '0;
              slots_since_exit[r] <= 0;
              start_pend[r] <= 1'b1;
              for (int st = 0; st < SETS; st++) age[r][st] <= active[r].force_level + 4;
            end else open_left[r] <= open_left[r] - 1;
          end
          S_ACTIVE: begin
            if (en_clr_q[r]) begin
              state_n[r] = S_SETTLING;
              settle_sr[r] <= 1'b0;
            end else if (sr_d2[r] && (slots_since_exit[r] >= SLOTS_PER_ROUND)) begin
              state_n[r] = S_SETTLING;
              settle_sr[r] <= 1'b1;
            end
          end
          S_SETTLING: begin
            if (settle_sr[r] && !sr_d2[r]) begin
              state_n[r] = S_ACTIVE;
              sr_aborts[r] <= sr_aborts[r] + 1;
            end else if (!settle_sr[r] && en_set_q[r]) begin
              // enabled again while settling towards DISABLED
              state_n[r] = S_ACTIVE;
            end else if ((owed[r] <= 0) && (round_done[r] == 4'b0) &&
                         !(req_valid && (int'(req_rank) == r)) &&
                         !(hsp_valid && (hsp_rank == r)) && (cycle >= win_end_rank[r])) begin
              if (settle_sr[r]) begin
                state_n[r] = S_SELF_REFRESH;
                from_disabled[r] <= 1'b0;
                sr_entries[r] <= sr_entries[r] + 1;
              end else state_n[r] = S_DISABLED;
            end
          end
          S_SELF_REFRESH: begin
            if (!sr_d2[r]) begin
              slots_since_exit[r] <= 0;
              if (!rank_en_n[r]) state_n[r] = S_DISABLED;
              else if (from_disabled[r]) begin
                state_n[r] = S_OPENING;
                open_left[r] <= cfg_longest(active[r]);
              end else state_n[r] = S_ACTIVE;
            end
          end
          default: state_n[r] = S_DISABLED;
        endcase
        state[r]      <= state_n[r];
        en_set_q[r]   <= en_set[r];
        en_clr_q[r]   <= en_clr[r];
        prev_state[r] <= state[r];
        if ((state_n[r] == S_DISABLED) || (state_n[r] == S_OPENING)) begin
          round_done[r] <= '0;
          start_pend[r] <= 1'b0;
        end
        if (state_n[r] != S_DISABLED) fresh[r] <= 1'b0;
        if (state_n[r] != state[r]) last_state_chg[r] <= cycle;

        // sr_ack rises with the entry to SELF_REFRESH and
        // falls with the exit, both in the cycle after the deciding sample
        if ((state[r] != S_DISABLED) && (sr_ack[r] !== (state[r] == S_SELF_REFRESH))) begin
          do_fail($sformatf(
                  "rank %0d sr_ack %0d in state %0d (previous %0d)",
                  r,
                  sr_ack[r],
                  state[r],
                  prev_state[r]
                  ));
        end
      end

      // -----------------------------------------------------------------------
      // Configuration load
      // -----------------------------------------------------------------------
      for (int r = 0; r < RANKS; r++) begin
        floor_n = -4 * active[r].pullin_max;
        hold_n  = (hold_left[r] > 0) ? hold_left[r] - 1 : 0;
        if (state_n[r] == S_DISABLED && state[r] == S_DISABLED) begin
          active[r] <= shadow_n;
          pend[r]   <= 1'b0;
          floor_n = -4 * shadow_n.pullin_max;
        end else if (pend[r] || (commit_req && (state[r] != S_DISABLED))) begin
          if ((state[r] == S_SELF_REFRESH) ||
              ((round_done[r] == 4'b0) && !(req_valid && (int'(req_rank) == r)) &&
               !(hsp_valid && (hsp_rank == r)))) begin
            floor_n = -4 * shadow.pullin_max;
            active[r]    <= shadow;
            pend[r]      <= 1'b0;
            last_load[r] <= cycle;
            commit_load[r] <= cycle;

            // The hold runs W + 384 cycles from L + 1, W the widest window of
            // the set replaced, and a load in a hold ends it at the later end
            if (cfg_longest(active[r]) + URGENT_BUDGET > hold_n) begin
              hold_n = cfg_longest(active[r]) + URGENT_BUDGET;
            end
            if (!((hold_left[r] > 0) && (hold_trefi[r] > active[r].trefi))) begin
              hold_trefi[r] <= active[r].trefi;
            end
            if (hold_left[r] == 0) holds[r] <= holds[r] + 1;
          end else begin
            pend[r] <= 1'b1;
            if (!pend[r]) last_load[r] <= cycle;
          end
        end
        if ((state_n[r] == S_DISABLED) || (state_n[r] == S_OPENING)) hold_n = 0;
        hold_left[r] <= hold_n;
        if (owed_n[r] >= floor_n) pull_floor[r] <= floor_n;
        else if (hsp_valid && hsp_gap && (hsp_rank == r)) pull_floor[r] <= owed_n[r];
        else if (owed_n[r] > pull_floor[r]) pull_floor[r] <= owed_n[r];
      end

      // -----------------------------------------------------------------------
      // Handshake bookkeeping
      // -----------------------------------------------------------------------
      hsp_valid <= hs;
      hsp_cmd   <= int'(req_cmd);
      hsp_rank  <= int'(req_rank);
      hsp_banks <= req_banks;
      hsp_gap   <= hs && cmd_is_ref(int'(req_cmd)) &&
          ((max_age_of(int'(req_rank)) >= 4 * active[req_rank].postpone_max) ||
           ((state[req_rank] == S_SETTLING) && (round_done[req_rank] != 4'b0)));
      if (hs) begin
        rr = int'(req_rank);
        w  = cmd_window(active[rr], int'(req_cmd));
        last_hs[rr] <= cycle;
        if (int'(req_cmd) == C_REFAB) begin
          start_pend[rr] <= 1'b0;
          if (start_pend[rr]) start_hs[rr] <= cycle;
        end
        if (cycle + w > win_end_rank[rr]) win_end_rank[rr] <= cycle + w;
        if (cmd_is_ref(int'(req_cmd))) ref_cnt[rr] <= ref_cnt[rr] + 1;
        if (cmd_is_rfm(int'(req_cmd))) rfm_cnt[rr] <= rfm_cnt[rr] + 1;
        if (int'(req_cmd) == C_VRR) vrr_cnt[rr] <= vrr_cnt[rr] + 1;
      end
      if (req_valid && req_urgent && !hs) urgent_wait <= urgent_wait + 1;
      else urgent_wait <= 0;

      // -----------------------------------------------------------------------
      // Activation accounting
      // -----------------------------------------------------------------------
      for (int b = 0; b < FLAT_BANKS; b++) begin
        dec[b] = 0;
        inc[b] = 0;
      end
      if (hsp_valid) begin
        for (int b = 0; b < BANKS; b++) begin
          if (hsp_banks[b]) begin
            if (cmd_is_ref(hsp_cmd)) dec[hsp_rank*BANKS+b] = active[hsp_rank].ref_dec;
            else if (cmd_is_rfm(hsp_cmd)) dec[hsp_rank*BANKS+b] = active[hsp_rank].rfm_dec;
            else if (hsp_cmd == C_VRR) inc[hsp_rank*BANKS+b] = 1;
          end
        end
      end
      for (int l = 0; l < LANES; l++) begin
        if (act_valid[l]) begin
          inc[int'(act_rank[l])*BANKS+int'(act_bank[l])] += 1;
        end
      end
      for (int b = 0; b < FLAT_BANKS; b++) begin
        tr = b >> 5;
        if ((state_n[tr] == S_DISABLED) || (state_n[tr] == S_OPENING)) begin
          tv = (state_n[tr] == S_DISABLED) ? shadow_n.raa_mmt : active[tr].raa_mmt;
        end else begin
          tv = raa[b] - dec[b];
          if (tv < 0) tv = 0;
          tv = tv + inc[b];
          if (tv > RAA_SAT) tv = RAA_SAT;
        end
        if (tv != raa[b]) raa[b] <= tv;
        // The block follows the ceiling of the previous cycle, and a raise is
        // forbidden only at or above the ceilings of both cycles (5.3)
        if ((state[tr] == S_ACTIVE) && (raa[b] >= active[tr].raa_mmt)) begin
          last_ceiling[tr][b&3] <= cycle;
        end
        if ((state[tr] == S_ACTIVE) && (raa[b] >= mmt_prev[tr]) && !blocked[b]) begin
          do_fail($sformatf(
                  "rank %0d bank %0d count %0d at ceiling %0d but not blocked",
                  tr,
                  b & 31,
                  raa[b],
                  mmt_prev[tr]
                  ));
        end
        if ((state[tr] == S_ACTIVE) && (raa[b] >= active[tr].raa_mmt) &&
            (raa[b] >= mmt_prev[tr]) && (inc[b] > 0)) begin
          do_fail($sformatf(
                  "rank %0d bank %0d raised from %0d at ceiling %0d",
                  tr,
                  b & 31,
                  raa[b],
                  active[tr].raa_mmt
                  ));
        end
        if ((raa[b] > max_raa) && credit_state(state[tr])) max_raa <= raa[b];
      end
      for (int r = 0; r < RANKS; r++) mmt_prev[r] <= active[r].raa_mmt;

      // -----------------------------------------------------------------------
      // Sticky errors
      // -----------------------------------------------------------------------
      raised = '0;
      for (int e = 0; e < NUM_ERRORS; e++) cap_n[e] = capture[e];
      act_raised_n = '0;
      for (int e = 0; e < 4; e++) act_cap_n[e] = '0;
      for (int l = LANES - 1; l >= 0; l--) begin
        if (act_valid[l]) begin
          tf = int'(act_rank[l]) * BANKS + int'(act_bank[l]);
          tle = '0;
          tle[E_ACT_BLOCKED] = blocked[tf];
          tle[E_ACT_SAME_RANK] = (l == 1) && act_valid[0] && (act_rank[0] == act_rank[1]);
          tle[E_ACT_SPACING] = (cycle - last_act[tf] < ACT_SPACING) ||
              ((l == 1) && act_valid[0] && (act_rank[0] == act_rank[1]) &&
               (act_bank[0] == act_bank[1]));
          tle[E_ACT_RANK_OFF] = (state[int'(act_rank[l])] == S_DISABLED) ||
              (state[int'(act_rank[l])] == S_SELF_REFRESH);
          tcw = {6'b0, 1'(l), act_rank[l], act_bank[l], act_row[l]};
          for (int e = 0; e < 4; e++) if (tle[e]) act_cap_n[e] = tcw;
          act_raised_n |= tle[3:0];
        end
      end

      // The lanes are registered on entry, so an ACT error is raised in the
      // cycle after the ACT (section 9)
      act_raised_q <= act_raised_n;
      for (int e = 0; e < 4; e++) begin
        act_cap_q[e] <= act_cap_n[e];
        if (act_raised_q[e] && (!err[e] || clr[e])) cap_n[e] = act_cap_q[e];
      end
      raised[3:0] |= act_raised_q;
      for (int l = 0; l < LANES; l++) begin
        if (act_valid[l]) last_act[int'(act_rank[l])*BANKS+int'(act_bank[l])] <= cycle;
      end
      // LATE_REFRESH in the first cycle in which the balance or an age is
      // above the limit of the set active in that cycle (section 6.2), the
      // lowest-numbered rank captured
      for (int r = RANKS - 1; r >= 0; r--) begin
        over_now[r] = credit_state(state[r]) && ((owed[r] > 4 * active[r].postpone_max) ||
                                                 (max_age_of(r) > 4 * (active[r].postpone_max + 1)));
        if (over_now[r] && !over_q[r]) begin
          raised[E_LATE_REFRESH] = 1'b1;
          if (!err[E_LATE_REFRESH] || clr[E_LATE_REFRESH]) cap_n[E_LATE_REFRESH] = {7'b0, 2'(r), 23'b0};
        end
        over_q[r] <= over_now[r];
      end
      // Raised in the cycle after the last urgent cycle that allowed a handshake
      late_q     <= req_valid && req_urgent && !hs && (urgent_wait + 1 >= URGENT_MAX);
      late_cap_q <= {7'b0, req_rank, 5'b0, 15'b0, req_cmd};
      if (late_q) begin
        raised[E_URGENT_LATE] = 1'b1;
        if (!err[E_URGENT_LATE] || clr[E_URGENT_LATE]) begin
          cap_n[E_URGENT_LATE] = late_cap_q;
        end
      end
      for (int e = 0; e < NUM_ERRORS; e++) capture[e] <= cap_n[e];
      err <= (err & ~clr) | raised;
      err_quiet <= err_quiet & ~raised;
      if (raised != 0 || clr != 0) last_err_event <= cycle;
      irq_exp <= |(err & irq_en);
      if (irq !== irq_exp) do_fail($sformatf("irq %0d expected %0d", irq, irq_exp));

      // -----------------------------------------------------------------------
      // APB read expectation, taken in the setup phase
      // -----------------------------------------------------------------------
      if (psel && !penable) begin
        s = cycle;
        read_active <= !pwrite && addr_mapped(paddr);
        sweep_read  <= !pwrite && crn_tb.u_apb.sweep_active;
        exp_rmask   <= '1;
        exp_rdata   <= '0;
        for (int r = 0; r < RANKS; r++) exp_owed_valid[r] <= 1'b0;
        case (paddr)
          A_CTRL: begin
            td = '0;
            tm = 32'hFFFF_FF0F;
            for (int r = 0; r < RANKS; r++) begin
              td[4+r] = pend[r];
              if ((last_load[r] < s - 2) || fresh[r]) tm[4+r] = 1'b1;
            end
            exp_rdata <= td;
            exp_rmask <= tm;
          end
          A_RANK_EN: exp_rdata <= {28'b0, rank_en};
          A_IRQ_EN:  exp_rdata <= {26'b0, irq_en};
          A_ERR_STATUS: begin
            exp_rdata <= {26'b0, err};
            if (last_err_event >= s - 2) exp_rmask <= 32'hFFFF_FFC0 | 32'(err_quiet);
          end
          A_BUILD:   exp_rdata <= {31'b0, TRACKER_EN};
          A_ID:      exp_rdata <= ID_VALUE;
          default: begin
            if (is_shadow(paddr)) exp_rdata <= cfg_word(shadow, paddr);
            else if ((paddr >= A_ERR_CAPTURE) && (int'(paddr) < int'(A_ERR_CAPTURE) + 4 * NUM_ERRORS)) begin
              te = (int'(paddr) - int'(A_ERR_CAPTURE)) / 4;
              exp_rdata <= capture[te];
              if ((te >= 4) || (last_err_event >= s - 2)) exp_rmask <= '0;
              if (err_quiet[te]) exp_rmask <= '1;
            end else if (paddr >= A_RANK_STATUS) begin
              tr = (int'(paddr) - int'(A_RANK_STATUS)) / RANK_STRIDE;
              td = '0;
              tm = '0;
              case (paddr[4:0])
                5'h00: begin
                  td[7:0]   = 8'(owed[tr]);
                  td[11:8]  = round_done[tr];
                  td[14:12] = 3'(state[tr]);
                  td[16]    = pend[tr];
                  tm        = 32'hFFFE_0000;
                  if (quiet_credit(tr, s, earn[tr]) && credit_state(state[tr])) begin
                    tm[7:0] = 8'hFF;
                    exp_owed_valid[tr] <= 1'b1;
                  end
                  if ((last_hs[tr] < s - 3) && (active[tr].ref_per_bank != 0)) tm[11:8] = 4'hF;
                  if (last_state_chg[tr] < s - 3) tm[14:12] = 3'h7;
                  if (last_load[tr] < s - 2) tm[16] = 1'b1;
                  if (fresh[tr]) tm = '1;
                end
                5'h04: begin
                  td = 32'(ref_cnt[tr]);
                  tm = (last_hs[tr] < s - 3) ? '1 : '0;
                end
                5'h08: begin
                  td = 32'(rfm_cnt[tr]);
                  tm = (last_hs[tr] < s - 3) ? '1 : '0;
                end
                default: begin
                  td = 32'(vrr_cnt[tr]);
                  tm = (last_hs[tr] < s - 3) ? '1 : '0;
                end
              endcase
              exp_rdata <= td;
              exp_rmask <= tm;
            end
          end
        endcase
      end
    end

    sr_d1 <= rst_n ? sr_req : '0;
    sr_d2 <= rst_n ? sr_d1 : '0;
  end

  // ===========================================================================
  // Hot-row tracker (tracker build)
  // ===========================================================================
  // The tables, the VRR queue and the entry pipeline follow section 11 of the
  // interface specification cycle by cycle, so that every VRR row and every
  // hold is predicted exactly. The step of cycle c sees the lanes of cycle c
  // - 1, which are entered in cycle c, and the VRR handshaken in cycle c - 1.
  localparam int TRK_ENTRIES = 16;
  localparam int TRK_HALF = 32768;
  localparam int TRK_QUEUE = 4;
  localparam int TRK_WRITE = 4;
  localparam int TRK_DEFERRED = 1023;

  typedef struct {
    bit vrr;
    int bank;
    int row;
    int entered;
    bit cancelled;
    bit decided;
    bit mitigate;
    int period_t;
    int gap_g;
  } trk_op_t;

  typedef struct {
    int bank;
    int row;
    bit retry;
  } trk_vrr_t;

  int       trk_row          [RANKS][BANKS][TRK_ENTRIES];
  int       trk_cnt          [RANKS][BANKS][TRK_ENTRIES];
  int       trk_period       [RANKS][BANKS];
  int       trk_tie          [RANKS][BANKS];
  int       trk_victims      [RANKS][BANKS][$];
  int       trk_aggressor    [RANKS][BANKS];
  int       trk_vfull        [RANKS][BANKS];
  bit       trk_held         [RANKS][BANKS];
  trk_vrr_t trk_queue        [RANKS][$];
  trk_op_t  trk_flight       [RANKS][$];
  bit       trk_lane_valid   [LANES];
  int       trk_lane_rank    [LANES];
  int       trk_lane_bank    [LANES];
  int       trk_lane_row     [LANES];
  bit       trk_ev_valid;
  int       trk_ev_rank;
  int       trk_ev_bank;
  int       trk_ev_row;

  // Read by the checkers: the hold block of this cycle, the last cycle a
  // bank was held, and the last cycle a VRR to the bank was in the output
  // register
  bit       [FLAT_BANKS-1:0] trk_hold_q;
  int       trk_hold_last    [FLAT_BANKS];
  int       trk_resv_last    [FLAT_BANKS];

  // A lane ACT closer than TRK_ACT_SPACING to the previous one of its bank
  // can lose an update (section 11.3), so the model stops checking that
  // bank's rows and hold until its table is emptied
  bit       trk_inexact      [FLAT_BANKS];
  int       trk_n_inexact;

  // Statistics
  int       trk_mitigations;
  int       trk_holds;
  int       trk_cancels;
  int       trk_vrr_entered;
  int       trk_vrr_checked;
  int       trk_req_checked;
  int       trk_hold_checked;
  int       trk_urgent_checked;
  int       trk_max_queue;
  int       trk_spread_max;
  int       trk_skips;

  // Cases of sections 11.3 and 11.8 that the tracker tests aim at: a
  // cancelled VRR activation entered and written again, a VRR activation
  // entered while its rank is not ACTIVE, a VRR in the queue when the rank
  // starts SETTLING for self-refresh or for a cleared RANK_EN, and the
  // commits of cases 4 and 5 that change the victims of a mitigation
  int       trk_reentered;
  int       trk_retry_written;
  int       trk_vrr_entered_off;
  int       trk_made_off;
  int       trk_queue_at_sr;
  int       trk_queue_at_off;
  int       trk_join_sr;
  int       trk_join_off;
  int       trk_commit_decision;
  int       trk_commit_write;
  int       trk_commit_partial;
  int       trk_vrr_outside;

  initial begin
    trk_mitigations    = 0;
    trk_holds          = 0;
    trk_cancels        = 0;
    trk_vrr_entered    = 0;
    trk_vrr_checked    = 0;
    trk_req_checked    = 0;
    trk_hold_checked   = 0;
    trk_urgent_checked = 0;
    trk_max_queue      = 0;
    trk_spread_max     = 0;
    trk_skips          = 0;
    trk_n_inexact      = 0;
    trk_reentered       = 0;
    trk_retry_written   = 0;
    trk_vrr_entered_off = 0;
    trk_made_off        = 0;
    trk_queue_at_sr     = 0;
    trk_queue_at_off    = 0;
    trk_join_sr         = 0;
    trk_join_off        = 0;
    trk_commit_decision = 0;
    trk_commit_write    = 0;
    trk_commit_partial  = 0;
    trk_vrr_outside     = 0;
    trk_ev_valid       = 1'b0;
    for (int r = 0; r < RANKS; r++) trk_clear(r);
    for (int l = 0; l < LANES; l++) trk_lane_valid[l] = 1'b0;
    for (int b = 0; b < FLAT_BANKS; b++) begin
      trk_hold_q[b]    = 1'b0;
      trk_hold_last[b] = -100;
      trk_resv_last[b] = -100;
    end
  end

  function automatic void trk_clear(input int r);
    for (int b = 0; b < BANKS; b++) begin
      for (int e = 0; e < TRK_ENTRIES; e++) begin
        trk_row[r][b][e] = 0;
        trk_cnt[r][b][e] = 0;
      end
      trk_period[r][b]    = 0;
      trk_tie[r][b]       = 0;
      trk_aggressor[r][b] = -1;
      trk_victims[r][b].delete();
      trk_held[r][b] = 1'b0;
    end
    trk_queue[r].delete();
    trk_flight[r].delete();
    for (int b = 0; b < BANKS; b++) trk_inexact[r*BANKS+b] = 1'b0;
  endfunction

  // Victims x - 1, x + 1, x - 2, ... up to the blast radius, inside 0 to ROW_MAX
  function automatic void trk_victims_of(input int row, input cfg_t c, output int v[$]);
    v.delete();
    for (int d = 1; d <= c.blast_radius; d++) begin
      if ((row - d >= 0) && (row - d <= c.row_max)) v.push_back(row - d);
      if (row + d <= c.row_max) v.push_back(row + d);
    end
  endfunction

  function automatic void trk_mitigate(input int r, input int b, input int row);
    trk_victims_of(row, active[r], trk_victims[r][b]);
    trk_aggressor[r][b] = row;
    trk_vfull[r][b]     = trk_victims[r][b].size();
    trk_mitigations++;
  endfunction

  // One activation written into a bank's table (section 11.2)
  task automatic trk_update(input int r, input int b, input int row, input bit mitigate,
                            input int period_t, input int gap_g, output bit mit_done,
                            output int mit_row, output bit period_end);
    int hit;
    int low;
    int low_idx;
    int high;
    int high_idx;
    int period;
    bit all_high;
    mit_done   = 1'b0;
    mit_row    = 0;
    period_end = 1'b0;

    // Step 1: hit or replace the lowest entry
    low     = trk_cnt[r][b][0];
    low_idx = 0;
    for (int e = 1; e < TRK_ENTRIES; e++) begin
      if (trk_cnt[r][b][e] < low) begin
        low     = trk_cnt[r][b][e];
        low_idx = e;
      end
    end
    hit = -1;
    for (int e = 0; e < TRK_ENTRIES; e++) begin
      if ((trk_cnt[r][b][e] != 0) && (trk_row[r][b][e] == row)) hit = e;
    end
    if (hit >= 0) trk_cnt[r][b][hit]++;
    else begin
      trk_row[r][b][low_idx] = row;
      trk_cnt[r][b][low_idx] = low + 1;
    end

    // Steps 2 and 3: period end, then mitigation, skip or hold. The period
    // ends with T of the cycle after the entry, and a deferred period end is
    // the first activation after the pending mitigation is issued, whatever
    // T is then. The selected entry is mitigated only if it leads the
    // minimum before the update by G of the second cycle after the entry
    // (sections 11.2 and 11.8).
    period = trk_period[r][b] + 1;
    if ((trk_period[r][b] == TRK_DEFERRED) || (period >= period_t)) begin
      period_end = 1'b1;
      if (mitigate) begin
        high     = -1;
        high_idx = 0;
        for (int k = 0; k < TRK_ENTRIES; k++) begin
          if (trk_cnt[r][b][(trk_tie[r][b]+k)%TRK_ENTRIES] > high) begin
            high_idx = (trk_tie[r][b] + k) % TRK_ENTRIES;
            high     = trk_cnt[r][b][high_idx];
          end
        end
        if (high >= low + gap_g) begin
          mit_done = 1'b1;
          mit_row = trk_row[r][b][high_idx];
          trk_cnt[r][b][high_idx] = low;
          trk_tie[r][b] = (high_idx + 1) % TRK_ENTRIES;
        end else trk_skips++;
        trk_period[r][b] = 0;
      end else trk_period[r][b] = TRK_DEFERRED;
    end else trk_period[r][b] = period;

    // Step 4: normalization
    all_high = 1'b1;
    for (int e = 0; e < TRK_ENTRIES; e++) all_high &= (trk_cnt[r][b][e] >= TRK_HALF);
    if (all_high) for (int e = 0; e < TRK_ENTRIES; e++) trk_cnt[r][b][e] -= TRK_HALF;

    low  = trk_cnt[r][b][0];
    high = trk_cnt[r][b][0];
    for (int e = 1; e < TRK_ENTRIES; e++) begin
      if (trk_cnt[r][b][e] < low) low = trk_cnt[r][b][e];
      if (trk_cnt[r][b][e] > high) high = trk_cnt[r][b][e];
    end
    if (high - low > trk_spread_max) trk_spread_max = high - low;
    if (high >= 2 * TRK_HALF) do_fail($sformatf("tracker rank %0d bank %0d count overflow", r, b));
  endtask

  // One rank, one cycle
  task automatic trk_rank_step(input int r);
    trk_vrr_t push;
    bit       pushed;
    int       lane;
    bit       busy;
    trk_op_t  op;
    bit       mit_done;
    int       mit_row;
    bit       period_end;

    if (active[r].trk_en == 0) begin
      trk_clear(r);
      return;
    end

    // A VRR handshaken in the previous cycle takes the bank's first victim
    // and joins the queue
    pushed = 1'b0;
    if (trk_ev_valid && (trk_ev_rank == r)) begin
      if (trk_inexact[r*BANKS+trk_ev_bank]) begin
        if ((trk_victims[r][trk_ev_bank].size() != 0) &&
            (trk_victims[r][trk_ev_bank][0] == trk_ev_row))
          void'(trk_victims[r][trk_ev_bank].pop_front());
      end else if ((trk_victims[r][trk_ev_bank].size() == 0) ||
          (trk_victims[r][trk_ev_bank][0] != trk_ev_row)) begin
        do_fail($sformatf(
                "VRR rank %0d bank %0d row %0d issued, pending victims %p",
                r,
                trk_ev_bank,
                trk_ev_row,
                trk_victims[r][trk_ev_bank]
                ));
      end else void'(trk_victims[r][trk_ev_bank].pop_front());
      trk_vrr_checked++;
      if (trk_queue[r].size() >= TRK_QUEUE) do_fail($sformatf("rank %0d VRR queue overflow", r));
      push   = '{bank: trk_ev_bank, row: trk_ev_row, retry: 1'b0};
      if ((trk_ev_row > active[r].row_max) ||
          ((trk_aggressor[r][trk_ev_bank] - trk_ev_row > active[r].blast_radius) ||
           (trk_ev_row - trk_aggressor[r][trk_ev_bank] > active[r].blast_radius)))
        trk_vrr_outside++;
      pushed = 1'b1;
    end
    for (int b = 0; b < BANKS; b++) if (trk_victims[r][b].size() == 0) trk_held[r][b] = 1'b0;

    // T taken in the cycle after the entry, mitigation or hold decided one
    // cycle before the write
    foreach (trk_flight[r][i]) begin
      if (cycle - trk_flight[r][i].entered == 1) trk_flight[r][i].period_t = active[r].trk_period;
      if (cycle - trk_flight[r][i].entered == 2) trk_flight[r][i].gap_g = active[r].trk_gap;
      if (!trk_flight[r][i].cancelled && (cycle - trk_flight[r][i].entered == TRK_WRITE - 1)) begin
        trk_flight[r][i].decided  = 1'b1;
        trk_flight[r][i].mitigate = (trk_victims[r][trk_flight[r][i].bank].size() == 0);
      end
    end

    // Entry: the lower lane with an ACT to the rank in the previous cycle,
    // else the queue head
    lane = -1;
    for (int l = LANES - 1; l >= 0; l--) if (trk_lane_valid[l] && (trk_lane_rank[l] == r)) lane = l;
    if (lane >= 0) begin
      foreach (trk_flight[r][i]) begin
        if (trk_flight[r][i].vrr && !trk_flight[r][i].cancelled &&
            (trk_flight[r][i].bank == trk_lane_bank[lane])) begin
          trk_flight[r][i].cancelled = 1'b1;
          trk_queue[r][0].retry      = 1'b1;
          trk_cancels++;
        end
      end
      trk_flight[r].push_back('{vrr: 1'b0, bank: trk_lane_bank[lane], row: trk_lane_row[lane],
                              entered: cycle, cancelled: 1'b0, decided: 1'b0, mitigate: 1'b0,
                              period_t: 0, gap_g: 0});
    end else if (trk_queue[r].size() != 0) begin
      busy = 1'b0;
      foreach (trk_flight[r][i]) begin
        if (!trk_flight[r][i].cancelled && (cycle - trk_flight[r][i].entered <= TRK_WRITE) &&
            (cycle != trk_flight[r][i].entered) &&
            (trk_flight[r][i].vrr || (trk_flight[r][i].bank == trk_queue[r][0].bank))) begin
          busy = 1'b1;
        end
      end
      if (!busy) begin
        trk_flight[r].push_back('{vrr: 1'b1, bank: trk_queue[r][0].bank, row: trk_queue[r][0].row,
                                entered: cycle, cancelled: 1'b0, decided: 1'b0, mitigate: 1'b0,
                              period_t: 0, gap_g: 0});
        if (trk_queue[r][0].retry) trk_reentered++;
        if (state[r] != S_ACTIVE) trk_vrr_entered_off++;
      end
    end

    // Write: the update lands, mitigations and holds take effect
    foreach (trk_flight[r][i]) begin
      op = trk_flight[r][i];
      if ((cycle - op.entered == TRK_WRITE) && !op.cancelled) begin
        if (!op.decided) do_fail("tracker model: activation written without a decision");
        trk_update(r, op.bank, op.row, op.mitigate, op.period_t, op.gap_g, mit_done, mit_row,
                   period_end);
        if (mit_done) begin
          trk_mitigate(r, op.bank, mit_row);
          trk_commit_case(r, op.bank);
        end else if (period_end && (trk_victims[r][op.bank].size() != 0)) begin
          if (!trk_held[r][op.bank]) trk_holds++;
          trk_held[r][op.bank] = 1'b1;
        end
        if (period_end && (state[r] != S_ACTIVE)) trk_made_off++;
        if (op.vrr) begin
          if (trk_queue[r][0].retry) trk_retry_written++;
          void'(trk_queue[r].pop_front());
          trk_vrr_entered++;
        end
      end
    end
    for (int i = trk_flight[r].size() - 1; i >= 0; i--) begin
      if (cycle - trk_flight[r][i].entered >= TRK_WRITE) trk_flight[r].delete(i);
    end
    if (pushed) begin
      trk_queue[r].push_back(push);
      if (state[r] == S_SETTLING) begin
        if (settle_sr[r]) trk_join_sr++;
        else trk_join_off++;
      end
    end
    if (trk_queue[r].size() > trk_max_queue) trk_max_queue = trk_queue[r].size();
  endtask

  // A bank blocked by the tracker in this cycle: the hold, or the reservation
  // of a VRR in the output register in this or the previous cycle (section
  // 5.4 gives no cycle for the reservation, so both are allowed)
  function automatic bit trk_cause(input int f);
    bit resv;
    if (!TRACKER_EN) return 1'b0;
    if (trk_hold_q[f]) return 1'b1;
    resv = (trk_resv_last[f] >= cycle - 1) ||
        (req_valid && (int'(req_cmd) == C_VRR) && (int'(req_rank) == f / BANKS) &&
         req_banks[f%BANKS]);
    return resv && (raa[f] + 1 >= active[f/BANKS].raa_mmt);
  endfunction

  // Section 11.8, case 4: a mitigation written in the cycle after a load
  // that changed its victims took the new set (load in the decision cycle),
  // and one written in the cycle of such a load kept the old set (load in
  // the write cycle). trk_cfg_prev is the set of the previous cycle.
  cfg_t trk_cfg_prev     [RANKS];
  int   trk_mit_at       [RANKS];
  int   trk_mit_row      [RANKS];

  function automatic bit trk_victims_differ(input int row, input cfg_t a, input cfg_t b);
    int va[$];
    int vb[$];
    trk_victims_of(row, a, va);
    trk_victims_of(row, b, vb);
    return va != vb;
  endfunction

  function automatic void trk_commit_case(input int r, input int b);
    if (trk_victims_differ(trk_aggressor[r][b], active[r], trk_cfg_prev[r])) trk_commit_decision++;
    trk_mit_at[r]  = cycle;
    trk_mit_row[r] = trk_aggressor[r][b];
  endfunction

  // Pending victims of every bank, for the end-of-test report
  function automatic int trk_pending();
    int n;
    n = 0;
    for (int r = 0; r < RANKS; r++) for (int b = 0; b < BANKS; b++) n += trk_victims[r][b].size();
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Rank state and configuration changes (section 11.8)
  // ---------------------------------------------------------------------------
  // Every event is counted with the tracker state it met: a pending
  // mitigation, a held bank, a VRR in the queue or in flight, a mitigation
  // with some but not all of its victims taken.
  localparam int EV_SETTLING = 0;
  localparam int EV_SELF_REFRESH = 1;
  localparam int EV_DISABLED = 2;
  localparam int EV_ACTIVE = 3;
  localparam int EV_TRK_OFF = 4;
  localparam int EV_PERIOD = 5;
  localparam int EV_RADIUS = 6;
  localparam int EV_KINDS = 7;

  int   trk_ev_n         [EV_KINDS];
  int   trk_ev_pend      [EV_KINDS];
  int   trk_ev_held      [EV_KINDS];
  int   trk_ev_queue     [EV_KINDS];
  int   trk_ev_partial   [EV_KINDS];
  int   trk_state_q      [RANKS];
  cfg_t trk_cfg_q        [RANKS];
  int   trk_off_at       [RANKS];
  int   trk_cfg_chg      [RANKS];
  bit   trk_off_allowed  [RANKS];
  bit   trk_off_held     [FLAT_BANKS];
  int   trk_unhold_checked;
  int   trk_off_dropped;

  initial begin
    trk_unhold_checked = 0;
    trk_off_dropped    = 0;
    for (int k = 0; k < EV_KINDS; k++) begin
      trk_ev_n[k]       = 0;
      trk_ev_pend[k]    = 0;
      trk_ev_held[k]    = 0;
      trk_ev_queue[k]   = 0;
      trk_ev_partial[k] = 0;
    end
    for (int r = 0; r < RANKS; r++) begin
      trk_state_q[r]     = S_DISABLED;
      trk_cfg_q[r]       = cfg_reset();
      trk_off_at[r]      = -100;
      trk_cfg_chg[r]     = -100;
      trk_off_allowed[r] = 1'b0;
      trk_cfg_prev[r]    = cfg_reset();
      trk_mit_at[r]      = -100;
      trk_mit_row[r]     = 0;
    end
  end

  function automatic int trk_n_pending(input int r);
    int n;
    n = 0;
    for (int b = 0; b < BANKS; b++) if (trk_victims[r][b].size() != 0) n++;
    return n;
  endfunction

  function automatic int trk_n_held(input int r);
    int n;
    n = 0;
    for (int b = 0; b < BANKS; b++) if (trk_held[r][b] && (trk_victims[r][b].size() != 0)) n++;
    return n;
  endfunction

  function automatic int trk_n_partial(input int r);
    int n;
    n = 0;
    for (int b = 0; b < BANKS; b++) begin
      if ((trk_victims[r][b].size() != 0) && (trk_victims[r][b].size() < trk_vfull[r][b])) n++;
    end
    return n;
  endfunction

  // VRRs handshaken and not yet entered into the table: the queue without a
  // head in flight, and a VRR handshaken in the previous cycle
  function automatic int trk_n_waiting(input int r);
    int n;
    n = trk_queue[r].size() + int'(trk_ev_valid && (trk_ev_rank == r));
    foreach (trk_flight[r][i]) if (trk_flight[r][i].vrr && !trk_flight[r][i].cancelled) n--;
    return n;
  endfunction

  // VRRs handshaken and not yet written into the table
  function automatic int trk_n_queued(input int r);
    return trk_queue[r].size() + int'(trk_ev_valid && (trk_ev_rank == r));
  endfunction

  function automatic void trk_note(input int r, input int kind);
    trk_ev_n[kind]++;
    if (trk_n_pending(r) > trk_n_held(r)) trk_ev_pend[kind]++;
    if (trk_n_held(r) != 0) trk_ev_held[kind]++;
    if (trk_n_queued(r) != 0) trk_ev_queue[kind]++;
    if (trk_n_partial(r) != 0) trk_ev_partial[kind]++;
  endfunction

  // Events of this cycle, seen before the tables are stepped
  task automatic trk_events();
    for (int r = 0; r < RANKS; r++) begin
      if (state[r] != trk_state_q[r]) begin
        if ((state[r] == S_SETTLING) && (trk_n_waiting(r) != 0)) begin
          if (settle_sr[r]) trk_queue_at_sr++;
          else trk_queue_at_off++;
        end
        case (state[r])
          S_SETTLING:     trk_note(r, EV_SETTLING);
          S_SELF_REFRESH: trk_note(r, EV_SELF_REFRESH);
          S_DISABLED:     trk_note(r, EV_DISABLED);
          S_ACTIVE:       trk_note(r, EV_ACTIVE);
          default:        ;
        endcase
      end
      if ((active[r].trk_en == 0) && (trk_cfg_q[r].trk_en != 0)) begin
        // Cycle L + 1: everything is dropped, and a VRR of the rank in the
        // output register was loaded in cycle L and is still issued
        trk_note(r, EV_TRK_OFF);
        trk_off_at[r]      = cycle;
        trk_off_allowed[r] = req_valid && (int'(req_cmd) == C_VRR) && (int'(req_rank) == r);
        for (int b = 0; b < BANKS; b++) begin
          trk_off_held[r*BANKS+b] = trk_hold_q[r*BANKS+b];
          trk_off_dropped += trk_victims[r][b].size();
        end
      end else if (active[r].trk_en != 0) begin
        if (active[r].trk_period != trk_cfg_q[r].trk_period) begin
          trk_note(r, EV_PERIOD);
          trk_cfg_chg[r] = cycle;
        end
        if ((active[r].blast_radius != trk_cfg_q[r].blast_radius) ||
            (active[r].row_max != trk_cfg_q[r].row_max))
        begin
          trk_note(r, EV_RADIUS);
          trk_cfg_chg[r] = cycle;
          if ((trk_mit_at[r] == cycle - 1) &&
              trk_victims_differ(trk_mit_row[r], active[r], trk_cfg_q[r]))
            trk_commit_write++;
          // Case 5: a part-issued mitigation keeps a victim that the new
          // set leaves out
          for (int b = 0; b < BANKS; b++) begin
            if ((trk_victims[r][b].size() != 0) && (trk_victims[r][b].size() < trk_vfull[r][b])) begin
              foreach (trk_victims[r][b][i]) begin
                if ((trk_victims[r][b][i] > active[r].row_max) ||
                    (trk_victims[r][b][i] - trk_aggressor[r][b] > active[r].blast_radius) ||
                    (trk_aggressor[r][b] - trk_victims[r][b][i] > active[r].blast_radius)) begin
                  trk_commit_partial++;
                  break;
                end
              end
            end
          end
        end
      end

      // Cycle L + 2: a bank held in L + 1 is no longer blocked by the tracker
      if (trk_off_at[r] == cycle - 1) begin
        for (int b = 0; b < BANKS; b++) begin
          if (trk_off_held[r*BANKS+b] && blocked[r*BANKS+b] && !trk_cause(r * BANKS + b) &&
              !crn_tb.u_chk.win_open(r * BANKS + b) && (raa[r*BANKS+b] < active[r].raa_mmt) &&
              (state[r] == S_ACTIVE) && (last_state_chg[r] < cycle - 3) && !forced_now(r) &&
              (last_forced[r] < cycle - 3)) begin
            do_fail($sformatf("rank %0d bank %0d still blocked in the second cycle after TRK_EN cleared",
                              r, b));
          end
          if (trk_off_held[r*BANKS+b]) trk_unhold_checked++;
        end
      end

      // No VRR of a rank whose TRK_EN is 0, but the one loaded before
      if ((active[r].trk_en == 0) && req_valid && (int'(req_cmd) == C_VRR) && (int'(req_rank) == r)) begin
        if (!trk_off_allowed[r]) begin
          do_fail($sformatf(
                  "VRR bank mask %08h row %0d presented to rank %0d with TRK_EN 0 since cycle %0d",
                  req_banks,
                  req_row,
                  r,
                  trk_off_at[r]
                  ));
        end
        if (req_ready) trk_off_allowed[r] = 1'b0;
      end
      if (active[r].trk_en != 0) trk_off_allowed[r] = 1'b0;
      trk_state_q[r]  = state[r];
      trk_cfg_prev[r] = trk_cfg_q[r];
      trk_cfg_q[r]    = active[r];
    end
  endtask

  int trk_f;
  int trk_b;
  bit trk_urgent_q;

  // The hold block of the next cycle, written to trk_hold_q as a whole,
  // because the simulator queues each nonblocking write to an array element
  bit [FLAT_BANKS-1:0] trk_hold_n;

  always @(posedge clk) begin : trk_step
    if (TRACKER_EN) begin
      if (!rst_n) begin
        for (int r = 0; r < RANKS; r++) trk_clear(r);
        trk_ev_valid = 1'b0;
        for (int l = 0; l < LANES; l++) trk_lane_valid[l] = 1'b0;
        trk_hold_q <= '0;
        for (int r = 0; r < RANKS; r++) begin
          trk_state_q[r]     = S_DISABLED;
          trk_cfg_q[r]       = cfg_reset();
          trk_off_allowed[r] = 1'b0;
        end
      end else begin
        trk_events();
        for (int r = 0; r < RANKS; r++) trk_rank_step(r);

        // The held banks of the previous cycle are blocked in this one
        for (int f = 0; f < FLAT_BANKS; f++) begin
          if (trk_hold_q[f] && !trk_inexact[f]) begin
            trk_hold_checked++;
            if (!blocked[f]) begin
              do_fail($sformatf(
                      "rank %0d bank %0d held but not blocked: period %0d, T %0d, victims %p of aggressor %0d, T and R last changed in cycle %0d",
                      f / BANKS,
                      f % BANKS,
                      trk_period[f/BANKS][f%BANKS],
                      active[f/BANKS].trk_period,
                      trk_victims[f/BANKS][f%BANKS],
                      trk_aggressor[f/BANKS][f%BANKS],
                      trk_cfg_chg[f/BANKS]
                      ));
            end
          end
          trk_hold_n[f] = trk_held[f/BANKS][f%BANKS] && (trk_victims[f/BANKS][f%BANKS].size() != 0);
          if (trk_held[f/BANKS][f%BANKS]) trk_hold_last[f] <= cycle;
        end
        trk_hold_q <= trk_hold_n;

        // A VRR at the port is the first victim left of its bank, and it is
        // urgent only for a held bank or a settling rank
        if (req_valid && (int'(req_cmd) == C_VRR)) begin
          trk_b = 0;
          for (int b = 0; b < BANKS; b++) if (req_banks[b]) trk_b = b;
          trk_f = int'(req_rank) * BANKS + trk_b;
          trk_resv_last[trk_f] <= cycle;
          if ((active[req_rank].trk_en != 0) && !trk_inexact[trk_f]) begin
            trk_req_checked++;
            if ((trk_victims[req_rank][trk_b].size() == 0) ||
                (trk_victims[req_rank][trk_b][0] != int'(req_row))) begin
              do_fail($sformatf(
                      "VRR rank %0d bank %0d row %0d presented, pending victims %p",
                      req_rank,
                      trk_b,
                      req_row,
                      trk_victims[req_rank][trk_b]
                      ));
            end
          end
          // Checked in the first urgent cycle, because a request that turned
          // urgent while its rank was settling stays urgent after an abort
          if (req_urgent && !trk_urgent_q && !trk_inexact[trk_f]) begin
            trk_urgent_checked++;
            if ((trk_hold_last[trk_f] < cycle - 3) && (last_settling[req_rank] < cycle - 3)) begin
              do_fail($sformatf(
                      "VRR rank %0d bank %0d urgent without a hold or settling", req_rank, trk_b));
            end
          end
        end

        trk_urgent_q = req_valid && req_urgent && !req_ready;
        trk_ev_valid = req_valid && req_ready && (int'(req_cmd) == C_VRR);
        trk_ev_rank  = int'(req_rank);
        trk_ev_bank  = 0;
        for (int b = 0; b < BANKS; b++) if (req_banks[b]) trk_ev_bank = b;
        trk_ev_row = int'(req_row);
        for (int l = 0; l < LANES; l++) begin
          trk_f = int'(act_rank[l]) * BANKS + int'(act_bank[l]);
          if (act_valid[l] && ((cycle - last_act[trk_f] < ACT_SPACING) ||
                               ((l == 1) && act_valid[0] && (act_rank[0] == act_rank[1]) &&
                                (act_bank[0] == act_bank[1]))) && !trk_inexact[trk_f]) begin
            trk_inexact[trk_f] = 1'b1;
            trk_n_inexact++;
          end
          trk_lane_valid[l] = act_valid[l];
          trk_lane_rank[l]  = int'(act_rank[l]);
          trk_lane_bank[l]  = int'(act_bank[l]);
          trk_lane_row[l]   = int'(act_row[l]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request port and blocked mask from reset
  // ---------------------------------------------------------------------------
  // The outputs show a reset from the cycle after the first edge that samples
  // it and keep it through the first cycle after it (7.4). A rank then stays
  // DISABLED, OPENING or in SELF_REFRESH with every bank blocked until it is
  // first ACTIVE, and it opens with every count at RAA_MMT (7.2), so each
  // request to it is class 2 or 3, and urgent, until its first handshake.
  bit         rst_q;
  logic [3:0] cold;
  logic [3:0] opening_round;
  int         reset_port_checks;

  initial begin
    rst_q             = 1'b1;
    cold              = '0;
    opening_round     = '0;
    reset_port_checks = 0;
  end

  always @(posedge clk) begin : reset_port
    if (!rst_q) begin
      if (req_valid !== 1'b0) do_fail("req_valid high in reset or in the first cycle after it");
      if (blocked !== '1) do_fail("blocked not all ones in reset or in the first cycle after it");
      if (pready !== 1'b0) do_fail("pready high in reset or in the first cycle after it");
      if (!rst_n && (sr_ack !== '0)) do_fail("sr_ack high in reset");
      if (!rst_n && (irq !== 1'b0)) do_fail("irq high in reset");
      reset_port_checks <= reset_port_checks + 1;
    end else begin
      for (int r = 0; r < RANKS; r++) begin
        if (cold[r] && (blocked[r*BANKS+:BANKS] !== '1)) begin
          do_fail($sformatf(
                  "rank %0d in state %0d since reset has unblocked banks %08h",
                  r,
                  state[r],
                  ~blocked[r*BANKS+:BANKS]
                  ));
        end
        if (opening_round[r] && req_valid && (int'(req_rank) == r)) begin
          if (!req_urgent || !(cmd_is_ref(int'(req_cmd)) || cmd_is_rfm(int'(req_cmd)))) begin
            do_fail($sformatf(
                    "first request to rank %0d after reset is %s with urgent %0d",
                    r,
                    cmd_name(
                        int'(req_cmd)
                    ),
                    req_urgent
                    ));
          end
        end
        if (cold[r] || opening_round[r]) reset_port_checks <= reset_port_checks + 1;
      end
    end

    for (int r = 0; r < RANKS; r++) begin
      if (!rst_n) begin
        cold[r]          <= 1'b1;
        opening_round[r] <= 1'b1;
      end else begin
        if (state[r] == S_ACTIVE) cold[r] <= 1'b0;
        if (req_valid && req_ready && (int'(req_rank) == r)) opening_round[r] <= 1'b0;
      end
    end
    rst_q <= rst_n;
  end

  // A test that passes, or misses only a figure, has run both compares
  // after each of its resets
  final begin
    if (crn_tb.finished && (!crn_tb.failed || crn_tb.figure_only)) begin
      $display("model: %0d register sweeps after reset, %0d reads compared in full, %0d port checks",
               crn_tb.u_apb.sweeps_done, sweep_checks, reset_port_checks);
      if ((crn_tb.u_apb.sweeps_done == 0) || (sweep_checks != crn_tb.u_apb.sweep_reads) ||
          (reset_port_checks == 0)) begin
        $error("model: register sweep or port compare after reset did not run");
      end
    end
  end

endmodule
