// =============================================================================
// crn_tracker_tb.sv : hot-row tracker unit testbench with table model
// =============================================================================

module crn_tracker_tb;
  import crn_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int ENTRIES      = TRACKER_ENTRIES;
  localparam int HALF_RANGE   = 1 << (TRK_COUNT_WIDTH - 1);
  localparam int QUEUE_DEPTH  = 4;
  localparam int WRITE_DELAY  = 4;
  localparam int DRAIN_CYCLES = 4000;
  localparam real H15         = 3.318228993228993;
  // verilog_format: on

  string       test_name;
  int unsigned seed;
  int          run_cycles;
  int          tvrr;
  int          watchdog_limit;
  bit          failed;
  string       fail_reason;
  int          cycle;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic        clk;
  logic        rst_n;

  crn_cfg_if cfg_bus ();
  crn_rank_if rank_bus ();
  crn_act_if act_bus ();
  crn_issue_if issue_bus ();
  crn_cand_if cand_bus ();
  crn_block_if block_bus ();

  logic [TOTAL_BANKS-1:0] vrr_ok;

  // The shadow RAA_MMT never moves in this bench, so no candidate is hidden
  logic                   shadow_moved;

  assign shadow_moved = 1'b0;

  crn_hot_row_tracker u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg_bus.unit),
      .rank        (rank_bus.observer),
      .act         (act_bus.sink),
      .issue       (issue_bus.sink),
      .vrr_ok      (vrr_ok),
      .shadow_moved(shadow_moved),
      .cand        (cand_bus.source),
      .block       (block_bus.tracker)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Failure reporting
  // ---------------------------------------------------------------------------
  function automatic void fail(input string reason);
    if (!failed) begin
      failed      = 1'b1;
      fail_reason = $sformatf("cycle %0d: %s", cycle, reason);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration per rank
  // ---------------------------------------------------------------------------
  cfg_t        cfg_q  [NUM_RANKS];
  rank_state_e state_q[NUM_RANKS];

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_drive
    assign cfg_bus.active[r] = cfg_q[r];
    assign rank_bus.state[r] = state_q[r];
  end

  // The load strobe and the shadow TREFI are read by the credit timer only
  assign cfg_bus.load         = '0;
  assign cfg_bus.shadow_trefi = CFG_RESET.trefi;

  // Largest T, R and G since the table was emptied, limit of a deferred period
  int m_period_max[NUM_RANKS];
  int m_radius_max[NUM_RANKS];
  int m_gap_max   [NUM_RANKS];
  int m_hold_limit[NUM_RANKS][BANKS];
  int m_deferred_raised;
  int gap_override;
  int run_t_eff_max;
  int run_gap_max;

  // ---------------------------------------------------------------------------
  // Table model, written from the tracker rules
  // ---------------------------------------------------------------------------
  typedef struct {
    bit vrr;
    int bank;
    int row;
    int entered;
    bit cancelled;
    bit decided;
    bit mitigate;
    int t_limit;
    int gap;
  } op_t;

  typedef struct {
    int bank;
    int row;
  } vrr_t;

  int   m_row             [NUM_RANKS][BANKS] [ENTRIES];
  int   m_cnt             [NUM_RANKS][BANKS] [ENTRIES];
  int   m_period          [NUM_RANKS][BANKS];
  int   m_tie             [NUM_RANKS][BANKS];
  int   m_victims         [NUM_RANKS][BANKS] [      $];
  bit   m_hold            [NUM_RANKS][BANKS];
  vrr_t m_queue           [NUM_RANKS][    $];
  op_t  m_flight          [NUM_RANKS][    $];
  int   m_spread_max;
  int   m_mitigations;
  int   m_skips;
  int   m_deferred_skips;
  int   m_holds;
  int   m_cancels;
  int   m_normalized;
  int   m_vrr_ops;
  int   adv_a_mitigations;

  function automatic void model_clear(input int r);
    for (int b = 0; b < BANKS; b++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        m_row[r][b][e] = 0;
        m_cnt[r][b][e] = 0;
      end
      m_period[r][b] = 0;
      m_tie[r][b]    = 0;
      m_victims[r][b].delete();
      m_hold[r][b] = 1'b0;
    end
    m_queue[r].delete();
    m_flight[r].delete();
    m_period_max[r] = int'(cfg_q[r].trk_period);
    m_radius_max[r] = int'(cfg_q[r].blast_radius);
    m_gap_max[r]    = int'(cfg_q[r].trk_gap);
  endfunction

  // Victims at distance 1 .. R, nearest first, lower side first, in range
  function automatic void model_mitigate(input int r, input int b, input int row);
    int radius;
    int row_max;
    radius  = int'(cfg_q[r].blast_radius);
    row_max = int'(cfg_q[r].row_max);
    m_victims[r][b].delete();
    if (test_name.substr(0, 10) == "adversarial" && row == 3000) adv_a_mitigations++;
    for (int d = 1; d <= radius; d++) begin
      if (row - d >= 0 && row - d <= row_max) m_victims[r][b].push_back(row - d);
      if (row + d <= row_max) m_victims[r][b].push_back(row + d);
    end
    m_mitigations++;
  endfunction

  // Lead of the top entry over the lowest count, as a decision on an
  // activation of row would see it, table unchanged
  function automatic int model_lead(input int r, input int b, input int row);
    int counts[ENTRIES];
    int low;
    int low_idx;
    int hit;
    int top;
    low     = m_cnt[r][b][0];
    low_idx = 0;
    hit     = -1;
    for (int e = 0; e < ENTRIES; e++) begin
      counts[e] = m_cnt[r][b][e];
      if (m_cnt[r][b][e] < low) begin
        low     = m_cnt[r][b][e];
        low_idx = e;
      end
      if (m_cnt[r][b][e] != 0 && m_row[r][b][e] == row) hit = e;
    end
    counts[(hit >= 0) ? hit : low_idx]++;
    top = 0;
    for (int e = 0; e < ENTRIES; e++) top = (counts[e] > top) ? counts[e] : top;
    return top - low;
  endfunction

  // One activation entered into the bank's table
  function automatic void model_update(input int r, input int b, input int row, input bit mitigate,
                                       input int t_limit, input int gap, output bit mit_done,
                                       output int mit_row, output bit period_end);
    int hit;
    int min_count;
    int min_idx;
    int max_idx;
    int max_count;
    int period;
    bit all_high;
    int spread;
    int low;
    int high;
    mit_done   = 1'b0;
    mit_row    = 0;
    period_end = 1'b0;

    min_count  = m_cnt[r][b][0];
    min_idx    = 0;
    for (int e = 1; e < ENTRIES; e++) begin
      if (m_cnt[r][b][e] < min_count) begin
        min_count = m_cnt[r][b][e];
        min_idx   = e;
      end
    end

    hit = -1;
    for (int e = 0; e < ENTRIES; e++) begin
      if (m_cnt[r][b][e] != 0 && m_row[r][b][e] == row) hit = e;
    end
    if (hit >= 0) begin
      m_cnt[r][b][hit]++;
    end else begin
      m_row[r][b][min_idx] = row;
      m_cnt[r][b][min_idx] = min_count + 1;
    end

    period = m_period[r][b] + 1;
    if (period >= t_limit) begin
      period_end = 1'b1;
      if (mitigate) begin
        if (m_period[r][b] == (1 << TRK_PERIOD_WIDTH) - 1 && t_limit > m_hold_limit[r][b] + 1) begin
          m_deferred_raised++;
        end
        max_idx   = -1;
        max_count = -1;
        for (int k = 0; k < ENTRIES; k++) begin
          int e;
          e = (m_tie[r][b] + k) % ENTRIES;
          if (m_cnt[r][b][e] > max_count) begin
            max_count = m_cnt[r][b][e];
            max_idx   = e;
          end
        end
        if (max_count < min_count + gap && m_period[r][b] == (1 << TRK_PERIOD_WIDTH) - 1) begin
          m_deferred_skips++;
        end
        m_period[r][b] = 0;
        if (max_count >= min_count + gap) begin
          mit_done             = 1'b1;
          mit_row              = m_row[r][b][max_idx];
          m_cnt[r][b][max_idx] = min_count;
          m_tie[r][b]          = (max_idx + 1) % ENTRIES;
        end else begin
          m_skips++;
        end
      end else begin
        if (m_period[r][b] != (1 << TRK_PERIOD_WIDTH) - 1) m_hold_limit[r][b] = t_limit;
        m_period[r][b] = (1 << TRK_PERIOD_WIDTH) - 1;
      end
    end else begin
      m_period[r][b] = period;
    end

    all_high = 1'b1;
    for (int e = 0; e < ENTRIES; e++) all_high &= (m_cnt[r][b][e] >= HALF_RANGE);
    if (all_high) begin
      for (int e = 0; e < ENTRIES; e++) m_cnt[r][b][e] -= HALF_RANGE;
      m_normalized++;
    end

    low  = m_cnt[r][b][0];
    high = m_cnt[r][b][0];
    for (int e = 1; e < ENTRIES; e++) begin
      low  = (m_cnt[r][b][e] < low) ? m_cnt[r][b][e] : low;
      high = (m_cnt[r][b][e] > high) ? m_cnt[r][b][e] : high;
    end
    spread = high - low;
    if (spread > m_spread_max) m_spread_max = spread;
    if (high >= 2 * HALF_RANGE) fail("model count overflow");
  endfunction

  // ---------------------------------------------------------------------------
  // Device model: exact activation counts per row
  // ---------------------------------------------------------------------------
  // An activation of row x counts against every victim x-d .. x+d (d <= R)
  // since that victim's last refresh. A VRR refreshes its own row.
  longint dev_acts        [string];
  longint dev_snap        [string];
  longint dev_bank        [NUM_RANKS][BANKS];
  longint dev_max_count;
  longint dev_max_limit;
  real    dev_worst_ratio;
  bit     dev_check;
  longint adv_a_max;

  function automatic string row_key(input int r, input int b, input int row);
    return $sformatf("%0d.%0d.%0d", r, b, row);
  endfunction

  function automatic string pair_key(input int r, input int b, input int victim, input int row);
    return $sformatf("%0d.%0d.%0d.%0d", r, b, victim, row);
  endfunction

  function automatic longint bound_base(input int r);
    real period;
    real radius;
    real gap;
    real period_eff;
    real gap_eff;
    period     = real'((m_period_max[r] > int'(cfg_q[r].trk_period)) ?
                          m_period_max[r] : int'(cfg_q[r].trk_period));
    radius     = real'((m_radius_max[r] > int'(cfg_q[r].blast_radius)) ?
                          m_radius_max[r] : int'(cfg_q[r].blast_radius));
    gap        = real'((m_gap_max[r] > int'(cfg_q[r].trk_gap)) ?
                          m_gap_max[r] : int'(cfg_q[r].trk_gap));
    period_eff = period + 2.0 * radius;
    gap_eff    = (gap > period_eff) ? gap : period_eff;
    return longint'($ceil(
        (gap_eff + period_eff * H15) + (period + 2.0 * radius + 1.0 + 5.0) + gap_eff
    ));
  endfunction

  function automatic void device_clear();
    dev_acts.delete();
    dev_snap.delete();
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int b = 0; b < BANKS; b++) dev_bank[r][b] = 0;
    end
  endfunction

  function automatic void device_clear_rank(input int r);
    string key;
    string prefix;
    string keys[$];
    prefix = $sformatf("%0d.", r);
    foreach (dev_acts[k]) if (k.substr(0, prefix.len() - 1) == prefix) keys.push_back(k);
    foreach (keys[i]) dev_acts.delete(keys[i]);
    keys.delete();
    foreach (dev_snap[k]) if (k.substr(0, prefix.len() - 1) == prefix) keys.push_back(k);
    foreach (keys[i]) dev_snap.delete(keys[i]);
    for (int b = 0; b < BANKS; b++) dev_bank[r][b] = 0;
  endfunction

  // Pairs that a raised R or ROW_MAX adds are counted from the load
  function automatic void device_new_pairs(input int r, input int old_radius, input int old_row_max,
                                           input int new_radius, input int new_row_max);
    foreach (dev_acts[k]) begin
      int kr;
      int kb;
      int row;
      if ($sscanf(k, "%d.%d.%d", kr, kb, row) != 3 || kr != r) continue;
      for (int d = 1; d <= new_radius; d++) begin
        for (int side = -1; side <= 1; side += 2) begin
          int victim;
          victim = row + side * d;
          if (victim < 0 || victim > new_row_max) continue;
          if (d <= old_radius && victim <= old_row_max) continue;
          dev_snap[pair_key(r, kb, victim, row)] = dev_acts[k];
        end
      end
    end
  endfunction

  function automatic void device_activate(input int r, input int b, input int row);
    string  key;
    longint count;
    longint limit;
    int     radius;
    int     row_max;
    key = row_key(r, b, row);
    if (!dev_acts.exists(key)) dev_acts[key] = 0;
    dev_acts[key]++;
    dev_bank[r][b]++;
    radius  = int'(cfg_q[r].blast_radius);
    row_max = int'(cfg_q[r].row_max);
    limit   = bound_base(r) + dev_bank[r][b] / 16;
    for (int d = -radius; d <= radius; d++) begin
      int victim;
      victim = row + d;
      if (d == 0 || victim < 0 || victim > row_max) continue;
      count = dev_acts[key];
      if (dev_snap.exists(pair_key(r, b, victim, row))) begin
        count -= dev_snap[pair_key(r, b, victim, row)];
      end
      if (test_name.substr(0, 10) == "adversarial" && row == 3000 && count > adv_a_max) begin
        adv_a_max = count;
      end
      if (count > dev_max_count) begin
        dev_max_count = count;
        dev_max_limit = limit;
      end
      if (real'(count) / real'(limit) > dev_worst_ratio) begin
        dev_worst_ratio = real'(count) / real'(limit);
      end
      if (dev_check && cfg_q[r].trk_en && count > limit) begin
        fail($sformatf(
             "device: row %0d of rank %0d bank %0d has %0d activations since victim %0d was refreshed, bound %0d",
             row,
             r,
             b,
             count,
             victim,
             limit
             ));
      end
    end
  endfunction

  function automatic void device_refresh(input int r, input int b, input int victim);
    int radius;
    radius = int'(cfg_q[r].blast_radius);
    for (int d = -radius; d <= radius; d++) begin
      string key;
      if (d == 0) continue;
      key                                        = row_key(r, b, victim + d);
      dev_snap[pair_key(r, b, victim, victim+d)] = dev_acts.exists(key) ? dev_acts[key] : 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Scheduler and arbiter model for VRRs
  // ---------------------------------------------------------------------------
  logic oreg_valid;
  int   oreg_rank;
  int   oreg_bank;
  int   oreg_row;
  bit   oreg_urgent;
  int   oreg_wait;
  int   oreg_patience;
  logic ev_valid;
  int   ev_rank;
  int   ev_bank;
  int   ev_row;
  bit   src_masked    [NUM_RANKS];
  int   window_end    [NUM_RANKS] [BANKS];
  int   ready_percent;
  int   vrr_issued;
  int   urgent_issued;

  // Cycle the output register was loaded, port rules of the arbiter
  int   oreg_loaded;
  bit   port_rules;

  assign issue_bus.hs         = 1'b0;
  assign issue_bus.req_valid  = oreg_valid;
  assign issue_bus.req_urgent = oreg_urgent;
  assign issue_bus.req_cmd    = CMD_VRR;
  assign issue_bus.req_rank   = RANK_WIDTH'(oreg_rank);
  assign issue_bus.req_banks  = {{(BANKS - 1) {1'b0}}, 1'b1} << oreg_bank;
  assign issue_bus.req_row    = ROW_WIDTH'(oreg_row);
  assign issue_bus.ev_valid   = ev_valid;
  assign issue_bus.ev_cmd     = CMD_VRR;
  assign issue_bus.ev_rank    = RANK_WIDTH'(ev_rank);
  assign issue_bus.ev_banks   = {{(BANKS - 1) {1'b0}}, 1'b1} << ev_bank;
  assign issue_bus.ev_row     = ROW_WIDTH'(ev_row);

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_held
    assign cand_bus.held[r] = oreg_valid && (oreg_rank == r);
  end

  function automatic int cand_bank(input int r);
    for (int b = 0; b < BANKS; b++) begin
      if (cand_bus.banks[r][b]) return b;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // ACT traffic
  // ---------------------------------------------------------------------------
  logic [  ACT_LANES-1:0]                 act_valid;
  logic [  ACT_LANES-1:0][RANK_WIDTH-1:0] act_rank;
  logic [  ACT_LANES-1:0][BANK_WIDTH-1:0] act_bank;
  logic [  ACT_LANES-1:0][ ROW_WIDTH-1:0] act_row;
  logic                                   act_rst_n;
  int                                     last_act     [NUM_RANKS][BANKS];
  logic [TOTAL_BANKS-1:0]                 hold_blocked;
  int                                     act_percent;
  int                                     pattern_step [NUM_RANKS][BANKS];
  int                                     adv_order    [NUM_RANKS][BANKS] [$];
  int                                     adv_period   [NUM_RANKS][BANKS];
  int                                     decoy_next;
  int                                     lane_acts;

  assign act_bus.valid = act_valid;
  assign act_bus.rank  = act_rank;
  assign act_bus.bank  = act_bank;
  assign act_bus.row   = act_row;

  // Row spacing keeps victims of pattern rows apart in the pattern tests
  function automatic int pattern_row(input int r, input int b);
    int step;
    int row;
    step = pattern_step[r][b]++;
    case (test_name)
      "spacing": begin
        row = ($urandom_range(0, 3) == 0) ? 100 : 100 + 2 * $urandom_range(1, 23);
      end
      "decoy": begin
        if ($urandom_range(0, 1) == 0) row = 1000 + 8 * (step % 16);
        else row = 20000 + (decoy_next++);
      end
      "ties", "normalize": begin
        row = 500 + 8 * (step % 16);
      end
      "adversarial", "adversarial_gap": begin
        // Per period of TRK_PERIOD: A three times, 14 rows four times and
        // one rotating row five times
        if (adv_order[r][b].size() == 0) begin
          int special;
          special = 1 + adv_period[r][b] % 15;
          adv_period[r][b]++;
          for (int k = 0; k < 3; k++) adv_order[r][b].push_back(0);
          for (int i = 1; i < 16; i++) begin
            for (int k = 0; k < ((i == special) ? 5 : 4); k++) adv_order[r][b].push_back(i);
          end
          adv_order[r][b].shuffle();
        end
        row = 3000 + 16 * adv_order[r][b].pop_front();
      end
      default: begin
        if ($urandom_range(0, 3) == 0) row = 40 + 3 * $urandom_range(0, 3);
        else if ($urandom_range(0, 7) == 0)
          row = ($urandom_range(0, 1) == 0) ? 0 : int'(cfg_q[r].row_max);
        else row = $urandom_range(0, 95);
      end
    endcase
    return row;
  endfunction

  function automatic bit bank_free(input int r, input int b, input int at);
    return !hold_blocked[r*BANKS+b] && (at >= window_end[r][b])
        && (at - last_act[r][b] >= TRK_ACT_SPACING);
  endfunction

  function automatic int pick_bank(input int r, input int at);
    int b;
    case (test_name)
      "spacing": begin
        // Two banks of the rank hammered at the spacing limit
        for (int k = 0; k < 2; k++) begin
          if (bank_free(r, k, at)) return k;
        end
        return -1;
      end
      "adversarial", "adversarial_gap", "ties", "normalize": begin
        for (int k = 0; k < 4; k++) begin
          b = (at + k) % 2;
          if (bank_free(r, b, at)) return b;
        end
        return -1;
      end
      default: begin
        for (int k = 0; k < 6; k++) begin
          b = $urandom_range(0, BANKS - 1);
          if (bank_free(r, b, at)) return b;
        end
        return -1;
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Checks on the candidate and the hold
  // ---------------------------------------------------------------------------
  bit hold_expect_prev[NUM_RANKS][BANKS];

  function automatic void check_candidates();
    for (int r = 0; r < NUM_RANKS; r++) begin
      int b;
      if (cand_bus.cmd[r] != CMD_VRR) fail("candidate command is not VRR");
      if (!cand_bus.valid[r]) continue;
      b = cand_bank(r);
      if (b < 0 || !$onehot(cand_bus.banks[r])) begin
        fail($sformatf("rank %0d candidate banks not one-hot", r));
        continue;
      end
      if (!cfg_q[r].trk_en || state_q[r] != RANK_ACTIVE)
        fail($sformatf("rank %0d candidate while off", r));
      if (!vrr_ok[r*BANKS+b]) fail($sformatf("rank %0d bank %0d candidate without vrr_ok", r, b));
      if (ev_valid && ev_rank == r && ev_bank == b) continue;
      if (m_victims[r][b].size() == 0) begin
        fail($sformatf(
             "rank %0d bank %0d candidate row %0d but no mitigation pending", r, b, cand_bus.row[r]
             ));
      end else if (int'(cand_bus.row[r]) != m_victims[r][b][0]) begin
        fail($sformatf(
             "rank %0d bank %0d candidate row %0d, model victim %0d",
             r,
             b,
             cand_bus.row[r],
             m_victims[r][b][0]
             ));
      end
      if ((cand_bus.klass[r] == CLASS_CEILING) != hold_expect_prev[r][b]) begin
        fail($sformatf(
             "rank %0d bank %0d candidate class %0d, model hold %0d",
             r,
             b,
             cand_bus.klass[r],
             hold_expect_prev[r][b]
             ));
      end
      if (cand_bus.klass[r] != CLASS_CEILING && cand_bus.klass[r] != CLASS_DUE) fail("bad class");
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Held banks first (test held_first)
  // ---------------------------------------------------------------------------
  // A bank that is held and eligible in cycle t - 1 (victims left, vrr_ok, no
  // VRR taken from it in that cycle) moves a class-1 candidate to a held bank,
  // and a new choice takes a held bank first. No class-1 candidate is shown in
  // cycle t (interface specification, section 11.5).
  bit held_first_on;
  bit held_ready_prev[NUM_RANKS];
  int held_first_checks;

  function automatic void held_first_step();
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (!rst_n) begin
        held_ready_prev[r] = 1'b0;
        continue;
      end
      if (held_first_on && held_ready_prev[r] && cand_bus.valid[r]) begin
        held_first_checks++;
        if (cand_bus.klass[r] != CLASS_CEILING) begin
          fail($sformatf(
               "rank %0d bank %0d class-%0d candidate while a held bank was eligible",
               r,
               cand_bank(r),
               cand_bus.klass[r]
               ));
        end
      end
      held_ready_prev[r] = 1'b0;
      if (!cfg_q[r].trk_en) continue;
      for (int b = 0; b < BANKS; b++) begin
        if (hold_expect_prev[r][b] && (m_victims[r][b].size() != 0) && vrr_ok[r*BANKS+b]
            && !(ev_valid && (ev_rank == r) && (ev_bank == b))) begin
          held_ready_prev[r] = 1'b1;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Model step for cycle t
  // ---------------------------------------------------------------------------
  function automatic void model_step(
      input logic lane_valid_prev[ACT_LANES], input int lane_rank_prev[ACT_LANES],
      input int lane_bank_prev[ACT_LANES], input int lane_row_prev[ACT_LANES]);
    for (int r = 0; r < NUM_RANKS; r++) begin
      vrr_t push;
      bit   pushed;
      int   lane;

      if (!cfg_q[r].trk_en) begin
        model_clear(r);
        for (int b = 0; b < BANKS; b++) begin
          if (block_bus.hold_next[r*BANKS+b]) fail($sformatf("rank %0d hold while tracker off", r));
          hold_expect_prev[r][b] = 1'b0;
        end
        continue;
      end

      // Issued VRR: takes the bank's next victim and joins the queue
      pushed = 1'b0;
      if (ev_valid && ev_rank == r) begin
        if (m_victims[r][ev_bank].size() == 0 || m_victims[r][ev_bank][0] != ev_row) begin
          fail($sformatf(
               "issued VRR rank %0d bank %0d row %0d is not the model's next victim",
               r,
               ev_bank,
               ev_row
               ));
        end else begin
          void'(m_victims[r][ev_bank].pop_front());
        end
        if (m_queue[r].size() >= QUEUE_DEPTH) fail("VRR queue overflow in the model");
        push   = '{bank: ev_bank, row: ev_row};
        pushed = 1'b1;
      end
      for (int b = 0; b < BANKS; b++) begin
        if (m_victims[r][b].size() == 0) m_hold[r][b] = 1'b0;
      end

      // Period limit of stage 1, gap of stage 2, largest T, R and G since
      // the table was emptied
      foreach (m_flight[r][i]) begin
        if (cycle - m_flight[r][i].entered == 1) m_flight[r][i].t_limit = int'(cfg_q[r].trk_period);
        if (cycle - m_flight[r][i].entered == 2) m_flight[r][i].gap = int'(cfg_q[r].trk_gap);
      end
      if (int'(cfg_q[r].trk_gap) > m_gap_max[r]) m_gap_max[r] = int'(cfg_q[r].trk_gap);
      if (m_gap_max[r] > run_gap_max) run_gap_max = m_gap_max[r];
      if (int'(cfg_q[r].trk_period) > m_period_max[r]) m_period_max[r] = int'(cfg_q[r].trk_period);
      if (int'(cfg_q[r].blast_radius) > m_radius_max[r]) begin
        m_radius_max[r] = int'(cfg_q[r].blast_radius);
      end
      if (m_period_max[r] + 2 * m_radius_max[r] > run_t_eff_max) begin
        run_t_eff_max = m_period_max[r] + 2 * m_radius_max[r];
      end

      // Period-end decision one cycle before the write
      foreach (m_flight[r][i]) begin
        if (!m_flight[r][i].cancelled && cycle - m_flight[r][i].entered == WRITE_DELAY - 1) begin
          m_flight[r][i].decided  = 1'b1;
          m_flight[r][i].mitigate = (m_victims[r][m_flight[r][i].bank].size() == 0);
        end
      end

      // Entry: the lane ACT of the previous cycle, else the queue head
      lane = -1;
      for (int l = ACT_LANES - 1; l >= 0; l--) begin
        if (lane_valid_prev[l] && lane_rank_prev[l] == r) lane = l;
      end
      if (lane >= 0) begin
        foreach (m_flight[r][i]) begin
          if (m_flight[r][i].vrr && !m_flight[r][i].cancelled
              && m_flight[r][i].bank == lane_bank_prev[lane]) begin
            m_flight[r][i].cancelled = 1'b1;
            m_cancels++;
          end
        end
        m_flight[r].push_back('{vrr: 1'b0, bank: lane_bank_prev[lane], row: lane_row_prev[lane],
                              entered: cycle, cancelled: 1'b0, decided: 1'b0, mitigate: 1'b0,
                              t_limit: 0, gap: 0});
      end else if (m_queue[r].size() != 0) begin
        bit blocked;
        blocked = 1'b0;
        foreach (m_flight[r][i]) begin
          if (!m_flight[r][i].cancelled && cycle - m_flight[r][i].entered < WRITE_DELAY + 1
              && cycle != m_flight[r][i].entered
              && (m_flight[r][i].vrr || m_flight[r][i].bank == m_queue[r][0].bank)) begin
            blocked = 1'b1;
          end
        end
        if (!blocked) begin
          m_flight[r].push_back('{vrr: 1'b1, bank: m_queue[r][0].bank, row: m_queue[r][0].row,
                                entered: cycle, cancelled: 1'b0, decided: 1'b0, mitigate: 1'b0,
                                t_limit: 0, gap: 0});
        end
      end

      // Write: the update lands, mitigations and holds take effect
      for (int i = 0; i < m_flight[r].size(); i++) begin
        op_t op;
        bit  mit_done;
        int  mit_row;
        bit  period_end;
        op = m_flight[r][i];
        if (cycle - op.entered != WRITE_DELAY) continue;
        if (op.cancelled) continue;
        if (!op.decided) fail("model: operation written without a decision");
        model_update(r, op.bank, op.row, op.mitigate, op.t_limit, op.gap, mit_done, mit_row,
                     period_end);
        if (mit_done) model_mitigate(r, op.bank, mit_row);
        else if (period_end && m_victims[r][op.bank].size() != 0) begin
          if (!m_hold[r][op.bank]) m_holds++;
          m_hold[r][op.bank] = 1'b1;
        end
        if (op.vrr) begin
          void'(m_queue[r].pop_front());
          m_vrr_ops++;
        end
      end
      for (int i = m_flight[r].size() - 1; i >= 0; i--) begin
        if (cycle - m_flight[r][i].entered >= WRITE_DELAY) m_flight[r].delete(i);
      end
      if (pushed) m_queue[r].push_back(push);

      // Hold, next state
      for (int b = 0; b < BANKS; b++) begin
        bit expect_hold;
        expect_hold = m_hold[r][b] && (m_victims[r][b].size() != 0);
        if (block_bus.hold_next[r*BANKS+b] != expect_hold) begin
          fail($sformatf(
               "rank %0d bank %0d hold_next %0d, model %0d",
               r,
               b,
               block_bus.hold_next[r*BANKS+b],
               expect_hold
               ));
        end
        hold_expect_prev[r][b] = expect_hold;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Scheduler step for cycle t: handshake, then next output register
  // ---------------------------------------------------------------------------
  function automatic bit source_ok(input int r, input int at);
    int b;
    if (!cand_bus.valid[r] || src_masked[r]) return 1'b0;
    if (ev_valid && ev_rank == r) return 1'b0;
    b = cand_bank(r);
    return (b >= 0) && (at >= window_end[r][b]);
  endfunction

  function automatic void scheduler_step();
    bit hs;
    int pick;
    int start;

    // Handshake
    hs = 1'b0;
    if (oreg_valid) begin
      if (oreg_urgent) oreg_wait++;
      hs = ($urandom_range(0, 99) < ready_percent) || (oreg_urgent && oreg_wait >= oreg_patience);
      if (oreg_urgent && oreg_wait >= T_URGENT_MAX) fail("scheduler model broke the urgent bound");
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (ev_valid && ev_rank == r) src_masked[r] = 1'b0;
    end
    ev_valid <= hs;
    if (hs) begin
      ev_rank <= oreg_rank;
      ev_bank <= oreg_bank;
      ev_row  <= oreg_row;
      window_end[oreg_rank][oreg_bank] = cycle + tvrr;
      device_activate(oreg_rank, oreg_bank, oreg_row);
      device_refresh(oreg_rank, oreg_bank, oreg_row);
      vrr_issued++;
      if (oreg_urgent) urgent_issued++;
    end

    // Under the port rules a waiting request stays and turns urgent when its
    // rank starts SETTLING. Otherwise a rank switched off or left ACTIVE loses
    // its waiting request.
    if (port_rules && oreg_valid && !hs && !oreg_urgent && state_q[oreg_rank] == RANK_SETTLING) begin
      oreg_urgent <= 1'b1;
      oreg_wait     = 0;
      oreg_patience = $urandom_range(1, T_URGENT_MAX - 1);
      return;
    end
    if (!port_rules && oreg_valid && !hs
        && (!cfg_q[oreg_rank].trk_en || state_q[oreg_rank] != RANK_ACTIVE)) begin
      src_masked[oreg_rank] = 1'b0;
      oreg_valid <= 1'b0;
      return;
    end

    // A waiting request turns urgent when its source raises it to class 2
    if (oreg_valid && !hs && !oreg_urgent && cand_bus.valid[oreg_rank]
        && cand_bus.klass[oreg_rank] == CLASS_CEILING && cand_bank(
            oreg_rank
        ) == oreg_bank && int'(cand_bus.row[oreg_rank]) == oreg_row) begin
      oreg_urgent <= 1'b1;
      oreg_wait     = 0;
      oreg_patience = $urandom_range(1, T_URGENT_MAX - 1);
      return;
    end

    // Pick: class 2 first, ranks in rotation
    pick  = -1;
    start = $urandom_range(0, NUM_RANKS - 1);
    for (int pass = 0; pass < 2 && pick < 0; pass++) begin
      for (int k = 0; k < NUM_RANKS; k++) begin
        int r;
        r = (start + k) % NUM_RANKS;
        if (pick < 0 && source_ok(
                r, cycle + 1
            ) && ((pass == 1) || cand_bus.klass[r] == CLASS_CEILING)) begin
          pick = r;
        end
      end
    end

    if (oreg_valid && !hs) begin
      // Only a class-2 candidate replaces a waiting class-1 request
      if (oreg_urgent || pick < 0 || cand_bus.klass[pick] != CLASS_CEILING) return;
      src_masked[oreg_rank] = 1'b0;
    end
    if (pick < 0) begin
      oreg_valid <= 1'b0;
      return;
    end
    oreg_valid  <= 1'b1;
    oreg_rank   <= pick;
    oreg_bank   <= cand_bank(pick);
    oreg_row    <= int'(cand_bus.row[pick]);
    oreg_urgent <= (cand_bus.klass[pick] == CLASS_CEILING);
    oreg_wait        = 0;
    oreg_patience    = $urandom_range(1, T_URGENT_MAX - 1);
    oreg_loaded      = cycle;
    src_masked[pick] = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // ACT driver for cycle t + 1
  // ---------------------------------------------------------------------------
  bit rank_used[NUM_RANKS];

  function automatic void drive_acts(input bit force_act);
    for (int r = 0; r < NUM_RANKS; r++) rank_used[r] = 1'b0;
    for (int l = 0; l < ACT_LANES; l++) begin
      int r;
      int b;
      int row;
      act_valid[l] <= 1'b0;
      if (!force_act && $urandom_range(0, 99) >= act_percent) continue;
      r = (test_name == "spacing") ? l : $urandom_range(0, NUM_RANKS - 1);
      if (rank_used[r] || (!cfg_q[r].trk_en && !port_rules) || state_q[r] != RANK_ACTIVE) continue;
      b = pick_bank(r, cycle + 1);
      if (b < 0) continue;
      row          = pattern_row(r, b);
      rank_used[r] = 1'b1;
      act_valid[l] <= 1'b1;
      act_rank[l]  <= RANK_WIDTH'(r);
      act_bank[l]  <= BANK_WIDTH'(b);
      act_row[l]   <= ROW_WIDTH'(row);
      last_act[r][b] = cycle + 1;
      device_activate(r, b, row);
      lane_acts++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------
  bit   running;
  bit   draining;
  bit   force_next_act;
  logic prev_valid     [  ACT_LANES];
  int   prev_rank      [  ACT_LANES];
  int   prev_bank      [  ACT_LANES];
  int   prev_row       [  ACT_LANES];
  int   vrr_ok_hold    [TOTAL_BANKS];

  always @(posedge clk) begin
    if (running) begin
      hold_blocked = block_bus.hold_next;
      held_first_step();
      if (!rst_n) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          model_clear(r);
          src_masked[r] = 1'b0;
          for (int b = 0; b < BANKS; b++) hold_expect_prev[r][b] = 1'b0;
        end
        device_clear();
        oreg_valid <= 1'b0;
        ev_valid   <= 1'b0;
        hold_blocked = '0;
      end else begin
        check_candidates();
        model_step(prev_valid, prev_rank, prev_bank, prev_row);
        scheduler_step();
      end

      // Lanes of this cycle enter the table next cycle if not in reset
      for (int l = 0; l < ACT_LANES; l++) begin
        prev_valid[l] = act_valid[l] && rst_n;
        prev_rank[l]  = int'(act_rank[l]);
        prev_bank[l]  = int'(act_bank[l]);
        prev_row[l]   = int'(act_row[l]);
      end

      // VRR eligibility from accounting
      if (test_name == "vrr_ok" && !draining) begin
        for (int i = 0; i < TOTAL_BANKS; i++) begin
          if (vrr_ok_hold[i] > 0) vrr_ok_hold[i]--;
          else if ($urandom_range(0, 999) < 3) begin
            vrr_ok[i] <= !vrr_ok[i];
            vrr_ok_hold[i] = $urandom_range(20, 400);
          end
        end
      end

      drive_acts(force_next_act);
      force_next_act = 1'b0;
      cycle++;
      if (cycle > watchdog_limit) begin
        fail("watchdog: cycle limit reached");
        running = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rank state and configuration change tests
  // ---------------------------------------------------------------------------
  // Each test drives one kind of change on random ranks under random traffic,
  // with the arbiter's port rules: a waiting VRR stays valid, and turns urgent
  // when its rank starts SETTLING. The table model carries every mitigation,
  // hold and queued VRR through the change as the interface specification
  // says, so a dropped or altered mitigation fails a candidate, hold or drain
  // check. Each test also counts the cases it was written for and fails if
  // one of them never happened.
  int mode_seen[string];

  function automatic void mode_count(input string name);
    if (!mode_seen.exists(name)) mode_seen[name] = 0;
    mode_seen[name]++;
  endfunction

  function automatic bit mode_pending(input int r);
    for (int b = 0; b < BANKS; b++) begin
      if (m_victims[r][b].size() != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit mode_held(input int r);
    for (int b = 0; b < BANKS; b++) begin
      if (m_hold[r][b] && m_victims[r][b].size() != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit mode_port_clear(input int r);
    return !(oreg_valid && oreg_rank == r) && !(ev_valid && ev_rank == r);
  endfunction

  function automatic void mode_note(input string event_name, input int r);
    if (mode_pending(r)) mode_count({event_name, " with a pending mitigation"});
    if (mode_held(r)) mode_count({event_name, " with a held bank"});
    if (m_queue[r].size() != 0) mode_count({event_name, " with queued VRRs"});
    if (oreg_valid && oreg_rank == r) mode_count({event_name, " with a VRR waiting at the port"});
  endfunction

  task automatic mode_vrr_ok(input int r, input bit value);
    for (int b = 0; b < BANKS; b++) vrr_ok[r*BANKS+b] = value;
  endtask

  // Wait for a cycle whose previous cycle had no request of the rank in the
  // output register and no handshake before it, the condition of a load
  task automatic mode_wait_load(input int r);
    bit clear_prev;
    clear_prev = 1'b0;
    forever begin
      @(negedge clk);
      if (clear_prev) break;
      clear_prev = mode_port_clear(r);
    end
  endtask

  // ACTIVE to SETTLING at one of three moments: the cycle after a VRR
  // handshake, the cycle a VRR is first shown at the port, or any cycle with
  // tracker work of the rank
  task automatic mode_start_settling(input int r);
    int kind;
    kind = $urandom_range(0, 2);
    for (int k = 0; k < 3000; k++) begin
      @(negedge clk);
      if (kind == 0 && ev_valid && ev_rank == r) begin
        mode_count("SETTLING from the cycle after a VRR handshake");
        break;
      end
      if (kind == 1 && oreg_valid && oreg_rank == r && oreg_loaded == cycle - 1) begin
        mode_count("SETTLING in the first cycle a VRR is shown");
        break;
      end
      if (kind == 2 && (mode_pending(r) || m_queue[r].size() != 0)) break;
    end
    mode_note("SETTLING", r);
    state_q[r] = RANK_SETTLING;
  endtask

  // Settled once the port holds nothing of the rank
  task automatic mode_settle(input int r, input rank_state_e next_state);
    mode_wait_load(r);
    state_q[r] = next_state;
  endtask

  task automatic mode_self_refresh(input int r);
    mode_start_settling(r);
    if ($urandom_range(0, 3) == 0) begin
      wait_cycles($urandom_range(1, 40));
      @(negedge clk);
      mode_note("aborted entry", r);
      state_q[r] = RANK_ACTIVE;
      mode_count("self-refresh entry aborted");
      return;
    end
    mode_settle(r, RANK_SELF_REFRESH);
    mode_note("SELF_REFRESH", r);
    wait_cycles($urandom_range(0, 400));
    @(negedge clk);
    mode_note("self-refresh exit", r);
    state_q[r] = RANK_ACTIVE;
  endtask

  // Disabled rank: counts held at the ceiling, so no vrr_ok, until the
  // conservative start has been worked off
  task automatic mode_disable(input int r);
    mode_start_settling(r);
    mode_settle(r, RANK_DISABLED);
    mode_vrr_ok(r, 1'b0);
    mode_note("DISABLED", r);
    wait_cycles($urandom_range(0, 300));
    if ($urandom_range(0, 1) == 0) begin
      @(negedge clk);
      mode_change_cfg(r);
      mode_count("configuration change while DISABLED");
    end
    @(negedge clk);
    state_q[r] = RANK_OPENING;
    wait_cycles($urandom_range(5, 170));
    @(negedge clk);
    mode_note("re-enable", r);
    state_q[r] = RANK_ACTIVE;
    wait_cycles($urandom_range(0, 500));
    @(negedge clk);
    mode_vrr_ok(r, 1'b1);
  endtask

  // TRK_EN cleared at a load with a held bank, with a VRR loaded into the
  // output register in the load cycle, or with queued VRRs, then set again
  task automatic mode_trk_toggle(input int r);
    int kind;
    bit clear_prev;
    bit done;
    kind       = $urandom_range(0, 2);
    clear_prev = 1'b0;
    done       = 1'b0;
    for (int k = 0; k < 3000 && !done; k++) begin
      @(negedge clk);
      if (clear_prev) begin
        case (kind)
          0: done = mode_held(r);
          1: done = oreg_valid && oreg_rank == r && oreg_loaded == cycle - 1;
          default: done = m_queue[r].size() != 0 || mode_pending(r);
        endcase
      end
      clear_prev = mode_port_clear(r);
    end
    if (!done) mode_wait_load(r);
    mode_note("TRK_EN cleared", r);
    cfg_q[r].trk_en = 1'b0;
    wait_cycles($urandom_range(20, 400));
    mode_wait_load(r);
    for (int l = 0; l < ACT_LANES; l++) begin
      if (prev_valid[l] && prev_rank[l] == r)
        mode_count("lane ACT in the cycle before TRK_EN is set");
    end
    cfg_q[r].trk_en = 1'b1;
    device_clear_rank(r);
    mode_count("TRK_EN set again");
  endtask

  // New TRK_PERIOD, BLAST_RADIUS or ROW_MAX in the active set
  function automatic void mode_change_cfg(input int r);
    int old_radius;
    int old_row_max;
    int periods[5] = '{16, 24, 64, 200, 400};
    int row_maxes[3] = '{63, 95, int'(ROW_MAX_RESET)};
    old_radius  = int'(cfg_q[r].blast_radius);
    old_row_max = int'(cfg_q[r].row_max);
    case ($urandom_range(
        0, 3
    ))
      0: cfg_q[r].trk_period = TRK_PERIOD_WIDTH'(periods[$urandom_range(0, 4)]);
      1: cfg_q[r].blast_radius = RADIUS_WIDTH'($urandom_range(RADIUS_MIN, RADIUS_MAX));
      2: cfg_q[r].trk_gap = TRK_GAP_WIDTH'($urandom_range(0, 8));
      default: cfg_q[r].row_max = ROW_WIDTH'(row_maxes[$urandom_range(0, 2)]);
    endcase
    mode_after_change(r, old_radius, old_row_max);
  endfunction

  function automatic void mode_after_change(input int r, input int old_radius,
                                            input int old_row_max);
    bit above;
    above = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      foreach (m_victims[r][b][i]) above |= m_victims[r][b][i] > int'(cfg_q[r].row_max);
    end
    if (above) mode_count("ROW_MAX lowered below a pending victim");
    if (int'(cfg_q[r].blast_radius) < old_radius && mode_pending(r)) begin
      mode_count("radius lowered under a pending mitigation");
    end
    if (int'(cfg_q[r].blast_radius) > old_radius && mode_pending(r)) begin
      mode_count("radius raised over a pending mitigation");
    end
    device_new_pairs(r, old_radius, old_row_max, int'(cfg_q[r].blast_radius),
                     int'(cfg_q[r].row_max));
  endfunction

  // A commit timed against the model's own operations in flight: at the
  // write of a mitigation (load in its decision cycle), one cycle after it,
  // in the stage-1 cycle of an activation, a raised period while a bank is
  // held, or a gap that turns the decision of a period end, changed in the
  // cycle the gap is taken or in the cycle after it
  task automatic mode_commit(input int r);
    int kind;
    bit done;
    int old_period;
    int old_radius;
    int old_row_max;
    int lead;
    kind = $urandom_range(0, 5);
    done = 1'b0;
    for (int k = 0; k < 3000 && !done; k++) begin
      @(negedge clk);
      case (kind)
        0, 1: begin
          foreach (m_flight[r][i]) begin
            if (!m_flight[r][i].cancelled && m_flight[r][i].decided && m_flight[r][i].mitigate
                && cycle - m_flight[r][i].entered == WRITE_DELAY) begin
              done = 1'b1;
            end
          end
          if (done) begin
            if (kind == 1) @(negedge clk);
            mode_count(
                (kind == 0) ? "commit in the decision cycle of a mitigation" :
                                     "commit in the write cycle of a mitigation");
            old_radius  = int'(cfg_q[r].blast_radius);
            old_row_max = int'(cfg_q[r].row_max);
            if ($urandom_range(0, 1) == 0) begin
              cfg_q[r].blast_radius = RADIUS_WIDTH'($urandom_range(RADIUS_MIN, RADIUS_MAX));
            end else begin
              cfg_q[r].row_max = (cfg_q[r].row_max == ROW_WIDTH'(95)) ? ROW_WIDTH'(63) :
                  ROW_WIDTH'(95);
            end
            mode_after_change(r, old_radius, old_row_max);
          end
        end
        2: begin
          foreach (m_flight[r][i]) begin
            if (!m_flight[r][i].cancelled && cycle - m_flight[r][i].entered == 1) done = 1'b1;
          end
          if (done) begin
            mode_count("period changed in the stage-1 cycle of an activation");
            cfg_q[r].trk_period = (cfg_q[r].trk_period > 10'd16) ? 10'd16 : 10'd24;
          end
        end
        3: begin
          if (mode_held(r)) begin
            done                = 1'b1;
            old_period          = int'(cfg_q[r].trk_period);
            cfg_q[r].trk_period = TRK_PERIOD_WIDTH'(old_period + $urandom_range(100, 300));
            mode_count("period raised while a bank is held");
          end
        end
        default: begin
          foreach (m_flight[r][i]) begin
            op_t op;
            op = m_flight[r][i];
            if (!done && !op.cancelled && cycle - op.entered == kind - 2
                && m_period[r][op.bank] + 1 >= op.t_limit
                && m_victims[r][op.bank].size() == 0) begin
              done = 1'b1;
              lead = model_lead(r, op.bank, op.row);
              cfg_q[r].trk_gap = TRK_GAP_WIDTH'((lead >= int'(cfg_q[r].trk_gap)) ? lead + 1 : lead);
              mode_count(
                  (kind == 4) ? "gap turning a period end changed in the cycle it is taken" :
                                       "gap turning a period end changed in the cycle after it is taken");
            end
          end
        end
      endcase
    end
    if (!done) begin
      @(negedge clk);
      mode_change_cfg(r);
    end
    mode_note("commit", r);
  endtask

  task automatic mode_configure();
    port_rules = 1'b1;
    tvrr       = ($urandom_range(0, 1) != 0) ? 2 : int'(TVRR_RESET);
    for (int r = 0; r < NUM_RANKS; r++) begin
      cfg_q[r].trk_period   = 10'd16;
      cfg_q[r].blast_radius = RADIUS_WIDTH'($urandom_range(RADIUS_MIN, RADIUS_MAX));
      cfg_q[r].row_max      = ROW_WIDTH'(95);
      cfg_q[r].trk_gap      = TRK_GAP_WIDTH'($urandom_range(0, 4));
    end
    act_percent   = 80;
    ready_percent = 20;
  endtask

  task automatic mode_run();
    int stop;
    stop = cycle + run_cycles;
    while (cycle < stop) begin
      int r;
      r = $urandom_range(0, NUM_RANKS - 1);
      case (test_name)
        "mode_sr":      mode_self_refresh(r);
        "mode_disable": mode_disable(r);
        "mode_trk_en":  mode_trk_toggle(r);
        default: begin
          mode_commit(r);
          if (cfg_q[r].trk_period > 10'd64 && $urandom_range(0, 1) == 0) begin
            @(negedge clk);
            cfg_q[r].trk_period = 10'd16;
          end
        end
      endcase
      wait_cycles($urandom_range(20, 200));
    end
  endtask

  // Cases each test must have met
  function automatic void mode_report();
    string wanted[$];
    foreach (mode_seen[k]) $display("tracker tb: %0d x %s", mode_seen[k], k);
    $display("tracker tb: deferred mitigations made after a raised period %0d", m_deferred_raised);
    case (test_name)
      "mode_sr": begin
        wanted = '{
            "SETTLING from the cycle after a VRR handshake",
            "SETTLING in the first cycle a VRR is shown",
            "SETTLING with a pending mitigation",
            "SETTLING with a held bank",
            "SETTLING with queued VRRs",
            "SELF_REFRESH with a pending mitigation",
            "self-refresh exit with a held bank",
            "self-refresh entry aborted",
            "aborted entry with a pending mitigation"
        };
      end
      "mode_disable": begin
        wanted = '{
            "DISABLED with a pending mitigation",
            "DISABLED with a held bank",
            "re-enable with a pending mitigation",
            "configuration change while DISABLED"
        };
      end
      "mode_trk_en": begin
        wanted = '{
            "TRK_EN cleared with a held bank",
            "TRK_EN cleared with a VRR waiting at the port",
            "TRK_EN cleared with queued VRRs",
            "TRK_EN set again",
            "lane ACT in the cycle before TRK_EN is set"
        };
      end
      default: begin
        wanted = '{
            "commit in the decision cycle of a mitigation",
            "commit in the write cycle of a mitigation",
            "period changed in the stage-1 cycle of an activation",
            "period raised while a bank is held",
            "commit with a pending mitigation",
            "ROW_MAX lowered below a pending victim",
            "radius lowered under a pending mitigation",
            "radius raised over a pending mitigation",
            "gap turning a period end changed in the cycle it is taken",
            "gap turning a period end changed in the cycle after it is taken"
        };
        if (m_deferred_raised == 0) fail("no deferred mitigation was made after a raised period");
      end
    endcase
    foreach (wanted[i]) begin
      if (!mode_seen.exists(wanted[i])) fail($sformatf("case never met: %s", wanted[i]));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Test control
  // ---------------------------------------------------------------------------
  function automatic bit model_idle();
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (m_queue[r].size() != 0 || m_flight[r].size() != 0) return 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        if (m_victims[r][b].size() != 0) return 1'b0;
      end
    end
    return !oreg_valid && !ev_valid;
  endfunction

  task automatic configure();
    port_rules  = 1'b0;
    oreg_loaded = -1;
    for (int r = 0; r < NUM_RANKS; r++) begin
      cfg_q[r]              = CFG_RESET;
      cfg_q[r].trk_en       = 1'b1;
      cfg_q[r].trk_period   = 10'd64;
      cfg_q[r].blast_radius = 3'd2;
      state_q[r]            = RANK_ACTIVE;
    end
    held_first_on     = 1'b0;
    held_first_checks = 0;
    act_percent   = 70;
    ready_percent = 40;
    dev_check     = 1'b1;
    tvrr          = int'(TVRR_RESET);
    case (test_name)
      "spacing": begin
        act_percent   = 100;
        ready_percent = 60;
        tvrr          = 2;
        for (int r = 0; r < NUM_RANKS; r++) cfg_q[r].trk_period = 10'd32;
      end
      "random", "reset", "trk_off", "vrr_ok": begin
        tvrr = ($urandom_range(0, 1) != 0) ? 2 : int'(TVRR_RESET);
        for (int r = 0; r < NUM_RANKS; r++) begin
          int periods[4] = '{16, 32, 64, 100};
          int gaps[6] = '{0, 1, 2, 4, 8, 100};
          cfg_q[r].trk_period   = TRK_PERIOD_WIDTH'(periods[$urandom_range(0, 3)]);
          cfg_q[r].trk_gap      = TRK_GAP_WIDTH'(gaps[$urandom_range(0, 5)]);
          cfg_q[r].blast_radius = RADIUS_WIDTH'($urandom_range(RADIUS_MIN, RADIUS_MAX));
          cfg_q[r].row_max      = ($urandom_range(0, 1) == 0) ? ROW_MAX_RESET : ROW_WIDTH'(95);
        end
      end
      "decoy": begin
        act_percent   = 80;
        ready_percent = 50;
      end
      "ties": begin
        // Rows in turn lead the minimum by one at most, so only a zero gap
        // mitigates every period and turns the tie pointer
        act_percent   = 100;
        ready_percent = 70;
        for (int r = 0; r < NUM_RANKS; r++) begin
          cfg_q[r].trk_period   = 10'd16;
          cfg_q[r].blast_radius = 3'd1;
          cfg_q[r].trk_gap      = 8'd0;
        end
      end
      "adversarial": begin
        // The pattern of the tracker design note mitigates every period
        // only without a gap
        act_percent   = 100;
        ready_percent = 70;
        for (int r = 0; r < NUM_RANKS; r++) cfg_q[r].trk_gap = 8'd0;
      end
      "adversarial_gap": begin
        act_percent   = 100;
        ready_percent = 70;
      end
      "normalize": begin
        act_percent   = 100;
        ready_percent = 70;
        for (int r = 0; r < NUM_RANKS; r++) cfg_q[r].trk_period = 10'd1000;
      end
      "hold": begin
        act_percent   = 90;
        ready_percent = 1;
        for (int r = 0; r < NUM_RANKS; r++) begin
          cfg_q[r].trk_period   = 10'd16;
          cfg_q[r].blast_radius = 3'd4;
        end
      end
      "mode_sr", "mode_disable", "mode_trk_en", "mode_commit": begin
        mode_configure();
      end
      "held_first": begin
        act_percent   = 90;
        ready_percent = 10;
        held_first_on = 1'b1;
        for (int r = 0; r < NUM_RANKS; r++) begin
          cfg_q[r].trk_period   = 10'd16;
          cfg_q[r].blast_radius = 3'd4;
        end
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    // Every count of a table passes half its range after about 16 * 2^15
    // activations of one bank, at one per TRK_ACT_SPACING cycles
    if (!$value$plusargs("CYCLES=%d", run_cycles)) begin
      run_cycles = (test_name == "normalize") ? 7_000_000 : 20000;
    end
    void'($urandom(seed));
    watchdog_limit    = run_cycles + DRAIN_CYCLES + 1000;
    failed            = 1'b0;
    cycle             = 0;
    decoy_next        = 0;
    lane_acts         = 0;
    vrr_issued        = 0;
    urgent_issued     = 0;
    m_spread_max      = 0;
    m_deferred_raised = 0;
    run_t_eff_max     = 0;
    run_gap_max       = 0;
    m_mitigations     = 0;
    m_skips           = 0;
    m_deferred_skips  = 0;
    m_holds           = 0;
    m_cancels         = 0;
    m_normalized      = 0;
    m_vrr_ops         = 0;
    dev_max_count     = 0;
    dev_max_limit     = 0;
    dev_worst_ratio   = 0.0;
    adv_a_mitigations = 0;
    adv_a_max         = 0;
    draining          = 1'b0;
    force_next_act    = 1'b0;
    configure();
    // A fixed gap for every rank, for measurements against TRK_GAP
    if ($value$plusargs("GAP=%d", gap_override)) begin
      for (int r = 0; r < NUM_RANKS; r++) cfg_q[r].trk_gap = TRK_GAP_WIDTH'(gap_override);
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      src_masked[r] = 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        last_act[r][b]         = -100;
        window_end[r][b]       = 0;
        pattern_step[r][b]     = 0;
        adv_period[r][b]       = 0;
        hold_expect_prev[r][b] = 1'b0;
      end
      model_clear(r);
    end
    for (int l = 0; l < ACT_LANES; l++) begin
      prev_valid[l] = 1'b0;
      prev_rank[l]  = 0;
      prev_bank[l]  = 0;
      prev_row[l]   = 0;
    end
    for (int i = 0; i < TOTAL_BANKS; i++) vrr_ok_hold[i] = 0;
    device_clear();
    vrr_ok      = '1;
    act_valid   = '0;
    act_rank    = '0;
    act_bank    = '0;
    act_row     = '0;
    oreg_valid  = 1'b0;
    oreg_rank   = 0;
    oreg_bank   = 0;
    oreg_row    = 0;
    oreg_urgent = 1'b0;
    ev_valid    = 1'b0;
    ev_rank     = 0;
    ev_bank     = 0;
    ev_row      = 0;

    // Reset, then traffic from the first cycle after it
    rst_n       = 1'b0;
    wait_cycles(4);
    running        = 1'b1;
    force_next_act = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "reset", "held_first": begin
        wait_cycles(run_cycles / 2);
        @(negedge clk);
        rst_n = 1'b0;
        wait_cycles(3);
        force_next_act = 1'b1;
        @(negedge clk);
        rst_n = 1'b1;
        wait_cycles(run_cycles / 2);
      end
      "trk_off": begin
        wait_cycles(run_cycles / 4);
        @(negedge clk);
        cfg_q[1].trk_en = 1'b0;
        state_q[2]      = RANK_SELF_REFRESH;
        device_clear();
        wait_cycles(run_cycles / 4);
        @(negedge clk);
        cfg_q[1].trk_en = 1'b1;
        state_q[2]      = RANK_ACTIVE;
        wait_cycles(run_cycles / 2);
      end
      "mode_sr", "mode_disable", "mode_trk_en", "mode_commit": begin
        mode_run();
      end
      default: begin
        wait_cycles(run_cycles);
      end
    endcase

    // Drain: no ACTs, a willing scheduler, every bank eligible
    draining      = 1'b1;
    act_percent   = 0;
    ready_percent = 100;
    vrr_ok        = '1;
    for (int k = 0; k < DRAIN_CYCLES && !model_idle(); k++) wait_cycles(1);
    wait_cycles(8);
    if (!model_idle()) fail("VRRs not drained");
    if (|block_bus.hold_next) fail("hold still set after drain");
    if (|cand_bus.valid) fail("candidate still valid after drain");
    running = 1'b0;

    $display(
        "tracker tb: test %s seed %0d cycles %0d lane ACTs %0d VRRs %0d (urgent %0d) VRR updates %0d cancelled %0d",
        test_name, seed, cycle, lane_acts, vrr_issued, urgent_issued, m_vrr_ops, m_cancels);
    $display(
        "tracker tb: mitigations %0d skipped periods %0d (%0d deferred) holds %0d model spread max %0d (limit %0d)",
        m_mitigations, m_skips, m_deferred_skips, m_holds, m_spread_max, spread_limit());
    $display("tracker tb: device max count %0d at bound %0d, worst count/bound %0.3f",
             dev_max_count, dev_max_limit, dev_worst_ratio);
    if (test_name.substr(0, 10) == "adversarial") begin
      $display("tracker tb: row A mitigated %0d times, most activations since a victim refresh %0d",
               adv_a_mitigations, adv_a_max);
    end
    if (test_name.substr(0, 4) == "mode_") mode_report();
    if (m_spread_max > spread_limit()) fail("model spread above the derived bound");
    if ((test_name == "normalize") && (m_normalized == 0)) fail("no table was normalized");
    if (test_name == "normalize") $display("tracker tb: tables normalized %0d", m_normalized);
    if (held_first_on) begin
      $display("tracker tb: held-first checks %0d", held_first_checks);
      if (held_first_checks == 0) fail("no candidate was shown while a held bank was eligible");
    end
    if (failed) $display("TEST %s FAILED: %s", test_name, fail_reason);
    else $display("TEST %s PASSED", test_name);
    $finish;
  end

  // Spread bound of the derivation: G_eff + T_eff * H15, with T_eff = T + 2R
  // and G_eff the larger of G and T_eff
  function automatic int spread_limit();
    int limit;
    limit = 0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      int t_eff;
      int g_eff;
      int l;
      t_eff = int'(cfg_q[r].trk_period) + 2 * int'(cfg_q[r].blast_radius);
      t_eff = (run_t_eff_max > t_eff) ? run_t_eff_max : t_eff;
      g_eff = (int'(cfg_q[r].trk_gap) > run_gap_max) ? int'(cfg_q[r].trk_gap) : run_gap_max;
      g_eff = (g_eff > t_eff) ? g_eff : t_eff;
      l     = int'($floor(real'(g_eff) + real'(t_eff) * H15));
      limit = (l > limit) ? l : limit;
    end
    return limit;
  endfunction

endmodule
