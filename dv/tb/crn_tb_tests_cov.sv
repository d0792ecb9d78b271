// =============================================================================
// crn_tb_tests_cov.sv : tests that close coverage gaps
// =============================================================================

module crn_tb_tests_cov
  import crn_tb_pkg::*;
();

  longint unsigned rng;
  int              seed;
  cfg_t            cfg;

  // Hammer kind of the accounting tests and row patterns of the tracker tests
  localparam int HAMMER_BANK = 0;
  localparam int P_MIX = 1;
  localparam int P_DOUBLE = 2;

  // ---------------------------------------------------------------------------
  // Basic steps
  // ---------------------------------------------------------------------------
  task automatic cyc(input int n);
    repeat (n) @(posedge crn_tb.clk);
  endtask

  function automatic int rnd(input int n);
    rng = rng_step(rng);
    return rng_pick(rng, n);
  endfunction

  function automatic int now();
    return crn_tb.cycle;
  endfunction

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    crn_tb.u_apb.write(addr, data);
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    crn_tb.u_apb.read(addr, data);
  endtask

  task automatic start(input cfg_t c, input logic [3:0] ranks);
    crn_tb.u_tests.start(c, ranks);
    crn_tb.u_tests.wait_active(ranks, 2000);
  endtask

  // RANK_STATUS.STATE of a rank against the specification and the model
  task automatic expect_state(input int r, input int state, input string what);
    logic [31:0] d;
    rd(A_RANK_STATUS + 12'(r * RANK_STRIDE), d);
    if (int'(d[14:12]) != state) begin
      crn_tb.fail($sformatf("%s: rank %0d STATE %0d expected %0d", what, r, d[14:12], state));
    end
    if (crn_tb.u_model.state[r] != state) begin
      crn_tb.fail($sformatf(
                  "%s: model state %0d of rank %0d, expected %0d",
                  what,
                  crn_tb.u_model.state[r],
                  r,
                  state
                  ));
    end
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng = rng_seed(seed, 13);
  end

  // ---------------------------------------------------------------------------
  // cov_rank_life
  // ---------------------------------------------------------------------------
  // RANK_EN cleared in OPENING disables the rank at once, and cleared in
  // SELF_REFRESH it takes effect when sr_req falls (section 7.2)
  task automatic t_rank_life();
    int limit;
    cfg = cfg_reset();
    crn_tb.watchdog_limit = 120_000;
    crn_tb.u_tests.sched_setup(TRAFFIC_RANDOM, 4'b0011, 200, READY_COOP);
    start(cfg, 4'b0001);
    cyc(3000 + rnd(2000));

    // disable in OPENING
    for (int k = 0; k < 3; k++) begin
      wr(A_RANK_EN, 32'h3);
      cyc(rnd(100));
      if (crn_tb.u_model.state[1] != S_OPENING) crn_tb.fail("rank 1 not OPENING after the enable");
      wr(A_RANK_EN, 32'h1);
      cyc(2);
      expect_state(1, S_DISABLED, "RANK_EN cleared in OPENING");
      if (crn_tb.blocked[BANKS+:BANKS] != '1) crn_tb.fail("disabled rank 1 has unblocked banks");
      cyc(500 + rnd(500));
    end

    // disable in SELF_REFRESH
    crn_tb.u_tests.sr_req[0] <= 1'b1;
    crn_tb.u_tests.wait_sr_ack(4'b0001, 1'b1, 20_000);
    cyc(200 + rnd(500));
    wr(A_RANK_EN, 32'h0);
    cyc(20);
    expect_state(0, S_SELF_REFRESH, "RANK_EN cleared in SELF_REFRESH");
    if (crn_tb.sr_ack[0] !== 1'b1) crn_tb.fail("sr_ack fell before sr_req");
    crn_tb.u_tests.sr_req[0] <= 1'b0;
    crn_tb.u_tests.wait_sr_ack(4'b0001, 1'b0, 100);
    cyc(2);
    expect_state(0, S_DISABLED, "sr_req fell after RANK_EN was cleared");

    // both ranks back to work
    wr(A_RANK_EN, 32'h3);
    limit = now() + 2000;
    while ((crn_tb.u_model.state[0] != S_ACTIVE) || (crn_tb.u_model.state[1] != S_ACTIVE)) begin
      if (now() > limit) crn_tb.fail("ranks 0 and 1 not ACTIVE after the enable");
      @(posedge crn_tb.clk);
    end
    cyc(20_000);
    crn_tb.u_tests.finish(6'h0, 4'b0011);
  endtask

  // ---------------------------------------------------------------------------
  // cov_trefi_3750
  // ---------------------------------------------------------------------------
  // The 64 ms interval of the design review (3,750.0 cycles), short span
  task automatic t_trefi_3750();
    cfg = cfg_reset();
    cfg.trefi = 'h0EA600;
    crn_tb.watchdog_limit = 120_000;
    crn_tb.u_tests.rate_2x <= 4'(rnd(16));
    crn_tb.u_tests.sched_setup(TRAFFIC_RANDOM, 4'hF, 250, READY_RANDOM);
    crn_tb.u_sched.burst_permille  <= 2;
    crn_tb.u_sched.burst_max       <= 4000;
    crn_tb.u_sched.accept_permille <= 300;
    start(cfg, 4'hF);
    for (int k = 0; k < 4; k++) begin
      cyc(20_000);
      crn_tb.u_tests.check_credit(rnd(RANKS));
    end
    crn_tb.u_tests.finish(6'h0, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // cov_rfm_rates
  // ---------------------------------------------------------------------------
  // RFMab and RFMsb at 2x, and RFMsb in per-bank mode at both rates
  task automatic t_rfm_rates();
    crn_tb.watchdog_limit = 200_000;
    crn_tb.u_tests.rate_2x <= 4'hF;
    crn_tb.u_tests_acc.hammer_phase(HAMMER_BANK, 1'b1, 1'b0, 30_000);
    crn_tb.u_tests_acc.hammer_phase(HAMMER_BANK, 1'b0, 1'b0, 30_000);
    crn_tb.u_tests_acc.hammer_phase(HAMMER_BANK, 1'b0, 1'b1, 30_000);
    crn_tb.u_tests.rate_2x <= 4'h0;
    crn_tb.u_tests_acc.hammer_phase(HAMMER_BANK, 1'b0, 1'b1, 30_000);
    crn_tb.u_tests_acc.summary("cov_rfm_rates");
    crn_tb.u_tests.finish(6'h0, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // cov_vrr_rates
  // ---------------------------------------------------------------------------
  // Hot rows on a 1x rank and a 2x rank, in all-bank and then per-bank mode
  task automatic t_vrr_rates();
    cfg = cfg_reset();
    cfg.trk_en = 1;
    crn_tb.u_tests_trk.setup(cfg, 200_000);
    crn_tb.u_tests_trk.clear_patterns();
    crn_tb.u_tests_trk.set_pattern(rnd(BANKS), P_MIX);
    crn_tb.u_tests_trk.set_pattern(BANKS + rnd(BANKS), P_DOUBLE);
    crn_tb.u_tests.rate_2x <= 4'b0010;
    crn_tb.u_tests.sched_setup(TRAFFIC_RANDOM, 4'b0011, 0, READY_COOP);
    crn_tb.u_tests.start(cfg, 4'b0011);
    crn_tb.u_tests_trk.pat_on    = 1'b1;
    crn_tb.u_tests_trk.dev_check = 1'b1;
    cyc(40_000);
    cfg.ref_per_bank = 1;
    wr(A_MODE, cfg_word(cfg, A_MODE));
    crn_tb.u_tests.commit_and_wait(20_000);
    cyc(40_000);
    crn_tb.u_tests_trk.pat_on = 1'b0;
    crn_tb.u_tests.sched_setup(TRAFFIC_IDLE, 4'b0000, 0, READY_COOP);
    cyc(200);
    crn_tb.u_tests_trk.report_device(cfg);
    crn_tb.u_tests.finish(6'h0, 4'b0011);
  endtask

  // ---------------------------------------------------------------------------
  // cov_late_refresh
  // ---------------------------------------------------------------------------
  // A scheduler that breaks the urgent rule and withholds a forced refresh
  // for more than POSTPONE_MAX intervals raises URGENT_LATE and then
  // LATE_REFRESH (section 6.2). The model's balance limit is a check of a
  // scheduler that keeps the rules, so it is off while the rule is broken.
  task automatic t_late_refresh();
    logic [31:0] d;
    int          limit;
    cfg = cfg_reset();
    crn_tb.watchdog_limit = 120_000;
    crn_tb.u_tests.sched_setup(TRAFFIC_RANDOM, 4'b0001, 200, READY_WITHHOLD);
    crn_tb.u_sched.urgent_mode <= URGENT_EXACT;
    start(cfg, 4'b0001);
    limit = now() + 40_000;
    crn_tb.u_sched.arm_hold(crn_tb.u_sched.HOLD_URGENT_REF, -1);
    forever begin
      @(negedge crn_tb.clk);
      if (crn_tb.u_sched.hold_fire) break;
      if (now() > limit) crn_tb.fail("no forced refresh");
    end
    crn_tb.u_model.limit_check = 1'b0;
    limit = now() + 8 * 3744;
    while (crn_tb.u_model.owed[0] <= 4 * cfg.postpone_max) begin
      if (now() > limit) crn_tb.fail("balance never passed its limit");
      @(negedge crn_tb.clk);
    end
    $display("rank 0 balance %0d above the limit %0d at cycle %0d", crn_tb.u_model.owed[0],
             4 * cfg.postpone_max, now());
    // ready and the urgent count are free again at the tenth rising edge
    cyc(9);
    crn_tb.u_sched.stop_hold();
    cyc(1);
    crn_tb.u_sched.set_ready(READY_COOP);
    limit = now() + 20_000;
    while (crn_tb.u_model.owed[0] > 4 * cfg.postpone_max) begin
      if (now() > limit) crn_tb.fail("balance not back under its limit");
      @(posedge crn_tb.clk);
    end
    crn_tb.u_model.limit_check = 1'b1;
    rd(A_ERR_CAPTURE + 12'(4 * E_LATE_REFRESH), d);
    if (d[24:23] != 2'd0) crn_tb.fail($sformatf("ERR_CAPTURE_4 0x%08h, rank 0 expected", d));
    cyc(10_000);
    crn_tb.u_tests.finish(6'h30, 4'b0001);
  endtask

  // ---------------------------------------------------------------------------
  // credit_clamp_urgent_late
  // ---------------------------------------------------------------------------
  // Ranks 1 to 3 in all-bank mode at 2x with windows of 2 cycles and the
  // least TREFI of the refresh rule (section 8.3), every bank pending and no
  // request taken, the urgent ones included, until every balance and age has
  // stayed at 127 for several slots (section 6.2). Rank 0 stays DISABLED, so
  // neither error capture can read as its reset value. The scheduler model
  // holds its ready low and its urgent count at zero for the whole hold, so
  // its own urgent-wait check never counts the broken rule. The model's
  // balance and gap limits are checks of a scheduler that keeps the rules,
  // so they are off from the first urgent cycle until every rank is back
  // within them. Every other checker stays on.
  localparam int CLAMP_TOP = 127;
  localparam int CLAMP_LOST = 8;
  localparam logic [3:0] CLAMP_RANKS = 4'b1110;

  bit clamp_mon;
  bit cm_hold;
  int cm_owed     [RANKS];
  int cm_age      [RANKS];
  int cm_earned   [RANKS];
  int cm_issued   [RANKS];
  int cm_lost     [RANKS];
  int cm_age_sat  [RANKS];
  int cm_set_age  [RANKS] [SETS];
  int cm_age_earn [RANKS];
  int cm_exp_lost [RANKS];
  int cm_owed_top [RANKS];
  int cm_age_top  [RANKS];
  int cm_over_at;
  int cm_over_rank;

  initial begin
    clamp_mon = 1'b0;
    cm_hold   = 1'b0;
  end

  task automatic clamp_mon_start();
    for (int r = 0; r < RANKS; r++) begin
      cm_owed[r]     = crn_tb.u_model.owed[r];
      cm_age[r]      = crn_tb.u_model.max_age_of(r);
      cm_earned[r]   = crn_tb.u_model.earned[r];
      cm_issued[r]   = crn_tb.u_model.issued[r];
      cm_lost[r]     = crn_tb.u_model.sat_lost[r];
      cm_age_sat[r]  = crn_tb.u_model.age_sat[r];
      cm_exp_lost[r] = 0;
      cm_age_earn[r] = 0;
      for (int s = 0; s < SETS; s++) cm_set_age[r][s] = crn_tb.u_model.age[r][s];
      cm_owed_top[r] = -1;
      cm_age_top[r]  = -1;
    end
    cm_over_at   = -1;
    cm_over_rank = -1;
    clamp_mon    = 1'b1;
  endtask

  // Model state of each cycle against the one before, sampled between edges
  always @(negedge crn_tb.clk) begin
    int owed_now;
    int age_now;
    int earn_d;
    int issue_d;
    int lost_d;
    int top_sets;
    if (clamp_mon) begin
      for (int r = 0; r < RANKS; r++) begin
        owed_now = crn_tb.u_model.owed[r];
        age_now  = crn_tb.u_model.max_age_of(r);
        earn_d   = crn_tb.u_model.earned[r] - cm_earned[r];
        issue_d  = crn_tb.u_model.issued[r] - cm_issued[r];
        lost_d   = crn_tb.u_model.sat_lost[r] - cm_lost[r];
        if ((owed_now > CLAMP_TOP) || (owed_now < -128)) begin
          crn_tb.fail($sformatf("rank %0d balance %0d outside -128..127", r, owed_now));
        end
        for (int s = 0; s < SETS; s++) begin
          if (crn_tb.u_model.age[r][s] > CLAMP_TOP) begin
            crn_tb.fail($sformatf("rank %0d set %0d age %0d above 127", r, s,
                                  crn_tb.u_model.age[r][s]));
          end
        end
        if (cm_hold && (issue_d != 0)) begin
          crn_tb.fail($sformatf("rank %0d refresh handshaken during the hold", r));
        end
        // A slot is lost exactly when it is earned at 127 without a refresh
        if ((earn_d == 1) && (issue_d == 0) && (cm_owed[r] == CLAMP_TOP)) begin
          cm_exp_lost[r]++;
          if ((lost_d != 1) || (owed_now != CLAMP_TOP)) begin
            crn_tb.fail($sformatf("rank %0d slot earned at 127: lost %0d, balance %0d", r, lost_d,
                                  owed_now));
          end
        end else if (lost_d != 0) begin
          crn_tb.fail($sformatf("rank %0d lost %0d slots at balance %0d (earned %0d issued %0d)", r,
                                lost_d, cm_owed[r], earn_d, issue_d));
        end
        // Likewise a set's age at 127 loses the slot and stays at 127
        top_sets = 0;
        for (int s = 0; s < SETS; s++) if (cm_set_age[r][s] == CLAMP_TOP) top_sets++;
        if ((earn_d == 1) && (issue_d == 0)) begin
          if (top_sets != 0) cm_age_earn[r]++;
          if (crn_tb.u_model.age_sat[r] - cm_age_sat[r] != top_sets) begin
            crn_tb.fail($sformatf("rank %0d: %0d ages at 127 earned a slot, model lost %0d", r,
                                  top_sets, crn_tb.u_model.age_sat[r] - cm_age_sat[r]));
          end
          for (int s = 0; s < SETS; s++) begin
            if ((cm_set_age[r][s] == CLAMP_TOP) && (crn_tb.u_model.age[r][s] != CLAMP_TOP)) begin
              crn_tb.fail($sformatf("rank %0d set %0d age left 127 with no refresh", r, s));
            end
          end
        end else if ((crn_tb.u_model.age_sat[r] != cm_age_sat[r]) && (top_sets == 0)) begin
          crn_tb.fail($sformatf("rank %0d age counted at its bound from %0d", r, cm_age[r]));
        end
        if ((owed_now == CLAMP_TOP) && (cm_owed_top[r] < 0)) cm_owed_top[r] = crn_tb.cycle;
        if ((age_now == CLAMP_TOP) && (cm_age_top[r] < 0)) cm_age_top[r] = crn_tb.cycle;
        cm_owed[r]    = owed_now;
        cm_age[r]     = age_now;
        cm_earned[r]  = crn_tb.u_model.earned[r];
        cm_issued[r]  = crn_tb.u_model.issued[r];
        cm_lost[r]    = crn_tb.u_model.sat_lost[r];
        cm_age_sat[r] = crn_tb.u_model.age_sat[r];
        for (int s = 0; s < SETS; s++) cm_set_age[r][s] = crn_tb.u_model.age[r][s];
      end
      // LATE_REFRESH captures the lowest rank of the first cycle over a limit
      if (cm_over_at < 0) begin
        for (int r = RANKS - 1; r >= 0; r--) begin
          if ((crn_tb.u_model.owed[r] > 4 * cfg.postpone_max) ||
              (crn_tb.u_model.max_age_of(r) > 4 * (cfg.postpone_max + 1))) begin
            cm_over_rank = r;
          end
        end
        if (cm_over_rank >= 0) cm_over_at = crn_tb.cycle;
      end
    end
  end

  // First cycle of the balance or age v of a rank that starts at s0 in its
  // first ACTIVE cycle t0 and earns a slot per TREFI / 2 cycles (section 6.1)
  function automatic int clamp_cycle(input int t0, input int s0, input int v, input int trefi);
    longint need;
    need = longint'(v) - longint'(s0);
    need = need * longint'(trefi);
    return t0 + int'((need + 2 * 4 * FRAC_ONE - 1) / (2 * 4 * FRAC_ONE));
  endfunction

  // OWED of one rank read over APB. In the hold every rank is at 127 or
  // climbing to it, so a read that shows less than an earlier one fails.
  task automatic clamp_read(input int r, input bit at_top, inout int last);
    logic [31:0] d;
    rd(A_RANK_STATUS + 12'(r * RANK_STRIDE), d);
    if (at_top && (d[7:0] != 8'h7F)) begin
      crn_tb.fail($sformatf("rank %0d OWED 0x%02h at the bound, 0x7F expected", r, d[7:0]));
    end
    if (at_top && ((int'(d[14:12]) != S_ACTIVE) || !d[15])) begin
      crn_tb.fail($sformatf("rank %0d RANK_STATUS 0x%08h, ACTIVE and FORCED expected", r, d));
    end
    if ((last >= 0) && (int'($signed(d[7:0])) < last)) begin
      crn_tb.fail($sformatf("rank %0d OWED 0x%02h fell from %0d with no refresh", r, d[7:0], last));
    end
    last = int'($signed(d[7:0]));
  endtask

  task automatic t_credit_clamp();
    cfg_t        c0;
    logic [31:0] d;
    int          limit;
    int          t_fire;
    int          late_rank;
    int          late_cmd;
    int          t0;
    int          checks;
    int          top_reads;
    int          last_owed[RANKS];
    bit          done;
    int          r;

    // Least TREFI of the refresh rule with windows of 2 cycles (section 8.3)
    cfg = cfg_reset();
    cfg.trfc_ab = 2;
    cfg.trfc_sb = 2;
    cfg.trfm_ab = 2;
    cfg.trfm_sb = 2;
    cfg.tvrr    = 2;
    cfg.trefi   = 512 * (2 + 384);
    c0 = cfg;
    c0.trefi = cfg.trefi - 1;
    if (!cfg_legal(cfg, 1'b0) || cfg_legal(c0, 1'b0)) crn_tb.fail("TREFI not the rule's least");
    crn_tb.watchdog_limit = 100_000;

    // Windows first, then TREFI, while every rank is DISABLED. No ACT is
    // sent, so the tracker build runs without hot rows and TRK_EN.
    crn_tb.u_tests_trk.hot_auto = 1'b0;
    c0 = cfg;
    c0.trefi = cfg_reset().trefi;
    crn_tb.u_tests.rate_2x <= CLAMP_RANKS;
    crn_tb.u_tests.sched_setup(TRAFFIC_IDLE, 4'h0, 0, READY_WITHHOLD);
    crn_tb.u_sched.urgent_mode <= URGENT_EXACT;
    crn_tb.u_sched.pend_extra = '1;
    start(c0, 4'h0);
    wr(A_TREFI, cfg_word(cfg, A_TREFI));
    rd(A_TREFI, d);
    if (d != cfg_word(cfg, A_TREFI)) crn_tb.fail($sformatf("TREFI 0x%08h not taken", d));
    wr(A_IRQ_EN, 32'h30);

    // No request taken from the first urgent one on
    crn_tb.u_sched.arm_hold(crn_tb.u_sched.HOLD_URGENT, -1);
    cyc(1);
    wr(A_RANK_EN, {28'b0, CLAMP_RANKS});
    limit = now() + 1000;
    forever begin
      @(negedge crn_tb.clk);
      if (crn_tb.u_sched.hold_fire) break;
      if (now() > limit) crn_tb.fail("no urgent request");
    end
    crn_tb.u_model.limit_check = 1'b0;
    t_fire    = now();
    late_rank = int'(crn_tb.req_rank);
    late_cmd  = int'(crn_tb.req_cmd);
    if (late_cmd != C_REFAB) crn_tb.fail($sformatf("first urgent request %s", cmd_name(late_cmd)));
    t0 = crn_tb.u_model.active_since[1];
    if (late_rank == 0) crn_tb.fail("request of the disabled rank 0");
    for (r = 1; r < RANKS; r++) begin
      if (crn_tb.u_model.active_since[r] != t0) crn_tb.fail("ranks not ACTIVE in one cycle");
      if ((crn_tb.u_model.owed[r] != cfg.force_level) ||
          (crn_tb.u_model.max_age_of(r) != cfg.force_level + 4)) begin
        crn_tb.fail($sformatf("rank %0d starts at balance %0d age %0d", r, crn_tb.u_model.owed[r],
                              crn_tb.u_model.max_age_of(r)));
      end
    end
    for (r = 0; r < RANKS; r++) last_owed[r] = -1;
    clamp_mon_start();
    cm_hold = 1'b1;
    $display("start REFab of rank %0d urgent and held from cycle %0d, ranks ACTIVE from %0d",
             late_rank, t_fire, t0);

    // Climb to 127, OWED read on every rank in turn
    checks    = 0;
    top_reads = 0;
    for (int k = 0; k < RANKS; k++) checks += crn_tb.u_model.owed_checks[k];
    r = 1;
    limit = clamp_cycle(t0, cfg.force_level, CLAMP_TOP, cfg.trefi) + 1000;
    forever begin
      done = 1'b1;
      for (int k = 1; k < RANKS; k++) begin
        if ((crn_tb.u_model.sat_lost[k] < CLAMP_LOST) || (cm_age_earn[k] < CLAMP_LOST)) begin
          done = 1'b0;
        end
      end
      if (done) break;
      if (now() > limit) crn_tb.fail("balance and ages not held at 127 for several slots");
      if (crn_tb.req_valid && crn_tb.req_ready) crn_tb.fail("request taken during the hold");
      clamp_read(r, (crn_tb.u_model.owed[r] == CLAMP_TOP), last_owed[r]);
      if (crn_tb.u_model.owed[r] == CLAMP_TOP) top_reads++;
      r = (r == RANKS - 1) ? 1 : r + 1;
      cyc(20 + rnd(60));
    end
    for (int k = 0; k < RANKS; k++) checks -= crn_tb.u_model.owed_checks[k];
    checks = -checks;

    // The climb against the accumulator's arithmetic
    for (r = 1; r < RANKS; r++) begin
      $display("rank %0d: balance 127 from cycle %0d, age 127 from cycle %0d, %0d slots lost, %0d earned at age 127",
               r, cm_owed_top[r], cm_age_top[r], crn_tb.u_model.sat_lost[r], cm_age_earn[r]);
      if (cm_owed_top[r] != clamp_cycle(t0, cfg.force_level, CLAMP_TOP, cfg.trefi)) begin
        crn_tb.fail($sformatf("rank %0d balance 127 in cycle %0d, %0d expected", r, cm_owed_top[r],
                              clamp_cycle(t0, cfg.force_level, CLAMP_TOP, cfg.trefi)));
      end
      if (cm_age_top[r] != clamp_cycle(t0, cfg.force_level + 4, CLAMP_TOP, cfg.trefi)) begin
        crn_tb.fail($sformatf("rank %0d age 127 in cycle %0d, %0d expected", r, cm_age_top[r],
                              clamp_cycle(t0, cfg.force_level + 4, CLAMP_TOP, cfg.trefi)));
      end
      if (cm_exp_lost[r] != crn_tb.u_model.sat_lost[r]) begin
        crn_tb.fail($sformatf("rank %0d: %0d slots earned at 127, model lost %0d", r,
                              cm_exp_lost[r], crn_tb.u_model.sat_lost[r]));
      end
      if (crn_tb.u_model.earned[r] + crn_tb.u_model.start_credit[r] !=
          crn_tb.u_model.issued[r] + crn_tb.u_model.owed[r] + crn_tb.u_model.sat_lost[r]) begin
        crn_tb.fail($sformatf("rank %0d ledger: earned %0d + start %0d, issued %0d + owed %0d + lost %0d",
                              r, crn_tb.u_model.earned[r], crn_tb.u_model.start_credit[r],
                              crn_tb.u_model.issued[r], crn_tb.u_model.owed[r],
                              crn_tb.u_model.sat_lost[r]));
      end
    end
    if (top_reads < 6) crn_tb.fail($sformatf("%0d OWED reads at 127", top_reads));
    if (checks < 12) crn_tb.fail($sformatf("%0d OWED reads compared with the model", checks));
    $display("hold: %0d OWED reads compared with the model, %0d at 127", checks, top_reads);

    // URGENT_LATE after 48 urgent cycles of the start REFab, LATE_REFRESH at
    // the first age over the gap limit (section 9)
    rd(A_ERR_STATUS, d);
    if (d[5:0] != 6'h30) crn_tb.fail($sformatf("ERR_STATUS 0x%02h, 0x30 expected", d[5:0]));
    if (crn_tb.irq !== 1'b1) crn_tb.fail("irq low with LATE_REFRESH and URGENT_LATE enabled");
    rd(A_ERR_CAPTURE + 12'(4 * E_URGENT_LATE), d);
    if ((d[24:23] != 2'(late_rank)) || (d[2:0] != 3'(late_cmd)) || (d[22:3] != '0) ||
        (d[31:25] != '0)) begin
      crn_tb.fail($sformatf("ERR_CAPTURE_5 0x%08h for REFab of rank %0d", d, late_rank));
    end
    rd(A_ERR_CAPTURE + 12'(4 * E_LATE_REFRESH), d);
    if ((cm_over_rank != 1) || (d != {7'b0, 2'(cm_over_rank), 23'b0})) begin
      crn_tb.fail($sformatf("ERR_CAPTURE_4 0x%08h, rank %0d over its limit first in cycle %0d", d,
                            cm_over_rank, cm_over_at));
    end
    if (cm_over_at != clamp_cycle(t0, cfg.force_level + 4, 4 * (cfg.postpone_max + 1) + 1,
                                  cfg.trefi)) begin
      crn_tb.fail($sformatf("first limit passed in cycle %0d", cm_over_at));
    end

    // Cooperative again: forced refreshes bring every rank back within its
    // limits, OWED read against the model on the way
    cm_hold = 1'b0;
    crn_tb.u_sched.stop_hold();
    crn_tb.u_sched.set_ready(READY_COOP);
    crn_tb.u_sched.urgent_mode <= URGENT_RANDOM;
    cyc(1);
    checks = 0;
    for (int k = 0; k < RANKS; k++) checks -= crn_tb.u_model.owed_checks[k];
    limit = now() + 20_000;
    r = 1;
    forever begin
      done = 1'b1;
      for (int k = 1; k < RANKS; k++) begin
        if ((crn_tb.u_model.owed[k] > 4 * cfg.postpone_max) ||
            (crn_tb.u_model.max_age_of(k) > 4 * (cfg.postpone_max + 1)) ||
            crn_tb.u_model.forced_now(k)) begin
          done = 1'b0;
        end
      end
      if (done) break;
      if (now() > limit) crn_tb.fail("ranks not back within their limits");
      rd(A_RANK_STATUS + 12'(r * RANK_STRIDE), d);
      r = (r == RANKS - 1) ? 1 : r + 1;
      cyc(1 + rnd(20));
    end
    crn_tb.u_model.limit_check = 1'b1;
    for (int k = 0; k < RANKS; k++) checks += crn_tb.u_model.owed_checks[k];
    $display("ranks within their limits at cycle %0d, %0d OWED reads compared on the way", now(),
             checks);
    if (checks < 3) crn_tb.fail($sformatf("%0d OWED reads compared after the hold", checks));
    for (r = 0; r < RANKS; r++) begin
      if (crn_tb.u_model.sat_lost[r] != cm_exp_lost[r]) begin
        crn_tb.fail($sformatf("rank %0d lost %0d slots, %0d earned at 127", r,
                              crn_tb.u_model.sat_lost[r], cm_exp_lost[r]));
      end
    end
    cyc(5000);
    clamp_mon = 1'b0;
    crn_tb.u_tests.finish(6'h30, CLAMP_RANKS);
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  function automatic bit has_test(input string name);
    return (name == "cov_rank_life") || (name == "cov_trefi_3750") || (name == "cov_rfm_rates")
        || (name == "cov_vrr_rates") || (name == "cov_late_refresh")
        || (name == "credit_clamp_urgent_late");
  endfunction

  task automatic run_test(input string name);
    case (name)
      "cov_rank_life":    t_rank_life();
      "cov_trefi_3750":   t_trefi_3750();
      "cov_rfm_rates":    t_rfm_rates();
      "cov_vrr_rates":    t_vrr_rates();
      "cov_late_refresh": t_late_refresh();
      "credit_clamp_urgent_late": t_credit_clamp();
      default:            crn_tb.fail($sformatf("unknown test %s", name));
    endcase
  endtask

endmodule
