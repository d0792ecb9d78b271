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
  // Test selection
  // ---------------------------------------------------------------------------
  function automatic bit has_test(input string name);
    return (name == "cov_rank_life") || (name == "cov_trefi_3750") || (name == "cov_rfm_rates")
        || (name == "cov_vrr_rates") || (name == "cov_late_refresh");
  endfunction

  task automatic run_test(input string name);
    case (name)
      "cov_rank_life":    t_rank_life();
      "cov_trefi_3750":   t_trefi_3750();
      "cov_rfm_rates":    t_rfm_rates();
      "cov_vrr_rates":    t_vrr_rates();
      "cov_late_refresh": t_late_refresh();
      default:            crn_tb.fail($sformatf("unknown test %s", name));
    endcase
  endtask

endmodule
