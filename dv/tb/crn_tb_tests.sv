// =============================================================================
// crn_tb_tests.sv : top-level test sequences
// =============================================================================

module crn_tb_tests
  import crn_tb_pkg::*;
(
    input  logic       clk,
    output logic       rst_n,
    output logic [3:0] rate_2x,
    output logic [3:0] sr_req
);

  longint unsigned rng;
  int              seed;
  cfg_t            cfg;

  // The engine reset is read by combinational logic of the design and of
  // the checkers, so it changes only at the rising edge, taken from rst_set
  // as a nonblocking write of the test would be
  bit              rst_set;

  initial begin
    rst_set = 1'b0;
    rst_n   = 1'b0;
  end

  always @(posedge clk) rst_n <= rst_set;

  // ---------------------------------------------------------------------------
  // Basic steps
  // ---------------------------------------------------------------------------
  task automatic cyc(input int n);
    repeat (n) @(posedge clk);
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

  task automatic do_program_cfg(input cfg_t c);
    wr(A_TREFI, cfg_word(c, A_TREFI));
    wr(A_TRFC, cfg_word(c, A_TRFC));
    wr(A_TRFM, cfg_word(c, A_TRFM));
    wr(A_TVRR, cfg_word(c, A_TVRR));
    wr(A_CREDIT, cfg_word(c, A_CREDIT));
    wr(A_MODE, cfg_word(c, A_MODE));
    wr(A_RAA_TH, cfg_word(c, A_RAA_TH));
    wr(A_RAA_DEC, cfg_word(c, A_RAA_DEC));
    wr(A_TRK_CFG, cfg_word(c, A_TRK_CFG));
    wr(A_ROW_MAX, cfg_word(c, A_ROW_MAX));
  endtask

  task automatic reset_engine(input int n);
    @(posedge clk);
    rst_set = 1'b0;
    cyc(n);
    rst_set = 1'b1;
    cyc(2);
  endtask

  // Reset, program and enable; the scheduler keeps its settings
  task automatic do_start(input cfg_t c, input logic [3:0] ranks);
    reset_engine(8);
    do_program_cfg(c);
    wr(A_RANK_EN, {28'b0, ranks});
    crn_tb.u_tests_trk.hot_begin(c);
  endtask

  // Reset values, with the tracker on and hot rows in the tracker build
  function automatic cfg_t test_cfg();
    return crn_tb.u_tests_trk.hot_cfg(cfg_reset());
  endfunction

  task automatic wait_active(input logic [3:0] ranks, input int timeout);
    int limit;
    bit done;
    limit = now() + timeout;
    forever begin
      done = 1'b1;
      for (int r = 0; r < RANKS; r++) begin
        if (ranks[r] && (crn_tb.u_model.state[r] != S_ACTIVE)) done = 1'b0;
      end
      if (done) break;
      if (now() > limit) crn_tb.fail($sformatf("ranks %b not ACTIVE in time", ranks));
      @(posedge clk);
    end
  endtask

  task automatic do_commit_and_wait(input int timeout);
    logic [31:0] d;
    int          limit;
    wr(A_CTRL, 32'h1);
    limit = now() + timeout;
    forever begin
      rd(A_CTRL, d);
      if (d[7:4] == 4'b0) break;
      if (now() > limit) crn_tb.fail($sformatf("commit still pending (CTRL 0x%08h)", d));
      cyc(10);
    end
  endtask

  // OWED and REF_COUNT of a rank compared with the model at a quiet point
  task automatic do_check_credit(input int r);
    logic [31:0] d;
    int          mark;
    mark = crn_tb.u_model.owed_checks[r];
    for (int i = 0; i < 400; i++) begin
      rd(A_RANK_STATUS + 12'(r * RANK_STRIDE), d);
      cyc(1);
      if (crn_tb.u_model.owed_checks[r] != mark) break;
      cyc(1 + rnd(60));
    end
    if (crn_tb.u_model.owed_checks[r] == mark) begin
      crn_tb.fail($sformatf("no quiet point to compare OWED of rank %0d", r));
    end
    mark = crn_tb.u_model.count_checks[r];
    for (int i = 0; i < 400; i++) begin
      rd(A_REF_COUNT + 12'(r * RANK_STRIDE), d);
      cyc(1);
      if (crn_tb.u_model.count_checks[r] != mark) break;
      cyc(1 + rnd(60));
    end
    if (crn_tb.u_model.count_checks[r] == mark) begin
      crn_tb.fail($sformatf("no quiet point to compare REF_COUNT of rank %0d", r));
    end
  endtask

  task automatic sched_setup(input int traffic, input logic [3:0] mask, input int arrival,
                             input int ready_mode);
    crn_tb.u_sched.traffic          <= traffic;
    crn_tb.u_sched.rank_mask        <= mask;
    crn_tb.u_sched.arrival_permille <= arrival;
    crn_tb.u_sched.set_ready(ready_mode);
  endtask

  task automatic wait_sr_ack(input logic [3:0] ranks, input bit level, input int timeout);
    int limit;
    limit = now() + timeout;
    while (((sr_ack_now() & ranks) != (level ? ranks : 4'b0))) begin
      if (now() > limit) begin
        crn_tb.fail($sformatf("sr_ack of ranks %b not %0d in %0d cycles", ranks, level, timeout));
      end
      @(posedge clk);
    end
  endtask

  function automatic logic [3:0] sr_ack_now();
    return crn_tb.sr_ack;
  endfunction

  // ---------------------------------------------------------------------------
  // Summary and end of test
  // ---------------------------------------------------------------------------
  task automatic print_summary();
    for (int r = 0; r < RANKS; r++) begin
      $display(
          "rank %0d: state %0d earned %0d + start %0d = issued %0d + owed %0d | REFab %0d REFsb %0d rounds %0d RFMab %0d RFMsb %0d urgent %0d | owed %0d..%0d max age %0d | SR entries %0d aborts %0d",
          r, crn_tb.u_model.state[r], crn_tb.u_model.earned[r], crn_tb.u_model.start_credit[r],
          crn_tb.u_model.issued[r], crn_tb.u_model.owed[r], crn_tb.u_chk.n_refab[r],
          crn_tb.u_chk.n_refsb[r], crn_tb.u_chk.n_rounds[r], crn_tb.u_chk.n_rfmab[r],
          crn_tb.u_chk.n_rfmsb[r], crn_tb.u_chk.n_urgent_hs[r], crn_tb.u_model.min_owed[r],
          crn_tb.u_model.max_owed[r], crn_tb.u_model.max_age[r], crn_tb.u_model.sr_entries[r],
          crn_tb.u_model.sr_aborts[r]);
    end
    $display(
        "cover: replaced %0d turned urgent %0d back-to-back %0d forced REF then RFM %0d max urgent wait %0d urgent accepts %0d max RAA %0d max refresh-blocked banks %0d",
        crn_tb.u_chk.n_replaced, crn_tb.u_chk.n_urgent_turn, crn_tb.u_chk.n_back_to_back,
        crn_tb.u_chk.n_forced_then_rfm, crn_tb.u_sched.max_urgent_wait,
        crn_tb.u_sched.n_urgent_accept, crn_tb.u_model.max_raa, crn_tb.u_chk.max_soft_blocked);
    $display("checks: register reads compared %0d", crn_tb.u_model.reg_checks);
    $display("checks: class 0 and 1 REFsb set choices %0d, on a set with no pending bank %0d",
             crn_tb.u_chk.n_choice_checked, crn_tb.u_chk.n_choice_clean);
  endtask

  task automatic do_finish(input logic [5:0] expect_err, input logic [3:0] ranks);
    logic [31:0] d;
    cyc(20);
    rd(A_ERR_STATUS, d);
    if (d[5:0] != expect_err) begin
      crn_tb.fail($sformatf("ERR_STATUS 0x%02h expected 0x%02h", d[5:0], expect_err));
    end
    for (int r = 0; r < RANKS; r++) begin
      if (ranks[r] && (crn_tb.u_model.state[r] != S_DISABLED)) do_check_credit(r);
    end
    print_summary();
    crn_tb.u_tests_trk.hot_report();
    crn_tb.pass();
  endtask

  // ---------------------------------------------------------------------------
  // Service process
  // ---------------------------------------------------------------------------
  // Long helper sequences run here once and are called through a request
  // slot, which keeps the compiled size of the test sequences small.
  localparam int OP_START = 1;
  localparam int OP_PROGRAM = 2;
  localparam int OP_COMMIT = 3;
  localparam int OP_CREDIT = 4;
  localparam int OP_FINISH = 5;

  bit         svc_busy;
  int         svc_op;
  cfg_t       svc_cfg;
  logic [3:0] svc_ranks;
  int         svc_arg;
  logic [5:0] svc_err;

  initial begin : service
    svc_busy = 1'b0;
    forever begin
      wait (svc_busy);
      case (svc_op)
        OP_START:   do_start(svc_cfg, svc_ranks);
        OP_PROGRAM: do_program_cfg(svc_cfg);
        OP_COMMIT:  do_commit_and_wait(svc_arg);
        OP_CREDIT:  do_check_credit(svc_arg);
        default:    do_finish(svc_err, svc_ranks);
      endcase
      svc_busy = 1'b0;
    end
  end

  task automatic call(input int op);
    svc_op   = op;
    svc_busy = 1'b1;
    wait (!svc_busy);
  endtask

  task automatic start(input cfg_t c, input logic [3:0] ranks);
    svc_cfg   = c;
    svc_ranks = ranks;
    call(OP_START);
  endtask

  task automatic program_cfg(input cfg_t c);
    svc_cfg = c;
    call(OP_PROGRAM);
  endtask

  task automatic commit_and_wait(input int timeout);
    svc_arg = timeout;
    call(OP_COMMIT);
  endtask

  task automatic check_credit(input int r);
    svc_arg = r;
    call(OP_CREDIT);
  endtask

  task automatic finish(input logic [5:0] expect_err, input logic [3:0] ranks);
    svc_err   = expect_err;
    svc_ranks = ranks;
    call(OP_FINISH);
  endtask

  function automatic int interval_cycles(input cfg_t c, input bit x2);
    return (c.trefi / FRAC_ONE) / (x2 ? 2 : 1);
  endfunction

  // ---------------------------------------------------------------------------
  // deadline_ab, deadline_pb
  // ---------------------------------------------------------------------------
  task automatic t_deadline(input bit per_bank, input int steps = 6);
    int urgent;
    cfg = test_cfg();
    cfg.ref_per_bank = int'(per_bank);
    crn_tb.watchdog_limit = 420_000;
    rate_2x <= 4'(rnd(16));
    sched_setup(TRAFFIC_RANDOM, 4'hF, 250, READY_RANDOM);
    crn_tb.u_sched.burst_permille  <= 3;
    crn_tb.u_sched.burst_max       <= 4 * cfg.postpone_max * 936;
    crn_tb.u_sched.accept_permille <= 200;
    crn_tb.u_sched.urgent_mode     <= URGENT_EXACT;
    start(cfg, 4'hF);
    for (int k = 0; k < steps; k++) begin
      cyc(50_000);
      check_credit(rnd(RANKS));
    end
    urgent = 0;
    for (int r = 0; r < RANKS; r++) urgent += crn_tb.u_chk.n_urgent_hs[r];
    if (urgent == 0) crn_tb.fail("withholding never made a refresh urgent");
    finish(6'h0, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // rate_switch
  // ---------------------------------------------------------------------------
  task automatic t_rate_switch();
    bit stop;
    int flips;
    cfg = test_cfg();
    crn_tb.watchdog_limit = 450_000;
    sched_setup(TRAFFIC_RANDOM, 4'hF, 200, READY_RANDOM);
    crn_tb.u_sched.burst_permille  <= 2;
    crn_tb.u_sched.burst_max       <= 8000;
    crn_tb.u_sched.accept_permille <= 300;
    crn_tb.u_sched.urgent_mode     <= URGENT_RANDOM;
    start(cfg, 4'hF);
    stop  = 1'b0;
    flips = 0;
    fork
      begin : toggler
        int fast_left;
        fast_left = 0;
        while (!stop) begin
          @(posedge clk);
          if (fast_left > 0) begin
            fast_left--;
            if (rnd(3) == 0) begin
              rate_2x[rnd(RANKS)] <= ~rate_2x[rnd(RANKS)];
              flips++;
            end
          end else if (rnd(20_000) == 0) fast_left = 300;
          for (int r = 0; r < RANKS; r++) begin
            if (rnd(2500) == 0) begin
              rate_2x[r] <= ~rate_2x[r];
              flips++;
            end
          end
        end
      end
    join_none
    for (int k = 0; k < 4; k++) begin
      cyc(40_000);
      for (int r = 0; r < RANKS; r++) check_credit(r);
    end
    cfg.ref_per_bank = 1;
    wr(A_MODE, cfg_word(cfg, A_MODE));
    commit_and_wait(50_000);
    for (int k = 0; k < 4; k++) begin
      cyc(40_000);
      for (int r = 0; r < RANKS; r++) check_credit(r);
    end
    stop = 1'b1;
    cyc(2);
    $display("rate flips %0d", flips);
    if (flips < 100) crn_tb.fail("too few rate switches");
    finish(6'h0, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // busy_fraction_1x, busy_fraction_2x
  // ---------------------------------------------------------------------------
  task automatic t_busy(input bit x2);
    int  interval;
    int  windows;
    int  span;
    real target;
    real busy;
    cfg = test_cfg();
    interval = interval_cycles(cfg, x2);
    windows = x2 ? 120 : 60;
    target = x2 ? 8.97 : 4.49;
    crn_tb.watchdog_limit = (windows + 12) * interval + 20_000;
    rate_2x <= x2 ? 4'hF : 4'h0;
    sched_setup(TRAFFIC_SATURATED, 4'hF, 0, READY_COOP);
    start(cfg, 4'hF);
    cyc(6 * interval);
    crn_tb.u_chk.m_len <= windows;
    for (int r = 0; r < RANKS; r++) crn_tb.u_chk.m_arm[r] <= 1'b1;
    cyc((windows + 3) * interval);
    for (int r = 0; r < RANKS; r++) begin
      if (crn_tb.u_chk.m_arm[r] || (crn_tb.u_chk.m_to[r] > now())) begin
        crn_tb.fail($sformatf("rank %0d measurement did not complete", r));
      end
      span = crn_tb.u_chk.m_to[r] - crn_tb.u_chk.m_from[r];
      busy = 100.0 * real'(crn_tb.u_chk.m_busy[r]) / real'(span);
      $display(
          "rank %0d refresh-busy %0.4f %% (%0d of %0d cycles from cycle %0d, %0d REFab), target %0.2f +/- 0.05",
          r, busy, crn_tb.u_chk.m_busy[r], span, crn_tb.u_chk.m_from[r], crn_tb.u_chk.m_refab[r],
          target);
      if ((busy < target - 0.05) || (busy > target + 0.05)) begin
        crn_tb.fail($sformatf(
                    "rank %0d refresh-busy %0.4f %% outside %0.2f +/- 0.05", r, busy, target));
      end
    end
    finish(6'h0, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // per_bank_reads, per_bank_reads_2x
  // ---------------------------------------------------------------------------
  task automatic t_per_bank_reads(input bit x2);
    int  act0;
    int  hit0;
    real frac;
    cfg = test_cfg();
    cfg.ref_per_bank = 1;
    crn_tb.watchdog_limit = 300_000;
    // At 2x a REFsb window alone covers 63 of 1,872 cycles (3.4 %) of every
    // bank, so the 2x run holds the same 2 % limit with a tighter margin
    rate_2x <= x2 ? 4'hF : 4'h0;
    sched_setup(TRAFFIC_RANDOM, 4'hF, 350, READY_COOP);
    start(cfg, 4'hF);
    cyc(4 * interval_cycles(cfg, 0));
    act0 = crn_tb.u_sched.n_act;
    hit0 = crn_tb.u_sched.n_act_hit;
    cyc(220_000);
    frac = 100.0 * real'(crn_tb.u_sched.n_act_hit - hit0) / real'(crn_tb.u_sched.n_act - act0);
    $display("rate %0dx on every rank", x2 ? 2 : 1);
    $display("ACT requests %0d, found their bank blocked by refresh %0d (%0.3f %%), limit 2 %%",
             crn_tb.u_sched.n_act - act0, crn_tb.u_sched.n_act_hit - hit0, frac);
    $display("ACT attempts %0d, blocked %0d, blocked by refresh %0d", crn_tb.u_sched.n_attempt,
             crn_tb.u_sched.n_attempt_blocked, crn_tb.u_sched.n_attempt_refresh);
    $display("cycles with every bank of a per-bank rank blocked, tracker causes included: %0d",
             crn_tb.u_chk.n_all_blocked_trk);
    if (crn_tb.u_sched.n_act - act0 < 10_000) crn_tb.fail("too little read traffic");
    if (crn_tb.u_chk.n_all_blocked_trk != 0) crn_tb.fail("every bank of a rank blocked");
    if (frac > 2.0) crn_tb.miss($sformatf("%0.3f %% of ACT requests blocked by refresh", frac));
    finish(6'h0, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // window_64ms_ab, window_64ms_pb
  // ---------------------------------------------------------------------------
  // Drained start: the count of each rank starts one interval (3,750 cycles)
  // after the rank leaves OPENING. By then the conservative start has been
  // served and the idle rank has reached its pull-in limit, so its refresh
  // pattern repeats every interval and a span of 8,192 intervals holds
  // exactly 8,192 rounds whatever the phase.
  task automatic t_window_64ms(input bit per_bank);
    localparam int SPAN = 30_720_000;
    int last_end;
    int expect_slots;
    cfg = test_cfg();
    cfg.trefi = 'h0EA600;
    cfg.ref_per_bank = int'(per_bank);
    crn_tb.watchdog_limit = SPAN + 60_000;
    sched_setup(TRAFFIC_IDLE, 4'h0, 0, READY_COOP);
    start(cfg, 4'hF);
    wait_active(4'hF, 2000);
    last_end = 0;
    for (int r = 0; r < RANKS; r++) begin
      crn_tb.u_chk.m_from[r] <= crn_tb.u_model.active_since[r] + 3750;
      crn_tb.u_chk.m_to[r]   <= crn_tb.u_model.active_since[r] + 3750 + SPAN;
      if (crn_tb.u_model.active_since[r] + 3750 + SPAN > last_end) begin
        last_end = crn_tb.u_model.active_since[r] + 3750 + SPAN;
      end
    end
    while (now() < last_end + 10) begin
      cyc((last_end + 10 - now() < 1_000_000) ? last_end + 10 - now() : 1_000_000);
      $display("window_64ms: cycle %0d of %0d", now(), last_end + 10);
    end
    expect_slots = int'(64'(SPAN) * 4 * FRAC_ONE / 64'(cfg.trefi));
    for (int r = 0; r < RANKS; r++) begin
      $display(
          "rank %0d: cycles %0d..%0d, REFab %0d REFsb %0d rounds %0d, model slots earned %0d (arithmetic %0d)",
          r, crn_tb.u_chk.m_from[r], crn_tb.u_chk.m_to[r] - 1, crn_tb.u_chk.m_refab[r],
          crn_tb.u_chk.m_refsb[r], crn_tb.u_chk.m_rounds[r], crn_tb.u_model.m_earned[r],
          expect_slots);
      if (crn_tb.u_model.m_earned[r] != expect_slots) begin
        crn_tb.fail($sformatf(
                    "rank %0d earned %0d slots in the span, expected %0d",
                    r,
                    crn_tb.u_model.m_earned[r],
                    expect_slots
                    ));
      end
      if (!per_bank && (crn_tb.u_chk.m_refab[r] != 8192)) begin
        crn_tb.fail(
            $sformatf(
            "rank %0d received %0d REFab in 64 ms, expected 8192", r, crn_tb.u_chk.m_refab[r]));
      end
      if (per_bank && ((crn_tb.u_chk.m_rounds[r] != 8192) || (crn_tb.u_chk.m_refsb[r] != 32768)))
      begin
        crn_tb.fail($sformatf(
                    "rank %0d received %0d rounds (%0d REFsb) in 64 ms, expected 8192",
                    r,
                    crn_tb.u_chk.m_rounds[r],
                    crn_tb.u_chk.m_refsb[r]
                    ));
      end
    end
    finish(6'h0, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // rate_switch_forced
  // ---------------------------------------------------------------------------
  // The rate input is flipped so that the new rate applies in the cycle in
  // which the balance reaches FORCE_LEVEL (offset 0), or one cycle either side.
  task automatic t_rate_switch_forced();
    int hits      [RANKS];
    int offset    [RANKS];
    int urgent_ref[RANKS];
    int total;
    cfg = test_cfg();
    crn_tb.watchdog_limit = 200_000;
    sched_setup(TRAFFIC_RANDOM, 4'hF, 200, READY_WITHHOLD);
    crn_tb.u_sched.urgent_mode <= URGENT_EXACT;
    start(cfg, 4'hF);
    wait_active(4'hF, 2000);
    for (int r = 0; r < RANKS; r++) begin
      hits[r]   = 0;
      offset[r] = rnd(3) - 1;
    end
    while (now() < 170_000) begin
      @(posedge clk);
      for (int r = 0; r < RANKS; r++) begin
        int acc;
        int n;
        int trefi;
        if ((crn_tb.u_model.state[r] == S_ACTIVE) &&
            (crn_tb.u_model.owed[r] == cfg.force_level - 1)) begin
          trefi = crn_tb.u_model.active[r].trefi;
          acc = crn_tb.u_model.acc[r] + (crn_tb.u_model.rate_q[r] ? 8 : 4) * FRAC_ONE;
          n = 1;
          // cycles until the slot that makes the rank forced, at the rate now driven
          while ((acc < trefi) && (n < 4)) begin
            acc += (rate_2x[r] ? 8 : 4) * FRAC_ONE;
            n++;
          end
          if ((acc >= trefi) && (n == 2 + offset[r])) begin
            rate_2x[r] <= ~rate_2x[r];
            hits[r]++;
            urgent_ref[r] = crn_tb.u_chk.n_urgent_hs[r];
            offset[r] = rnd(3) - 1;
          end
        end
      end
    end
    total = 0;
    for (int r = 0; r < RANKS; r++) begin
      $display("rank %0d: rate switches at a forcing slot %0d", r, hits[r]);
      total += hits[r];
      if (hits[r] == 0) crn_tb.fail($sformatf("rank %0d never switched at a forcing slot", r));
    end
    finish(6'h0, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // sr_full_credit
  // ---------------------------------------------------------------------------
  // Every rank of the mask within one round of FORCE_LEVEL and one of them at
  // it: with every non-urgent request withheld, the ranks are served only when
  // forced, so this is the most credit that they can owe together
  task automatic wait_forced(input logic [3:0] ranks, input int timeout);
    int limit;
    bit done;
    bit any;
    limit = now() + timeout;
    forever begin
      done = 1'b1;
      any  = 1'b0;
      for (int r = 0; r < RANKS; r++) begin
        if (ranks[r]) begin
          if (crn_tb.u_model.owed[r] < crn_tb.u_model.active[r].force_level - 4) done = 1'b0;
          if (crn_tb.u_model.owed[r] >= crn_tb.u_model.active[r].force_level) any = 1'b1;
        end
      end
      if (done && any) break;
      if (now() > limit) crn_tb.fail($sformatf("ranks %b never reached FORCE_LEVEL", ranks));
      @(posedge clk);
    end
  endtask

  task automatic t_sr_full_credit();
    cfg = test_cfg();
    crn_tb.watchdog_limit = 220_000;
    sched_setup(TRAFFIC_RANDOM, 4'hF, 200, READY_WITHHOLD);
    crn_tb.u_sched.urgent_mode <= URGENT_EXACT;
    start(cfg, 4'hF);
    wait_active(4'hF, 2000);
    cyc(4000);

    // one rank
    wait_forced(4'b0100, 40_000);
    $display("rank 2 self-refresh requested with owed %0d", crn_tb.u_model.owed[2]);
    sr_req[2] <= 1'b1;
    wait_sr_ack(4'b0100, 1'b1, 20_000);
    cyc(5000 + rnd(5000));
    sr_req[2] <= 1'b0;
    wait_sr_ack(4'b0100, 1'b0, 100);

    // every rank at once
    wait_forced(4'hF, 60_000);
    $display("all ranks self-refresh requested with owed %0d %0d %0d %0d", crn_tb.u_model.owed[0],
             crn_tb.u_model.owed[1], crn_tb.u_model.owed[2], crn_tb.u_model.owed[3]);
    sr_req <= 4'hF;
    wait_sr_ack(4'hF, 1'b1, 30_000);
    cyc(5000);
    sr_req <= 4'h0;
    wait_sr_ack(4'hF, 1'b0, 100);
    crn_tb.u_sched.set_ready(READY_RANDOM);
    crn_tb.u_sched.burst_permille <= 2;
    crn_tb.u_sched.accept_permille <= 300;
    cyc(20_000);
    finish(6'h0, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // reg_write_inflight
  // ---------------------------------------------------------------------------
  task automatic wait_hs(input int cmd, input int rank, input int timeout, output int at);
    int limit;
    limit = now() + timeout;
    forever begin
      @(posedge clk);
      if (crn_tb.req_valid && crn_tb.req_ready && (int'(crn_tb.req_cmd) == cmd) &&
          (int'(crn_tb.req_rank) == rank)) begin
        at = now() - 1;
        break;
      end
      if (now() > limit) crn_tb.fail($sformatf("no %s to rank %0d", cmd_name(cmd), rank));
    end
  endtask

  // Blocked bits of a rank at the end of a window: high through t+W-1, and
  // low at t+W for every bank that has no other cause
  task automatic check_window_end(input int rank, input int t, input int w);
    while (now() < t + w - 1) @(posedge clk);
    // now() is t+W-1 in this cycle
    if (crn_tb.blocked[rank*BANKS+:BANKS] != '1) begin
      crn_tb.fail($sformatf("rank %0d banks unblocked mark cycle %0d", rank, t + w));
    end
    @(posedge clk);
    if (!crn_tb.u_model.forced_now(rank) && (crn_tb.u_model.state[rank] == S_ACTIVE)) begin
      for (int b = 0; b < BANKS; b++) begin
        if (crn_tb.blocked[rank*BANKS+b] && !crn_tb.u_chk.win_open(
                rank * BANKS + b
            ) && (crn_tb.u_model.raa[rank*BANKS+b] < crn_tb.u_model.active[rank].raa_mmt) &&
            !crn_tb.u_model.trk_cause(rank * BANKS + b)) begin
          crn_tb.fail($sformatf(
                      "rank %0d bank %0d still blocked at cycle %0d, window %0d", rank, b, t + w, w
                      ));
        end
      end
      $display("window of %0d cycles from cycle %0d ended on time", w, t);
    end else $display("window end at cycle %0d not checked (rank forced)", t + w);
  endtask

  task automatic t_reg_write_inflight();
    int          t;
    bit          err;
    logic [31:0] d;
    int          limit;
    cfg = test_cfg();
    crn_tb.watchdog_limit = 200_000;
    sched_setup(TRAFFIC_RANDOM, 4'b0011, 60, READY_COOP);
    start(cfg, 4'b0011);
    cyc(2 * interval_cycles(cfg, 0));

    // write and commit inside an open REFab window
    wait_hs(C_REFAB, 0, 20_000, t);
    cfg.trfc_ab = 300;
    fork
      begin
        wr(A_TRFC, cfg_word(cfg, A_TRFC));
        wr(A_CTRL, 32'h1);
      end
      check_window_end(0, t, 168);
    join
    commit_and_wait(20_000);
    wait_hs(C_REFAB, 0, 20_000, t);
    check_window_end(0, t, 300);

    // commit held by a waiting request of the rank, shadow write refused
    crn_tb.u_sched.set_ready(READY_WITHHOLD);
    limit = now() + 40_000;
    while (!(crn_tb.req_valid && !crn_tb.req_urgent && (crn_tb.req_rank == 0))) begin
      if (now() > limit) crn_tb.fail("no waiting request of rank 0");
      @(posedge clk);
    end
    cfg.trfc_ab = 200;
    wr(A_TRFC, cfg_word(cfg, A_TRFC));
    wr(A_CTRL, 32'h1);
    rd(A_CTRL, d);
    if (crn_tb.req_valid && (crn_tb.req_rank == 0)) begin
      if (!d[4]) crn_tb.fail("rank 0 loaded with its request waiting");
      crn_tb.u_apb.write_strb(A_TRFM, 32'h0040_00A0, 4'hF, err);
      if (!err) crn_tb.fail("shadow write accepted while a commit is pending");
    end else $display("request of rank 0 left the port mark the pending check");
    crn_tb.u_sched.set_ready(READY_COOP);
    limit = now() + 20_000;
    forever begin
      rd(A_CTRL, d);
      if (d[7:4] == 0) break;
      if (now() > limit) crn_tb.fail("commit never loaded");
    end

    // byte strobes and range checks
    crn_tb.u_apb.write_strb(A_TRFC, 32'hFFFF_00C8, 4'b0011, err);
    if (err) crn_tb.fail("strobed TRFC write refused");
    rd(A_TRFC, d);
    if (d != {6'b0, 10'd63, 6'b0, 10'd200}) crn_tb.fail($sformatf("TRFC read 0x%08h", d));
    crn_tb.u_apb.write_strb(A_TRFC, 32'h003F_0001, 4'hF, err);
    if (!err) crn_tb.fail("TRFC_AB = 1 accepted");
    crn_tb.u_apb.write_strb(A_CREDIT, 32'h0000_0D04, 4'hF, err);
    if (!err) crn_tb.fail("FORCE_LEVEL 13 with POSTPONE_MAX 4 accepted");
    crn_tb.u_apb.write_strb(A_MODE, 32'h0000_0003, 4'hF, err);
    if (!err) crn_tb.fail("RFM_ALL_BANK with REF_PER_BANK accepted");
    crn_tb.u_apb.write_strb(A_ID, 32'h0, 4'hF, err);
    if (!err) crn_tb.fail("write to ID accepted");
    crn_tb.u_apb.write_strb(12'h0F4, 32'h0, 4'hF, err);
    if (!err) crn_tb.fail("write to an unmapped address accepted");
    commit_and_wait(20_000);
    wait_hs(C_REFAB, 0, 20_000, t);
    check_window_end(0, t, 200);
    cyc(5000);
    finish(6'h0, 4'b0011);
  endtask

  // ---------------------------------------------------------------------------
  // Engine reset with an APB read and an ACT in the first cycle after it
  // ---------------------------------------------------------------------------
  task automatic reset_with_probe(input int length, input int inject_rank);
    logic [31:0] d;
    bit          err;
    int          bank;
    int          f;
    bank = rnd(BANKS);
    for (int i = 0; i < BANKS; i++) begin
      f = inject_rank * BANKS + (bank + i) % BANKS;
      if (!crn_tb.u_chk.win_open(int'(f)) && (crn_tb.u_model.last_act[f] < now() - 40)) break;
    end
    bank = int'(f % BANKS);
    @(posedge clk);
    rst_set = 1'b0;
    cyc(length);
    crn_tb.u_sched.inject_rank <= inject_rank;
    crn_tb.u_sched.inject_bank <= bank;
    crn_tb.u_sched.inject_row  <= rnd(1 << 18);
    fork
      crn_tb.u_apb.read_err(A_ID, d, err);
    join_none
    @(posedge clk);
    crn_tb.u_sched.inject_req <= 1'b1;
    @(posedge clk);
    rst_set = 1'b1;
    wait fork;
    if (err || (d != ID_VALUE))
      crn_tb.fail($sformatf("ID read after reset 0x%08h err %0d", d, err));
    if (crn_tb.u_apb.last_wait_states != 1) begin
      crn_tb.fail($sformatf(
                  "%0d wait states in the first cycle after reset", crn_tb.u_apb.last_wait_states));
    end
    cyc(4);
    rd(A_ERR_STATUS, d);
    if (d[5:0] != 6'b001001) begin
      crn_tb.fail($sformatf("ERR_STATUS 0x%02h after an ACT to a disabled rank", d[5:0]));
    end
    rd(A_ERR_CAPTURE + 12'(4 * E_ACT_BLOCKED), d);
    if ((d[24:23] != 2'(inject_rank)) || (d[22:18] != 5'(bank)) || d[25]) begin
      crn_tb.fail($sformatf("ERR_CAPTURE_0 0x%08h for rank %0d bank %0d", d, inject_rank, bank));
    end
    wr(A_IRQ_EN, 32'h09);
    cyc(3);
    if (crn_tb.irq !== 1'b1) crn_tb.fail("irq low with ACT_BLOCKED enabled and set");
    wr(A_ERR_STATUS, 32'h3F);
    rd(A_ERR_STATUS, d);
    if (d[5:0] != 0) crn_tb.fail("ERR_STATUS not cleared");
    cyc(2);
    if (crn_tb.irq !== 1'b0) crn_tb.fail("irq high after ERR_STATUS was cleared");
  endtask

  task automatic t_reset_traffic();
    cfg = test_cfg();
    crn_tb.watchdog_limit = 260_000;
    sched_setup(TRAFFIC_RANDOM, 4'hF, 300, READY_RANDOM);
    crn_tb.u_sched.burst_permille  <= 2;
    crn_tb.u_sched.burst_max       <= 6000;
    crn_tb.u_sched.accept_permille <= 400;
    crn_tb.u_sched.urgent_mode     <= URGENT_RANDOM;
    start(cfg, 4'hF);
    for (int k = 0; k < 4; k++) begin
      cyc(20_000 + rnd(30_000));
      reset_with_probe(1 + rnd(20), rnd(RANKS));
      cfg = test_cfg();
      cfg.ref_per_bank = rnd(2);
      rate_2x <= 4'(rnd(16));
      program_cfg(cfg);
      wr(A_IRQ_EN, 32'h3F);
      wr(A_RANK_EN, 32'hF);
    end
    cyc(20_000);
    finish(6'h0, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // dr2_back_to_back
  // ---------------------------------------------------------------------------
  task automatic t_dr2();
    int urgent_rfm;
    cfg = test_cfg();
    cfg.force_level = 1;
    cfg.raa_imt = 8;
    cfg.raa_mmt = 16;
    cfg.ref_dec = 0;
    cfg.rfm_dec = 8;
    crn_tb.watchdog_limit = 200_000;
    crn_tb.u_chk.check_closed <= 1'b0;
    sched_setup(TRAFFIC_RANDOM, 4'b0011, 300, READY_HIGH);
    start(cfg, 4'b0011);
    for (int k = 0; k < 6; k++) begin
      cyc(15_000 + rnd(10_000));
      // disable and enable one rank for another conservative start
      wr(A_RANK_EN, ((k % 2) != 0) ? 32'h1 : 32'h2);
      cyc(3000);
      wr(A_RANK_EN, 32'h3);
    end
    cyc(10_000);
    urgent_rfm = crn_tb.u_chk.n_rfmsb[0] + crn_tb.u_chk.n_rfmsb[1];
    if (crn_tb.u_chk.n_back_to_back == 0) crn_tb.fail("no back-to-back handshakes");
    if (urgent_rfm == 0) crn_tb.fail("no RFMsb issued");
    finish(6'h0, 4'b0011);
  endtask

  // ---------------------------------------------------------------------------
  // dr3_pb_backlog
  // ---------------------------------------------------------------------------
  task automatic t_dr3();
    int mark;
    cfg = test_cfg();
    cfg.ref_per_bank = 1;
    crn_tb.watchdog_limit = 200_000;
    sched_setup(TRAFFIC_RANDOM, 4'hF, 300, READY_WITHHOLD);
    crn_tb.u_sched.urgent_mode <= URGENT_RANDOM;
    start(cfg, 4'hF);
    for (int k = 0; k < 5; k++) begin
      crn_tb.u_sched.set_ready(READY_WITHHOLD);
      cyc(9000 + rnd(6000));
      mark = 0;
      for (int r = 0; r < RANKS; r++) mark += crn_tb.u_chk.n_refsb[r];
      crn_tb.u_sched.set_ready(READY_COOP);
      cyc(2000);
      for (int r = 0; r < RANKS; r++) mark -= crn_tb.u_chk.n_refsb[r];
      $display("backlog release %0d: %0d REFsb in 2000 cycles", k, -mark);
      cyc(6000);
    end
    finish(6'h0, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // dr4_sr_withheld
  // ---------------------------------------------------------------------------
  task automatic wait_waiting(input int rank, input int cmd, input int timeout);
    int limit;
    limit = now() + timeout;
    forever begin
      @(posedge clk);
      if (crn_tb.req_valid && !crn_tb.req_urgent && (int'(crn_tb.req_rank) == rank) &&
          ((cmd < 0) || (int'(crn_tb.req_cmd) == cmd)))
        break;
      if (now() > limit) begin
        crn_tb.fail($sformatf(
                    "no waiting %s for rank %0d", (cmd < 0) ? "request" : cmd_name(cmd), rank));
      end
    end
  endtask

  task automatic t_dr4();
    int          turned;
    logic [31:0] d;
    int          limit;
    cfg = test_cfg();
    crn_tb.watchdog_limit = 200_000;
    sched_setup(TRAFFIC_IDLE, 4'b0000, 0, READY_WITHHOLD);
    crn_tb.u_sched.urgent_mode <= URGENT_RANDOM;

    // withheld pull-in of an idle rank
    start(cfg, 4'b0001);
    wait_waiting(0, C_REFAB, 20_000);
    turned = crn_tb.u_chk.n_urgent_turn;
    sr_req[0] <= 1'b1;
    wait_sr_ack(4'b0001, 1'b1, 5000);
    if (crn_tb.u_chk.n_urgent_turn == turned) crn_tb.fail("waiting pull-in did not turn urgent");

    // withheld class-1 RFM. In the tracker build a class-1 VRR could take
    // the port first and wait there (the order within a class is free,
    // section 6.5), so rank 1's hot rows rest in this phase.
    crn_tb.u_tests_trk.hot_rank(1, 1'b0);
    wr(A_RANK_EN, 32'h3);
    wait_active(4'b0010, 2000);
    cyc(2000);
    crn_tb.u_sched.hammer_bank <= BANKS + 5;
    crn_tb.u_sched.hammer_left <= 80;
    sched_setup(TRAFFIC_HAMMER, 4'b0010, 0, READY_WITHHOLD);
    wait_waiting(1, C_RFMSB, 20_000);
    turned = crn_tb.u_chk.n_urgent_turn;
    sr_req[1] <= 1'b1;
    wait_sr_ack(4'b0010, 1'b1, 5000);
    if (crn_tb.u_chk.n_urgent_turn == turned) crn_tb.fail("waiting RFM did not turn urgent");

    // rank disable with a withheld request
    wr(A_RANK_EN, 32'h7);
    sched_setup(TRAFFIC_RANDOM, 4'b0100, 200, READY_WITHHOLD);
    wait_active(4'b0100, 2000);
    cyc(2000);
    wait_waiting(2, -1, 20_000);
    // In the tracker build a waiting class-1 VRR or RFM can be replaced by a
    // class-2 VRR of a held bank before the write lands (section 6.5), and
    // then the urgent request is the one that waits
    turned = crn_tb.u_chk.n_urgent_turn + (crn_tb.TRACKER_EN ? crn_tb.u_chk.n_replaced : 0);
    wr(A_RANK_EN, 32'h3);
    limit = now() + 5000;
    while (crn_tb.u_model.state[2] != S_DISABLED) begin
      if (now() > limit) crn_tb.fail("rank 2 not disabled");
      @(posedge clk);
    end
    if (crn_tb.u_chk.n_urgent_turn + (crn_tb.TRACKER_EN ? crn_tb.u_chk.n_replaced : 0) == turned) begin
      crn_tb.fail("waiting request did not turn urgent");
    end
    cyc(10);
    rd(A_RANK_STATUS + 12'(2 * RANK_STRIDE), d);
    if (d[14:12] != 3'(S_DISABLED)) crn_tb.fail($sformatf("RANK_STATUS_2 0x%08h", d));

    // leave self-refresh and run
    crn_tb.u_tests_trk.hot_rank(1, 1'b1);
    sr_req <= 4'b0000;
    wait_sr_ack(4'b0011, 1'b0, 100);
    sched_setup(TRAFFIC_RANDOM, 4'b0011, 200, READY_COOP);
    cyc(20_000);
    finish(6'h0, 4'b0011);
  endtask

  // ---------------------------------------------------------------------------
  // dr5_sr_abort
  // ---------------------------------------------------------------------------
  task automatic t_dr5();
    int entries;
    int aborts;
    cfg = test_cfg();
    crn_tb.watchdog_limit = 400_000;
    sched_setup(TRAFFIC_RANDOM, 4'hF, 200, READY_RANDOM);
    crn_tb.u_sched.burst_permille  <= 1;
    crn_tb.u_sched.burst_max       <= 3000;
    crn_tb.u_sched.accept_permille <= 500;
    crn_tb.u_sched.urgent_mode     <= URGENT_RANDOM;
    start(cfg, 4'hF);
    wait_active(4'hF, 2000);
    for (int k = 0; k < 60; k++) begin
      int r;
      r = rnd(RANKS);
      cyc(500 + rnd(3000));
      sr_req[r] <= 1'b1;
      case (rnd(
          3
      ))
        0: cyc(1 + rnd(6));
        1: wait_sr_ack(4'(1 << r), 1'b1, 20_000);
        default: cyc(1 + rnd(800));
      endcase
      sr_req[r] <= 1'b0;
      wait_sr_ack(4'(1 << r), 1'b0, 100);
    end
    cyc(5000);
    entries = 0;
    aborts  = 0;
    for (int r = 0; r < RANKS; r++) begin
      entries += crn_tb.u_model.sr_entries[r];
      aborts += crn_tb.u_model.sr_aborts[r];
    end
    $display("self-refresh entries %0d, aborted settlings %0d", entries, aborts);
    if ((entries == 0) || (aborts == 0)) crn_tb.fail("abort race not reached");
    finish(6'h0, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // dr6_reset_mid_ref
  // ---------------------------------------------------------------------------
  task automatic t_dr6();
    int t;
    bit seen  [RANKS];
    bit first [RANKS];
    int limit;
    cfg = test_cfg();
    crn_tb.watchdog_limit = 200_000;
    sched_setup(TRAFFIC_RANDOM, 4'hF, 300, READY_COOP);
    start(cfg, 4'hF);
    for (int k = 0; k < 3; k++) begin
      cyc(2 * interval_cycles(cfg, 0) + rnd(5000));
      wait_hs(C_REFAB, k, 20_000, t);
      cyc(1 + rnd(6));
      reset_engine(1 + rnd(4));
      program_cfg(cfg);
      wr(A_RANK_EN, 32'hF);
      for (int r = 0; r < RANKS; r++) seen[r] = 1'b0;
      limit = now() + 10_000;
      while ((seen[0] & seen[1] & seen[2] & seen[3]) == 0) begin
        @(posedge clk);
        if (crn_tb.req_valid && cmd_is_ref(int'(crn_tb.req_cmd)) && !seen[crn_tb.req_rank]) begin
          seen[crn_tb.req_rank]  = 1'b1;
          first[crn_tb.req_rank] = crn_tb.req_urgent;
          if (!crn_tb.req_urgent) begin
            crn_tb.fail($sformatf(
                        "first refresh of rank %0d after reset not forced", crn_tb.req_rank));
          end
        end
        if (now() > limit) crn_tb.fail("no refresh after the reset");
      end
    end
    cyc(10_000);
    finish(6'h0, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // dr8_four_rank_2x
  // ---------------------------------------------------------------------------
  task automatic t_dr8();
    cfg = test_cfg();
    cfg.ref_per_bank = 1;
    crn_tb.watchdog_limit = 200_000;
    rate_2x <= 4'hF;
    sched_setup(TRAFFIC_RANDOM, 4'hF, 300, READY_WITHHOLD);
    crn_tb.u_sched.urgent_mode <= URGENT_EXACT;
    start(cfg, 4'hF);
    cyc(60_000);
    wait_forced(4'hF, 20_000);
    $display("all ranks self-refresh requested with owed %0d %0d %0d %0d", crn_tb.u_model.owed[0],
             crn_tb.u_model.owed[1], crn_tb.u_model.owed[2], crn_tb.u_model.owed[3]);
    sr_req <= 4'hF;
    wait_sr_ack(4'hF, 1'b1, 30_000);
    cyc(3000);
    sr_req <= 4'h0;
    wait_sr_ack(4'hF, 1'b0, 100);
    cyc(30_000);
    if (crn_tb.u_sched.max_urgent_wait != URGENT_MAX) begin
      crn_tb.fail($sformatf(
                  "urgent requests accepted after %0d cycles, not %0d",
                  crn_tb.u_sched.max_urgent_wait,
                  URGENT_MAX
                  ));
    end
    finish(6'h0, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // dr11_idle_sr_pb
  // ---------------------------------------------------------------------------
  task automatic t_dr11();
    logic [3:0] ranks;
    cfg = test_cfg();
    cfg.ref_per_bank = 1;
    cfg.pullin_max = 1;
    crn_tb.watchdog_limit = 200_000;
    sched_setup(TRAFFIC_IDLE, 4'h0, 0, READY_COOP);
    start(cfg, 4'hF);
    wait_active(4'hF, 2000);
    for (int k = 0; k < 12; k++) begin
      cyc(500 + rnd(8000));
      rate_2x <= 4'(rnd(16));
      ranks = 4'(1 + rnd(15));
      sr_req <= ranks;
      wait_sr_ack(ranks, 1'b1, 10_000);
      cyc(1 + rnd(2000));
      sr_req <= 4'h0;
      wait_sr_ack(ranks, 1'b0, 100);
    end
    cyc(5000);
    for (int r = 0; r < RANKS; r++) begin
      if (crn_tb.u_model.min_owed[r] > -4) begin
        crn_tb.fail($sformatf("rank %0d never pulled in to the limit", r));
      end
    end
    finish(6'h0, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // rv1_forced_replaces_rfm
  // ---------------------------------------------------------------------------
  task automatic t_rv1();
    int t;
    int limit;
    bit replaced;
    cfg = test_cfg();
    cfg.rfm_all_bank = 1;
    crn_tb.watchdog_limit = 200_000;
    sched_setup(TRAFFIC_RANDOM, 4'b0001, 200, READY_COOP);
    crn_tb.u_sched.urgent_mode <= URGENT_EXACT;
    start(cfg, 4'b0001);
    cyc(2 * interval_cycles(cfg, 0));

    // Right after a refresh the balance is low, so the RFMab reaches the port
    // before the refresh is due again and then waits there
    wait_hs(C_REFAB, 0, 20_000, t);
    crn_tb.u_sched.hammer_bank <= 9;
    crn_tb.u_sched.hammer_left <= 70;
    sched_setup(TRAFFIC_HAMMER, 4'b0001, 0, READY_WITHHOLD);
    wait_waiting(0, C_RFMAB, 5000);
    $display("RFMab waiting from cycle %0d with owed %0d", now(), crn_tb.u_model.owed[0]);
    replaced = 1'b0;
    limit = now() + 5 * interval_cycles(cfg, 0);
    while (!replaced) begin
      @(posedge clk);
      if (!(crn_tb.req_valid && (crn_tb.req_cmd == 3'(C_RFMAB)))) begin
        if (crn_tb.req_valid && (crn_tb.req_cmd == 3'(C_REFAB)) && crn_tb.req_urgent) begin
          replaced = 1'b1;
          $display("forced REFab replaced the waiting RFMab at cycle %0d (owed %0d)", now(),
                   crn_tb.u_model.owed[0]);
        end else crn_tb.fail("the waiting RFMab left the port without a forced refresh");
      end
      if (now() > limit) crn_tb.fail("forced REFab never replaced the waiting RFMab");
    end
    wait_hs(C_REFAB, 0, URGENT_MAX + 2, t);
    cyc(10_000);
    finish(6'h0, 4'b0001);
  endtask

  // ---------------------------------------------------------------------------
  // rv3_reset_in_sr
  // ---------------------------------------------------------------------------
  task automatic t_rv3();
    int limit;
    cfg = test_cfg();
    crn_tb.watchdog_limit = 200_000;
    sched_setup(TRAFFIC_RANDOM, 4'b0011, 200, READY_COOP);
    start(cfg, 4'b0011);
    cyc(2 * interval_cycles(cfg, 0));
    sr_req[1] <= 1'b1;
    wait_sr_ack(4'b0010, 1'b1, 10_000);
    cyc(1000);
    reset_engine(5);
    wait_sr_ack(4'b0010, 1'b1, 10);
    program_cfg(cfg);
    wr(A_RANK_EN, 32'h3);
    // the write moves the ranks from the second cycle after its access phase
    cyc(1);
    limit = now() + 20_000;
    while (now() < limit) begin
      @(posedge clk);
      if (crn_tb.blocked[BANKS+:BANKS] != '1) crn_tb.fail("rank 1 unblocked in self-refresh");
      if (crn_tb.req_valid && (crn_tb.req_rank == 1))
        crn_tb.fail("request to rank 1 in self-refresh");
      if (crn_tb.u_model.state[1] != S_SELF_REFRESH) crn_tb.fail("rank 1 left self-refresh");
    end
    sr_req[1] <= 1'b0;
    wait_sr_ack(4'b0010, 1'b0, 100);
    wait_active(4'b0010, 2000);
    cyc(20_000);
    finish(6'h0, 4'b0011);
  endtask

  // ---------------------------------------------------------------------------
  // rv4_pullin_then_postpone
  // ---------------------------------------------------------------------------
  task automatic t_rv4();
    int limit;
    int urgent0;
    cfg = test_cfg();
    crn_tb.watchdog_limit = 200_000;
    sched_setup(TRAFFIC_IDLE, 4'b0001, 0, READY_COOP);
    crn_tb.u_sched.urgent_mode <= URGENT_EXACT;
    start(cfg, 4'b0001);
    limit = now() + 40_000;
    while (crn_tb.u_model.owed[0] != -4 * cfg.pullin_max) begin
      if (now() > limit) crn_tb.fail("rank 0 never pulled in to the limit");
      @(posedge clk);
    end
    $display("rank 0 pulled in to %0d at cycle %0d", crn_tb.u_model.owed[0], now());
    urgent0 = crn_tb.u_chk.n_urgent_hs[0];
    sched_setup(TRAFFIC_RANDOM, 4'b0001, 300, READY_WITHHOLD);
    limit = now() + 60_000;
    while (crn_tb.u_chk.n_urgent_hs[0] == urgent0) begin
      if (now() > limit) crn_tb.fail("no forced refresh after the pull-in");
      @(posedge clk);
    end
    $display("first forced refresh at cycle %0d with owed %0d, max age %0d", now(),
             crn_tb.u_model.owed[0], crn_tb.u_model.max_age[0]);
    cyc(40_000);
    finish(6'h0, 4'b0001);
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  initial begin
    rate_2x = 4'h0;
    sr_req  = 4'h0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng = rng_seed(seed, 3);
    cyc(2);
    case (crn_tb.test_name)
      "deadline_ab":              t_deadline(1'b0);
      "deadline_pb":              t_deadline(1'b1);
      "deadline_ab_short":        t_deadline(1'b0, 1);
      "rate_switch":              t_rate_switch();
      "busy_fraction_1x":         t_busy(1'b0);
      "busy_fraction_2x":         t_busy(1'b1);
      "per_bank_reads":           t_per_bank_reads(1'b0);
      "per_bank_reads_2x":        t_per_bank_reads(1'b1);
      "window_64ms_ab":           t_window_64ms(1'b0);
      "window_64ms_pb":           t_window_64ms(1'b1);
      "rate_switch_forced":       t_rate_switch_forced();
      "sr_full_credit":           t_sr_full_credit();
      "reg_write_inflight":       t_reg_write_inflight();
      "reset_traffic":            t_reset_traffic();
      "dr2_back_to_back":         t_dr2();
      "dr3_pb_backlog":           t_dr3();
      "dr4_sr_withheld":          t_dr4();
      "dr5_sr_abort":             t_dr5();
      "dr6_reset_mid_ref":        t_dr6();
      "dr8_four_rank_2x":         t_dr8();
      "dr11_idle_sr_pb":          t_dr11();
      "rv1_forced_replaces_rfm":  t_rv1();
      "rv3_reset_in_sr":          t_rv3();
      "rv4_pullin_then_postpone": t_rv4();
      "rfm_hammer":               crn_tb.u_tests_acc.t_rfm_hammer();
      "rfm_hammer_rank":          crn_tb.u_tests_acc.t_rfm_hammer_rank();
      "rfm_hammer_all":           crn_tb.u_tests_acc.t_rfm_hammer_all();
      "rfm_coalesce":             crn_tb.u_tests_acc.t_rfm_coalesce();
      "raa_dec_meets_act":        crn_tb.u_tests_acc.t_raa_dec_meets_act();
      "act_errors":               crn_tb.u_tests_acc.t_act_errors();
      "dr12_ceiling_commit":      crn_tb.u_tests_acc.t_dr12();
      "counters":                 crn_tb.u_tests_acc.t_counters();
      "urgent_late":              crn_tb.u_tests_acc.t_urgent_late();
      "hot_rows":                 crn_tb.u_tests_trk.t_hot_rows();
      "vrr_overhead":             crn_tb.u_tests_trk.t_vrr_overhead();
      "dr1_vrr_ceiling":          crn_tb.u_tests_trk.t_dr1();
      "dr10_spacing_error":       crn_tb.u_tests_trk.t_dr10();
      "trk_sr":                   crn_tb.u_tests_trk.t_trk_sr();
      "trk_disable":              crn_tb.u_tests_trk.t_trk_disable();
      "trk_en_off":               crn_tb.u_tests_trk.t_trk_en_off();
      "trk_period":               crn_tb.u_tests_trk.t_trk_period();
      "trk_radius":               crn_tb.u_tests_trk.t_trk_radius();
      default: begin
        if (crn_tb.u_tests_cov.has_test(crn_tb.test_name)) begin
          crn_tb.u_tests_cov.run_test(crn_tb.test_name);
        end else if (crn_tb.u_tests_ref.has_test(crn_tb.test_name)) begin
          crn_tb.u_tests_ref.run_test(crn_tb.test_name);
        end else if (crn_tb.u_tests_trk.has_test(crn_tb.test_name)) begin
          crn_tb.u_tests_trk.run_test(crn_tb.test_name);
        end else if (crn_tb.u_tests_rep.has_test(crn_tb.test_name)) begin
          crn_tb.u_tests_rep.run_test(crn_tb.test_name);
        end else if (crn_tb.u_tests_keep.has_test(crn_tb.test_name)) begin
          crn_tb.u_tests_keep.run_test(crn_tb.test_name);
        end else crn_tb.fail($sformatf("unknown test %s", crn_tb.test_name));
      end
    endcase
  end

endmodule
