// =============================================================================
// crn_refresh_seq_props_sva.sv : proven sequencer properties as concurrent SVA
// =============================================================================

module crn_refresh_seq_props_sva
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
    input logic        [  NUM_RANKS-1:0]                   cand_valid,
    input class_e                                          cand_klass[NUM_RANKS],
    input cmd_e                                            cand_cmd  [NUM_RANKS],
    input logic        [  NUM_RANKS-1:0][       BANKS-1:0] cand_banks,
    input logic                                            ev_valid,
    input cmd_e                                            ev_cmd,
    input logic        [ RANK_WIDTH-1:0]                   ev_rank,
    input logic        [      BANKS-1:0]                   ev_banks
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic logic [SET_WIDTH-1:0] first_set(input logic [BANKS-1:0] banks);
    logic [SET_WIDTH-1:0] set;
    set = '0;
    for (int s = REFRESH_SETS - 1; s >= 0; s--) begin
      if (banks[s]) begin
        set = SET_WIDTH'(s);
      end
    end
    return set;
  endfunction

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    localparam logic [RANK_WIDTH-1:0] THIS_RANK = RANK_WIDTH'(r);

    logic                                   per_bank;
    logic                                   idle;
    logic                                   runs;
    logic                                   ref_event;
    logic                                   refab_event;
    logic [   SET_WIDTH-1:0]                ev_set;
    logic                                   forced;
    logic [   SET_WIDTH-1:0]                cand_set;
    logic [REFRESH_SETS-1:0]                done_q;
    logic [REFRESH_SETS-1:0]                done_hit;
    logic                                   lock_q;
    logic [   SET_WIDTH-1:0]                lock_set_q;
    logic [   SET_WIDTH-1:0]                lock_set;
    logic                                   oldest;
    logic [REFRESH_SETS-1:0][AGE_WIDTH-1:0] age_seen_q;
    logic                                   started_q;
    logic                                   start_q;
    logic                                   all_bank_shape;
    logic                                   set_shape;
    int                                     due_level;
    int                                     rest_floor;
    logic [       BANKS-1:0]                pending_q;
    logic                                   running_q;
    logic                                   aged;
    logic                                   overdue;

    always_comb begin
      per_bank       = active[r].ref_per_bank;
      idle           = (state[r] == RANK_DISABLED) || (state[r] == RANK_OPENING);
      runs           = (state[r] == RANK_ACTIVE) || (state[r] == RANK_SETTLING);
      ref_event      = ev_valid && (ev_rank == THIS_RANK) && is_refresh(ev_cmd);
      refab_event    = ref_event && (ev_cmd == CMD_REFAB);
      ev_set         = first_set(ev_banks);
      forced         = cand_valid[r] && (cand_klass[r] == CLASS_FORCED);
      cand_set       = first_set(cand_banks[r]);
      done_hit       = done_q | ((ref_event && !refab_event) ? (REFRESH_SETS'(1) << ev_set) : '0);
      lock_set       = lock_q ? lock_set_q : cand_set;
      all_bank_shape = (cand_cmd[r] == CMD_REFAB) && (cand_banks[r] == '1);
      set_shape      = (cand_cmd[r] == CMD_REFSB) && (cand_banks[r] == set_banks(cand_set));
      due_level      = int'(active[r].force_level) - SLOTS_PER_ROUND;
      if (due_level < 1) begin
        due_level = 1;
      end
      rest_floor = $countones(~done_q) - SLOTS_PER_ROUND * int'(active[r].pullin_max);
      aged = 1'b0;
      for (int s = 0; s < REFRESH_SETS; s++) begin
        if (int'(age[r][s]) >= int'(active[r].force_level)) begin
          aged = 1'b1;
        end
      end
      aged   = aged && (int'(owed[r]) >= rest_floor);
      overdue = 1'b0;
      for (int s = 0; s < REFRESH_SETS; s++) begin
        overdue = overdue || (int'(age[r][s]) >= SLOTS_PER_ROUND * int'(active[r].postpone_max));
      end

      oldest = 1'b1;
      for (int s = 0; s < REFRESH_SETS; s++) begin
        if (!done_q[s] && (age_seen_q[s] > age_seen_q[cand_set])) begin
          oldest = 1'b0;
        end
      end
    end

    // Round and lock models
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        started_q <= 1'b0;
        done_q    <= '0;
        lock_q    <= 1'b0;
        start_q   <= 1'b0;
        running_q <= 1'b0;
      end else begin
        started_q <= 1'b1;
        done_q <= (idle || refab_event || (&done_hit)) ? '0 : done_hit;
        lock_q    <= (lock_q || (forced && per_bank && !start_q)) && runs
                  && !(refab_event || (ref_event && (ev_set == lock_set)));
        start_q <= (state[r] == RANK_OPENING) || (start_q && !refab_event && runs);
        running_q <= runs;
      end
      pending_q  <= pending[r*BANKS+:BANKS];
      lock_set_q <= lock_set;
      for (int s = 0; s < REFRESH_SETS; s++) begin
        age_seen_q[s] <= ((ref_event && (refab_event || (ev_set == SET_WIDTH'(s)))) || idle) ?
            '0 : age[r][s];
      end
    end

    // The round is the set of sets refreshed since the last boundary
    p_round_exact :
    assert property (started_q |-> round_done[r] == done_q);

    // Candidates have the shape of the rank's refresh mode, except the
    // forced REFab owed since a conservative start
    p_cand_shape :
    assert property (cand_valid[r] |-> ((per_bank && !start_q) ? set_shape : all_bank_shape));

    p_start_forced :
    assert property (started_q && start_q && cand_valid[r] |-> forced);

    // No REFsb is counted while the start refresh is owed
    p_start_first :
    assert property (started_q && ref_event && !refab_event |-> !start_q);

    // Below the due level a due REFsb goes only to a set with nothing
    // pending, unless a set has reached the age due level
    p_due_free :
    assert property (started_q && cand_valid[r] && (cand_klass[r] == CLASS_DUE) && per_bank
                     && (state[r] == RANK_ACTIVE) && running_q && (int'(owed[r]) < due_level)
                     && !aged |-> (pending_q & cand_banks[r]) == '0);

    // A due REFsb with a set at the age due level takes the oldest open set
    p_due_oldest :
    assert property (started_q && cand_valid[r] && (cand_klass[r] == CLASS_DUE) && per_bank
                     && (state[r] == RANK_ACTIVE) && running_q && aged && !lock_q |-> oldest);

    // A candidate shown outside the cycle of a refresh event is a set not yet
    // refreshed in this round
    p_cand_open :
    assert property (cand_valid[r] && per_bank && !start_q && !ref_event
                     |-> !round_done[r][cand_set]);

    // No set is refreshed twice in a round
    p_no_repeat :
    assert property (ref_event && !refab_event && per_bank |-> !round_done[r][ev_set]);

    // A forced set is kept until it is refreshed, and a newly forced set is
    // the oldest not yet done
    p_forced_kept :
    assert property (started_q && forced && per_bank && lock_q |-> cand_set == lock_set_q);

    p_forced_oldest :
    assert property (started_q && forced && per_bank && !start_q && !lock_q |-> oldest);

    // Where the rest of the round would pass the pull-in floor, only a set at
    // 4 * POSTPONE_MAX forces the rank
    p_forced_floor :
    assert property (started_q && forced && per_bank && !start_q && (state[r] == RANK_ACTIVE)
                     && (int'(owed[r]) < int'(active[r].force_level))
                     && (int'(owed[r]) < rest_floor) |-> overdue);
  end

endmodule

bind crn_refresh_seq crn_refresh_seq_props_sva u_crn_refresh_seq_props_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .active    (cfg.active),
    .state     (rank.state),
    .owed      (rank.owed),
    .earn      (rank.earn),
    .age       (rank.age),
    .pending   (pending),
    .round_done(rank.round_done),
    .cand_valid(cand.valid),
    .cand_klass(cand.klass),
    .cand_cmd  (cand.cmd),
    .cand_banks(cand.banks),
    .ev_valid  (issue.ev_valid),
    .ev_cmd    (issue.ev_cmd),
    .ev_rank   (issue.ev_rank),
    .ev_banks  (issue.ev_banks)
);
