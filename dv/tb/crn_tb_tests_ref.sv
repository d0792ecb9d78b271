// =============================================================================
// crn_tb_tests_ref.sv : refresh-side directed tests
// =============================================================================

module crn_tb_tests_ref
  import crn_tb_pkg::*;
();

  longint unsigned rng;
  int              seed;
  cfg_t            cfg;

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

  task automatic ready(input int mode);
    crn_tb.u_sched.set_ready(mode);
  endtask

  // Idle ranks with no RFM: a refresh takes every count to zero, so only
  // refresh commands reach the port
  function automatic cfg_t quiet_cfg(input bit per_bank);
    cfg_t c;
    c = cfg_reset();
    c.ref_per_bank = int'(per_bank);
    c.ref_dec = 1023;
    return c;
  endfunction

  task automatic start_quiet(input cfg_t c, input logic [3:0] ranks);
    crn_tb.u_tests_trk.hot_auto = 1'b0;
    crn_tb.u_tests.sched_setup(TRAFFIC_IDLE, 4'b0000, 0, READY_COOP);
    crn_tb.u_sched.urgent_mode <= URGENT_EXACT;
    crn_tb.u_tests.start(c, ranks);
    crn_tb.u_tests.wait_active(ranks, 2000);
  endtask

  task automatic wait_started(input logic [3:0] ranks, input int timeout);
    int limit;
    limit = now() + timeout;
    forever begin
      @(negedge crn_tb.clk);
      if (((crn_tb.u_model.start_pend[0] && ranks[0]) || (crn_tb.u_model.start_pend[1] && ranks[1]) ||
           (crn_tb.u_model.start_pend[2] && ranks[2]) || (crn_tb.u_model.start_pend[3] && ranks[3])) == 0)
        break;
      if (now() > limit) crn_tb.fail($sformatf("start REFab of ranks %b not issued", ranks));
    end
  endtask

  // A non-urgent request waiting at the port, seen at a falling edge
  task automatic wait_waiting(input int timeout, output int rank);
    int limit;
    limit = now() + timeout;
    forever begin
      @(negedge crn_tb.clk);
      if (crn_tb.req_valid && !crn_tb.req_urgent) begin
        rank = int'(crn_tb.req_rank);
        break;
      end
      if (now() > limit) crn_tb.fail("no request waiting at the port");
    end
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng = rng_seed(seed, 17);
  end

  // ---------------------------------------------------------------------------
  // pb_engine_reset
  // ---------------------------------------------------------------------------
  // Engine reset in per-bank mode after 0, 1, 2 and 3 sets of a rank's round
  // at the DRAM, under traffic and backpressure. The scheduler and DRAM
  // models run through the reset, and the rank checker keeps the DRAM's round.
  task automatic wait_round(input int r, input int sets, input int timeout);
    int limit;
    int hold;
    int held;
    int rounds;
    limit  = now() + timeout;
    hold   = rnd(300);
    held   = 0;
    rounds = crn_tb.u_chk.n_rounds[r];
    forever begin
      @(negedge crn_tb.clk);
      if ((crn_tb.u_model.state[r] == S_ACTIVE) && !crn_tb.u_model.start_pend[r] &&
          ($countones(crn_tb.u_chk.round_done[r]) == sets) &&
          ((sets != 0) || (crn_tb.u_chk.n_rounds[r] != rounds)))
        held++;
      else held = 0;
      if (held > hold) break;
      if (now() > limit) crn_tb.fail($sformatf("rank %0d never held %0d sets of a round", r, sets));
    end
  endtask

  task automatic t_pb_engine_reset();
    int         r;
    logic [3:0] dram_round;
    int         refab0    [RANKS];
    int         refsb0    [RANKS];
    bit         seen      [RANKS];
    int         limit;
    cfg = crn_tb.u_tests.test_cfg();
    cfg.ref_per_bank = 1;
    crn_tb.watchdog_limit = 400_000;
    crn_tb.u_tests.sched_setup(TRAFFIC_RANDOM, 4'hF, 300, READY_RANDOM);
    crn_tb.u_sched.burst_permille  <= 2;
    crn_tb.u_sched.burst_max       <= 6000;
    crn_tb.u_sched.accept_permille <= 400;
    crn_tb.u_sched.urgent_mode     <= URGENT_RANDOM;
    crn_tb.u_tests.start(cfg, 4'hF);
    for (int sets = 0; sets < SETS; sets++) begin
      r = rnd(RANKS);
      wait_round(r, sets, 60_000);
      dram_round = crn_tb.u_chk.round_done[r];
      $display("engine reset at cycle %0d with rank %0d holding %0d sets (%b) of its DRAM round",
               now(), r, sets, dram_round);

      // APB read and lane-0 ACT in the first cycle after reset
      crn_tb.u_tests.reset_with_probe(1 + rnd(20), rnd(RANKS));
      if (crn_tb.u_chk.round_done[r] != dram_round) begin
        crn_tb.fail($sformatf("DRAM round of rank %0d changed from %b to %b over the reset", r,
                              dram_round, crn_tb.u_chk.round_done[r]));
      end
      // The counts of a DISABLED rank are held at RAA_MMT (section 5.2) and
      // cannot be read at the ports, so the ACT's effect on them shows only
      // through the ceiling block after the enable, which the model checks

      // Enable again: every rank's first refresh is its start REFab
      crn_tb.u_tests.rate_2x <= 4'(rnd(16));
      crn_tb.u_tests.program_cfg(cfg);
      wr(A_IRQ_EN, 32'h3F);
      for (int k = 0; k < RANKS; k++) begin
        refab0[k] = crn_tb.u_chk.n_refab[k];
        refsb0[k] = crn_tb.u_chk.n_refsb[k];
        seen[k]   = 1'b0;
      end
      wr(A_RANK_EN, 32'hF);
      limit = now() + 20_000;
      while (!(seen[0] && seen[1] && seen[2] && seen[3])) begin
        @(posedge crn_tb.clk);
        for (int k = 0; k < RANKS; k++) begin
          if (!seen[k] && (crn_tb.u_chk.n_refsb[k] != refsb0[k])) begin
            crn_tb.fail($sformatf("rank %0d issued a REFsb before its start REFab", k));
          end
          if (crn_tb.u_chk.n_refab[k] != refab0[k]) seen[k] = 1'b1;
        end
        if (now() > limit) crn_tb.fail("no start REFab after the reset");
      end
      $display("start REFab of every rank issued by cycle %0d, DRAM round of rank %0d now %b",
               now(), r, crn_tb.u_chk.round_done[r]);
    end
    cyc(40_000);
    for (int k = 0; k < RANKS; k++) crn_tb.u_tests.check_credit(k);
    crn_tb.u_tests.finish(6'h0, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // mode_commit_cycle
  // ---------------------------------------------------------------------------
  // Two idle ranks under backpressure. A refresh of rank r in the old mode
  // waits at the port when a commit to the other mode is written, so the
  // commit cannot load into r until that request is handshaken (section 8.1).
  // The handshake falls in the commit write's cycle W, in W + 1, or after a
  // longer wait. After the load in cycle L nothing of the old mode is
  // presented (the rank checker holds this, and that no REF or RFM is loaded
  // in L or L + 1), the first refresh of r is of the new mode, and every
  // blocked bank of r is inside the window of a handshaken command.
  localparam int HS_AT_W = 0;
  localparam int HS_AT_W1 = 1;
  localparam int HS_LATE = 2;
  localparam int VARIANTS = 3;

  int mc_reached [2][VARIANTS];
  int mc_tries   [2][VARIANTS];

  // Ready of the scheduler model in cycles W and W + 1
  function automatic int ready_at(input int variant, input int k);
    case (variant)
      HS_AT_W:  return READY_COOP;
      HS_AT_W1: return (k == 0) ? READY_WITHHOLD : READY_COOP;
      default:  return READY_WITHHOLD;
    endcase
  endfunction

  task automatic mode_case(input bit to_per_bank, input int variant, output bit reached);
    int          r;
    int          w;
    int          t_hs;
    int          l;
    int          old_cmd;
    int          new_cmd;
    int          first_ref;
    int          limit;
    int          blocked_checked;
    logic [31:0] d;
    reached   = 1'b0;
    old_cmd   = to_per_bank ? C_REFAB : C_REFSB;
    new_cmd   = to_per_bank ? C_REFSB : C_REFAB;

    // A refresh of the old mode waits at the port
    ready(READY_WITHHOLD);
    limit = now() + 20_000;
    forever begin
      @(negedge crn_tb.clk);
      if (crn_tb.req_valid && !crn_tb.req_urgent && (int'(crn_tb.req_cmd) == old_cmd)) begin
        r = int'(crn_tb.req_rank);
        break;
      end
      if (now() > limit) begin
        $display("no waiting %s, case skipped", cmd_name(old_cmd));
        ready(READY_COOP);
        cyc(1000 + rnd(3000));
        return;
      end
    end
    cyc(5 + rnd(20));
    if (!(crn_tb.req_valid && (int'(crn_tb.req_rank) == r) && !crn_tb.req_urgent &&
          (int'(crn_tb.req_cmd) == old_cmd))) begin
      ready(READY_COOP);
      cyc(500 + rnd(2000));
      return;
    end

    // Commit to the other mode and another TRFC_AB while it waits
    cfg.ref_per_bank = int'(to_per_bank);
    cfg.trfc_ab      = (cfg.trfc_ab == 168) ? 200 : 168;
    wr(A_MODE, cfg_word(cfg, A_MODE));
    wr(A_TRFC, cfg_word(cfg, A_TRFC));
    fork
      wr(A_CTRL, 32'h1);
      begin
        // setup phase of the commit write in cycle W - 1
        do @(negedge crn_tb.clk);
        while (!(crn_tb.psel && !crn_tb.penable && crn_tb.pwrite && (crn_tb.paddr == A_CTRL)));
        w = now() + 1;
        for (int k = 0; k < 2; k++) begin
          @(posedge crn_tb.clk);
          ready(ready_at(variant, k));
        end
      end
    join
    @(negedge crn_tb.clk);
    if (now() != w + 1) crn_tb.fail($sformatf("lost the cycle of the commit (%0d, W %0d)", now(), w));

    // A longer wait with the commit pending
    if (variant == HS_LATE) begin
      if (!crn_tb.u_model.pend[r]) crn_tb.fail($sformatf("rank %0d shows no pending commit", r));
      rd(A_CTRL, d);
      if (!d[4+r]) crn_tb.fail($sformatf("CTRL 0x%08h, rank %0d not pending", d, r));
      cyc(rnd(400));
      if (!(crn_tb.req_valid && (int'(crn_tb.req_rank) == r) && (int'(crn_tb.req_cmd) == old_cmd))) begin
        crn_tb.fail($sformatf("old-mode %s of rank %0d left the port without a handshake",
                              cmd_name(old_cmd), r));
      end
      ready(READY_COOP);
    end
    limit = now() + 200;
    while (crn_tb.u_chk.last_hs_cycle[r] < w) begin
      if (now() > limit) crn_tb.fail("waiting old-mode request not handshaken");
      @(negedge crn_tb.clk);
    end
    t_hs = crn_tb.u_chk.last_hs_cycle[r];
    if (crn_tb.u_chk.last_hs_cmd[r] != old_cmd) begin
      crn_tb.fail($sformatf("rank %0d handshake %s, expected the waiting %s", r,
                            cmd_name(crn_tb.u_chk.last_hs_cmd[r]), cmd_name(old_cmd)));
    end
    case (variant)
      HS_AT_W:  reached = (t_hs == w);
      HS_AT_W1: reached = (t_hs == w + 1);
      default:  reached = (t_hs > w + 1);
    endcase

    // The load follows the handshake
    limit = now() + 40_000;
    while (crn_tb.u_model.commit_load[r] < t_hs) begin
      if (now() > limit) crn_tb.fail($sformatf("commit never loaded into rank %0d", r));
      @(negedge crn_tb.clk);
    end
    l = crn_tb.u_model.commit_load[r];
    if (l < t_hs + 2) crn_tb.fail($sformatf("rank %0d loaded in %0d, handshake in %0d", r, l, t_hs));

    // First refresh after the load, and no block outside a window
    first_ref       = -1;
    blocked_checked = 0;
    limit           = now() + 8000;
    while ((first_ref < 0) || (now() < crn_tb.u_chk.last_hs_cycle[r] + 300)) begin
      @(negedge crn_tb.clk);
      if ((first_ref < 0) && crn_tb.req_valid && (int'(crn_tb.req_rank) == r) &&
          cmd_is_ref(int'(crn_tb.req_cmd))) begin
        first_ref = int'(crn_tb.req_cmd);
        if (first_ref != new_cmd) begin
          crn_tb.fail($sformatf("first refresh of rank %0d after the load is %s, expected %s", r,
                                cmd_name(first_ref), cmd_name(new_cmd)));
        end
      end
      if ((crn_tb.u_model.state[r] == S_ACTIVE) && !crn_tb.u_model.forced_now(r)) begin
        for (int b = 0; b < BANKS; b++) begin
          if (crn_tb.blocked[r*BANKS+b] && !crn_tb.u_chk.win_open(r * BANKS + b) &&
              (crn_tb.u_model.raa[r*BANKS+b] < crn_tb.u_model.active[r].raa_mmt)) begin
            crn_tb.fail($sformatf("rank %0d bank %0d blocked in cycle %0d outside every window", r,
                                  b, now()));
          end
        end
        blocked_checked++;
      end
      if (now() > limit) crn_tb.fail($sformatf("no refresh of rank %0d after the load", r));
    end
    $display(
        "commit to %s (variant %0d): W %0d, old-mode %s of rank %0d handshaken in %0d, load in %0d, first refresh %s, %0d cycles of the mask checked: %s",
        to_per_bank ? "per-bank" : "all-bank", variant, w, cmd_name(old_cmd), r, t_hs, l,
        cmd_name(first_ref), blocked_checked, reached ? "case met" : "case not met");

    // The engine's round and the DRAM's agree (section 6.7)
    if (crn_tb.u_model.round_done[r] != crn_tb.u_chk.round_done[r]) begin
      crn_tb.fail($sformatf("engine round %b and DRAM round %b of rank %0d differ",
                            crn_tb.u_model.round_done[r], crn_tb.u_chk.round_done[r], r));
    end

    // Let the other rank's load finish
    limit = now() + 40_000;
    forever begin
      rd(A_CTRL, d);
      if (d[7:4] == 4'b0) break;
      if (now() > limit) crn_tb.fail($sformatf("commit still pending (CTRL 0x%08h)", d));
      cyc(20);
    end
    crn_tb.u_tests.check_credit(r);
    cyc(500 + rnd(3000));
  endtask

  task automatic t_mode_commit_cycle();
    bit reached;
    bit to_per_bank;
    int v;
    int missing;
    crn_tb.watchdog_limit = 1_500_000;
    cfg = quiet_cfg(1'b0);
    start_quiet(cfg, 4'b0011);
    crn_tb.u_tests.rate_2x <= 4'b0011;
    wait_started(4'b0011, 5000);
    cyc(4000);
    for (int d = 0; d < 2; d++) begin
      for (int k = 0; k < VARIANTS; k++) begin
        mc_reached[d][k] = 0;
        mc_tries[d][k]   = 0;
      end
    end
    for (int n = 0; n < 60; n++) begin
      missing = 0;
      for (int d = 0; d < 2; d++) for (int k = 0; k < VARIANTS; k++) if (mc_reached[d][k] == 0) missing++;
      if (missing == 0) break;
      to_per_bank = (crn_tb.u_model.active[0].ref_per_bank == 0);
      v = rnd(VARIANTS);
      for (int i = 0; i < VARIANTS; i++) begin
        if (mc_reached[to_per_bank][(v+i)%VARIANTS] == 0) begin
          v = (v + i) % VARIANTS;
          break;
        end
      end
      mc_tries[to_per_bank][v]++;
      mode_case(to_per_bank, v, reached);
      if (reached) mc_reached[to_per_bank][v]++;
      cfg.ref_per_bank = crn_tb.u_model.active[0].ref_per_bank;
    end
    for (int d = 0; d < 2; d++) begin
      for (int k = 0; k < VARIANTS; k++) begin
        $display("commit to %s, variant %0d: met %0d of %0d tries", (d != 0) ? "per-bank" : "all-bank",
                 k, mc_reached[d][k], mc_tries[d][k]);
        if (mc_reached[d][k] == 0) begin
          crn_tb.fail($sformatf("commit to %s, variant %0d never met",
                                (d != 0) ? "per-bank" : "all-bank", k));
        end
      end
    end
    ready(READY_COOP);
    cyc(10_000);
    crn_tb.u_tests.finish(6'h0, 4'b0011);
  endtask

  // ---------------------------------------------------------------------------
  // postpone_max_commit
  // ---------------------------------------------------------------------------
  // Rank r comes out of its start REFab at FORCE_LEVEL - 4 = 8 slots and earns
  // at 2x while rank q's request holds the port. A commit to POSTPONE_MAX 2
  // and FORCE_LEVEL 4 loads into r at once (its round is empty and it has no
  // request at the port) with owed = 9 above the new limit of 8. The outcome
  // follows from sections 6.2, 6.3, 6.5 and 8.1: r's refresh is forced from
  // L + 1 and replaces q's waiting request, and LATE_REFRESH is raised in
  // L + 1, shown in ERR_STATUS from L + 2 and on irq from L + 3.
  task automatic limit_phase(input bit per_bank);
    int          q;
    int          r;
    int          w;
    int          l;
    int          limit;
    int          t_forced;
    int          expect_cmd;
    logic [31:0] d;
    cfg = quiet_cfg(per_bank);
    expect_cmd = per_bank ? C_REFSB : C_REFAB;
    crn_tb.u_tests.rate_2x <= 4'b0011;
    start_quiet(cfg, 4'b0011);
    ready(READY_WITHHOLD);
    wr(A_IRQ_EN, 32'h10);

    // Both start REFabs are urgent and taken; then one rank's due refresh
    // waits at the port and the other's waits behind it
    wait_started(4'b0011, 5000);
    wait_waiting(20_000, q);
    r = 1 - q;
    limit = now() + 4000;
    forever begin
      @(negedge crn_tb.clk);
      if ((crn_tb.u_model.owed[r] == 4 * 2 + 1) && crn_tb.req_valid && !crn_tb.req_urgent &&
          (int'(crn_tb.req_rank) == q))
        break;
      if (now() > limit) crn_tb.fail($sformatf("rank %0d never reached 9 slots behind rank %0d", r, q));
    end
    if (crn_tb.u_model.forced_now(r)) crn_tb.fail("rank r forced before the commit");
    $display("rank %0d owed %0d, ages %0d %0d %0d %0d, rank %0d waits at the port with %s", r,
             crn_tb.u_model.owed[r], crn_tb.u_model.age[r][0], crn_tb.u_model.age[r][1],
             crn_tb.u_model.age[r][2], crn_tb.u_model.age[r][3], q, cmd_name(int'(crn_tb.req_cmd)));

    // Commit to POSTPONE_MAX 2, FORCE_LEVEL 4
    cfg.postpone_max = 2;
    cfg.force_level  = 4;
    wr(A_CREDIT, cfg_word(cfg, A_CREDIT));
    crn_tb.u_model.limit_check = 1'b0;
    fork
      wr(A_CTRL, 32'h1);
      begin
        do @(negedge crn_tb.clk);
        while (!(crn_tb.psel && crn_tb.penable && crn_tb.pwrite && (crn_tb.paddr == A_CTRL)));
        w = now();
      end
    join
    @(negedge crn_tb.clk);
    while (now() < w + 1) @(negedge crn_tb.clk);
    l = crn_tb.u_model.last_load[r];
    if (l != w) crn_tb.fail($sformatf("rank %0d loaded in cycle %0d, commit written in %0d", r, l, w));
    if (crn_tb.u_model.owed[r] <= 4 * cfg.postpone_max) crn_tb.fail("balance not above the new limit");

    // LATE_REFRESH on irq from L + 3, and not before
    while (now() < l + 2) @(negedge crn_tb.clk);
    if (crn_tb.irq !== 1'b0) crn_tb.fail($sformatf("irq high in cycle %0d, L + 2", now()));
    @(negedge crn_tb.clk);
    if (crn_tb.irq !== 1'b1) crn_tb.fail($sformatf("irq low in cycle %0d, L + 3", now()));

    // The forced refresh of r replaces q's waiting request
    t_forced = -1;
    limit = now() + 100;
    forever begin
      if (crn_tb.req_valid && (int'(crn_tb.req_rank) == r)) begin
        t_forced = now();
        break;
      end
      if (now() > limit) break;
      @(negedge crn_tb.clk);
    end
    if (t_forced < 0) crn_tb.fail("no forced refresh of rank r within 100 cycles of the load");
    if ((int'(crn_tb.req_cmd) != expect_cmd) || !crn_tb.req_urgent) begin
      crn_tb.fail($sformatf("rank %0d shows %s urgent %0d, expected an urgent %s", r,
                            cmd_name(int'(crn_tb.req_cmd)), crn_tb.req_urgent, cmd_name(expect_cmd)));
    end
    if (crn_tb.u_chk.last_hs_cycle[q] > w) begin
      crn_tb.fail("rank q's request handshaken ahead of the forced refresh");
    end
    $display("load in cycle %0d, LATE_REFRESH on irq in %0d, forced %s of rank %0d shown in %0d",
             l, l + 3, cmd_name(expect_cmd), r, t_forced);
    rd(A_ERR_CAPTURE + 12'(4 * E_LATE_REFRESH), d);
    if (d[24:23] != 2'(r)) crn_tb.fail($sformatf("ERR_CAPTURE_4 0x%08h, rank %0d expected", d, r));

    // The scheduler takes the urgent refreshes, and both balances return
    // under the new limit
    limit = now() + 20_000;
    while ((crn_tb.u_model.owed[r] > 4 * cfg.postpone_max) ||
           (crn_tb.u_model.owed[q] > 4 * cfg.postpone_max)) begin
      if (now() > limit) crn_tb.fail("balance not back under the new limit");
      @(posedge crn_tb.clk);
    end
    cyc(4);
    crn_tb.u_model.limit_check = 1'b1;
    ready(READY_COOP);
    cyc(10_000);
    crn_tb.u_tests.check_credit(r);
    crn_tb.u_tests.check_credit(q);
    rd(A_ERR_STATUS, d);
    if (d[5:0] != 6'h10) crn_tb.fail($sformatf("ERR_STATUS 0x%02h, expected 0x10", d[5:0]));
  endtask

  task automatic t_postpone_max_commit();
    crn_tb.watchdog_limit = 200_000;
    limit_phase(1'b0);
    limit_phase(1'b1);
    crn_tb.u_tests.finish(6'h10, 4'b0011);
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  function automatic bit has_test(input string name);
    return (name == "pb_engine_reset") || (name == "mode_commit_cycle") ||
        (name == "postpone_max_commit");
  endfunction

  task automatic run_test(input string name);
    case (name)
      "pb_engine_reset":     t_pb_engine_reset();
      "mode_commit_cycle":   t_mode_commit_cycle();
      "postpone_max_commit": t_postpone_max_commit();
      default:               crn_tb.fail($sformatf("unknown test %s", name));
    endcase
  endtask

endmodule
