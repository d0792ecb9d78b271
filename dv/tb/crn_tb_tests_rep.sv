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
  // ranks, first to 832.0 and later to 1,200.0. Each rank earns one slot per
  // cycle until its accumulator is below the new TREFI (section 6.1), which
  // the model follows and the balance reads compare.
  task automatic t_commit_trefi_low();
    int   limit;
    int   trefi_new[2] = '{'h034000, 'h04B000};
    cfg_t c;
    cfg = fast_cfg(1'b0);
    cfg.trefi = 'h0EA000;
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
      cyc(1500);
      crn_tb.u_tests.check_credit(0);
      crn_tb.u_tests.check_credit(1);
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
  // of section 8.3 accepts (0x030400 all-bank, 0x0C1000 per-bank), and every
  // rank earns one slot per cycle until its accumulator is below the new
  // TREFI (section 6.1): 85 slots all-bank, 21 per-bank. The balance and ages
  // pass their limits, LATE_REFRESH is raised, and the forced refreshes bring
  // every rank back. The model keeps ages and balance unbounded, as the
  // specification does. Per-bank, the commit waits for the round boundary,
  // which the test places just before the slot by letting the scheduler take
  // the due REFsb of each rank's last open set, and every forced REFsb must
  // take an open set of the largest age (section 6.4).
  int drop_load     [RANKS];
  int drop_catch_up [RANKS];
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

  // Load cycle and catch-up slots of each rank, read from the model
  task automatic watch_catch_up(input int timeout);
    int   mark [RANKS];
    bit   waiting [RANKS];
    int   left;
    int   limit;
    for (int r = 0; r < RANKS; r++) begin
      drop_load[r]     = -1;
      drop_catch_up[r] = -1;
      waiting[r]       = 1'b1;
    end
    left  = RANKS;
    limit = now() + timeout;
    while (left > 0) begin
      @(negedge crn_tb.clk);
      for (int r = 0; r < RANKS; r++) begin
        if (waiting[r] && (drop_load[r] < 0) && !crn_tb.u_model.pend[r] &&
            (crn_tb.u_model.commit_load[r] >= now() - 1)) begin
          drop_load[r] = crn_tb.u_model.commit_load[r];
          mark[r]      = crn_tb.u_model.earned[r];
        end
        if (waiting[r] && (drop_load[r] >= 0) &&
            (crn_tb.u_model.acc[r] < crn_tb.u_model.active[r].trefi)) begin
          drop_catch_up[r] = crn_tb.u_model.earned[r] - mark[r];
          waiting[r]       = 1'b0;
          left--;
        end
      end
      if (now() > limit) crn_tb.fail("a rank did not load the commit or catch up");
    end
  endtask

  task automatic t_trefi_drop(input bit per_bank);
    cfg_t c;
    int   limit;
    int   least;
    int   back;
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
    least = 512 * (cfg_longest_hold(cfg) + 384);
    if (per_bank && (512 * (4 * cfg.trfc_sb + 1536) > least)) least = 512 * (4 * cfg.trfc_sb + 1536);
    c = cfg;
    c.trefi = least - 1;
    if (cfg_legal(c, 1'b0)) crn_tb.fail($sformatf("TREFI 0x%06h, below the rule's least value, is legal", c.trefi));
    c.trefi = least;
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
    crn_tb.u_model.limit_check = 1'b0;
    drop_choices = 0;
    drop_watch = per_bank;
    if (per_bank) begin
      fork
        watch_set_choice();
      join_none
    end
    fork
      watch_catch_up(400);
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
    for (int r = 0; r < RANKS; r++) begin
      $display("rank %0d: loaded in cycle %0d, %0d slots earned one per cycle", r, drop_load[r],
               drop_catch_up[r]);
    end

    // Back within the limits and no longer forced
    limit = now() + 40_000;
    forever begin
      @(negedge crn_tb.clk);
      all_met = 1'b1;
      for (int r = 0; r < RANKS; r++) begin
        if (crn_tb.u_model.forced_now(r) || (crn_tb.u_model.owed[r] > 4 * cfg.postpone_max) ||
            (crn_tb.u_model.max_age_of(r) > 4 * (cfg.postpone_max + 1)))
          all_met = 1'b0;
      end
      if (all_met) break;
      if (now() > limit) crn_tb.fail("ranks not back within their limits");
    end
    back = now();
    crn_tb.u_model.limit_check = 1'b1;
    top_owed = -100;
    top_age = 0;
    for (int r = 0; r < RANKS; r++) begin
      $display("rank %0d: largest balance %0d, largest age %0d", r, crn_tb.u_model.max_owed[r],
               crn_tb.u_model.max_age[r]);
      if (crn_tb.u_model.max_owed[r] > top_owed) top_owed = crn_tb.u_model.max_owed[r];
      if (crn_tb.u_model.max_age[r] > top_age) top_age = crn_tb.u_model.max_age[r];
    end
    $display("every rank unforced and within its limits from cycle %0d; largest balance %0d, largest age %0d; %0d forced REFsb set choices checked",
             back, top_owed, top_age, drop_choices);
    if (!per_bank && (top_age <= 63)) crn_tb.fail("case not met: no age passed 63");
    cyc(3000);
    drop_watch = 1'b0;
    crn_tb.u_sched.set_ready(READY_COOP);
    cyc(3000);
    crn_tb.u_tests.finish(6'h10, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // credit_trefi_drop_mode
  // ---------------------------------------------------------------------------
  // Four per-bank ranks at 2x with every window at 2 and TREFI 0xFFFFFF pull
  // in to -16. With every bank pending, sets 1, 0, 3 and 2 are then pulled
  // in one at a time, each just before a slot, by clearing that set's
  // pending banks, so the round ends just before a slot with ages 2, 3, 0
  // and 1. There a commit to all-bank mode at TREFI 0x030400 loads and the
  // rank earns one slot per cycle (85 slots). After 68 of them, and before
  // the ranks' first REFab, a commit returns them to per-bank mode at TREFI
  // 0x0C1000. A rank loaded there has four ages above 63, past six bits,
  // that still differ, and each forced REFsb must take the open set of the
  // largest age (section 6.4). The scheduler takes every request at once
  // until the first load and then only urgent requests, each in its 48th
  // cycle.
  task automatic t_trefi_drop_mode();
    int   order[SETS] = '{1, 0, 3, 2};
    cfg_t c;
    int   limit;
    int   l;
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
    c.trefi = 512 * (cfg_longest_hold(c) + 384);
    wr(A_TREFI, cfg_word(c, A_TREFI));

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
      if (k == SETS - 1) begin
        crn_tb.u_model.limit_check = 1'b0;
        fork
          watch_catch_up(400);
        join_none
        wr(A_CTRL, 32'h1);
      end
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

    // Back to per-bank mode after 68 catch-up slots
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
      if ((youngest > 63) && (oldest > youngest)) kept++;
      $display("rank %0d per-bank from cycle %0d, balance %0d, ages %0d %0d %0d %0d", r,
               crn_tb.u_model.commit_load[r], crn_tb.u_model.owed[r], crn_tb.u_model.age[r][0],
               crn_tb.u_model.age[r][1], crn_tb.u_model.age[r][2], crn_tb.u_model.age[r][3]);
    end
    if (kept == 0) crn_tb.fail("case not met: no rank in per-bank mode with differing ages above 63");

    // Back within the limits and no longer forced
    limit = now() + 60_000;
    forever begin
      @(negedge crn_tb.clk);
      all_met = 1'b1;
      for (int r = 0; r < RANKS; r++) begin
        if (crn_tb.u_model.forced_now(r) || (crn_tb.u_model.owed[r] > 4 * cfg.postpone_max) ||
            (crn_tb.u_model.max_age_of(r) > 4 * (cfg.postpone_max + 1)))
          all_met = 1'b0;
      end
      if (all_met) break;
      if (now() > limit) crn_tb.fail("ranks not back within their limits");
    end
    crn_tb.u_model.limit_check = 1'b1;
    $display("every rank unforced and within its limits from cycle %0d; %0d forced REFsb set choices checked",
             now(), drop_choices);
    cyc(3000);
    drop_watch = 1'b0;
    crn_tb.u_sched.set_ready(READY_COOP);
    cyc(3000);
    crn_tb.u_tests.finish(6'h10, 4'hF);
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
        (name == "credit_trefi_drop_pb") || (name == "credit_trefi_drop_mode");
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
      default:                   crn_tb.fail($sformatf("unknown test %s", name));
    endcase
  endtask

endmodule
