// =============================================================================
// crn_sched_tb_tests.sv : scheduler top-level test sequences
// =============================================================================

module crn_sched_tb_tests
  import crn_sched_pkg::*;
  import crn_sched_tb_pkg::*;
();

  localparam int RD = 0;
  localparam int WR = 1;

  longint unsigned rng;
  policy_t         policy;
  logic [3:0]      ranks_on;
  bit              adaptive;

  // ---------------------------------------------------------------------------
  // Basic steps
  // ---------------------------------------------------------------------------
  task automatic cyc(input int n);
    repeat (n) @(posedge crn_sched_tb.clk);
  endtask

  function automatic int rnd(input int n);
    rng = rng_step(rng);
    return rng_pick(rng, n);
  endfunction

  function automatic int now();
    return crn_sched_tb.cycle;
  endfunction

  task automatic fail(input string msg);
    crn_sched_tb.fail(msg);
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    crn_sched_tb.u_apb.write(addr, data);
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    crn_sched_tb.u_apb.read(addr, data);
  endtask

  task automatic push(input int port, input int rank, input int group, input int bank,
                      input int row, input int col, input int label = 0);
    crn_sched_tb.u_front.label = label;
    crn_sched_tb.u_front.push(port, make_addr(rank, group, bank, row, col));
    crn_sched_tb.u_front.label = 0;
  endtask

  function automatic int done_at(input int label);
    return crn_sched_tb.u_front.label_done[label];
  endfunction

  function automatic int accepted_at(input int label);
    return crn_sched_tb.u_front.label_accept[label];
  endfunction

  task automatic wait_label(input int label, input int timeout);
    int limit;
    limit = now() + timeout;
    while (done_at(label) == LONG_AGO) begin
      if (now() > limit) fail($sformatf("request %0d not completed in %0d cycles", label, timeout));
      cyc(1);
    end
  endtask

  task automatic wait_idle(input int timeout);
    int limit;
    limit = now() + timeout;
    while (!crn_sched_tb.u_front.idle()) begin
      if (now() > limit) begin
        fail($sformatf("%0d requests not completed in %0d cycles", crn_sched_tb.u_front.outstanding(),
                       timeout));
      end
      cyc(1);
    end
  endtask

  // Progress period P of the wait bound, from the programmed timing
  function automatic int progress_period();
    timing_t t;
    int      p;
    t = crn_sched_tb.timing;
    p = int'(t.tras);
    if (int'(t.trtp) > p) p = int'(t.trtp);
    if (int'(t.twr) > p) p = int'(t.twr);
    p += (int'(t.trp) > int'(t.trc) - int'(t.tras)) ? int'(t.trp) : int'(t.trc) - int'(t.tras);
    p += int'(t.trrd_l);
    p += (int'(t.tfaw) > int'(t.trefsbrd)) ? int'(t.tfaw) : int'(t.trefsbrd);
    return p + int'(t.trcd) + 1;
  endfunction

  task automatic require(input bit ok, input string what);
    if (!ok) fail({"the case of the test did not happen: ", what});
  endtask

  // ---------------------------------------------------------------------------
  // Reset and programming
  // ---------------------------------------------------------------------------
  task automatic reset_begin();
    @(posedge crn_sched_tb.clk);
    crn_sched_tb.rst_set = 1'b0;
  endtask

  // The reset ends at the next edge, so a transfer posted right after this
  // task has its first phase in the first cycle after reset
  task automatic reset_end();
    @(negedge crn_sched_tb.clk);
    crn_sched_tb.rst_set = 1'b1;
  endtask

  task automatic program_regs();
    if (policy != POLICY_RESET) begin
      wr(A_POLICY0, policy_word(policy, 0));
      wr(A_POLICY1, policy_word(policy, 1));
      wr(A_POLICY2, policy_word(policy, 2));
    end
    if (crn_sched_tb.timing != TIMING_RESET) begin
      for (int k = 0; k < TIMING_REGS; k++) wr(A_TIMING0 + 12'(4 * k), timing_word(crn_sched_tb.timing, k));
    end
    wr(A_RANK_EN, {28'b0, ranks_on});
    wr(A_CTRL, {30'b0, adaptive, 1'b1});
  endtask

  task automatic wait_known(input logic [3:0] ranks);
    int limit;
    bit known;
    limit = now() + START_WAIT + 200;
    forever begin
      known = 1'b1;
      for (int r = 0; r < NUM_RANKS; r++) if (ranks[r] && crn_sched_tb.u_dram.unknown[r]) known = 1'b0;
      if (known) break;
      if (now() > limit) fail($sformatf("no start PREab for ranks %b", ranks));
      cyc(1);
    end
    cyc(int'(crn_sched_tb.timing.trp) + 2);
  endtask

  task automatic start(input logic [3:0] ranks, input bit close = 1'b0);
    ranks_on                     = ranks;
    adaptive                     = close;
    crn_sched_tb.u_front.rank_en = ranks;
    reset_begin();
    cyc(8);
    reset_end();
    cyc(2);
    program_regs();
    wait_known(ranks);
  endtask

  // Reprogramming after a reset of the scheduler alone
  task automatic restart(input int length);
    reset_begin();
    cyc(length);
    reset_end();
    crn_sched_tb.u_apb.expect_read(A_ID, SCHED_ID, '1);
    program_regs();
  endtask

  // ---------------------------------------------------------------------------
  // Counters and end of test
  // ---------------------------------------------------------------------------
  task automatic wait_quiet(input int quiet);
    int limit;
    limit = now() + 20_000;
    while (now() - crn_sched_tb.u_dram.last_command_cycle < quiet || crn_sched_tb.u_maint.busy()) begin
      if (now() > limit) fail("the block never became quiet");
      cyc(1);
    end
  endtask

  task automatic check_counters();
    logic [31:0] d;
    int          mark;
    for (int tries = 0; tries < 4; tries++) begin
      wait_quiet(int'(policy.page_timeout) + 12);
      mark = crn_sched_tb.u_dram.last_command_cycle;
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        rd(A_COUNTERS + 12'(4 * k), d);
        if (crn_sched_tb.u_dram.last_command_cycle != mark) break;
        if (d != 32'(crn_sched_tb.u_dram.count[k])) begin
          fail($sformatf("counter 0x%03h reads %0d, the DRAM model counted %0d", A_COUNTERS + 12'(4 * k),
                         d, crn_sched_tb.u_dram.count[k]));
        end
      end
      if (crn_sched_tb.u_dram.last_command_cycle == mark) return;
    end
    fail("no quiet point to compare the counters");
  endtask

  task automatic finish();
    logic [31:0] d;
    logic [ 3:0] expect_err;
    crn_sched_tb.u_front.stop_generators();
    crn_sched_tb.u_maint.gen_on = 1'b0;
    crn_sched_tb.u_maint.ceil_permille = 0;
    wait_idle(30_000);
    check_counters();
    expect_err = {crn_sched_tb.u_maint.rank_off_seen, crn_sched_tb.u_maint.late_seen,
                  crn_sched_tb.u_front.drop_seen[WR], crn_sched_tb.u_front.drop_seen[RD]};
    rd(A_ERR_STATUS, d);
    if (d[3:0] != expect_err) fail($sformatf("ERR_STATUS 0x%0h, expected 0x%0h", d[3:0], expect_err));
    rd(A_STATUS, d);
    if (!d[0] || d[21:16] != 0 || d[13:8] != 0) fail($sformatf("STATUS 0x%08h at the end, not idle", d));
    crn_sched_tb.u_ref.final_check();
    $display("front end: accepted %0d reads %0d writes, dropped %0d %0d, discarded %0d, max queued %0d %0d",
             crn_sched_tb.u_front.n_accept[RD], crn_sched_tb.u_front.n_accept[WR],
             crn_sched_tb.u_front.n_dropped[RD], crn_sched_tb.u_front.n_dropped[WR],
             crn_sched_tb.u_front.n_discarded, crn_sched_tb.u_front.max_out[RD],
             crn_sched_tb.u_front.max_out[WR]);
    $display("maintenance: %0d handshakes (REFab %0d REFsb %0d RFMab %0d RFMsb %0d VRR %0d), %0d urgent, longest urgent wait %0d, %0d replaced, %0d turned urgent",
             crn_sched_tb.u_maint.n_hs_total, crn_sched_tb.u_maint.n_hs[0], crn_sched_tb.u_maint.n_hs[1],
             crn_sched_tb.u_maint.n_hs[2], crn_sched_tb.u_maint.n_hs[3], crn_sched_tb.u_maint.n_hs[4],
             crn_sched_tb.u_maint.n_urgent_hs, crn_sched_tb.u_maint.max_urgent_wait,
             crn_sched_tb.u_maint.n_replaced, crn_sched_tb.u_maint.n_turned);
    $display("checks: %0d timing rules, %0d read data compares, %0d pending_banks cycles, %0d rank_closed",
             crn_sched_tb.u_dram.n_rule_checks, crn_sched_tb.u_dram.n_read_compares,
             crn_sched_tb.u_front.n_pending_checks, crn_sched_tb.u_dram.n_rank_closed_checks);
    if (crn_sched_tb.u_dram.errors != 0 || crn_sched_tb.u_front.errors != 0 ||
        crn_sched_tb.u_maint.errors != 0 || crn_sched_tb.u_ref.errors != 0) begin
      fail($sformatf("errors: DRAM model %0d, front end %0d, maintenance %0d, reference model %0d",
                     crn_sched_tb.u_dram.errors, crn_sched_tb.u_front.errors,
                     crn_sched_tb.u_maint.errors, crn_sched_tb.u_ref.errors));
    end
    crn_sched_tb.pass();
  endtask

  // ---------------------------------------------------------------------------
  // Traffic settings
  // ---------------------------------------------------------------------------
  task automatic traffic(input int rd_permille, input int wr_permille, input logic [3:0] ranks,
                         input int rows);
    crn_sched_tb.u_front.gen_kind         = '{rd_permille > 0 ? 1 : 0, wr_permille > 0 ? 1 : 0};
    crn_sched_tb.u_front.arrival_permille = '{rd_permille, wr_permille};
    crn_sched_tb.u_front.rank_mask        = ranks;
    crn_sched_tb.u_front.row_count        = rows;
  endtask

  task automatic maint_traffic(input int permille, input logic [3:0] ranks, input int urgent);
    crn_sched_tb.u_maint.rank_mask       = ranks;
    crn_sched_tb.u_maint.gen_permille    = permille;
    crn_sched_tb.u_maint.urgent_permille = urgent;
    crn_sched_tb.u_maint.gen_on          = 1'b1;
  endtask

  `include "crn_sched_tb_tests_directed.svh"
  `include "crn_sched_tb_tests_random.svh"
  `include "crn_sched_tb_tests_bound.svh"
  `include "crn_sched_tb_tests_precharge.svh"

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng      = rng_seed(seed, 3);
    policy   = POLICY_RESET;
    ranks_on = 4'h1;
    adaptive = 1'b0;
    cyc(2);
    case (crn_sched_tb.test_name)
      "s1_aged_write_dep":      t_s1_aged_write_dep();
      "s1_stopped_rank_write":  t_s1_stopped_rank_write();
      "s2_rda_then_refresh":    t_s2_rda_then_refresh();
      "s3_refsb_then_act":      t_s3_refsb_then_act();
      "s4_vrr_blocked_bank":    t_s4_vrr_blocked_bank();
      "s5_reset_after_refab":   t_s5_reset_after_refab();
      "s5_reset_rank_stopped":  t_s5_reset_rank_stopped();
      "s6_double_drop":         t_s6_double_drop();
      "meet_rd_wr_same_addr":   t_meet_rd_wr_same_addr();
      "meet_dep_issue_cycle":   t_meet_dep_issue_cycle();
      "meet_col_pre_bank":      t_meet_col_pre_bank();
      "meet_act_maint_bank":    t_meet_act_maint_bank();
      "meet_urgent_replace_hs": t_meet_urgent_replace_hs();
      "reset_first_cycle":      t_reset_first_cycle();
      "reset_mid_traffic":      t_reset_mid_traffic();
      "full_queues":            t_full_queues();
      "dep_chain":              t_dep_chain();
      "mode_switch":            t_mode_switch();
      "reg_write_traffic":      t_reg_write_traffic();
      "regs_access":            t_regs_access();
      "perf_hit_spread":        t_perf_hit(1'b1);
      "perf_hit_one_group":     t_perf_hit(1'b0);
      "perf_random_read":       t_perf_random_read();
      "latency_idle":           t_latency_idle();
      "urgent_budget":          t_urgent_budget();
      "ap_after_write":         t_ap_after_write();
      "mode_read_starve":       t_mode_read_starve();
      "maint_withdraw":         t_maint_withdraw();
      "maint_refresh_train":    t_maint_refresh_train();
      "bound_read_stream":      t_bound_read_stream();
      "bound_hit_cap":          t_bound_hit_cap();
      "bound_write_aged":       t_bound_write_aged();
      "perf_write_heavy":       t_perf_write_heavy();
      "rank_closed_stop":       t_rank_closed_stop();
      "rank_closed_passed_over": t_rank_closed_passed_over();
      "late_kill_seen":         t_late_kill_seen();
      "rep_pre_closed_trp":     t_rep_pre_closed_trp();
      "rep_presb_closed_trp":   t_rep_presb_closed_trp();
      "rep_pre_closed_maint":   t_rep_pre_closed_maint();
      "rep_ap_trtp_write":      t_rep_ap_write(0);
      "rep_ap_twr_write":       t_rep_ap_write(1);
      "rep_ap_tras_write":      t_rep_ap_write(2);
      "rep_ap_exact":           t_rep_ap_exact();
      "rep_ap_after_act":       t_rep_ap_after_act(1'b0, 1'b0);
      "rep_ap_after_act_twr":   t_rep_ap_after_act(1'b1, 1'b0);
      "rep_ap_after_act_ref":   t_rep_ap_after_act(1'b0, 1'b1);
      "rep_ap_after_act_ref_twr": t_rep_ap_after_act(1'b1, 1'b1);
      "rand_steady":            t_rand(0);
      "rand_bursty":            t_rand(1);
      "rand_open":              t_rand(2);
      "rand_close":             t_rand(3);
      "rand_ranks":             t_rand(4);
      "rand_maint":             t_rand(5);
      default:                  fail($sformatf("unknown test %s", crn_sched_tb.test_name));
    endcase
  end

endmodule
