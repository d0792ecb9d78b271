// =============================================================================
// crn_refresh_tb.sv : credit timer and refresh sequencer unit test
// =============================================================================

module crn_refresh_tb;
  import crn_pkg::*;

  // ---------------------------------------------------------------------------
  // Run options
  // ---------------------------------------------------------------------------
  string       test;
  int unsigned seed;
  int          cycles;
  bit          stall_test;
  bit          pullin_zero;
  bit          floor_test;

  localparam int STEP_1X = REFRESH_SETS << FRAC_BITS;
  localparam int STEP_2X = (2 * REFRESH_SETS) << FRAC_BITS;
  localparam int AGE_TOP = (1 << AGE_WIDTH) - 1;
  localparam int STALL_CYCLES = 20000;
  localparam int MAX_REPORTS = 20;
  localparam int DEFAULT_CYCLES = 200000;

  // ---------------------------------------------------------------------------
  // Clock, reset and buses
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  crn_cfg_if cfg_bus ();
  crn_issue_if issue_bus ();
  crn_rank_if rank_bus ();
  crn_block_if block_bus ();
  crn_err_if err_bus ();
  crn_cand_if cand_bus ();

  logic [  NUM_RANKS-1:0] rate_2x;
  logic [  NUM_RANKS-1:0] sr_req;
  logic [  NUM_RANKS-1:0] sr_ack;
  logic [TOTAL_BANKS-1:0] pending;

  assign cand_bus.held          = '0;
  assign issue_bus.ev_row       = '0;
  assign issue_bus.req_row      = '0;
  assign block_bus.window       = '0;
  assign block_bus.blocked      = '0;

  // ---------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_timer
    crn_credit_timer #(
        .RANK(r)
    ) u_timer (
        .clk    (clk),
        .rst_n  (rst_n),
        .rate_2x(rate_2x[r]),
        .sr_req (sr_req[r]),
        .sr_ack (sr_ack[r]),
        .cfg    (cfg_bus.unit),
        .rank   (rank_bus.timer),
        .issue  (issue_bus.sink),
        .block  (block_bus.timer),
        .err    (err_bus.timer)
    );
  end

  crn_refresh_seq u_seq (
      .clk    (clk),
      .rst_n  (rst_n),
      .pending(pending),
      .cfg    (cfg_bus.unit),
      .rank   (rank_bus.seq),
      .issue  (issue_bus.sink),
      .cand   (cand_bus.source),
      .block  (block_bus.seq)
  );

  // ---------------------------------------------------------------------------
  // Reference model state
  // ---------------------------------------------------------------------------
  rank_state_e                    m_state      [NUM_RANKS];
  int                             m_open_left  [NUM_RANKS];
  bit                             m_from_dis   [NUM_RANKS];
  bit                             m_sr_ack     [NUM_RANKS];
  longint                         m_phase      [NUM_RANKS];
  int                             m_hold_left  [NUM_RANKS];
  int                             m_held       [NUM_RANKS];
  int                             m_early      [NUM_RANKS];
  int                             m_owed       [NUM_RANKS];
  int                             m_age        [NUM_RANKS] [REFRESH_SETS];
  int                             m_since      [NUM_RANKS];
  bit          [REFRESH_SETS-1:0] m_round      [NUM_RANKS];
  bit                             m_over_q     [NUM_RANKS];
  bit                             m_lock       [NUM_RANKS];
  int                             m_lock_set   [NUM_RANKS];
  bit                             m_start      [NUM_RANKS];
  cfg_t                           cfg_now      [NUM_RANKS];
  cfg_t                           cfg_prev     [NUM_RANKS];
  logic        [ TOTAL_BANKS-1:0] pending_prev;

  // Statistics
  longint                         earned_total [NUM_RANKS];
  longint                         issued_total [NUM_RANKS];
  int                             late_count   [NUM_RANKS];
  int                             late_early   [NUM_RANKS];
  int                             hold_loads;
  int                             hold_longer;
  int                             hold_kept;
  int                             hold_raises;
  int                             hold_surplus;
  int                             sr_entries   [NUM_RANKS];
  int                             sr_aborts    [NUM_RANKS];
  int                             forced_seen;
  int                             pullin_seen;
  int                             refsb_seen;
  int                             refab_seen;
  int                             start_pb_seen;
  int                             postponed_seen;
  longint                         checks;
  int                             errors;

  // ---------------------------------------------------------------------------
  // Scheduler model state
  // ---------------------------------------------------------------------------
  typedef struct {
    bit               valid;
    int               rank;
    cmd_e             cmd;
    logic [BANKS-1:0] banks;
    class_e           klass;
    bit               urgent;
    int               urgent_wait;
    int               urgent_limit;
  } request_t;

  request_t oreg;
  bit       hs;
  bit       ev_next_valid;
  request_t ev_next;
  int       window_end    [NUM_RANKS];
  int       window_start  [NUM_RANKS];
  int       mask_until    [NUM_RANKS];
  bit       withhold;
  int       withhold_left;
  int       stall_start;
  int       cycle;

  // Stimulus state
  int       sr_phase      [NUM_RANKS];
  int       sr_left       [NUM_RANKS];
  int       en_left       [NUM_RANKS];
  bit       floor_commit  [NUM_RANKS];
  bit       floor_load    [NUM_RANKS];
  bit       floor_event   [NUM_RANKS];
  int       floor_commits;
  int       floor_falls   [NUM_RANKS];
  int       floor_owed    [NUM_RANKS];
  bit       commit_load   [NUM_RANKS];
  cfg_t     commit_cfg    [NUM_RANKS];

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int urand(input int low, input int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic int lowest_set(input logic [BANKS-1:0] banks);
    for (int s = 0; s < REFRESH_SETS; s++) begin
      if (banks[s]) return s;
    end
    return -1;
  endfunction

  function automatic int pending_in_set(input logic [TOTAL_BANKS-1:0] mask, input int r,
                                        input int s);
    int count = 0;
    for (int g = 0; g < BANK_GROUPS; g++) begin
      count += int'(mask[r*BANKS+g*BANKS_PER_GROUP+s]);
    end
    return count;
  endfunction

  function automatic int open_length(input cfg_t c);
    int length = int'(c.trfc_ab);
    if (int'(c.trfc_sb) > length) length = int'(c.trfc_sb);
    if (int'(c.trfm_ab) > length) length = int'(c.trfm_ab);
    if (int'(c.trfm_sb) > length) length = int'(c.trfm_sb);
    if (int'(c.tvrr) > length) length = int'(c.tvrr);
    return length;
  endfunction

  function automatic cfg_t random_cfg();
    cfg_t c = CFG_RESET;
    int   postpone;
    c.trefi        = TREFI_WIDTH'(urand(1000 << FRAC_BITS, 4000 << FRAC_BITS));
    c.trfc_ab      = WINDOW_WIDTH'(urand(2, 40));
    c.trfc_sb      = WINDOW_WIDTH'(urand(2, 40));
    c.trfm_ab      = WINDOW_WIDTH'(urand(2, 40));
    c.trfm_sb      = WINDOW_WIDTH'(urand(2, 40));
    c.tvrr         = WINDOW_WIDTH'(urand(2, 40));
    postpone       = urand(POSTPONE_MAX_MIN, POSTPONE_MAX_MAX);
    c.postpone_max = ROUNDS_WIDTH'(postpone);
    c.pullin_max   = ROUNDS_WIDTH'(pullin_zero ? 0 : urand(1, PULLIN_MAX_MAX));
    c.force_level  = FORCE_WIDTH'(urand(1, SLOTS_PER_ROUND * postpone - SLOTS_PER_ROUND));
    c.ref_per_bank = urand(0, 1) == 1;
    return c;
  endfunction

  // Pull-in test: ranks 0 and 1 in all-bank mode, 2 and 3 in per-bank mode,
  // each pulled in from the reset limits and then given PULLIN_MAX 1 and
  // FORCE_LEVEL 1, with POSTPONE_MAX 2 on even and 4 on odd ranks
  function automatic cfg_t floor_start_cfg(input int r);
    cfg_t c = CFG_RESET;
    c.trefi        = TREFI_WIDTH'(1000 << FRAC_BITS);
    c.trfc_ab      = WINDOW_WIDTH'(urand(2, 40));
    c.trfc_sb      = WINDOW_WIDTH'(urand(2, 40));
    c.ref_per_bank = (r >= 2);
    return c;
  endfunction

  function automatic cfg_t floor_lowered_cfg(input int r);
    cfg_t c = cfg_bus.active[r];
    c.postpone_max = ROUNDS_WIDTH'((r % 2 == 0) ? 2 : 4);
    c.pullin_max   = ROUNDS_WIDTH'(1);
    c.force_level  = FORCE_WIDTH'(1);
    return c;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  task automatic expect_int(input string what, input int r, input int seen, input int expected);
    checks++;
    if (seen != expected) begin
      fail($sformatf("rank %0d %s: seen %0d, expected %0d", r, what, seen, expected));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference model: reset
  // ---------------------------------------------------------------------------
  task automatic model_reset();
    for (int r = 0; r < NUM_RANKS; r++) begin
      m_state[r]     = RANK_DISABLED;
      m_open_left[r] = 0;
      m_from_dis[r]  = 1'b0;
      m_sr_ack[r]    = 1'b0;
      m_phase[r]     = 0;
      m_hold_left[r] = 0;
      m_held[r]      = 0;
      m_early[r]     = 0;
      m_owed[r]      = 0;
      m_since[r]     = 0;
      m_round[r]     = '0;
      m_over_q[r]    = 1'b0;
      m_lock[r]      = 1'b0;
      m_lock_set[r]  = 0;
      m_start[r]     = 1'b0;
      for (int s = 0; s < REFRESH_SETS; s++) m_age[r][s] = 0;
      window_end[r]   = -1;
      window_start[r] = -1;
      mask_until[r]   = -1;
    end
    oreg.valid        = 1'b0;
    oreg.rank         = 0;
    oreg.cmd          = CMD_REFAB;
    oreg.banks        = '0;
    oreg.klass        = CLASS_PULLIN;
    oreg.urgent       = 1'b0;
    oreg.urgent_wait  = 0;
    oreg.urgent_limit = 0;
    ev_next           = oreg;
    ev_next_valid     = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Reference model: expected candidate of the current cycle
  // ---------------------------------------------------------------------------
  // TREFI in force: the largest TREFI replaced by a load since the hold
  // began, while above the active one (section 6.1)
  function automatic int in_force(input int r, input cfg_t c);
    return ((m_hold_left[r] > 0) && (m_held[r] > int'(c.trefi))) ? m_held[r] : int'(c.trefi);
  endfunction

  function automatic bit model_pressed(input int r);
    bit pressed = (m_owed[r] >= int'(cfg_now[r].force_level));
    for (int s = 0; s < REFRESH_SETS; s++) begin
      if (m_age[r][s] >= int'(cfg_now[r].force_level) + SLOTS_PER_ROUND) pressed = 1'b1;
    end
    return pressed;
  endfunction

  function automatic bit model_over(input int r);
    bit over = (m_owed[r] > SLOTS_PER_ROUND * int'(cfg_now[r].postpone_max));
    for (int s = 0; s < REFRESH_SETS; s++) begin
      if (m_age[r][s] > SLOTS_PER_ROUND * (int'(cfg_now[r].postpone_max) + 1)) over = 1'b1;
    end
    return over;
  endfunction

  task automatic expect_candidate(input int r, output bit valid, output class_e klass,
                                  output bit [REFRESH_SETS-1:0] allowed);
    cfg_t c = cfg_prev[r];
    int   floor_owed = -SLOTS_PER_ROUND * int'(c.pullin_max);
    bit   forced;
    bit   due;
    bit   pull;
    bit   free;
    bit   aged;
    bit   age_forced;
    bit   overdue;
    bit   room;
    int   due_level;
    int   sets_left;
    int   best;

    valid   = 1'b0;
    klass   = CLASS_PULLIN;
    allowed = '0;

    aged       = 1'b0;
    age_forced = 1'b0;
    overdue    = 1'b0;
    for (int s = 0; s < REFRESH_SETS; s++) begin
      if (m_age[r][s] >= int'(c.force_level) + SLOTS_PER_ROUND) age_forced = 1'b1;
      if (m_age[r][s] >= SLOTS_PER_ROUND * int'(c.postpone_max)) overdue = 1'b1;
      if (m_age[r][s] >= int'(c.force_level)) aged = 1'b1;
    end
    sets_left = REFRESH_SETS - $countones(m_round[r]);

    // An age forces the rank within the pull-in limit, or at any balance
    // once it reaches 4 * POSTPONE_MAX
    room   = m_owed[r] - (c.ref_per_bank ? sets_left : SLOTS_PER_ROUND) >= floor_owed;
    forced = (m_owed[r] >= int'(c.force_level)) || m_start[r] || (age_forced && room) || overdue;

    if (m_state[r] == RANK_SETTLING) begin
      valid  = (m_owed[r] > 0) || (m_round[r] != '0) || m_start[r];
      klass  = CLASS_FORCED;
      forced = 1'b1;
    end else if (m_state[r] == RANK_ACTIVE) begin
      if (!c.ref_per_bank) begin
        due  = (m_owed[r] >= SLOTS_PER_ROUND);
        pull = (pending_prev[r*BANKS+:BANKS] == '0) && (m_owed[r] - SLOTS_PER_ROUND >= floor_owed);
      end else begin
        // Below the due level a due REFsb waits for an open set with
        // nothing pending, unless a set has reached the age due level
        free = 1'b0;
        for (int s = 0; s < REFRESH_SETS; s++) begin
          if (!m_round[r][s] && (pending_in_set(pending_prev, r, s) == 0)) free = 1'b1;
        end
        due_level = int'(c.force_level) - SLOTS_PER_ROUND;
        if (due_level < 1) due_level = 1;
        aged = aged && (m_owed[r] - sets_left >= floor_owed);
        due  = (m_owed[r] >= due_level) || aged || ((m_owed[r] >= 1) && free);
        pull = free && (m_owed[r] - sets_left >= floor_owed);
        if (!forced && (m_owed[r] >= 1) && !due) postponed_seen++;
      end
      valid = forced || due || pull;
      klass = forced ? CLASS_FORCED : (due ? CLASS_DUE : CLASS_PULLIN);
    end

    // Sets the choice may take
    if ((forced || (c.ref_per_bank && aged)) && m_lock[r]) begin
      allowed[m_lock_set[r]] = 1'b1;
    end else if (forced || (c.ref_per_bank && aged)) begin
      best = -1;
      for (int s = 0; s < REFRESH_SETS; s++) begin
        if (!m_round[r][s] && (m_age[r][s] > best)) best = m_age[r][s];
      end
      for (int s = 0; s < REFRESH_SETS; s++) begin
        allowed[s] = !m_round[r][s] && (m_age[r][s] == best);
      end
    end else begin
      best = BANKS + 1;
      for (int s = 0; s < REFRESH_SETS; s++) begin
        if (!m_round[r][s] && (pending_in_set(pending_prev, r, s) < best)) begin
          best = pending_in_set(pending_prev, r, s);
        end
      end
      for (int s = 0; s < REFRESH_SETS; s++) begin
        allowed[s] = !m_round[r][s] && (pending_in_set(pending_prev, r, s) == best);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Compare the units with the model in the current cycle
  // ---------------------------------------------------------------------------
  task automatic check_cycle();
    bit                        valid;
    class_e                    klass;
    bit     [REFRESH_SETS-1:0] allowed;
    logic   [       BANKS-1:0] banks;
    bit                        ev_mine;
    bit                        ev_covers;
    int                        owed_seen;
    int                        owed_expected;

    for (int r = 0; r < NUM_RANKS; r++) begin
      // Timer state
      expect_int("state", r, int'(rank_bus.state[r]), int'(m_state[r]));
      owed_seen     = int'(rank_bus.owed[r]);
      owed_expected = (m_owed[r] > 127) ? 127 : ((m_owed[r] < -128) ? -128 : m_owed[r]);
      expect_int("owed", r, owed_seen, owed_expected);
      for (int s = 0; s < REFRESH_SETS; s++) begin
        expect_int($sformatf("age[%0d]", s), r, int'(rank_bus.age[r][s]), m_age[r][s]);
      end
      expect_int("sr_ack", r, int'(sr_ack[r]), int'(m_sr_ack[r]));
      expect_int("round", r, int'(rank_bus.round_done[r]), int'(m_round[r]));
      expect_int("late", r, int'(err_bus.late_refresh[r]), int'(model_over(r) && !m_over_q[r]));

      // Candidate
      expect_candidate(r, valid, klass, allowed);
      expect_int("cand valid", r, int'(cand_bus.valid[r]), int'(valid));
      expect_int("forced", r, int'(rank_bus.forced[r]), int'(valid && (klass == CLASS_FORCED)));
      banks = cand_bus.banks[r];
      if (valid && cand_bus.valid[r]) begin
        expect_int("class", r, int'(cand_bus.klass[r]), int'(klass));
        if (cfg_prev[r].ref_per_bank && !m_start[r]) begin
          expect_int("cmd", r, int'(cand_bus.cmd[r]), int'(CMD_REFSB));
          checks++;
          if ((lowest_set(
                  banks
              ) < 0) || (banks != set_banks(
                  SET_WIDTH'(lowest_set(banks))
              )) || !allowed[lowest_set(
                  banks
              )]) begin
            fail(
                $sformatf(
                "rank %0d set choice %h not in allowed %b (round %b)", r, banks, allowed, m_round[r]
                ));
          end
        end else begin
          expect_int("cmd", r, int'(cand_bus.cmd[r]), int'(CMD_REFAB));
          expect_int("ab banks", r, int'(banks == '1), 1);
        end
      end

      // Drain
      ev_mine = issue_bus.ev_valid && (int'(issue_bus.ev_rank) == r);
      ev_covers = ev_mine && is_refresh(issue_bus.ev_cmd) &&
          ((issue_bus.ev_banks & banks) == banks);
      checks++;
      if (block_bus.drain_next[r] !== (((m_state[r] == RANK_ACTIVE) && valid
                                        && (klass == CLASS_FORCED) && !ev_covers) ? banks : '0)) begin
        fail($sformatf("rank %0d drain %h", r, block_bus.drain_next[r]));
      end

      // Statistics and lock of a presented forced set
      if (valid && (klass == CLASS_FORCED)) forced_seen++;
      if (valid && (klass == CLASS_PULLIN)) pullin_seen++;
      if (valid && (klass == CLASS_FORCED) && cfg_prev[r].ref_per_bank && !m_start[r]
          && !m_lock[r]) begin
        m_lock[r]     = 1'b1;
        m_lock_set[r] = lowest_set(banks);
      end
      if (err_bus.late_refresh[r]) late_count[r]++;
      if (err_bus.late_refresh[r] && (m_early[r] > 0)) late_early[r]++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference model: advance one cycle
  // ---------------------------------------------------------------------------
  task automatic model_step();
    for (int r = 0; r < NUM_RANKS; r++) begin
      cfg_t                           c = cfg_now[r];
      rank_state_e                    next;
      bit                             running;
      longint                         phase_next;
      int                             force_now;
      int                             hold_rest;
      bit                             surplus;
      bit                             pressed_now;
      bit                             over_now;
      bit                             earn;
      bit                             ev_mine;
      int                             ev_slots;
      bit          [REFRESH_SETS-1:0] covers;
      bit                             settled;
      int                             step;
      bit                             enabled = cfg_bus.rank_en[r];

      running    = (m_state[r] == RANK_ACTIVE) || (m_state[r] == RANK_SETTLING);
      step       = running ? (rate_2x[r] ? STEP_2X : STEP_1X) : 0;
      force_now  = in_force(r, c);
      surplus    = running && (m_phase[r] >= longint'(force_now));
      earn       = running && (m_phase[r] + longint'(step) >= longint'(force_now));
      if (surplus) phase_next = 0;
      else if (earn) phase_next = m_phase[r] + longint'(step) - longint'(force_now);
      else phase_next = m_phase[r] + longint'(step);
      if (surplus) hold_surplus++;

      ev_mine    = issue_bus.ev_valid && (int'(issue_bus.ev_rank) == r);
      ev_slots   = ev_mine ? int'(refresh_slots(issue_bus.ev_cmd)) : 0;
      covers     = '0;
      if (ev_mine && (issue_bus.ev_cmd == CMD_REFAB)) covers = '1;
      if (ev_mine && (issue_bus.ev_cmd == CMD_REFSB)) covers[lowest_set(issue_bus.ev_banks)] = 1'b1;

      settled = (m_owed[r] <= 0) && (m_round[r] == '0)
             && !(oreg.valid && (oreg.rank == r)) && !ev_mine && !rank_bus.window_open[r];

      // Life cycle
      next = m_state[r];
      case (m_state[r])
        RANK_DISABLED:
        if (enabled) begin
          next = m_sr_ack[r] ? RANK_SELF_REFRESH : RANK_OPENING;
        end
        RANK_OPENING:
        if (!enabled) next = RANK_DISABLED;
        else if (m_open_left[r] == 1) next = RANK_ACTIVE;
        RANK_ACTIVE:
        if (!enabled || (sr_req[r] && (m_since[r] >= SLOTS_PER_ROUND))) next = RANK_SETTLING;
        RANK_SETTLING:
        if (enabled && !sr_req[r]) next = RANK_ACTIVE;
        else if (settled) next = enabled ? RANK_SELF_REFRESH : RANK_DISABLED;
        RANK_SELF_REFRESH:
        if (!sr_req[r]) begin
          next = !enabled ? RANK_DISABLED : (m_from_dis[r] ? RANK_OPENING : RANK_ACTIVE);
        end
        default: next = RANK_DISABLED;
      endcase

      if ((m_state[r] == RANK_SETTLING) && (next == RANK_SELF_REFRESH)) sr_entries[r]++;
      if ((m_state[r] == RANK_SETTLING) && (next == RANK_ACTIVE)) sr_aborts[r]++;

      // Block cause of the next state
      expect_int("rank block", r, int'(block_bus.rank_block_next[r]), int'(next != RANK_ACTIVE));
      expect_int("earn", r, int'(rank_bus.earn[r]), int'(earn));
      if (earn) earned_total[r]++;
      issued_total[r] += longint'(ev_slots);

      // Opening length
      if ((next == RANK_OPENING) && (m_state[r] != RANK_OPENING)) begin
        m_open_left[r] = open_length(c);
      end else if (m_state[r] == RANK_OPENING) begin
        m_open_left[r]--;
      end
      if ((m_state[r] == RANK_DISABLED) && (next == RANK_SELF_REFRESH)) m_from_dis[r] = 1'b1;
      else if (next != RANK_SELF_REFRESH) m_from_dis[r] = 1'b0;

      // Round, from the state of this cycle
      if ((m_state[r] == RANK_DISABLED) || (m_state[r] == RANK_OPENING) || covers == '1) begin
        m_round[r] = '0;
      end else begin
        m_round[r] |= covers;
        if (m_round[r] == '1) m_round[r] = '0;
      end

      // Start refresh owed from OPENING until a REFab of the rank is counted
      if (m_state[r] == RANK_OPENING) begin
        m_start[r] = 1'b1;
      end else if ((covers == '1) || !((m_state[r] == RANK_ACTIVE)
                                       || (m_state[r] == RANK_SETTLING))) begin
        m_start[r] = 1'b0;
      end

      // Lock release
      if (m_lock[r] && ((covers[m_lock_set[r]]) || !((m_state[r] == RANK_ACTIVE)
                                                     || (m_state[r] == RANK_SETTLING)))) begin
        m_lock[r] = 1'b0;
      end

      // Credit
      m_over_q[r] = model_over(r);
      over_now    = m_over_q[r];
      pressed_now = model_pressed(r);
      if ((next == RANK_DISABLED) || (next == RANK_OPENING)) begin
        m_phase[r] = 0;
        m_owed[r]  = 0;
        m_since[r] = 0;
        for (int s = 0; s < REFRESH_SETS; s++) m_age[r][s] = 0;
      end else if (m_state[r] == RANK_OPENING) begin
        m_phase[r] = 0;
        m_owed[r]  = int'(c.force_level);
        m_since[r] = 0;
        for (int s = 0; s < REFRESH_SETS; s++) m_age[r][s] = int'(c.force_level) + SLOTS_PER_ROUND;
      end else begin
        m_phase[r] = phase_next;
        m_owed[r]  = m_owed[r] + int'(earn) - ev_slots;
        for (int s = 0; s < REFRESH_SETS; s++) begin
          if (covers[s]) m_age[r][s] = int'(earn);
          else if (m_age[r][s] + int'(earn) > AGE_TOP) m_age[r][s] = AGE_TOP;
          else m_age[r][s] += int'(earn);
        end
        if ((next == RANK_ACTIVE) && (m_state[r] == RANK_SELF_REFRESH)) m_since[r] = 0;
        else if (m_since[r] + ev_slots >= SLOTS_PER_ROUND) m_since[r] = SLOTS_PER_ROUND;
        else m_since[r] += ev_slots;
      end

      // Slots that an end of a hold adds early, while the rank is forced
      if ((next == RANK_DISABLED) || (next == RANK_OPENING)) m_early[r] = 0;
      else if (surplus) m_early[r]++;
      else if (!pressed_now && !over_now) m_early[r] = 0;

      // Hold: W + 384 cycles from the cycle after a load, or the later end
      hold_rest = (m_hold_left[r] > 0) ? m_hold_left[r] - 1 : 0;
      if ((next == RANK_DISABLED) || (next == RANK_OPENING)) begin
        m_hold_left[r] = 0;
      end else if (cfg_bus.load[r]) begin
        if ((m_hold_left[r] > 0) && (open_length(c) + URGENT_BUDGET > hold_rest)) hold_longer++;
        if ((m_hold_left[r] > 0) && (open_length(c) + URGENT_BUDGET < hold_rest)) hold_kept++;
        if ((m_hold_left[r] > 0) && (int'(cfg_bus.shadow_trefi) > int'(c.trefi))) hold_raises++;
        hold_loads++;
        m_held[r]      = force_now;
        m_hold_left[r] = (open_length(c) + URGENT_BUDGET > hold_rest) ? open_length(c) + URGENT_BUDGET
                                                                       : hold_rest;
      end else begin
        m_hold_left[r] = hold_rest;
      end

      m_sr_ack[r] = (next == RANK_DISABLED) ? sr_req[r] : (next == RANK_SELF_REFRESH);
      m_state[r]  = next;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scheduler model: handshake, window and the next output register
  // ---------------------------------------------------------------------------
  function automatic bit window_at(input int r, input int at);
    return (at > window_start[r]) && (at < window_end[r]);
  endfunction

  function automatic bit eligible(input int r);
    return cand_bus.valid[r] && (cycle > mask_until[r]) && !window_at(r, cycle + 1) &&
        ((m_state[r] == RANK_ACTIVE) || (m_state[r] == RANK_SETTLING));
  endfunction

  task automatic scheduler_step();
    bit stalled = stall_test && (cycle >= stall_start) && (cycle < stall_start + STALL_CYCLES);
    bit ready;
    int best_rank;
    int best_class;
    int window;
    int r;

    // Ready
    if (withhold_left == 0) begin
      withhold      = urand(0, 2) == 0;
      withhold_left = urand(1, withhold ? 3000 : 500);
    end
    withhold_left--;
    if (oreg.urgent) begin
      ready = (oreg.urgent_wait >= oreg.urgent_limit);
      oreg.urgent_wait++;
    end else begin
      ready = floor_test || (!withhold && (urand(0, 3) == 0));
    end
    if (stalled) ready = 1'b0;
    hs            = oreg.valid && ready;

    // Issue event and window
    ev_next_valid = hs;
    ev_next       = oreg;
    if (hs) begin
      r = oreg.rank;
      window = (oreg.cmd == CMD_REFAB) ? int'(cfg_now[r].trfc_ab) : int'(cfg_now[r].trfc_sb);
      window_start[r] = cycle;
      window_end[r] = cycle + window;
      mask_until[r] = cycle + 1;
      if (oreg.cmd == CMD_REFAB) refab_seen++;
      else refsb_seen++;
      if ((oreg.cmd == CMD_REFAB) && cfg_now[r].ref_per_bank) start_pb_seen++;
      oreg.valid = 1'b0;
    end

    // A waiting request turns urgent or is replaced by a forced candidate
    if (oreg.valid) begin
      r = oreg.rank;
      if ((m_state[r] == RANK_SETTLING)
          || (cand_bus.valid[r] && (cand_bus.klass[r] == CLASS_FORCED)
              && (cand_bus.banks[r] == oreg.banks))) begin
        if (!oreg.urgent) begin
          oreg.urgent       = 1'b1;
          oreg.urgent_wait  = 0;
          oreg.urgent_limit = urand(0, T_URGENT_MAX - 1);
        end
      end else if (!oreg.urgent && cand_bus.valid[r] && (cand_bus.klass[r] == CLASS_FORCED)) begin
        oreg.valid    = 1'b0;
        mask_until[r] = -1;
      end
    end
    if (oreg.valid && !oreg.urgent) begin
      for (int k = 0; k < NUM_RANKS; k++) begin
        if ((k != oreg.rank) && eligible(k) && (cand_bus.klass[k] == CLASS_FORCED)) begin
          mask_until[oreg.rank] = -1;
          oreg.valid            = 1'b0;
        end
      end
    end

    // Pick the next request
    if (!oreg.valid) begin
      best_rank  = -1;
      best_class = -1;
      for (int k = 0; k < NUM_RANKS; k++) begin
        if (eligible(k) && (int'(cand_bus.klass[k]) > best_class)) begin
          best_rank  = k;
          best_class = int'(cand_bus.klass[k]);
        end
      end
      if (best_rank >= 0) begin
        oreg.valid            = 1'b1;
        oreg.rank             = best_rank;
        oreg.cmd              = cand_bus.cmd[best_rank];
        oreg.banks            = cand_bus.banks[best_rank];
        oreg.klass            = cand_bus.klass[best_rank];
        oreg.urgent           = (cand_bus.klass[best_rank] == CLASS_FORCED);
        oreg.urgent_wait      = 0;
        oreg.urgent_limit     = urand(0, T_URGENT_MAX - 1);
        mask_until[best_rank] = 1 << 30;
      end
    end
    if (oreg.valid) mask_until[oreg.rank] = 1 << 30;
    for (int k = 0; k < NUM_RANKS; k++) begin
      if (!(oreg.valid && (oreg.rank == k)) && (mask_until[k] == (1 << 30))) begin
        mask_until[k] = -1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic floor_step();
    for (int r = 0; r < NUM_RANKS; r++) begin
      if ((en_left[r] > 0) && (--en_left[r] == 0)) cfg_bus.rank_en[r] = 1'b1;

      // The set loads at a round boundary with nothing of the rank at the
      // port or in its issue event, as the register unit's load strobe
      // shows, and the units see it from the next cycle. The model takes it
      // for that cycle's candidate too.
      if (floor_load[r]) begin
        cfg_bus.active[r] = floor_lowered_cfg(r);
        cfg_prev[r]       = cfg_bus.active[r];
        floor_load[r]     = 1'b0;
        floor_commit[r]   = 1'b1;
        floor_commits++;
      end else if (!floor_commit[r] && (m_state[r] == RANK_ACTIVE) && (m_owed[r] <= -10)
          && (m_round[r] == '0) && !(oreg.valid && (oreg.rank == r)) && !floor_event[r]
          && !(ev_next_valid && (ev_next.rank == r))) begin
        cfg_bus.load[r]      = 1'b1;
        cfg_bus.shadow_trefi = floor_lowered_cfg(r).trefi;
        floor_load[r]        = 1'b1;
      end
      if (floor_commit[r] && (m_owed[r] < -SLOTS_PER_ROUND * int'(cfg_bus.active[r].pullin_max))
          && (m_owed[r] < floor_owed[r])) begin
        floor_falls[r]++;
      end
      floor_owed[r] = m_owed[r];
      floor_event[r] = ev_next_valid && (ev_next.rank == r);
    end
  endtask

  // A commit of a new TREFI and new windows to one rank at a time, loaded at
  // the rank's boundary as the register unit loads it, and seen by the
  // units from the next cycle. The limits and the mode are kept.
  task automatic commit_step();
    bit loaded = 1'b0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (commit_load[r]) begin
        cfg_bus.active[r] = commit_cfg[r];
        cfg_prev[r]       = commit_cfg[r];
        commit_load[r]    = 1'b0;
      end
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      bit boundary;
      boundary = (m_state[r] == RANK_SELF_REFRESH)
              || ((m_round[r] == '0) && !(oreg.valid && (oreg.rank == r))
                  && !(ev_next_valid && (ev_next.rank == r)));
      if (!loaded && (m_state[r] != RANK_DISABLED) && boundary && (urand(0, 1499) == 0)) begin
        commit_cfg[r]         = cfg_bus.active[r];
        commit_cfg[r].trefi   = TREFI_WIDTH'(urand(1000 << FRAC_BITS, 4000 << FRAC_BITS));
        commit_cfg[r].trfc_ab = WINDOW_WIDTH'(urand(2, 40));
        commit_cfg[r].trfc_sb = WINDOW_WIDTH'(urand(2, 40));
        commit_cfg[r].trfm_ab = WINDOW_WIDTH'(urand(2, 40));
        commit_cfg[r].trfm_sb = WINDOW_WIDTH'(urand(2, 40));
        commit_cfg[r].tvrr    = WINDOW_WIDTH'(urand(2, 40));
        // The RFM and VRR windows, which this bench never opens, spread the
        // hold length over its whole range
        if (urand(0, 1) == 0) commit_cfg[r].tvrr = WINDOW_WIDTH'(urand(2, 1023));
        cfg_bus.load[r]       = 1'b1;
        cfg_bus.shadow_trefi  = commit_cfg[r].trefi;
        commit_load[r]        = 1'b1;
        loaded                = 1'b1;
      end
    end
  endtask

  task automatic stimulus_step();
    cfg_bus.load = '0;
    if (floor_test) begin
      floor_step();
      return;
    end
    if (!pullin_zero) commit_step();
    for (int r = 0; r < NUM_RANKS; r++) begin
      // Rate
      if (urand(0, 299) == 0) rate_2x[r] = !rate_2x[r];

      // Self-refresh request: idle, long request, short request that aborts
      case (sr_phase[r])
        0: begin
          if (urand(0, 3999) == 0) begin
            sr_phase[r] = (urand(0, 3) == 0) ? 2 : 1;
            sr_left[r]  = (sr_phase[r] == 2) ? urand(1, 20) : urand(10, 2000);
            sr_req[r]   = 1'b1;
          end
        end
        1: begin
          if (sr_ack[r] || (m_state[r] == RANK_DISABLED) || (m_state[r] == RANK_OPENING)) begin
            sr_left[r]--;
          end
          if (sr_left[r] <= 0) begin
            sr_req[r]   = 1'b0;
            sr_phase[r] = 0;
          end
        end
        default: begin
          sr_left[r]--;
          if (sr_left[r] <= 0) begin
            sr_req[r]   = 1'b0;
            sr_phase[r] = 0;
          end
        end
      endcase

      // Rank enable, with a new configuration while disabled
      if (en_left[r] > 0) begin
        en_left[r]--;
        if (en_left[r] == 0) cfg_bus.rank_en[r] = 1'b1;
      end else if (cfg_bus.rank_en[r] && (urand(0, (m_hold_left[r] > 0) ? 1999 : 59999) == 0)) begin
        cfg_bus.rank_en[r] = 1'b0;
        en_left[r]         = urand(20, 600);
      end
      // A DISABLED rank follows the shadow set, and takes its TREFI in the
      // cycle after the shadow shows it
      if ((m_state[r] == RANK_DISABLED) && !cfg_bus.rank_en[r] && (urand(0, 49) == 0)) begin
        cfg_bus.active[r]    = random_cfg();
        cfg_bus.shadow_trefi = cfg_bus.active[r].trefi;
      end

      // Pending banks
      if (urand(0, 1999) == 0) pending[r*BANKS+:BANKS] = '0;
      if (urand(0, 2999) == 0) pending[r*BANKS+:BANKS] = $urandom;
    end
    if (urand(0, 3) == 0) pending[urand(0, TOTAL_BANKS-1)] ^= 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Drive the scheduler outputs of the current cycle
  // ---------------------------------------------------------------------------
  task automatic drive_port();
    issue_bus.hs         = 1'b0;
    issue_bus.ev_valid   = ev_next_valid;
    issue_bus.ev_cmd     = ev_next.cmd;
    issue_bus.ev_rank    = RANK_WIDTH'(ev_next.rank);
    issue_bus.ev_banks   = ev_next.banks;
    issue_bus.req_valid  = oreg.valid;
    issue_bus.req_urgent = oreg.urgent;
    issue_bus.req_cmd    = oreg.cmd;
    issue_bus.req_rank   = RANK_WIDTH'(oreg.rank);
    issue_bus.req_banks  = oreg.banks;
    for (int r = 0; r < NUM_RANKS; r++) begin
      rank_bus.window_open[r] = window_at(r, cycle);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset in mid-traffic
  // ---------------------------------------------------------------------------
  task automatic apply_reset(input int length);
    rst_n = 1'b0;
    cfg_bus.load = '0;
    model_reset();
    for (int r = 0; r < NUM_RANKS; r++) begin
      cfg_bus.rank_en[r] = 1'b0;
      commit_load[r]     = 1'b0;
      en_left[r]         = urand(1, 200);
      if (floor_test) begin
        cfg_bus.active[r] = floor_start_cfg(r);
        floor_commit[r]   = 1'b0;
        floor_load[r]     = 1'b0;
      end
    end
    drive_port();
    repeat (length) begin
      @(negedge clk);
      cycle++;
    end
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test)) test = "refresh_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = DEFAULT_CYCLES;
    stall_test  = (test == "refresh_stall");
    pullin_zero = (test == "refresh_pullin_zero");
    floor_test  = (test == "refresh_age_floor");
    if (!stall_test && !pullin_zero && !floor_test && (test != "refresh_random")) begin
      $fatal(1, "unknown test %s", test);
    end
    void'($urandom(seed));
    rst_n         = 1'b0;

    checks        = 0;
    errors        = 0;
    forced_seen   = 0;
    pullin_seen   = 0;
    refsb_seen    = 0;
    refab_seen    = 0;
    start_pb_seen = 0;
    postponed_seen = 0;
    cycle         = 0;
    withhold      = 1'b0;
    withhold_left = 0;
    stall_start   = cycles / 4;
    rate_2x       = floor_test ? '1 : '0;
    floor_commits = 0;
    hold_loads    = 0;
    hold_longer   = 0;
    hold_kept     = 0;
    hold_raises   = 0;
    hold_surplus  = 0;
    sr_req        = '0;
    pending       = '0;
    cfg_bus.load  = '0;
    cfg_bus.shadow_trefi = CFG_RESET.trefi;
    pending_prev  = '0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      cfg_bus.active[r]  = floor_test ? floor_start_cfg(r) : random_cfg();
      cfg_bus.rank_en[r] = 1'b0;
      floor_commit[r]    = 1'b0;
      floor_load[r]      = 1'b0;
      floor_event[r]     = 1'b0;
      floor_falls[r]     = 0;
      floor_owed[r]      = 0;
      sr_phase[r]        = 0;
      sr_left[r]         = 0;
      earned_total[r]    = 0;
      issued_total[r]    = 0;
      late_count[r]      = 0;
      late_early[r]      = 0;
      commit_load[r]     = 1'b0;
      sr_entries[r]      = 0;
      sr_aborts[r]       = 0;
    end

    @(negedge clk);
    apply_reset(4);

    while (cycle < cycles) begin
      if (cycle == cycles / 2) apply_reset(urand(1, 5));

      // Inputs of this cycle, then compare and advance
      stimulus_step();
      drive_port();
      for (int r = 0; r < NUM_RANKS; r++) cfg_now[r] = cfg_bus.active[r];
      #1;
      check_cycle();
      model_step();
      scheduler_step();
      issue_bus.hs = hs;
      pending_prev = pending;
      for (int r = 0; r < NUM_RANKS; r++) cfg_prev[r] = cfg_now[r];

      @(negedge clk);
      cycle++;
    end

    // Summary
    for (int r = 0; r < NUM_RANKS; r++) begin
      $display("rank %0d: earned %0d issued %0d slots, %0d settles, %0d aborts, %0d late, mode %s",
               r, earned_total[r], issued_total[r], sr_entries[r], sr_aborts[r], late_count[r],
               cfg_bus.active[r].ref_per_bank ? "per-bank" : "all-bank");
    end
    $display("REFab %0d, REFsb %0d, forced cycles %0d, pull-in cycles %0d", refab_seen, refsb_seen,
             forced_seen, pullin_seen);
    $display("per-bank start REFab %0d, postponed due cycles %0d", start_pb_seen, postponed_seen);
    $display("loads %0d, in a hold %0d lengthen it, %0d keep its end, %0d raise TREFI; %0d surplus slots",
             hold_loads, hold_longer, hold_kept, hold_raises, hold_surplus);

    // Coverage of the run itself
    checks++;
    if ((refab_seen == 0) || (refsb_seen == 0) || (forced_seen == 0) || (pullin_seen == 0)) begin
      fail("run did not reach both modes, forced and pull-in candidates");
    end
    checks++;
    if (!pullin_zero && !floor_test && ((start_pb_seen == 0) || (postponed_seen == 0))) begin
      fail("run did not reach a per-bank start REFab and a postponed due REFsb");
    end
    checks++;
    if (!pullin_zero && !floor_test && ((hold_longer == 0) || (hold_kept == 0)
                                        || (hold_raises == 0) || (hold_surplus == 0))) begin
      fail("run did not reach a hold lengthened and one kept by a load, a raise in a hold and a surplus slot");
    end

    // A commit of each rank before and after the reset, and a fall below the
    // floor on the ranks whose gap limit comes first
    if (floor_test) begin
      $display("floor commits %0d, refreshes below the floor %0d %0d %0d %0d", floor_commits,
               floor_falls[0], floor_falls[1], floor_falls[2], floor_falls[3]);
      checks++;
      if (floor_commits != 2 * NUM_RANKS) begin
        fail($sformatf("%0d floor commits, expected %0d", floor_commits, 2 * NUM_RANKS));
      end
      for (int r = 0; r < NUM_RANKS; r += 2) begin
        checks++;
        if (floor_falls[r] == 0) begin
          fail($sformatf("rank %0d never passed below the floor", r));
        end
      end
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      checks++;
      // Without a stall only the slot that an end of a hold adds early can
      // raise LATE_REFRESH (section 6.2)
      if (stall_test ? (late_count[r] == 0) : (late_count[r] != late_early[r])) begin
        fail($sformatf("rank %0d: %0d late refresh pulses, %0d after an early slot", r,
                       late_count[r], late_early[r]));
      end
    end

    $display("seed %0d: %0d checks, %0d errors", seed, checks, errors);
    if (errors == 0) begin
      $display("TEST %s PASSED", test);
    end else begin
      $display("TEST %s FAILED (%0d errors)", test, errors);
    end
    $finish;
  end

endmodule
