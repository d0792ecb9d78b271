// =============================================================================
// crn_arbiter_tb.sv : command arbiter unit testbench
// =============================================================================

module crn_arbiter_tb;
  import crn_pkg::*;

  // ---------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------
  localparam int SOURCES = 3 * NUM_RANKS;
  localparam int HISTORY = 8;
  localparam int DEFAULT_CYCLES = 60000;
  localparam int MAX_ERRORS = 20;
  localparam int WATCHDOG = 1_000_000;
  localparam int ID_LIMIT = 1 << ROW_WIDTH;

  string           test;
  int unsigned     seed;
  int              cycles;
  int              cycle;
  int              errors;
  longint unsigned prng_state;

  // ---------------------------------------------------------------------------
  // Clock and buses
  // ---------------------------------------------------------------------------
  logic            clk;
  logic            rst_n;
  logic            req_ready;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  crn_cfg_if cfg_bus ();
  crn_rank_if rank_bus ();
  crn_cand_if refresh_cand ();
  crn_cand_if rfm_cand ();
  crn_cand_if vrr_cand ();
  crn_block_if block_bus ();
  crn_issue_if issue_bus ();
  crn_err_if err_bus ();

  crn_cmd_arbiter u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_ready   (req_ready),
      .cfg         (cfg_bus.unit),
      .rank        (rank_bus.observer),
      .refresh_cand(refresh_cand.arbiter),
      .rfm_cand    (rfm_cand.arbiter),
      .vrr_cand    (vrr_cand.arbiter),
      .block       (block_bus.observer),
      .issue       (issue_bus.arbiter),
      .err         (err_bus.arbiter)
  );

  // ---------------------------------------------------------------------------
  // Random numbers and errors
  // ---------------------------------------------------------------------------
  function automatic int unsigned next_random();
    prng_state ^= prng_state << 13;
    prng_state ^= prng_state >> 7;
    prng_state ^= prng_state << 17;
    return prng_state[47:16];
  endfunction

  function automatic int unsigned pick(input int unsigned range);
    return next_random() % range;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return pick(100) < percent;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= MAX_ERRORS) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Source models
  // ---------------------------------------------------------------------------
  // Source s is kind s / 4 (refresh, RFM, VRR) of rank s % 4. Every candidate
  // carries a unique identifier in its row field, so the checks can tell
  // candidates apart even when two have the same command and banks.
  typedef struct {
    bit               valid;
    class_e           klass;
    cmd_e             cmd;
    logic [BANKS-1:0] banks;
    int               id;
  } cand_t;

  cand_t       cand         [ SOURCES];
  int          consume_id   [ SOURCES];
  int          next_id;
  bit          issued       [ID_LIMIT];
  int          id_source    [ID_LIMIT];

  // Behaviour knobs
  bit          auto_sources;
  int unsigned present_rate;
  int unsigned mutate_rate;
  int unsigned kind_mask;
  bit          allow_forced;

  function automatic int source_of(input cmd_e cmd, input logic [RANK_WIDTH-1:0] r);
    case (cmd)
      CMD_REFAB, CMD_REFSB: return 0 * NUM_RANKS + int'(r);
      CMD_RFMAB, CMD_RFMSB: return 1 * NUM_RANKS + int'(r);
      default:              return 2 * NUM_RANKS + int'(r);
    endcase
  endfunction

  function automatic cand_t make_cand(input int s, input class_e klass, input cmd_e cmd,
                                      input logic [BANKS-1:0] banks);
    cand_t c;
    c.valid = 1'b1;
    c.klass = klass;
    c.cmd   = cmd;
    c.banks = banks;
    c.id    = next_id;
    id_source[next_id] = s;
    next_id++;
    return c;
  endfunction

  function automatic cand_t random_cand(input int s);
    int kind;
    int r;
    bit per_bank;
    logic [SET_WIDTH-1:0] set;
    kind     = s / NUM_RANKS;
    r        = s % NUM_RANKS;
    per_bank = cfg_bus.active[r].ref_per_bank;
    set      = SET_WIDTH'(pick(REFRESH_SETS));
    case (kind)
      0: begin
        class_e k;
        k = chance(40) ? CLASS_PULLIN : CLASS_DUE;
        if (allow_forced && chance(25)) begin
          k = CLASS_FORCED;
        end
        return make_cand(s, k, per_bank ? CMD_REFSB : CMD_REFAB, per_bank ? set_banks(set) : '1);
      end
      1: begin
        cmd_e c;
        c = (!per_bank && chance(30)) || chance(3) ? CMD_RFMAB : CMD_RFMSB;
        return make_cand(
            s, chance(30) ? CLASS_CEILING : CLASS_DUE, c, (c == CMD_RFMAB) ? '1 : set_banks(set)
        );
      end
      default: begin
        return
            make_cand(s, chance(30) ? CLASS_CEILING : CLASS_DUE, CMD_VRR, BANKS'(1) << pick(BANKS));
      end
    endcase
  endfunction

  task automatic drive_sources();
    /* verilator unroll_disable */
    for (int s = 0; s < SOURCES; s++) begin
      int kind;
      int r;
      kind = s / NUM_RANKS;
      r    = s % NUM_RANKS;
      case (kind)
        0: begin
          refresh_cand.valid[r] = cand[s].valid;
          refresh_cand.klass[r] = cand[s].klass;
          refresh_cand.cmd[r]   = cand[s].cmd;
          refresh_cand.banks[r] = cand[s].banks;
          refresh_cand.row[r]   = ROW_WIDTH'(cand[s].id);
        end
        1: begin
          rfm_cand.valid[r] = cand[s].valid;
          rfm_cand.klass[r] = cand[s].klass;
          rfm_cand.cmd[r]   = cand[s].cmd;
          rfm_cand.banks[r] = cand[s].banks;
          rfm_cand.row[r]   = ROW_WIDTH'(cand[s].id);
        end
        default: begin
          vrr_cand.valid[r] = cand[s].valid;
          vrr_cand.klass[r] = cand[s].klass;
          vrr_cand.cmd[r]   = cand[s].cmd;
          vrr_cand.banks[r] = cand[s].banks;
          vrr_cand.row[r]   = ROW_WIDTH'(cand[s].id);
        end
      endcase
    end
  endtask

  function automatic bit held_of(input int s);
    case (s / NUM_RANKS)
      0:       return refresh_cand.held[s%NUM_RANKS];
      1:       return rfm_cand.held[s%NUM_RANKS];
      default: return vrr_cand.held[s%NUM_RANKS];
    endcase
  endfunction

  // An issue event in cycle t is reflected in the candidate from t + 1 on
  task automatic update_sources();
    /* verilator unroll_disable */
    for (int s = 0; s < SOURCES; s++) begin
      if (consume_id[s] >= 0) begin
        if (cand[s].valid && cand[s].id == consume_id[s]) begin
          cand[s].valid = 1'b0;
          if (auto_sources && chance(60)) begin
            cand[s] = random_cand(s);
          end
        end
        consume_id[s] = -1;
      end
    end
    if (issue_bus.ev_valid) begin
      consume_id[source_of(issue_bus.ev_cmd, issue_bus.ev_rank)] = int'(issue_bus.ev_row);
    end
    if (!auto_sources) begin
      return;
    end
    /* verilator unroll_disable */
    for (int s = 0; s < SOURCES; s++) begin
      if (((kind_mask >> (s / NUM_RANKS)) & 1) == 0) begin
        cand[s].valid = 1'b0;
        continue;
      end
      if (consume_id[s] >= 0) begin
        continue;
      end
      if (held_of(s)) begin
        // A held candidate keeps its command and may only rise in class
        if (chance(mutate_rate) && cand[s].klass < CLASS_CEILING) begin
          cand[s].klass = CLASS_CEILING;
        end
        continue;
      end
      if (!cand[s].valid) begin
        if (chance(present_rate)) begin
          cand[s] = random_cand(s);
        end
      end else if (chance(mutate_rate)) begin
        case (pick(
            4
        ))
          0: cand[s].valid = 1'b0;
          1: cand[s] = random_cand(s);
          2: if (cand[s].klass == CLASS_DUE) cand[s].klass = CLASS_CEILING;
          default: begin
            if (s < NUM_RANKS && allow_forced) cand[s].klass = CLASS_FORCED;
          end
        endcase
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Rank and configuration models
  // ---------------------------------------------------------------------------
  rank_state_e state         [NUM_RANKS];
  int          finish_wait   [NUM_RANKS];
  bit          state_changes;
  bit          mode_changes;
  bit          force_changes;

  task automatic randomize_windows(input int r);
    cfg_t c;
    c = cfg_bus.active[r];
    c.trfc_ab = WINDOW_WIDTH'(2 + pick(40));
    c.trfc_sb = WINDOW_WIDTH'(2 + pick(25));
    c.trfm_ab = WINDOW_WIDTH'(2 + pick(40));
    c.trfm_sb = WINDOW_WIDTH'(2 + pick(25));
    c.tvrr    = WINDOW_WIDTH'(2 + pick(12));
    cfg_bus.active[r] = c;
  endtask

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  typedef struct {
    bit                     cand_valid[SOURCES];
    int                     cand_id[SOURCES];
    class_e                 cand_klass[SOURCES];
    logic [BANKS-1:0]       cand_banks[SOURCES];
    rank_state_e            state[NUM_RANKS];
    bit                     per_bank[NUM_RANKS];
    bit                     forced[NUM_RANKS];
    logic [TOTAL_BANKS-1:0] window;
    bit                     valid;
    bit                     urgent;
    cmd_e                   cmd;
    logic [RANK_WIDTH-1:0]  rank;
    logic [BANKS-1:0]       banks;
    int                     id;
    bit                     hs;
  } snap_t;

  snap_t hist[HISTORY];

  function automatic int slot(input int back);
    return (cycle - back + HISTORY * 4) % HISTORY;
  endfunction

  // ---------------------------------------------------------------------------
  // Window model
  // ---------------------------------------------------------------------------
  longint end_cycle[TOTAL_BANKS];
  longint set_end  [  NUM_RANKS] [REFRESH_SETS];

  function automatic logic [WINDOW_WIDTH-1:0] window_of(input int r, input cmd_e cmd);
    case (cmd)
      CMD_REFAB: return cfg_bus.active[r].trfc_ab;
      CMD_REFSB: return cfg_bus.active[r].trfc_sb;
      CMD_RFMAB: return cfg_bus.active[r].trfm_ab;
      CMD_RFMSB: return cfg_bus.active[r].trfm_sb;
      default:   return cfg_bus.active[r].tvrr;
    endcase
  endfunction

  task automatic model_handshake();
    int     r;
    longint ends;
    r    = int'(issue_bus.req_rank);
    ends = longint'(cycle) + longint'(window_of(r, issue_bus.req_cmd)) - 1;
    /* verilator unroll_disable */
    for (int b = 0; b < BANKS; b++) begin
      if (issue_bus.req_banks[b] && ends > end_cycle[r*BANKS+b]) begin
        end_cycle[r*BANKS+b] = ends;
      end
    end
    if (is_refresh(issue_bus.req_cmd) || is_rfm(issue_bus.req_cmd)) begin
      /* verilator unroll_disable */
      for (int s = 0; s < REFRESH_SETS; s++) begin
        if ((issue_bus.req_banks & set_banks(SET_WIDTH'(s))) != '0 && ends > set_end[r][s]) begin
          set_end[r][s] = ends;
        end
      end
    end
  endtask

  function automatic logic [TOTAL_BANKS-1:0] window_now();
    logic [TOTAL_BANKS-1:0] w;
    /* verilator unroll_disable */
    for (int b = 0; b < TOTAL_BANKS; b++) begin
      w[b] = longint'(cycle) <= end_cycle[b];
    end
    return w;
  endfunction

  // ---------------------------------------------------------------------------
  // Scheduler model
  // ---------------------------------------------------------------------------
  int unsigned ready_mode;
  int unsigned ready_hold;
  int unsigned urgent_budget;
  int unsigned urgent_seen;

  function automatic bit scheduler_ready();
    case (ready_mode)
      0: return 1'b1;
      1: return chance(50);
      2: begin
        // Withhold every non-urgent request, take urgent ones in time
        return issue_bus.req_urgent && (urgent_seen >= urgent_budget);
      end
      3: return 1'b0;
      default: return chance(10);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Checks of one cycle
  // ---------------------------------------------------------------------------
  int unsigned                  urgent_count;
  bit                           late_expected;
  logic        [RANK_WIDTH-1:0] late_rank;
  cmd_e                         late_cmd;
  int unsigned                  handshakes;
  int unsigned                  replacements;
  int unsigned                  promotions;
  int unsigned                  late_pulses;
  int unsigned                  loads;
  int unsigned                  priority_checks;
  int unsigned                  set_window_checks;
  int unsigned                  rfm_loads;
  int unsigned                  rfm_forced_cycles;
  int unsigned                  source_issues     [SOURCES];

  task automatic check_cycle();
    snap_t now;
    snap_t prev;
    int    s;
    int    id;
    bit    loaded;
    logic [TOTAL_BANKS-1:0] w;

    now  = hist[slot(0)];
    prev = hist[slot(1)];
    id   = int'(issue_bus.req_row);
    s    = source_of(issue_bus.req_cmd, issue_bus.req_rank);
    w    = now.window;

    // Held flags follow the output register
    /* verilator unroll_disable */
    for (int k = 0; k < SOURCES; k++) begin
      if (held_of(k) !== (issue_bus.req_valid && k == s)) begin
        fail($sformatf(
             "held[%0d] %b with request valid %b source %0d", k, held_of(k), issue_bus.req_valid, s
             ));
      end
    end

    // Issue event copies last cycle's handshake
    if (issue_bus.ev_valid !== prev.hs) begin
      fail($sformatf("ev_valid %b after handshake %b", issue_bus.ev_valid, prev.hs));
    end else if (prev.hs && (issue_bus.ev_cmd !== prev.cmd || issue_bus.ev_rank !== prev.rank
                             || issue_bus.ev_banks !== prev.banks
                             || int'(issue_bus.ev_row) != prev.id)) begin
      fail("issue event payload differs from the handshake");
    end

    // Valid and payload stability
    if (prev.valid && !prev.hs) begin
      if (!issue_bus.req_valid) begin
        fail("req_valid fell before the handshake");
      end else if (prev.urgent && !issue_bus.req_urgent) begin
        fail("req_urgent fell while waiting");
      end else if (id != prev.id && !(issue_bus.req_urgent && !prev.urgent)) begin
        fail($sformatf("payload changed from id %0d to %0d without urgent replacement", prev.id, id
             ));
      end
    end

    loaded = issue_bus.req_valid && (!prev.valid || prev.hs || id != prev.id);
    if (!issue_bus.req_valid) begin
      return;
    end

    // Identity of the request
    if (id >= next_id || id_source[id] != s) begin
      fail($sformatf("request id %0d does not belong to source %0d", id, s));
      return;
    end
    if (issued[id]) begin
      fail($sformatf("request id %0d shown again after its handshake", id));
    end

    // Windows, rank state, per-bank rule
    if ((issue_bus.req_banks & w[issue_bus.req_rank*BANKS+:BANKS]) != '0) begin
      fail($sformatf(
           "request id %0d rank %0d banks %h inside an open window %h",
           id,
           issue_bus.req_rank,
           issue_bus.req_banks,
           w[issue_bus.req_rank*BANKS+:BANKS]
           ));
    end
    if (!(now.state[issue_bus.req_rank] inside {RANK_ACTIVE, RANK_SETTLING})) begin
      fail($sformatf(
           "request for rank %0d in state %s",
           issue_bus.req_rank,
           now.state[issue_bus.req_rank].name()
           ));
    end
    if (now.per_bank[issue_bus.req_rank]) begin
      if (issue_bus.req_cmd == CMD_RFMAB) begin
        fail("RFMab shown in per-bank mode");
      end
      if (issue_bus.req_cmd inside {CMD_REFSB, CMD_RFMSB}) begin
        /* verilator unroll_disable */
        for (int k = 0; k < REFRESH_SETS; k++) begin
          if (longint'(cycle) <= set_end[issue_bus.req_rank][k]) begin
            fail($sformatf(
                 "%s shown while set %0d of rank %0d is in a REF or RFM window",
                 issue_bus.req_cmd.name(),
                 k,
                 issue_bus.req_rank
                 ));
          end
        end
      end
    end

    if (loaded) begin
      bit    sampled;
      bit    earned;
      class_e klass;
      loads++;
      if (prev.valid && !prev.hs) begin
        replacements++;
      end

      // The request was this source's candidate shortly before
      sampled = 1'b0;
      earned  = 1'b0;
      klass   = CLASS_PULLIN;
      /* verilator unroll_disable */
      for (int back = 1; back <= 3; back++) begin
        snap_t h;
        h = hist[slot(back)];
        if (h.cand_valid[s] && h.cand_id[s] == id) begin
          sampled = 1'b1;
          if (h.cand_klass[s] > klass) klass = h.cand_klass[s];
        end
        if (h.state[issue_bus.req_rank] == RANK_SETTLING) begin
          earned = 1'b1;
        end
      end
      if (!sampled) begin
        fail($sformatf("request id %0d was not presented by source %0d", id, s));
      end
      if (issue_bus.req_urgent && klass < CLASS_CEILING && !earned) begin
        fail($sformatf("request id %0d loaded urgent at class %0d", id, klass));
      end
      // No RFM of a rank that met a class-3 condition in the eligibility cycle
      if (s / NUM_RANKS == 1) begin
        rfm_loads++;
        if (hist[slot(2)].forced[issue_bus.req_rank]) begin
          fail($sformatf("RFM id %0d of rank %0d loaded after the rank was forced", id,
                         issue_bus.req_rank));
        end
      end
      if (s >= NUM_RANKS && prev.state[issue_bus.req_rank] != RANK_ACTIVE) begin
        fail($sformatf(
             "RFM or VRR loaded for rank %0d in state %s",
             issue_bus.req_rank,
             prev.state[issue_bus.req_rank].name()
             ));
      end

      // Class 3 reservation
      if (klass < CLASS_FORCED) begin
        /* verilator unroll_disable */
        for (int k = 0; k < SOURCES; k++) begin
          bit pending;
          if (k == s || (k % NUM_RANKS) != int'(issue_bus.req_rank)) continue;
          pending = 1'b1;
          /* verilator unroll_disable */
          for (int back = 1; back <= 3; back++) begin
            snap_t h;
            h = hist[slot(back)];
            pending &= h.cand_valid[k] && h.cand_id[k] == hist[slot(
                1
            )].cand_id[k] && h.cand_klass[k] == CLASS_FORCED &&
                (h.cand_banks[k] & issue_bus.req_banks) != '0;
          end
          if (pending) begin
            fail($sformatf(
                 "id %0d at class %0d selected over a class-3 candidate of source %0d", id, klass, k
                 ));
          end
        end
      end

      // Highest eligible class: a candidate that was plainly eligible in
      // both pipeline cycles must not lose to a lower class.
      if (!prev.valid || prev.hs) begin
        snap_t two;
        two = hist[slot(2)];
        /* verilator unroll_disable */
        for (int k = 0; k < SOURCES; k++) begin
          bit clear;
          int r;
          r = k % NUM_RANKS;
          if (k == s || !two.cand_valid[k] || !prev.cand_valid[k]) continue;
          if (two.cand_id[k] != prev.cand_id[k]) continue;
          if (two.cand_klass[k] <= klass) continue;
          clear = !issued[two.cand_id[k]];
          /* verilator unroll_disable */
          for (int back = 1; back <= 5; back++) begin
            snap_t h;
            h = hist[slot(back)];
            if (h.hs && source_of(h.cmd, h.rank) == k) clear = 1'b0;
          end
          if (prev.valid && source_of(prev.cmd, prev.rank) == k) clear = 1'b0;
          if (!(prev.state[r] == RANK_ACTIVE || (k < NUM_RANKS && prev.state[r] == RANK_SETTLING)))
            clear = 1'b0;
          if (prev.per_bank[r] || two.per_bank[r]) clear = 1'b0;
          if ((k / NUM_RANKS == 1) && two.forced[r]) clear = 1'b0;
          if ((two.cand_banks[k] & two.window[r*BANKS+:BANKS]) != '0) clear = 1'b0;
          if (hist[slot(
                  2
              )].hs && hist[slot(
                  2
              )].rank == RANK_WIDTH'(r) && (hist[slot(
                  2
              )].banks & two.cand_banks[k]) != '0)
            clear = 1'b0;
          if (prev.valid && prev.rank == RANK_WIDTH'(r) && (prev.banks & two.cand_banks[k]) != '0)
            clear = 1'b0;
          if (two.cand_klass[k] < CLASS_FORCED) begin
            /* verilator unroll_disable */
            for (int q = 0; q < SOURCES; q++) begin
              if ((q % NUM_RANKS) == r && two.cand_valid[q] && two.cand_klass[q] == CLASS_FORCED
                  && (two.cand_banks[q] & two.cand_banks[k]) != '0) begin
                clear = 1'b0;
              end
            end
          end
          if (clear) begin
            fail($sformatf(
                 "id %0d class %0d chosen over eligible source %0d class %0d",
                 id,
                 klass,
                 k,
                 two.cand_klass[k]
                 ));
          end
          priority_checks++;
        end
      end
    end else if (issue_bus.req_urgent && !prev.urgent) begin
      // Urgent rise of a waiting request
      bit earned;
      promotions++;
      earned = 1'b0;
      /* verilator unroll_disable */
      for (int back = 1; back <= 3; back++) begin
        snap_t h;
        h = hist[slot(back)];
        if ((h.cand_valid[s] && h.cand_id[s] == id && h.cand_klass[s] >= CLASS_CEILING)
            || h.state[issue_bus.req_rank] == RANK_SETTLING) begin
          earned = 1'b1;
        end
      end
      if (!earned) begin
        fail($sformatf("request id %0d turned urgent without cause", id));
      end
    end

    // A waiting request whose cause has been standing for two cycles is urgent
    if (!loaded && !issue_bus.req_urgent) begin
      if (hist[slot(
              1
          )].state[issue_bus.req_rank] == RANK_SETTLING && hist[slot(
              2
          )].state[issue_bus.req_rank] == RANK_SETTLING && hist[slot(
              2
          )].valid && hist[slot(
              2
          )].id == id) begin
        fail($sformatf("request id %0d of a settling rank is not urgent", id));
      end
      if (hist[slot(
              1
          )].cand_valid[s] && hist[slot(
              1
          )].cand_id[s] == id && hist[slot(
              1
          )].cand_klass[s] >= CLASS_CEILING && hist[slot(
              2
          )].cand_valid[s] && hist[slot(
              2
          )].cand_id[s] == id && hist[slot(
              2
          )].cand_klass[s] >= CLASS_CEILING && hist[slot(
              2
          )].valid && hist[slot(
              2
          )].id == id) begin
        fail($sformatf("request id %0d presented at class 2 or 3 is not urgent", id));
      end
    end
  endtask

  // URGENT_LATE: pulse in the cycle after the T_URGENT_MAX-th urgent cycle
  task automatic check_urgent_late();
    if (err_bus.urgent_late !== late_expected) begin
      fail($sformatf("urgent_late %b, expected %b", err_bus.urgent_late, late_expected));
    end else if (late_expected && (err_bus.urgent_rank !== late_rank || err_bus.urgent_cmd !== late_cmd))
    begin
      fail("urgent_late capture differs");
    end
    if (late_expected) begin
      late_pulses++;
    end
  endtask

  task automatic account_urgent(input bit hs);
    snap_t now;
    now = hist[slot(0)];
    late_expected = 1'b0;
    if (!now.valid || hs || (now.valid && (hist[slot(
            1
        )].hs || !hist[slot(
            1
        )].valid || hist[slot(
            1
        )].id != now.id))) begin
      urgent_count = 0;
    end
    if (now.valid && now.urgent && !hs) begin
      urgent_count++;
      if (urgent_count == T_URGENT_MAX) begin
        late_expected = 1'b1;
        late_rank     = now.rank;
        late_cmd      = now.cmd;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------
  task automatic drive_states();
    /* verilator unroll_disable */
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (!state_changes) begin
        continue;
      end
      case (state[r])
        RANK_ACTIVE: begin
          if (chance(1)) state[r] = RANK_SETTLING;
        end
        RANK_SETTLING: begin
          if (chance(3)) begin
            state[r] = RANK_ACTIVE;
            finish_wait[r] = 0;
          end else if (finish_wait[r] > 0) begin
            finish_wait[r]++;
          end else if (chance(5)) begin
            finish_wait[r] = 1;
          end
          // The timer settles on registered terms: nothing of the rank at
          // the port or handshaken in the previous cycle, and the refresh
          // candidate gone for long enough that no stale copy remains.
          if (finish_wait[r] > 4 && !(hist[slot(
                  1
              )].valid && hist[slot(
                  1
              )].rank == RANK_WIDTH'(r)) && !(hist[slot(
                  2
              )].hs && hist[slot(
                  2
              )].rank == RANK_WIDTH'(r))) begin
            state[r] = chance(50) ? RANK_SELF_REFRESH : RANK_DISABLED;
            finish_wait[r] = 0;
          end
        end
        RANK_DISABLED: begin
          if (chance(5)) state[r] = RANK_OPENING;
        end
        RANK_OPENING: begin
          if (chance(10)) state[r] = RANK_ACTIVE;
        end
        default: begin
          if (chance(5)) state[r] = RANK_ACTIVE;
        end
      endcase
      rank_bus.state[r] = state[r];
      if (chance(5)) begin
        rank_bus.owed[r] = OWED_WIDTH'($signed(pick(33)) - 16);
      end
      // A settling rank's refresh candidate is forced while work is left
      if (state[r] == RANK_SETTLING && cand[r].valid) begin
        cand[r].klass = CLASS_FORCED;
      end
      // Refresh of a finishing rank is withdrawn unless it is at the port
      if (finish_wait[r] > 0 && !held_of(r)) begin
        cand[r].valid = 1'b0;
      end else if (finish_wait[r] > 0) begin
        finish_wait[r] = 1;
      end
    end
  endtask

  // A rank stays forced for a while, as it does through the cycle after a
  // refresh handshake, and whenever its refresh candidate is class 3
  task automatic drive_forced();
    if (!force_changes) begin
      return;
    end
    /* verilator unroll_disable */
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (chance(8)) begin
        rank_bus.forced[r] = chance(40);
      end
      if (cand[r].valid && cand[r].klass == CLASS_FORCED) begin
        rank_bus.forced[r] = 1'b1;
      end
      if (rank_bus.forced[r] && cand[NUM_RANKS+r].valid) begin
        rfm_forced_cycles++;
      end
    end
  endtask

  task automatic drive_mode();
    if (!mode_changes || !chance(1)) begin
      return;
    end
    /* verilator unroll_disable */
    for (int r = 0; r < NUM_RANKS; r++) begin
      cfg_t c;
      // A mode change lands at a round boundary: nothing of the rank waits
      if (issue_bus.req_valid && issue_bus.req_rank == RANK_WIDTH'(r)) continue;
      if (hist[slot(1)].hs && hist[slot(1)].rank == RANK_WIDTH'(r)) continue;
      if (!chance(20)) continue;
      c = cfg_bus.active[r];
      c.ref_per_bank = !c.ref_per_bank;
      cfg_bus.active[r] = c;
      randomize_windows(r);
    end
  endtask

  task automatic record(input bit hs);
    snap_t h;
    /* verilator unroll_disable */
    for (int k = 0; k < SOURCES; k++) begin
      h.cand_valid[k] = cand[k].valid;
      h.cand_id[k]    = cand[k].id;
      h.cand_klass[k] = cand[k].klass;
      h.cand_banks[k] = cand[k].banks;
    end
    /* verilator unroll_disable */
    for (int r = 0; r < NUM_RANKS; r++) begin
      h.state[r]    = rank_bus.state[r];
      h.per_bank[r] = cfg_bus.active[r].ref_per_bank;
      h.forced[r]   = rank_bus.forced[r];
    end
    h.window      = block_bus.window;
    h.valid       = issue_bus.req_valid;
    h.urgent      = issue_bus.req_urgent;
    h.cmd         = issue_bus.req_cmd;
    h.rank        = issue_bus.req_rank;
    h.banks       = issue_bus.req_banks;
    h.id          = int'(issue_bus.req_row);
    h.hs          = hs;
    hist[slot(0)] = h;
  endtask

  int trace_from;
  int trace_to;

  task automatic trace_cycle(input bit hs);
    string line;
    line = $sformatf(
        "%0d: req v%b u%b %s r%0d id%0d rdy%b hs%b ev%b id%0d |",
        cycle,
        issue_bus.req_valid,
        issue_bus.req_urgent,
        issue_bus.req_cmd.name(),
        issue_bus.req_rank,
        issue_bus.req_row,
        req_ready,
        hs,
        issue_bus.ev_valid,
        issue_bus.ev_row
    );
    for (int k = 0; k < SOURCES; k++) begin
      if (cand[k].valid) begin
        line = {line, $sformatf(" s%0d:%0d/c%0d/%h", k, cand[k].id, cand[k].klass, cand[k].banks)};
      end
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      line = {line, $sformatf(" R%0d=%0d", r, rank_bus.state[r])};
    end
    $display("%s", line);
  endtask

  task automatic run_cycle();
    bit hs;

    // Inputs of this cycle, seen after the previous edge
    update_sources();
    drive_states();
    drive_forced();
    drive_mode();
    drive_sources();
    block_bus.window  = window_now();
    block_bus.blocked = window_now();

    if (issue_bus.req_valid && issue_bus.req_urgent) begin
      urgent_seen++;
    end else begin
      urgent_seen = 0;
    end
    req_ready = scheduler_ready();
    #1;
    hs = issue_bus.req_valid && req_ready;
    if (issue_bus.hs !== hs) begin
      fail("hs is not req_valid and req_ready");
    end

    record(hs);
    if (cycle >= trace_from && cycle <= trace_to) begin
      trace_cycle(hs);
    end
    check_urgent_late();
    check_cycle();
    account_urgent(hs);

    if (hs) begin
      handshakes++;
      source_issues[source_of(issue_bus.req_cmd, issue_bus.req_rank)]++;
      model_handshake();
      if (int'(issue_bus.req_row) < next_id) begin
        issued[int'(issue_bus.req_row)] = 1'b1;
      end
      urgent_budget = pick(T_URGENT_MAX);
    end

    @(posedge clk);
    #1;
    cycle++;
  endtask

  // The sources and the timers share the reset, so every candidate is gone
  // and every rank starts DISABLED when it ends.
  task automatic reset_cycles(input int count);
    rst_n = 1'b0;
    for (int s = 0; s < SOURCES; s++) begin
      cand[s].valid = 1'b0;
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      state[r] = RANK_DISABLED;
      finish_wait[r] = 0;
      rank_bus.state[r] = RANK_DISABLED;
      rank_bus.forced[r] = 1'b0;
    end
    /* verilator unroll_disable */
    for (int k = 0; k < count; k++) begin
      drive_sources();
      req_ready = chance(50);
      @(posedge clk);
      #1;
      cycle++;
      if (issue_bus.req_valid !== 1'b0 || issue_bus.ev_valid !== 1'b0
          || err_bus.urgent_late !== 1'b0) begin
        fail("request port not idle in reset");
      end
    end
    rst_n = 1'b1;
    /* verilator unroll_disable */
    for (int b = 0; b < TOTAL_BANKS; b++) begin
      end_cycle[b] = -1;
    end
    /* verilator unroll_disable */
    for (int r = 0; r < NUM_RANKS; r++) begin
      /* verilator unroll_disable */
      for (int k = 0; k < REFRESH_SETS; k++) begin
        set_end[r][k] = -1;
      end
    end
    /* verilator unroll_disable */
    for (int k = 0; k < SOURCES; k++) begin
      consume_id[k] = -1;
    end
    urgent_count  = 0;
    late_expected = 1'b0;
    // The first cycle after reset shows no request
    #1;
    if (issue_bus.req_valid !== 1'b0) begin
      fail("req_valid high in the first cycle after reset");
    end
    /* verilator unroll_disable */
    for (int k = 0; k < HISTORY; k++) begin
      hist[k].valid = 1'b0;
      hist[k].hs    = 1'b0;
      /* verilator unroll_disable */
      for (int q = 0; q < SOURCES; q++) begin
        hist[k].cand_valid[q] = 1'b0;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed sequences
  // ---------------------------------------------------------------------------
  task automatic idle_sources();
    /* verilator unroll_disable */
    for (int s = 0; s < SOURCES; s++) begin
      cand[s].valid = 1'b0;
    end
  endtask

  task automatic wait_cycles(input int count);
    /* verilator unroll_disable */
    for (int k = 0; k < count; k++) begin
      run_cycle();
    end
  endtask

  // A waiting class-1 RFMsb is replaced by a class-2 VRR on one of its banks
  task automatic directed_replace();
    int rfm_id;
    int vrr_id;
    bit replaced;
    bit vrr_issued;
    ready_mode = 3;
    idle_sources();
    cand[1*NUM_RANKS+0] = make_cand(1 * NUM_RANKS + 0, CLASS_DUE, CMD_RFMSB, set_banks(2'd1));
    rfm_id = cand[1*NUM_RANKS+0].id;
    wait_cycles(6);
    if (!(issue_bus.req_valid && int'(issue_bus.req_row) == rfm_id)) begin
      fail("class-1 RFMsb not presented");
    end
    cand[2*NUM_RANKS+0] = make_cand(2 * NUM_RANKS + 0, CLASS_CEILING, CMD_VRR, BANKS'(1) << 5);
    vrr_id = cand[2*NUM_RANKS+0].id;
    replaced = 1'b0;
    /* verilator unroll_disable */
    for (int k = 0; k < 6; k++) begin
      run_cycle();
      if (issue_bus.req_valid && int'(issue_bus.req_row) == vrr_id && issue_bus.req_urgent) begin
        replaced = 1'b1;
      end
    end
    if (!replaced) begin
      fail("class-2 VRR did not replace the waiting class-1 RFMsb");
    end

    // Both issue once ready returns, the RFMsb after the VRR window
    ready_mode = 0;
    vrr_issued = 1'b0;
    /* verilator unroll_disable */
    for (int k = 0; k < 60; k++) begin
      run_cycle();
    end
    if (!issued[rfm_id] || !issued[vrr_id]) begin
      fail("replaced request or its replacement was never issued");
    end

    // Replacement meeting the handshake: the waiting request goes, the
    // replacement must wait for its window
    /* verilator unroll_disable */
    for (int trial = 0; trial < 20; trial++) begin
      ready_mode = 3;
      idle_sources();
      wait_cycles(4);
      cand[1*NUM_RANKS+1] = make_cand(1 * NUM_RANKS + 1, CLASS_DUE, CMD_RFMSB, set_banks(2'd2));
      rfm_id = cand[1*NUM_RANKS+1].id;
      wait_cycles(5);
      cand[2*NUM_RANKS+1] = make_cand(2 * NUM_RANKS + 1, CLASS_CEILING, CMD_VRR, BANKS'(1) << 6);
      vrr_id = cand[2*NUM_RANKS+1].id;
      wait_cycles(trial % 4);
      ready_mode = 0;
      wait_cycles(60);
      if (!issued[rfm_id] || !issued[vrr_id]) begin
        fail("replacement race lost a request");
      end
    end
  endtask

  // A held request turns urgent, then waits past T_URGENT_MAX exactly once
  task automatic directed_urgent();
    int id;
    int pulses;
    ready_mode = 3;
    idle_sources();
    wait_cycles(4);
    cand[0] = make_cand(0, CLASS_DUE, CMD_REFAB, '1);
    id = cand[0].id;
    wait_cycles(6);
    if (!(issue_bus.req_valid && int'(issue_bus.req_row) == id && !issue_bus.req_urgent)) begin
      fail("class-1 REFab not presented as non-urgent");
    end
    cand[0].klass = CLASS_CEILING;
    wait_cycles(3);
    if (!(issue_bus.req_valid && int'(issue_bus.req_row) == id && issue_bus.req_urgent)) begin
      fail("held request did not turn urgent with its class");
    end
    pulses = 0;
    /* verilator unroll_disable */
    for (int k = 0; k < 3 * T_URGENT_MAX; k++) begin
      run_cycle();
      if (err_bus.urgent_late) pulses++;
    end
    if (pulses != 1) begin
      fail($sformatf("%0d URGENT_LATE pulses for one request, expected 1", pulses));
    end
    ready_mode = 0;
    wait_cycles(10);

    // Settling turns a waiting VRR urgent
    ready_mode = 3;
    idle_sources();
    cand[2*NUM_RANKS+2] = make_cand(2 * NUM_RANKS + 2, CLASS_DUE, CMD_VRR, BANKS'(1) << 3);
    id = cand[2*NUM_RANKS+2].id;
    wait_cycles(6);
    state[2] = RANK_SETTLING;
    rank_bus.state[2] = RANK_SETTLING;
    wait_cycles(3);
    if (!(issue_bus.req_valid && int'(issue_bus.req_row) == id && issue_bus.req_urgent)) begin
      fail("waiting VRR of a settling rank did not turn urgent");
    end
    state[2] = RANK_ACTIVE;
    rank_bus.state[2] = RANK_ACTIVE;
    ready_mode = 0;
    wait_cycles(10);
  endtask

  // Ready held high with many independent candidates: one command per cycle
  task automatic directed_back_to_back();
    int start;
    int window_cycles;
    /* verilator unroll_disable */
    for (int r = 0; r < NUM_RANKS; r++) begin
      cfg_t c;
      c = cfg_bus.active[r];
      c.tvrr    = 10'd2;
      c.trfm_sb = 10'd2;
      c.ref_per_bank = 1'b0;
      cfg_bus.active[r] = c;
    end
    ready_mode   = 0;
    auto_sources = 1'b0;
    idle_sources();
    wait_cycles(20);
    start = handshakes;
    window_cycles = 400;
    /* verilator unroll_disable */
    for (int s = 0; s < SOURCES; s++) begin
      source_issues[s] = 0;
    end
    /* verilator unroll_disable */
    for (int k = 0; k < window_cycles; k++) begin
      // Every RFM and VRR source presents a fresh candidate at once
      /* verilator unroll_disable */
      for (int s = NUM_RANKS; s < SOURCES; s++) begin
        if (!cand[s].valid && consume_id[s] < 0) begin
          if (s < 2 * NUM_RANKS) begin
            cand[s] = make_cand(s, CLASS_DUE, CMD_RFMSB, set_banks(SET_WIDTH'(pick(4))));
          end else begin
            cand[s] = make_cand(s, CLASS_DUE, CMD_VRR, BANKS'(1) << pick(BANKS));
          end
        end
      end
      run_cycle();
    end
    $display("back-to-back: %0d handshakes in %0d cycles", handshakes - start, window_cycles);

    // RFM and VRR sources of one class take turns, so none falls far behind
    /* verilator unroll_disable */
    for (int s = NUM_RANKS; s < SOURCES; s++) begin
      if (source_issues[s] * SOURCES * 2 < window_cycles) begin
        fail($sformatf(
             "source %0d issued %0d times in %0d cycles", s, source_issues[s], window_cycles));
      end
    end
    if ((handshakes - start) * 100 < window_cycles * 90) begin
      fail($sformatf(
           "only %0d handshakes in %0d cycles with ready high", handshakes - start, window_cycles));
    end
  endtask

  // Per-bank mode: a set command of rank 0 waits out another set's window
  // and is presented once the window has ended, within the two-cycle pipeline
  task automatic set_window_pair(input cmd_e first_cmd, input cmd_e second_cmd, input int window);
    cfg_t c;
    int   first_source;
    int   second_source;
    int   first_id;
    int   second_id;
    int   handshake;
    int   window_end;
    int   latest;
    int   presented;

    c = cfg_bus.active[0];
    c.ref_per_bank = 1'b1;
    c.trfc_sb = WINDOW_WIDTH'(window);
    c.trfm_sb = WINDOW_WIDTH'(window + 5);
    cfg_bus.active[0] = c;
    idle_sources();
    wait_cycles(4);

    // First command, set 0
    first_source = source_of(first_cmd, '0);
    cand[first_source] = make_cand(first_source, CLASS_DUE, first_cmd, set_banks(SET_WIDTH'(0)));
    first_id = cand[first_source].id;
    handshake = -1;
    /* verilator unroll_disable */
    for (int k = 0; k < 8 && handshake < 0; k++) begin
      run_cycle();
      if (issued[first_id]) handshake = cycle - 1;
    end
    if (handshake < 0) begin
      fail($sformatf("%s of set 0 not issued with ready high", first_cmd.name()));
      return;
    end

    // Second command, set 1, shown from h + 2 as a refresh source allows
    run_cycle();
    second_source = source_of(second_cmd, '0);
    cand[second_source] = make_cand(second_source, CLASS_DUE, second_cmd, set_banks(SET_WIDTH'(1)));
    second_id = cand[second_source].id;
    window_end = handshake + int'(window_of(0, first_cmd));
    latest = ((window_end > cycle) ? window_end : cycle) + 2;
    presented = -1;
    /* verilator unroll_disable */
    while (presented < 0 && cycle <= latest) begin
      if (issue_bus.req_valid && int'(issue_bus.req_row) == second_id) begin
        presented = cycle;
      end else begin
        run_cycle();
      end
    end
    if (presented < 0) begin
      fail($sformatf(
           "%s of set 1 not presented by cycle %0d, %s window of %0d cycles from cycle %0d",
           second_cmd.name(),
           latest,
           first_cmd.name(),
           window_of(
               0, first_cmd
           ),
           handshake
           ));
    end else if (presented < window_end) begin
      fail($sformatf(
           "%s of set 1 presented in cycle %0d, window ends in cycle %0d",
           second_cmd.name(),
           presented,
           window_end
           ));
    end
    set_window_checks++;
    wait_cycles(window + 12);
    if (!issued[second_id]) begin
      fail($sformatf("%s of set 1 never issued", second_cmd.name()));
    end
  endtask

  task automatic directed_set_window();
    int windows[3] = '{int'(WINDOW_MIN), 63, 400};
    ready_mode   = 0;
    auto_sources = 1'b0;
    /* verilator unroll_disable */
    foreach (windows[w]) begin
      set_window_pair(CMD_REFSB, CMD_REFSB, windows[w]);
      set_window_pair(CMD_REFSB, CMD_RFMSB, windows[w]);
      set_window_pair(CMD_RFMSB, CMD_REFSB, windows[w]);
      set_window_pair(CMD_RFMSB, CMD_RFMSB, windows[w]);
    end
    if (set_window_checks != 4 * $size(windows)) begin
      fail($sformatf(
           "%0d set window pairs checked, expected %0d", set_window_checks, 4 * $size(windows)));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    errors            = 0;
    cycle             = 0;
    next_id           = 1;
    handshakes        = 0;
    replacements      = 0;
    promotions        = 0;
    late_pulses       = 0;
    loads             = 0;
    priority_checks   = 0;
    set_window_checks = 0;
    rfm_loads         = 0;
    rfm_forced_cycles = 0;
    /* verilator unroll_disable */
    for (int s = 0; s < SOURCES; s++) begin
      source_issues[s] = 0;
    end
    if (!$value$plusargs("TEST=%s", test)) begin
      test = "arbiter_random";
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("CYCLES=%d", cycles)) begin
      cycles = DEFAULT_CYCLES;
    end
    if (!$value$plusargs("TRACE_FROM=%d", trace_from)) begin
      trace_from = -1;
    end
    if (!$value$plusargs("TRACE_TO=%d", trace_to)) begin
      trace_to = -2;
    end
    prng_state = 64'hD1B5_4A32_D192_ED03 ^ {32'h0, seed};
    void'(next_random());

    /* verilator unroll_disable */

    for (int i = 0; i < ID_LIMIT; i++) begin
      issued[i]    = 1'b0;
      id_source[i] = -1;
    end
    /* verilator unroll_disable */
    for (int s = 0; s < SOURCES; s++) begin
      cand[s].valid = 1'b0;
      cand[s].klass = CLASS_PULLIN;
      cand[s].cmd   = CMD_REFAB;
      cand[s].banks = '0;
      cand[s].id    = 0;
      consume_id[s] = -1;
    end
    cfg_bus.rank_en = '1;
    cfg_bus.commit_wanted = '0;
    // The load strobe and the shadow TREFI are read by the credit timer only
    cfg_bus.load         = '0;
    cfg_bus.shadow_trefi = CFG_RESET.trefi;
    /* verilator unroll_disable */
    for (int r = 0; r < NUM_RANKS; r++) begin
      cfg_t c;
      c = CFG_RESET;
      c.ref_per_bank = chance(50);
      cfg_bus.active[r] = c;
      randomize_windows(r);
      state[r]          = RANK_ACTIVE;
      finish_wait[r]    = 0;
      rank_bus.state[r] = RANK_ACTIVE;
      rank_bus.owed[r]  = OWED_WIDTH'($signed(pick(33)) - 16);
      /* verilator unroll_disable */
      for (int k = 0; k < REFRESH_SETS; k++) begin
        rank_bus.age[r][k] = '0;
      end
    end
    rank_bus.earn        = '0;
    rank_bus.round_done  = '0;
    rank_bus.forced      = '0;
    rank_bus.window_open = '0;
    auto_sources         = 1'b1;
    present_rate         = 20;
    mutate_rate          = 3;
    kind_mask            = 7;
    allow_forced         = 1'b1;
    state_changes        = 1'b0;
    mode_changes         = 1'b0;
    force_changes        = 1'b0;
    ready_mode           = 1;
    urgent_budget        = 0;
    urgent_seen          = 0;
    req_ready            = 1'b0;
    drive_sources();

    // Reset with candidates present, then check the idle port
    reset_cycles(3);
    for (int r = 0; r < NUM_RANKS; r++) begin
      state[r] = RANK_ACTIVE;
      rank_bus.state[r] = RANK_ACTIVE;
    end

    case (test)
      "arbiter_random", "arbiter_rfm_forced": begin
        state_changes = 1'b1;
        mode_changes  = 1'b1;
        force_changes = (test == "arbiter_rfm_forced");
        while (cycle < cycles && cycle < WATCHDOG) begin
          if (chance(1) && chance(30)) begin
            ready_mode   = pick(5);
            present_rate = 5 + pick(40);
            mutate_rate  = pick(8);
            kind_mask    = 1 + pick(7);
          end
          if (chance(1) && chance(2)) begin
            reset_cycles(1 + pick(3));
          end
          run_cycle();
        end
        if (late_pulses == 0 || replacements == 0 || promotions == 0 || priority_checks == 0) begin
          fail($sformatf(
               "random run missed a case: late %0d replace %0d promote %0d priority %0d",
               late_pulses,
               replacements,
               promotions,
               priority_checks
               ));
        end
        if (force_changes && (rfm_loads == 0 || rfm_forced_cycles == 0)) begin
          fail($sformatf("random run missed a case: RFM loads %0d, forced RFM cycles %0d",
                         rfm_loads, rfm_forced_cycles));
        end
      end
      "arbiter_directed": begin
        auto_sources = 1'b0;
        /* verilator unroll_disable */
        for (int r = 0; r < NUM_RANKS; r++) begin
          cfg_t c;
          c = cfg_bus.active[r];
          c.ref_per_bank = 1'b0;
          c.rfm_all_bank = 1'b0;
          cfg_bus.active[r] = c;
        end
        directed_replace();
        directed_urgent();
        directed_back_to_back();
      end
      "arbiter_set_window": begin
        /* verilator unroll_disable */
        for (int r = 0; r < NUM_RANKS; r++) begin
          cfg_t c;
          c = cfg_bus.active[r];
          c.rfm_all_bank = 1'b0;
          cfg_bus.active[r] = c;
        end
        directed_set_window();
      end
      default: begin
        fail($sformatf("unknown test %s", test));
      end
    endcase

    $display("arbiter: %0d cycles, %0d loads, %0d handshakes, %0d replacements, %0d promotions,",
             cycle, loads, handshakes, replacements, promotions);
    $display("         %0d URGENT_LATE pulses, %0d priority comparisons", late_pulses,
             priority_checks);
    $display("         %0d RFM loads, %0d cycles with an RFM of a forced rank", rfm_loads,
             rfm_forced_cycles);
    if (errors == 0) begin
      $display("TEST %s PASSED", test);
    end else begin
      $display("TEST %s FAILED (%0d errors)", test, errors);
    end
    $finish;
  end

endmodule
