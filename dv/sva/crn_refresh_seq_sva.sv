// =============================================================================
// crn_refresh_seq_sva.sv : refresh sequencer assertions
// =============================================================================

module crn_refresh_seq_sva
  import crn_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input cfg_t                                            active    [NUM_RANKS],
    input rank_state_e                                     state     [NUM_RANKS],
    input logic signed [ OWED_WIDTH-1:0]                   owed      [NUM_RANKS],
    input logic        [  NUM_RANKS-1:0]                   earn,
    input logic        [  AGE_WIDTH-1:0]                   age       [NUM_RANKS][REFRESH_SETS],
    input logic        [TOTAL_BANKS-1:0]                   pending,
    input logic        [  NUM_RANKS-1:0][REFRESH_SETS-1:0] round_done,
    input logic        [  NUM_RANKS-1:0]                   forced,
    input logic        [  NUM_RANKS-1:0]                   cand_valid,
    input class_e                                          cand_klass[NUM_RANKS],
    input cmd_e                                            cand_cmd  [NUM_RANKS],
    input logic        [  NUM_RANKS-1:0][       BANKS-1:0] cand_banks,
    input logic        [  NUM_RANKS-1:0][       BANKS-1:0] drain_next,
    input logic                                            ev_valid,
    input cmd_e                                            ev_cmd,
    input logic        [ RANK_WIDTH-1:0]                   ev_rank,
    input logic        [      BANKS-1:0]                   ev_banks
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic int lowest_set(input logic [BANKS-1:0] banks);
    for (int s = 0; s < REFRESH_SETS; s++) begin
      if (banks[s]) begin
        return s;
      end
    end
    return 0;
  endfunction

  function automatic logic is_set_mask(input logic [BANKS-1:0] banks);
    for (int s = 0; s < REFRESH_SETS; s++) begin
      if (banks == set_banks(SET_WIDTH'(s))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    logic             ev_mine;
    logic             presented_forced;
    int               sets_left;
    int               owed_value;
    int               pullin_floor;
    int               round_slots;
    logic             room;
    logic             age_forced;
    logic             age_overdue;
    logic             forced_due;

    logic             ev_refab;
    logic             start_q;
    logic             running_q;
    logic             aged;
    logic [BANKS-1:0] pending_q;
    int               due_level;

    always_comb begin
      ev_mine          = ev_valid && (ev_rank == RANK_WIDTH'(r));
      presented_forced = cand_valid[r] && (cand_klass[r] == CLASS_FORCED);
      sets_left        = REFRESH_SETS - $countones(round_done[r]);
      owed_value       = int'(owed[r]);
      pullin_floor     = -SLOTS_PER_ROUND * int'(active[r].pullin_max);
      round_slots      = active[r].ref_per_bank ? sets_left : SLOTS_PER_ROUND;
      room             = (owed_value - round_slots >= pullin_floor);
      age_forced       = 1'b0;
      age_overdue      = 1'b0;
      for (int s = 0; s < REFRESH_SETS; s++) begin
        age_forced  = age_forced
                   || (int'(age[r][s]) >= int'(active[r].force_level) + SLOTS_PER_ROUND);
        age_overdue = age_overdue
                   || (int'(age[r][s]) >= SLOTS_PER_ROUND * int'(active[r].postpone_max));
      end
      forced_due = (owed_value >= int'(active[r].force_level)) || (age_forced && room)
                || age_overdue;
      ev_refab  = ev_mine && (ev_cmd == CMD_REFAB);
      due_level = int'(active[r].force_level) - SLOTS_PER_ROUND;
      if (due_level < 1) begin
        due_level = 1;
      end
      aged = 1'b0;
      for (int s = 0; s < REFRESH_SETS; s++) begin
        if (int'(age[r][s]) >= int'(active[r].force_level)) begin
          aged = 1'b1;
        end
      end
      aged = aged && (owed_value - sets_left >= pullin_floor);
    end

    // Start refresh owed from OPENING until a REFab of the rank is counted
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        start_q   <= 1'b0;
        running_q <= 1'b0;
      end else begin
        start_q <= (state[r] == RANK_OPENING)
                || (start_q && !ev_refab
                    && ((state[r] == RANK_ACTIVE) || (state[r] == RANK_SETTLING)));
        running_q <= (state[r] == RANK_ACTIVE) || (state[r] == RANK_SETTLING);
      end
      pending_q <= pending[r*BANKS+:BANKS];
    end

    // -------------------------------------------------------------------------
    // Start refresh after a conservative start
    // -------------------------------------------------------------------------
    a_start_refab :
    assert property (start_q && cand_valid[r]
                     |-> (cand_cmd[r] == CMD_REFAB) && (cand_banks[r] == '1)
                         && (cand_klass[r] == CLASS_FORCED))
    else $error("rank %0d: start refresh presented as %s", r, cand_cmd[r].name());

    a_start_no_refsb :
    assert property (ev_mine && (ev_cmd == CMD_REFSB) |-> !start_q)
    else $error("rank %0d: REFsb counted before the start REFab", r);

    a_start_drain :
    assert property (start_q && cand_valid[r] && (state[r] == RANK_ACTIVE) && !ev_refab
                     |-> drain_next[r] == '1);

    // -------------------------------------------------------------------------
    // Per-bank postponement below the due level
    // -------------------------------------------------------------------------
    // Unless a set has reached the age due level, in which case the oldest
    // open set is taken
    a_due_free :
    assert property (cand_valid[r] && (cand_klass[r] == CLASS_DUE) && active[r].ref_per_bank
                     && (state[r] == RANK_ACTIVE) && running_q && (owed_value < due_level)
                     && !aged |-> (pending_q & cand_banks[r]) == '0)
    else $error("rank %0d: due REFsb below the due level to a set with pending banks", r);

    // -------------------------------------------------------------------------
    // Exactly once per round
    // -------------------------------------------------------------------------
    a_refsb_once :
    assert property (ev_mine && (ev_cmd == CMD_REFSB) |-> !round_done[r][lowest_set(ev_banks)])
    else
      $error(
          "rank %0d: REFsb to set %0d already done (round %b)",
          r,
          lowest_set(
              ev_banks
          ),
          round_done[r]
      );

    a_cand_once :
    assert property (cand_valid[r] && (cand_cmd[r] == CMD_REFSB) |-> !round_done[r][lowest_set(
        cand_banks[r]
    )]);

    a_round_not_full :
    assert property (round_done[r] != '1);

    a_round_idle :
    assert property ((state[r] == RANK_DISABLED) || (state[r] == RANK_OPENING)
                     |=> round_done[r] == '0);

    // -------------------------------------------------------------------------
    // Candidate shape and state
    // -------------------------------------------------------------------------
    a_cand_state :
    assert property (cand_valid[r] |-> (state[r] == RANK_ACTIVE) || (state[r] == RANK_SETTLING));

    a_cand_settling :
    assert property (cand_valid[r] && (state[r] == RANK_SETTLING)
                     |-> cand_klass[r] == CLASS_FORCED);

    a_cand_shape :
    assert property (cand_valid[r]
                     |-> (active[r].ref_per_bank && !start_q)
                         ? (cand_cmd[r] == CMD_REFSB) && is_set_mask(
        cand_banks[r]
    ) : (cand_cmd[r] == CMD_REFAB) && (cand_banks[r] == '1));

    a_forced_status :
    assert property (forced[r] == presented_forced);

    a_pullin_bound :
    assert property (cand_valid[r] && (cand_klass[r] == CLASS_PULLIN)
                     |-> active[r].ref_per_bank ? (owed_value - sets_left >= pullin_floor)
                                                : (owed_value - SLOTS_PER_ROUND >= pullin_floor))
    else $error("rank %0d: pull-in at owed %0d breaks the pull-in limit", r, owed_value);

    a_forced_class :
    assert property ((state[r] == RANK_ACTIVE) |-> presented_forced == (forced_due || start_q))
    else $error("rank %0d: forced %0b, expected %0b", r, presented_forced, forced_due);

    // Past the pull-in floor only the gap limit's last round forces the rank
    a_forced_floor :
    assert property ((state[r] == RANK_ACTIVE) && presented_forced && !start_q
                     && (owed_value < int'(active[r].force_level)) && !room |-> age_overdue)
    else $error("rank %0d: forced at owed %0d with no room and no overdue set", r, owed_value);

    // A commit that clears REF_PER_BANK makes the forced refresh a REFab
    a_forced_locked :
    assert property (presented_forced && active[r].ref_per_bank && !ev_mine
                     |=> !(cand_valid[r] && (cand_klass[r] == CLASS_FORCED))
                         || !active[r].ref_per_bank || (cand_banks[r] == $past(
        cand_banks[r]
    )));

    // -------------------------------------------------------------------------
    // Drain only for a forced rank
    // -------------------------------------------------------------------------
    a_drain_forced :
    assert property ((drain_next[r] != '0) |-> forced[r] && (state[r] == RANK_ACTIVE));

    a_drain_banks :
    assert property ((drain_next[r] != '0) |-> drain_next[r] == cand_banks[r]);
  end

endmodule

bind crn_refresh_seq crn_refresh_seq_sva u_refresh_seq_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .active    (cfg.active),
    .state     (rank.state),
    .owed      (rank.owed),
    .earn      (rank.earn),
    .age       (rank.age),
    .pending   (pending),
    .round_done(rank.round_done),
    .forced    (rank.forced),
    .cand_valid(cand.valid),
    .cand_klass(cand.klass),
    .cand_cmd  (cand.cmd),
    .cand_banks(cand.banks),
    .drain_next(block.drain_next),
    .ev_valid  (issue.ev_valid),
    .ev_cmd    (issue.ev_cmd),
    .ev_rank   (issue.ev_rank),
    .ev_banks  (issue.ev_banks)
);
