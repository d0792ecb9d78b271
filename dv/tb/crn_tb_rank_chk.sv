// =============================================================================
// crn_tb_rank_chk.sv : DRAM rank model and command port checker
// =============================================================================

module crn_tb_rank_chk
  import crn_tb_pkg::*;
#(
    parameter bit TRACKER_EN = 1'b0
) (
    input logic                        clk,
    input int                          cycle,
    input logic                        rst_n,
    input logic [           1:0]       act_valid,
    input logic [           1:0][ 1:0] act_rank,
    input logic [           1:0][ 4:0] act_bank,
    input logic [           1:0][17:0] act_row,
    input logic                        req_valid,
    input logic                        req_ready,
    input logic                        req_urgent,
    input logic [           2:0]       req_cmd,
    input logic [           1:0]       req_rank,
    input logic [          31:0]       req_banks,
    input logic [          17:0]       req_row,
    input logic [FLAT_BANKS-1:0]       blocked,
    input logic [           3:0]       sr_ack,
    input logic                        pready,
    input logic                        irq,
    input bit                          act_injected
);

  // ---------------------------------------------------------------------------
  // Bank windows and DRAM state
  // ---------------------------------------------------------------------------
  int                    win_end         [FLAT_BANKS];
  int                    win_kind        [FLAT_BANKS];
  int                    last_act        [FLAT_BANKS];
  logic [           3:0] round_done      [     RANKS];
  int                    refab_end       [     RANKS];

  // Latest window end of each rank, so that the per-bank window checks run
  // only while a window of the rank is open
  int                    rank_win_end    [     RANKS];

  // DRAM round of the previous cycle, and the first cycle from which the
  // engine's round must equal it (section 6.7)
  logic [           3:0] dram_round_q    [     RANKS];
  int                    round_sync_from [     RANKS];

  // ---------------------------------------------------------------------------
  // Port history
  // ---------------------------------------------------------------------------
  bit                    rst_d;
  bit                    wait_q;
  bit                    urgent_q;
  logic [           2:0] cmd_q;
  logic [           1:0] rank_q;
  logic [          31:0] banks_q;
  logic [          17:0] row_q;
  bit                    hs_q;
  bit                    hs_urgent_ref_q;
  logic [FLAT_BANKS-1:0] soft_blocked_q;
  logic [FLAT_BANKS-1:0] any_blocked_q;
  bit                    pb_check_q      [     RANKS];

  // Last handshake of each rank, read by the tests
  int                    last_hs_cycle   [     RANKS];
  int                    last_ref_hs     [     RANKS];
  int                    last_hs_cmd     [     RANKS];

  // ---------------------------------------------------------------------------
  // Recent pending masks, balances and rounds for the per-bank set choice
  // ---------------------------------------------------------------------------
  // The specification fixes the sampling of pending_banks by the sequencer
  // (section 6.4) but not the cycles from candidate to port, so a new REFsb
  // passes if its set fits the rule in one of cycles c - CHOICE_FROM to c -
  // CHOICE_TO before its first cycle c at the port. The rule of candidate
  // cycle t takes the balance, round and ages of cycle t but the pending
  // mask of cycle t - 2, so the mask history runs two cycles deeper. A rank
  // forced since its last refresh may keep the set it locked then, so its
  // next REFsb is not checked.
  localparam int CHOICE_DEPTH = 10;
  localparam int CHOICE_FROM = 7;
  localparam int CHOICE_TO = 2;
  logic [FLAT_BANKS-1:0] pend_hist       [CHOICE_DEPTH];
  int                    owed_hist       [CHOICE_DEPTH] [RANKS];
  logic [           3:0] round_hist      [CHOICE_DEPTH] [RANKS];
  int                    age_hist        [CHOICE_DEPTH] [RANKS] [SETS];
  int                    n_choice_checked;
  int                    n_choice_clean;

  // Class-3 condition of each rank one and two cycles back (section 6.5)
  bit                    forced_hist     [2] [RANKS];
  int                    n_rfm_checked;

  // ---------------------------------------------------------------------------
  // Handshake log
  // ---------------------------------------------------------------------------
  localparam int LOG_DEPTH = 16;
  string hs_log            [LOG_DEPTH];
  int    log_ptr;

  // ---------------------------------------------------------------------------
  // Counters and measurement
  // ---------------------------------------------------------------------------
  // A refresh-busy span runs from the end of one REFab window to the end of
  // the m_len-th window after it, so it holds whole windows only
  bit    m_arm             [    RANKS];
  int    m_len;
  int    m_from            [    RANKS];
  int    m_to              [    RANKS];
  int    m_busy            [    RANKS];
  int    m_refab           [    RANKS];
  int    m_refsb           [    RANKS];
  int    m_rounds          [    RANKS];
  int    n_refab           [    RANKS];
  int    n_refsb           [    RANKS];
  int    n_rfmab           [    RANKS];
  int    n_rfmsb           [    RANKS];
  int    n_vrr             [    RANKS];
  int    n_rounds          [    RANKS];
  int    n_urgent_hs       [    RANKS];
  int    n_replaced;
  int    n_back_to_back;
  int    n_forced_then_rfm;
  int    n_urgent_turn;
  int    max_soft_blocked;
  int    n_all_blocked;
  int    n_all_blocked_trk;
  bit    check_closed;

  function automatic bit win_open(input int b);
    return cycle < win_end[b];
  endfunction

  // An ACT attempt blocked by refresh: anything but an RFM or VRR window, the
  // ceiling or the tracker
  function automatic bit refresh_cause(input int b);
    if (!blocked[b]) return 1'b0;
    if (win_open(b) && !cmd_is_ref(win_kind[b])) return 1'b0;
    if (crn_tb.u_model.raa[b] >= crn_tb.u_model.active[b>>5].raa_mmt) return 1'b0;
    if (crn_tb.u_model.trk_cause(b)) return 1'b0;
    return 1'b1;
  endfunction

  // Pending banks of a set as seen by the candidate of k cycles ago, which
  // is the mask of k + 2 cycles ago
  function automatic int set_pending(input int k, input int rank, input int set);
    int n;
    n = 0;
    for (int g = 0; g < BANKS / SETS; g++) n += int'(pend_hist[k+1][rank*BANKS+g*SETS+set]);
    return n;
  endfunction

  // A class 0 or 1 REFsb of cycle c - k: a set not done, the oldest one
  // when an age is at FORCE_LEVEL, else one with no pending bank below
  // DUE_LEVEL and one with the fewest pending banks at or above it
  function automatic bit choice_fits(input int k, input int rank, input int set);
    int fewest;
    int oldest;
    logic [3:0] open_sets;
    open_sets = ~round_hist[k-1][rank];
    if (!open_sets[set]) return 1'b0;
    oldest = 0;
    for (int q = 0; q < SETS; q++) begin
      if (open_sets[q] && (age_hist[k-1][rank][q] > oldest)) oldest = age_hist[k-1][rank][q];
    end
    if (oldest >= crn_tb.u_model.active[rank].force_level) return age_hist[k-1][rank][set] == oldest;
    if (owed_hist[k-1][rank] < crn_tb.u_model.due_level(rank)) return set_pending(k, rank, set) == 0;
    fewest = BANKS;
    for (int q = 0; q < SETS; q++) begin
      if (open_sets[q] && (set_pending(k, rank, q) < fewest)) fewest = set_pending(k, rank, q);
    end
    return set_pending(k, rank, set) == fewest;
  endfunction

  task automatic do_fail(input string msg);
    crn_tb.fail({"rank checker: ", msg});
  endtask

  final begin
    $display("rank checker: %0d new RFM requests checked against the class-3 condition of their rank",
             n_rfm_checked);
    if (crn_tb.failed) begin
      $display("rank checker: last handshakes, oldest first");
      for (int i = 0; i < LOG_DEPTH; i++) begin
        if (hs_log[(log_ptr+i)%LOG_DEPTH] != "") $display("  %s", hs_log[(log_ptr+i)%LOG_DEPTH]);
      end
    end
  end

  function automatic bit measuring(input int r);
    return (cycle >= m_from[r]) && (cycle < m_to[r]);
  endfunction

  task automatic clear_measure();
    m_len = 0;
    for (int r = 0; r < RANKS; r++) begin
      m_arm[r]    = 1'b0;
      m_from[r]   = 0;
      m_to[r]     = 0;
      m_busy[r]   = 0;
      m_refab[r]  = 0;
      m_refsb[r]  = 0;
      m_rounds[r] = 0;
    end
  endtask

  initial begin
    check_closed      = 1'b1;
    n_choice_checked  = 0;
    n_choice_clean    = 0;
    n_rfm_checked     = 0;
    for (int k = 0; k < 2; k++) begin
      for (int q = 0; q < RANKS; q++) forced_hist[k][q] = 1'b0;
    end
    for (int k = 0; k < CHOICE_DEPTH; k++) begin
      pend_hist[k] = '0;
      for (int q = 0; q < RANKS; q++) begin
        owed_hist[k][q]  = 0;
        round_hist[k][q] = '0;
        for (int st = 0; st < SETS; st++) age_hist[k][q][st] = 0;
      end
    end
    n_replaced        = 0;
    n_back_to_back    = 0;
    n_forced_then_rfm = 0;
    n_urgent_turn     = 0;
    max_soft_blocked  = 0;
    n_all_blocked     = 0;
    n_all_blocked_trk = 0;
    log_ptr           = 0;
    rst_d             = 1'b1;
    wait_q            = 1'b0;
    hs_q              = 1'b0;
    hs_urgent_ref_q   = 1'b0;
    soft_blocked_q    = '0;
    any_blocked_q     = '0;
    clear_measure();
    for (int i = 0; i < LOG_DEPTH; i++) hs_log[i] = "";
    for (int b = 0; b < FLAT_BANKS; b++) begin
      win_end[b]  = 0;
      win_kind[b] = C_REFAB;
      last_act[b] = -1000;
    end
    for (int r = 0; r < RANKS; r++) begin
      round_done[r]  = '0;
      refab_end[r]   = 0;
      rank_win_end[r] = 0;
      dram_round_q[r] = '0;
      round_sync_from[r] = 0;
      pb_check_q[r]  = 1'b0;
      last_ref_hs[r]   = -100;
      last_hs_cycle[r] = -100;
      last_hs_cmd[r]   = -1;
      n_refab[r]     = 0;
      n_refsb[r]     = 0;
      n_rfmab[r]     = 0;
      n_rfmsb[r]     = 0;
      n_vrr[r]       = 0;
      n_rounds[r]    = 0;
      n_urgent_hs[r] = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle step
  // ---------------------------------------------------------------------------
  // ---------------------------------------------------------------------------
  // Step temporaries
  // ---------------------------------------------------------------------------
  bit                    hs;
  int                    r;
  int                    cmd;
  int                    w;
  logic [          31:0] expect_banks;
  logic [FLAT_BANKS-1:0] soft_now;
  logic [FLAT_BANKS-1:0] any_now;
  bit                    t_ok;
  int                    t_set;
  int                    t_bank;
  int                    t_rank;
  int                    t_count;
  bit                    t_new;
  bit                    pb_now          [     RANKS];

  always @(posedge clk) begin : step

    hs  = rst_n && req_valid && req_ready;
    r   = int'(req_rank);
    cmd = int'(req_cmd);

    // -------------------------------------------------------------------------
    // Outputs in reset
    // -------------------------------------------------------------------------
    // No handshake can complete in reset (section 3.2)
    if (!rst_n && (req_valid !== 1'b0)) do_fail("req_valid high in a cycle with rst_n low");

    // Outputs are registers, so they show the reset from the second cycle of it
    if (!rst_d) begin
      if (req_valid !== 1'b0) do_fail("req_valid high in reset or the first cycle after it");
      if (pready !== 1'b0) do_fail("pready high in reset or the first cycle after it");
      if (blocked !== '1) do_fail("blocked not all ones in reset or the first cycle after it");
    end
    if (!rst_n && !rst_d) begin
      if (sr_ack !== '0) do_fail("sr_ack high in reset");
      if (irq !== 1'b0) do_fail("irq high in reset");
    end
    rst_d <= rst_n;

    // The DRAM keeps its refresh round across a reset of the engine alone, so
    // the round record is not cleared by the engine's reset or rank state

    // -------------------------------------------------------------------------
    // Handshake rules
    // -------------------------------------------------------------------------
    if (rst_n && wait_q) begin
      if (!req_valid)
        do_fail($sformatf("req_valid fell without handshake (%s)", cmd_name(int'(cmd_q))));
      else if ((req_cmd != cmd_q) || (req_rank != rank_q) || (req_banks != banks_q) ||
               (req_row != row_q)) begin
        if (urgent_q || !req_urgent) begin
          do_fail($sformatf(
                  "payload changed from %s rank %0d urgent %0d to %s rank %0d urgent %0d",
                  cmd_name(
                      int'(cmd_q)
                  ),
                  rank_q,
                  urgent_q,
                  cmd_name(
                      cmd
                  ),
                  r,
                  req_urgent
                  ));
        end
        n_replaced <= n_replaced + 1;
      end else if (urgent_q && !req_urgent) do_fail("req_urgent fell while waiting");
      else if (!urgent_q && req_urgent) n_urgent_turn <= n_urgent_turn + 1;
    end
    wait_q   <= rst_n && req_valid && !hs;
    urgent_q <= req_urgent;
    cmd_q    <= req_cmd;
    rank_q   <= req_rank;
    banks_q  <= req_banks;
    row_q    <= req_row;

    // -------------------------------------------------------------------------
    // Request content and port guarantees
    // -------------------------------------------------------------------------
    if (rst_n && req_valid) begin
      case (cmd)
        C_REFAB, C_RFMAB: expect_banks = '1;
        C_REFSB, C_RFMSB: expect_banks = '0;
        default:          expect_banks = '0;
      endcase
      if (cmd > C_VRR || (cmd == C_VRR && !TRACKER_EN)) do_fail($sformatf("bad command %0d", cmd));
      if ((cmd == C_REFSB) || (cmd == C_RFMSB)) begin
        t_ok = 1'b0;
        for (int s = 0; s < SETS; s++) if (req_banks == set_mask(s)) t_ok = 1'b1;
        if (!t_ok) do_fail($sformatf("%s banks 0x%08h not one set", cmd_name(cmd), req_banks));
      end else if (cmd == C_VRR) begin
        if ($countones(req_banks) != 1) do_fail($sformatf("VRR banks 0x%08h", req_banks));
      end else if (req_banks != expect_banks) begin
        do_fail($sformatf("%s banks 0x%08h", cmd_name(cmd), req_banks));
      end
      if ((cmd != C_VRR) && (req_row != 0))
        do_fail($sformatf("%s row %0d", cmd_name(cmd), req_row));
      // From the cycle sr_ack rises the DRAM is in self-refresh (section 7.3)
      if (sr_ack[r]) do_fail($sformatf("%s presented to rank %0d with sr_ack high", cmd_name(cmd), r));
      if ((crn_tb.u_model.state[r] != S_ACTIVE) && (crn_tb.u_model.state[r] != S_SETTLING)) begin
        do_fail($sformatf(
                "%s presented to rank %0d in state %0d", cmd_name(cmd), r, crn_tb.u_model.state[r]
                ));
      end
      for (int b = 0; b < BANKS; b++) begin
        if (req_banks[b] && win_open(r * BANKS + b)) begin
          do_fail($sformatf(
                  "%s presented to rank %0d bank %0d inside a %s window ending %0d",
                  cmd_name(
                      cmd
                  ),
                  r,
                  b,
                  cmd_name(
                      win_kind[r*BANKS+b]
                  ),
                  win_end[r*BANKS+b]
                  ));
        end
      end
      // No REF or RFM of a rank is loaded in its commit's load cycle or the
      // next (section 8.1), and a start refresh is a REFab in either mode
      // (section 7.2)
      t_new = !(wait_q && (req_cmd == cmd_q) && (req_rank == rank_q) && (req_banks == banks_q));
      if (t_new) begin
        if ((cmd_is_ref(cmd) || cmd_is_rfm(cmd)) &&
            ((crn_tb.u_model.commit_load[r] == cycle - 1) ||
             (crn_tb.u_model.commit_load[r] == cycle - 2))) begin
          do_fail($sformatf("%s of rank %0d loaded in the cycle of its commit load (%0d) or the next",
                            cmd_name(cmd), r, crn_tb.u_model.commit_load[r]));
        end
        // An RFM shown first in cycle t was eligible in t - 2, so its rank
        // met no class-3 condition then (section 6.5)
        if (cmd_is_rfm(cmd)) begin
          n_rfm_checked <= n_rfm_checked + 1;
          if (forced_hist[1][r]) begin
            do_fail($sformatf("%s of rank %0d shown first in cycle %0d, its rank forced in cycle %0d",
                              cmd_name(cmd), r, cycle, cycle - 2));
          end
        end
      end
      if (crn_tb.u_model.start_pend[r]) begin
        if (cmd == C_REFSB) do_fail($sformatf("REFsb presented to rank %0d before its start REFab", r));
        else if (cmd != C_REFAB) begin
          do_fail($sformatf(
                  "%s presented to rank %0d before its start REFab", cmd_name(cmd), r));
        end else if (!req_urgent) do_fail($sformatf("start REFab of rank %0d not urgent", r));
      end
      if (crn_tb.u_model.active[r].ref_per_bank != 0) begin
        if (cmd == C_RFMAB) do_fail($sformatf("RFMab presented to per-bank rank %0d", r));
        if ((cmd == C_REFAB) && !crn_tb.u_model.start_pend[r])
          do_fail($sformatf("REFab presented to per-bank rank %0d", r));
        if ((cmd == C_REFSB) || (cmd == C_RFMSB)) begin
          for (int b = 0; b < BANKS; b++) begin
            if (!req_banks[b] && win_open(r * BANKS + b) && (win_kind[r*BANKS+b] != C_VRR)) begin
              do_fail($sformatf(
                      "%s presented to rank %0d while bank %0d is in a %s window",
                      cmd_name(
                          cmd
                      ),
                      r,
                      b,
                      cmd_name(
                          win_kind[r*BANKS+b]
                      )
                      ));
            end
          end
        end
      end else if (cmd == C_REFSB)
        do_fail($sformatf("REFsb presented to all-bank rank %0d", r));

      // Set choice of a new class 0 or 1 REFsb (section 6.4)
      if ((cmd == C_REFSB) && !req_urgent && !wait_q &&
          (crn_tb.u_model.active[r].ref_per_bank != 0) &&
          (crn_tb.u_model.last_forced[r] <= last_ref_hs[r])) begin
        t_set = 0;
        for (int k = 0; k < SETS; k++) if (req_banks[k]) t_set = k;
        t_ok = 1'b0;
        for (int k = CHOICE_TO; k <= CHOICE_FROM; k++) if (choice_fits(k, r, t_set)) t_ok = 1'b1;
        n_choice_checked <= n_choice_checked + 1;
        if (set_pending(CHOICE_TO, r, t_set) == 0) n_choice_clean <= n_choice_clean + 1;
        if (!t_ok) begin
          // the latest earlier cycle whose state fits, for the report
          t_count = -1;
          for (int k = CHOICE_DEPTH - 2; k > CHOICE_FROM; k--) if (choice_fits(k, r, t_set)) t_count = k;
          $display("rank checker: the REFsb's set fits the rule of cycle c - %0d at the latest (-1: none in %0d cycles)",
                   t_count, CHOICE_DEPTH - 2);
          do_fail($sformatf(
                  "REFsb set %0d of rank %0d (owed %0d, DUE_LEVEL %0d, round %b) has %0d pending banks; four cycles earlier pending per set %0d %0d %0d %0d, ages %0d %0d %0d %0d",
                  t_set, r, owed_hist[CHOICE_TO-1][r], crn_tb.u_model.due_level(r),
                  round_hist[CHOICE_TO-1][r], set_pending(CHOICE_TO, r, t_set),
                  set_pending(CHOICE_TO, r, 0), set_pending(CHOICE_TO, r, 1),
                  set_pending(CHOICE_TO, r, 2), set_pending(CHOICE_TO, r, 3),
                  age_hist[CHOICE_TO-1][r][0], age_hist[CHOICE_TO-1][r][1],
                  age_hist[CHOICE_TO-1][r][2], age_hist[CHOICE_TO-1][r][3]));
        end
      end

      // Urgency only when earned
      if (req_urgent && !(wait_q && urgent_q)) begin
        if (crn_tb.u_model.last_settling[r] >= cycle - 3) begin
          // settling makes every request of the rank urgent
        end else if (cmd_is_ref(cmd)) begin
          if (crn_tb.u_model.last_forced[r] < cycle - 3) begin
            do_fail($sformatf(
                    "%s to rank %0d urgent without forced credit (owed %0d)",
                    cmd_name(
                        cmd
                    ),
                    r,
                    crn_tb.u_model.owed[r]
                    ));
          end
        end else if (cmd_is_rfm(cmd)) begin
          t_ok = 1'b0;
          for (int s = 0; s < SETS; s++) begin
            if ((cmd == C_RFMAB || req_banks[s]) &&
                (crn_tb.u_model.last_ceiling[r][s] >= cycle - 3))
              t_ok = 1'b1;
          end
          if (!t_ok)
            do_fail($sformatf(
                    "%s to rank %0d urgent without a bank at the ceiling", cmd_name(cmd), r));
        end
      end
    end

    // -------------------------------------------------------------------------
    // Handshake: DRAM command
    // -------------------------------------------------------------------------
    hs_q            <= hs;
    hs_urgent_ref_q <= hs && req_urgent && cmd_is_ref(cmd);
    if (hs) begin
      hs_log[log_ptr] = $sformatf(
          "cycle %0d %s rank %0d banks %08h row %0d urgent %0d",
          cycle,
          cmd_name(
            cmd
          ),
          r,
          req_banks,
          req_row,
          req_urgent
      );
      log_ptr = (log_ptr + 1) % LOG_DEPTH;
      last_hs_cycle[r] <= cycle;
      if (cmd_is_ref(cmd)) last_ref_hs[r] <= cycle;
      last_hs_cmd[r]   <= cmd;
      if (hs_q) n_back_to_back <= n_back_to_back + 1;
      if (hs_urgent_ref_q && cmd_is_rfm(cmd)) n_forced_then_rfm <= n_forced_then_rfm + 1;
      if (req_urgent) n_urgent_hs[r] <= n_urgent_hs[r] + 1;
      if (sr_ack[r])
        do_fail($sformatf("%s handshaken to rank %0d with sr_ack high", cmd_name(cmd), r));
      w = cmd_window(crn_tb.u_model.active[r], cmd);
      for (int b = 0; b < BANKS; b++) begin
        if (req_banks[b]) begin
          if (check_closed && (cycle < last_act[r*BANKS+b] + T_RC)) begin
            do_fail($sformatf(
                    "%s to rank %0d bank %0d still open (ACT in cycle %0d)",
                    cmd_name(
                        cmd
                    ),
                    r,
                    b,
                    last_act[r*BANKS+b]
                    ));
          end
          if (cycle + w > win_end[r*BANKS+b]) begin
            win_end[r*BANKS+b]  <= cycle + w;
            win_kind[r*BANKS+b] <= cmd;
          end
        end
      end
      if ((req_banks != '0) && (cycle + w > rank_win_end[r])) rank_win_end[r] <= cycle + w;
      case (cmd)
        C_REFAB: begin
          n_refab[r]    <= n_refab[r] + 1;
          refab_end[r]  <= cycle + w;
          // a DRAM in self-refresh never gets the command
          if (!sr_ack[r]) round_done[r] <= '0;
          if (measuring(r)) m_refab[r] <= m_refab[r] + 1;
        end
        C_REFSB: begin
          t_set = 0;
          for (int k = 0; k < SETS; k++) if (req_banks[k]) t_set = k;
          n_refsb[r] <= n_refsb[r] + 1;
          if (measuring(r)) m_refsb[r] <= m_refsb[r] + 1;
          if (round_done[r][t_set]) begin
            do_fail($sformatf("REFsb set %0d twice in one round of rank %0d", t_set, r));
          end
          if (sr_ack[r]) begin
            // a DRAM in self-refresh never gets the command
          end else if ((round_done[r] | (4'b1 << t_set)) == 4'hF) begin
            round_done[r] <= '0;
            n_rounds[r]   <= n_rounds[r] + 1;
            if (measuring(r)) m_rounds[r] <= m_rounds[r] + 1;
          end else round_done[r] <= round_done[r] | (4'b1 << t_set);
        end
        C_RFMAB: n_rfmab[r] <= n_rfmab[r] + 1;
        C_RFMSB: n_rfmsb[r] <= n_rfmsb[r] + 1;
        default: n_vrr[r] <= n_vrr[r] + 1;
      endcase
    end

    // -------------------------------------------------------------------------
    // Engine round against the DRAM's
    // -------------------------------------------------------------------------
    // Both follow the same handshakes (section 6.7), the engine's one cycle
    // later. They may differ from a reset or enable of the rank until its
    // start REFab, and in a self-refresh entered from DISABLED.
    for (int k = 0; k < RANKS; k++) begin
      if (!rst_n || (crn_tb.u_model.state[k] == S_DISABLED) ||
          (crn_tb.u_model.state[k] == S_OPENING) || crn_tb.u_model.start_pend[k] ||
          ((crn_tb.u_model.state[k] == S_SELF_REFRESH) && crn_tb.u_model.from_disabled[k])) begin
        round_sync_from[k] <= cycle + 2;
      end else if ((cycle >= round_sync_from[k]) &&
                   (crn_tb.u_model.round_done[k] != dram_round_q[k])) begin
        do_fail($sformatf("engine round %b of rank %0d differs from the DRAM round %b",
                          crn_tb.u_model.round_done[k], k, dram_round_q[k]));
      end
      dram_round_q[k] <= round_done[k];
    end

    // -------------------------------------------------------------------------
    // ACTs against windows and the blocked mask
    // -------------------------------------------------------------------------
    for (int l = 0; l < LANES; l++) begin
      if (act_valid[l]) begin
        t_bank = int'(act_rank[l]) * BANKS + int'(act_bank[l]);
        // A test's deliberate ACT on lane 0 probes the error checks and may
        // land anywhere
        if (win_open(t_bank) && !(act_injected && l == 0)) begin
          do_fail($sformatf(
                  "ACT lane %0d rank %0d bank %0d inside a %s window ending %0d",
                  l,
                  act_rank[l],
                  act_bank[l],
                  cmd_name(
                      win_kind[t_bank]
                  ),
                  win_end[t_bank]
                  ));
        end
        if (blocked[t_bank] && !(act_injected && l == 0)) begin
          do_fail($sformatf(
                  "scheduler model ACT to blocked rank %0d bank %0d", act_rank[l], act_bank[l]));
        end
        last_act[t_bank] <= cycle;
      end
    end
    for (int k = 0; k < RANKS; k++) begin
      if (cycle < rank_win_end[k]) begin
        for (int b = k * BANKS; b < (k + 1) * BANKS; b++) begin
          if (win_open(b) && !blocked[b]) begin
            do_fail($sformatf(
                    "rank %0d bank %0d not blocked inside its %s window ending %0d",
                    b >> 5,
                    b & 31,
                    cmd_name(
                        win_kind[b]
                    ),
                    win_end[b]
                    ));
          end
        end
      end
    end

    // -------------------------------------------------------------------------
    // Every bank of a rank that is not ACTIVE is blocked, checked
    // from the third cycle of the state because the mask is a register
    // -------------------------------------------------------------------------
    for (int k = 0; k < RANKS; k++) begin
      if (rst_n && (crn_tb.u_model.state[k] != S_ACTIVE) &&
          (crn_tb.u_model.last_state_chg[k] < cycle - 2) &&
          (blocked[k*BANKS+:BANKS] != '1)) begin
        do_fail($sformatf(
                "rank %0d in state %0d has unblocked banks %08h",
                k,
                crn_tb.u_model.state[k],
                ~blocked[k*BANKS+:BANKS]
                ));
      end
    end

    // -------------------------------------------------------------------------
    // Usable banks in per-bank mode. An all-bank window still open
    // from before a commit to per-bank mode is left out. One cycle late so that the
    // rank state is known on both sides of the sample
    // -------------------------------------------------------------------------
    // The limit of 16 blocked banks (section 4.3) covers refresh only, so VRR
    // windows and tracker blocks are left out of it. Under VRR overload the
    // tracker can hold the other banks too (section 11.3), so a rank with
    // every bank blocked only with the tracker's help is counted, not failed,
    // and the read test checks that count.
    // A start REFab drains all 32 banks of a per-bank rank until its window
    // takes over, and in the cycle after a commit load the mask still shows
    // the old set's drain (section 4.3). The masks are read only in the next cycle of
    // a rank under this check, so they are built for those ranks alone.
    for (int k = 0; k < RANKS; k++) begin
      pb_now[k] = rst_n && (crn_tb.u_model.state[k] == S_ACTIVE) &&
          (crn_tb.u_model.active[k].ref_per_bank != 0) &&
          (crn_tb.u_model.last_state_chg[k] < cycle - 3) && !crn_tb.u_model.start_pend[k] &&
          (crn_tb.u_model.start_hs[k] < cycle - 2) && (crn_tb.u_model.commit_load[k] < cycle - 1);
      any_now[k*BANKS+:BANKS]  = '0;
      soft_now[k*BANKS+:BANKS] = '0;
      if (pb_now[k]) begin
        for (int b = k * BANKS; b < (k + 1) * BANKS; b++) begin
          any_now[b] = blocked[b] &&
              (crn_tb.u_model.raa[b] < crn_tb.u_model.active[b>>5].raa_mmt) &&
              !(win_open(b) && ((win_kind[b] == C_REFAB) || (win_kind[b] == C_RFMAB)));
          soft_now[b] = any_now[b] && !crn_tb.u_model.trk_cause(b) &&
              !(win_open(b) && (win_kind[b] == C_VRR));
        end
      end
    end
    for (int k = 0; k < RANKS; k++) begin
      t_count = $countones(soft_blocked_q[k*BANKS+:BANKS]);
      if (pb_check_q[k] && (crn_tb.u_model.state[k] == S_ACTIVE) &&
          (crn_tb.u_model.last_state_chg[k] < cycle - 3)) begin
        if (t_count > max_soft_blocked) max_soft_blocked <= t_count;
        if ((any_blocked_q[k*BANKS+:BANKS] == '1) && (soft_blocked_q[k*BANKS+:BANKS] != '1)) begin
          n_all_blocked_trk <= n_all_blocked_trk + 1;
        end
        if (soft_blocked_q[k*BANKS+:BANKS] == '1) begin
          n_all_blocked <= n_all_blocked + 1;
          do_fail($sformatf(
                  "every bank of ACTIVE per-bank rank %0d blocked in cycle %0d", k, cycle - 1));
        end
        if (t_count > BANKS / 2) begin
          do_fail(
              $sformatf(
              "%0d banks of ACTIVE per-bank rank %0d blocked in cycle %0d", t_count, k, cycle - 1));
        end
      end
      pb_check_q[k] <= pb_now[k];
    end
    for (int k = CHOICE_DEPTH - 1; k > 0; k--) begin
      pend_hist[k] <= pend_hist[k-1];
      for (int q = 0; q < RANKS; q++) begin
        owed_hist[k][q]  <= owed_hist[k-1][q];
        round_hist[k][q] <= round_hist[k-1][q];
        for (int st = 0; st < SETS; st++) age_hist[k][q][st] <= age_hist[k-1][q][st];
      end
    end
    pend_hist[0] <= crn_tb.pending_banks;
    for (int q = 0; q < RANKS; q++) begin
      owed_hist[0][q]  <= crn_tb.u_model.owed[q];
      round_hist[0][q] <= crn_tb.u_model.round_done[q];
      for (int st = 0; st < SETS; st++) age_hist[0][q][st] <= crn_tb.u_model.age[q][st];
    end
    for (int q = 0; q < RANKS; q++) begin
      forced_hist[1][q] <= forced_hist[0][q];
      forced_hist[0][q] <= crn_tb.u_model.forced_now(q);
    end
    soft_blocked_q <= soft_now;
    any_blocked_q  <= any_now;

    // -------------------------------------------------------------------------
    // Refresh-busy measurement
    // -------------------------------------------------------------------------
    for (int k = 0; k < RANKS; k++) begin
      if (m_arm[k] && (cycle == refab_end[k])) begin
        m_arm[k]  <= 1'b0;
        m_from[k] <= cycle;
        m_to[k]   <= 32'h7FFF_FFFF;
      end
      if (measuring(k) && (m_refab[k] == m_len) && (cycle == refab_end[k])) m_to[k] <= cycle;
      if (measuring(k) && ((hs && (r == k) && (cmd == C_REFAB)) || (cycle < refab_end[k]))) begin
        m_busy[k] <= m_busy[k] + 1;
      end
    end
  end

endmodule
