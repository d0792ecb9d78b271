// =============================================================================
// crn_refresh_seq.sv : refresh rounds and refresh candidates per rank
// =============================================================================

module crn_refresh_seq
  import crn_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic              [TOTAL_BANKS-1:0] pending,
          crn_cfg_if.unit                      cfg,
          crn_rank_if.seq                      rank,
          crn_issue_if.sink                    issue,
          crn_cand_if.source                   cand,
          crn_block_if.seq                     block
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int SUM_WIDTH = OWED_WIDTH + 2;
  localparam int COUNT_WIDTH = $clog2(BANK_GROUPS + 1);
  localparam int KEY_WIDTH = AGE_WIDTH + 1;
  localparam int LEFT_WIDTH = SET_WIDTH + 1;

  typedef logic [REFRESH_SETS-1:0][KEY_WIDTH-1:0] keys_t;

  if (REFRESH_SETS != 4) begin : g_sets_check
    $error("crn_refresh_seq: set choice is built for four sets");
  end

  // ---------------------------------------------------------------------------
  // Set choice
  // ---------------------------------------------------------------------------
  // Smallest key wins, and a tie goes to the first set at or after the
  // pointer. Each key takes the set's distance from the pointer as its low
  // bits, so the keys need no rotation on the late pointer and no two are
  // equal. A two-level tree reduces them.
  function automatic logic [SET_WIDTH-1:0] pick_set(input keys_t key,
                                                    input logic [SET_WIDTH-1:0] first);
    logic [REFRESH_SETS-1:0][KEY_WIDTH+SET_WIDTH-1:0] order;
    logic [SET_WIDTH-1:0] left;
    logic [SET_WIDTH-1:0] right;
    for (int s = 0; s < REFRESH_SETS; s++) begin
      order[s] = {key[s], SET_WIDTH'(s) - first};
    end
    left  = (order[1] < order[0]) ? SET_WIDTH'(1) : SET_WIDTH'(0);
    right = (order[3] < order[2]) ? SET_WIDTH'(3) : SET_WIDTH'(2);
    return (order[right] < order[left]) ? right : left;
  endfunction

  function automatic logic [COUNT_WIDTH-1:0] count_pending(input logic [BANKS-1:0] banks,
                                                           input int set);
    logic [COUNT_WIDTH-1:0] count;
    count = '0;
    for (int g = 0; g < BANK_GROUPS; g++) begin
      count = count + COUNT_WIDTH'(banks[g*BANKS_PER_GROUP+set]);
    end
    return count;
  endfunction

  function automatic logic [SET_WIDTH-1:0] lowest_set(input logic [BANKS-1:0] banks);
    logic [SET_WIDTH-1:0] set;
    set = '0;
    for (int s = REFRESH_SETS - 1; s >= 0; s--) begin
      if (banks[s]) begin
        set = SET_WIDTH'(s);
      end
    end
    return set;
  endfunction

  // ---------------------------------------------------------------------------
  // Per rank
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    localparam logic [RANK_WIDTH-1:0] THIS_RANK = RANK_WIDTH'(r);

    rank_state_e                    state;
    logic                           per_bank;
    logic        [ FORCE_WIDTH-1:0] force_cfg;
    logic        [ROUNDS_WIDTH-1:0] postpone_cfg;
    logic        [ROUNDS_WIDTH-1:0] pullin_cfg;
    logic        [       BANKS-1:0] rank_pending;

    assign state        = rank.state[r];
    assign per_bank     = cfg.active[r].ref_per_bank;
    assign force_cfg    = cfg.active[r].force_level;
    assign postpone_cfg = cfg.active[r].postpone_max;
    assign pullin_cfg   = cfg.active[r].pullin_max;
    assign rank_pending = pending[r*BANKS+:BANKS];

    // Registered state
    logic   [REFRESH_SETS-1:0] round_q;
    logic   [   SET_WIDTH-1:0] first_q;
    logic                      lock_q;
    logic                      settle_valid_q;
    logic   [   SET_WIDTH-1:0] pref_set_q;
    logic   [   SET_WIDTH-1:0] forced_set_q;
    logic   [REFRESH_SETS-1:0] free_q;
    logic                      pending_q;
    logic   [  LEFT_WIDTH-1:0] left_q;
    logic                      start_q;

    // Classes of this cycle, from the deadline block below
    logic                      forced;
    logic                      aged;
    logic                      ab_valid;
    logic                      pb_valid;
    class_e                    ab_class;
    class_e                    pb_class;

    // -------------------------------------------------------------------------
    // Presented candidate
    // -------------------------------------------------------------------------
    // The variants are selected by the rank state and mode of this cycle,
    // because the timer's next state is not visible here. The start
    // refresh after OPENING is a REFab in either mode, since the DRAM may
    // hold a partial round that the engine no longer knows.
    logic                      active;
    logic                      settling;
    logic                      running;
    logic                      out_valid;
    class_e                    out_class;
    logic                      out_all_bank;
    logic                      out_forced;
    logic   [   SET_WIDTH-1:0] out_set;
    logic   [       BANKS-1:0] out_banks;

    always_comb begin
      active   = (state == RANK_ACTIVE);
      settling = (state == RANK_SETTLING);
      running  = active || settling;

      if (active) begin
        out_valid = per_bank ? pb_valid : ab_valid;
        out_class = per_bank ? pb_class : ab_class;
      end else begin
        out_valid = settling && settle_valid_q;
        out_class = CLASS_FORCED;
      end

      out_all_bank = !per_bank || start_q;
      out_forced   = (active && forced) || (settling && settle_valid_q);
      out_set      = ((out_class == CLASS_FORCED) || aged) ? forced_set_q : pref_set_q;
      out_banks    = out_all_bank ? '1 : set_banks(out_set);
    end

    // -------------------------------------------------------------------------
    // Issue event of this rank
    // -------------------------------------------------------------------------
    logic                    ev_mine;
    logic                    ev_refab;
    logic                    ev_refsb;
    logic [   SET_WIDTH-1:0] ev_set;
    logic [             2:0] ev_slots;
    logic [REFRESH_SETS-1:0] ev_covers;
    logic                    lock_release;
    logic                    drain_release;

    always_comb begin
      ev_mine   = issue.ev_valid && (issue.ev_rank == THIS_RANK);
      ev_refab  = ev_mine && (issue.ev_cmd == CMD_REFAB);
      ev_refsb  = ev_mine && (issue.ev_cmd == CMD_REFSB);
      ev_set    = lowest_set(issue.ev_banks);
      ev_slots  = ev_mine ? refresh_slots(issue.ev_cmd) : 3'd0;
      ev_covers = ev_refab ? '1 : (ev_refsb ? REFRESH_SETS'(1) << ev_set : '0);

      lock_release  = ev_refab || (ev_refsb && (ev_set == forced_set_q));
      drain_release = (ev_refab || ev_refsb) && ((issue.ev_banks & out_banks) == out_banks);
    end

    // -------------------------------------------------------------------------
    // Round and pointer
    // -------------------------------------------------------------------------
    logic                    idle;
    logic [REFRESH_SETS-1:0] round_hit;
    logic [REFRESH_SETS-1:0] round_next;
    logic [   SET_WIDTH-1:0] first_next;
    logic                    lock_next;
    logic                    start_next;
    logic [  LEFT_WIDTH-1:0] sets_left;

    always_comb begin
      idle       = (state == RANK_DISABLED) || (state == RANK_OPENING);
      round_hit  = round_q | (ev_refsb ? REFRESH_SETS'(1) << ev_set : '0);
      round_next = (idle || ev_refab || (&round_hit)) ? '0 : round_hit;
      first_next = ev_refsb ? ev_set + SET_WIDTH'(1) : first_q;
      lock_next  = (lock_q || (out_forced && !out_all_bank)) && !lock_release && running;
      start_next = (state == RANK_OPENING) || (start_q && !ev_refab && running);

      sets_left  = '0;
      for (int s = 0; s < REFRESH_SETS; s++) begin
        sets_left = sets_left + LEFT_WIDTH'(!round_next[s]);
      end
    end

    // -------------------------------------------------------------------------
    // Set keys
    // -------------------------------------------------------------------------
    // Ages in the key leave out this cycle's earn bit: it is added to every
    // set alike, and a set covered by the event restarts at it, so the order
    // is the same and the earn path stays out of the compare tree.
    keys_t                    pref_keys;
    keys_t                    age_keys;
    logic  [REFRESH_SETS-1:0] free_set;
    logic  [   SET_WIDTH-1:0] pref_set_next;
    logic  [   SET_WIDTH-1:0] forced_set_next;

    always_comb begin
      for (int s = 0; s < REFRESH_SETS; s++) begin
        pref_keys[s] = KEY_WIDTH'({round_next[s], count_pending(rank_pending, s)});
        free_set[s]  = !round_next[s] && (count_pending(rank_pending, s) == '0);
        if (ev_covers[s] || idle) begin
          age_keys[s] = {round_next[s], {AGE_WIDTH{1'b1}}};
        end else begin
          age_keys[s] = {round_next[s], ~rank.age[r][s]};
        end
      end

      pref_set_next   = pick_set(pref_keys, first_next);
      forced_set_next = lock_next ? forced_set_q : pick_set(age_keys, first_next);
    end

    // -------------------------------------------------------------------------
    // Deadline classes
    // -------------------------------------------------------------------------
    // Classes are formed in the cycle that shows them, from the timer's balance
    // and ages and the active set of that cycle, so a commit governs them from
    // the cycle after its load. Only the pending and round terms are
    // registered. Below the due level a per-bank due REFsb waits for an open
    // set with nothing pending, as a pull-in does, unless a set is old enough
    // to take first.
    logic signed [SUM_WIDTH-1:0] owed_now;
    logic signed [SUM_WIDTH-1:0] force_level;
    logic signed [SUM_WIDTH-1:0] due_level;
    logic signed [SUM_WIDTH-1:0] pullin_floor;
    logic signed [SUM_WIDTH-1:0] left_term;
    logic        [  AGE_WIDTH:0] age_force;
    logic        [  AGE_WIDTH:0] age_due;
    logic        [  AGE_WIDTH:0] age_late;
    logic                        age_forced;
    logic                        age_old;
    logic                        age_overdue;
    logic                        ab_room;
    logic                        pb_room;
    logic                        room;
    logic                        ab_due;
    logic                        pb_due;
    logic                        ab_pull;
    logic                        pb_pull;
    logic                        settle;

    always_comb begin
      owed_now     = SUM_WIDTH'(rank.owed[r]);
      force_level  = SUM_WIDTH'(force_cfg);
      pullin_floor = -(SUM_WIDTH'(pullin_cfg) * SUM_WIDTH'(SLOTS_PER_ROUND));
      left_term    = SUM_WIDTH'(left_q);
      age_force    = (AGE_WIDTH + 1)'(force_cfg) + (AGE_WIDTH + 1)'(SLOTS_PER_ROUND);
      age_due      = (AGE_WIDTH + 1)'(force_cfg);
      age_late     = (AGE_WIDTH + 1)'({postpone_cfg, 2'b00});

      due_level    = force_level - SUM_WIDTH'(SLOTS_PER_ROUND);
      if (due_level < SUM_WIDTH'(1)) begin
        due_level = SUM_WIDTH'(1);
      end

      age_forced  = 1'b0;
      age_old     = 1'b0;
      age_overdue = 1'b0;
      for (int s = 0; s < REFRESH_SETS; s++) begin
        if ({1'b0, rank.age[r][s]} >= age_force) begin
          age_forced = 1'b1;
        end
        if ({1'b0, rank.age[r][s]} >= age_due) begin
          age_old = 1'b1;
        end
        if ({1'b0, rank.age[r][s]} >= age_late) begin
          age_overdue = 1'b1;
        end
      end

      // Room left above the pull-in floor for the rest of the round
      ab_room = (owed_now - SUM_WIDTH'(SLOTS_PER_ROUND)) >= pullin_floor;
      pb_room = (owed_now - left_term) >= pullin_floor;
      room    = per_bank ? pb_room : ab_room;

      // Below the floor an old set waits for the gap limit's last round
      forced  = (owed_now >= force_level) || (age_forced && room) || age_overdue || start_q;

      aged    = age_old && pb_room;
      ab_due  = (owed_now >= SUM_WIDTH'(SLOTS_PER_ROUND));
      pb_due  = (owed_now >= due_level) || aged || ((owed_now >= SUM_WIDTH'(1)) && (|free_q));
      ab_pull = !pending_q && ab_room;
      pb_pull = (|free_q) && pb_room;

      ab_valid = forced || ab_due || ab_pull;
      pb_valid = forced || pb_due || pb_pull;
      if (forced) begin
        ab_class = CLASS_FORCED;
        pb_class = CLASS_FORCED;
      end else begin
        ab_class = ab_due ? CLASS_DUE : CLASS_PULLIN;
        pb_class = pb_due ? CLASS_DUE : CLASS_PULLIN;
      end
    end

    // Work left for settling in the next cycle. The timer's earn bit arrives
    // late, so it only selects between the two compares.
    logic signed [SUM_WIDTH-1:0] owed_kept;
    logic                        owed_left;

    always_comb begin
      owed_kept = SUM_WIDTH'(rank.owed[r]) - SUM_WIDTH'(ev_slots);
      owed_left = rank.earn[r] ? (owed_kept >= SUM_WIDTH'(0)) : (owed_kept > SUM_WIDTH'(0));
      settle    = owed_left || (round_next != '0) || start_next;
    end

    // -------------------------------------------------------------------------
    // Registers
    // -------------------------------------------------------------------------
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        round_q        <= '0;
        first_q        <= '0;
        lock_q         <= 1'b0;
        settle_valid_q <= 1'b0;
        pref_set_q     <= '0;
        forced_set_q   <= '0;
        free_q         <= '0;
        pending_q      <= 1'b0;
        left_q         <= LEFT_WIDTH'(REFRESH_SETS);
        start_q        <= 1'b0;
      end else begin
        round_q        <= round_next;
        first_q        <= first_next;
        lock_q         <= lock_next;
        settle_valid_q <= settle;
        pref_set_q     <= pref_set_next;
        forced_set_q   <= forced_set_next;
        free_q         <= free_set;
        pending_q      <= |rank_pending;
        left_q         <= sets_left;
        start_q        <= start_next;
      end
    end

    // -------------------------------------------------------------------------
    // Outputs
    // -------------------------------------------------------------------------
    assign cand.valid[r]       = out_valid;
    assign cand.klass[r]       = out_class;
    assign cand.cmd[r]         = out_all_bank ? CMD_REFAB : CMD_REFSB;
    assign cand.banks[r]       = out_banks;
    assign cand.row[r]         = '0;
    assign rank.round_done[r]  = round_q;
    assign rank.forced[r]      = out_forced;
    assign block.drain_next[r] = (active && out_forced && !drain_release) ? out_banks : '0;
  end

endmodule
