// =============================================================================
// crn_tb_tests_keep.sv : per-bank refresh keeping up under RFM
// =============================================================================

module crn_tb_tests_keep
  import crn_tb_pkg::*;
();

  cfg_t cfg;

  // ---------------------------------------------------------------------------
  // Handshake counts
  // ---------------------------------------------------------------------------
  int n_forced_refsb[RANKS];
  int n_rfmsb       [RANKS];
  int n_urgent_rfm  [RANKS];

  initial begin
    for (int r = 0; r < RANKS; r++) begin
      n_forced_refsb[r] = 0;
      n_rfmsb[r]        = 0;
      n_urgent_rfm[r]   = 0;
    end
  end

  always @(posedge crn_tb.clk) begin
    if (crn_tb.rst_n && crn_tb.req_valid && crn_tb.req_ready) begin
      if ((int'(crn_tb.req_cmd) == C_REFSB) && crn_tb.req_urgent) begin
        n_forced_refsb[crn_tb.req_rank] <= n_forced_refsb[crn_tb.req_rank] + 1;
      end
      if (int'(crn_tb.req_cmd) == C_RFMSB) begin
        n_rfmsb[crn_tb.req_rank] <= n_rfmsb[crn_tb.req_rank] + 1;
        if (crn_tb.req_urgent) n_urgent_rfm[crn_tb.req_rank] <= n_urgent_rfm[crn_tb.req_rank] + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  task automatic cyc(input int n);
    repeat (n) @(posedge crn_tb.clk);
  endtask

  // Least TREFI of the refresh rule of section 8.3, in units of 1/256 cycle
  function automatic int rule_trefi(input cfg_t c);
    int w;
    int t;
    w = c.trfc_ab;
    if (c.trfm_ab > w) w = c.trfm_ab;
    if (c.trfm_sb > w) w = c.trfm_sb;
    if (c.tvrr > w) w = c.tvrr;
    t = 512 * (w + 384);
    if ((c.ref_per_bank != 0) && (512 * (4 * c.trfc_sb + 1536) > t)) t = 512 * (4 * c.trfc_sb + 1536);
    return t;
  endfunction

  // The set one step below the rule must be refused, so TREFI is the least
  // value that the register unit accepts
  task automatic check_least(input cfg_t c);
    cfg_t lower;
    lower = c;
    lower.trefi = c.trefi - 1;
    crn_tb.u_apb.write_refused(A_TREFI, cfg_word(lower, A_TREFI));
    crn_tb.u_apb.expect_read(A_TREFI, cfg_word(c, A_TREFI), '1);
  endtask

  task automatic report_limits(input cfg_t c);
    int max_owed;
    int max_age;
    max_owed = -100;
    max_age  = 0;
    for (int r = 0; r < RANKS; r++) begin
      $display("rank %0d: max balance %0d (limit %0d), max age %0d (limit %0d), forced REFsb %0d, RFMsb %0d, urgent RFMsb %0d",
               r, crn_tb.u_model.max_owed[r], 4 * c.postpone_max, crn_tb.u_model.max_age[r],
               4 * (c.postpone_max + 1), n_forced_refsb[r], n_rfmsb[r], n_urgent_rfm[r]);
      if (crn_tb.u_model.max_owed[r] > max_owed) max_owed = crn_tb.u_model.max_owed[r];
      if (crn_tb.u_model.max_age[r] > max_age) max_age = crn_tb.u_model.max_age[r];
    end
    if (max_owed > 4 * c.postpone_max) crn_tb.fail($sformatf("balance reached %0d", max_owed));
    if (max_age > 4 * (c.postpone_max + 1)) crn_tb.fail($sformatf("age reached %0d", max_age));
  endtask

  // ---------------------------------------------------------------------------
  // rep_pb_rfm_hold, rep_pb_rfm_hold_875
  // ---------------------------------------------------------------------------
  // Four per-bank ranks at 2x with RFMsb windows far longer than a slot.
  // Every ACT makes its set need an RFM, so an RFM of another set is always
  // ready to take the port in the cycle after a refresh handshake. The
  // limits of section 6.2 must hold in a set that the rule of section 8.3
  // accepts. The model fails the run at a balance or an age above its limit,
  // and ERR_STATUS must stay clear of LATE_REFRESH.
  task automatic t_pb_rfm_hold(input int trfm_sb, input int cycles);
    int forced;
    int rfms;
    cfg = cfg_reset();
    cfg.ref_per_bank = 1;
    cfg.trfc_sb      = 2;
    cfg.trfm_sb      = trfm_sb;
    cfg.trfc_ab      = 2;
    cfg.trfm_ab      = 2;
    cfg.tvrr         = 8;
    cfg.postpone_max = 4;
    cfg.pullin_max   = 2;
    cfg.force_level  = 9;
    cfg.raa_imt      = 1;
    cfg.raa_mmt      = 52;
    cfg.ref_dec      = 1023;
    cfg.rfm_dec      = 1023;
    cfg.trefi        = rule_trefi(cfg);
    if ((trfm_sb == 1023) && (cfg.trefi != 'h0C1000)) begin
      crn_tb.fail($sformatf("rule gives TREFI 0x%06h, the case needs 0x0C1000", cfg.trefi));
    end
    $display("TRFM_SB %0d, TREFI 0x%06h", cfg.trfm_sb, cfg.trefi);
    crn_tb.watchdog_limit = cycles + 20_000;
    crn_tb.u_model.limit_check = 1'b1;
    crn_tb.u_tests.rate_2x <= 4'hF;
    crn_tb.u_tests_rep.begin_idle(cfg, 4'hF, READY_HIGH);
    check_least(cfg);

    // Lanes at 0.3 ACTs per cycle with no bank ever shown pending. With
    // req_ready high in every cycle a bank can still be open at a handshake,
    // which the engine cannot see, so the DRAM's closed-bank check is off.
    force crn_tb.pending_banks = '0;
    crn_tb.u_chk.check_closed <= 1'b0;
    crn_tb.u_tests.sched_setup(TRAFFIC_RANDOM, 4'hF, 150, READY_HIGH);
    cyc(cycles);

    forced = 0;
    rfms   = 0;
    for (int r = 0; r < RANKS; r++) begin
      forced += n_forced_refsb[r];
      rfms += n_rfmsb[r];
    end
    if (forced == 0) crn_tb.fail("no REFsb was forced");
    // A per-bank rank has one RFMsb window open at a time, so this is half
    // of what back-to-back windows would issue
    if (rfms < RANKS * (cycles / (2 * trfm_sb))) crn_tb.fail($sformatf("only %0d RFMsb", rfms));
    report_limits(cfg);
    crn_tb.u_tests.finish(6'h0, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // rep_rule_edge_pb
  // ---------------------------------------------------------------------------
  // Four per-bank ranks at 2x with the reset windows and TREFI at the least
  // value of the rule, 3,576.0. The scheduler model accepts no request before
  // it is urgent and each urgent one in its 48th urgent cycle. Every ACT
  // raises an RFM, so an RFM waits at the port whenever no refresh is forced,
  // and banks reach the ceiling, so class-2 RFMs compete with forced
  // refreshes. This is the urgent budget on which the rule rests.
  task automatic t_rule_edge_pb(input int cycles);
    int forced;
    int urgent_rfms;
    cfg = cfg_reset();
    cfg.ref_per_bank = 1;
    cfg.raa_imt      = 1;
    cfg.raa_mmt      = 24;
    cfg.ref_dec      = 2;
    cfg.rfm_dec      = 1023;
    cfg.trefi        = rule_trefi(cfg);
    if (cfg.trefi != 'h0DF800) begin
      crn_tb.fail($sformatf("rule gives TREFI 0x%06h with the reset windows, not 0x0DF800", cfg.trefi));
    end
    crn_tb.watchdog_limit = cycles + 20_000;
    crn_tb.u_model.limit_check = 1'b1;
    crn_tb.u_tests.rate_2x <= 4'hF;
    crn_tb.u_tests_rep.begin_idle(cfg, 4'hF, READY_WITHHOLD);
    check_least(cfg);

    crn_tb.u_tests.sched_setup(TRAFFIC_RANDOM, 4'hF, 300, READY_WITHHOLD);
    crn_tb.u_sched.urgent_mode <= URGENT_EXACT;
    cyc(cycles);

    forced      = 0;
    urgent_rfms = 0;
    for (int r = 0; r < RANKS; r++) begin
      forced += n_forced_refsb[r];
      urgent_rfms += n_urgent_rfm[r];
    end
    if (forced == 0) crn_tb.fail("no REFsb was forced");
    if (urgent_rfms == 0) crn_tb.fail("no RFMsb reached class 2");
    if (crn_tb.u_sched.max_urgent_wait != URGENT_MAX) begin
      crn_tb.fail($sformatf("urgent requests accepted after %0d cycles, not %0d",
                            crn_tb.u_sched.max_urgent_wait, URGENT_MAX));
    end
    report_limits(cfg);
    crn_tb.u_tests.finish(6'h0, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  function automatic bit has_test(input string name);
    return (name == "rep_pb_rfm_hold") || (name == "rep_pb_rfm_hold_875") ||
        (name == "rep_rule_edge_pb");
  endfunction

  task automatic run_test(input string name);
    case (name)
      "rep_pb_rfm_hold":     t_pb_rfm_hold(1023, 600_000);
      "rep_pb_rfm_hold_875": t_pb_rfm_hold(875, 600_000);
      "rep_rule_edge_pb":    t_rule_edge_pb(600_000);
      default:               crn_tb.fail($sformatf("unknown test %s", name));
    endcase
  endtask

endmodule
