// =============================================================================
// crn_tb_tests_acc.sv : activation accounting, RFM and error tests
// =============================================================================

module crn_tb_tests_acc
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

  task automatic start(input cfg_t c, input logic [3:0] ranks);
    crn_tb.u_tests.start(c, ranks);
    crn_tb.u_tests.wait_active(ranks, 2000);
  endtask

  function automatic int mmt_of(input int r);
    return crn_tb.u_model.active[r].raa_mmt;
  endfunction

  // In the tracker build a bank also needs RFM three counts below the lower
  // of the active and shadow RAA_MMT (interface specification, section 5.3)
  function automatic int imt_of(input int r);
    int floor;
    if (!crn_tb.TRACKER_EN) return crn_tb.u_model.active[r].raa_imt;
    floor = crn_tb.u_model.active[r].raa_mmt;
    if (crn_tb.u_model.shadow.raa_mmt < floor) floor = crn_tb.u_model.shadow.raa_mmt;
    floor = (floor > 3) ? floor - 3 : 0;
    return (floor < crn_tb.u_model.active[r].raa_imt) ? floor : crn_tb.u_model.active[r].raa_imt;
  endfunction

  function automatic int raa_of(input int f);
    return crn_tb.u_model.raa[f];
  endfunction

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng = rng_seed(seed, 11);
  end

  // ---------------------------------------------------------------------------
  // Check controls and statistics
  // ---------------------------------------------------------------------------
  bit cause_en;
  bit rfm_need_en;
  int n_ceiling_attempt;
  int n_cause_checks;
  int n_coalesced;
  int n_rfm_hs;
  int n_rfm_urgent_hs;
  int n_rfm_presented;
  int n_ceiling_raise_checks;
  int hs_ref                 [     RANKS];
  int hs_rfm                 [     RANKS];
  int hs_vrr                 [     RANKS];
  int last_rfm_hs            [FLAT_BANKS];
  int last_urgent_rfm        [FLAT_BANKS];
  int mine_last_act          [FLAT_BANKS];
  int need_seen              [     RANKS] [SETS];
  int mmt_prev               [     RANKS];

  initial begin
    cause_en               = 1'b0;
    rfm_need_en            = 1'b0;
    n_ceiling_attempt      = 0;
    n_cause_checks         = 0;
    n_coalesced            = 0;
    n_rfm_hs               = 0;
    n_rfm_urgent_hs        = 0;
    n_rfm_presented        = 0;
    n_ceiling_raise_checks = 0;
    for (int r = 0; r < RANKS; r++) begin
      hs_ref[r]   = 0;
      hs_rfm[r]   = 0;
      hs_vrr[r]   = 0;
      mmt_prev[r] = 0;
      for (int s = 0; s < SETS; s++) need_seen[r][s] = -100;
    end
    for (int f = 0; f < FLAT_BANKS; f++) begin
      last_rfm_hs[f]     = -1000;
      last_urgent_rfm[f] = -1000;
      mine_last_act[f]   = -1000;
    end
  end

  // ---------------------------------------------------------------------------
  // Rule-breaking ACTs of this cycle (section 5.1)
  // ---------------------------------------------------------------------------
  logic [FLAT_BANKS-1:0] act_break;
  logic [FLAT_BANKS-1:0] ceil_hit;
  int                    c_flat;
  int                    c_rank;
  int                    c_floor;

  always_comb begin
    act_break = '0;
    ceil_hit  = '0;
    c_flat    = 0;
    c_rank    = 0;
    c_floor   = 0;
    for (int l = 0; l < LANES; l++) begin
      if (crn_tb.act_valid[l]) begin
        c_flat = int'(crn_tb.act_rank[l]) * BANKS + int'(crn_tb.act_bank[l]);
        c_rank = int'(crn_tb.act_rank[l]);
        if (crn_tb.blocked[c_flat]) act_break[c_flat] = 1'b1;
        if (crn_tb.cycle - mine_last_act[c_flat] < ACT_SPACING) act_break[c_flat] = 1'b1;
        if ((crn_tb.u_model.state[c_rank] == S_DISABLED) ||
            (crn_tb.u_model.state[c_rank] == S_SELF_REFRESH))
          act_break[c_flat] = 1'b1;
        if ((l == 1) && crn_tb.act_valid[0] && (crn_tb.act_rank[0] == crn_tb.act_rank[1])) begin
          act_break[c_flat] = 1'b1;
        end
      end
    end
    for (int f = 0; f < FLAT_BANKS; f++) begin
      c_rank  = f >> $clog2(BANKS);
      c_floor = mmt_of(c_rank);
      if (mmt_prev[c_rank] < c_floor) c_floor = mmt_prev[c_rank];
      ceil_hit[f] = crn_tb.rst_n && !act_break[f] && (raa_of(f) >= c_floor) &&
          ((crn_tb.u_model.state[c_rank] == S_ACTIVE) || (crn_tb.u_model.state[c_rank] == S_SETTLING
           ) || (crn_tb.u_model.state[c_rank] == S_SELF_REFRESH));
    end
  end

  // ---------------------------------------------------------------------------
  // Ceiling assertion (section 5.3)
  // ---------------------------------------------------------------------------
  // A count at or above the RAA_MMT in force in this or the previous cycle,
  // with no rule-breaking ACT to the bank, is not raised in the next cycle.
  // A rank that leaves the counting states is left out, because DISABLED and
  // OPENING hold every count at the ceiling.
  function automatic bit counting_state(input int st);
    return (st == S_ACTIVE) || (st == S_SETTLING) || (st == S_SELF_REFRESH);
  endfunction

  int raa_last[FLAT_BANKS];

  always @(posedge crn_tb.clk) begin
    for (int f = 0; f < FLAT_BANKS; f++) raa_last[f] <= crn_tb.u_model.raa[f];
  end

  for (genvar f = 0; f < FLAT_BANKS; f++) begin : g_ceiling
    a_ceiling :
    assert property (@(posedge crn_tb.clk) disable iff (!crn_tb.rst_n)
        ceil_hit[f] |=> (!counting_state(
        crn_tb.u_model.state[f/BANKS]
    ) || (crn_tb.u_model.raa[f] <= raa_last[f])))
    else
      crn_tb.fail($sformatf(
                  "rank %0d bank %0d count raised at the ceiling to %0d",
                  f / BANKS,
                  f % BANKS,
                  crn_tb.u_model.raa[f]
                  ));
  end

  // ---------------------------------------------------------------------------
  // Cycle checks
  // ---------------------------------------------------------------------------
  int k_rank;
  int k_flat;
  int k_hits;
  bit k_need;
  bit k_hs;
  bit k_quiet_rank[RANKS];

  always @(posedge crn_tb.clk) begin : step
    if (!crn_tb.rst_n) begin
      for (int r = 0; r < RANKS; r++) begin
        hs_ref[r] <= 0;
        hs_rfm[r] <= 0;
        hs_vrr[r] <= 0;
        for (int s = 0; s < SETS; s++) need_seen[r][s] <= -100;
      end
    end else begin
      k_hs = crn_tb.req_valid && crn_tb.req_ready;

      // Handshake counts and RFM coverage
      if (k_hs) begin
        k_rank = int'(crn_tb.req_rank);
        if (cmd_is_ref(int'(crn_tb.req_cmd))) hs_ref[k_rank] <= hs_ref[k_rank] + 1;
        if (int'(crn_tb.req_cmd) == C_VRR) hs_vrr[k_rank] <= hs_vrr[k_rank] + 1;
        if (cmd_is_rfm(int'(crn_tb.req_cmd))) begin
          hs_rfm[k_rank] <= hs_rfm[k_rank] + 1;
          n_rfm_hs <= n_rfm_hs + 1;
          if (crn_tb.req_urgent) n_rfm_urgent_hs <= n_rfm_urgent_hs + 1;
          k_hits = 0;
          for (int b = 0; b < BANKS; b++) begin
            if (crn_tb.req_banks[b]) begin
              k_flat = k_rank * BANKS + b;
              last_rfm_hs[k_flat] <= crn_tb.cycle;
              if (crn_tb.req_urgent) last_urgent_rfm[k_flat] <= crn_tb.cycle;
              if (raa_of(k_flat) >= imt_of(k_rank)) k_hits++;
            end
          end
          if (k_hits >= 2) n_coalesced <= n_coalesced + 1;
        end
      end

      // Sets that need RFM, and every RFM presented must cover one
      for (int r = 0; r < RANKS; r++) begin
        for (int s = 0; s < SETS; s++) begin
          k_need = 1'b0;
          for (int g = 0; g < BANKS / SETS; g++) begin
            if (raa_of(r * BANKS + g * SETS + s) >= imt_of(r)) k_need = 1'b1;
          end
          if (k_need) need_seen[r][s] <= crn_tb.cycle;
        end
      end
      if (rfm_need_en && crn_tb.req_valid && cmd_is_rfm(int'(crn_tb.req_cmd))) begin
        k_rank = int'(crn_tb.req_rank);
        k_need = 1'b0;
        for (int s = 0; s < SETS; s++) begin
          if ((crn_tb.req_cmd == 3'(C_RFMAB)) || crn_tb.req_banks[s]) begin
            if (need_seen[k_rank][s] >= crn_tb.cycle - 2) k_need = 1'b1;
            for (int g = 0; g < BANKS / SETS; g++) begin
              if (raa_of(k_rank * BANKS + g * SETS + s) >= imt_of(k_rank)) k_need = 1'b1;
            end
          end
        end
        n_rfm_presented <= n_rfm_presented + 1;
        if (!k_need) begin
          crn_tb.fail($sformatf(
                      "%s banks %08h to rank %0d presented with no covered bank at RAA_IMT %0d",
                      cmd_name(
                          int'(crn_tb.req_cmd)
                      ),
                      crn_tb.req_banks,
                      k_rank,
                      imt_of(
                          k_rank
                      )
                      ));
        end
      end

      // A bank with queued ACTs that one more ACT would take past the
      // ceiling is blocked
      for (int f = 0; f < FLAT_BANKS; f++) begin
        k_rank = f >> $clog2(BANKS);
        if ((crn_tb.u_sched.queue[f] > 0) && (crn_tb.u_model.state[k_rank] == S_ACTIVE) && (raa_of(
                f
            ) + 1 > mmt_of(
                k_rank
            ))) begin
          n_ceiling_attempt <= n_ceiling_attempt + 1;
          if (!crn_tb.blocked[f]) begin
            crn_tb.fail($sformatf(
                        "rank %0d bank %0d with ACTs queued at count %0d, ceiling %0d, not blocked",
                        k_rank,
                        f % BANKS,
                        raa_of(
                            f
                        ),
                        mmt_of(
                            k_rank
                        )
                        ));
          end
        end
      end

      // A bank blocked below the ceiling needs another cause: a window, the
      // drain of a forced refresh, the rank state or the tracker. Without one, the
      // engine's count is above the model's.
      if (cause_en) begin
        for (int r = 0; r < RANKS; r++) begin
          k_quiet_rank[r] = (crn_tb.u_model.state[r] == S_ACTIVE) &&
              (crn_tb.u_model.last_state_chg[r] < crn_tb.cycle - 3) &&
              !crn_tb.u_model.forced_now(r) && (crn_tb.u_model.last_forced[r] < crn_tb.cycle - 3) &&
              (crn_tb.u_model.last_load[r] < crn_tb.cycle - 2);
        end
        for (int f = 0; f < FLAT_BANKS; f++) begin
          k_rank = f >> $clog2(BANKS);
          if (k_quiet_rank[k_rank] && crn_tb.blocked[f] && !crn_tb.u_chk.win_open(
                  f
              ) && !((dm_state == 2) && (f == dm_bank)) && !crn_tb.u_model.trk_cause(f)) begin
            n_cause_checks <= n_cause_checks + 1;
            if (raa_of(f) < mmt_of(k_rank)) begin
              crn_tb.fail($sformatf(
                          "rank %0d bank %0d blocked with no cause, model count %0d ceiling %0d",
                          k_rank,
                          f % BANKS,
                          raa_of(
                              f
                          ),
                          mmt_of(
                              k_rank
                          )
                          ));
            end
          end
        end
      end

      // ACT history of the lane rules
      for (int l = 0; l < LANES; l++) begin
        if (crn_tb.act_valid[l]) begin
          mine_last_act[int'(crn_tb.act_rank[l])*BANKS+int'(crn_tb.act_bank[l])] <= crn_tb.cycle;
        end
      end
    end
    for (int r = 0; r < RANKS; r++) mmt_prev[r] <= mmt_of(r);
  end

  // Error trace
  logic [5:0] err_seen;
  logic       irq_seen;

  always @(posedge crn_tb.clk) begin
    if (crn_tb.u_model.err != err_seen) begin
      $display("cycle %0d: model ERR_STATUS 0x%02h, irq %0d", crn_tb.cycle, crn_tb.u_model.err,
               crn_tb.irq);
    end
    if (crn_tb.irq !== irq_seen) $display("cycle %0d: irq %0d", crn_tb.cycle, crn_tb.irq);
    err_seen <= crn_tb.u_model.err;
    irq_seen <= crn_tb.irq;
  end

  // ---------------------------------------------------------------------------
  // Scheduler steering
  // ---------------------------------------------------------------------------
  task automatic sched_mode(input int traffic, input logic [3:0] mask, input int arrival,
                            input int ready_mode, input int urgent_mode);
    crn_tb.u_tests.sched_setup(traffic, mask, arrival, ready_mode);
    crn_tb.u_sched.urgent_mode <= urgent_mode;
  endtask

  // Queue demand for a bank, served one ACT per tRC by the scheduler model
  task automatic demand(input int f, input int n);
    crn_tb.u_sched.queue[f] = n;
  endtask

  function automatic int set_of(input int f);
    return (f % BANKS) % SETS;
  endfunction

  task automatic drop_demand();
    for (int f = 0; f < FLAT_BANKS; f++) crn_tb.u_sched.queue[f] = 0;
  endtask

  task automatic expect_err_status(input logic [5:0] expect_err, input string what);
    logic [31:0] d;
    rd(A_ERR_STATUS, d);
    if (d[5:0] != expect_err) begin
      crn_tb.fail($sformatf("%s: ERR_STATUS 0x%02h expected 0x%02h", what, d[5:0], expect_err));
    end
  endtask

  task automatic summary(input string name);
    $display(
        "%s: RFM handshakes %0d (urgent %0d), coalesced %0d, RFMs presented %0d, attempts at the ceiling %0d, cause checks %0d, max RAA %0d",
        name, n_rfm_hs, n_rfm_urgent_hs, n_coalesced, n_rfm_presented, n_ceiling_attempt,
        n_cause_checks, crn_tb.u_model.max_raa);
  endtask

  // ---------------------------------------------------------------------------
  // rfm_hammer, rfm_hammer_rank, rfm_hammer_all
  // ---------------------------------------------------------------------------
  localparam int HAMMER_BANK = 0;
  localparam int HAMMER_RANK = 1;
  localparam int HAMMER_ALL = 2;

  task automatic hammer_phase(input int kind, input bit rfm_ab, input bit per_bank, input int len);
    int rank;
    int bank;
    int attempt0;
    int rfm0;
    int urgent0;
    cfg = crn_tb.u_tests.test_cfg();
    cfg.rfm_all_bank = int'(rfm_ab);
    cfg.ref_per_bank = int'(per_bank);
    // two lanes over 128 banks give each bank one ACT per 64 cycles, fewer
    // than one REF_DEC of 64 per interval takes away
    if (kind == HAMMER_ALL) cfg.ref_dec = 16;
    rank = rnd(RANKS);
    bank = rank * BANKS + rnd(BANKS);
    case (kind)
      HAMMER_BANK: begin
        crn_tb.u_sched.hammer_bank <= bank;
        crn_tb.u_sched.hammer_left <= 1_000_000;
        sched_mode(TRAFFIC_HAMMER, 4'hF, 0, READY_WITHHOLD, URGENT_RANDOM);
      end
      HAMMER_RANK: sched_mode(TRAFFIC_SATURATED, 4'(1 << rank), 0, READY_WITHHOLD, URGENT_RANDOM);
      default:     sched_mode(TRAFFIC_SATURATED, 4'hF, 0, READY_WITHHOLD, URGENT_RANDOM);
    endcase
    start(cfg, 4'hF);
    cause_en    = 1'b1;
    rfm_need_en = 1'b1;
    // the conservative start puts every count at the ceiling, so coverage is
    // counted from a later point
    cyc(5000);
    attempt0 = n_ceiling_attempt;
    rfm0     = n_rfm_hs;
    urgent0  = n_rfm_urgent_hs;
    cyc(len - 5000);
    $display(
        "hammer %s, %s, %s refresh, rank %0d bank %0d: %0d RFM (%0d urgent), %0d attempts at the ceiling",
        (kind == HAMMER_BANK) ? "one bank" : (kind == HAMMER_RANK) ? "one rank" : "all ranks",
        rfm_ab ? "RFMab" : "RFMsb", per_bank ? "per-bank" : "all-bank", rank, bank % BANKS,
        n_rfm_hs - rfm0, n_rfm_urgent_hs - urgent0, n_ceiling_attempt - attempt0);
    if (n_rfm_urgent_hs == urgent0) crn_tb.fail("hammering never reached the ceiling");
    if (n_ceiling_attempt == attempt0) crn_tb.fail("no ACT attempt met the ceiling");
    if (crn_tb.u_model.err != 0) begin
      crn_tb.fail($sformatf("model error bits 0x%02h under hammering", crn_tb.u_model.err));
    end
    expect_err_status(6'h0, "hammer");
    cause_en    = 1'b0;
    rfm_need_en = 1'b0;
    sched_mode(TRAFFIC_IDLE, 4'h0, 0, READY_COOP, URGENT_EXACT);
  endtask

  task automatic t_rfm_hammer();
    crn_tb.watchdog_limit = 200_000;
    hammer_phase(HAMMER_BANK, 1'b0, 1'b0, 50_000);
    hammer_phase(HAMMER_BANK, 1'b1, 1'b0, 50_000);
    hammer_phase(HAMMER_BANK, 1'b0, 1'b1, 50_000);
    summary("rfm_hammer");
    crn_tb.u_tests.finish(6'h0, 4'hF);
  endtask

  task automatic t_rfm_hammer_rank();
    crn_tb.watchdog_limit = 160_000;
    hammer_phase(HAMMER_RANK, 1'b0, 1'b0, 40_000);
    hammer_phase(HAMMER_RANK, 1'b1, 1'b0, 40_000);
    hammer_phase(HAMMER_RANK, 1'b0, 1'b1, 40_000);
    summary("rfm_hammer_rank");
    crn_tb.u_tests.finish(6'h0, 4'hF);
  endtask

  task automatic t_rfm_hammer_all();
    crn_tb.watchdog_limit = 160_000;
    hammer_phase(HAMMER_ALL, 1'b0, 1'b0, 40_000);
    hammer_phase(HAMMER_ALL, 1'b1, 1'b0, 40_000);
    hammer_phase(HAMMER_ALL, 1'b0, 1'b1, 40_000);
    summary("rfm_hammer_all");
    crn_tb.u_tests.finish(6'h0, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // rfm_coalesce
  // ---------------------------------------------------------------------------
  // Several banks of one set (or of every set for RFMab) are hammered
  // together with non-urgent requests withheld, so one RFM at the ceiling
  // finds them all above RAA_IMT. The counts after it are compared at the
  // next ceiling crossing, and an RFM with no covered bank at RAA_IMT fails.
  task automatic coalesce_phase(input bit rfm_ab, input int rfm_dec, input int len);
    int banks [$];
    int set;
    int rank;
    int f;
    int rfm0;
    int co0;
    int limit;
    cfg = crn_tb.u_tests.test_cfg();
    cfg.rfm_all_bank = int'(rfm_ab);
    cfg.rfm_dec = rfm_dec;
    cfg.ref_dec = 0;
    rank = rnd(RANKS);
    set = rnd(SETS);
    banks.delete();
    for (int g = 0; g < BANKS / SETS; g++) begin
      if (rfm_ab) f = rank * BANKS + g * SETS + rnd(SETS);
      else f = rank * BANKS + g * SETS + set;
      if ((banks.size() < 3) || (rnd(2) == 0)) banks.push_back(f);
    end
    sched_mode(TRAFFIC_RANDOM, 4'(1 << rank), 0, READY_WITHHOLD, URGENT_RANDOM);
    start(cfg, 4'(1 << rank));
    cause_en    = 1'b1;
    rfm_need_en = 1'b1;
    limit       = now() + len;
    while (now() < limit) begin
      foreach (banks[i]) demand(banks[i], 50);
      cyc(100);
      if (now() < limit - len + 4000) begin
        rfm0 = n_rfm_hs;
        co0  = n_coalesced;
      end
    end
    drop_demand();
    $display(
        "coalesce %s, RFM_DEC %0d, rank %0d, %0d banks: %0d RFM, %0d with two or more banks at RAA_IMT",
        rfm_ab ? "RFMab" : "RFMsb", rfm_dec, rank, banks.size(), n_rfm_hs - rfm0,
        n_coalesced - co0);
    if (n_coalesced == co0) crn_tb.fail("no RFM cleared two requests at once");
    cyc(200);
    cause_en    = 1'b0;
    rfm_need_en = 1'b0;
    expect_err_status(6'h0, "coalesce");
  endtask

  task automatic t_rfm_coalesce();
    crn_tb.watchdog_limit = 200_000;
    coalesce_phase(1'b0, 192, 35_000);
    coalesce_phase(1'b0, 64, 35_000);
    coalesce_phase(1'b1, 192, 35_000);
    coalesce_phase(1'b1, 100, 35_000);
    summary("rfm_coalesce");
    crn_tb.u_tests.finish(6'h0, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // raa_dec_meets_act
  // ---------------------------------------------------------------------------
  // A decrement applies in the cycle after its handshake, when the target
  // banks are already inside the window, so an ACT that meets it is one that
  // breaks the blocked rule. The scheduler model is made to accept a waiting
  // request in a cycle chosen here, and an ACT to a covered bank is injected
  // in the next cycle.
  int dm_state;
  int dm_bank;
  int dm_hs_cycle;
  int dm_cmd;
  int dm_before;
  int dm_dec;
  bit dm_valid;
  bit dm_done;
  bit dm_arm;
  int dm_cases;
  int dm_floor;

  initial begin
    dm_state = 0;
    dm_arm   = 1'b0;
    dm_done  = 1'b0;
    dm_cases = 0;
    dm_floor = 0;
  end

  always @(posedge crn_tb.clk) begin : dm_step
    case (dm_state)
      1: begin
        // cycle h: the handshake
        dm_valid <= crn_tb.req_valid && crn_tb.req_ready &&
            (int'(crn_tb.req_rank) == dm_bank / BANKS) && crn_tb.req_banks[dm_bank%BANKS] &&
            (cmd_is_ref(
            int'(crn_tb.req_cmd)
        ) || cmd_is_rfm(
            int'(crn_tb.req_cmd)
        ));
        dm_dec <= cmd_is_ref(int'(crn_tb.req_cmd)) ? cfg.ref_dec : cfg.rfm_dec;
        dm_cmd <= int'(crn_tb.req_cmd);
        dm_hs_cycle <= crn_tb.cycle;
        crn_tb.u_sched.ready_mode <= READY_WITHHOLD;
        dm_state <= 2;
      end
      2: begin
        // cycle h + 1: the injected ACT, count before the decrement
        dm_before <= raa_of(dm_bank);
        dm_state  <= 3;
      end
      3: begin
        // cycle h + 2: count after decrement and ACT
        if (dm_valid) begin
          dm_cases <= dm_cases + 1;
          if (dm_before < dm_dec) dm_floor <= dm_floor + 1;
          if (raa_of(dm_bank) != ((dm_before > dm_dec) ? dm_before - dm_dec : 0) + 1) begin
            crn_tb.fail($sformatf(
                        "model count of rank %0d bank %0d is %0d after %0d - %0d and one ACT",
                        dm_bank / BANKS,
                        dm_bank % BANKS,
                        raa_of(
                            dm_bank
                        ),
                        dm_before,
                        dm_dec
                        ));
          end
        end
        dm_done  <= 1'b1;
        dm_state <= 0;
      end
      default: begin
        if (dm_arm) begin
          dm_arm                     <= 1'b0;
          crn_tb.u_sched.ready_mode  <= READY_COOP;
          crn_tb.u_sched.inject_rank <= dm_bank / BANKS;
          crn_tb.u_sched.inject_bank <= dm_bank % BANKS;
          crn_tb.u_sched.inject_row  <= rnd(1 << 18);
          crn_tb.u_sched.inject_req  <= 1'b1;
          dm_state                   <= 1;
        end
      end
    endcase
  end

  task automatic dec_phase(input bit per_bank, input int imt, input int ref_dec, input int rfm_dec,
                           input int cases);
    int rank;
    int limit;
    int f;
    int cmd;
    int cand  [$];
    cfg = crn_tb.u_tests.test_cfg();
    cfg.ref_per_bank = int'(per_bank);
    cfg.raa_imt = imt;
    cfg.raa_mmt = 40;
    cfg.ref_dec = ref_dec;
    cfg.rfm_dec = rfm_dec;
    cfg.trfc_ab = 30;
    cfg.trfc_sb = 20;
    cfg.trfm_ab = 30;
    cfg.trfm_sb = 20;
    rank = rnd(RANKS);
    sched_mode(TRAFFIC_RANDOM, 4'(1 << rank), 0, READY_WITHHOLD, URGENT_RANDOM);
    start(cfg, 4'(1 << rank));
    cause_en = 1'b1;
    for (int k = 0; k < cases; k++) begin
      // build up counts on a few banks
      for (int i = 0; i < 1 + rnd(3); i++) demand(rank * BANKS + rnd(BANKS), 1 + rnd(36));
      limit = now() + 20_000;
      while (crn_tb.u_sched.queue.sum() != 0) begin
        if (now() > limit) crn_tb.fail("build-up ACTs not served");
        cyc(10);
      end
      cyc(30);

      // a request waiting and the banks closed
      limit = now() + 20_000;
      forever begin
        @(posedge crn_tb.clk);
        cmd = int'(crn_tb.req_cmd);
        if (crn_tb.req_valid && !crn_tb.req_urgent && (int'(crn_tb.req_rank) == rank) &&
            (cmd != C_VRR) && crn_tb.u_sched.closed && !crn_tb.u_sched.cand_valid[0] &&
            !crn_tb.u_sched.cand_valid[1])
          break;
        if (now() > limit) crn_tb.fail("no waiting request for a decrement case");
      end
      cand.delete();
      for (int b = 0; b < BANKS; b++) begin
        f = rank * BANKS + b;
        if (crn_tb.req_banks[b] && (raa_of(f) < cfg.raa_mmt - 1)) cand.push_back(f);
      end
      if (cand.size() == 0) begin
        cyc(200);
        continue;
      end
      // prefer banks with a count
      f = cand[rnd(cand.size())];
      for (int i = 0; i < 4; i++) begin
        if (raa_of(f) == 0) f = cand[rnd(cand.size())];
      end
      dm_bank = f;
      dm_done = 1'b0;
      dm_arm  = 1'b1;
      wait (dm_done);

      // read the count back through the ceiling
      cyc(40);
      demand(f, 60);
      limit = now() + 3000;
      while (raa_of(
          f
      ) < mmt_of(
          rank
      )) begin
        if (now() > limit) begin
          crn_tb.fail($sformatf(
                      "probe ACTs to rank %0d bank %0d did not reach the ceiling %0d (count %0d, queue %0d)",
                      rank,
                      f % BANKS,
                      mmt_of(
                          rank
                      ),
                      raa_of(
                          f
                      ),
                      crn_tb.u_sched.queue[f]
                      ));
        end
        @(posedge crn_tb.clk);
      end
      demand(f, 0);
      cyc(100);
    end
    cause_en = 1'b0;
    $display("decrement cases %0d (%0d floored at zero)", dm_cases, dm_floor);
    expect_err_status(6'h1, "decrement meets ACT");
    wr(A_ERR_STATUS, 32'h3F);
    drop_demand();
  endtask

  task automatic t_raa_dec_meets_act();
    crn_tb.watchdog_limit = 400_000;
    dec_phase(1'b0, 30, 20, 12, 40);
    dec_phase(1'b0, 2, 9, 25, 40);
    dec_phase(1'b1, 3, 15, 40, 40);
    if (dm_cases < 60) crn_tb.fail($sformatf("only %0d decrement cases", dm_cases));
    if (dm_floor < 5) crn_tb.fail($sformatf("only %0d floored cases", dm_floor));
    crn_tb.u_tests.finish(6'h0, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // act_errors
  // ---------------------------------------------------------------------------
  // Lanes are driven here for one cycle with the scheduler model idle, then
  // held low for one more cycle before the model takes them back. Called at
  // a clock edge, the ACT is on the lanes in the cycle that follows, and a
  // call right after another leaves one cycle free between them.
  task automatic drive_acts(input logic [1:0] valid, input int f0, input int row0, input int f1,
                            input int row1, input bit injected);
    logic [1:0][ 1:0] rank;
    logic [1:0][ 4:0] bank;
    logic [1:0][17:0] row;
    rank = {2'(f1 / BANKS), 2'(f0 / BANKS)};
    bank = {5'(f1 % BANKS), 5'(f0 % BANKS)};
    row  = {18'(row1), 18'(row0)};
    if (crn_tb.u_sched.drive_en) @(posedge crn_tb.clk);
    crn_tb.u_sched.set_drive(1'b1, valid, rank, bank, row, injected);
    @(posedge crn_tb.clk);
    crn_tb.u_sched.set_drive(1'b1, 2'b00, rank, bank, row, 1'b0);
    @(posedge crn_tb.clk);
    crn_tb.u_sched.set_drive(1'b0, 2'b00, rank, bank, row, 1'b0);
  endtask

  function automatic logic [31:0] capture_word(input int lane, input int f, input int row);
    return {6'b0, 1'(lane), 2'(f / BANKS), 5'(f % BANKS), 18'(row)};
  endfunction

  task automatic check_error(input string what, input logic [5:0] bits, input int e,
                             input logic [31:0] capture);
    logic [31:0] d;
    cyc(3);
    expect_err_status(bits, what);
    rd(A_ERR_CAPTURE + 12'(4 * e), d);
    if (d != capture) begin
      crn_tb.fail($sformatf("%s: ERR_CAPTURE_%0d 0x%08h expected 0x%08h", what, e, d, capture));
    end
    wr(A_IRQ_EN, 32'(bits));
    cyc(3);
    if (crn_tb.irq !== 1'b1) crn_tb.fail($sformatf("%s: irq low with IRQ_EN set", what));
    wr(A_ERR_STATUS, 32'(bits));
    rd(A_ERR_STATUS, d);
    if (d[5:0] != 0) crn_tb.fail($sformatf("%s: ERR_STATUS 0x%02h after W1C", what, d[5:0]));
    cyc(2);
    if (crn_tb.irq !== 1'b0) crn_tb.fail($sformatf("%s: irq high after the clear", what));
    wr(A_IRQ_EN, 32'h0);
    $display("%s: ERR_STATUS 0x%02h, ERR_CAPTURE_%0d 0x%08h, irq and clear as specified", what,
             bits, e, capture);
  endtask

  // A bank of an ACTIVE rank that is free for an ACT now
  task automatic wait_no_urgent();
    while (crn_tb.req_valid && crn_tb.req_urgent) @(posedge crn_tb.clk);
  endtask

  function automatic int free_bank(input int rank, input int avoid);
    int f;
    for (int i = 0; i < 4 * BANKS; i++) begin
      f = rank * BANKS + rnd(BANKS);
      if ((f != avoid) && !crn_tb.blocked[f] && !crn_tb.u_chk.win_open(
              f
          ) && (mine_last_act[f] < now() - 2 * T_RC) && (raa_of(
              f
          ) + 4 < mmt_of(
              rank
          )))
        return f;
    end
    return -1;
  endfunction

  // Count read back through the ceiling: hammer until the model count
  // reaches the ceiling, with both sides checked at every crossing
  task automatic probe(input int f);
    int limit;
    int mode;
    mode = crn_tb.u_sched.ready_mode;
    crn_tb.u_sched.set_ready(READY_WITHHOLD);
    demand(f, 400);
    limit = now() + 400 * T_RC;
    while (raa_of(
        f
    ) < mmt_of(
        f / BANKS
    )) begin
      if (now() > limit) crn_tb.fail("probe ACTs did not reach the ceiling");
      @(posedge crn_tb.clk);
    end
    demand(f, 0);
    crn_tb.u_sched.set_ready(mode);
    cyc(2 * T_RC);
  endtask

  task automatic t_act_errors();
    int f0;
    int f1;
    int row0;
    int row1;
    int count0;
    int limit;
    crn_tb.watchdog_limit = 200_000;
    cfg = crn_tb.u_tests.test_cfg();
    cfg.raa_imt = 20;
    cfg.raa_mmt = 48;
    cfg.rfm_dec = 48;
    cfg.ref_dec = 48;
    // Non-urgent requests are withheld and urgent ones taken in their 48th
    // cycle, so no window opens within 48 cycles of a port with no urgent request
    sched_mode(TRAFFIC_RANDOM, 4'b0011, 0, READY_WITHHOLD, URGENT_EXACT);
    start(cfg, 4'b0011);
    cause_en = 1'b1;
    cyc(3000);

    // two ACTs to one rank in one cycle, lane 1 charged
    wait_no_urgent();
    f0   = free_bank(0, -1);
    f1   = free_bank(0, f0);
    row0 = rnd(1 << 18);
    row1 = rnd(1 << 18);
    if ((f0 < 0) || (f1 < 0)) crn_tb.fail("no free banks");
    count0 = raa_of(f1);
    drive_acts(2'b11, f0, row0, f1, row1, 1'b0);
    if ((crn_tb.u_model.last_hs[0] < now() - 6) && (raa_of(f1) != count0 + 1)) begin
      crn_tb.fail("model did not count the lane-1 ACT");
    end
    check_error("ACT_SAME_RANK", 6'b000010, E_ACT_SAME_RANK, capture_word(1, f1, row1));
    probe(f1);

    // two ACTs to one bank closer than TRK_ACT_SPACING
    wait_no_urgent();
    f0   = free_bank(1, -1);
    row0 = rnd(1 << 18);
    row1 = rnd(1 << 18);
    drive_acts(2'b01, f0, row0, 0, 0, 1'b0);
    cyc(rnd(ACT_SPACING - 3));
    drive_acts(2'b01, f0, row1, 0, 0, 1'b0);
    check_error("ACT_SPACING", 6'b000100, E_ACT_SPACING, capture_word(0, f0, row1));
    probe(f0);

    // both lanes break the spacing rule in one cycle, lane 0 captured
    wait_no_urgent();
    f0   = free_bank(0, -1);
    f1   = free_bank(1, -1);
    row0 = rnd(1 << 18);
    row1 = rnd(1 << 18);
    drive_acts(2'b11, f0, 1, f1, 2, 1'b0);
    cyc(2);
    drive_acts(2'b11, f0, row0, f1, row1, 1'b0);
    check_error("ACT_SPACING on both lanes", 6'b000100, E_ACT_SPACING, capture_word(0, f0, row0));

    // two ACTs to one bank in one cycle: rank and spacing errors on lane 1
    wait_no_urgent();
    f0 = free_bank(0, -1);
    row0 = rnd(1 << 18);
    row1 = rnd(1 << 18);
    count0 = raa_of(f0);
    drive_acts(2'b11, f0, row0, f0, row1, 1'b0);
    if ((crn_tb.u_model.last_hs[0] < now() - 6) && (raa_of(f0) != count0 + 2)) begin
      crn_tb.fail("model did not count both ACTs");
    end
    check_error("ACT_SAME_RANK and ACT_SPACING", 6'b000110, E_ACT_SPACING, capture_word(1, f0, row1
                ));
    probe(f0);

    // ACT to a DISABLED rank, also blocked
    f0   = 2 * BANKS + rnd(BANKS);
    row0 = rnd(1 << 18);
    drive_acts(2'b01, f0, row0, 0, 0, 1'b1);
    check_error("ACT_RANK_OFF to DISABLED", 6'b001001, E_ACT_RANK_OFF, capture_word(0, f0, row0));

    // ACT to a rank in OPENING: blocked only
    wr(A_RANK_EN, 32'h7);
    cyc(5);
    if (crn_tb.u_model.state[2] != S_OPENING) crn_tb.fail("rank 2 not OPENING");
    f0   = 2 * BANKS + rnd(BANKS);
    row0 = rnd(1 << 18);
    drive_acts(2'b01, f0, row0, 0, 0, 1'b1);
    check_error("ACT_BLOCKED in OPENING", 6'b000001, E_ACT_BLOCKED, capture_word(0, f0, row0));

    // ACT to a rank in SELF_REFRESH, counted and kept across it
    crn_tb.u_tests.sr_req[1] <= 1'b1;
    crn_tb.u_tests.wait_sr_ack(4'b0010, 1'b1, 20_000);
    cyc(10);
    f0     = BANKS + rnd(BANKS);
    row0   = rnd(1 << 18);
    count0 = raa_of(f0);
    if (count0 >= cfg.raa_mmt) f0 = -1;
    drive_acts(2'b01, (f0 < 0) ? BANKS : f0, row0, 0, 0, 1'b1);
    if ((f0 >= 0) && (raa_of(f0) != count0 + 1)) crn_tb.fail("model did not count the ACT in SR");
    check_error("ACT_RANK_OFF in SELF_REFRESH", 6'b001001, E_ACT_RANK_OFF, capture_word(
                0, (f0 < 0) ? BANKS : f0, row0));
    crn_tb.u_tests.sr_req[1] <= 1'b0;
    crn_tb.u_tests.wait_sr_ack(4'b0010, 1'b0, 100);
    cyc(20);
    if (f0 >= 0) probe(f0);

    cause_en = 1'b0;
    sched_mode(TRAFFIC_IDLE, 4'h0, 0, READY_COOP, URGENT_EXACT);
    cyc(1000);
    crn_tb.u_tests.finish(6'h0, 4'b0111);
  endtask

  // ---------------------------------------------------------------------------
  // dr12_ceiling_commit
  // ---------------------------------------------------------------------------
  task automatic t_dr12();
    int          mmt_new;
    int          load0;
    int          limit;
    int          hot     [$];
    int          r;
    int          served;
    logic [31:0] d;
    crn_tb.watchdog_limit = 260_000;
    cfg = crn_tb.u_tests.test_cfg();
    sched_mode(TRAFFIC_RANDOM, 4'b0011, 150, READY_WITHHOLD, URGENT_RANDOM);
    crn_tb.u_sched.burst_permille  <= 0;
    crn_tb.u_sched.accept_permille <= 500;
    start(cfg, 4'b0011);
    cause_en    = 1'b1;
    rfm_need_en = 1'b1;
    for (int k = 0; k < 8; k++) begin
      // hot banks under random traffic, non-urgent requests withheld
      crn_tb.u_sched.set_ready(READY_WITHHOLD);
      for (int i = 0; i < 12; i++) demand(rnd(2 * BANKS), 40 + rnd(150));
      cyc(6000 + rnd(6000));

      // the waiting request must go for the commit to load
      crn_tb.u_sched.set_ready(READY_RANDOM);

      // lower or raise the ceiling below the live counts
      mmt_new = ((k % 2) == 0) ? 40 + rnd(60) : 150 + rnd(100);
      cfg.raa_mmt = mmt_new;
      cfg.raa_imt = mmt_new / 2;
      wr(A_RAA_TH, cfg_word(cfg, A_RAA_TH));
      load0 = now();
      wr(A_CTRL, 32'h1);
      limit = now() + 20_000;
      while (crn_tb.u_model.pend[0] || crn_tb.u_model.pend[1] ||
             (crn_tb.u_model.active[0].raa_mmt != mmt_new) ||
             (crn_tb.u_model.active[1].raa_mmt != mmt_new)) begin
        if (now() > limit) crn_tb.fail("commit not loaded");
        @(posedge crn_tb.clk);
      end
      crn_tb.u_sched.set_ready(READY_WITHHOLD);
      hot.delete();
      for (int f = 0; f < 2 * BANKS; f++) if (raa_of(f) >= mmt_new) hot.push_back(f);
      $display("commit %0d: RAA_MMT %0d loaded by cycle %0d, %0d banks at or above it", k, mmt_new,
               now(), hot.size());

      // every bank at the new ceiling gets an urgent RFM
      limit = now() + 4000;
      forever begin
        served = 0;
        foreach (hot[i]) begin
          if ((last_urgent_rfm[hot[i]] > load0) || (raa_of(hot[i]) < mmt_new)) served++;
        end
        if (served == hot.size()) break;
        if (now() > limit) begin
          crn_tb.fail($sformatf(
                      "%0d of %0d banks above the lowered ceiling not served",
                      hot.size() - served,
                      hot.size()
                      ));
        end
        @(posedge crn_tb.clk);
      end
    end
    rd(A_ERR_STATUS, d);
    cause_en    = 1'b0;
    rfm_need_en = 1'b0;
    summary("dr12_ceiling_commit");
    if (n_rfm_urgent_hs == 0) crn_tb.fail("no urgent RFM");
    crn_tb.u_tests.finish(6'h0, 4'b0011);
  endtask

  // ---------------------------------------------------------------------------
  // counters
  // ---------------------------------------------------------------------------
  task automatic check_counts(input int r);
    logic [31:0] d       [3];
    int          expect_n[3];
    int          mark;
    for (int i = 0; i < 200; i++) begin
      while (crn_tb.u_model.last_hs[r] >= now() - 6) @(posedge crn_tb.clk);
      mark        = crn_tb.u_model.last_hs[r];
      expect_n[0] = hs_ref[r];
      expect_n[1] = hs_rfm[r];
      expect_n[2] = hs_vrr[r];
      rd(A_REF_COUNT + 12'(r * RANK_STRIDE), d[0]);
      rd(A_RFM_COUNT + 12'(r * RANK_STRIDE), d[1]);
      rd(A_VRR_COUNT + 12'(r * RANK_STRIDE), d[2]);
      if (crn_tb.u_model.last_hs[r] == mark) break;
      if (i == 199) crn_tb.fail($sformatf("no quiet point to read the counters of rank %0d", r));
    end
    for (int i = 0; i < 3; i++) begin
      if (d[i] != 32'(expect_n[i])) begin
        crn_tb.fail($sformatf(
                    "rank %0d %s_COUNT %0d expected %0d",
                    r,
                    (i == 0) ? "REF" : (i == 1) ? "RFM" : "VRR",
                    d[i],
                    expect_n[i]
                    ));
      end
    end
    if ((expect_n[0] != crn_tb.u_model.ref_cnt[r]) || (expect_n[1] != crn_tb.u_model.rfm_cnt[r]) ||
        (expect_n[2] != crn_tb.u_model.vrr_cnt[r]))
      crn_tb.fail($sformatf("rank %0d handshake counts differ from the model", r));
    $display("rank %0d counters: REF %0d RFM %0d VRR %0d", r, d[0], d[1], d[2]);
  endtask

  task automatic t_counters();
    crn_tb.watchdog_limit = 300_000;
    for (int p = 0; p < 2; p++) begin
      cfg = crn_tb.u_tests.test_cfg();
      cfg.ref_per_bank = p;
      cfg.rfm_all_bank = (p == 0) ? rnd(2) : 0;
      cfg.raa_imt = 12;
      cfg.raa_mmt = 40;
      cfg.rfm_dec = 24;
      cfg.ref_dec = 8;
      crn_tb.u_tests.rate_2x <= 4'(rnd(16));
      sched_mode(TRAFFIC_RANDOM, 4'hF, 400, READY_RANDOM, URGENT_RANDOM);
      crn_tb.u_sched.burst_permille  <= 2;
      crn_tb.u_sched.burst_max       <= 4000;
      crn_tb.u_sched.accept_permille <= 300;
      start(cfg, 4'hF);
      rfm_need_en = 1'b1;
      cause_en    = 1'b1;
      for (int k = 0; k < 3; k++) begin
        cyc(20_000 + rnd(20_000));
        for (int r = 0; r < RANKS; r++) check_counts(r);
      end
      rfm_need_en = 1'b0;
      cause_en    = 1'b0;
      for (int r = 0; r < RANKS; r++) begin
        if ((hs_ref[r] == 0) || (hs_rfm[r] == 0)) begin
          crn_tb.fail($sformatf("rank %0d saw no REF or no RFM", r));
        end
      end
    end
    crn_tb.u_tests.finish(6'h0, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // urgent_late
  // ---------------------------------------------------------------------------
  // The scheduler model would fail itself at the T_URGENT_MAX-th urgent
  // cycle, so its ready and urgent counter are held while it withholds, from
  // the cycle in which the urgent request is seen to the falling edge at
  // which the loop below ends.
  task automatic t_urgent_late();
    int          rank;
    int          cmd;
    int          waited;
    int          limit;
    logic [31:0] d;
    crn_tb.watchdog_limit = 200_000;
    cfg = crn_tb.u_tests.test_cfg();
    sched_mode(TRAFFIC_RANDOM, 4'b0011, 200, READY_WITHHOLD, URGENT_RANDOM);
    start(cfg, 4'b0011);
    for (int k = 0; k < 3; k++) begin
      wr(A_IRQ_EN, 32'h20);
      limit = now() + 60_000;
      crn_tb.u_sched.arm_hold(crn_tb.u_sched.HOLD_URGENT, URGENT_MAX + 5 + k * 20);
      forever begin
        @(negedge crn_tb.clk);
        if (crn_tb.u_sched.hold_fire) break;
        if (now() > limit) crn_tb.fail("no urgent request");
      end
      rank   = int'(crn_tb.req_rank);
      cmd    = int'(crn_tb.req_cmd);
      waited = 0;
      while (waited < URGENT_MAX + 5 + k * 20) begin
        @(negedge crn_tb.clk);
        waited++;
        if (!crn_tb.req_valid) crn_tb.fail("urgent request dropped while withheld");
      end
      if (int'(crn_tb.req_rank) != rank || int'(crn_tb.req_cmd) != cmd) begin
        crn_tb.fail("urgent request changed while withheld");
      end
      if (crn_tb.irq !== 1'b1) crn_tb.fail("irq low after URGENT_LATE");
      limit = now() + 2 * URGENT_MAX;
      while (crn_tb.req_valid && crn_tb.req_urgent) begin
        if (now() > limit) crn_tb.fail("late urgent request not accepted after the hold");
        @(posedge crn_tb.clk);
      end
      cyc(3);
      rd(A_ERR_STATUS, d);
      if (d[5:0] != 6'b100000)
        crn_tb.fail($sformatf("ERR_STATUS 0x%02h after a late urgent", d[5:0]));
      rd(A_ERR_CAPTURE + 12'(4 * E_URGENT_LATE), d);
      if ((d[24:23] != 2'(rank)) || (d[2:0] != 3'(cmd))) begin
        crn_tb.fail($sformatf("ERR_CAPTURE_5 0x%08h for %s to rank %0d", d, cmd_name(cmd), rank));
      end
      $display("URGENT_LATE: %s to rank %0d held %0d cycles, ERR_CAPTURE_5 0x%08h", cmd_name(cmd),
               rank, waited, d);
      wr(A_ERR_STATUS, 32'h20);
      rd(A_ERR_STATUS, d);
      if (d[5:0] != 0) crn_tb.fail("URGENT_LATE not cleared");
      wr(A_IRQ_EN, 32'h0);
      cyc(5000 + rnd(5000));
    end
    crn_tb.u_tests.finish(6'h0, 4'b0011);
  endtask

endmodule
