// =============================================================================
// crn_sys_tb_tests.sv : system test sequences, engine with scheduler
// =============================================================================

module crn_sys_tb_tests #(
    parameter bit TRACKER_EN = 1'b0
) (
    input  logic       clk,
    output logic       engine_rst_n,
    output logic       sched_rst_n,
    output logic [3:0] rate_2x
);

  localparam int RANKS = 4;
  localparam int BANKS = 32;
  localparam int RD = 0;
  localparam int WR = 1;
  localparam int GEN_OFF = 0;
  localparam int GEN_RANDOM = 1;
  localparam int GEN_HOT = 2;
  localparam int ONE_MS = 480_000;

  typedef crn_tb_pkg::cfg_t cfg_t;
  typedef crn_sched_pkg::policy_t policy_t;

  longint unsigned rng;
  int              seed;
  cfg_t            cfg;
  policy_t         policy;
  bit              page_close;
  bit              engine_rst_set;
  bit              sched_rst_set;
  bit              rate_random;
  int              rate_min;
  int              rate_span;

  initial begin
    engine_rst_set = 1'b0;
    sched_rst_set  = 1'b0;
    engine_rst_n   = 1'b0;
    sched_rst_n    = 1'b0;
    rate_2x        = '0;
    rate_random    = 1'b0;
    rate_min       = 2_000;
    rate_span      = 40_000;
  end

  // The resets are read by combinational logic of both blocks and of the
  // checkers, so they change only at the rising edge
  always @(posedge clk) begin
    engine_rst_n <= engine_rst_set;
    sched_rst_n  <= sched_rst_set;
  end

  // ---------------------------------------------------------------------------
  // Basic steps
  // ---------------------------------------------------------------------------
  task automatic cyc(input int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic int rnd(input int n);
    rng = crn_tb_pkg::rng_step(rng);
    return crn_tb_pkg::rng_pick(rng, n);
  endfunction

  function automatic int now();
    return u_sys.cycle;
  endfunction

  function automatic void fail(input string msg);
    u_sys.fail(msg);
  endfunction

  function automatic void require(input bit ok, input string what);
    if (!ok) fail({"the case of the test did not happen: ", what});
  endfunction

  task automatic engine_wr(input logic [11:0] addr, input logic [31:0] data);
    crn_tb.u_apb.write(addr, data);
  endtask

  task automatic engine_rd(input logic [11:0] addr, output logic [31:0] data);
    crn_tb.u_apb.read(addr, data);
  endtask

  task automatic sched_wr(input logic [11:0] addr, input logic [31:0] data);
    crn_sched_tb.u_apb.write(addr, data);
  endtask

  task automatic sched_rd(input logic [11:0] addr, output logic [31:0] data);
    crn_sched_tb.u_apb.read(addr, data);
  endtask

  // ---------------------------------------------------------------------------
  // Programming
  // ---------------------------------------------------------------------------
  // Pairing rule of the scheduler specification (section 7.6): TRAS + TRP and
  // TRC within the engine's TVRR, TRC at least TRK_ACT_SPACING
  function automatic void check_pairing();
    crn_sched_pkg::timing_t t;
    t = crn_sched_tb.timing;
    if ((int'(t.tras) + int'(t.trp) > cfg.tvrr) || (int'(t.trc) > cfg.tvrr) ||
        (int'(t.trc) < crn_tb_pkg::ACT_SPACING)) begin
      fail($sformatf("timing values break the pairing rule: TRAS %0d TRP %0d TRC %0d TVRR %0d", t.tras,
                     t.trp, t.trc, cfg.tvrr));
    end
  endfunction

  task automatic program_engine_cfg();
    engine_wr(crn_tb_pkg::A_TREFI, crn_tb_pkg::cfg_word(cfg, crn_tb_pkg::A_TREFI));
    engine_wr(crn_tb_pkg::A_TRFC, crn_tb_pkg::cfg_word(cfg, crn_tb_pkg::A_TRFC));
    engine_wr(crn_tb_pkg::A_TRFM, crn_tb_pkg::cfg_word(cfg, crn_tb_pkg::A_TRFM));
    engine_wr(crn_tb_pkg::A_TVRR, crn_tb_pkg::cfg_word(cfg, crn_tb_pkg::A_TVRR));
    engine_wr(crn_tb_pkg::A_CREDIT, crn_tb_pkg::cfg_word(cfg, crn_tb_pkg::A_CREDIT));
    engine_wr(crn_tb_pkg::A_MODE, crn_tb_pkg::cfg_word(cfg, crn_tb_pkg::A_MODE));
    engine_wr(crn_tb_pkg::A_RAA_TH, crn_tb_pkg::cfg_word(cfg, crn_tb_pkg::A_RAA_TH));
    engine_wr(crn_tb_pkg::A_RAA_DEC, crn_tb_pkg::cfg_word(cfg, crn_tb_pkg::A_RAA_DEC));
    engine_wr(crn_tb_pkg::A_TRK_CFG, crn_tb_pkg::cfg_word(cfg, crn_tb_pkg::A_TRK_CFG));
    engine_wr(crn_tb_pkg::A_ROW_MAX, crn_tb_pkg::cfg_word(cfg, crn_tb_pkg::A_ROW_MAX));
  endtask

  task automatic program_sched();
    sched_wr(crn_sched_tb_pkg::A_POLICY0, crn_sched_tb_pkg::policy_word(policy, 0));
    sched_wr(crn_sched_tb_pkg::A_POLICY1, crn_sched_tb_pkg::policy_word(policy, 1));
    sched_wr(crn_sched_tb_pkg::A_POLICY2, crn_sched_tb_pkg::policy_word(policy, 2));
    sched_wr(crn_sched_tb_pkg::A_RANK_EN, 32'hF);
    sched_wr(crn_sched_tb_pkg::A_CTRL, {30'b0, page_close, 1'b1});
  endtask

  task automatic wait_sched_known();
    int  limit;
    bit  known;
    limit = now() + crn_sched_pkg::START_WAIT + 400;
    forever begin
      known = 1'b1;
      for (int r = 0; r < RANKS; r++) if (crn_sched_tb.u_dram.unknown[r]) known = 1'b0;
      if (known) break;
      if (now() > limit) fail("the scheduler sent no start PREab to some rank");
      cyc(1);
    end
    cyc(int'(crn_sched_tb.timing.trp) + 2);
  endtask

  task automatic wait_engine_started(input int timeout);
    int limit;
    bit done;
    limit = now() + timeout;
    forever begin
      done = 1'b1;
      for (int r = 0; r < RANKS; r++) begin
        if ((crn_tb.u_model.state[r] != crn_tb_pkg::S_ACTIVE) || crn_tb.u_model.start_pend[r]) done = 1'b0;
      end
      if (done) break;
      if (now() > limit) fail("the engine's ranks did not start in time");
      cyc(1);
    end

    // The start refresh's slots reach the balance after its handshake
    cyc(4);
  endtask

  // Both blocks reset together, the scheduler's ranks known before the
  // engine's ranks are enabled, so that the engine's start refresh meets a
  // scheduler that can serve it
  task automatic start();
    check_pairing();
    crn_sched_tb.u_front.rank_en = 4'hF;
    @(posedge clk);
    engine_rst_set = 1'b0;
    sched_rst_set  = 1'b0;
    cyc(8);
    engine_rst_set = 1'b1;
    sched_rst_set  = 1'b1;
    cyc(2);
    program_sched();
    program_engine_cfg();
    wait_sched_known();
    engine_wr(crn_tb_pkg::A_RANK_EN, 32'hF);
    wait_engine_started(4_000);
  endtask

  // ---------------------------------------------------------------------------
  // Traffic and rate
  // ---------------------------------------------------------------------------
  task automatic traffic(input int rd_permille, input int wr_permille, input logic [3:0] ranks,
                         input int rows);
    crn_sched_tb.u_front.gen_kind         = '{rd_permille > 0 ? GEN_RANDOM : GEN_OFF,
                                              wr_permille > 0 ? GEN_RANDOM : GEN_OFF};
    crn_sched_tb.u_front.arrival_permille = '{rd_permille, wr_permille};
    crn_sched_tb.u_front.rank_mask        = ranks;
    crn_sched_tb.u_front.row_count        = rows;
  endtask

  initial begin : rate_process
    int wait_len;
    int r;
    forever begin
      wait (rate_random);
      wait_len = rate_min + rnd(rate_span);
      repeat (wait_len) @(posedge clk);
      r = rnd(RANKS);
      if (rate_random) rate_2x[r] <= ~rate_2x[r];
    end
  end

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  task automatic wait_front_idle(input int timeout);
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

  task automatic print_engine();
    for (int r = 0; r < RANKS; r++) begin
      $display(
          "engine: rank %0d state %0d earned %0d + start %0d = issued %0d + owed %0d | REFab %0d REFsb %0d rounds %0d RFMab %0d RFMsb %0d VRR %0d urgent %0d | SR entries %0d aborts %0d",
          r, crn_tb.u_model.state[r], crn_tb.u_model.earned[r], crn_tb.u_model.start_credit[r],
          crn_tb.u_model.issued[r], crn_tb.u_model.owed[r], crn_tb.u_chk.n_refab[r],
          crn_tb.u_chk.n_refsb[r], crn_tb.u_chk.n_rounds[r], crn_tb.u_chk.n_rfmab[r],
          crn_tb.u_chk.n_rfmsb[r], crn_tb.u_chk.n_vrr[r], crn_tb.u_chk.n_urgent_hs[r],
          crn_tb.u_model.sr_entries[r], crn_tb.u_model.sr_aborts[r]);
    end
    $display("engine: max RAA %0d, max refresh-blocked banks of a per-bank rank %0d, register reads compared %0d",
             crn_tb.u_model.max_raa, crn_tb.u_chk.max_soft_blocked, crn_tb.u_model.reg_checks);
    $display("engine: REFsb set choices checked %0d, on a set with no pending bank %0d",
             crn_tb.u_chk.n_choice_checked, crn_tb.u_chk.n_choice_clean);
  endtask

  task automatic print_sched();
    $display("scheduler: front end accepted %0d reads %0d writes, discarded %0d, max queued %0d %0d",
             crn_sched_tb.u_front.n_accept[RD], crn_sched_tb.u_front.n_accept[WR],
             crn_sched_tb.u_front.n_discarded, crn_sched_tb.u_front.max_out[RD],
             crn_sched_tb.u_front.max_out[WR]);
    $display("scheduler: checks %0d timing rules, %0d read data compares, %0d pending_banks cycles, %0d rank_closed",
             crn_sched_tb.u_dram.n_rule_checks, crn_sched_tb.u_dram.n_read_compares,
             crn_sched_tb.u_front.n_pending_checks, crn_sched_tb.u_dram.n_rank_closed_checks);
    for (int r = 0; r < RANKS; r++) begin
      $display("power: rank %0d self-refresh entries %0d aborts %0d, %0d cycles in self-refresh, owed at request up to %0d",
               r, u_power.n_entries[r], u_power.n_aborts[r], u_power.sr_cycles[r], u_power.max_owed_req[r]);
    end
  endtask

  // The engine's ERR_STATUS read is compared with its reference model by the
  // model itself; the scheduler's is compared here with the figures
  // monitor's urgent count
  task automatic finish(input logic [5:0] engine_allowed);
    logic [31:0] d;
    int          limit;
    rate_random = 1'b0;
    u_power.auto_mask = '0;
    crn_sched_tb.u_front.stop_generators();
    limit = now() + 40_000;
    while (!u_power.all_idle()) begin
      if (now() > limit) fail("the power manager never became idle");
      cyc(1);
    end
    wait_front_idle(40_000);
    u_figures.measuring = 1'b0;
    cyc(20);
    engine_rd(crn_tb_pkg::A_ERR_STATUS, d);
    if ((d[5:0] & ~engine_allowed) != 6'h0) begin
      fail($sformatf("engine ERR_STATUS 0x%02h, allowed 0x%02h", d[5:0], engine_allowed));
    end
    for (int r = 0; r < RANKS; r++) engine_rd(crn_tb_pkg::A_RANK_STATUS + 12'(r * crn_tb_pkg::RANK_STRIDE), d);
    sched_rd(crn_sched_tb_pkg::A_ERR_STATUS, d);
    if ((d[1:0] != 2'b00) || d[3]) fail($sformatf("scheduler ERR_STATUS 0x%0h", d[3:0]));
    if (u_figures.sched_late_certain && !d[2]) begin
      fail("scheduler URGENT_LATE not raised for a request urgent past T_URGENT_MAX");
    end
    if (!u_figures.sched_late_possible && d[2]) begin
      fail("scheduler URGENT_LATE raised, but no request was urgent for T_URGENT_MAX cycles");
    end
    sched_rd(crn_sched_tb_pkg::A_STATUS, d);
    if ((d[21:16] != 0) || (d[13:8] != 0)) fail($sformatf("scheduler STATUS 0x%08h, queues not empty", d));
    crn_sched_tb.u_ref.final_check();
    if ((crn_sched_tb.u_dram.errors != 0) || (crn_sched_tb.u_front.errors != 0) ||
        (crn_sched_tb.u_ref.errors != 0)) begin
      fail($sformatf("errors: DRAM model %0d, front end %0d, reference model %0d",
                     crn_sched_tb.u_dram.errors, crn_sched_tb.u_front.errors,
                     crn_sched_tb.u_ref.errors));
    end
    print_engine();
    print_sched();
    u_figures.report();
    u_sys.pass();
  endtask

  `include "crn_sys_tb_cases.svh"

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng        = crn_tb_pkg::rng_seed(seed, 21);
    cfg        = crn_tb_pkg::cfg_reset();
    cfg.tvrr   = 24;
    cfg.trk_en = int'(TRACKER_EN);
    policy     = crn_sched_pkg::POLICY_RESET;
    page_close = 1'b0;
    cyc(2);
    case (u_sys.test_name)
      "rand_ab":        t_random(1'b0);
      "rand_pb":        t_random(1'b1);
      "vrr_ceiling":    t_vrr_ceiling();
      "reset_engine":   t_reset_engine();
      "reset_sched":    t_reset_sched();
      "sr_full_credit": t_sr_full_credit();
      "mmt_commit":     t_mmt_commit();
      "late_kill":      t_late_kill();
      default:          fail($sformatf("unknown test %s", u_sys.test_name));
    endcase
  end

endmodule
