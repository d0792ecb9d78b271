// =============================================================================
// crn_sys_tb_figures.sv : engine figures measured through the scheduler
// =============================================================================

module crn_sys_tb_figures #(
    parameter bit TRACKER_EN = 1'b0
) (
    input logic         clk,
    input int           cycle,
    input logic         engine_rst_n,
    input logic         sched_rst_n,
    input logic         req_valid,
    input logic         req_ready,
    input logic         req_urgent,
    input logic [  2:0] req_cmd,
    input logic [  1:0] req_rank,
    input logic [ 31:0] req_banks,
    input logic [ 17:0] req_row,
    input logic [127:0] blocked,
    input logic         act_valid,
    input logic [  1:0] act_rank,
    input logic [  4:0] act_bank,
    input logic [127:0] pending_banks
);

  localparam int RANKS = 4;
  localparam int BANKS = 32;
  localparam int SETS = 4;
  localparam int FLAT_BANKS = RANKS * BANKS;
  localparam int C_VRR = 4;

  // ---------------------------------------------------------------------------
  // Measurement window, set by the tests
  // ---------------------------------------------------------------------------
  bit                  measuring;
  int                  m_cycles;
  int                  m_active   [RANKS];
  int                  m_2x       [RANKS];

  // ---------------------------------------------------------------------------
  // ACTs that found their bank blocked by refresh
  // ---------------------------------------------------------------------------
  // A bank wants an ACT while it is closed and a queued request targets it.
  // Its next ACT counts as blocked by refresh if the bank was blocked for a
  // refresh cause in any cycle of that wait.
  bit                  want_hit   [FLAT_BANKS];
  int                  n_act;
  int                  n_act_refresh;
  int                  n_want_cycles;
  int                  n_want_refresh_cycles;

  // ---------------------------------------------------------------------------
  // Refresh deadlines and handshakes
  // ---------------------------------------------------------------------------
  int                  max_owed   [RANKS];
  int                  min_owed   [RANKS];
  int                  max_age    [RANKS];
  int                  n_hs       [RANKS] [5];
  int                  n_urgent_hs[RANKS];
  int                  n_rate_switch;
  int                  max_urgent_wait;
  int                  urgent_wait;

  // ---------------------------------------------------------------------------
  // VRR handshakes, the blocked VRR bank (S4) and kill openings
  // ---------------------------------------------------------------------------
  int                  n_vrr_blocked;
  int                  n_vrr_reserved;
  int                  n_vrr_held;
  int                  vrr_bank_cycles;
  int                  n_kill_openings;
  int                  n_kill_pending;
  logic [FLAT_BANKS-1:0] blocked_q;
  logic [RANKS-1:0]    rate_q;

  // ---------------------------------------------------------------------------
  // Scheduler URGENT_LATE expectation (scheduler specification, section 14)
  // ---------------------------------------------------------------------------
  int                  sched_urgent_run;
  bit                  sched_late_possible;
  bit                  sched_late_certain;
  bit                  req_q;
  logic [54:0]         payload_q;

  initial begin
    measuring             = 1'b0;
    blocked_q             = '1;
    rate_q                = '0;
    sched_urgent_run      = 0;
    sched_late_possible   = 1'b0;
    sched_late_certain    = 1'b0;
    req_q                 = 1'b0;
    payload_q             = '0;
    urgent_wait           = 0;
    clear();
  end

  function automatic void clear();
    m_cycles              = 0;
    n_act                 = 0;
    n_act_refresh         = 0;
    n_want_cycles         = 0;
    n_want_refresh_cycles = 0;
    n_rate_switch         = 0;
    max_urgent_wait       = 0;
    n_vrr_blocked         = 0;
    n_vrr_reserved        = 0;
    n_vrr_held            = 0;
    vrr_bank_cycles       = 0;
    n_kill_openings       = 0;
    n_kill_pending        = 0;
    for (int b = 0; b < FLAT_BANKS; b++) want_hit[b] = 1'b0;
    for (int r = 0; r < RANKS; r++) begin
      m_active[r]    = 0;
      m_2x[r]        = 0;
      max_owed[r]    = -1000;
      min_owed[r]    = 1000;
      max_age[r]     = 0;
      n_urgent_hs[r] = 0;
      for (int c = 0; c < 5; c++) n_hs[r][c] = 0;
    end
  endfunction

  function automatic void clear_sched_late();
    sched_late_possible = 1'b0;
    sched_late_certain  = 1'b0;
  endfunction

  function automatic int lowest(input logic [31:0] banks);
    for (int b = 0; b < BANKS; b++) if (banks[b]) return b;
    return 0;
  endfunction

  function automatic bit bank_closed(input int b);
    return !crn_sched_tb.u_dram.open[b] && (crn_sched_tb.u_dram.closed_from(b) <= cycle);
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle step
  // ---------------------------------------------------------------------------
  bit   hs;
  bit   same;
  int   r;
  int   b;
  int   age;
  logic [54:0] payload;

  always @(posedge clk) begin
    hs      = req_valid && req_ready;
    payload = {req_cmd, req_rank, req_banks, req_row};

    // Scheduler's urgent count: urgent cycles of one request, restarted by a
    // replacement, a withdrawal, a handshake or the scheduler's reset
    same = req_q && (payload == payload_q);
    if (!sched_rst_n || !req_valid || hs) sched_urgent_run = 0;
    else if (!same) sched_urgent_run = req_urgent ? 1 : 0;
    else if (req_urgent) sched_urgent_run++;
    if (sched_urgent_run >= crn_sched_pkg::T_URGENT_MAX) sched_late_possible = 1'b1;
    if (sched_urgent_run >= crn_sched_pkg::T_URGENT_MAX + 1) sched_late_certain = 1'b1;
    req_q     = sched_rst_n && engine_rst_n && req_valid && !hs;
    payload_q = payload;

    if (measuring && engine_rst_n && sched_rst_n) begin
      m_cycles++;

      // Handshakes
      if (req_valid && req_urgent && !hs) urgent_wait++;
      if (hs) begin
        r = int'(req_rank);
        n_hs[r][int'(req_cmd)]++;
        if (req_urgent) begin
          n_urgent_hs[r]++;
          if (urgent_wait + 1 > max_urgent_wait) max_urgent_wait = urgent_wait + 1;
        end
        if (int'(req_cmd) == C_VRR) begin
          b = r * BANKS + lowest(req_banks);
          vrr_bank_cycles += crn_tb.u_model.active[r].tvrr;
          if (blocked[b]) begin
            n_vrr_blocked++;
            if (crn_tb.u_model.raa[b] + 1 >= crn_tb.u_model.active[r].raa_mmt) n_vrr_reserved++;
            else n_vrr_held++;
          end
        end
      end
      if (hs || !req_valid || !req_urgent) urgent_wait = 0;

      // Credit and gaps of ACTIVE ranks
      for (int k = 0; k < RANKS; k++) begin
        if (crn_tb.u_model.state[k] == crn_tb_pkg::S_ACTIVE) begin
          m_active[k]++;
          if (rate_q[k]) m_2x[k]++;
          if (crn_tb.u_model.owed[k] > max_owed[k]) max_owed[k] = crn_tb.u_model.owed[k];
          if (crn_tb.u_model.owed[k] < min_owed[k]) min_owed[k] = crn_tb.u_model.owed[k];
          age = crn_tb.u_model.max_age_of(k);
          if (age > max_age[k]) max_age[k] = age;
        end
      end

      // ACTs of queued requests against refresh blocks
      if (act_valid) begin
        b = int'(act_rank) * BANKS + int'(act_bank);
        n_act++;
        if (want_hit[b]) n_act_refresh++;
        want_hit[b] = 1'b0;
      end
      for (int k = 0; k < FLAT_BANKS; k++) begin
        if ((crn_sched_tb.u_front.bank_out[k] > 0) && bank_closed(k)) begin
          n_want_cycles++;
          if (blocked[k] && crn_tb.u_chk.refresh_cause(k)) begin
            want_hit[k] = 1'b1;
            n_want_refresh_cycles++;
          end
        end
      end

      // A bit that rises under a closed bank with queued work is where the
      // scheduler's registered pick can be overtaken (the late kill)
      for (int k = 0; k < FLAT_BANKS; k++) begin
        if (blocked[k] && !blocked_q[k] && bank_closed(k)) begin
          n_kill_openings++;
          if (crn_sched_tb.u_front.bank_out[k] > 0) n_kill_pending++;
        end
      end
    end
    if (!sched_rst_n) for (int k = 0; k < FLAT_BANKS; k++) want_hit[k] = 1'b0;
    if (rate_q != crn_tb.rate_2x) n_rate_switch += $countones(rate_q ^ crn_tb.rate_2x);
    rate_q    = crn_tb.rate_2x;
    blocked_q = blocked;
  end

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  function automatic void report();
    real share;
    $display("figures: %0d cycles measured, %0d rate switches", m_cycles, n_rate_switch);
    for (int k = 0; k < RANKS; k++) begin
      $display(
          "figures: rank %0d ACTIVE %0d cycles (%0d at 2x), owed %0d..%0d, max set age %0d slots, REFab %0d REFsb %0d RFMab %0d RFMsb %0d VRR %0d, urgent %0d",
          k, m_active[k], m_2x[k], min_owed[k], max_owed[k], max_age[k], n_hs[k][0], n_hs[k][1],
          n_hs[k][2], n_hs[k][3], n_hs[k][4], n_urgent_hs[k]);
    end
    $display("figures: longest urgent wait %0d cycles (limit %0d)", max_urgent_wait,
             crn_sched_pkg::T_URGENT_MAX);
    share = (n_act > 0) ? 100.0 * real'(n_act_refresh) / real'(n_act) : 0.0;
    $display("figures: ACTs of queued requests %0d, blocked by refresh while wanted %0d (%0.3f %%), want cycles %0d of which refresh-blocked %0d",
             n_act, n_act_refresh, share, n_want_cycles, n_want_refresh_cycles);
    share = (m_cycles > 0) ? 100.0 * real'(vrr_bank_cycles) / (real'(m_cycles) * real'(FLAT_BANKS)) : 0.0;
    $display("figures: VRR window bank-cycles %0d, %0.4f %% of the bank-cycles of 4 ranks",
             vrr_bank_cycles, share);
    $display("figures: VRR handshakes to a blocked bank %0d (reservation %0d, hold %0d)", n_vrr_blocked,
             n_vrr_reserved, n_vrr_held);
    $display("figures: blocked bits rising on a closed bank %0d, with queued work %0d", n_kill_openings,
             n_kill_pending);
  endfunction

endmodule
