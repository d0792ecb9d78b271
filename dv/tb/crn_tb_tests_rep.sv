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
  // Test selection
  // ---------------------------------------------------------------------------
  function automatic bit has_test(input string name);
    return (name == "rep_settle_load_sr") || (name == "rep_settle_load_pb") ||
        (name == "rep_settle_load_disable") || (name == "rep_commit_force_level") ||
        (name == "rep_commit_pullin_class") || (name == "rep_pullin_zero") ||
        (name == "rep_credit_rule") || (name == "rep_req_reset_gate") ||
        (name == "rep_commit_trefi_low") || (name == "rep_commit_mode_forced") ||
        (name == "rep_commit_pullin_low");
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
      default:                   crn_tb.fail($sformatf("unknown test %s", name));
    endcase
  endtask

endmodule
