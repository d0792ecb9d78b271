// =============================================================================
// crn_account_tb.sv : activation accounting unit testbench
// =============================================================================

// Model integers use only their low bits
/* verilator lint_off UNUSEDSIGNAL */
module crn_account_tb;
  import crn_pkg::*;

  // ---------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------
  localparam int RAA_LIMIT = (1 << RAA_WIDTH) - 1;
  localparam int VRR_HEADROOM = 3;
  localparam int MAX_ERRORS = 20;
  localparam int DEFAULT_CYCLES = 200000;
  localparam int WATCHDOG = 10_000_000;

  int unsigned     seed;
  string           test_name;
  int              cycles;
  int              cycle;
  int              errors;
  longint unsigned prng_state;

  // ---------------------------------------------------------------------------
  // Clock, reset and buses
  // ---------------------------------------------------------------------------
  logic            clk;
  logic            rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  crn_cfg_if cfg_bus ();
  crn_rank_if rank_bus ();
  crn_act_if act_bus ();
  crn_issue_if issue_bus ();
  crn_cand_if cand_bus ();
  crn_block_if block_bus ();

  logic [TOTAL_BANKS-1:0] vrr_ok;
  logic                   shadow_moved;

  // The tracker build, whose RFM need also follows the VRR headroom
  crn_act_account #(
      .TRACKER_EN(1'b1)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg_bus.account),
      .rank        (rank_bus.observer),
      .act         (act_bus.sink),
      .issue       (issue_bus.sink),
      .cand        (cand_bus.source),
      .block       (block_bus.account),
      .vrr_ok      (vrr_ok),
      .shadow_moved(shadow_moved)
  );

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  function automatic int unsigned next_random();
    prng_state ^= prng_state << 13;
    prng_state ^= prng_state >> 7;
    prng_state ^= prng_state << 17;
    return prng_state[47:16];
  endfunction

  // Uniform in lo .. hi
  function automatic int pick(input int lo, input int hi);
    return lo + int'(next_random() % $unsigned(hi - lo + 1));
  endfunction

  // True one time in n
  function automatic bit chance(input int n);
    return (next_random() % $unsigned(n)) == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus state
  // ---------------------------------------------------------------------------
  cfg_t                          rank_cfg           [  NUM_RANKS];
  logic        [  RAA_WIDTH-1:0] shadow_mmt;
  rank_state_e                   state              [  NUM_RANKS];
  int                            state_left         [  NUM_RANKS];
  bit                            from_disable       [  NUM_RANKS];
  int                            hot_bank           [  NUM_RANKS] [4];

  logic        [TOTAL_BANKS-1:0] blocked_q;
  logic        [TOTAL_BANKS-1:0] ceiling_seen;
  logic        [TOTAL_BANKS-1:0] vrr_ok_seen;
  logic        [TOTAL_BANKS-1:0] vrr_ok_shown;
  int                            last_act           [TOTAL_BANKS];

  int                            storm_left;
  int                            storm_rank;
  int                            storm_bank;
  logic        [  NUM_RANKS-1:0] cfg_loaded;
  logic        [  NUM_RANKS-1:0] cfg_loaded_q;
  logic        [  NUM_RANKS-1:0] cfg_loaded_qq;

  logic                          req_valid;
  cmd_e                          req_cmd;
  logic        [ RANK_WIDTH-1:0] req_rank;
  logic        [      BANKS-1:0] req_banks;
  logic                          hs;

  logic                          ev_valid;
  cmd_e                          ev_cmd;
  logic        [ RANK_WIDTH-1:0] ev_rank;
  logic        [      BANKS-1:0] ev_banks;

  // Candidate of the previous cycle, as an arbiter would see it
  logic        [  NUM_RANKS-1:0] cand_valid_seen;
  cmd_e                          cand_cmd_seen      [  NUM_RANKS];
  logic        [      BANKS-1:0] cand_banks_seen    [  NUM_RANKS];

  // ---------------------------------------------------------------------------
  // Reference model state
  // ---------------------------------------------------------------------------
  int                            model_count        [TOTAL_BANKS];
  int                            model_next         [TOTAL_BANKS];
  int                            imt_before         [  NUM_RANKS];
  int                            mmt_before         [  NUM_RANKS];
  int                            shadow_before;
  int                            rfm_threshold     [  NUM_RANKS];
  bit                            vrr_ok_next        [TOTAL_BANKS];
  bit                            vrr_ok_expect      [TOTAL_BANKS];

  // ---------------------------------------------------------------------------
  // Coverage tallies
  // ---------------------------------------------------------------------------
  int                            hit_ceiling;
  int                            hit_reserve_block;
  int                            hit_vrr_loaded;
  int                            hit_vrr_issued;
  int                            hit_vrr_replaced;
  int                            hit_vrr_refused;
  int                            hit_dec_floor_act;
  int                            hit_dec_and_act;
  int                            hit_double_lane;
  int                            hit_saturate;
  int                            hit_class_ceiling;
  int                            hit_class_due;
  int                            hit_rfm_all;
  int                            hit_rfm_set;
  int                            hit_mmt_lowered;
  int                            hit_shadow_refused;
  int                            hit_shadow_moved;
  int                            hit_rfm_floor;
  int                            hit_hold_exit;
  int                            hit_reset_traffic;
  int                            hit_legal_act;
  int                            hit_illegal_act;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic bit is_hold(input rank_state_e s);
    return (s == RANK_DISABLED) || (s == RANK_OPENING);
  endfunction

  function automatic logic [BANKS-1:0] set_mask(input int set);
    return set_banks(SET_WIDTH'(set));
  endfunction

  function automatic cfg_t random_cfg();
    cfg_t c;
    int   profile;
    c       = CFG_RESET;
    profile = pick(0, 9);
    if (profile < 3) begin
      c.raa_imt = RAA_WIDTH'(pick(1, 20));
      c.raa_mmt = RAA_WIDTH'(int'(c.raa_imt) + pick(1, 30));
    end else if (profile < 8) begin
      c.raa_imt = RAA_WIDTH'(pick(20, 80));
      c.raa_mmt = RAA_WIDTH'(int'(c.raa_imt) + pick(10, 140));
    end else begin
      c.raa_imt = RAA_WIDTH'(pick(500, 900));
      c.raa_mmt = RAA_WIDTH'(pick(1000, RAA_LIMIT));
    end
    case (pick(
        0, 5
    ))
      0:       c.ref_dec = '0;
      1:       c.ref_dec = RAA_WIDTH'(RAA_LIMIT);
      default: c.ref_dec = RAA_WIDTH'(pick(1, int'(c.raa_mmt)));
    endcase
    case (pick(
        0, 5
    ))
      0:       c.rfm_dec = '0;
      1:       c.rfm_dec = RAA_WIDTH'(RAA_LIMIT);
      default: c.rfm_dec = RAA_WIDTH'(pick(1, int'(c.raa_mmt)));
    endcase
    c.ref_per_bank = pick(0, 1) == 1;
    c.rfm_all_bank = pick(0, 2) == 0;
    return c;
  endfunction

  // Checker-only runs leave the comparison to the bound assertions
  bit model_off;

  task automatic fail(input string what);
    if (model_off) begin
      return;
    end
    errors++;
    if (errors <= MAX_ERRORS) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic drive_buses();
    for (int r = 0; r < NUM_RANKS; r++) begin
      cfg_bus.active[r] = rank_cfg[r];
      rank_bus.state[r] = state[r];
      rank_bus.owed[r]  = '0;
      for (int s = 0; s < REFRESH_SETS; s++) begin
        rank_bus.age[r][s] = '0;
      end
    end
    cfg_bus.rank_en           = '0;
    cfg_bus.shadow_mmt        = shadow_mmt;
    // The load strobe and the shadow TREFI are read by the credit timer only
    cfg_bus.load              = '0;
    cfg_bus.shadow_trefi      = CFG_RESET.trefi;
    rank_bus.earn             = '0;
    rank_bus.round_done       = '0;
    rank_bus.forced           = '0;
    rank_bus.window_open      = '0;
    block_bus.window          = '0;
    block_bus.blocked         = blocked_q;
    block_bus.hold_next       = '0;
    block_bus.drain_next      = '0;
    block_bus.rank_block_next = '0;
    cand_bus.held             = '0;
    issue_bus.hs              = hs;
    issue_bus.ev_valid        = ev_valid;
    issue_bus.ev_cmd          = ev_cmd;
    issue_bus.ev_rank         = ev_rank;
    issue_bus.ev_banks        = ev_banks;
    issue_bus.ev_row          = '0;
    issue_bus.req_valid       = req_valid;
    issue_bus.req_urgent      = 1'b0;
    issue_bus.req_cmd         = req_cmd;
    issue_bus.req_rank        = req_rank;
    issue_bus.req_banks       = req_banks;
    issue_bus.req_row         = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  task automatic reset_state();
    for (int r = 0; r < NUM_RANKS; r++) begin
      rank_cfg[r]     = CFG_RESET;
      state[r]        = RANK_DISABLED;
      state_left[r]   = pick(3, 40);
      from_disable[r] = 1'b0;
      imt_before[r]   = int'(RAA_IMT_RESET);
      rfm_threshold[r] = (int'(RAA_IMT_RESET) < int'(RAA_MMT_RESET) - VRR_HEADROOM) ?
          int'(RAA_IMT_RESET) : int'(RAA_MMT_RESET) - VRR_HEADROOM;
      mmt_before[r]   = int'(RAA_MMT_RESET);
      for (int i = 0; i < 4; i++) begin
        hot_bank[r][i] = pick(0, BANKS - 1);
      end
    end
    for (int b = 0; b < TOTAL_BANKS; b++) begin
      model_count[b] = int'(RAA_MMT_RESET);
      last_act[b]    = -TRK_ACT_SPACING;
    end
    for (int b = 0; b < TOTAL_BANKS; b++) begin
      vrr_ok_next[b]   = 1'b0;
      vrr_ok_expect[b] = 1'b0;
    end
    shadow_mmt      = RAA_MMT_RESET;
    shadow_before   = int'(RAA_MMT_RESET);
    blocked_q       = '1;
    ceiling_seen    = '1;
    vrr_ok_seen     = '0;
    vrr_ok_shown    = '0;
    cfg_loaded_q    = '0;
    cfg_loaded_qq   = '0;
    cand_valid_seen = '0;
    req_valid       = 1'b0;
    req_cmd         = CMD_REFAB;
    req_rank        = '0;
    req_banks       = '0;
    hs              = 1'b0;
    ev_valid        = 1'b0;
    ev_cmd          = CMD_REFAB;
    ev_rank         = '0;
    ev_banks        = '0;
    storm_left      = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Rank life cycle
  // ---------------------------------------------------------------------------
  task automatic step_ranks();
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (state_left[r] > 0) begin
        state_left[r]--;
      end else begin
        case (state[r])
          RANK_DISABLED: begin
            state[r]      = RANK_OPENING;
            state_left[r] = pick(2, 20);
          end
          RANK_OPENING: begin
            state[r]      = RANK_ACTIVE;
            state_left[r] = pick(500, 4000);
            hit_hold_exit++;
          end
          RANK_ACTIVE: begin
            state[r]      = RANK_SETTLING;
            state_left[r] = pick(10, 80);
          end
          RANK_SETTLING: begin
            from_disable[r] = chance(3);
            state[r]        = from_disable[r] ? RANK_DISABLED : RANK_SELF_REFRESH;
            state_left[r]   = pick(20, 300);
          end
          default: begin
            state[r]      = RANK_ACTIVE;
            state_left[r] = pick(500, 4000);
          end
        endcase
      end
      if (chance(4000)) begin
        for (int i = 0; i < 4; i++) begin
          hot_bank[r][i] = pick(0, BANKS - 1);
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  // A live rank loads only with no request of its own in the output register
  // or in the issue event, as a commit does at a round boundary.
  task automatic step_config();
    cfg_loaded_qq = cfg_loaded_q;
    cfg_loaded_q  = cfg_loaded;
    cfg_loaded    = '0;
    if (chance(300)) begin
      shadow_mmt = chance(2) ? RAA_WIDTH'(RAA_LIMIT) : RAA_WIDTH'(pick(2, RAA_LIMIT));
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      bit quiet;
      quiet = !(req_valid && (int'(req_rank) == r)) && !(ev_valid && (int'(ev_rank) == r));
      if ((state[r] == RANK_DISABLED) && chance(50)) begin
        rank_cfg[r]   = random_cfg();
        cfg_loaded[r] = 1'b1;
      end else if ((state[r] != RANK_DISABLED) && quiet && chance(1500)) begin
        cfg_t next_cfg;
        next_cfg = random_cfg();
        for (int bank = 0; bank < BANKS; bank++) begin
          if ((model_count[r*BANKS+bank] >= int'(next_cfg.raa_mmt)) &&
              (model_count[r*BANKS+bank] < int'(rank_cfg[r].raa_mmt))) begin
            hit_mmt_lowered++;
            break;
          end
        end
        rank_cfg[r]   = next_cfg;
        cfg_loaded[r] = 1'b1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Command port
  // ---------------------------------------------------------------------------
  task automatic step_port();
    // Issue event from last cycle's handshake
    ev_valid = hs;
    if (hs) begin
      ev_cmd    = req_cmd;
      ev_rank   = req_rank;
      ev_banks  = req_banks;
      req_valid = 1'b0;
      if (req_cmd == CMD_VRR) begin
        hit_vrr_issued++;
      end
    end

    // Urgent replacement of a waiting VRR
    if (req_valid && (req_cmd == CMD_VRR) && chance(40)) begin
      req_cmd   = CMD_REFAB;
      req_banks = '1;
      hit_vrr_replaced++;
    end

    // Load from last cycle's view, never for a rank that loads a new set. A
    // VRR loads two cycles after its candidate was shown, as through the
    // arbiter's two stages, and only if the rank's set stayed the same since
    // the eligibility check in the cycle before that.
    if (!req_valid && chance(3)) begin
      int kind;
      int r;
      r    = pick(0, NUM_RANKS - 1);
      kind = pick(0, 9);
      if (cfg_loaded[r]) begin
        kind = -1;
      end else if ((kind < 3) && cand_valid_seen[r] && (storm_left == 0)) begin
        req_valid = 1'b1;
        req_cmd   = cand_cmd_seen[r];
        req_rank  = RANK_WIDTH'(r);
        req_banks = cand_banks_seen[r];
      end else if ((kind < 7) && (state[r] == RANK_ACTIVE)) begin
        int bank;
        bank = chance(4) ? pick(0, BANKS - 1) : hot_bank[r][pick(0, 3)];
        if (vrr_ok_shown[r*BANKS+bank] && !cfg_loaded_q[r] && !cfg_loaded_qq[r]) begin
          req_valid = 1'b1;
          req_cmd   = CMD_VRR;
          req_rank  = RANK_WIDTH'(r);
          req_banks = {{(BANKS - 1) {1'b0}}, 1'b1} << bank;
          hit_vrr_loaded++;
        end else begin
          hit_vrr_refused++;
        end
      end else if ((storm_left == 0) &&
                   ((state[r] == RANK_ACTIVE) || (state[r] == RANK_SETTLING) || chance(
              20
          ))) begin
        req_valid = 1'b1;
        req_rank  = RANK_WIDTH'(r);
        case (pick(
            0, 3
        ))
          0: begin
            req_cmd   = CMD_REFAB;
            req_banks = '1;
          end
          1: begin
            req_cmd   = CMD_REFSB;
            req_banks = set_mask(pick(0, REFRESH_SETS - 1));
          end
          2: begin
            req_cmd   = CMD_RFMAB;
            req_banks = '1;
          end
          default: begin
            req_cmd   = CMD_RFMSB;
            req_banks = set_mask(pick(0, REFRESH_SETS - 1));
          end
        endcase
      end
    end

    // A VRR waits long enough for the ACTs behind its check to reach the
    // reservation's block
    hs = req_valid && ((req_cmd == CMD_VRR) ? chance(24) : chance(3));
  endtask

  // ---------------------------------------------------------------------------
  // ACT lanes
  // ---------------------------------------------------------------------------
  task automatic step_lanes();
    bit storm;
    bit stray;

    if ((storm_left == 0) && chance(4000)) begin
      storm_left = pick(200, 1500);
      storm_rank = pick(0, NUM_RANKS - 1);
      storm_bank = hot_bank[storm_rank][0];
    end
    storm = storm_left > 0;
    if (storm) begin
      storm_left--;
    end
    stray = chance(700);

    act_bus.valid = '0;
    for (int lane = 0; lane < ACT_LANES; lane++) begin
      act_bus.rank[lane] = RANK_WIDTH'(pick(0, NUM_RANKS - 1));
      act_bus.bank[lane] = BANK_WIDTH'(pick(0, BANKS - 1));
      act_bus.row[lane]  = ROW_WIDTH'(next_random());
    end

    if (storm || (stray && chance(2))) begin
      // Rule-breaking traffic onto the hot banks
      for (int lane = 0; lane < ACT_LANES; lane++) begin
        if (storm ? !chance(8) : (lane == 1)) begin
          int r;
          int bank;
          r    = pick(0, NUM_RANKS - 1);
          bank = hot_bank[r][pick(0, 3)];
          if (storm && !chance(4)) begin
            r    = storm_rank;
            bank = storm_bank;
          end
          act_bus.valid[lane] = 1'b1;
          act_bus.rank[lane]  = RANK_WIDTH'(r);
          act_bus.bank[lane]  = BANK_WIDTH'(bank);
          hit_illegal_act++;
        end
      end
    end else begin
      for (int lane = 0; lane < ACT_LANES; lane++) begin
        for (int attempt = 0; attempt < 3; attempt++) begin
          int r;
          int bank;
          int b;
          bit legal;
          r = pick(0, NUM_RANKS - 1);
          bank = chance(3) ? pick(0, BANKS - 1) : hot_bank[r][pick(0, 3)];
          b = r * BANKS + bank;
          legal = (state[r] == RANK_ACTIVE) && !blocked_q[b] &&
                  (cycle - last_act[b] >= TRK_ACT_SPACING);
          if ((lane == 1) && act_bus.valid[0] && (int'(act_bus.rank[0]) == r)) begin
            legal = 1'b0;
          end
          if (legal && !chance(5)) begin
            act_bus.valid[lane] = 1'b1;
            act_bus.rank[lane]  = RANK_WIDTH'(r);
            act_bus.bank[lane]  = BANK_WIDTH'(bank);
            hit_legal_act++;
            break;
          end
        end
      end
    end

    for (int lane = 0; lane < ACT_LANES; lane++) begin
      if (act_bus.valid[lane]) begin
        last_act[int'(act_bus.rank[lane])*BANKS+int'(act_bus.bank[lane])] = cycle;
      end
    end
    if ((&act_bus.valid) && (act_bus.rank[0] == act_bus.rank[1]) &&
        (act_bus.bank[0] == act_bus.bank[1])) begin
      hit_double_lane++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Check and predict, inputs of the cycle stable
  // ---------------------------------------------------------------------------
  task automatic check_cycle();
    int acts[TOTAL_BANKS];

    for (int b = 0; b < TOTAL_BANKS; b++) begin
      acts[b] = 0;
    end
    for (int lane = 0; lane < ACT_LANES; lane++) begin
      if (act_bus.valid[lane]) begin
        acts[int'(act_bus.rank[lane])*BANKS+int'(act_bus.bank[lane])]++;
      end
    end

    for (int r = 0; r < NUM_RANKS; r++) begin
      int mmt;
      mmt = int'(rank_cfg[r].raa_mmt);

      for (int bank = 0; bank < BANKS; bank++) begin
        int b;
        int lowered;
        int vrr;
        int reserve;
        int next;
        bit expect_ceiling;
        bit expect_vrr_ok;

        b       = r * BANKS + bank;
        lowered = 0;
        vrr     = 0;
        reserve = 0;
        if (ev_valid && (int'(ev_rank) == r) && ev_banks[bank]) begin
          if ((ev_cmd == CMD_REFAB) || (ev_cmd == CMD_REFSB)) begin
            lowered = int'(rank_cfg[r].ref_dec);
          end else if ((ev_cmd == CMD_RFMAB) || (ev_cmd == CMD_RFMSB)) begin
            lowered = int'(rank_cfg[r].rfm_dec);
          end else if (ev_cmd == CMD_VRR) begin
            vrr = 1;
          end
        end
        if (req_valid && (req_cmd == CMD_VRR) && (int'(req_rank) == r) && req_banks[bank]) begin
          reserve = 1;
        end

        // Count register against the model
        if (int'(u_dut.count_q[b]) != model_count[b]) begin
          fail($sformatf(
               "count of bank %0d: expected %0d, seen %0d", b, model_count[b], u_dut.count_q[b]));
        end

        if (is_hold(state[r])) begin
          next = mmt;
        end else begin
          next = model_count[b] - lowered;
          if (next < 0) begin
            next = 0;
            if (acts[b] > 0) begin
              hit_dec_floor_act++;
            end
          end
          if ((lowered > 0) && (acts[b] > 0)) begin
            hit_dec_and_act++;
          end
          next = next + acts[b] + vrr;
          if (next > RAA_LIMIT) begin
            next = RAA_LIMIT;
            hit_saturate++;
          end
        end
        model_next[b]  = next;

        expect_ceiling = is_hold(state[r]) || (next + reserve >= mmt);
        if (block_bus.ceiling_next[b] !== expect_ceiling) begin
          fail($sformatf(
               "ceiling_next of bank %0d: expected %0b, seen %0b",
               b,
               expect_ceiling,
               block_bus.ceiling_next[b]
               ));
        end
        if (expect_ceiling && (state[r] == RANK_ACTIVE)) begin
          hit_ceiling++;
          if (next < mmt) begin
            hit_reserve_block++;
          end
        end

        // Below the ceiling of the active set and of the shadow set, for
        // the next cycle
        expect_vrr_ok = !is_hold(state[r])
                     && (model_count[b] + vrr + reserve + VRR_HEADROOM < mmt)
                     && (model_count[b] + vrr + reserve + VRR_HEADROOM < int'(shadow_mmt));
        if ((state[r] == RANK_ACTIVE) && !expect_vrr_ok
            && (model_count[b] + vrr + reserve + VRR_HEADROOM < mmt)) begin
          hit_shadow_refused++;
        end
        vrr_ok_next[b] = expect_vrr_ok;
        if (vrr_ok[b] !== vrr_ok_expect[b]) begin
          fail($sformatf(
               "vrr_ok of bank %0d: expected %0b, seen %0b", b, vrr_ok_expect[b], vrr_ok[b]));
        end
      end

      check_candidate(r);
    end

    if (shadow_moved !== (int'(shadow_mmt) != shadow_before)) begin
      fail($sformatf(
           "shadow_moved: shadow RAA_MMT %0d after %0d, seen %0b",
           shadow_mmt,
           shadow_before,
           shadow_moved
           ));
    end
    if (shadow_moved) begin
      hit_shadow_moved++;
    end
  endtask

  // Candidate against the counts and last cycle's thresholds
  task automatic check_candidate(input int r);
    logic   [BANKS-1:0] needs_rfm;
    logic   [BANKS-1:0] at_ceiling;
    logic   [BANKS-1:0] covered;
    bit                 all_bank;
    bit                 expect_valid;
    bit                 one_set;
    class_e             expect_class;

    // Tracker build: the lower of RAA_IMT and the count at which vrr_ok is
    // low with no VRR in flight, both from two cycles back
    for (int bank = 0; bank < BANKS; bank++) begin
      at_ceiling[bank] = model_count[r*BANKS+bank] >= mmt_before[r];
      needs_rfm[bank]  = (model_count[r*BANKS+bank] >= rfm_threshold[r]) || at_ceiling[bank];
      if ((state[r] == RANK_ACTIVE) && (model_count[r*BANKS+bank] >= rfm_threshold[r])
          && (model_count[r*BANKS+bank] < imt_before[r])) begin
        hit_rfm_floor++;
      end
    end
    all_bank     = rank_cfg[r].rfm_all_bank && !rank_cfg[r].ref_per_bank;
    expect_valid = (state[r] == RANK_ACTIVE) && (|needs_rfm);
    covered      = cand_bus.banks[r];

    if (cand_bus.valid[r] !== expect_valid) begin
      fail($sformatf(
           "rank %0d candidate valid: expected %0b, seen %0b", r, expect_valid, cand_bus.valid[r]));
      return;
    end
    if (!expect_valid) begin
      return;
    end

    one_set = 1'b0;
    for (int s = 0; s < REFRESH_SETS; s++) begin
      if (covered == set_mask(s)) begin
        one_set = 1'b1;
      end
    end
    expect_class = (|(covered & at_ceiling)) ? CLASS_CEILING : CLASS_DUE;

    if (cand_bus.cmd[r] != (all_bank ? CMD_RFMAB : CMD_RFMSB)) begin
      fail($sformatf("rank %0d candidate command %0d", r, cand_bus.cmd[r]));
    end
    if (all_bank ? (covered != '1) : !one_set) begin
      fail($sformatf("rank %0d candidate banks %h", r, covered));
    end
    if (!(|(covered & needs_rfm))) begin
      fail($sformatf("rank %0d candidate covers no bank in need", r));
    end
    if ((|at_ceiling) && !(|(covered & at_ceiling))) begin
      fail($sformatf("rank %0d candidate skips a ceiling set", r));
    end
    if (cand_bus.klass[r] != expect_class) begin
      fail($sformatf(
           "rank %0d candidate class %0d, expected %0d", r, cand_bus.klass[r], expect_class));
    end
    if (cand_bus.row[r] != '0) begin
      fail($sformatf("rank %0d candidate row not zero", r));
    end

    if (expect_class == CLASS_CEILING) begin
      hit_class_ceiling++;
    end else begin
      hit_class_due++;
    end
    if (all_bank) begin
      hit_rfm_all++;
    end else begin
      hit_rfm_set++;
    end
  endtask

  // Registered views taken at the end of the cycle
  task automatic sample_outputs();
    ceiling_seen = block_bus.ceiling_next;
    vrr_ok_shown = vrr_ok_seen;
    vrr_ok_seen  = vrr_ok & {TOTAL_BANKS{!shadow_moved}};
    for (int r = 0; r < NUM_RANKS; r++) begin
      cand_valid_seen[r] = cand_bus.valid[r];
      cand_cmd_seen[r]   = cand_bus.cmd[r];
      cand_banks_seen[r] = cand_bus.banks[r];
    end
  endtask

  // Model registers at the clock edge
  task automatic advance_model();
    for (int b = 0; b < TOTAL_BANKS; b++) begin
      model_count[b]   = model_next[b];
      vrr_ok_expect[b] = vrr_ok_next[b];
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      int floor_mmt;
      floor_mmt = (mmt_before[r] < shadow_before) ? mmt_before[r] : shadow_before;
      floor_mmt = (floor_mmt > VRR_HEADROOM) ? floor_mmt - VRR_HEADROOM : 0;
      rfm_threshold[r] = (imt_before[r] < floor_mmt) ? imt_before[r] : floor_mmt;
    end
    shadow_before = int'(shadow_mmt);
    for (int r = 0; r < NUM_RANKS; r++) begin
      imt_before[r] = int'(rank_cfg[r].raa_imt);
      mmt_before[r] = int'(rank_cfg[r].raa_mmt);
    end
    // Guard: ceiling next-state plus every bank of a rank not ACTIVE
    blocked_q = ceiling_seen;
  endtask

  task automatic block_inactive_ranks();
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (state[r] != RANK_ACTIVE) begin
        blocked_q[r*BANKS+:BANKS] = '1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------
  task automatic run_reset(input int length);
    rst_n = 1'b0;
    reset_state();
    drive_buses();
    repeat (length) begin
      @(posedge clk);
      #1;
      cycle++;
      reset_state();
      step_lanes();
      drive_buses();
    end
    @(posedge clk);
    #1;
    cycle++;
    rst_n = 1'b1;
    reset_state();
    act_bus.valid = '0;
    drive_buses();
  endtask

  // ---------------------------------------------------------------------------
  // Directed: shadow RAA_MMT below the active one
  // ---------------------------------------------------------------------------
  // A commit may load the shadow set between the eligibility check and the
  // output register. Rank 1 leaves OPENING with every count held at 546 and
  // an active RAA_MMT of 770. A VRR to bank 13 is eligible in the next cycle
  // only while 546 + 3 is below the shadow RAA_MMT as well.
  localparam int SHADOW_RANK = 1;
  localparam int SHADOW_BANK = 13;
  localparam int HELD_COUNT = 546;

  int          shadow_prior_mmt;
  int          shadow_prior_shadow;
  rank_state_e shadow_prior_state;

  task automatic shadow_step(input int active_mmt, input int shadow, input rank_state_e rank_state);
    int b;
    bit expect_ok;

    @(posedge clk);
    #1;
    cycle++;
    advance_model();
    rank_cfg[SHADOW_RANK].raa_mmt = RAA_WIDTH'(active_mmt);
    shadow_mmt                    = RAA_WIDTH'(shadow);
    state[SHADOW_RANK]            = rank_state;
    block_inactive_ranks();
    drive_buses();

    @(negedge clk);
    check_cycle();
    sample_outputs();

    // vrr_ok follows the values of the step before
    b = SHADOW_RANK * BANKS + SHADOW_BANK;
    expect_ok = !is_hold(shadow_prior_state)
             && (HELD_COUNT + VRR_HEADROOM < shadow_prior_mmt)
             && (HELD_COUNT + VRR_HEADROOM < shadow_prior_shadow);
    if (vrr_ok[b] !== expect_ok) begin
      fail($sformatf(
           "shadow case, RAA_MMT %0d, shadow %0d: vrr_ok expected %0b, seen %0b",
           shadow_prior_mmt,
           shadow_prior_shadow,
           expect_ok,
           vrr_ok[b]
           ));
    end
    shadow_prior_mmt    = active_mmt;
    shadow_prior_shadow = shadow;
    shadow_prior_state  = rank_state;
  endtask

  task automatic run_shadow_vrr();
    rank_cfg[SHADOW_RANK].raa_imt = RAA_WIDTH'(20);
    shadow_prior_mmt    = int'(RAA_MMT_RESET);
    shadow_prior_shadow = int'(RAA_MMT_RESET);
    shadow_prior_state  = RANK_DISABLED;
    shadow_step(HELD_COUNT, 900, RANK_OPENING);
    shadow_step(HELD_COUNT, 900, RANK_OPENING);
    shadow_step(770, 549, RANK_ACTIVE);
    shadow_step(770, 550, RANK_ACTIVE);
    shadow_step(770, 1023, RANK_ACTIVE);
    shadow_step(549, 1023, RANK_ACTIVE);
    shadow_step(550, 550, RANK_ACTIVE);
    shadow_step(550, 35, RANK_ACTIVE);
    shadow_step(550, 35, RANK_ACTIVE);
    if (int'(u_dut.count_q[SHADOW_RANK*BANKS+SHADOW_BANK]) != HELD_COUNT) begin
      fail($sformatf(
           "shadow case: count expected %0d, seen %0d",
           HELD_COUNT,
           u_dut.count_q[SHADOW_RANK*BANKS+SHADOW_BANK]
           ));
    end
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED: %0d errors", test_name, errors);
      $fatal(1);
    end
  endtask

  initial begin
    int reset_at;

    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "account_random";
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    model_off = $test$plusargs("model_off");
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = DEFAULT_CYCLES;
    end
    prng_state = {32'h9E37_79B9 ^ seed, seed * 2 + 1};
    cycle      = 0;
    errors     = 0;
    reset_at   = cycles / 2 + pick(0, 1000);
    $display("crn_account_tb: seed %0d, %0d cycles", seed, cycles);

    act_bus.valid = '0;
    run_reset(3);
    @(negedge clk);
    check_cycle();
    sample_outputs();

    if (test_name == "account_shadow_vrr") begin
      run_shadow_vrr();
    end

    for (int n = 0; n < cycles; n++) begin
      @(posedge clk);
      #1;
      cycle++;
      advance_model();

      // Reset under traffic from random counter state
      if (n == reset_at) begin
        hit_reset_traffic++;
        run_reset(pick(1, 4));
        @(negedge clk);
        check_cycle();
        sample_outputs();
        continue;
      end

      step_ranks();
      block_inactive_ranks();
      step_config();
      step_port();
      step_lanes();
      drive_buses();

      @(negedge clk);
      check_cycle();
      sample_outputs();
      if (errors >= MAX_ERRORS) begin
        break;
      end
    end

    report();
  end

  initial begin
    #(longint'(WATCHDOG) * 10);
    $display("TEST %s FAILED: cycle watchdog expired", test_name);
    $fatal(1);
  end

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  task automatic need(input string name, input int value);
    $display("  %-22s %0d", name, value);
    if (value == 0) begin
      errors++;
      $display("ERROR: %s never happened", name);
    end
  endtask

  task automatic report();
    $display("Coverage tallies:");
    need("legal ACTs", hit_legal_act);
    need("rule-breaking ACTs", hit_illegal_act);
    need("two lanes, one bank", hit_double_lane);
    need("decrement and ACT", hit_dec_and_act);
    need("floor with ACT", hit_dec_floor_act);
    need("saturation", hit_saturate);
    need("ceiling while ACTIVE", hit_ceiling);
    need("blocked by reservation", hit_reserve_block);
    need("VRR loaded", hit_vrr_loaded);
    need("VRR refused", hit_vrr_refused);
    need("VRR issued", hit_vrr_issued);
    need("VRR replaced", hit_vrr_replaced);
    need("class 2 candidate", hit_class_ceiling);
    need("class 1 candidate", hit_class_due);
    need("RFMab candidate", hit_rfm_all);
    need("RFMsb candidate", hit_rfm_set);
    need("RAA_MMT lowered", hit_mmt_lowered);
    need("VRR refused by shadow", hit_shadow_refused);
    need("shadow RAA_MMT moved", hit_shadow_moved);
    need("RFM below RAA_IMT", hit_rfm_floor);
    need("hold released", hit_hold_exit);
    need("reset under traffic", hit_reset_traffic);
    if (errors == 0) begin
      $display("crn_account_tb: seed %0d, %0d cycles", seed, cycle);
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED: %0d errors", test_name, errors);
      $fatal(1);
    end
  endtask

endmodule

/* verilator lint_on UNUSEDSIGNAL */
