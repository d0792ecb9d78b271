// =============================================================================
// crn_sys_tb_cases.svh : random and directed system test cases
// =============================================================================

// ---------------------------------------------------------------------------
// rand_ab, rand_pb: 1 ms of random reads and writes with rate switches
// ---------------------------------------------------------------------------
task automatic t_random(input bit per_bank);
  u_sys.watchdog_limit = ONE_MS + 100_000;
  cfg.ref_per_bank     = int'(per_bank);
  page_close           = per_bank;

  // In all-bank mode low RAA thresholds bring RFM commands and ceiling
  // blocks into the traffic. Per-bank mode keeps the reset values, under
  // which its figures are reported.
  if (!per_bank) begin
    cfg.raa_imt = 8;
    cfg.raa_mmt = 24;
    cfg.ref_dec = 8;
    cfg.rfm_dec = 8;
  end
  rate_2x <= 4'(rnd(16));
  start();

  traffic(300, 180, 4'hF, 32);
  crn_sched_tb.u_front.burst_on_mean  = 3_000;
  crn_sched_tb.u_front.burst_off_mean = 600;
  u_power.auto_mean      = 200_000;
  u_power.abort_permille = 200;
  u_power.auto_mask      = 4'hF;
  rate_random            = 1'b1;
  u_figures.clear();
  u_figures.measuring = 1'b1;
  cyc(ONE_MS);

  require(u_figures.n_rate_switch > 0, "a rate switch");
  finish(6'h0);
endtask

// ---------------------------------------------------------------------------
// vrr_ceiling: a VRR handshaken while its reservation blocks its bank (S4)
// ---------------------------------------------------------------------------
// One bank of rank 0 takes a stream of row misses, so its count climbs by
// one ACT per tRC. A VRR that becomes eligible four below the ceiling then
// waits for MAINT_DEFER behind the queued reads, and the next ACTs bring
// the count to one below the ceiling, where the reservation blocks the bank.
task automatic t_vrr_ceiling();
  int limit;
  if (!TRACKER_EN) fail("vrr_ceiling runs in the tracker build only");
  u_sys.watchdog_limit = 90_000;
  cfg.trk_en           = 1;
  cfg.raa_imt          = 40;
  cfg.raa_mmt          = 48;
  cfg.rfm_dec          = 8;
  cfg.ref_dec          = 16;
  cfg.trk_period       = 16;
  cfg.trk_gap          = 0;
  cfg.blast_radius     = 1;
  policy.maint_defer   = 8'd255;
  policy.hit_cap       = 6'd1;
  page_close           = 1'b1;
  start();

  crn_sched_tb.u_front.hot_list.delete();
  for (int k = 0; k < 3; k++) begin
    crn_sched_tb.u_front.hot_list.push_back(crn_sched_tb_pkg::make_addr(0, 0, 0, 1000 * (k + 1), 0));
  end
  crn_sched_tb.u_front.hot_random          = 1'b0;
  crn_sched_tb.u_front.gen_kind            = '{GEN_HOT, GEN_RANDOM};
  crn_sched_tb.u_front.arrival_permille    = '{1000, 100};
  crn_sched_tb.u_front.rank_mask           = 4'hF;
  crn_sched_tb.u_front.row_count           = 16;
  u_figures.clear();
  u_figures.measuring = 1'b1;

  limit = now() + 70_000;
  while ((u_figures.n_vrr_reserved < 4) && (now() < limit)) cyc(100);
  $display("vrr_ceiling: %0d VRR handshakes to a bank blocked by the reservation, %0d by a hold",
           u_figures.n_vrr_reserved, u_figures.n_vrr_held);
  require(u_figures.n_vrr_reserved > 0, "a VRR handshaken with its bank blocked by the reservation");
  finish(6'h0);
endtask

// ---------------------------------------------------------------------------
// reset_engine: the engine alone reset twice under traffic
// ---------------------------------------------------------------------------
task automatic engine_reset_pulse(input int length);
  int sweeps;
  sweeps = crn_tb.u_apb.sweeps_done;
  @(posedge clk);
  engine_rst_set = 1'b0;
  cyc(length);
  engine_rst_set = 1'b1;

  // The engine's requester reads every register from the first cycle after
  // the reset, while the scheduler goes on with its traffic
  program_engine_cfg();
  require(crn_tb.u_apb.sweeps_done > sweeps, "a register sweep from the first cycle after the engine reset");
  engine_wr(crn_tb_pkg::A_RANK_EN, 32'hF);
  wait_engine_started(6_000);
endtask

task automatic wait_handshake(input int cmd, input int timeout, output int at);
  int limit;
  limit = now() + timeout;
  forever begin
    @(posedge clk);
    if (u_sys.req_valid && u_sys.req_ready && (int'(u_sys.req_cmd) == cmd)) begin
      at = now() - 1;
      break;
    end
    if (now() > limit) fail($sformatf("no handshake of command %0d in %0d cycles", cmd, timeout));
  end
endtask

task automatic wait_request_waiting(input int timeout);
  int limit;
  limit = now() + timeout;
  while (!(u_sys.req_valid && !u_sys.req_ready)) begin
    if (now() > limit) fail("no maintenance request waited");
    @(posedge clk);
  end
endtask

task automatic t_reset_engine();
  int at;
  u_sys.watchdog_limit = 60_000;
  start();
  traffic(300, 150, 4'hF, 32);
  u_figures.clear();
  u_figures.measuring = 1'b1;
  cyc(5_000 + rnd(2_000));

  // A request waiting at the port is withdrawn by the reset
  wait_request_waiting(10_000);
  engine_reset_pulse(2 + rnd(8));
  cyc(6_000);

  // Reset in the cycle after a REFab handshake, inside its window
  wait_handshake(crn_tb_pkg::C_REFAB, 10_000, at);
  engine_reset_pulse(2 + rnd(8));
  cyc(6_000);
  finish(6'h0);
endtask

// ---------------------------------------------------------------------------
// reset_sched: the scheduler and its front end reset twice under traffic
// ---------------------------------------------------------------------------
// A maintenance request waiting at the reset is served only after the start
// PREab, START_WAIT later, so the engine may raise URGENT_LATE (scheduler
// specification, section 9).
task automatic sched_reset_pulse(input int length);
  int first_rd;
  int first_wr;
  first_rd = crn_sched_tb.u_front.n_first_cycle_valid[RD];
  first_wr = crn_sched_tb.u_front.n_first_cycle_valid[WR];
  @(posedge clk);
  sched_rst_set = 1'b0;
  cyc(length);

  // A read presented through the reset is valid in the first cycle after it,
  // and an APB read has its setup phase in that cycle
  crn_sched_tb.u_front.push(RD, crn_sched_tb_pkg::make_addr(rnd(RANKS), rnd(8), rnd(4), rnd(32), rnd(128)));
  @(negedge clk);
  sched_rst_set = 1'b1;
  crn_sched_tb.u_apb.expect_read(crn_sched_tb_pkg::A_ID, crn_sched_pkg::SCHED_ID, '1);
  require(crn_sched_tb.u_front.n_first_cycle_valid[RD] + crn_sched_tb.u_front.n_first_cycle_valid[WR] >
          first_rd + first_wr, "a request valid in the first cycle after the scheduler reset");
  program_sched();
  wait_sched_known();
endtask

task automatic t_reset_sched();
  int at;
  u_sys.watchdog_limit = 60_000;
  start();
  traffic(300, 150, 4'hF, 32);
  u_figures.clear();
  u_figures.measuring = 1'b1;
  cyc(5_000 + rnd(2_000));

  wait_request_waiting(10_000);
  sched_reset_pulse(2 + rnd(8));
  cyc(6_000);

  // Reset in the cycle after a REFab handshake (design review S5)
  wait_handshake(crn_tb_pkg::C_REFAB, 10_000, at);
  sched_reset_pulse(1);
  cyc(6_000);
  finish(6'h20);
endtask

// ---------------------------------------------------------------------------
// sr_full_credit: self-refresh requested with postponed credit owed
// ---------------------------------------------------------------------------
// The scheduler holds a non-urgent request back for MAINT_DEFER cycles at
// most, so credit builds up only where the engine postpones on its own: in
// per-bank mode with work pending in every set, up to DUE_LEVEL.
task automatic wait_due(input int r, input int timeout);
  int limit;
  limit = now() + timeout;
  while (crn_tb.u_model.owed[r] < crn_tb.u_model.due_level(r)) begin
    if (now() > limit) fail($sformatf("rank %0d never reached DUE_LEVEL (owed %0d)", r, crn_tb.u_model.owed[r]));
    cyc(1);
  end
endtask

task automatic wait_power_idle(input int timeout);
  int limit;
  limit = now() + timeout;
  while (!u_power.all_idle()) begin
    if (now() > limit) fail("the power manager did not finish its self-refresh");
    cyc(1);
  end
endtask

task automatic t_sr_full_credit();
  u_sys.watchdog_limit = 120_000;
  cfg.ref_per_bank     = 1;
  page_close           = 1'b1;
  rate_2x <= 4'hF;
  start();
  traffic(700, 300, 4'b0010, 64);
  u_figures.clear();
  u_figures.measuring = 1'b1;

  // One rank
  wait_due(1, 30_000);
  $display("sr_full_credit: rank 1 self-refresh requested with owed %0d (DUE_LEVEL %0d, FORCE_LEVEL %0d)",
           crn_tb.u_model.owed[1], crn_tb.u_model.due_level(1), crn_tb.u_model.active[1].force_level);
  u_power.enter(1, 2_000 + rnd(2_000), -1);
  wait_power_idle(30_000);
  require(u_power.n_entries[1] == 1, "rank 1 in self-refresh");

  // Two ranks at once
  traffic(700, 300, 4'b1100, 64);
  wait_due(2, 30_000);
  wait_due(3, 30_000);
  $display("sr_full_credit: ranks 2 and 3 self-refresh requested with owed %0d and %0d",
           crn_tb.u_model.owed[2], crn_tb.u_model.owed[3]);
  u_power.enter(2, 2_000, -1);
  u_power.enter(3, 2_500, -1);
  wait_power_idle(30_000);
  require((u_power.n_entries[2] == 1) && (u_power.n_entries[3] == 1), "ranks 2 and 3 in self-refresh");
  traffic(300, 150, 4'hF, 32);
  cyc(3_000);
  finish(6'h0);
endtask

// ---------------------------------------------------------------------------
// mmt_commit: a commit lowers RAA_MMT below live counts under traffic
// ---------------------------------------------------------------------------
// A first commit raises RAA_IMT far above the counts, so four hammered banks
// of rank 0, one per set, climb with no RFM. A second commit lowers RAA_MMT
// far below them. The banks are blocked from the second cycle after the load
// while the scheduler still holds work for them (the late kill), and only
// RFMs bring them back under the ceiling. The banks are spaced evenly,
// because the front end walks up from a random bank to the next one in its
// mask.
localparam logic [31:0] MMT_HOT_BANKS   = 32'h0804_0201;
localparam int          MMT_HIGH_IMT    = 512;
localparam int          MMT_HIGH_MMT    = 640;
localparam int          MMT_LOW_IMT     = 48;
localparam int          MMT_LOW_MMT     = 64;
localparam int          MMT_HAMMER_DEC  = 8;
localparam int          MMT_LOW_RFM_DEC = 32;

function automatic int lowest_hot_count();
  int low;
  low = 1023;
  for (int b = 0; b < BANKS; b++) begin
    if (MMT_HOT_BANKS[b] && (crn_tb.u_model.raa[b] < low)) low = crn_tb.u_model.raa[b];
  end
  return low;
endfunction

task automatic wait_counts_below(input int level, input int timeout);
  int  limit;
  bit  below;
  limit = now() + timeout;
  forever begin
    below = 1'b1;
    for (int b = 0; b < RANKS * BANKS; b++) if (crn_tb.u_model.raa[b] >= level) below = 1'b0;
    if (below) break;
    if (now() > limit) fail($sformatf("RAA counts not all below %0d in %0d cycles", level, timeout));
    cyc(1);
  end
endtask

task automatic wait_commit_loaded(input int timeout);
  int limit;
  bit loaded;
  limit = now() + timeout;
  forever begin
    loaded = 1'b1;
    for (int r = 0; r < RANKS; r++) if (crn_tb.u_model.active[r].raa_mmt != cfg.raa_mmt) loaded = 1'b0;
    if (loaded) break;
    if (now() > limit) fail($sformatf("commit not loaded in %0d cycles", timeout));
    cyc(1);
  end
endtask

task automatic t_mmt_commit();
  int limit;
  int load_at;
  int load_count;
  int load_rises;
  int ceiling_hits;
  int ceiling_banks;
  int written_at;
  int max_hot;
  int hammer_at;
  bit seen;
  bit above;
  logic [31:0] hot_blocked_q;
  u_sys.watchdog_limit = 60_000;
  page_close           = 1'b1;
  start();

  // Start drain at the reset thresholds
  wait_counts_below(cfg.raa_imt, 20_000);

  // Hammer set: no RFM below RAA_IMT, small decrements
  cfg.raa_imt = MMT_HIGH_IMT;
  cfg.raa_mmt = MMT_HIGH_MMT;
  cfg.ref_dec = MMT_HAMMER_DEC;
  cfg.rfm_dec = MMT_HAMMER_DEC;
  engine_wr(crn_tb_pkg::A_RAA_TH, crn_tb_pkg::cfg_word(cfg, crn_tb_pkg::A_RAA_TH));
  engine_wr(crn_tb_pkg::A_RAA_DEC, crn_tb_pkg::cfg_word(cfg, crn_tb_pkg::A_RAA_DEC));
  engine_wr(crn_tb_pkg::A_CTRL, 32'h1);
  wait_commit_loaded(2_000);
  cfg.rfm_dec = MMT_LOW_RFM_DEC;
  engine_wr(crn_tb_pkg::A_RAA_DEC, crn_tb_pkg::cfg_word(cfg, crn_tb_pkg::A_RAA_DEC));

  // Row misses to the four banks
  traffic(900, 100, 4'h1, 1024);
  crn_sched_tb.u_front.bank_mask = MMT_HOT_BANKS;
  hammer_at = now();
  limit     = now() + 25_000;
  while (lowest_hot_count() < MMT_LOW_MMT + 2 * MMT_LOW_RFM_DEC) begin
    if (now() > limit) fail($sformatf("hot counts reached only %0d", lowest_hot_count()));
    cyc(1);
  end

  // Lowering commit, watched in every cycle from the threshold write. The
  // mask follows the new ceiling once the model's previous-cycle RAA_MMT
  // is the new one.
  cfg.raa_imt = MMT_LOW_IMT;
  cfg.raa_mmt = MMT_LOW_MMT;
  u_figures.clear();
  u_figures.measuring = 1'b1;
  written_at = now();
  engine_wr(crn_tb_pkg::A_RAA_TH, crn_tb_pkg::cfg_word(cfg, crn_tb_pkg::A_RAA_TH));
  engine_wr(crn_tb_pkg::A_CTRL, 32'h1);
  seen          = 1'b0;
  load_count    = 0;
  load_rises    = 0;
  ceiling_hits  = 0;
  ceiling_banks = 0;
  max_hot       = 0;
  hot_blocked_q = u_sys.blocked[31:0];
  limit         = now() + 4_000;
  forever begin
    cyc(1);
    if (!seen && (crn_tb.u_model.mmt_prev[0] == MMT_LOW_MMT)) begin
      seen    = 1'b1;
      load_at = crn_tb.u_model.commit_load[0];
      for (int b = 0; b < BANKS; b++) begin
        if (MMT_HOT_BANKS[b] && (crn_tb.u_model.raa[b] >= MMT_LOW_MMT)) begin
          load_count++;
          if (u_sys.blocked[b] && !hot_blocked_q[b] && (crn_sched_tb.u_front.bank_out[b] > 0)) load_rises++;
          if (crn_tb.u_model.raa[b] > max_hot) max_hot = crn_tb.u_model.raa[b];
        end
      end
    end
    if (seen) begin
      above = 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        if (MMT_HOT_BANKS[b] && (crn_tb.u_model.raa[b] >= MMT_LOW_MMT)) begin
          above = 1'b1;
          if (u_sys.blocked[b] && (crn_sched_tb.u_front.bank_out[b] > 0)) begin
            ceiling_hits++;
            ceiling_banks |= 1 << b;
          end
        end
      end
      if (!above) break;
    end
    if (now() > limit) fail("hot banks still at the lowered ceiling 4000 cycles after the commit write");
    hot_blocked_q = u_sys.blocked[31:0];
  end
  $display("mmt_commit: hammer from cycle %0d, RAA_MMT %0d -> %0d, threshold write in cycle %0d, load in cycle %0d, %0d hot banks above the new ceiling at the load (highest %0d), %0d of them newly blocked with queued work",
           hammer_at, MMT_HIGH_MMT, MMT_LOW_MMT, written_at, load_at, load_count, max_hot, load_rises);
  $display("mmt_commit: %0d bank-cycles blocked at the lowered ceiling with queued work, banks 0x%08h, all under it by cycle %0d",
           ceiling_hits, ceiling_banks, now());
  require(load_count > 0, "a hot bank above the lowered ceiling when the commit loaded");
  require(load_rises > 0, "a bank newly blocked by the load while the scheduler held work for it");
  require(ceiling_hits > 0, "a bank blocked by the lowered ceiling while the scheduler held work for it");

  // Hammer under the low ceiling, then drain
  cyc(2_000);
  $display("mmt_commit: blocked bits rising on a closed bank with queued work %0d", u_figures.n_kill_pending);
  finish(6'h0);
endtask

// ---------------------------------------------------------------------------
// late_kill: forced refreshes drain banks with ACTs in flight
// ---------------------------------------------------------------------------
// With FORCE_LEVEL at 1 a refresh is forced as soon as one is owed, and its
// drain blocks the rank's banks from the cycle after it becomes forced
// (Cornet-RFM interface specification, section 4.3), while the scheduler's
// pick still works from the registered mask. An ACT picked in the cycle
// before the drain is dropped by the late kill (scheduler specification,
// section 6.9). The scheduler's reference model sees it at the ports as an
// empty row slot in a cycle in which a row command of a queued entry was
// surely ready, with a blocked bit of such a bank risen since the pick.
task automatic t_late_kill();
  u_sys.watchdog_limit = 200_000;
  cfg.force_level      = 1;
  start();
  traffic(600, 300, 4'hF, 64);
  cyc(60_000);
  $display("late_kill: %0d late kills seen at the ports, %0d empty row slots with a command surely ready and no kill",
           crn_sched_tb.u_ref.late_kills, crn_sched_tb.u_ref.row_idle_unexplained);
  require(crn_sched_tb.u_ref.late_kills > 0, "a late kill of a queued ACT");
  finish(6'h0);
endtask
