// =============================================================================
// crn_tb_tests_trk.sv : tracker-build tests and row-level DRAM device model
// =============================================================================

module crn_tb_tests_trk
  import crn_tb_pkg::*;
#(
    parameter bit TRACKER_EN = 1'b0
) ();

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int ROWS_PER_REF = 32;
  localparam int REF_GROUPS = 8192;
  localparam int AGGRESSORS = 16;
  localparam int HOT_QUEUE = 64;
  localparam real H15 = 3.318228993228993;

  // Row patterns of a hot bank
  localparam int P_NONE = 0;
  localparam int P_MIX = 1;
  localparam int P_DOUBLE = 2;
  localparam int P_TIES = 3;
  localparam int P_MIN = 4;
  localparam int P_FLOOD = 5;
  localparam int P_EDGE = 6;
  localparam int P_SINGLE = 7;
  localparam int P_RANDOM = 8;

  logic clk;
  assign clk = crn_tb.clk;

  longint unsigned        rng;
  cfg_t                   cfg;

  // ---------------------------------------------------------------------------
  // Device model state
  // ---------------------------------------------------------------------------
  // Row keys are flat bank * 2^18 + row. A snapshot holds the count of the
  // neighbour at offset d when row v was last refreshed, keyed by v * 16 + d + 8.
  bit                     dev_on;
  bit                     dev_check;
  int                     dev_radius;
  int                     dev_row_max;
  real                    dev_base;
  int                     act_cnt            [int];
  int                     snap_any           [longint];
  int                     snap_norm          [longint];
  int                     group_nbase        [int];
  int                     ref_ptr            [FLAT_BANKS];
  int                     bank_acts          [FLAT_BANKS];
  int                     n_lane_acts;
  int                     n_vrr_acts;
  int                     n_normal_refs;
  int                     n_vrr_hs           [     RANKS];
  int                     max_pair;
  int                     max_pair_margin;
  int                     max_pair_bound;
  int                     max_plain;
  int                     max_plain_margin;
  int                     max_n;
  int                     n_violations;
  string                  first_violation;
  int                     n_dev_restarts;
  bit                     dev_reset_seen;

  // Per rank: R and ROW_MAX in force, the largest T and R since the table's
  // last reset, the bound's constant part, and activations since the reset
  int                     dev_r_radius       [     RANKS];
  int                     dev_r_row_max      [     RANKS];
  int                     dev_r_tmax         [     RANKS];
  int                     dev_r_rmax         [     RANKS];
  int                     dev_r_gmax         [     RANKS];
  real                    dev_r_base         [     RANKS];
  int                     dev_r_acts         [     RANKS];
  int                     n_dev_new_pairs;

  // ---------------------------------------------------------------------------
  // Row patterns and busy-time measurement
  // ---------------------------------------------------------------------------
  bit                     pat_on;
  int                     pattern            [FLAT_BANKS];
  int                     pat_pos            [FLAT_BANKS];
  int                     next_row           [FLAT_BANKS];
  int                     agg_row            [FLAT_BANKS] [AGGRESSORS];
  int                     n_pat_acts;

  bit                     m_on;
  int                     vrr_end            [FLAT_BANKS];
  int                     vrr_busy           [FLAT_BANKS];
  int                     m_acts             [FLAT_BANKS];
  int                     n_vrr_near_ceiling;
  int                     n_vrr_urgent;
  int                     max_raa_seen;
  int                     n_ceiling_cycles;
  int                     n_act_blocked;

  // ---------------------------------------------------------------------------
  // Spacing-error injection
  // ---------------------------------------------------------------------------
  bit                     sp_arm;
  bit                     sp_fire;
  int                     sp_rank;
  int                     sp_gap;
  int                     sp_state;
  int                     sp_bank;
  int                     sp_row;
  int                     sp_at;
  logic            [ 5:0] sp_expect;
  logic            [31:0] sp_capture;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int rnd(input int n);
    rng = rng_step(rng);
    return rng_pick(rng, n);
  endfunction

  function automatic int now();
    return crn_tb.cycle;
  endfunction

  task automatic cyc(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_disabled(input int r);
    int limit;
    limit = now() + 10_000;
    while (crn_tb.u_model.state[r] != S_DISABLED) begin
      if (now() > limit) crn_tb.fail($sformatf("rank %0d not disabled", r));
      @(posedge clk);
    end
  endtask

  function automatic int row_key(input int fb, input int row);
    return fb * (1 << 18) + row;
  endfunction

  function automatic longint pair_key(input int v_key, input int d);
    return longint'(v_key) * 16 + longint'(d) + 64'd8;
  endfunction

  function automatic int count_of(input int key);
    return act_cnt.exists(key) ? act_cnt[key] : 0;
  endfunction

  // Bound of the tracker design note, section 4.5, rounded up
  function automatic int bound_of(input int n);
    return int'($ceil(dev_base + real'(n) / 16.0));
  endfunction

  function automatic int bound_rank(input int r, input int n);
    return int'($ceil(dev_r_base[r] + real'(n) / 16.0));
  endfunction

  // Ge, the larger of TRK_GAP and Te, replaces Te in the spread and the
  // minimum offset (section 11.7)
  function automatic real gap_of(input cfg_t c);
    int te;
    te = c.trk_period + 2 * c.blast_radius;
    return real'((c.trk_gap > te) ? c.trk_gap : te);
  endfunction

  function automatic real base_of(input cfg_t c);
    real te;
    te = real'(c.trk_period + 2 * c.blast_radius);
    return gap_of(c) + te * H15 + real'(c.trk_period + 2 * c.blast_radius + 6) + gap_of(c);
  endfunction

  task automatic dev_clear(input cfg_t c);
    act_cnt.delete();
    snap_any.delete();
    snap_norm.delete();
    group_nbase.delete();
    dev_radius       = c.blast_radius;
    dev_row_max      = c.row_max;
    dev_base         = base_of(c);
    /*verilator unroll_disable*/
    for (int r = 0; r < RANKS; r++) begin
      dev_r_acts[r] = 0;
      dev_follow(r, c, 1'b1);
    end
    n_lane_acts      = 0;
    n_vrr_acts       = 0;
    n_normal_refs    = 0;
    max_pair         = 0;
    max_pair_margin  = -1_000_000;
    max_pair_bound   = 0;
    max_plain        = 0;
    max_plain_margin = -1_000_000;
    max_n            = 0;
    n_violations     = 0;
    first_violation  = "";
    n_dev_restarts   = 0;
    n_dev_new_pairs  = 0;
    for (int r = 0; r < RANKS; r++) n_vrr_hs[r] = 0;
    // The device's own refresh counter starts anywhere
    for (int b = 0; b < FLAT_BANKS; b++) begin
      ref_ptr[b]   = rnd(REF_GROUPS);
      bank_acts[b] = 0;
    end
  endtask

  // Forget the counts of the given ranks, keep the statistics
  function automatic void dev_restart(input logic [3:0] ranks);
    int     keys [$];
    longint lkeys[$];
    foreach (act_cnt[k]) if (ranks[2'(k>>23)]) keys.push_back(k);
    foreach (keys[i]) act_cnt.delete(keys[i]);
    keys.delete();
    foreach (group_nbase[k]) if (ranks[2'(k>>18)]) keys.push_back(k);
    foreach (keys[i]) group_nbase.delete(keys[i]);
    foreach (snap_any[k]) if (ranks[2'(k>>27)]) lkeys.push_back(k);
    foreach (lkeys[i]) snap_any.delete(lkeys[i]);
    lkeys.delete();
    foreach (snap_norm[k]) if (ranks[2'(k>>27)]) lkeys.push_back(k);
    foreach (lkeys[i]) snap_norm.delete(lkeys[i]);
    for (int b = 0; b < FLAT_BANKS; b++) if (ranks[b/BANKS]) bank_acts[b] = 0;
    for (int r = 0; r < RANKS; r++) if (ranks[r]) dev_r_acts[r] = 0;
    n_dev_restarts++;
  endfunction

  // The bound across commits (section 11.7): B with the largest T, R and G
  // in force since the table's last reset, a pair that a raised R or ROW_MAX
  // adds counted from the first cycle of the new set, a removed pair no
  // longer checked
  function automatic void dev_follow(input int r, input cfg_t a, input bit fresh);
    int     x;
    int     v;
    int     fb;
    cfg_t   m;
    if (fresh || (dev_r_acts[r] == 0)) begin
      dev_r_tmax[r] = a.trk_period;
      dev_r_rmax[r] = a.blast_radius;
      dev_r_gmax[r] = a.trk_gap;
    end else begin
      if ((a.blast_radius > dev_r_radius[r]) || (a.row_max > dev_r_row_max[r])) begin
        foreach (act_cnt[k]) begin
          if ((k >> 23) == r) begin
            fb = k >> 18;
            x  = k & ((1 << 18) - 1);
            for (int d = -a.blast_radius; d <= a.blast_radius; d++) begin
              v = x + d;
              if ((d != 0) && (v >= 0) && (v <= a.row_max) &&
                  ((d > dev_r_radius[r]) || (-d > dev_r_radius[r]) || (v > dev_r_row_max[r]))) begin
                snap_any[pair_key(row_key(fb, v), -d)]  = act_cnt[k];
                snap_norm[pair_key(row_key(fb, v), -d)] = act_cnt[k];
              end
            end
          end
        end
        n_dev_new_pairs++;
      end
      if (a.trk_period > dev_r_tmax[r]) dev_r_tmax[r] = a.trk_period;
      if (a.blast_radius > dev_r_rmax[r]) dev_r_rmax[r] = a.blast_radius;
      if (a.trk_gap > dev_r_gmax[r]) dev_r_gmax[r] = a.trk_gap;
    end
    dev_r_radius[r]   = a.blast_radius;
    dev_r_row_max[r]  = a.row_max;
    m                 = a;
    m.trk_period      = dev_r_tmax[r];
    m.blast_radius    = dev_r_rmax[r];
    m.trk_gap         = dev_r_gmax[r];
    dev_r_base[r]     = base_of(m);
  endfunction

  // Once per cycle: restart a rank's counts while its TRK_EN is 0 (a table
  // emptied by TRK_EN counts as reset), and follow its active set
  function automatic void dev_cfg_step();
    cfg_t a;
    /*verilator unroll_disable*/
    for (int r = 0; r < RANKS; r++) begin
      a = crn_tb.u_model.active[r];
      if (a.trk_en == 0) begin
        if (dev_r_acts[r] != 0) dev_restart(4'(1 << r));
        dev_follow(r, a, 1'b1);
      end else if ((a.blast_radius != dev_r_radius[r]) || (a.row_max != dev_r_row_max[r]) ||
                   (a.trk_period > dev_r_tmax[r]) || (a.trk_gap > dev_r_gmax[r]) ||
                   (dev_r_acts[r] == 0)) begin
        dev_follow(r, a, 1'b0);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Device model: refresh and activation
  // ---------------------------------------------------------------------------
  function automatic void take_snapshot(input int fb, input int v, input bit normal);
    int x;
    int r;
    r = fb / BANKS;
    for (int d = -dev_r_radius[r]; d <= dev_r_radius[r]; d++) begin
      x = v + d;
      if ((d != 0) && (x >= 0) && (x <= dev_r_row_max[r]) && act_cnt.exists(row_key(fb, x))) begin
        snap_any[pair_key(row_key(fb, v), d)] = act_cnt[row_key(fb, x)];
        if (normal) snap_norm[pair_key(row_key(fb, v), d)] = act_cnt[row_key(fb, x)];
      end
    end
  endfunction

  function automatic void normal_refresh(input int fb);
    int g;
    g = ref_ptr[fb];
    /*verilator unroll_disable*/
    for (int i = 0; i < ROWS_PER_REF; i++) begin
      if (g * ROWS_PER_REF + i <= dev_r_row_max[fb/BANKS]) take_snapshot(fb, g * ROWS_PER_REF + i, 1'b1);
    end
    group_nbase[fb*REF_GROUPS+g] = bank_acts[fb];
    ref_ptr[fb] = (g + 1) % REF_GROUPS;
    n_normal_refs++;
  endfunction

  function automatic void activate(input int fb, input int x);
    int    v;
    int    key;
    int    pair;
    int    plain;
    int    n;
    int    b;
    longint pk;
    int    r;
    r = fb / BANKS;
    key = row_key(fb, x);
    act_cnt[key] = count_of(key) + 1;
    bank_acts[fb]++;
    dev_r_acts[r]++;
    for (int d = -dev_r_radius[r]; d <= dev_r_radius[r]; d++) begin
      v = x + d;
      if ((d != 0) && (v >= 0) && (v <= dev_r_row_max[r])) begin
        // x sits at offset -d from its victim v
        pk    = pair_key(row_key(fb, v), -d);
        pair  = act_cnt[key] - (snap_any.exists(pk) ? snap_any[pk] : 0);
        plain = act_cnt[key] - (snap_norm.exists(pk) ? snap_norm[pk] : 0);
        n = bank_acts[fb];
        if (group_nbase.exists(fb * REF_GROUPS + v / ROWS_PER_REF)) begin
          n = n - group_nbase[fb*REF_GROUPS+v/ROWS_PER_REF];
        end
        b = bound_rank(r, n);
        if (n > max_n) max_n = n;
        if (pair > max_pair) max_pair = pair;
        if (pair - b > max_pair_margin) begin
          max_pair_margin = pair - b;
          max_pair_bound  = b;
        end
        if (plain > max_plain) max_plain = plain;
        if (plain - b > max_plain_margin) max_plain_margin = plain - b;
        if (pair > b) begin
          n_violations++;
          if (first_violation == "") begin
            first_violation = $sformatf(
                "cycle %0d rank %0d bank %0d row %0d: %0d activations since the last refresh of victim %0d, threshold %0d (N %0d)",
                now(),
                fb / BANKS,
                fb % BANKS,
                x,
                pair,
                v,
                b,
                n
            );
          end
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Row patterns
  // ---------------------------------------------------------------------------
  function automatic int decoy_row();
    return rnd(dev_row_max + 1);
  endfunction

  // Section 4.6 pattern: per period of 64, row 0 three times, one row in
  // turn five times, the other 14 rows four times each
  function automatic int min_pattern_row(input int fb);
    int period;
    int k;
    int special;
    int seen;
    period  = pat_pos[fb] / 64;
    k       = pat_pos[fb] % 64;
    special = 1 + (period % 15);
    seen    = 0;
    /*verilator unroll_disable*/
    for (int j = 0; j < 5; j++) begin
      /*verilator unroll_disable*/
      for (int i = 0; i < AGGRESSORS; i++) begin
        if ((j < 3) || ((j == 3) && (i != 0)) || ((j == 4) && (i == special))) begin
          if (seen == k) return agg_row[fb][i];
          seen++;
        end
      end
    end
    return agg_row[fb][0];
  endfunction

  function automatic int pick_row(input int fb);
    int p;
    int acc;
    case (pattern[fb])
      P_MIX: begin
        // weights 1..16, one ACT in five to a decoy
        if (rnd(5) == 0) return decoy_row();
        p   = rnd(136);
        acc = 0;
        /*verilator unroll_disable*/
        for (int i = 0; i < AGGRESSORS; i++) begin
          acc += i + 1;
          if (p < acc) return agg_row[fb][i];
        end
        return agg_row[fb][0];
      end
      P_DOUBLE: begin
        if (rnd(100) < 15) return decoy_row();
        return agg_row[fb][rnd(2)];
      end
      P_TIES:  return agg_row[fb][pat_pos[fb]%AGGRESSORS];
      P_MIN:   return min_pattern_row(fb);
      P_FLOOD: begin
        if (rnd(100) < 70) return decoy_row();
        return agg_row[fb][rnd(4)];
      end
      P_EDGE: begin
        if (rnd(5) == 0) return decoy_row();
        return agg_row[fb][rnd(5)];
      end
      P_SINGLE: begin
        if (rnd(8) == 0) return agg_row[fb][1];
        return agg_row[fb][0];
      end
      default: return decoy_row();
    endcase
  endfunction

  function automatic void set_pattern(input int fb, input int kind);
    int base;
    pattern[fb] = kind;
    pat_pos[fb] = 0;
    base        = 64 + rnd(dev_row_max - 256);
    /*verilator unroll_disable*/
    for (int i = 0; i < AGGRESSORS; i++) begin
      case (kind)
        // aggressors 4 apart, so that the middle row is a victim of two
        P_MIX, P_FLOOD, P_SINGLE: agg_row[fb][i] = base + 4 * i;
        P_DOUBLE:                 agg_row[fb][i] = base + 2 * i;
        P_EDGE: begin
          case (i)
            0:       agg_row[fb][i] = 0;
            1:       agg_row[fb][i] = 2;
            2:       agg_row[fb][i] = dev_row_max;
            3:       agg_row[fb][i] = dev_row_max - 2;
            default: agg_row[fb][i] = base + i;
          endcase
        end
        default:                  agg_row[fb][i] = base + 3 * i;
      endcase
    end
    next_row[fb] = pick_row(fb);
  endfunction

  function automatic void clear_patterns();
    for (int b = 0; b < FLAT_BANKS; b++) pattern[b] = P_NONE;
    n_pat_acts = 0;
  endfunction

  // The scheduler model picks random rows, so the rows of hot banks are put
  // on the lanes from the copy that the step below leaves in the scheduler
  // model at every edge. The scheduler model still picks banks and times.
  // The queues of hot banks are set in the middle of the cycle, after the
  // scheduler model has picked its candidates.
  int vrr_set;

  task automatic drive_hot();
    // The scheduler model accepts a VRR only once the whole set of its bank
    // has been idle for tRC, but stops ACTs only to the VRR's own bank. The
    // other hot banks of that set are therefore paused while a VRR waits.
    vrr_set = -1;
    if (crn_tb.req_valid && (int'(crn_tb.req_cmd) == C_VRR) && !hot_auto && !mc_mode) begin
      for (int b = 0; b < BANKS; b++) begin
        if (crn_tb.req_banks[b]) vrr_set = int'(crn_tb.req_rank) * SETS + b % SETS;
      end
    end
    for (int b = 0; b < FLAT_BANKS; b++) begin
      if ((pattern[b] != P_NONE) && hot_rank_on[b/BANKS]) begin
        if ((b / BANKS) * SETS + b % SETS == vrr_set) crn_tb.u_sched.queue[b] = 0;
        else crn_tb.u_sched.queue[b] = HOT_QUEUE;
      end
    end
  endtask

  initial begin : hot_drive
    forever begin
      @(negedge clk);
      if (pat_on) drive_hot();
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle step
  // ---------------------------------------------------------------------------
  // Step temporaries
  int          s_rank;
  int          s_cmd;
  int          s_fb;
  int          s_row;
  int          s_end;
  logic [31:0] s_banks;

  initial begin
    dev_on          = 1'b0;
    pat_on          = 1'b0;
    m_on            = 1'b0;
    sp_arm          = 1'b0;
    sp_fire         = 1'b0;
    sp_state        = 0;
    spacing_sva_off = 1'b0;
    mc_mode         = 1'b0;
    dev_reset_seen  = 1'b0;
    hot_auto        = TRACKER_EN && !$test$plusargs("TRK_OFF");
    hot_started     = 1'b0;
    hot_period      = 0;
    hot_radius      = 0;
    for (int r = 0; r < RANKS; r++) hot_rank_on[r] = 1'b1;
    for (int b = 0; b < FLAT_BANKS; b++) begin
      pattern[b]  = P_NONE;
      vrr_end[b]  = 0;
      vrr_busy[b] = 0;
      m_acts[b]   = 0;
    end
  end

  always @(posedge clk) begin : step
    // The tables are empty after a reset of the engine, so the device model
    // counts again from there (section 11.7 counts N from the table's reset)
    if (dev_on && !crn_tb.rst_n && !dev_reset_seen) dev_restart(4'hF);
    dev_reset_seen = !crn_tb.rst_n;
    if (dev_on && crn_tb.rst_n) begin
      dev_cfg_step();

      // Command handshake
      if (crn_tb.req_valid && crn_tb.req_ready) begin
        s_rank  = int'(crn_tb.req_rank);
        s_cmd   = int'(crn_tb.req_cmd);
        s_banks = crn_tb.req_banks;
        if (cmd_is_ref(s_cmd)) begin
          /*verilator unroll_disable*/
          for (int b = 0; b < BANKS; b++) if (s_banks[b]) normal_refresh(s_rank * BANKS + b);
        end else if (s_cmd == C_VRR) begin
          s_fb = s_rank * BANKS;
          for (int b = 0; b < BANKS; b++) if (s_banks[b]) s_fb = s_rank * BANKS + b;
          s_row = int'(crn_tb.req_row);
          take_snapshot(s_fb, s_row, 1'b0);
          activate(s_fb, s_row);
          n_vrr_acts++;
          n_vrr_hs[s_rank]++;
          if (crn_tb.req_urgent) n_vrr_urgent++;
          if (crn_tb.u_model.raa[s_fb] >= crn_tb.u_model.active[s_rank].raa_mmt - 4) begin
            n_vrr_near_ceiling++;
          end
          if (m_on) begin
            s_end = now() + cmd_window(crn_tb.u_model.active[s_rank], C_VRR);
            if (s_end > vrr_end[s_fb]) begin
              vrr_busy[s_fb] += s_end - ((vrr_end[s_fb] > now()) ? vrr_end[s_fb] : now());
              vrr_end[s_fb] = s_end;
            end
          end
        end
      end

      // Lane ACTs
      for (int l = 0; l < LANES; l++) begin
        if (crn_tb.act_valid[l]) begin
          s_fb  = int'(crn_tb.act_rank[l]) * BANKS + int'(crn_tb.act_bank[l]);
          s_row = int'(crn_tb.act_row[l]);
          if (crn_tb.blocked[s_fb]) n_act_blocked++;
          if (pat_on && (pattern[s_fb] != P_NONE) && !(crn_tb.act_injected && (l == 0))) begin
            if (s_row != next_row[s_fb]) begin
              crn_tb.fail(
                  $sformatf(
                  "row override lost: bank %0d row %0d expected %0d", s_fb, s_row, next_row[s_fb]));
            end
            pat_pos[s_fb]++;
            n_pat_acts++;
            next_row[s_fb] = pick_row(s_fb);
          end
          activate(s_fb, s_row);
          n_lane_acts++;
          if (m_on) m_acts[s_fb]++;
        end
      end
      if (dev_check && (n_violations > 0)) begin
        crn_tb.fail({"device model: ", first_violation});
      end

      // Ceiling watch
      for (int b = 0; b < FLAT_BANKS; b++) begin
        if (crn_tb.u_model.state[b/BANKS] == S_ACTIVE) begin
          if (crn_tb.u_model.raa[b] > max_raa_seen) max_raa_seen = crn_tb.u_model.raa[b];
          if (crn_tb.u_model.raa[b] >= crn_tb.u_model.active[b/BANKS].raa_mmt) n_ceiling_cycles++;
        end
      end
    end

    spacing_step();

    // Hot rows for the lanes of the next cycle
    if (pat_on || crn_tb.u_sched.hot_on) begin
      crn_tb.u_sched.hot_on <= pat_on;
      for (int b = 0; b < FLAT_BANKS; b++) begin
        crn_tb.u_sched.hot_valid[b] <= (pattern[b] != P_NONE);
        crn_tb.u_sched.hot_row[b]   <= 18'(next_row[b]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Spacing-error injection
  // ---------------------------------------------------------------------------
  // State 1 waits for an ACT of the rank, state 2 counts down to the cycle in
  // which the injection request must be set (two cycles ahead of the ACT),
  // state 3 samples the injected ACT. The request itself is driven from the
  // process that drives the hot rows.
  task automatic spacing_step();
    case (sp_state)
      1: begin
        for (int l = 0; l < LANES; l++) begin
          if ((sp_state == 1) && crn_tb.act_valid[l] && (int'(crn_tb.act_rank[l]) == sp_rank) &&
              !crn_tb.act_injected) begin
            sp_bank  = int'(crn_tb.act_bank[l]);
            sp_at    = now() + sp_gap;
            sp_row   = rnd(1 << 18);
            sp_state = 2;
          end
        end
        if (sp_state == 2) spacing_request();
      end
      2: spacing_request();
      3: begin
        if (now() == sp_at) begin
          if (!(crn_tb.act_valid[0] && crn_tb.act_injected &&
                (int'(crn_tb.act_rank[0]) == sp_rank) && (int'(crn_tb.act_bank[0]) == sp_bank))) begin
            crn_tb.fail($sformatf("injected ACT missing in cycle %0d", sp_at));
          end
          sp_expect = '0;
          sp_expect[E_ACT_SPACING] = (sp_gap < ACT_SPACING);
          sp_expect[E_ACT_BLOCKED] = crn_tb.blocked[sp_rank*BANKS+sp_bank];
          sp_expect[E_ACT_SAME_RANK] = crn_tb.act_valid[1] && (int'(crn_tb.act_rank[1]) == sp_rank);
          sp_capture = {6'b0, 1'b0, 2'(sp_rank), 5'(sp_bank), 18'(sp_row)};
          sp_state = 0;
        end
      end
      default: sp_state = sp_arm ? 1 : 0;
    endcase
  endtask

  task automatic spacing_request();
    if (now() == sp_at - 2) begin
      sp_fire  = 1'b1;
      sp_arm   = 1'b0;
      sp_state = 3;
    end
  endtask

  task automatic inject_spacing(input int rank, input int gap);
    int limit;
    sp_rank  = rank;
    sp_gap   = gap;
    sp_state = 0;
    sp_arm   = 1'b1;
    limit    = now() + 20_000;
    fork
      begin : timeout
        while (sp_arm || (sp_state != 0)) begin
          if (now() > limit) crn_tb.fail("no ACT to inject behind");
          @(posedge crn_tb.clk);
        end
      end
      begin : request
        wait (sp_fire);
        crn_tb.u_sched.inject_rank <= sp_rank;
        crn_tb.u_sched.inject_bank <= sp_bank;
        crn_tb.u_sched.inject_row  <= sp_row;
        crn_tb.u_sched.inject_req  <= 1'b1;
        sp_fire = 1'b0;
      end
    join
    cyc(1);
    $display("injected ACT rank %0d bank %0d row %0d in cycle %0d, %0d cycles after the last",
             sp_rank, sp_bank, sp_row, sp_at, gap);
  endtask

  bit spacing_sva_off;

  // ---------------------------------------------------------------------------
  // Hot-row traffic in the other tests (tracker build)
  // ---------------------------------------------------------------------------
  // In the tracker build every test outside this file runs with TRK_EN set and
  // three hot banks per rank, so that VRRs compete with refresh and RFM for
  // the port. The test's own traffic setting decides when a rank has traffic,
  // and the device model checks the bound of section 11.7 throughout.
  // +TRK_OFF runs such a test with the tracker off.
  localparam int HOT_PER_RANK = 3;

  bit   hot_auto;
  bit   hot_started;
  bit   hot_rank_on[RANKS];
  int   hot_period;
  int   hot_radius;
  int   hot_banks  [$];

  // Tracker fields of a test's configuration: the reset values. A shorter
  // period or a wider radius raises the VRR demand above what the scheduler
  // model serves under withholding, and then every bank of a rank ends up
  // held (section 11.3), which these tests do not set out to measure.
  function automatic cfg_t hot_cfg(input cfg_t c);
    int seed;
    if (!hot_auto) return c;
    if (hot_period == 0) begin
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      rng        = rng_seed(seed, 7);
      hot_period = cfg_reset().trk_period;
      hot_radius = cfg_reset().blast_radius;
    end
    c.trk_en       = 1;
    c.trk_period   = hot_period;
    c.blast_radius = hot_radius;
    return c;
  endfunction

  // Called once the test's first start has programmed and enabled the ranks
  task automatic hot_begin(input cfg_t c);
    int kinds[7] = '{P_MIX, P_DOUBLE, P_TIES, P_MIN, P_FLOOD, P_EDGE, P_SINGLE};
    int fb;
    if (!hot_auto || hot_started) return;

    // Return at once after the failure, because the process runs on until it
    // next waits and the bank draw below never ends on an unseeded generator
    if (c.trk_en == 0) begin
      crn_tb.fail("hot-row traffic needs TRK_EN in the test's configuration");
      return;
    end

    hot_started = 1'b1;
    dev_clear(c);
    clear_patterns();
    hot_banks.delete();
    /*verilator unroll_disable*/
    for (int r = 0; r < RANKS; r++) begin
      /*verilator unroll_disable*/
      for (int k = 0; k < HOT_PER_RANK; k++) begin
        do fb = r * BANKS + rnd(BANKS); while (pattern[fb] != P_NONE);
        set_pattern(fb, kinds[rnd(7)]);
        hot_banks.push_back(fb);
      end
    end
    $display("hot rows: T %0d R %0d, banks %p", c.trk_period, c.blast_radius, hot_banks);
    dev_on    = 1'b1;
    dev_check = 1'b1;
    pat_on    = 1'b1;
  endtask

  // Traffic of a rank's hot banks off or on again
  function automatic void hot_rank(input int r, input bit on);
    hot_rank_on[r] = on;
  endfunction

  task automatic hot_report();
    int te;
    int limit;
    if (!hot_started) return;
    te    = hot_period + 2 * hot_radius;
    limit = int'($floor(gap_of(cfg_from_hot()) + real'(te) * H15));
    $display(
        "tracker model: %0d mitigations, %0d holds, %0d VRRs issued and checked, %0d VRR request cycles checked, %0d urgent, %0d VRR activations entered, %0d cancelled, %0d hold-block checks, largest queue %0d, spread %0d (limit %0d), %0d victims pending",
        crn_tb.u_model.trk_mitigations, crn_tb.u_model.trk_holds,
        crn_tb.u_model.trk_vrr_checked, crn_tb.u_model.trk_req_checked,
        crn_tb.u_model.trk_urgent_checked, crn_tb.u_model.trk_vrr_entered,
        crn_tb.u_model.trk_cancels, crn_tb.u_model.trk_hold_checked,
        crn_tb.u_model.trk_max_queue, crn_tb.u_model.trk_spread_max, limit,
        crn_tb.u_model.trk_pending());
    $display("hot rows: %0d pattern ACTs, device model restarted %0d times", n_pat_acts,
             n_dev_restarts);
    report_device(cfg_from_hot());
    if (crn_tb.u_model.trk_vrr_checked == 0) crn_tb.fail("hot-row traffic: no VRR was issued");
    if (crn_tb.u_model.trk_spread_max > limit) crn_tb.fail("tracker model spread above the bound");
    if (n_violations != 0) crn_tb.fail({"device model: ", first_violation});
  endtask

  function automatic cfg_t cfg_from_hot();
    cfg_t c;
    c              = cfg_reset();
    c.trk_en       = 1;
    c.trk_period   = hot_period;
    c.blast_radius = hot_radius;
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // Common start and report
  // ---------------------------------------------------------------------------
  task automatic setup(input cfg_t c, input int watchdog);
    int seed;
    hot_auto = 1'b0;
    if (!crn_tb.TRACKER_EN) crn_tb.fail("test needs the tracker build");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng                   = rng_seed(seed, 7);
    crn_tb.watchdog_limit = watchdog;
    max_raa_seen          = 0;
    n_ceiling_cycles      = 0;
    n_act_blocked         = 0;
    n_vrr_near_ceiling    = 0;
    n_vrr_urgent          = 0;
    dev_clear(c);
    dev_check = 1'b0;
    dev_on    = 1'b1;
  endtask

  task automatic report_device(input cfg_t c);
    int te;
    te = c.trk_period + 2 * c.blast_radius;
    $display(
        "device threshold: T %0d R %0d G %0d Te %0d Ge %0.0f, spread %0.1f + service %0d + offset %0.0f = %0.1f, plus N/16",
        c.trk_period, c.blast_radius, c.trk_gap, te, gap_of(c), gap_of(c) + real'(te) * H15, te + 6,
        gap_of(c), dev_base);
    $display("device threshold at the largest N of the run (%0d): %0d", max_n, bound_of(max_n));
    $display(
        "device model: %0d lane ACTs, %0d VRR activations, %0d bank refreshes, %0d rows activated",
        n_lane_acts, n_vrr_acts, n_normal_refs, act_cnt.num());
    $display(
        "device model: largest count of a neighbour since a refresh %0d, closest to its threshold %0d (threshold %0d), violations %0d",
        max_pair, max_pair_margin, max_pair_bound, n_violations);
    $display(
        "device model: with victim refresh ignored the largest count is %0d, %0d over its threshold",
        max_plain, max_plain_margin);
    $display("tracker model: %0d VRRs checked, %0d banks unchecked after a spacing error",
             crn_tb.u_model.trk_vrr_checked, crn_tb.u_model.trk_n_inexact);
  endtask

  // ---------------------------------------------------------------------------
  // hot_rows
  // ---------------------------------------------------------------------------
  task automatic t_hot_rows();
    hot_rows_run(1'b0);
  endtask

  task automatic hot_rows_run(input bit gap_max);
    int hot  [$];
    int kinds[$];
    int limit;
    cfg = cfg_reset();
    cfg.trk_en = 1;
    if (gap_max) cfg.trk_gap = TRK_GAP_MAX;
    setup(cfg, 300_000);
    clear_patterns();
    // rank 0: every pattern; rank 1 and 3: a mix
    hot = '{0, 5, 10, 15, 20, 27, 31, 32 + 3, 32 + 9, 32 + 14, 32 + 30, 96 + 7, 96 + 18, 96 + 24};
    kinds = '{
        P_MIX,
        P_DOUBLE,
        P_TIES,
        P_MIN,
        P_FLOOD,
        P_EDGE,
        P_MIN,
        P_MIX,
        P_MIN,
        P_TIES,
        P_DOUBLE,
        P_FLOOD,
        P_MIX,
        P_TIES
    };
    for (int i = 0; i < hot.size(); i++) set_pattern(hot[i], kinds[i]);
    crn_tb.u_tests.sched_setup(TRAFFIC_RANDOM, 4'b1011, 0, READY_COOP);
    crn_tb.u_tests.start(cfg, 4'b1011);
    pat_on    = 1'b1;
    dev_check = 1'b1;
    cyc(250_000);
    pat_on = 1'b0;
    crn_tb.u_tests.sched_setup(TRAFFIC_IDLE, 4'b0000, 0, READY_COOP);
    cyc(200);
    for (int i = 0; i < hot.size(); i++) begin
      $display("hot bank rank %0d bank %0d pattern %0d: %0d activations", hot[i] / BANKS,
               hot[i] % BANKS, kinds[i], bank_acts[hot[i]]);
    end
    $display("VRR handshakes per rank %0d %0d %0d %0d, urgent %0d", n_vrr_hs[0], n_vrr_hs[1],
             n_vrr_hs[2], n_vrr_hs[3], n_vrr_urgent);
    report_device(cfg);
    limit = int'($floor(gap_of(cfg) + real'(cfg.trk_period + 2 * cfg.blast_radius) * H15));
    $display("tracker model: %0d mitigations, %0d periods skipped by the gap, spread %0d (limit %0d)",
             crn_tb.u_model.trk_mitigations, crn_tb.u_model.trk_skips,
             crn_tb.u_model.trk_spread_max, limit);
    if (crn_tb.u_model.trk_spread_max > limit) crn_tb.fail("tracker model spread above the bound");
    if (n_pat_acts < 50_000) crn_tb.fail($sformatf("only %0d pattern ACTs", n_pat_acts));
    // Without victim refresh the pattern must be strong enough to be flagged
    if (max_plain_margin <= 0) crn_tb.fail("pattern too weak to exceed the threshold unmitigated");
    if (n_act_blocked != 0) crn_tb.fail($sformatf("%0d ACTs to blocked banks", n_act_blocked));
    crn_tb.u_tests.finish(6'h0, 4'b1011);
  endtask

  // ---------------------------------------------------------------------------
  // vrr_overhead
  // ---------------------------------------------------------------------------
  // At the highest rate every bank of every rank has demand in every cycle,
  // and the scheduler model issues all it can within its own limits: two
  // lanes, one ACT per rank per cycle and one per bank per tRC
  task automatic t_vrr_overhead();
    vrr_overhead_run(1'b0);
  endtask

  task automatic vrr_overhead_run(input bit max_rate);
    localparam int SPAN = 200_000;
    real limit_rate;
    int  total_busy;
    int  total_acts;
    int  max_busy;
    int  max_bank;
    real avg;
    real rate;
    real expect_pct;
    cfg = cfg_reset();
    cfg.trk_en = 1;
    setup(cfg, SPAN + 60_000);
    clear_patterns();
    if (max_rate) crn_tb.u_tests.sched_setup(TRAFFIC_SATURATED, 4'hF, 0, READY_COOP);
    else crn_tb.u_tests.sched_setup(TRAFFIC_RANDOM, 4'hF, 350, READY_COOP);
    crn_tb.u_tests.start(cfg, 4'hF);
    dev_check = 1'b1;
    cyc(20_000);
    for (int b = 0; b < FLAT_BANKS; b++) begin
      vrr_busy[b] = 0;
      vrr_end[b]  = 0;
      m_acts[b]   = 0;
    end
    m_on = 1'b1;
    cyc(SPAN);
    m_on = 1'b0;
    total_busy = 0;
    total_acts = 0;
    max_busy = 0;
    max_bank = 0;
    for (int b = 0; b < FLAT_BANKS; b++) begin
      // a window still open at the end counts only up to the end
      if (vrr_end[b] > now()) vrr_busy[b] -= vrr_end[b] - now();
      total_busy += vrr_busy[b];
      total_acts += m_acts[b];
      if (vrr_busy[b] > max_busy) begin
        max_busy = vrr_busy[b];
        max_bank = b;
      end
    end
    avg = 100.0 * real'(total_busy) / (real'(FLAT_BANKS) * real'(SPAN));
    rate = real'(total_acts) / (real'(FLAT_BANKS) * real'(SPAN));
    // Each mitigation takes T entered activations, 2R of them VRRs
    expect_pct = 100.0 * rate * real'(2 * cfg.blast_radius) /
        real'(cfg.trk_period - 2 * cfg.blast_radius) * real'(cfg.tvrr);
    $display(
        "vrr_overhead: %0d cycles, %0d demand ACTs (%0.5f per bank per cycle), T %0d R %0d TVRR %0d",
        SPAN, total_acts, rate, cfg.trk_period, cfg.blast_radius, cfg.tvrr);
    $display(
        "vrr_overhead: VRR bank-busy time %0.4f %% of bank cycles (mean of 128 banks), largest bank %0.4f %% (rank %0d bank %0d), budget arithmetic %0.4f %%, target under 1 %%",
        avg, 100.0 * real'(max_busy) / real'(SPAN), max_bank / BANKS, max_bank % BANKS, expect_pct);
    limit_rate = real'(LANES);
    if (real'(RANKS) < limit_rate) limit_rate = real'(RANKS);
    if (real'(FLAT_BANKS) / real'(T_RC) < limit_rate) limit_rate = real'(FLAT_BANKS) / real'(T_RC);
    $display(
        "vrr_overhead: %0.3f ACT per cycle, scheduler model limit %0.3f (lanes %0d, ranks %0d, banks / tRC %0.2f), %0d mitigations, %0d periods skipped by the gap",
        rate * real'(FLAT_BANKS), limit_rate, LANES, RANKS, real'(FLAT_BANKS) / real'(T_RC),
        crn_tb.u_model.trk_mitigations, crn_tb.u_model.trk_skips);
    report_device(cfg);
    if (total_acts < 50_000) crn_tb.fail("too little traffic");
    if (max_rate && (rate * real'(FLAT_BANKS) < 0.7)) crn_tb.fail("highest rate below the 0.7 ACT per cycle run");
    if (avg >= 1.0) crn_tb.fail($sformatf("VRR bank-busy time %0.4f %%, target under 1 %%", avg));
    crn_tb.u_tests.finish(6'h0, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // dr1_vrr_ceiling
  // ---------------------------------------------------------------------------
  task automatic t_dr1();
    int hot[$];
    cfg              = cfg_reset();
    cfg.trk_en       = 1;
    cfg.blast_radius = 4;
    cfg.trk_period   = 16;
    cfg.raa_imt      = 24;
    cfg.raa_mmt      = 48;
    cfg.ref_dec      = 16;
    cfg.rfm_dec      = 24;
    setup(cfg, 260_000);
    clear_patterns();
    hot = '{1, 6, 11, 16, 32 + 2, 32 + 23};
    for (int i = 0; i < hot.size(); i++) set_pattern(hot[i], P_SINGLE);
    set_pattern(8, P_RANDOM);
    set_pattern(32 + 13, P_RANDOM);
    crn_tb.u_tests.sched_setup(TRAFFIC_RANDOM, 4'b0011, 0, READY_WITHHOLD);
    crn_tb.u_sched.urgent_mode <= URGENT_RANDOM;
    crn_tb.u_tests.start(cfg, 4'b0011);
    pat_on    = 1'b1;
    dev_check = 1'b1;
    for (int k = 0; k < 20; k++) begin
      cyc(10_000);
      if (max_raa_seen > cfg.raa_mmt) begin
        crn_tb.fail($sformatf("RAA count %0d above the ceiling %0d", max_raa_seen, cfg.raa_mmt));
      end
    end
    pat_on = 1'b0;
    crn_tb.u_tests.sched_setup(TRAFFIC_IDLE, 4'b0000, 0, READY_WITHHOLD);
    cyc(200);
    $display(
        "dr1: R %0d T %0d RAA_IMT %0d RAA_MMT %0d: largest RAA count %0d, bank-cycles at the ceiling %0d",
        cfg.blast_radius, cfg.trk_period, cfg.raa_imt, cfg.raa_mmt, max_raa_seen, n_ceiling_cycles);
    $display("dr1: VRR handshakes %0d %0d, urgent %0d, within 4 of the ceiling %0d", n_vrr_hs[0],
             n_vrr_hs[1], n_vrr_urgent, n_vrr_near_ceiling);
    report_device(cfg);
    if (max_raa_seen > cfg.raa_mmt) crn_tb.fail("RAA count above the ceiling");
    if (n_act_blocked != 0) crn_tb.fail($sformatf("%0d ACTs to blocked banks", n_act_blocked));
    if (max_raa_seen < cfg.raa_mmt) crn_tb.fail("no bank reached the ceiling");
    if (n_vrr_near_ceiling == 0) crn_tb.fail("no VRR issued near the ceiling");
    if (n_vrr_urgent == 0) crn_tb.fail("no urgent VRR");
    crn_tb.u_tests.finish(6'h0, 4'b0011);
  endtask

  // ---------------------------------------------------------------------------
  // dr10_spacing_error
  // ---------------------------------------------------------------------------
  task automatic read_check(input logic [11:0] addr, input logic [31:0] mask,
                            input logic [31:0] expect_data, input string what);
    logic [31:0] d;
    crn_tb.u_tests.rd(addr, d);
    if ((d & mask) != (expect_data & mask)) begin
      crn_tb.fail($sformatf("%s: read 0x%08h expected 0x%08h", what, d & mask, expect_data & mask));
    end
  endtask

  task automatic t_dr10();
    int          gaps          [$];
    logic [31:0] first_capture;
    int          ref0;
    int          vrr0;
    int          acts0;
    // Random rows never lead the table minimum by the reset gap, and the
    // test needs VRRs before and after the errors
    cfg = cfg_reset();
    cfg.trk_en = 1;
    cfg.trk_period = 16;
    cfg.trk_gap = 0;
    setup(cfg, 200_000);
    clear_patterns();
    for (int b = 0; b < BANKS; b += 3) set_pattern(BANKS + b, P_RANDOM);
    crn_tb.u_tests.sched_setup(TRAFFIC_RANDOM, 4'b0010, 0, READY_COOP);
    crn_tb.u_tests.start(cfg, 4'b0010);
    pat_on = 1'b1;
    crn_tb.u_tests.wr(A_IRQ_EN, 32'h3F);
    cyc(20_000);

    // The tracker's lane-rule assertions flag these ACTs: the later ones
    // break the spacing rule on purpose, and any injected ACT can meet a
    // lane-1 ACT of the same rank
    spacing_sva_off = 1'b1;

    // legal gap of exactly TRK_ACT_SPACING
    inject_spacing(1, ACT_SPACING);
    cyc(6);
    read_check(A_ERR_STATUS, 32'h3F, {26'b0, sp_expect}, "ERR_STATUS after a legal gap");
    if (sp_expect != 0) crn_tb.u_tests.wr(A_ERR_STATUS, 32'h3F);
    cyc(2000);

    // gaps below the limit: the first offender stays captured
    gaps = '{ACT_SPACING - 1, 2, 2 + rnd(ACT_SPACING - 3)};
    for (int k = 0; k < gaps.size(); k++) begin
      inject_spacing(1, gaps[k]);
      if (k == 0) first_capture = sp_capture;
      cyc(6);
      read_check(A_ERR_STATUS, 32'h04, 32'h04, "ACT_SPACING after a short gap");
      read_check(A_ERR_CAPTURE + 12'(4 * E_ACT_SPACING), 32'h03FF_FFFF, first_capture,
                 "ERR_CAPTURE_2");
      if (crn_tb.irq !== 1'b1) crn_tb.fail("irq low with ACT_SPACING set and enabled");
      cyc(1500);
    end

    // clear, then a new offender is captured
    crn_tb.u_tests.wr(A_ERR_STATUS, 32'h3F);
    cyc(3);
    read_check(A_ERR_STATUS, 32'h3F, 32'h0, "ERR_STATUS after clear");
    inject_spacing(1, 3);
    cyc(6);
    read_check(A_ERR_CAPTURE + 12'(4 * E_ACT_SPACING), 32'h03FF_FFFF, sp_capture,
               "ERR_CAPTURE_2 after clear");
    crn_tb.u_tests.wr(A_ERR_STATUS, 32'h3F);
    cyc(30);
    spacing_sva_off = 1'b0;

    // the engine keeps working
    ref0 = crn_tb.u_chk.n_refab[1];
    vrr0 = n_vrr_hs[1];
    acts0 = n_lane_acts;
    cyc(40_000);
    $display("after the errors: %0d REFab, %0d VRR, %0d ACTs in 40000 cycles",
             crn_tb.u_chk.n_refab[1] - ref0, n_vrr_hs[1] - vrr0, n_lane_acts - acts0);
    if (crn_tb.u_chk.n_refab[1] - ref0 < 8) crn_tb.fail("refresh stopped after the errors");
    if (n_vrr_hs[1] == vrr0) crn_tb.fail("no VRR after the errors");
    if (n_lane_acts - acts0 < 1000) crn_tb.fail("ACT traffic stopped after the errors");
    report_device(cfg);
    crn_tb.u_tests.finish(6'h0, 4'b0010);
  endtask

  // ---------------------------------------------------------------------------
  // Rank state and configuration changes (section 11.8)
  // ---------------------------------------------------------------------------
  // Ranks 0 and 1 carry hot banks and random traffic, and the scheduler
  // model withholds class-1 requests in bursts, so mitigations wait at the
  // port, banks are held and VRRs sit in the queue when an event comes. The
  // reference model predicts every VRR row across the events, a drain at the
  // end shows that no kept mitigation was lost, and the device model checks
  // the bound of section 11.7 throughout.
  localparam logic [3:0] MC_RANKS = 4'b0011;

  bit mc_mode;

  task automatic mc_start(input cfg_t c, input int watchdog);
    int hot[$];
    int kinds[4] = '{P_SINGLE, P_DOUBLE, P_MIX, P_EDGE};
    setup(c, watchdog);
    mc_mode = 1'b1;
    clear_patterns();
    hot = '{1, 6, 11, 16, 22, 27, 32 + 2, 32 + 9, 32 + 15, 32 + 20, 32 + 28};
    for (int i = 0; i < hot.size(); i++) set_pattern(hot[i], kinds[i%4]);
    crn_tb.u_tests.sched_setup(TRAFFIC_RANDOM, MC_RANKS, 400, READY_RANDOM);
    crn_tb.u_sched.burst_permille  <= 2;
    crn_tb.u_sched.burst_max       <= 3000;
    crn_tb.u_sched.accept_permille <= 100;
    crn_tb.u_sched.urgent_mode     <= URGENT_RANDOM;
    crn_tb.u_tests.start(c, MC_RANKS);
    crn_tb.u_tests.wait_active(MC_RANKS, 2000);
    pat_on    = 1'b1;
    dev_check = 1'b1;
  endtask

  // Wait until a rank has a held bank and another pending mitigation (or, if
  // that takes too long, any pending one), then give a VRR in the queue or a
  // part-issued mitigation a short chance to appear
  task automatic mc_wait(input int r, input bit partial, input int timeout);
    int limit;
    limit = now() + timeout;
    while (!((crn_tb.u_model.trk_n_held(r) != 0) &&
             (crn_tb.u_model.trk_n_pending(r) > crn_tb.u_model.trk_n_held(r)))) begin
      if ((now() > limit) && (crn_tb.u_model.trk_n_pending(r) != 0)) break;
      if (now() > limit + 20_000) crn_tb.fail($sformatf("rank %0d never had a pending mitigation", r));
      @(posedge clk);
    end
    limit = now() + 300;
    while ((now() < limit) && (crn_tb.u_model.trk_n_pending(r) != 0) &&
           ((partial && (crn_tb.u_model.trk_n_partial(r) == 0)) ||
            (!partial && (crn_tb.u_model.trk_n_queued(r) == 0)))) begin
      @(posedge clk);
    end
  endtask

  // Traffic stops and the scheduler accepts everything: every mitigation the
  // model still holds must be issued
  task automatic mc_drain(input logic [3:0] ranks, input int timeout);
    int          limit;
    bit          done;
    logic [31:0] d;
    pat_on = 1'b0;
    crn_tb.u_tests.sched_setup(TRAFFIC_IDLE, 4'h0, 0, READY_COOP);
    limit = now() + timeout;
    forever begin
      done = 1'b1;
      for (int r = 0; r < RANKS; r++) begin
        if (ranks[r] && ((crn_tb.u_model.trk_n_pending(r) != 0) ||
                         (crn_tb.u_model.trk_n_queued(r) != 0) ||
                         (crn_tb.u_model.trk_flight[r].size() != 0)))
          done = 1'b0;
      end
      if (done) break;
      if (now() > limit) begin
        for (int r = 0; r < RANKS; r++) begin
          for (int b = 0; b < BANKS; b++) begin
            if (ranks[r] && (crn_tb.u_model.trk_victims[r][b].size() != 0)) begin
              $display("rank %0d bank %0d: victims %p of aggressor %0d never issued", r, b,
                       crn_tb.u_model.trk_victims[r][b], crn_tb.u_model.trk_aggressor[r][b]);
            end
          end
        end
        crn_tb.fail("mitigations left pending after the drain");
      end
      @(posedge clk);
    end
    cyc(40);
    for (int r = 0; r < RANKS; r++) begin
      if (ranks[r]) crn_tb.u_tests.rd(A_VRR_COUNT + 12'(r * RANK_STRIDE), d);
    end
    $display("drained at cycle %0d, VRR handshakes per rank %0d %0d %0d %0d", now(), n_vrr_hs[0],
             n_vrr_hs[1], n_vrr_hs[2], n_vrr_hs[3]);
  endtask

  function automatic string ev_name(input int kind);
    case (kind)
      crn_tb.u_model.EV_SETTLING:     return "ACTIVE to SETTLING";
      crn_tb.u_model.EV_SELF_REFRESH: return "SETTLING to SELF_REFRESH";
      crn_tb.u_model.EV_DISABLED:     return "to DISABLED";
      crn_tb.u_model.EV_ACTIVE:       return "to ACTIVE";
      crn_tb.u_model.EV_TRK_OFF:      return "TRK_EN cleared";
      crn_tb.u_model.EV_PERIOD:       return "TRK_PERIOD changed";
      default:                        return "BLAST_RADIUS or ROW_MAX changed";
    endcase
  endfunction

  // Events of one kind and the state they met; need_partial asks for a
  // part-issued mitigation at one event at least
  task automatic mc_report(input int kind, input int need, input bit need_partial);
    $display(
        "event %s: %0d, with a pending mitigation %0d, with a held bank %0d, with a VRR queued %0d, with a part-issued mitigation %0d",
        ev_name(kind), crn_tb.u_model.trk_ev_n[kind], crn_tb.u_model.trk_ev_pend[kind],
        crn_tb.u_model.trk_ev_held[kind], crn_tb.u_model.trk_ev_queue[kind],
        crn_tb.u_model.trk_ev_partial[kind]);
    if (crn_tb.u_model.trk_ev_n[kind] < need) crn_tb.fail({"too few events: ", ev_name(kind)});
    if (crn_tb.u_model.trk_ev_pend[kind] == 0) crn_tb.fail({"no pending mitigation at ", ev_name(kind)});
    if (crn_tb.u_model.trk_ev_held[kind] == 0) crn_tb.fail({"no held bank at ", ev_name(kind)});
    if (need_partial && (crn_tb.u_model.trk_ev_partial[kind] == 0)) begin
      crn_tb.fail({"no part-issued mitigation at ", ev_name(kind)});
    end
  endtask

  task automatic mc_end(input cfg_t c);
    $display(
        "tracker model: %0d mitigations, %0d holds, %0d VRRs issued and checked, %0d VRR request cycles checked, %0d hold-block checks, %0d victims dropped by TRK_EN, %0d unblock checks",
        crn_tb.u_model.trk_mitigations, crn_tb.u_model.trk_holds, crn_tb.u_model.trk_vrr_checked,
        crn_tb.u_model.trk_req_checked, crn_tb.u_model.trk_hold_checked,
        crn_tb.u_model.trk_off_dropped, crn_tb.u_model.trk_unhold_checked);
    $display("device model: restarted %0d times, new row pairs added %0d times", n_dev_restarts,
             n_dev_new_pairs);
    report_device(c);
    // Without victim refresh the hot rows must pass the threshold, or the
    // device check could not fail
    if (max_plain_margin <= 0) crn_tb.fail("pattern too weak to exceed the threshold unmitigated");
    crn_tb.u_tests.finish(6'h0, MC_RANKS);
  endtask

  function automatic cfg_t mc_cfg();
    cfg_t c;
    c              = cfg_reset();
    c.trk_en       = 1;
    c.trk_period   = 32;
    c.blast_radius = 2;
    return c;
  endfunction

  // trk_sr: self-refresh entry, aborted entry and exit
  task automatic t_trk_sr();
    int r;
    cfg = mc_cfg();
    mc_start(cfg, 320_000);
    for (int k = 0; k < 10; k++) begin
      r = k % 2;
      cyc(4000 + rnd(6000));
      mc_wait(r, 1'b0, 20_000);
      crn_tb.u_tests.sr_req[r] <= 1'b1;
      case (rnd(3))
        0: cyc(1 + rnd(20));
        1: begin
          crn_tb.u_tests.wait_sr_ack(4'(1 << r), 1'b1, 20_000);
          cyc(500 + rnd(2500));
        end
        default: cyc(1 + rnd(600));
      endcase
      crn_tb.u_tests.sr_req[r] <= 1'b0;
      crn_tb.u_tests.wait_sr_ack(4'(1 << r), 1'b0, 100);
      crn_tb.u_tests.wait_active(4'(1 << r), 100);
    end
    cyc(3000);
    mc_drain(MC_RANKS, 30_000);
    mc_report(crn_tb.u_model.EV_SETTLING, 5, 1'b0);
    mc_report(crn_tb.u_model.EV_SELF_REFRESH, 2, 1'b0);
    mc_end(cfg);
  endtask

  // trk_disable: RANK_EN cleared (SETTLING, DISABLED) and set again
  // (OPENING, conservative start)
  task automatic t_trk_disable();
    int r;
    cfg = mc_cfg();
    mc_start(cfg, 300_000);
    for (int k = 0; k < 6; k++) begin
      r = (k + 1) % 2;
      cyc(6000 + rnd(6000));
      mc_wait(r, 1'b0, 20_000);
      crn_tb.u_tests.wr(A_RANK_EN, {28'b0, MC_RANKS & ~4'(1 << r)});
      wait_disabled(r);
      cyc(100 + rnd(3000));
      crn_tb.u_tests.wr(A_RANK_EN, {28'b0, MC_RANKS});
      crn_tb.u_tests.wait_active(4'(1 << r), 2000);
    end
    cyc(3000);
    mc_drain(MC_RANKS, 30_000);
    mc_report(crn_tb.u_model.EV_DISABLED, 6, 1'b0);
    mc_end(cfg);
  endtask

  // trk_en_off: TRK_EN cleared by a commit and set again
  task automatic t_trk_en_off();
    cfg = mc_cfg();
    mc_start(cfg, 300_000);
    for (int k = 0; k < 5; k++) begin
      // Clearing TRK_EN restarts the device counts, so each enabled stretch
      // must be long enough for the hot rows to pass the threshold unmitigated
      cyc(32_000 + rnd(8000));
      mc_wait(rnd(2), 1'b0, 20_000);
      cfg.trk_en = 0;
      crn_tb.u_tests.wr(A_MODE, cfg_word(cfg, A_MODE));
      crn_tb.u_tests.commit_and_wait(50_000);
      cyc(1000 + rnd(3000));
      cfg.trk_en = 1;
      crn_tb.u_tests.wr(A_MODE, cfg_word(cfg, A_MODE));
      crn_tb.u_tests.commit_and_wait(50_000);
    end
    cyc(3000);
    mc_drain(MC_RANKS, 30_000);
    mc_report(crn_tb.u_model.EV_TRK_OFF, 8, 1'b0);
    if (crn_tb.u_model.trk_unhold_checked == 0) crn_tb.fail("no held bank when TRK_EN was cleared");
    mc_end(cfg);
  endtask

  // trk_period: commits that raise and lower TRK_PERIOD, held banks at the load
  task automatic t_trk_period();
    int periods[6] = '{48, 16, 100, 24, 16, 64};
    cfg = mc_cfg();
    mc_start(cfg, 320_000);
    for (int k = 0; k < 6; k++) begin
      // Long stretches, so that the hot rows pass the threshold of the
      // largest period unmitigated
      cyc(20_000 + rnd(8000));
      mc_wait(rnd(2), 1'b0, 20_000);
      cfg.trk_period = periods[k];
      crn_tb.u_tests.wr(A_TRK_CFG, cfg_word(cfg, A_TRK_CFG));
      crn_tb.u_tests.commit_and_wait(50_000);
      $display("TRK_PERIOD %0d from cycle %0d", cfg.trk_period, now());
    end
    cyc(3000);
    mc_drain(MC_RANKS, 30_000);
    mc_report(crn_tb.u_model.EV_PERIOD, 12, 1'b0);
    mc_end(cfg);
  endtask

  // trk_radius: commits that raise and lower BLAST_RADIUS, part-issued
  // mitigations at the load
  task automatic t_trk_radius();
    int radii[6] = '{1, 4, 2, 4, 1, 3};
    cfg = mc_cfg();
    mc_start(cfg, 320_000);
    for (int k = 0; k < 6; k++) begin
      cyc(6000 + rnd(6000));
      mc_wait(rnd(2), 1'b1, 20_000);
      cfg.blast_radius = radii[k];
      crn_tb.u_tests.wr(A_TRK_CFG, cfg_word(cfg, A_TRK_CFG));
      crn_tb.u_tests.commit_and_wait(50_000);
      $display("BLAST_RADIUS %0d from cycle %0d", cfg.blast_radius, now());
    end
    cyc(3000);
    mc_drain(MC_RANKS, 30_000);
    mc_report(crn_tb.u_model.EV_RADIUS, 12, 1'b1);
    mc_end(cfg);
  endtask

  // ---------------------------------------------------------------------------
  // Aimed cases of sections 11.3 and 11.8
  // ---------------------------------------------------------------------------
  task automatic trk_case_report();
    $display(
        "tracker cases: %0d VRR activations cancelled, %0d entered again, %0d written after a retry, %0d entered while not ACTIVE, %0d periods ended while not ACTIVE",
        crn_tb.u_model.trk_cancels, crn_tb.u_model.trk_reentered,
        crn_tb.u_model.trk_retry_written, crn_tb.u_model.trk_vrr_entered_off,
        crn_tb.u_model.trk_made_off);
    $display(
        "tracker cases: VRR waiting in the queue at the start of SETTLING for self-refresh %0d, for a RANK_EN clear %0d; commits that changed a mitigation's victims in its decision cycle %0d, in its write cycle %0d, with a part-issued mitigation %0d; VRRs outside the set in force %0d",
        crn_tb.u_model.trk_queue_at_sr, crn_tb.u_model.trk_queue_at_off,
        crn_tb.u_model.trk_commit_decision, crn_tb.u_model.trk_commit_write,
        crn_tb.u_model.trk_commit_partial, crn_tb.u_model.trk_vrr_outside);
  endtask

  task automatic need_case(input int count, input string what);
    if (count == 0) crn_tb.fail({"case never occurred: ", what});
  endtask

  // trk_vrr_cancel: a TVRR of 2 cycles lets a hot bank take its next ACT
  // while the VRR activation to it is still in flight, which cancels the
  // activation, and the queue enters it again
  task automatic t_trk_vrr_cancel();
    int hot[$];
    int kinds[4] = '{P_SINGLE, P_DOUBLE, P_TIES, P_SINGLE};
    cfg      = cfg_reset();
    cfg.trk_en = 1;
    cfg.tvrr = 2;
    setup(cfg, 150_000);
    clear_patterns();
    hot = '{3, 8, 13, 18, 25, 32 + 4, 32 + 11, 32 + 21};
    for (int i = 0; i < hot.size(); i++) set_pattern(hot[i], kinds[i%4]);
    crn_tb.u_tests.sched_setup(TRAFFIC_RANDOM, 4'b0011, 150, READY_COOP);
    crn_tb.u_tests.start(cfg, 4'b0011);
    pat_on    = 1'b1;
    dev_check = 1'b1;
    cyc(120_000);
    mc_drain(4'b0011, 30_000);
    trk_case_report();
    report_device(cfg);
    need_case(crn_tb.u_model.trk_cancels, "VRR activation cancelled by a lane ACT");
    need_case(crn_tb.u_model.trk_reentered, "cancelled VRR activation entered again");
    need_case(crn_tb.u_model.trk_retry_written, "retried VRR activation written");
    if (crn_tb.u_model.trk_vrr_entered != crn_tb.u_model.trk_vrr_checked) begin
      crn_tb.fail($sformatf("%0d VRRs issued, %0d VRR activations written",
                            crn_tb.u_model.trk_vrr_checked, crn_tb.u_model.trk_vrr_entered));
    end
    if (max_plain_margin <= 0) crn_tb.fail("pattern too weak to exceed the threshold unmitigated");
    if (n_act_blocked != 0) crn_tb.fail($sformatf("%0d ACTs to blocked banks", n_act_blocked));
    crn_tb.u_tests.finish(6'h0, 4'b0011);
  endtask

  // The scheduler model withholds every request that is not urgent and
  // takes an urgent one after a random wait, so a VRR of a rank waits at the
  // port, and the test starts its event then. An event started at a falling
  // edge makes the rank SETTLING three cycles later (a self-refresh request
  // through the synchronizer, or a RANK_EN write). Accepting requests again
  // in the cycle before that handshakes the VRR into the queue just as the
  // rank starts SETTLING (section 11.8, case 1). Otherwise it is urgent in
  // SETTLING and is handshaken then. Either way its activation is entered
  // while the rank is not ACTIVE.
  task automatic wait_vrr_waiting(input int r, input bit need_slots, input int timeout);
    int limit;
    limit = now() + timeout;
    forever begin
      @(negedge clk);
      if ((crn_tb.u_model.state[r] == S_ACTIVE) && crn_tb.req_valid &&
          (int'(crn_tb.req_cmd) == C_VRR) && (int'(crn_tb.req_rank) == r) &&
          (!need_slots || (crn_tb.u_model.slots_since_exit[r] >= SLOTS_PER_ROUND)))
        break;
      if (now() > limit) crn_tb.fail($sformatf("rank %0d never had a VRR waiting at the port", r));
    end
  endtask

  // From the falling edge of the event, accept in the cycle before SETTLING
  // (the second cycle after the event's) when asked to, then withhold again.
  // The scheduler model takes each request at the next rising edge, so each
  // is made one falling edge ahead of the cycle that it concerns.
  task automatic accept_before_settling(input bit accept);
    if (accept) begin
      @(negedge clk);
      crn_tb.u_sched.set_ready(READY_COOP);
      @(negedge clk);
      crn_tb.u_sched.set_ready(READY_WITHHOLD);
      @(negedge clk);
    end
  endtask

  // Both ranks carry hot banks and random traffic
  task automatic queue_start(input int watchdog);
    int hot[$];
    int kinds[4] = '{P_SINGLE, P_DOUBLE, P_MIX, P_EDGE};
    cfg = mc_cfg();
    setup(cfg, watchdog);
    mc_mode = 1'b1;
    clear_patterns();
    hot = '{1, 6, 11, 16, 22, 27, 32 + 2, 32 + 9, 32 + 15, 32 + 20, 32 + 28};
    for (int i = 0; i < hot.size(); i++) set_pattern(hot[i], kinds[i%4]);
    crn_tb.u_tests.sched_setup(TRAFFIC_RANDOM, MC_RANKS, 400, READY_WITHHOLD);
    crn_tb.u_sched.urgent_mode <= URGENT_RANDOM;
    crn_tb.u_tests.start(cfg, MC_RANKS);
    crn_tb.u_tests.wait_active(MC_RANKS, 2000);
    pat_on    = 1'b1;
    dev_check = 1'b1;
  endtask

  task automatic queue_report(input string what, input int tries, input int strict, input int joined);
    trk_case_report();
    $display("%s: %0d events, VRR handshaken into the queue at the start of SETTLING %0d, in SETTLING %0d",
             what, tries, strict, joined);
    // The first-cycle case is counted, not required: the scheduler model's
    // bank closing time decides whether the handshake falls in that cycle
    need_case(joined, "VRR handshaken into the queue while SETTLING");
    need_case(crn_tb.u_model.trk_vrr_entered_off, "VRR activation entered while not ACTIVE");
  endtask

  // trk_vrr_sr_queue: self-refresh requested while a VRR waits
  task automatic t_trk_vrr_sr_queue();
    int r;
    queue_start(400_000);
    cyc(5000);
    for (int k = 0; k < 12; k++) begin
      r = k % 2;
      wait_vrr_waiting(r, 1'b1, 40_000);
      crn_tb.u_tests.sr_req[r] = 1'b1;
      accept_before_settling(k % 3 != 2);
      crn_tb.u_tests.wait_sr_ack(4'(1 << r), 1'b1, 20_000);
      cyc(200 + rnd(2000));
      crn_tb.u_tests.sr_req[r] <= 1'b0;
      crn_tb.u_tests.wait_sr_ack(4'(1 << r), 1'b0, 100);
      crn_tb.u_tests.wait_active(4'(1 << r), 100);
      cyc(500 + rnd(1500));
    end
    cyc(3000);
    mc_drain(MC_RANKS, 30_000);
    queue_report("self-refresh", 12, crn_tb.u_model.trk_queue_at_sr, crn_tb.u_model.trk_join_sr);
    mc_end(cfg);
  endtask

  // trk_vrr_disable_queue: RANK_EN cleared while a VRR waits, then set again
  task automatic t_trk_vrr_disable_queue();
    int r;
    queue_start(400_000);
    cyc(5000);
    for (int k = 0; k < 12; k++) begin
      r = k % 2;
      wait_vrr_waiting(r, 1'b0, 40_000);
      fork
        crn_tb.u_tests.wr(A_RANK_EN, {28'b0, MC_RANKS & ~4'(1 << r)});
        accept_before_settling(k % 3 != 2);
      join
      wait_disabled(r);
      cyc(100 + rnd(2000));
      crn_tb.u_tests.wr(A_RANK_EN, {28'b0, MC_RANKS});
      crn_tb.u_tests.wait_active(4'(1 << r), 2000);
      cyc(1000 + rnd(2000));
    end
    cyc(3000);
    mc_drain(MC_RANKS, 30_000);
    queue_report("RANK_EN clear", 12, crn_tb.u_model.trk_queue_at_off, crn_tb.u_model.trk_join_off);
    mc_end(cfg);
  endtask

  // trk_row_max: hot rows at a ROW_MAX boundary, and commits that move
  // ROW_MAX across them timed to the decision and write cycles of their
  // mitigations (section 11.8, case 4) and to part-issued mitigations
  // (case 5)
  localparam int ROW_LOW = 'h2_0000;

  task automatic t_trk_row_max();
    int          hot  [$];
    int          fb;
    int          r;
    int          limit;
    int          entered;
    bit          found;
    logic [31:0] d;
    // A long period keeps the port free of the rank's VRRs most of the time,
    // so that a commit loads in the cycle it is written
    cfg              = mc_cfg();
    cfg.trk_period   = 64;
    setup(cfg, 600_000);
    mc_mode = 1'b1;
    clear_patterns();
    // Aggressor at ROW_LOW, whose victims above it leave the set when
    // ROW_MAX drops to ROW_LOW, and a second row below it
    hot = '{2, 7, 12, 32 + 3, 32 + 8, 32 + 13};
    foreach (hot[i]) begin
      set_pattern(hot[i], P_SINGLE);
      agg_row[hot[i]][0] = ROW_LOW;
      agg_row[hot[i]][1] = ROW_LOW - 5 - i;
      next_row[hot[i]]   = pick_row(hot[i]);
    end
    crn_tb.u_tests.sched_setup(TRAFFIC_RANDOM, MC_RANKS, 0, READY_COOP);
    crn_tb.u_tests.start(cfg, MC_RANKS);
    crn_tb.u_tests.wait_active(MC_RANKS, 2000);
    pat_on    = 1'b1;
    dev_check = 1'b1;
    cyc(20_000);
    for (int k = 0; k < 80; k++) begin
      cfg.row_max = (cfg.row_max == ROW_LOW) ? 'h3FFFF : ROW_LOW;
      crn_tb.u_tests.wr(A_ROW_MAX, cfg_word(cfg, A_ROW_MAX));
      // Every third commit meets a part-issued mitigation, the others the
      // entry of an activation that ends a period
      r     = rnd(2);
      limit = now() + 20_000;
      found = 1'b0;
      while (!found) begin
        @(negedge clk);
        if (k % 3 == 2) begin
          found = (crn_tb.u_model.trk_n_partial(r) != 0);
        end else begin
          foreach (crn_tb.u_model.trk_flight[r][i]) begin
            fb = r * BANKS + crn_tb.u_model.trk_flight[r][i].bank;
            entered = crn_tb.u_model.trk_flight[r][i].entered;
            if ((entered == now() - 1) &&
                (pattern[fb] != P_NONE) &&
                (crn_tb.u_model.trk_period[r][fb%BANKS] + 1 >= cfg.trk_period) &&
                (crn_tb.u_model.trk_victims[r][fb%BANKS].size() == 0))
              found = 1'b1;
          end
        end
        if (now() > limit) crn_tb.fail($sformatf("rank %0d: no mitigation to aim a commit at", r));
      end
      // Started at this edge or one cycle later, the commit write loads in
      // the decision or the write cycle of the activation, if the port lets
      // the rank load then; the model counts which happened
      if (k % 3 != 2) cyc(rnd(2));
      crn_tb.u_tests.wr(A_CTRL, 32'h1);
      limit = now() + 20_000;
      do begin
        cyc(4);
        crn_tb.u_tests.rd(A_CTRL, d);
        if (now() > limit) crn_tb.fail("commit still pending");
      end while (d[7:4] != 4'b0);
      cyc(200 + rnd(800));
    end
    cyc(3000);
    mc_drain(MC_RANKS, 30_000);
    trk_case_report();
    need_case(crn_tb.u_model.trk_commit_decision, "commit in the decision cycle (case 4)");
    need_case(crn_tb.u_model.trk_commit_write, "commit in the write cycle (case 4)");
    need_case(crn_tb.u_model.trk_commit_partial, "commit with a part-issued mitigation (case 5)");
    need_case(crn_tb.u_model.trk_vrr_outside, "VRR to a victim outside the set in force (case 5)");
    mc_end(cfg);
  endtask

  function automatic bit has_test(input string name);
    return (name == "trk_vrr_cancel") || (name == "trk_vrr_sr_queue") ||
        (name == "trk_vrr_disable_queue") || (name == "trk_row_max") ||
        (name == "hot_rows_gap_max") || (name == "vrr_overhead_max");
  endfunction

  task automatic run_test(input string name);
    case (name)
      "trk_vrr_cancel":        t_trk_vrr_cancel();
      "trk_vrr_sr_queue":      t_trk_vrr_sr_queue();
      "trk_vrr_disable_queue": t_trk_vrr_disable_queue();
      "trk_row_max":           t_trk_row_max();
      "hot_rows_gap_max":      hot_rows_run(1'b1);
      "vrr_overhead_max":      vrr_overhead_run(1'b1);
      default:                 crn_tb.fail($sformatf("unknown test %s", name));
    endcase
  endtask


endmodule
