// =============================================================================
// crn_tb_tests_rep.sv : directed tests of settle, commit and reset cases
// =============================================================================

module crn_tb_tests_rep
  import crn_tb_pkg::*;
();

  cfg_t cfg;

  // ---------------------------------------------------------------------------
  // Basic steps
  // ---------------------------------------------------------------------------
  task automatic cyc(input int n);
    repeat (n) @(posedge crn_tb.clk);
  endtask

  function automatic int now();
    return crn_tb.cycle;
  endfunction

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    crn_tb.u_apb.write(addr, data);
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    crn_tb.u_apb.read(addr, data);
  endtask

  // Falling edge of cycle t
  task automatic to_cycle(input int t);
    if (now() > t) crn_tb.fail($sformatf("cycle %0d already passed", t));
    while (now() < t) @(negedge crn_tb.clk);
  endtask

  // A write whose access phase is cycle t. The bus model drives the setup
  // phase from the rising edge after the call.
  task automatic wr_at(input logic [11:0] addr, input logic [31:0] data, input int t);
    to_cycle(t - 2);
    fork
      wr(addr, data);
      begin
        to_cycle(t);
        if (!(crn_tb.psel && crn_tb.penable && crn_tb.pwrite && (crn_tb.paddr == addr))) begin
          crn_tb.fail($sformatf("write of 0x%03h not in its access phase in cycle %0d", addr, t));
        end
      end
    join
  endtask

  task automatic pend_rank(input int r, input bit on);
    crn_tb.u_sched.pend_extra[r*BANKS+:BANKS] = on ? '1 : '0;
  endtask

  // Idle ranks with no RFM after the start refresh and short windows. TREFI
  // is near the lowest that the refresh rule of section 8.3 allows: 832.0
  // (a slot every 208 cycles at 1x) in all-bank mode, 3,232.0 in per-bank.
  function automatic cfg_t fast_cfg(input bit per_bank);
    cfg_t c;
    c = cfg_reset();
    c.ref_per_bank = int'(per_bank);
    c.ref_dec = 1023;
    c.trefi = per_bank ? 'h0CA000 : 'h034000;
    c.trfc_ab = 20;
    c.trfc_sb = 20;
    c.trfm_ab = 20;
    c.trfm_sb = 20;
    return c;
  endfunction

  function automatic int slot_cycles(input cfg_t c, input bit x2);
    return c.trefi / (FRAC_ONE * (x2 ? 8 : 4));
  endfunction

  // Windows ahead of TREFI, and MODE after it, so that every write of a
  // set with windows no longer than the reset ones keeps the refresh rule
  task automatic program_set(input cfg_t c);
    wr(A_TRFC, cfg_word(c, A_TRFC));
    wr(A_TRFM, cfg_word(c, A_TRFM));
    wr(A_TVRR, cfg_word(c, A_TVRR));
    wr(A_TREFI, cfg_word(c, A_TREFI));
    wr(A_CREDIT, cfg_word(c, A_CREDIT));
    wr(A_MODE, cfg_word(c, A_MODE));
    wr(A_RAA_TH, cfg_word(c, A_RAA_TH));
    wr(A_RAA_DEC, cfg_word(c, A_RAA_DEC));
  endtask

  task automatic begin_idle(input cfg_t c, input logic [3:0] ranks, input int ready_mode);
    crn_tb.u_tests_trk.hot_auto = 1'b0;
    crn_tb.u_tests.sched_setup(TRAFFIC_IDLE, 4'b0000, 0, ready_mode);
    crn_tb.u_sched.urgent_mode <= URGENT_EXACT;
    crn_tb.u_tests.start(cfg_reset(), 4'b0000);
    program_set(c);
    wr(A_RANK_EN, {28'b0, ranks});
    crn_tb.u_tests.wait_active(ranks, 2000);
  endtask

  // Balance of rank r reaches b through a slot earned in the previous cycle
  task automatic wait_earned_to(input int r, input int b, input int timeout);
    int limit;
    limit = now() + timeout;
    forever begin
      @(negedge crn_tb.clk);
      if ((crn_tb.u_model.owed[r] == b) && (crn_tb.u_model.last_earn[r] == now() - 1) &&
          (crn_tb.u_model.state[r] == S_ACTIVE) && (crn_tb.u_model.round_done[r] == 4'b0))
        break;
      if (now() > limit) crn_tb.fail($sformatf("rank %0d never earned its way to %0d", r, b));
    end
  endtask

  task automatic wait_state(input int r, input int st, input int timeout);
    int limit;
    limit = now() + timeout;
    while (crn_tb.u_model.state[r] != st) begin
      if (now() > limit) crn_tb.fail($sformatf("rank %0d not in state %0d in time", r, st));
      @(negedge crn_tb.clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // rep_settle_load_sr, rep_settle_load_pb, rep_settle_load_disable
  // ---------------------------------------------------------------------------
  // Rank 0 alone with nothing pending pulls in, and its balance runs from -16
  // up to -12, where a pull-in takes it back. Per-bank mode runs at 2x. The rank sees sr_req, or the
  // RANK_EN write, in the cycle c of the slot that takes the balance from -13
  // to -12, and in neighbouring cycles. Section 3.3 allows no request of a
  // rank outside ACTIVE and SETTLING, section 7.3 none from the rise of sr_ack
  // on, and section 6.7 keeps the engine's round equal to the DRAM's. The
  // rank checker holds all three in every cycle. Case met: the model has the
  // rank SETTLING in c + 1 with balance -12 and settled there.
  task automatic t_settle(input bit per_bank, input bit by_disable);
    int offsets[5] = '{0, -1, 1, -2, 2};
    int trials;
    int c;
    int met;
    int st[8];
    int ow[8];
    cfg = fast_cfg(per_bank);
    crn_tb.watchdog_limit = 60_000;
    crn_tb.u_tests.rate_2x <= {3'b0, per_bank};
    begin_idle(cfg, 4'b0001, READY_HIGH);
    trials = by_disable ? 3 : 5;
    met = 0;
    for (int k = 0; k < trials; k++) begin
      wait_earned_to(0, -13, 3000);
      c = crn_tb.u_model.last_earn[0] + slot_cycles(cfg, per_bank);
      $display("slot to -12 due in cycle %0d, %s seen in cycle %0d", c,
               by_disable ? "RANK_EN clear" : "sr_req", c + offsets[k]);
      fork
        if (by_disable) wr_at(A_RANK_EN, 32'h0, c + offsets[k]);
        else begin
          to_cycle(c + offsets[k] - 2);
          crn_tb.u_tests.sr_req[0] <= 1'b1;
        end
      join_none
      to_cycle(c - 3);
      for (int i = 0; i < 8; i++) begin
        st[i] = crn_tb.u_model.state[0];
        ow[i] = crn_tb.u_model.owed[0];
        @(negedge crn_tb.clk);
      end
      if ((offsets[k] >= 0) && (crn_tb.u_model.last_earn[0] < c)) begin
        crn_tb.fail($sformatf("no slot earned in cycle %0d", c));
      end
      // st[3 + i] is cycle c + i. Met: one SETTLING cycle at -12 after the slot.
      for (int i = 4; i < 7; i++) begin
        if ((st[i-1] == S_ACTIVE) && (st[i] == S_SETTLING) && (ow[i] == -12) &&
            (st[i+1] == (by_disable ? S_DISABLED : S_SELF_REFRESH)))
          met++;
      end
      $display("%s seen at offset %0d from cycle %0d: states %0d %0d %0d %0d %0d balance %0d %0d %0d %0d %0d",
               by_disable ? "RANK_EN clear" : "sr_req", offsets[k], c, st[3], st[4], st[5], st[6],
               st[7], ow[3], ow[4], ow[5], ow[6], ow[7]);
      wait fork;
      if (by_disable) begin
        wait_state(0, S_DISABLED, 2000);
        cyc(20);
        wr(A_RANK_EN, 32'h1);
        crn_tb.u_tests.wait_active(4'b0001, 2000);
      end else begin
        crn_tb.u_tests.wait_sr_ack(4'b0001, 1'b1, 2000);
        cyc(30);
        crn_tb.u_tests.sr_req[0] <= 1'b0;
        crn_tb.u_tests.wait_sr_ack(4'b0001, 1'b0, 100);
        wait_state(0, S_ACTIVE, 100);
      end
    end
    if (met == 0) crn_tb.fail("the rank never settled in the cycle after the slot to -12");
    cyc(600);
    crn_tb.u_tests.check_credit(0);
    crn_tb.u_tests.finish(6'h0, 4'b0001);
  endtask

  // ---------------------------------------------------------------------------
  // rep_commit_force_level
  // ---------------------------------------------------------------------------
  // Rank 0 all-bank at balance 3 with every bank pending and nothing waiting.
  // A commit lowering FORCE_LEVEL to 2 loads in its own cycle L. The refresh
  // candidate is class 3 from L + 1 (sections 6.2, 6.3 and 8.1), its banks
  // drain from L + 2 (section 4.3), no REF is loaded in L or L + 1 and the
  // forced REFab is loaded in L + 2, so it shows in L + 3 (section 6.2).
  // FORCED is read in L + 2, the first setup phase after the commit's access.
  task automatic t_commit_force_level();
    int          l;
    logic [31:0] d;
    cfg = fast_cfg(1'b0);
    crn_tb.watchdog_limit = 40_000;
    pend_rank(0, 1'b1);
    begin_idle(cfg, 4'b0001, READY_HIGH);
    wait_earned_to(0, 3, 4000);
    if (crn_tb.req_valid) crn_tb.fail("a request waits at balance 3");
    cfg.force_level = 2;
    wr(A_CREDIT, cfg_word(cfg, A_CREDIT));
    l = now() + 4;
    fork
      begin
        wr_at(A_CTRL, 32'h1, l);
        rd(A_RANK_STATUS, d);
      end
      begin
        to_cycle(l);
        if (crn_tb.blocked[0+:BANKS] == '1) crn_tb.fail("rank 0 fully blocked before the load");
        @(negedge crn_tb.clk);
        if (crn_tb.u_model.commit_load[0] != l) begin
          crn_tb.fail($sformatf("commit loaded in %0d, written in %0d", crn_tb.u_model.commit_load[0], l));
        end
        if (crn_tb.req_valid) crn_tb.fail("request shown in L + 1");
        @(negedge crn_tb.clk);
        if (crn_tb.req_valid) crn_tb.fail("request shown in L + 2");
        if (crn_tb.blocked[0+:BANKS] != '1) begin
          crn_tb.fail($sformatf("forced REFab does not drain rank 0 in L + 2 (blocked %08h)",
                                crn_tb.blocked[0+:BANKS]));
        end
        @(negedge crn_tb.clk);
        if (!(crn_tb.req_valid && crn_tb.req_urgent && (crn_tb.req_rank == 0) &&
              (int'(crn_tb.req_cmd) == C_REFAB))) begin
          crn_tb.fail($sformatf("no urgent REFab of rank 0 in L + 3 (valid %0d urgent %0d %s)",
                                crn_tb.req_valid, crn_tb.req_urgent, cmd_name(int'(crn_tb.req_cmd))));
        end
      end
    join
    if (!d[15]) crn_tb.fail($sformatf("RANK_STATUS 0x%08h not FORCED in L + 2", d));
    $display("commit in %0d: drained in L + 2, forced REFab shown in L + 3, FORCED read in L + 2", l);
    pend_rank(0, 1'b0);
    cyc(1500);
    crn_tb.u_tests.check_credit(0);
    crn_tb.u_tests.finish(6'h0, 4'b0001);
  endtask

  // ---------------------------------------------------------------------------
  // rep_commit_pullin_class
  // ---------------------------------------------------------------------------
  // Rank 0 all-bank at TREFI 3,744.0 with every bank pending. The pending
  // mask is cleared in a cycle P and the first pull-in REFab shows in P + d,
  // so it could be loaded in P + d - 1. This takes the balance to -4. Then a
  // commit to PULLIN_MAX 1 loads in L = P + d - 3, P + d - 2 and P + d - 1
  // of further clears. Under the new set a pull-in at -4 is not allowed
  // (section 6.3), and the set governs the classes from L + 1 (section 8.1),
  // so rank 0 shows no request after any of these loads.
  task automatic t_commit_pullin_class();
    int   p;
    int   s;
    int   d;
    int   l;
    int   limit;
    cfg_t low;
    cfg = cfg_reset();
    cfg.ref_dec = 1023;
    crn_tb.watchdog_limit = 40_000;
    pend_rank(0, 1'b1);
    begin_idle(cfg, 4'b0001, READY_HIGH);
    limit = now() + 3000;
    while (!((crn_tb.u_model.owed[0] == 0) && !crn_tb.req_valid && !crn_tb.u_model.start_pend[0] &&
             (now() > crn_tb.u_chk.last_hs_cycle[0] + 200))) begin
      if (now() > limit) crn_tb.fail("rank 0 never settled at balance 0");
      @(negedge crn_tb.clk);
    end

    // One pull-in, timed from the clear
    p = now() + 2;
    to_cycle(p);
    pend_rank(0, 1'b0);
    while (!(crn_tb.req_valid && (crn_tb.req_rank == 0))) begin
      if (now() > p + 100) crn_tb.fail("no pull-in after the pending mask cleared");
      @(negedge crn_tb.clk);
    end
    s = now();
    d = s - p;
    if ((int'(crn_tb.req_cmd) != C_REFAB) || crn_tb.req_urgent) crn_tb.fail("not a pull-in REFab");
    pend_rank(0, 1'b1);
    $display("pending cleared in %0d, pull-in REFab shown in %0d (d = %0d)", p, s, d);
    cyc(250);
    if (crn_tb.u_model.owed[0] != -4) crn_tb.fail($sformatf("balance %0d, not -4", crn_tb.u_model.owed[0]));

    low = cfg;
    low.pullin_max = 1;
    for (int j = 2; j >= 0; j--) begin
      wr(A_CREDIT, cfg_word(low, A_CREDIT));
      p = now() + d + 8;
      l = p + d - 1 - j;
      $display("pending cleared in %0d, commit to PULLIN_MAX 1 loading in %0d", p, l);
      fork
        wr_at(A_CTRL, 32'h1, l);
        begin
          to_cycle(p);
          pend_rank(0, 1'b0);
        end
      join
      @(negedge crn_tb.clk);
      if (crn_tb.u_model.commit_load[0] != l) begin
        crn_tb.fail($sformatf("commit written in %0d loaded in %0d", l, crn_tb.u_model.commit_load[0]));
      end
      while (now() < l + 300) begin
        if (crn_tb.req_valid && (crn_tb.req_rank == 0)) begin
          crn_tb.fail($sformatf(
                      "%s of rank 0 shown in cycle %0d after a load to PULLIN_MAX 1 in %0d (clear in %0d), balance %0d",
                      cmd_name(int'(crn_tb.req_cmd)), now(), l, p, crn_tb.u_model.owed[0]));
        end
        @(negedge crn_tb.clk);
      end
      $display("load to PULLIN_MAX 1 in P + d - %0d = %0d: no pull-in", 1 + j, l);
      pend_rank(0, 1'b1);
      cyc(10);
      wr(A_CREDIT, cfg_word(cfg, A_CREDIT));
      crn_tb.u_tests.commit_and_wait(2000);
    end
    pend_rank(0, 1'b0);
    cyc(2000);
    crn_tb.u_tests.check_credit(0);
    crn_tb.u_tests.finish(6'h0, 4'b0001);
  endtask

  // ---------------------------------------------------------------------------
  // rep_pullin_zero
  // ---------------------------------------------------------------------------
  // PULLIN_MAX 0 is outside its range (section 8.3), so every write that
  // merges to it is refused and CREDIT keeps its value (section 8.1)
  task automatic t_pullin_zero();
    cfg_t        c;
    logic [31:0] w;
    bit          err;
    crn_tb.watchdog_limit = 20_000;
    crn_tb.u_tests_trk.hot_auto = 1'b0;
    c = cfg_reset();
    crn_tb.u_tests.start(c, 4'b0000);
    for (int pm = 2; pm <= 4; pm++) begin
      for (int k = 0; k < 2; k++) begin
        w = {19'b0, 5'((k == 0) ? 1 : 4 * pm - 4), 1'b0, 3'd0, 1'b0, 3'(pm)};
        crn_tb.u_apb.write_refused(A_CREDIT, w);
        crn_tb.u_apb.expect_read(A_CREDIT, cfg_word(c, A_CREDIT), '1);
      end
    end
    // byte 0 alone, merged with FORCE_LEVEL 12
    crn_tb.u_apb.write_strb(A_CREDIT, 32'h0000_FF04, 4'b0001, err);
    if (!err) crn_tb.fail("CREDIT byte write to PULLIN_MAX 0 not refused");
    crn_tb.u_apb.expect_read(A_CREDIT, cfg_word(c, A_CREDIT), '1);
    // the lower edge of the range
    c.pullin_max = 1;
    wr(A_CREDIT, cfg_word(c, A_CREDIT));
    crn_tb.u_apb.expect_read(A_CREDIT, cfg_word(c, A_CREDIT), '1);
    crn_tb.u_tests.finish(6'h0, 4'b0000);
  endtask

  // ---------------------------------------------------------------------------
  // rep_credit_rule
  // ---------------------------------------------------------------------------
  // The refresh rule of section 8.3: TREFI >= 512 * (W + 384), W the largest
  // of TRFC_AB, TRFM_AB, TRFM_SB and TVRR, and in per-bank mode also TREFI >=
  // 512 * (4 * TRFC_SB + 1536). Each write is tried at both sides of its edge,
  // and a refused write leaves the register as it was (section 8.1). The model
  // predicts PSLVERR of every write from the same rule.
  task automatic try_write(input logic [11:0] addr, input cfg_t c, input bit legal,
                           inout cfg_t kept);
    if (legal) begin
      wr(addr, cfg_word(c, addr));
      kept = c;
    end else crn_tb.u_apb.write_refused(addr, cfg_word(c, addr));
    crn_tb.u_apb.expect_read(addr, cfg_word(kept, addr), '1);
  endtask

  task automatic t_credit_rule();
    cfg_t c;
    cfg_t kept;
    int   edge_ab;
    crn_tb.watchdog_limit = 20_000;
    crn_tb.u_tests_trk.hot_auto = 1'b0;
    kept = cfg_reset();
    crn_tb.u_tests.start(kept, 4'b0000);

    // The configuration of the saturation case: TREFI 128.0 with TRFC_AB 750
    c = kept;
    c.trfc_ab = 750;
    try_write(A_TRFC, c, 1'b1, kept);
    c.trefi = 'h008000;
    try_write(A_TREFI, c, 1'b0, kept);
    c = kept;
    c.trefi = 512 * (750 + 384);
    c.trefi = c.trefi - 1;
    try_write(A_TREFI, c, 1'b0, kept);
    c.trefi = c.trefi + 1;
    try_write(A_TREFI, c, 1'b1, kept);
    c.trfc_ab = 751;
    try_write(A_TRFC, c, 1'b0, kept);

    // All-bank edge with the reset windows, from TREFI and from each window
    c = kept;
    c.trfc_ab = 168;
    try_write(A_TRFC, c, 1'b1, kept);
    edge_ab = 512 * (168 + 384);
    c.trefi = edge_ab - 1;
    try_write(A_TREFI, c, 1'b0, kept);
    c.trefi = edge_ab;
    try_write(A_TREFI, c, 1'b1, kept);
    c.trfc_ab = 169;
    try_write(A_TRFC, c, 1'b0, kept);
    c = kept;
    c.trfm_ab = 169;
    try_write(A_TRFM, c, 1'b0, kept);
    c = kept;
    c.trfm_sb = 169;
    try_write(A_TRFM, c, 1'b0, kept);
    c = kept;
    c.tvrr = 169;
    try_write(A_TVRR, c, 1'b0, kept);
    c = kept;
    c.trfc_sb = 1023;
    try_write(A_TRFC, c, 1'b1, kept);
    c.trfc_sb = 63;
    try_write(A_TRFC, c, 1'b1, kept);

    // Per-bank edge: the MODE write, then TREFI and TRFC_SB around it
    c = kept;
    c.ref_per_bank = 1;
    try_write(A_MODE, c, 1'b0, kept);
    c = kept;
    c.trefi = 512 * (4 * 63 + 1536);
    try_write(A_TREFI, c, 1'b1, kept);
    c.ref_per_bank = 1;
    try_write(A_MODE, c, 1'b1, kept);
    c.trefi = c.trefi - 1;
    try_write(A_TREFI, c, 1'b0, kept);
    c = kept;
    c.trfc_sb = 64;
    try_write(A_TRFC, c, 1'b0, kept);
    c.trfc_sb = 62;
    try_write(A_TRFC, c, 1'b1, kept);
    c.trefi = 512 * (4 * 62 + 1536);
    try_write(A_TREFI, c, 1'b1, kept);
    c.trefi = c.trefi - 1;
    try_write(A_TREFI, c, 1'b0, kept);
    crn_tb.u_tests.finish(6'h0, 4'b0000);
  endtask

  // ---------------------------------------------------------------------------
  // rep_req_reset_gate
  // ---------------------------------------------------------------------------
  // A due REFab of rank 0 waits at the port. rst_n falls, and in its first
  // low cycle the scheduler model holds req_ready high. Section 3.2 keeps
  // req_valid low in every cycle with rst_n low, so nothing is handshaken;
  // the rank checker holds this in every cycle.
  task automatic t_req_reset_gate();
    int r0;
    cfg = fast_cfg(1'b0);
    crn_tb.watchdog_limit = 20_000;
    begin_idle(cfg, 4'b0001, READY_WITHHOLD);
    r0 = now() + 3000;
    while (!(crn_tb.req_valid && !crn_tb.req_urgent && (crn_tb.req_rank == 0))) begin
      if (now() > r0) crn_tb.fail("no request waiting at the port");
      @(negedge crn_tb.clk);
    end
    cyc(3);
    @(negedge crn_tb.clk);
    crn_tb.u_sched.set_ready(READY_HIGH);
    crn_tb.u_tests.rst_set = 1'b0;
    r0 = now() + 1;
    @(negedge crn_tb.clk);
    if (!((crn_tb.rst_n === 1'b0) && (crn_tb.req_ready === 1'b1))) begin
      crn_tb.fail("case not met: rst_n low and req_ready high in one cycle");
    end
    $display("first cycle with rst_n low: %0d, req_ready high, req_valid %0d", r0, crn_tb.req_valid);
    cyc(6);
    crn_tb.u_tests.rst_set = 1'b1;
    cyc(2);
    crn_tb.u_sched.set_ready(READY_COOP);
    program_set(cfg);
    wr(A_RANK_EN, 32'h1);
    crn_tb.u_tests.wait_active(4'b0001, 2000);
    cyc(1500);
    crn_tb.u_tests.finish(6'h0, 4'b0001);
  endtask

  // ---------------------------------------------------------------------------
  // rep_commit_trefi_low
  // ---------------------------------------------------------------------------
  // A commit lowers TREFI from 3,744.0 below the accumulators of two active
  // ranks at 1x, first to 832.0 and later to 1,200.0. The load in cycle L
  // starts a hold of H = 23 + 384 cycles that keeps 3,744.0 in force
  // (section 6.1). A rank whose accumulator is still below 3,744.0 at the
  // end of the hold and at or above the new TREFI earns one slot in
  // L + H + 1 and restarts from zero. OWED of such a rank is compared just
  // before and just after that cycle, both ranks' balances are compared at
  // quiet points later, and no slot is lost.
  task automatic t_commit_trefi_low();
    int   limit;
    int   trefi_new[2] = '{'h034000, 'h04B000};
    int   h;
    int   l;
    int   e;
    int   pick;
    int   ahead;
    cfg_t c;
    cfg = fast_cfg(1'b0);
    cfg.trefi = 'h0EA000;
    h = hold_cycles(cfg);
    crn_tb.watchdog_limit = 40_000;
    begin_idle(cfg, 4'b0011, READY_COOP);
    for (int k = 0; k < 2; k++) begin
      limit = now() + 6000;
      while ((crn_tb.u_model.acc[0] < 2000 * FRAC_ONE) || (crn_tb.u_model.acc[1] < 2000 * FRAC_ONE)) begin
        if (now() > limit) crn_tb.fail("accumulators never passed 2,000.0");
        @(negedge crn_tb.clk);
      end
      c = cfg;
      c.trefi = trefi_new[k];
      $display("commit of TREFI 0x%06h with accumulators 0x%06h 0x%06h", c.trefi,
               crn_tb.u_model.acc[0], crn_tb.u_model.acc[1]);
      wr(A_TREFI, cfg_word(c, A_TREFI));
      crn_tb.u_tests.commit_and_wait(2000);

      // A rank that reaches the end of its hold below the old TREFI and at or
      // above the new one
      pick = -1;
      for (int r = 1; r >= 0; r--) begin
        l = crn_tb.u_model.commit_load[r];
        ahead = crn_tb.u_model.acc[r] +
            (l + h + 1 - now()) * (crn_tb.u_model.rate_q[r] ? 8 : 4) * FRAC_ONE;
        if ((ahead < cfg.trefi) && (ahead >= c.trefi)) pick = r;
      end
      if (pick < 0) crn_tb.fail("case not met: no rank at or above the new TREFI at the end of its hold");
      l = crn_tb.u_model.commit_load[pick];
      e = l + h + 1;
      check_hold_edge(pick, l, h, e);
      if (crn_tb.u_model.last_restart[pick] != e) begin
        crn_tb.fail($sformatf("rank %0d earned no slot with a restart in %0d (last %0d)", pick, e,
                              crn_tb.u_model.last_restart[pick]));
      end
      cyc(1500);
      crn_tb.u_tests.check_credit(0);
      crn_tb.u_tests.check_credit(1);
      check_ledger(0);
      check_ledger(1);
      wr(A_TREFI, cfg_word(cfg, A_TREFI));
      crn_tb.u_tests.commit_and_wait(2000);
    end
    crn_tb.u_tests.finish(6'h0, 4'b0011);
  endtask

  // ---------------------------------------------------------------------------
  // rep_commit_mode_forced
  // ---------------------------------------------------------------------------
  // Two per-bank ranks under withheld ready. Both become forced together;
  // one rank's forced REFsb waits at the port, urgent, and the other, forced
  // with its round empty and nothing in the output register, loads a commit
  // to all-bank mode at once (sections 8.1 and 6.7). Its forced refresh is
  // then a REFab, the mode in which it is issued.
  task automatic t_commit_mode_forced();
    int   x;
    int   l;
    int   limit;
    cfg_t c;
    cfg = fast_cfg(1'b1);
    crn_tb.watchdog_limit = 40_000;
    crn_tb.u_tests.rate_2x <= 4'b0011;
    begin_idle(cfg, 4'b0011, READY_WITHHOLD);
    c = cfg;
    c.ref_per_bank = 0;
    wr(A_MODE, cfg_word(c, A_MODE));
    limit = now() + 5000;
    x = -1;
    while (x < 0) begin
      @(negedge crn_tb.clk);
      for (int r = 0; r < 2; r++) begin
        if (crn_tb.u_model.forced_now(r) && !crn_tb.u_model.start_pend[r] &&
            (crn_tb.u_model.owed[r] >= cfg.force_level) && (crn_tb.u_model.last_hs[r] < now() - 4) &&
            (crn_tb.u_model.state[r] == S_ACTIVE) && (crn_tb.u_model.round_done[r] == 4'b0) &&
            crn_tb.req_valid && crn_tb.req_urgent && (int'(crn_tb.req_rank) == 1 - r) &&
            (crn_tb.u_sched.urgent_count < 30))
          x = r;
      end
      if (now() > limit) crn_tb.fail("no forced rank behind a waiting forced request");
    end
    l = now() + 2;
    wr_at(A_CTRL, 32'h1, l);
    @(negedge crn_tb.clk);
    if (crn_tb.u_model.commit_load[x] != l) begin
      crn_tb.fail($sformatf("rank %0d loaded in %0d, commit written in %0d", x,
                            crn_tb.u_model.commit_load[x], l));
    end
    if (crn_tb.u_model.last_forced[x] < l) crn_tb.fail($sformatf("rank %0d not forced at the load", x));
    $display("rank %0d forced with an empty round loads the all-bank set in %0d", x, l);
    limit = now() + 2000;
    while (!(crn_tb.req_valid && (int'(crn_tb.req_rank) == x))) begin
      if (now() > limit) crn_tb.fail($sformatf("no refresh of rank %0d after the load", x));
      @(negedge crn_tb.clk);
    end
    if (!((int'(crn_tb.req_cmd) == C_REFAB) && crn_tb.req_urgent)) begin
      crn_tb.fail($sformatf("rank %0d shows %s urgent %0d after the load, expected a forced REFab", x,
                            cmd_name(int'(crn_tb.req_cmd)), crn_tb.req_urgent));
    end
    crn_tb.u_sched.set_ready(READY_COOP);
    cyc(1500);
    crn_tb.u_tests.finish(6'h0, 4'b0011);
  endtask

  // ---------------------------------------------------------------------------
  // rep_commit_pullin_low
  // ---------------------------------------------------------------------------
  // Rank 0 pulled in to -16, then a commit to PULLIN_MAX 1. The commit is
  // allowed (section 8.1), the pull-in stands, and the rank pulls in no
  // further until its balance is back within the new limit (section 6.2);
  // the model's balance check follows this.
  task automatic t_commit_pullin_low();
    int   limit;
    int   l;
    cfg_t c;
    cfg = fast_cfg(1'b0);
    crn_tb.watchdog_limit = 40_000;
    begin_idle(cfg, 4'b0001, READY_HIGH);
    limit = now() + 3000;
    while (!((crn_tb.u_model.owed[0] == -16) && !crn_tb.req_valid)) begin
      if (now() > limit) crn_tb.fail("rank 0 never pulled in to -16");
      @(negedge crn_tb.clk);
    end
    c = cfg;
    c.pullin_max = 1;
    wr(A_CREDIT, cfg_word(c, A_CREDIT));
    crn_tb.u_tests.commit_and_wait(2000);
    l = crn_tb.u_model.commit_load[0];
    $display("PULLIN_MAX 1 loaded in %0d with balance %0d", l, crn_tb.u_model.owed[0]);
    if (crn_tb.u_model.owed[0] >= -4) crn_tb.fail("balance not below the new limit at the load");
    limit = now() + 6000;
    while (crn_tb.u_model.owed[0] < 0) begin
      if (now() > limit) crn_tb.fail("balance never climbed back");
      @(negedge crn_tb.clk);
    end
    cyc(1000);
    crn_tb.u_tests.check_credit(0);
    crn_tb.u_tests.finish(6'h0, 4'b0001);
  endtask

  // ---------------------------------------------------------------------------
  // rep_age_floor_hold, rep_age_floor_gap
  // ---------------------------------------------------------------------------
  // An age of FORCE_LEVEL + 4 forces a rank only while owed - n >= -4 *
  // PULLIN_MAX, and an age of 4 * POSTPONE_MAX forces it at any balance. Only
  // the second kind may take the balance below the floor (sections 6.2 and
  // 6.3), and the model's classes and balance check follow this.
  task automatic wait_slot(input int r, input int timeout);
    int mark;
    int limit;
    mark  = crn_tb.u_model.earned[r];
    limit = now() + timeout;
    while (crn_tb.u_model.earned[r] == mark) begin
      if (now() > limit) crn_tb.fail($sformatf("rank %0d earned no slot in %0d cycles", r, timeout));
      @(negedge crn_tb.clk);
    end
  endtask

  // One set of rank r shows no pending bank until its REFsb is handshaken
  task automatic release_set(input int r, input int set, input int timeout);
    int limit;
    crn_tb.u_sched.pend_extra[r*BANKS+:BANKS] = ~set_mask(set);
    limit = now() + timeout;
    forever begin
      @(negedge crn_tb.clk);
      if (crn_tb.req_valid && (int'(crn_tb.req_rank) == r)) begin
        if ((int'(crn_tb.req_cmd) != C_REFSB) || (crn_tb.req_banks != set_mask(set))) begin
          crn_tb.fail($sformatf("%s banks %08h of rank %0d shown, expected the REFsb of set %0d",
                                cmd_name(int'(crn_tb.req_cmd)), crn_tb.req_banks, r, set));
        end
        if (crn_tb.req_ready) break;
      end
      if (now() > limit) crn_tb.fail($sformatf("no REFsb of set %0d after its banks cleared", set));
    end
    pend_rank(r, 1'b1);
  endtask

  // Rank 0 per-bank at 2x with POSTPONE_MAX 4, PULLIN_MAX 3 and FORCE_LEVEL
  // 7, req_ready high. From the pull-in limit with every bank pending the
  // rank is due by age every 7 slots and refreshes its four sets together,
  // which brings it to a round boundary at -3 with every age 0. Sets 0 to 3
  // are then cleared of pending banks one at a time, at slots 0, 1, 2 and 5
  // of the next round. A commit to POSTPONE_MAX 4, PULLIN_MAX 1, FORCE_LEVEL
  // 1 and all-bank mode, requested inside that round, loads at its end with
  // balance -2 and ages 5, 4, 3 and 0. The age 5 reaches FORCE_LEVEL + 4 but
  // owed - 4 is below -4, so no REFab is shown until the balance is 0, where
  // the REFab is forced. Every bank stays pending, so nothing is pulled in.
  task automatic t_age_floor_hold();
    int   slot_of[SETS] = '{0, 1, 2, 5};
    int   limit;
    int   l;
    int   zero_at;
    int   shown;
    int   mark;
    cfg_t c;
    cfg = fast_cfg(1'b1);
    cfg.postpone_max = 4;
    cfg.pullin_max = 3;
    cfg.force_level = 7;
    crn_tb.watchdog_limit = 60_000;
    crn_tb.u_tests.rate_2x <= 4'b0001;
    begin_idle(cfg, 4'b0001, READY_HIGH);

    // Pull-in limit, then every bank pending until the boundary at -3
    limit = now() + 8 * slot_cycles(cfg, 1'b1);
    while (!((crn_tb.u_model.owed[0] == -12) && (crn_tb.u_model.round_done[0] == 4'b0) &&
             (crn_tb.u_model.max_age_of(0) == 0) && !crn_tb.req_valid)) begin
      if (now() > limit) crn_tb.fail("rank 0 never pulled in to -12");
      @(negedge crn_tb.clk);
    end
    pend_rank(0, 1'b1);
    limit = now() + 30 * slot_cycles(cfg, 1'b1);
    while (!((crn_tb.u_model.owed[0] == -3) && (crn_tb.u_model.round_done[0] == 4'b0) &&
             (crn_tb.u_model.max_age_of(0) == 0) && !crn_tb.req_valid &&
             (crn_tb.u_model.last_hs[0] < now() - 3))) begin
      if (now() > limit) crn_tb.fail("case not met: no round boundary at -3 with every age 0");
      @(negedge crn_tb.clk);
    end
    $display("round boundary at balance -3 with every age 0 in cycle %0d", now());

    // The staggered round, with the commit requested inside it
    c = cfg;
    c.pullin_max = 1;
    c.force_level = 1;
    c.ref_per_bank = 0;
    for (int k = 0; k < SETS; k++) begin
      repeat (slot_of[k] - ((k == 0) ? 0 : slot_of[k-1])) wait_slot(0, 2 * slot_cycles(cfg, 1'b1));
      release_set(0, k, 200);
      $display("REFsb of set %0d handshaken in cycle %0d at balance %0d", k, now(),
               crn_tb.u_model.owed[0]);
      if (k == 0) begin
        wr(A_CREDIT, cfg_word(c, A_CREDIT));
        wr(A_MODE, cfg_word(c, A_MODE));
      end
      if (k == 2) begin
        wr(A_CTRL, 32'h1);
        @(negedge crn_tb.clk);
        if (!crn_tb.u_model.pend[0]) crn_tb.fail("commit not pending inside the round");
      end
    end
    limit = now() + 20;
    while (crn_tb.u_model.pend[0]) begin
      if (now() > limit) crn_tb.fail("commit not loaded at the round boundary");
      @(negedge crn_tb.clk);
    end
    l = crn_tb.u_model.commit_load[0];
    $display("commit loaded in cycle %0d: balance %0d, ages %0d %0d %0d %0d", l,
             crn_tb.u_model.owed[0], crn_tb.u_model.age[0][0], crn_tb.u_model.age[0][1],
             crn_tb.u_model.age[0][2], crn_tb.u_model.age[0][3]);
    if (!((crn_tb.u_model.owed[0] - SETS < -4 * c.pullin_max) &&
          (crn_tb.u_model.max_age_of(0) >= c.force_level + 4))) begin
      crn_tb.fail($sformatf("case not met: balance %0d and largest age %0d after the load",
                            crn_tb.u_model.owed[0], crn_tb.u_model.max_age_of(0)));
    end

    // Nothing below the floor, then the forced REFab from balance 0
    zero_at = -1;
    shown = -1;
    limit = now() + 4 * slot_cycles(cfg, 1'b1);
    while (shown < 0) begin
      if ((zero_at < 0) && (crn_tb.u_model.owed[0] - SETS >= -4 * c.pullin_max)) zero_at = now();
      if (crn_tb.req_valid && (int'(crn_tb.req_rank) == 0)) begin
        if (zero_at < 0) begin
          crn_tb.fail($sformatf(
                      "%s of rank 0 shown at balance %0d with ages %0d %0d %0d %0d, owed - 4 below -4 * PULLIN_MAX",
                      cmd_name(int'(crn_tb.req_cmd)), crn_tb.u_model.owed[0],
                      crn_tb.u_model.age[0][0], crn_tb.u_model.age[0][1],
                      crn_tb.u_model.age[0][2], crn_tb.u_model.age[0][3]));
        end
        shown = now();
        if (!((int'(crn_tb.req_cmd) == C_REFAB) && crn_tb.req_urgent)) begin
          crn_tb.fail($sformatf("%s urgent %0d shown at balance %0d, expected a forced REFab",
                                cmd_name(int'(crn_tb.req_cmd)), crn_tb.req_urgent,
                                crn_tb.u_model.owed[0]));
        end
      end
      if ((zero_at >= 0) && (shown < 0) && (now() > zero_at + 8)) begin
        crn_tb.fail($sformatf("no forced REFab within 8 cycles of balance %0d in cycle %0d",
                              crn_tb.u_model.owed[0], zero_at));
      end
      if (now() > limit) crn_tb.fail("balance never reached 0");
      if (shown < 0) @(negedge crn_tb.clk);
    end
    mark = crn_tb.u_model.earned[0];
    $display("balance 0 in cycle %0d with largest age %0d, forced REFab shown in cycle %0d",
             zero_at, crn_tb.u_model.max_age_of(0), shown);
    cyc(4);
    if (crn_tb.u_model.owed[0] != -4 + crn_tb.u_model.earned[0] - mark) begin
      crn_tb.fail($sformatf("balance %0d after the forced REFab, expected %0d", crn_tb.u_model.owed[0],
                            -4 + crn_tb.u_model.earned[0] - mark));
    end
    cyc(3 * slot_cycles(cfg, 1'b1));
    crn_tb.u_tests.check_credit(0);
    crn_tb.u_tests.finish(6'h0, 4'b0001);
  endtask

  // Rank 0 all-bank with the reset set, nothing pending and req_ready high
  // pulls in to -16 with every age 0. A commit to POSTPONE_MAX 2, PULLIN_MAX
  // 1 and FORCE_LEVEL 1 loads at once. A REFab within the new floor would
  // need balance 0 and an age of 16, past the gap limit of 12, so the rank
  // waits for an age of 4 * POSTPONE_MAX = 8, and that REFab is forced and
  // takes the balance below -4. Each REFab shown with owed - 4 below the
  // floor must have such an age, and no age may pass 12 (the model's gap
  // check).
  task automatic t_age_floor_gap();
    int   limit;
    int   l;
    int   gap_refs;
    int   first_gap;
    int   aged_at;
    bit   seen_q;
    cfg_t c;
    cfg = cfg_reset();
    crn_tb.watchdog_limit = 60_000;
    begin_idle(cfg, 4'b0001, READY_HIGH);
    limit = now() + 8 * slot_cycles(cfg, 1'b0);
    while (!((crn_tb.u_model.owed[0] == -16) && (crn_tb.u_model.max_age_of(0) == 0) &&
             !crn_tb.req_valid && (crn_tb.u_model.last_hs[0] < now() - 3))) begin
      if (now() > limit) crn_tb.fail("rank 0 never pulled in to -16");
      @(negedge crn_tb.clk);
    end
    c = cfg;
    c.postpone_max = 2;
    c.pullin_max = 1;
    c.force_level = 1;
    wr(A_CREDIT, cfg_word(c, A_CREDIT));
    wr(A_CTRL, 32'h1);
    @(negedge crn_tb.clk);
    l = crn_tb.u_model.commit_load[0];
    if (crn_tb.u_model.pend[0] || (l < now() - 4)) crn_tb.fail("commit did not load at once");
    $display("commit loaded in cycle %0d at balance %0d, largest age %0d", l, crn_tb.u_model.owed[0],
             crn_tb.u_model.max_age_of(0));

    // Every request of rank 0 over the next 26 slots
    gap_refs = 0;
    first_gap = -1;
    aged_at = -1;
    seen_q = 1'b0;
    limit = now() + 26 * slot_cycles(cfg, 1'b0);
    while (now() < limit) begin
      if (crn_tb.req_valid && (int'(crn_tb.req_rank) == 0) && !seen_q) begin
        if (crn_tb.u_model.owed[0] - SETS < -4 * c.pullin_max) begin
          if (crn_tb.u_model.max_age_of(0) < 4 * c.postpone_max) begin
            crn_tb.fail($sformatf(
                        "%s of rank 0 shown at balance %0d with largest age %0d, owed - 4 below -4 * PULLIN_MAX and no age at 4 * POSTPONE_MAX",
                        cmd_name(int'(crn_tb.req_cmd)), crn_tb.u_model.owed[0],
                        crn_tb.u_model.max_age_of(0)));
          end
          if (!((int'(crn_tb.req_cmd) == C_REFAB) && crn_tb.req_urgent)) begin
            crn_tb.fail($sformatf("%s urgent %0d shown below the floor, expected a forced REFab",
                                  cmd_name(int'(crn_tb.req_cmd)), crn_tb.req_urgent));
          end
          if (first_gap < 0) first_gap = now();
          gap_refs++;
          $display("forced REFab shown in cycle %0d at balance %0d, largest age %0d", now(),
                   crn_tb.u_model.owed[0], crn_tb.u_model.max_age_of(0));
        end
      end

      // An overdue rank's REFab is handshaken within 8 cycles
      if (crn_tb.u_model.max_age_of(0) >= 4 * c.postpone_max) begin
        if (aged_at < 0) aged_at = now();
        if ((now() > aged_at + 8) && (crn_tb.u_model.last_hs[0] < aged_at)) begin
          crn_tb.fail($sformatf("no REFab of rank 0 within 8 cycles of age %0d in cycle %0d",
                                4 * c.postpone_max, aged_at));
        end
      end else aged_at = -1;
      seen_q = crn_tb.req_valid && (int'(crn_tb.req_rank) == 0) && !crn_tb.req_ready;
      @(negedge crn_tb.clk);
    end
    if (gap_refs == 0) crn_tb.fail("case not met: no REFab forced by age below the floor");
    if (crn_tb.u_model.owed[0] < -4 * c.pullin_max) begin
      crn_tb.fail($sformatf("balance %0d still below the floor", crn_tb.u_model.owed[0]));
    end
    $display("%0d REFab forced by age below the floor, the first in cycle %0d, balance now %0d",
             gap_refs, first_gap, crn_tb.u_model.owed[0]);
    crn_tb.u_tests.check_credit(0);
    crn_tb.u_tests.finish(6'h0, 4'b0001);
  endtask

  // ---------------------------------------------------------------------------
  // credit_trefi_drop, credit_trefi_drop_pb
  // ---------------------------------------------------------------------------
  // Four ranks at 2x with every bank pending and every window at 2, under a
  // scheduler that withholds every non-urgent request and takes each urgent
  // one in its 48th cycle. TREFI is at its largest value (0xFFFFFF), so each
  // rank sits at balance 11 with its accumulator near TREFI just before its
  // next slot. There a commit lowers TREFI to the least value that the rule
  // of section 8.3 accepts (0x030400 all-bank, 0x0C1000 per-bank). Each
  // rank's load in cycle L starts a hold of H = 2 + 384 cycles in which
  // TREFI 0xFFFFFF stays in force (section 6.1), so the slot that was near
  // is earned at the old TREFI. In all-bank mode the accumulator is then at
  // or above the new TREFI when the hold ends, and the rank earns one slot
  // in L + H + 1 and restarts from zero. OWED of one rank is compared just
  // before and just after that cycle, every balance and age stays within its
  // limit (the model's limit check), no slot is lost and no error is raised.
  // Per-bank, the commit waits for the round boundary, which the test places
  // just before the slot by letting the scheduler take the due REFsb of each
  // rank's last open set, and every forced REFsb must take an open set of the
  // largest age (section 6.4).
  int drop_load [RANKS];
  int drop_choices;
  bit drop_watch;

  task automatic watch_set_choice();
    int   set;
    int   oldest;
    bit   shown_q;
    bit   urgent_q;
    shown_q  = 1'b0;
    urgent_q = 1'b0;
    while (drop_watch) begin
      @(negedge crn_tb.clk);
      if (crn_tb.req_valid && crn_tb.req_urgent && (int'(crn_tb.req_cmd) == C_REFSB) &&
          !(shown_q && urgent_q) && !crn_tb.u_model.start_pend[crn_tb.req_rank] &&
          (crn_tb.u_model.state[crn_tb.req_rank] == S_ACTIVE)) begin
        set = 0;
        for (int k = 0; k < SETS; k++) if (crn_tb.req_banks[k]) set = k;
        oldest = -1;
        for (int k = 0; k < SETS; k++) begin
          if (!crn_tb.u_model.round_done[crn_tb.req_rank][k] &&
              (crn_tb.u_model.age[crn_tb.req_rank][k] > oldest))
            oldest = crn_tb.u_model.age[crn_tb.req_rank][k];
        end
        drop_choices++;
        if (crn_tb.u_model.age[crn_tb.req_rank][set] != oldest) begin
          crn_tb.fail($sformatf(
                      "forced REFsb of rank %0d takes set %0d of age %0d, the largest open age is %0d (ages %0d %0d %0d %0d, round %b)",
                      crn_tb.req_rank, set, crn_tb.u_model.age[crn_tb.req_rank][set], oldest,
                      crn_tb.u_model.age[crn_tb.req_rank][0], crn_tb.u_model.age[crn_tb.req_rank][1],
                      crn_tb.u_model.age[crn_tb.req_rank][2], crn_tb.u_model.age[crn_tb.req_rank][3],
                      crn_tb.u_model.round_done[crn_tb.req_rank]));
        end
      end
      shown_q  = crn_tb.req_valid && !crn_tb.req_ready;
      urgent_q = crn_tb.req_urgent;
    end
  endtask

  // Load cycle of each rank, read from the model
  task automatic watch_loads(input int timeout);
    int limit;
    int left;
    for (int r = 0; r < RANKS; r++) drop_load[r] = -1;
    left  = RANKS;
    limit = now() + timeout;
    while (left > 0) begin
      @(negedge crn_tb.clk);
      for (int r = 0; r < RANKS; r++) begin
        if ((drop_load[r] < 0) && !crn_tb.u_model.pend[r] && (crn_tb.u_model.commit_load[r] >= now() - 1)) begin
          drop_load[r] = crn_tb.u_model.commit_load[r];
          left--;
        end
      end
      if (now() > limit) crn_tb.fail("a rank did not load the commit");
    end
  endtask

  task automatic t_trefi_drop(input bit per_bank);
    cfg_t c;
    int   limit;
    int   least;
    int   h;
    int   first;
    int   restarted;
    bit   all_met;
    int   top_owed;
    int   top_age;
    cfg = cfg_reset();
    cfg.ref_per_bank = int'(per_bank);
    cfg.trfc_ab = 2;
    cfg.trfc_sb = 2;
    cfg.trfm_ab = 2;
    cfg.trfm_sb = 2;
    cfg.tvrr = 2;
    cfg.ref_dec = 1023;
    cfg.trefi = 'hFFFFFF;
    least = least_trefi(cfg);
    c = cfg;
    c.trefi = least - 1;
    if (cfg_legal(c, 1'b0)) crn_tb.fail($sformatf("TREFI 0x%06h, below the rule's least value, is legal", c.trefi));
    c.trefi = least;
    h = hold_cycles(cfg);
    crn_tb.watchdog_limit = 140_000;
    crn_tb.u_tests.rate_2x <= 4'hF;
    for (int r = 0; r < RANKS; r++) pend_rank(r, 1'b1);
    begin_idle(cfg, 4'hF, READY_WITHHOLD);
    wr(A_TREFI, cfg_word(c, A_TREFI));

    // Balance 11 and the accumulator within 20 to 60 cycles of TREFI, in
    // per-bank mode also three sets done
    limit = now() + 8 * slot_cycles(cfg, 1'b1);
    forever begin
      @(negedge crn_tb.clk);
      all_met = 1'b1;
      for (int r = 0; r < RANKS; r++) begin
        if ((crn_tb.u_model.owed[r] != 11) ||
            (crn_tb.u_model.acc[r] < cfg.trefi - 60 * 8 * FRAC_ONE) ||
            (crn_tb.u_model.acc[r] >= cfg.trefi - 20 * 8 * FRAC_ONE) ||
            (per_bank && ($countones(crn_tb.u_model.round_done[r]) != 3)))
          all_met = 1'b0;
      end
      if (all_met) break;
      if (now() > limit) crn_tb.fail("case not met: no cycle with every rank at 11 near its slot");
    end
    $display("commit of TREFI 0x%06h in cycle %0d, accumulators 0x%06h 0x%06h 0x%06h 0x%06h",
             c.trefi, now(), crn_tb.u_model.acc[0], crn_tb.u_model.acc[1], crn_tb.u_model.acc[2],
             crn_tb.u_model.acc[3]);
    drop_choices = 0;
    drop_watch = per_bank;
    if (per_bank) begin
      fork
        watch_set_choice();
      join_none
    end
    fork
      watch_loads(400);
      begin
        wr(A_CTRL, 32'h1);
        if (per_bank) begin
          @(negedge crn_tb.clk);
          for (int r = 0; r < RANKS; r++) begin
            if (!crn_tb.u_model.pend[r]) crn_tb.fail($sformatf("rank %0d loaded inside its round", r));
          end
          crn_tb.u_sched.set_ready(READY_HIGH);
          limit = now() + 60;
          while (crn_tb.u_model.pend[0] || crn_tb.u_model.pend[1] || crn_tb.u_model.pend[2] ||
                 crn_tb.u_model.pend[3]) begin
            if (now() > limit) crn_tb.fail("a rank did not reach its round boundary");
            @(negedge crn_tb.clk);
          end
          crn_tb.u_sched.set_ready(READY_WITHHOLD);
        end
      end
    join

    // The hold edge of the rank that loaded first
    first = 0;
    for (int r = 1; r < RANKS; r++) if (drop_load[r] < drop_load[first]) first = r;
    check_hold_edge(first, drop_load[first], h, drop_load[first] + h + 1);
    for (int r = 0; r < RANKS; r++) if (drop_load[r] + h + 4 > now()) to_cycle(drop_load[r] + h + 4);
    restarted = 0;
    for (int r = 0; r < RANKS; r++) begin
      $display("rank %0d: loaded in cycle %0d, hold to %0d, last slot with a restart in %0d", r,
               drop_load[r], drop_load[r] + h, crn_tb.u_model.last_restart[r]);
      if (crn_tb.u_model.last_restart[r] == drop_load[r] + h + 1) restarted++;
      else if (crn_tb.u_model.last_restart[r] >= 0) begin
        crn_tb.fail($sformatf("rank %0d: slot with a restart in %0d, not at the end of its hold", r,
                              crn_tb.u_model.last_restart[r]));
      end
    end
    if (!per_bank && ((restarted != RANKS) || (crn_tb.u_model.last_restart[first] != drop_load[first] + h + 1))) begin
      crn_tb.fail($sformatf("case not met: %0d of %0d ranks earned a slot at the end of the hold", restarted, RANKS));
    end

    // Forced refreshes under the new TREFI, then every request taken
    cyc(6000);
    drop_watch = 1'b0;
    top_owed = -100;
    top_age = 0;
    for (int r = 0; r < RANKS; r++) begin
      $display("rank %0d: largest balance %0d, largest age %0d", r, crn_tb.u_model.max_owed[r],
               crn_tb.u_model.max_age[r]);
      if (crn_tb.u_model.max_owed[r] > top_owed) top_owed = crn_tb.u_model.max_owed[r];
      if (crn_tb.u_model.max_age[r] > top_age) top_age = crn_tb.u_model.max_age[r];
      check_ledger(r);
    end
    $display("largest balance %0d, largest age %0d; %0d ranks with the slot at the end of the hold; %0d forced REFsb set choices checked",
             top_owed, top_age, restarted, drop_choices);
    if (per_bank && (drop_choices == 0)) crn_tb.fail("case not met: no forced REFsb after the commit");
    crn_tb.u_sched.set_ready(READY_COOP);
    cyc(3000);
    crn_tb.u_tests.finish(6'h0, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // credit_trefi_drop_mode
  // ---------------------------------------------------------------------------
  // Four per-bank ranks at 2x with every window at 2 and TREFI 0xFFFFFF pull
  // in to -16. With every bank pending, sets 1, 0, 3 and 2 are then pulled
  // in one at a time, each just before a slot, by clearing that set's
  // pending banks, so the round ends just before a slot with ages 2, 3, 0
  // and 1. There a commit to all-bank mode at TREFI 0x030400 loads in cycle
  // L1 and starts a hold of H = 386 cycles with TREFI 0xFFFFFF in force.
  // In L1 + 66, inside that hold, a commit returns the ranks to per-bank mode
  // at TREFI 0x0C1000 and loads in L2, so the hold ends in L2 + H, the later
  // end, with 0xFFFFFF, the largest TREFI replaced, in force throughout
  // (section 6.1). In L2 + H + 1 each rank is at or above 0x0C1000 and earns
  // one slot. OWED of rank 0 is compared before and after that cycle; a
  // hold that ended in L1 + H would have earned that slot about 27 cycles
  // earlier. The ages of the per-bank ranks still differ, and each forced
  // REFsb must take the open set of the largest age (section 6.4). The
  // scheduler takes every request at once until the first load and then
  // only urgent requests, each in its 48th cycle. No error is raised and no
  // slot is lost.
  task automatic t_trefi_drop_mode();
    int   order[SETS] = '{1, 0, 3, 2};
    cfg_t c;
    int   limit;
    int   l;
    int   l1;
    int   l2;
    int   h;
    int   kept;
    int   oldest;
    int   youngest;
    bit   all_met;
    cfg = cfg_reset();
    cfg.ref_per_bank = 1;
    cfg.trfc_ab = 2;
    cfg.trfc_sb = 2;
    cfg.trfm_ab = 2;
    cfg.trfm_sb = 2;
    cfg.tvrr = 2;
    cfg.ref_dec = 1023;
    cfg.trefi = 'hFFFFFF;
    crn_tb.watchdog_limit = 180_000;
    crn_tb.u_tests.rate_2x <= 4'hF;
    begin_idle(cfg, 4'hF, READY_HIGH);
    limit = now() + 2000;
    forever begin
      @(negedge crn_tb.clk);
      all_met = !crn_tb.req_valid;
      for (int r = 0; r < RANKS; r++) begin
        if ((crn_tb.u_model.owed[r] != -16) || (crn_tb.u_model.round_done[r] != 4'b0)) all_met = 1'b0;
      end
      if (all_met) break;
      if (now() > limit) crn_tb.fail("ranks never pulled in to -16");
    end
    for (int r = 0; r < RANKS; r++) pend_rank(r, 1'b1);
    c = cfg;
    c.ref_per_bank = 0;
    wr(A_MODE, cfg_word(c, A_MODE));
    c.trefi = least_trefi(c);
    wr(A_TREFI, cfg_word(c, A_TREFI));
    h = hold_cycles(c);

    // One set per slot from balance -12, each 20 to 60 cycles before a slot
    for (int k = 0; k < SETS; k++) begin
      limit = now() + 6 * slot_cycles(cfg, 1'b1);
      forever begin
        @(negedge crn_tb.clk);
        all_met = 1'b1;
        for (int r = 0; r < RANKS; r++) begin
          if ((crn_tb.u_model.owed[r] != -12) ||
              (crn_tb.u_model.acc[r] < cfg.trefi - 60 * 8 * FRAC_ONE) ||
              (crn_tb.u_model.acc[r] >= cfg.trefi - 20 * 8 * FRAC_ONE))
            all_met = 1'b0;
        end
        if (all_met) break;
        if (now() > limit) crn_tb.fail($sformatf("case not met: no cycle for set %0d", order[k]));
      end
      for (int r = 0; r < RANKS; r++) crn_tb.u_sched.pend_extra[r*BANKS+:BANKS] = ~set_mask(order[k]);
      if (k == SETS - 1) wr(A_CTRL, 32'h1);
      limit = now() + 40;
      forever begin
        @(negedge crn_tb.clk);
        all_met = 1'b1;
        for (int r = 0; r < RANKS; r++) begin
          if (!crn_tb.u_model.round_done[r][order[k]] && (k < SETS - 1)) all_met = 1'b0;
          if (crn_tb.u_model.active[r].ref_per_bank != 0 && (k == SETS - 1)) all_met = 1'b0;
        end
        if (all_met) break;
        if (now() > limit) crn_tb.fail($sformatf("set %0d not pulled in on every rank", order[k]));
      end
      for (int r = 0; r < RANKS; r++) pend_rank(r, 1'b1);
    end
    crn_tb.u_sched.set_ready(READY_WITHHOLD);
    l = now();
    for (int r = 0; r < RANKS; r++) begin
      $display("rank %0d all-bank at TREFI 0x%06h from cycle %0d, balance %0d, ages %0d %0d %0d %0d",
               r, c.trefi, crn_tb.u_model.commit_load[r], crn_tb.u_model.owed[r],
               crn_tb.u_model.age[r][0], crn_tb.u_model.age[r][1], crn_tb.u_model.age[r][2],
               crn_tb.u_model.age[r][3]);
      if (crn_tb.u_model.commit_load[r] < l) l = crn_tb.u_model.commit_load[r];
    end

    // Back to per-bank mode inside the hold
    l1 = crn_tb.u_model.commit_load[0];
    c.trefi = 512 * (4 * c.trfc_sb + 1536);
    wr(A_TREFI, cfg_word(c, A_TREFI));
    c.ref_per_bank = 1;
    wr(A_MODE, cfg_word(c, A_MODE));
    drop_choices = 0;
    drop_watch = 1'b1;
    fork
      watch_set_choice();
    join_none
    to_cycle(l + 66);
    wr(A_CTRL, 32'h1);
    kept = 0;
    limit = now() + 400;
    for (int r = 0; r < RANKS; r++) begin
      while (crn_tb.u_model.active[r].ref_per_bank == 0) begin
        if (now() > limit) crn_tb.fail($sformatf("rank %0d did not return to per-bank mode", r));
        @(negedge crn_tb.clk);
      end
      oldest = 0;
      youngest = 1000;
      for (int k = 0; k < SETS; k++) begin
        if (crn_tb.u_model.age[r][k] > oldest) oldest = crn_tb.u_model.age[r][k];
        if (crn_tb.u_model.age[r][k] < youngest) youngest = crn_tb.u_model.age[r][k];
      end
      if (oldest > youngest) kept++;
      $display("rank %0d per-bank from cycle %0d, balance %0d, ages %0d %0d %0d %0d", r,
               crn_tb.u_model.commit_load[r], crn_tb.u_model.owed[r], crn_tb.u_model.age[r][0],
               crn_tb.u_model.age[r][1], crn_tb.u_model.age[r][2], crn_tb.u_model.age[r][3]);
    end
    if (kept == 0) crn_tb.fail("case not met: no rank in per-bank mode with differing ages");
    l2 = crn_tb.u_model.commit_load[0];
    if ((l2 <= l1) || (l2 > l1 + h)) begin
      crn_tb.fail($sformatf("case not met: second load of rank 0 in %0d, outside the hold of its load in %0d", l2, l1));
    end
    check_hold_edge(0, l2, h, l2 + h + 1);
    if (crn_tb.u_model.last_restart[0] != l2 + h + 1) begin
      crn_tb.fail($sformatf("case not met: no slot of rank 0 at the end of the extended hold (%0d, last %0d)",
                            l2 + h + 1, crn_tb.u_model.last_restart[0]));
    end

    // Forced REFsbs by age under the new set
    limit = now() + 40_000;
    while (drop_choices < 8) begin
      if (now() > limit) crn_tb.fail($sformatf("case not met: %0d forced REFsb set choices", drop_choices));
      @(negedge crn_tb.clk);
    end
    drop_watch = 1'b0;
    for (int r = 0; r < RANKS; r++) begin
      $display("rank %0d: largest balance %0d, largest age %0d", r, crn_tb.u_model.max_owed[r],
               crn_tb.u_model.max_age[r]);
      check_ledger(r);
    end
    $display("hold of rank 0 from its first load in %0d extended to %0d; %0d forced REFsb set choices checked",
             l1, l2 + h, drop_choices);
    crn_tb.u_sched.set_ready(READY_COOP);
    cyc(3000);
    crn_tb.u_tests.finish(6'h0, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // Commit hold helpers
  // ---------------------------------------------------------------------------
  // Length of the hold that a load replacing set c starts: its widest window
  // and the urgent budget of section 8.3 (section 6.1)
  function automatic int hold_cycles(input cfg_t c);
    return cfg_longest(c) + 2 * RANKS * URGENT_MAX;
  endfunction

  // Least TREFI of the refresh rule of section 8.3 for the windows and mode
  // of c
  function automatic int least_trefi(input cfg_t c);
    int t;
    t = 512 * (cfg_longest_hold(c) + 384);
    if ((c.ref_per_bank != 0) && (512 * (4 * c.trfc_sb + 1536) > t)) t = 512 * (4 * c.trfc_sb + 1536);
    return t;
  endfunction

  // RANK_STATUS of rank r read with its setup phase in cycle s, and whether
  // the model compared OWED (only at a quiet point)
  task automatic read_owed_at(input int r, input int s, output bit compared);
    logic [31:0] d;
    int          mark;
    to_cycle(s - 1);
    mark = crn_tb.u_model.owed_checks[r];
    rd(A_RANK_STATUS + 12'(r * RANK_STRIDE), d);
    @(negedge crn_tb.clk);
    if (crn_tb.u_apb.setup_cycle != s) begin
      crn_tb.fail($sformatf("RANK_STATUS read set up in cycle %0d, not %0d", crn_tb.u_apb.setup_cycle, s));
    end
    compared = crn_tb.u_model.owed_checks[r] != mark;
  endtask

  // OWED of rank r read before and after cycle e, the first cycle after a
  // hold, in which a rank whose accumulator is at or above the new TREFI
  // earns its slot (section 6.1). A compare at e - k shows that the design
  // has not earned it before e - k - 1, and one at e + k that it has by
  // e + k - 1. The closest compared offsets are returned, -1 where no read
  // fell on a quiet point.
  task automatic hold_edge_reads(input int r, input int e, output int early, output int late);
    int early_at[6] = '{37, 29, 21, 13, 6, 2};
    bit ok;
    early = -1;
    late  = -1;
    for (int i = 0; i < 6; i++) begin
      if (now() < e - early_at[i] - 1) begin
        read_owed_at(r, e - early_at[i], ok);
        if (ok) early = early_at[i];
      end
    end
    for (int k = 4; (k <= 68) && (late < 0); k += 8) begin
      if (now() < e + k - 1) begin
        read_owed_at(r, e + k, ok);
        if (ok) late = k;
      end
    end
  endtask

  // Both sides of the hold end compared, each within a few cycles
  task automatic check_hold_edge(input int r, input int l, input int h, input int e);
    int early;
    int late;
    hold_edge_reads(r, e, early, late);
    $display("rank %0d: load in %0d, hold of %0d cycles to %0d, OWED compared at %0d and %0d", r, l, h,
             l + h, (early < 0) ? -1 : e - early, (late < 0) ? -1 : e + late);
    if ((early < 0) || (early > 13) || (late < 0) || (late > 20)) begin
      crn_tb.fail($sformatf("case not met: no quiet OWED read of rank %0d close to cycle %0d (offsets %0d, %0d)",
                            r, e, early, late));
    end
  endtask

  // No slot lost at the bounds of the balance, and the balance equals slots
  // earned and started with less slots issued
  task automatic check_ledger(input int r);
    if (crn_tb.u_model.sat_lost[r] != 0) begin
      crn_tb.fail($sformatf("rank %0d: %0d slots lost at the bounds of the balance", r,
                            crn_tb.u_model.sat_lost[r]));
    end
    if (crn_tb.u_model.earned[r] + crn_tb.u_model.start_credit[r] !=
        crn_tb.u_model.issued[r] + crn_tb.u_model.owed[r]) begin
      crn_tb.fail($sformatf("rank %0d: earned %0d + start %0d differs from issued %0d + owed %0d", r,
                            crn_tb.u_model.earned[r], crn_tb.u_model.start_credit[r],
                            crn_tb.u_model.issued[r], crn_tb.u_model.owed[r]));
    end
  endtask

  // A commit with req_ready high from the CTRL write until every enabled
  // rank has loaded, then withheld again; returns the load cycle of rank r
  task automatic commit_accept_all(input int r, input logic [3:0] ranks, input int timeout,
                                   output int l);
    int  w;
    int  limit;
    bit  left;
    crn_tb.u_sched.set_ready(READY_HIGH);
    wr(A_CTRL, 32'h1);
    w = now();
    limit = now() + timeout;
    forever begin
      @(negedge crn_tb.clk);
      left = 1'b0;
      for (int q = 0; q < RANKS; q++) if (ranks[q] && crn_tb.u_model.pend[q]) left = 1'b1;
      if (!left) break;
      if (now() > limit) crn_tb.fail($sformatf("commit written in %0d not loaded in %0d cycles", w, timeout));
    end
    crn_tb.u_sched.set_ready(READY_WITHHOLD);
    l = crn_tb.u_model.commit_load[r];
    if (l < w - 2) crn_tb.fail($sformatf("rank %0d shows no load after the commit of cycle %0d", r, w));
  endtask

  // Next refresh handshake of rank r
  task automatic wait_ref_hs(input int r, input int timeout, output int h);
    int limit;
    limit = now() + timeout;
    forever begin
      @(negedge crn_tb.clk);
      if (crn_tb.req_valid && crn_tb.req_ready && (int'(crn_tb.req_rank) == r) &&
          cmd_is_ref(int'(crn_tb.req_cmd)))
        break;
      if (now() > limit) crn_tb.fail($sformatf("no refresh of rank %0d in %0d cycles", r, timeout));
    end
    h = now();
  endtask

  // ---------------------------------------------------------------------------
  // rep_trefi_round_trip
  // ---------------------------------------------------------------------------
  // Rank 0 alone at 2x in all-bank mode with every bank pending, no ACT and
  // CREDIT at its reset values. The scheduler never takes a non-urgent
  // request, takes each urgent one in its 48th cycle, and takes every request
  // from a CTRL.COMMIT write until the load. Set R has TREFI 0xFFFFFF and
  // TRFC_AB 1,023, set D the same with TRFC_AB 2 and the least TREFI of the
  // refresh rule of section 8.3 (784.0). The rank runs R from its start. In
  // each round trip a REFab is handshaken under R, D is written (TRFC, then
  // TREFI) and committed so that it loads inside that REFab's window, and
  // 100 cycles after the load R is written back (TREFI, then TRFC) and
  // committed. In the first trip the REFab is the due one that the commit
  // write lets through, with the balance at 8 and the accumulator 56 cycles
  // short of its slot, so D loads with the accumulator above 83 * 784.0. In
  // later trips it is a forced REFab, and D is written right after its
  // handshake. The hold of each load of D keeps TREFI 0xFFFFFF in force
  // until it ends, after R is back (section 6.1), so no slot is earned early.
  // OWED is compared with the model every 20 cycles from 10 cycles after
  // each load of D until R is written, and on both sides of each hold's end.
  // Balance and ages stay within their limits (the model's limit check), no
  // slot is lost and no error is raised.
  localparam int TRIP_COUNT = 3;
  localparam int TRIP_LEAD = 56;
  localparam int TRIP_RETURN = 100;

  task automatic t_trefi_round_trip();
    cfg_t  rs;
    cfg_t  ds;
    cfg_t  c;
    cfg_t  sh;
    int    w;
    int    least;
    int    wr_at_cycle;
    int    h;
    int    l;
    int    lr;
    int    e;
    int    limit;
    int    compared;
    bit    ok;
    string loads;

    // Sets R and D, D at the least TREFI of the rule and one step below it
    rs = cfg_reset();
    rs.trefi = 'hFFFFFF;
    rs.trfc_ab = 1023;
    rs.trfc_sb = 2;
    rs.trfm_ab = 2;
    rs.trfm_sb = 2;
    rs.tvrr = 8;
    ds = rs;
    ds.trfc_ab = 2;
    w = ds.trfc_ab;
    if (ds.trfm_ab > w) w = ds.trfm_ab;
    if (ds.trfm_sb > w) w = ds.trfm_sb;
    if (ds.tvrr > w) w = ds.tvrr;
    least = 512 * (w + 384);
    ds.trefi = least;
    c = ds;
    c.trefi = least - 1;
    if (!cfg_legal(rs, 1'b0) || !cfg_legal(ds, 1'b0)) crn_tb.fail("set R or D breaks the refresh rule");
    if (cfg_legal(c, 1'b0)) crn_tb.fail($sformatf("TREFI 0x%06h, below the rule's least value, is legal", c.trefi));
    $display("set R: TREFI 0x%06h, TRFC_AB %0d; set D: TREFI 0x%06h (W %0d), TRFC_AB %0d", rs.trefi,
             rs.trfc_ab, ds.trefi, w, ds.trfc_ab);

    crn_tb.watchdog_limit = 300_000;
    crn_tb.u_tests.rate_2x <= 4'h1;
    pend_rank(0, 1'b1);
    begin_idle(rs, 4'b0001, READY_WITHHOLD);
    sh = rs;
    loads = "";

    for (int trip = 0; trip < TRIP_COUNT; trip++) begin
      // The REFab under R, and D written and committed
      if (trip == 0) begin
        limit = now() + 2 * slot_cycles(rs, 1'b1);
        forever begin
          @(negedge crn_tb.clk);
          if ((crn_tb.u_model.owed[0] == 8) && !crn_tb.u_model.start_pend[0] &&
              (crn_tb.u_model.acc[0] >= rs.trefi - TRIP_LEAD * 8 * FRAC_ONE) && crn_tb.req_valid &&
              (crn_tb.req_rank == 0) && (int'(crn_tb.req_cmd) == C_REFAB) && !crn_tb.req_urgent)
            break;
          if (now() > limit) crn_tb.fail("case not met: no due REFab waiting at balance 8 near the slot");
        end
      end else begin
        wait_ref_hs(0, 9 * slot_cycles(rs, 1'b1), h);
        if (!crn_tb.req_urgent || (int'(crn_tb.req_cmd) != C_REFAB) || crn_tb.u_model.start_pend[0] ||
            (crn_tb.u_model.active[0].trefi != rs.trefi) || (crn_tb.u_model.active[0].trfc_ab != rs.trfc_ab)) begin
          crn_tb.fail($sformatf("case not met: the refresh of cycle %0d is no forced REFab under set R", h));
        end
      end
      wr_at_cycle = now();
      storm_put(sh, ds, A_TRFC);
      storm_put(sh, ds, A_TREFI);
      commit_accept_all(0, 4'b0001, 200, l);
      if (trip == 0) begin
        h = crn_tb.u_chk.last_ref_hs[0];
        if (h < wr_at_cycle) crn_tb.fail("case not met: no REFab taken at the commit of set D");
        if (crn_tb.u_model.acc[0] < rs.trefi - TRIP_LEAD * 8 * FRAC_ONE) begin
          crn_tb.fail("case not met: a slot was earned before the load of set D");
        end
      end
      if ((l <= h) || (l > h + rs.trfc_ab - 1)) begin
        crn_tb.fail($sformatf("case not met: set D loaded in %0d, outside the window of the REFab of %0d", l, h));
      end
      $display("trip %0d: REFab under R in cycle %0d, set D written from %0d, loaded in %0d, accumulator 0x%06h, balance %0d",
               trip, h, wr_at_cycle, l, crn_tb.u_model.acc[0], crn_tb.u_model.owed[0]);

      // OWED compared inside the hold, then set R back with every request taken
      compared = 0;
      for (int k = 10; k < TRIP_RETURN; k += 20) begin
        read_owed_at(0, l + k, ok);
        compared += int'(ok);
      end
      if (compared < 3) begin
        crn_tb.fail($sformatf("case not met: %0d quiet OWED reads after the load of D in %0d", compared, l));
      end
      to_cycle(l + TRIP_RETURN);
      storm_put(sh, rs, A_TREFI);
      storm_put(sh, rs, A_TRFC);
      commit_accept_all(0, 4'b0001, 200, lr);
      if (crn_tb.u_chk.last_ref_hs[0] != h) begin
        crn_tb.fail($sformatf("case not met: a REFab of cycle %0d came before the load of set R in %0d",
                              crn_tb.u_chk.last_ref_hs[0], lr));
      end
      loads = {loads, $sformatf(" D %0d R %0d", l, lr)};

      // The hold ends at the later of L + H of each load
      e = l + hold_cycles(rs);
      if (lr + hold_cycles(ds) > e) e = lr + hold_cycles(ds);
      check_hold_edge(0, l, e - l, e + 1);
      $display("trip %0d: set R loaded in %0d, balance %0d", trip, lr, crn_tb.u_model.owed[0]);
    end

    crn_tb.u_tests.check_credit(0);
    $display("%0d round trips, loads:%s", TRIP_COUNT, loads);
    $display("largest balance %0d, largest age %0d, %0d slots with a restart, %0d slots lost",
             crn_tb.u_model.max_owed[0], crn_tb.u_model.max_age[0], crn_tb.u_model.restarts[0],
             crn_tb.u_model.sat_lost[0]);
    if (crn_tb.u_model.max_owed[0] > 4 * rs.postpone_max + int'(crn_tb.u_model.restarts[0] != 0)) begin
      crn_tb.fail($sformatf("balance %0d above 4 * POSTPONE_MAX", crn_tb.u_model.max_owed[0]));
    end
    if (crn_tb.u_model.max_age[0] > 4 * (rs.postpone_max + 1) + int'(crn_tb.u_model.restarts[0] != 0)) begin
      crn_tb.fail($sformatf("age %0d above 4 * (POSTPONE_MAX + 1)", crn_tb.u_model.max_age[0]));
    end
    check_ledger(0);
    crn_tb.u_tests.finish(6'h0, 4'b0001);
  endtask

  // ---------------------------------------------------------------------------
  // rep_trefi_round_trip_pb
  // ---------------------------------------------------------------------------
  // Rank 0 alone at 2x with every bank pending and no ACT, under a scheduler
  // that withholds every non-urgent request and takes each urgent one in its
  // 48th cycle. Set R has TREFI 0xFFFFFF and a refresh window of 1,023
  // cycles (TRFC_AB, and TRFC_SB in per-bank mode), set D the same windows at
  // 2 and the least TREFI of the refresh rule (section 8.3). In each round
  // trip the scheduler takes the refresh waiting under R once the
  // accumulator has passed 70 % of TREFI (in per-bank mode the REFsbs up to
  // the one that ends a round), and the test writes D, windows first, and
  // commits while that refresh's window is open. The hold keeps TREFI
  // 0xFFFFFF in force through L + H, H = 1,023 + 384, and in L + H + 1 the
  // rank earns one slot and its accumulator restarts (section 6.1). OWED is
  // compared just before and just after that cycle. Set R is written back
  // during the hold, TREFI first, and committed just after the next refresh
  // under D, with every request taken until the load. The balance and ages stay within their limits
  // (the model's limit check), no slot is lost, and no error is raised.
  task automatic t_round_trip(input bit per_bank);
    cfg_t rs;
    cfg_t ds;
    int   need;
    int   h;
    int   l;
    int   e;
    int   limit;
    int   set;
    logic [3:0] done;
    need = per_bank ? 6 : 8;
    rs = cfg_reset();
    rs.ref_per_bank = int'(per_bank);
    rs.trefi = 'hFFFFFF;
    rs.trfc_ab = 1023;
    rs.trfc_sb = per_bank ? 1023 : 2;
    rs.trfm_ab = 2;
    rs.trfm_sb = 2;
    rs.tvrr = 8;
    ds = rs;
    ds.trfc_ab = 2;
    ds.trfc_sb = 2;
    ds.trefi = least_trefi(ds);
    // The largest REFsb window that the per-bank rule allows at that TREFI
    if (per_bank) ds.trfc_sb = (ds.trefi / 512 - 1536) / 4;
    if (!cfg_legal(rs, 1'b0) || !cfg_legal(ds, 1'b0)) crn_tb.fail("set R or D breaks the refresh rule");
    $display("set R: TREFI 0x%06h, widest window %0d; set D: TREFI 0x%06h, widest window %0d", rs.trefi,
             cfg_longest(rs), ds.trefi, cfg_longest(ds));
    crn_tb.watchdog_limit = per_bank ? 600_000 : 200_000;
    crn_tb.u_tests.rate_2x <= 4'h1;
    pend_rank(0, 1'b1);
    begin_idle(rs, 4'b0001, READY_WITHHOLD);

    for (int trip = 0; trip < need; trip++) begin
      // A refresh under R late in the interval, the window still open
      limit = now() + 6 * slot_cycles(rs, 1'b1);
      forever begin
        @(negedge crn_tb.clk);
        if ((crn_tb.u_model.active[0].trefi == rs.trefi) && !crn_tb.u_model.start_pend[0] &&
            (crn_tb.u_model.acc[0] >= rs.trefi / 10 * 7) && crn_tb.req_valid &&
            (crn_tb.req_rank == 0) && !crn_tb.req_ready && (crn_tb.u_model.last_hs[0] < now() - 4) &&
            (!per_bank || (crn_tb.u_model.owed[0] - (SETS - $countones(crn_tb.u_model.round_done[0])) ==
                           crn_tb.u_model.due_level(0) - 1)))
          break;
        if (now() > limit) crn_tb.fail($sformatf("case not met: no refresh waiting under set R, trip %0d", trip));
      end
      crn_tb.u_sched.set_ready(READY_HIGH);
      forever begin
        wait_ref_hs(0, 2000, h);
        if (!per_bank) break;
        set = 0;
        for (int k = 0; k < SETS; k++) if (crn_tb.req_banks[k]) set = k;
        done = crn_tb.u_model.round_done[0] | (4'b1 << set);
        if (done == 4'hF) break;
      end
      crn_tb.u_sched.set_ready(READY_WITHHOLD);
      wr(A_TRFC, cfg_word(ds, A_TRFC));
      wr(A_TREFI, cfg_word(ds, A_TREFI));
      commit_accept_all(0, 4'b0001, 200, l);
      if (l > h + (per_bank ? rs.trfc_sb : rs.trfc_ab)) begin
        crn_tb.fail($sformatf("case not met: set D loaded in %0d, after the window of the refresh of %0d", l, h));
      end
      e = l + hold_cycles(rs) + 1;
      $display("trip %0d: %s under R in cycle %0d, set D loaded in %0d with the accumulator at 0x%06h",
               trip, per_bank ? "REFsb ending a round" : "REFab", h, l, crn_tb.u_model.acc[0]);

      // Set R into the shadow set during the hold, TREFI first
      wr(A_TREFI, cfg_word(rs, A_TREFI));
      wr(A_TRFC, cfg_word(rs, A_TRFC));
      check_hold_edge(0, l, hold_cycles(rs), e);
      if (crn_tb.u_model.last_restart[0] != e) begin
        crn_tb.fail($sformatf("case not met: no slot with a restart in cycle %0d (last %0d)", e,
                              crn_tb.u_model.last_restart[0]));
      end

      // The next refresh under D, then set R with every request taken
      wait_ref_hs(0, 20 * slot_cycles(ds, 1'b1), h);
      commit_accept_all(0, 4'b0001, 40 * slot_cycles(ds, 1'b1), l);
      $display("trip %0d: refresh under D in cycle %0d, set R loaded in %0d, balance %0d", trip, h, l,
               crn_tb.u_model.owed[0]);
      if (!per_bank && (crn_tb.u_chk.last_ref_hs[0] != h)) begin
        crn_tb.fail($sformatf("case not met: a REFab of cycle %0d came before the load of set R",
                              crn_tb.u_chk.last_ref_hs[0]));
      end
      crn_tb.u_tests.check_credit(0);
    end
    $display("%0d round trips: largest balance %0d, largest age %0d, %0d slots with a restart",
             need, crn_tb.u_model.max_owed[0], crn_tb.u_model.max_age[0], crn_tb.u_model.restarts[0]);
    if (crn_tb.u_model.max_owed[0] > 4 * rs.postpone_max + 4) crn_tb.fail("balance above 4 * POSTPONE_MAX + 4");
    if (crn_tb.u_model.restarts[0] != need) begin
      crn_tb.fail($sformatf("%0d slots with a restart in %0d round trips", crn_tb.u_model.restarts[0], need));
    end
    check_ledger(0);
    crn_tb.u_tests.finish(6'h0, 4'b0001);
  endtask

  // ---------------------------------------------------------------------------
  // credit_commit_storm
  // ---------------------------------------------------------------------------
  // Four ranks under light random traffic, a scheduler that withholds every
  // non-urgent request and takes each urgent one late (in its 48th cycle, or
  // in a random one up to it), and random rates, pending masks and
  // self-refresh spells. For about 300,000 cycles random legal sets, each in
  // all-bank or per-bank mode with short or long windows and TREFI from the
  // least that the refresh rule allows to 0xFFFFFF, are written in the order
  // of section 8.3 and committed at adversarial moments: just after a
  // refresh handshake, inside a window of 200 cycles or more, after any
  // handshake, or at a random cycle. Loads are taken either with every
  // request accepted from the commit write on or under withholding. CREDIT
  // keeps its reset value. The model checks the port, the registers and
  // every quiet OWED read in every cycle. The test fails if a balance passes
  // 4 * POSTPONE_MAX + 8 or an age 4 * (POSTPONE_MAX + 1) + 8, or if a
  // balance or age passes its hard limit other than after the slot that the
  // end of a hold can add (section 6.2).
  localparam int STORM_CYCLES = 300_000;
  int storm_over       [RANKS];
  int storm_unexplained[RANKS];
  int storm_pb_loads;
  int storm_ab_loads;
  bit storm_on;

  function automatic int srnd(input int n);
    return crn_tb.u_tests.rnd(n);
  endfunction

  function automatic int storm_window();
    if (srnd(2) == 0) return 2 + srnd(40);
    return 200 + srnd(824);
  endfunction

  function automatic cfg_t storm_set();
    cfg_t c;
    int   least;
    c = cfg_reset();
    c.ref_per_bank = srnd(2);
    c.rfm_all_bank = (c.ref_per_bank == 0) ? srnd(2) : 0;
    c.trfc_ab = storm_window();
    c.trfc_sb = storm_window();
    c.trfm_ab = storm_window();
    c.trfm_sb = storm_window();
    c.tvrr = storm_window();
    least = least_trefi(c);
    case (srnd(3))
      0:       c.trefi = least;
      1:       c.trefi = 'hFFFFFF;
      default: c.trefi = least + srnd('hFFFFFF - least + 1);
    endcase
    return c;
  endfunction

  // One shadow register of set n, and the shadow set after it meets the rule
  task automatic storm_put(inout cfg_t cur, input cfg_t n, input logic [11:0] addr);
    cur = cfg_apply(cur, addr, cfg_word(n, addr));
    if (!cfg_legal(cur, 1'b0)) crn_tb.fail($sformatf("testbench: the write of 0x%03h breaks the rule", addr));
    wr(addr, cfg_word(n, addr));
  endtask

  // Per-bank mode left first, TREFI ahead of the windows when it rises and
  // after them when it falls, per-bank mode set last (section 8.3)
  task automatic storm_write(inout cfg_t cur, input cfg_t n);
    if ((cur.ref_per_bank != 0) && (n.ref_per_bank == 0)) storm_put(cur, n, A_MODE);
    if (n.trefi > cur.trefi) storm_put(cur, n, A_TREFI);
    storm_put(cur, n, A_TRFC);
    storm_put(cur, n, A_TRFM);
    storm_put(cur, n, A_TVRR);
    if (n.trefi != cur.trefi) storm_put(cur, n, A_TREFI);
    if (cfg_word(cur, A_MODE) != cfg_word(n, A_MODE)) storm_put(cur, n, A_MODE);
  endtask

  task automatic storm_reads(input int n);
    logic [31:0] d;
    int          stop_at;
    stop_at = now() + n;
    while (now() < stop_at) begin
      rd(A_RANK_STATUS + 12'(srnd(RANKS) * RANK_STRIDE), d);
      cyc(srnd(8));
    end
  endtask

  // Kind 0: a refresh, 1: a command with a window of 200 cycles or more,
  // 2: any handshake
  task automatic storm_wait_hs(input int kind, input int timeout, output int w);
    int limit;
    int r;
    int cmd;
    w = -1;
    limit = now() + timeout;
    while ((w < 0) && (now() <= limit)) begin
      @(negedge crn_tb.clk);
      if (crn_tb.req_valid && crn_tb.req_ready) begin
        r = int'(crn_tb.req_rank);
        cmd = int'(crn_tb.req_cmd);
        case (kind)
          0:       if (cmd_is_ref(cmd)) w = cmd_window(crn_tb.u_model.active[r], cmd);
          1:       if (cmd_window(crn_tb.u_model.active[r], cmd) >= 200) w = cmd_window(crn_tb.u_model.active[r], cmd);
          default: w = cmd_window(crn_tb.u_model.active[r], cmd);
        endcase
      end
    end
  endtask

  // Rates, pending masks, urgent timing and self-refresh spells
  task automatic storm_env();
    int next_rate;
    int next_pend;
    int next_urgent;
    int next_sr;
    int sr_until[RANKS];
    int r;
    logic [3:0] sets;
    next_rate   = now() + srnd(20_000);
    next_pend   = now() + srnd(10_000);
    next_urgent = now() + srnd(30_000);
    next_sr     = now() + 10_000 + srnd(30_000);
    for (int q = 0; q < RANKS; q++) sr_until[q] = 0;
    while (storm_on) begin
      @(negedge crn_tb.clk);
      if (now() >= next_rate) begin
        r = srnd(RANKS);
        crn_tb.u_tests.rate_2x[r] <= (srnd(4) != 0);
        next_rate = now() + 2000 + srnd(30_000);
      end
      if (now() >= next_pend) begin
        r = srnd(RANKS);
        case (srnd(10))
          0, 1, 2, 3, 4: crn_tb.u_sched.pend_extra[r*BANKS+:BANKS] = '1;
          5, 6:          crn_tb.u_sched.pend_extra[r*BANKS+:BANKS] = '0;
          default: begin
            sets = 4'(srnd(16));
            crn_tb.u_sched.pend_extra[r*BANKS+:BANKS] = '0;
            for (int s = 0; s < SETS; s++) if (sets[s]) crn_tb.u_sched.pend_extra[r*BANKS+:BANKS] |= set_mask(s);
          end
        endcase
        next_pend = now() + 1000 + srnd(15_000);
      end
      if (now() >= next_urgent) begin
        crn_tb.u_sched.urgent_mode <= (srnd(3) == 0) ? URGENT_RANDOM : URGENT_EXACT;
        next_urgent = now() + 5000 + srnd(40_000);
      end
      if (now() >= next_sr) begin
        r = srnd(RANKS);
        if (!crn_tb.u_tests.sr_req[r]) begin
          crn_tb.u_tests.sr_req[r] <= 1'b1;
          sr_until[r] = now() + 2000 + srnd(12_000);
        end
        next_sr = now() + 10_000 + srnd(40_000);
      end
      for (int q = 0; q < RANKS; q++) begin
        if (crn_tb.u_tests.sr_req[q] && (now() >= sr_until[q])) crn_tb.u_tests.sr_req[q] <= 1'b0;
      end
    end
  endtask

  // Cycles above a hard limit, and those not after the slot of a hold's end
  task automatic storm_watch();
    bit over;
    while (storm_on) begin
      @(negedge crn_tb.clk);
      for (int r = 0; r < RANKS; r++) begin
        over = crn_tb.u_model.credit_state(crn_tb.u_model.state[r]) &&
            ((crn_tb.u_model.owed[r] > 4 * crn_tb.u_model.active[r].postpone_max) ||
             (crn_tb.u_model.max_age_of(r) > 4 * (crn_tb.u_model.active[r].postpone_max + 1)));
        if (over) begin
          storm_over[r]++;
          if (!crn_tb.u_model.hold_slack[r]) begin
            if (storm_unexplained[r] == 0) begin
              $display("rank %0d above its limit without a hold's slot in cycle %0d: balance %0d, ages %0d %0d %0d %0d",
                       r, now(), crn_tb.u_model.owed[r], crn_tb.u_model.age[r][0], crn_tb.u_model.age[r][1],
                       crn_tb.u_model.age[r][2], crn_tb.u_model.age[r][3]);
            end
            storm_unexplained[r]++;
          end
        end
      end
    end
  endtask

  task automatic t_commit_storm();
    cfg_t        cur;
    cfg_t        n;
    int          end_at;
    int          w;
    int          l;
    int          limit;
    int          commits;
    int          kinds[5];
    int          loads_before;
    int          checks_before;
    int          checks;
    bit          left;
    logic [31:0] d;
    crn_tb.watchdog_limit = STORM_CYCLES + 400_000;
    crn_tb.u_tests_trk.hot_auto = 1'b0;
    crn_tb.u_tests.rate_2x <= 4'hF;
    crn_tb.u_tests.sched_setup(TRAFFIC_RANDOM, 4'hF, 60, READY_WITHHOLD);
    crn_tb.u_sched.urgent_mode <= URGENT_EXACT;
    crn_tb.u_tests.start(cfg_reset(), 4'b0000);
    for (int r = 0; r < RANKS; r++) begin
      storm_over[r] = 0;
      storm_unexplained[r] = 0;
      pend_rank(r, 1'b1);
    end
    cur = cfg_reset();
    n = storm_set();
    storm_write(cur, n);
    wr(A_RANK_EN, 32'hF);
    crn_tb.u_tests.wait_active(4'hF, 3000);
    crn_tb.u_model.limit_check = 1'b0;
    storm_on = 1'b1;
    storm_pb_loads = 0;
    storm_ab_loads = 0;
    commits = 0;
    for (int k = 0; k < 5; k++) kinds[k] = 0;
    loads_before = 0;
    for (int r = 0; r < RANKS; r++) loads_before += crn_tb.u_model.holds[r];
    checks_before = 0;
    for (int r = 0; r < RANKS; r++) checks_before += crn_tb.u_model.owed_checks[r];
    fork
      storm_env();
      storm_watch();
    join_none
    end_at = now() + STORM_CYCLES;
    while (now() < end_at) begin
      n = storm_set();
      storm_write(cur, n);

      // The moment of the commit
      case (srnd(5))
        0: begin
          storm_wait_hs(0, 5000, w);
          kinds[0]++;
        end
        1: begin
          storm_wait_hs(1, 5000, w);
          if (w > 0) cyc(srnd(w));
          kinds[1]++;
        end
        2: begin
          storm_wait_hs(2, 5000, w);
          kinds[2]++;
        end
        3: begin
          storm_wait_hs(0, 5000, w);
          if (w > 0) cyc(srnd(w));
          kinds[3]++;
        end
        default: begin
          storm_reads(srnd(2000));
          kinds[4]++;
        end
      endcase

      // Every request taken until the loads, or first withheld for a while.
      // The scheduler closes the target banks first, because ACTs run.
      if (srnd(2) == 0) crn_tb.u_sched.set_ready(READY_COOP);
      wr(A_CTRL, 32'h1);
      $display("cycle %0d: commit of %s TREFI 0x%06h, widest window %0d", now(),
               (n.ref_per_bank != 0) ? "per-bank" : "all-bank", n.trefi, cfg_longest(n));
      limit = now() + 150_000;
      forever begin
        @(negedge crn_tb.clk);
        left = 1'b0;
        for (int r = 0; r < RANKS; r++) if (crn_tb.u_model.pend[r]) left = 1'b1;
        if (!left) break;
        if (now() > limit) crn_tb.fail("a commit not loaded in 150,000 cycles");
        if (now() == limit - 147_000) crn_tb.u_sched.set_ready(READY_COOP);
      end
      crn_tb.u_sched.set_ready(READY_WITHHOLD);
      commits++;
      if (n.ref_per_bank != 0) storm_pb_loads++;
      else storm_ab_loads++;
      storm_reads(srnd(1000));
    end

    // Self-refresh ended and the ranks ACTIVE before the final compares
    storm_on = 1'b0;
    cyc(2);
    crn_tb.u_tests.sr_req <= 4'h0;
    limit = now() + 20_000;
    for (int r = 0; r < RANKS; r++) begin
      while (crn_tb.u_model.state[r] != S_ACTIVE) begin
        if (now() > limit) crn_tb.fail($sformatf("rank %0d not ACTIVE after the storm", r));
        @(negedge crn_tb.clk);
      end
    end
    checks = -checks_before;
    for (int r = 0; r < RANKS; r++) checks += crn_tb.u_model.owed_checks[r];
    $display("%0d commits (%0d per-bank, %0d all-bank), moments %0d %0d %0d %0d %0d, %0d holds started, %0d OWED compares",
             commits, storm_pb_loads, storm_ab_loads, kinds[0], kinds[1], kinds[2], kinds[3], kinds[4],
             crn_tb.u_model.holds[0] + crn_tb.u_model.holds[1] + crn_tb.u_model.holds[2] +
             crn_tb.u_model.holds[3] - loads_before, checks);
    for (int r = 0; r < RANKS; r++) begin
      $display("rank %0d: largest balance %0d, largest age %0d, slots with a restart %0d, cycles above a limit %0d (%0d not after a hold's slot), SR entries %0d",
               r, crn_tb.u_model.max_owed[r], crn_tb.u_model.max_age[r], crn_tb.u_model.restarts[r],
               storm_over[r], storm_unexplained[r], crn_tb.u_model.sr_entries[r]);
    end
    $display("LATE_REFRESH %0sraised", crn_tb.u_model.err[E_LATE_REFRESH] ? "" : "not ");
    for (int r = 0; r < RANKS; r++) begin
      if (crn_tb.u_model.max_owed[r] > 4 * cfg_reset().postpone_max + 8) begin
        crn_tb.fail($sformatf("rank %0d balance reached %0d", r, crn_tb.u_model.max_owed[r]));
      end
      if (crn_tb.u_model.max_age[r] > 4 * (cfg_reset().postpone_max + 1) + 8) begin
        crn_tb.fail($sformatf("rank %0d age reached %0d", r, crn_tb.u_model.max_age[r]));
      end
      if (storm_unexplained[r] != 0) begin
        crn_tb.fail($sformatf("rank %0d above its hard limit in %0d cycles not after the slot of a hold's end",
                              r, storm_unexplained[r]));
      end
      check_ledger(r);
    end
    if ((storm_pb_loads == 0) || (storm_ab_loads == 0) || (commits < 20)) begin
      crn_tb.fail("case not met: too few commits or not both modes");
    end
    crn_tb.u_sched.set_ready(READY_COOP);
    cyc(2000);
    crn_tb.u_tests.finish({1'b0, crn_tb.u_model.err[E_LATE_REFRESH], 4'b0}, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  function automatic bit has_test(input string name);
    return (name == "rep_settle_load_sr") || (name == "rep_settle_load_pb") ||
        (name == "rep_settle_load_disable") || (name == "rep_commit_force_level") ||
        (name == "rep_commit_pullin_class") || (name == "rep_pullin_zero") ||
        (name == "rep_credit_rule") || (name == "rep_req_reset_gate") ||
        (name == "rep_commit_trefi_low") || (name == "rep_commit_mode_forced") ||
        (name == "rep_commit_pullin_low") || (name == "rep_age_floor_hold") ||
        (name == "rep_age_floor_gap") || (name == "credit_trefi_drop") ||
        (name == "credit_trefi_drop_pb") || (name == "credit_trefi_drop_mode") ||
        (name == "rep_trefi_round_trip") || (name == "rep_trefi_round_trip_pb") ||
        (name == "credit_commit_storm");
  endfunction

  task automatic run_test(input string name);
    case (name)
      "rep_settle_load_sr":      t_settle(1'b0, 1'b0);
      "rep_settle_load_pb":      t_settle(1'b1, 1'b0);
      "rep_settle_load_disable": t_settle(1'b0, 1'b1);
      "rep_commit_force_level":  t_commit_force_level();
      "rep_commit_pullin_class": t_commit_pullin_class();
      "rep_pullin_zero":         t_pullin_zero();
      "rep_credit_rule":         t_credit_rule();
      "rep_req_reset_gate":      t_req_reset_gate();
      "rep_commit_trefi_low":    t_commit_trefi_low();
      "rep_commit_mode_forced":  t_commit_mode_forced();
      "rep_commit_pullin_low":   t_commit_pullin_low();
      "rep_age_floor_hold":      t_age_floor_hold();
      "rep_age_floor_gap":       t_age_floor_gap();
      "credit_trefi_drop":       t_trefi_drop(1'b0);
      "credit_trefi_drop_pb":    t_trefi_drop(1'b1);
      "credit_trefi_drop_mode":  t_trefi_drop_mode();
      "rep_trefi_round_trip":    t_trefi_round_trip();
      "rep_trefi_round_trip_pb": t_round_trip(1'b1);
      "credit_commit_storm":     t_commit_storm();
      default:                   crn_tb.fail($sformatf("unknown test %s", name));
    endcase
  endtask

endmodule
