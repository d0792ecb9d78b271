// =============================================================================
// crn_refresh_seq_formal.sv : proof harness of the refresh sequencer
// =============================================================================

module crn_refresh_seq_formal
  import crn_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic        [             2:0]                rank_state,
    input logic signed [  OWED_WIDTH-1:0]                owed,
    input logic                                          earn,
    input logic        [REFRESH_SETS-1:0][AGE_WIDTH-1:0] age,
    input logic        [ FORCE_WIDTH-1:0]                force_level,
    input logic        [ROUNDS_WIDTH-1:0]                postpone_max,
    input logic        [ROUNDS_WIDTH-1:0]                pullin_max,
    input logic        [       BANKS-1:0]                pending,
    input logic                                          take,
    input logic                                          req_ready,
    input logic                                          other_event,
    input logic        [             2:0]                other_cmd,
    input logic        [       BANKS-1:0]                other_banks
);

  // ---------------------------------------------------------------------------
  // Unit under proof, rank 0 in per-bank mode
  // ---------------------------------------------------------------------------
  // Ranks 1 to 3 stay DISABLED. Every rank has its own copy of the
  // sequencer logic, so one rank stands for all.
  crn_cfg_if cfg_bus ();
  crn_rank_if rank_bus ();
  crn_issue_if issue_bus ();
  crn_cand_if cand_bus ();
  crn_block_if block_bus ();

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      cfg_bus.active[r] = CFG_RESET;
      rank_bus.state[r] = RANK_DISABLED;
      rank_bus.owed[r]  = '0;
      for (int s = 0; s < REFRESH_SETS; s++) begin
        rank_bus.age[r][s] = '0;
      end
    end
    cfg_bus.active[0].ref_per_bank = 1'b1;
    cfg_bus.active[0].force_level  = force_level;
    cfg_bus.active[0].postpone_max = postpone_max;
    cfg_bus.active[0].pullin_max   = pullin_max;
    rank_bus.state[0]              = rank_state_e'(rank_state);
    rank_bus.owed[0]               = owed;
    for (int s = 0; s < REFRESH_SETS; s++) begin
      rank_bus.age[0][s] = age[s];
    end
  end

  assign cfg_bus.rank_en      = 4'b0001;
  assign cfg_bus.load         = '0;
  assign cfg_bus.shadow_trefi = '0;
  assign rank_bus.earn        = {{(NUM_RANKS - 1) {1'b0}}, earn};
  assign rank_bus.window_open = '0;
  assign cand_bus.held        = '0;
  assign block_bus.window     = '0;
  assign block_bus.blocked    = '0;

  crn_refresh_seq u_seq (
      .clk    (clk),
      .rst_n  (rst_n),
      .pending({{(TOTAL_BANKS - BANKS) {1'b0}}, pending}),
      .cfg    (cfg_bus.unit),
      .rank   (rank_bus.seq),
      .issue  (issue_bus.sink),
      .cand   (cand_bus.source),
      .block  (block_bus.seq)
  );

  // ---------------------------------------------------------------------------
  // Candidate of rank 0
  // ---------------------------------------------------------------------------
  logic                 cand_valid;
  logic                 cand_forced;
  logic                 cand_all_bank;
  logic [SET_WIDTH-1:0] cand_set;
  logic                 cand_shape;
  logic                 start_shape;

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

  assign cand_valid = cand_bus.valid[0];
  assign cand_forced = cand_valid && (cand_bus.klass[0] == CLASS_FORCED);
  assign cand_set = first_set(cand_bus.banks[0]);
  assign cand_all_bank = (cand_bus.cmd[0] == CMD_REFAB);
  assign cand_shape = (cand_bus.cmd[0] == CMD_REFSB) && (cand_bus.banks[0] == set_banks(cand_set));
  assign start_shape = cand_all_bank && (cand_bus.banks[0] == '1) && cand_forced;

  // ---------------------------------------------------------------------------
  // Arbiter and scheduler model
  // ---------------------------------------------------------------------------
  // One refresh of the rank is outstanding at a time: a candidate is taken
  // only when none is outstanding, or as a forced replacement of a waiting
  // request that is not forced, and never in the cycle of a refresh event of
  // the rank (section 3.3 of the specification). A taken request is
  // handshaken in a later cycle and its issue event follows one cycle after
  // that. RFM and VRR events of the rank may come in any cycle without a
  // refresh event.
  logic                 out_valid_q;
  logic                 out_forced_q;
  logic                 out_all_bank_q;
  logic [SET_WIDTH-1:0] out_set_q;
  logic [    BANKS-1:0] out_banks;
  logic                 handshake;
  logic                 ev_valid_q;
  cmd_e                 ev_cmd_q;
  logic [    BANKS-1:0] ev_banks_q;
  logic                 ref_event;
  logic                 taken;
  logic                 init_q = 1'b1;

  assign handshake = out_valid_q && req_ready;
  assign ref_event = ev_valid_q && is_refresh(ev_cmd_q);
  assign taken     = take && cand_valid && !ref_event && !handshake
                  && (!out_valid_q || (cand_forced && !out_forced_q));

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      ev_valid_q  <= 1'b0;
    end else begin
      if (taken) begin
        out_valid_q <= 1'b1;
      end else if (handshake) begin
        out_valid_q <= 1'b0;
      end
      ev_valid_q <= handshake || other_event;
    end
    if (taken) begin
      out_forced_q   <= cand_forced;
      out_all_bank_q <= cand_all_bank;
      out_set_q      <= cand_set;
    end
    if (!handshake) begin
      ev_cmd_q <= cmd_e'(other_cmd);
    end else if (out_all_bank_q) begin
      ev_cmd_q <= CMD_REFAB;
    end else begin
      ev_cmd_q <= CMD_REFSB;
    end
    ev_banks_q <= handshake ? out_banks : other_banks;
  end

  assign out_banks            = out_all_bank_q ? '1 : set_banks(out_set_q);

  assign issue_bus.hs         = handshake;
  assign issue_bus.ev_valid   = ev_valid_q;
  assign issue_bus.ev_cmd     = ev_cmd_q;
  assign issue_bus.ev_rank    = '0;
  assign issue_bus.ev_banks   = ev_banks_q;
  assign issue_bus.ev_row     = '0;
  assign issue_bus.req_valid  = out_valid_q;
  assign issue_bus.req_urgent = out_forced_q;
  assign issue_bus.req_cmd    = out_all_bank_q ? CMD_REFAB : CMD_REFSB;
  assign issue_bus.req_rank   = '0;
  assign issue_bus.req_banks  = out_banks;
  assign issue_bus.req_row    = '0;

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The timer's outputs are free, except that the rank is DISABLED in the
  // cycle after a reset cycle, as the timer's state register gives. The
  // rank is ACTIVE or SETTLING while a refresh is outstanding or its event
  // is due, as the settle rule gives.
  rank_state_e state;
  logic        runs;
  logic        idle;
  logic        reset_q;

  always_ff @(posedge clk) begin
    reset_q <= !rst_n;
  end

  assign state = rank_state_e'(rank_state);
  assign runs  = (state == RANK_ACTIVE) || (state == RANK_SETTLING);
  assign idle  = (state == RANK_DISABLED) || (state == RANK_OPENING);

  always_comb begin
    if (init_q) begin
      m_reset_first : assume (!rst_n);
    end
    m_state_legal : assume (rank_state <= 3'(RANK_SELF_REFRESH));
    if (!init_q && reset_q) begin
      m_disabled_after_reset : assume (state == RANK_DISABLED);
    end
    m_force_legal : assume (force_level >= 1);
    m_pullin_legal : assume ((pullin_max >= 1) && (pullin_max <= 3'(PULLIN_MAX_MAX)));
    m_postpone_legal :
    assume ((postpone_max >= 3'(POSTPONE_MAX_MIN)) && (postpone_max <= 3'(POSTPONE_MAX_MAX)));
    m_other_kind :
    assume (!other_event || ((other_cmd >= 3'(CMD_RFMAB)) && (other_cmd <= 3'(CMD_VRR))));
    m_other_alone : assume (!(other_event && handshake));
    if (!init_q && (out_valid_q || ref_event || taken)) begin
      m_running : assume (runs);
    end
  end

  // ---------------------------------------------------------------------------
  // Round and lock models
  // ---------------------------------------------------------------------------
  // The round holds the sets refreshed since the last round boundary and
  // ends when all four are done. The lock holds the set of a forced
  // candidate until a REFsb of that set is counted or the rank is idle.
  logic [REFRESH_SETS-1:0]                done_q;
  logic [REFRESH_SETS-1:0]                done_hit;
  logic                                   refab_event;
  logic [   SET_WIDTH-1:0]                ev_set;
  logic                                   lock_q;
  logic [   SET_WIDTH-1:0]                lock_set_q;
  logic [REFRESH_SETS-1:0][AGE_WIDTH-1:0] age_seen_q;
  logic [REFRESH_SETS-1:0]                covered;

  assign refab_event = ref_event && (ev_cmd_q == CMD_REFAB);
  assign ev_set      = first_set(ev_banks_q);
  assign done_hit    = done_q | ((ref_event && !refab_event) ? (REFRESH_SETS'(1) << ev_set) : '0);

  always_comb begin
    if (refab_event) begin
      covered = '1;
    end else begin
      covered = ref_event ? (REFRESH_SETS'(1) << ev_set) : '0;
    end
  end

  logic                 lock_next;
  logic [SET_WIDTH-1:0] lock_set;

  // The start refresh is owed from the rank's OPENING state until a REFab
  // is counted
  logic                 start_q;

  assign lock_set = lock_q ? lock_set_q : cand_set;
  assign lock_next = (lock_q || (cand_forced && !start_q))
                  && !refab_event && !(ref_event && (ev_set == lock_set)) && runs;

  always_ff @(posedge clk) begin
    if (!rst_n || idle) begin
      done_q <= '0;
    end else begin
      done_q <= (refab_event || (&done_hit)) ? '0 : done_hit;
    end
    if (!rst_n) begin
      lock_q  <= 1'b0;
      start_q <= 1'b0;
    end else begin
      lock_q  <= lock_next;
      start_q <= (state == RANK_OPENING) || (start_q && !refab_event && runs);
    end
    lock_set_q <= lock_set;
    for (int s = 0; s < REFRESH_SETS; s++) begin
      age_seen_q[s] <= (covered[s] || idle) ? '0 : age[s];
    end
  end

  // ---------------------------------------------------------------------------
  // Due level and old sets of this cycle
  // ---------------------------------------------------------------------------
  // The class shown in a cycle is decided from that cycle's balance, ages
  // and limits, and from the pending mask of the cycle before.
  localparam int POST_WIDTH = OWED_WIDTH + 2;

  logic signed [POST_WIDTH-1:0] owed_now;
  logic signed [POST_WIDTH-1:0] due_level;
  logic signed [POST_WIDTH-1:0] rest_floor;
  logic        [     BANKS-1:0] pending_q;
  logic                         running_q;
  logic                         aged;
  logic                         overdue;
  logic                         floor_forced;

  always_comb begin
    owed_now  = POST_WIDTH'(owed);
    due_level = POST_WIDTH'(force_level) - POST_WIDTH'(SLOTS_PER_ROUND);
    if (due_level < 1) begin
      due_level = 1;
    end
    rest_floor = POST_WIDTH'($countones(~done_q)) -
        POST_WIDTH'(pullin_max) * POST_WIDTH'(SLOTS_PER_ROUND);
    aged = 1'b0;
    for (int s = 0; s < REFRESH_SETS; s++) begin
      if ({1'b0, age[s]} >= (AGE_WIDTH + 1)'(force_level)) begin
        aged = 1'b1;
      end
    end
    aged = aged && (owed_now >= rest_floor);
    overdue = 1'b0;
    for (int s = 0; s < REFRESH_SETS; s++) begin
      if ({1'b0, age[s]} >= (AGE_WIDTH + 1)'({postpone_max, 2'b00})) begin
        overdue = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    pending_q <= pending;
    running_q <= rst_n && runs;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic check;
  logic oldest;
  logic below_due;
  logic aged_due;

  assign check = !init_q && rst_n;

  always_comb begin
    oldest = 1'b1;
    for (int s = 0; s < REFRESH_SETS; s++) begin
      if (!done_q[s] && (age_seen_q[s] > age_seen_q[cand_set])) begin
        oldest = 1'b0;
      end
    end
  end

  assign below_due = cand_valid && (cand_bus.klass[0] == CLASS_DUE) && (state == RANK_ACTIVE)
                  && running_q && (owed_now < due_level) && !aged;
  assign aged_due  = cand_valid && (cand_bus.klass[0] == CLASS_DUE) && (state == RANK_ACTIVE)
                  && running_q && aged;
  assign floor_forced = cand_forced && (state == RANK_ACTIVE) && !start_q
                     && (owed_now < $signed(POST_WIDTH'(force_level))) && (owed_now < rest_floor);

  always_comb begin
    if (check) begin
      // Below the due level a due REFsb goes only to a set with nothing
      // pending, unless a set has reached the age due level, and then it
      // takes the oldest open set
      a_due_free : assert (!below_due || ((pending_q & cand_bus.banks[0]) == '0));
      a_due_oldest : assert (!aged_due || lock_q || oldest);

      // The round is the set of sets refreshed since the last boundary
      a_round_exact : assert (rank_bus.round_done[0] == done_q);

      // Candidates are REFsb of one set, except the forced REFab owed
      // since a conservative start
      a_cand_shape : assert (!cand_valid || (start_q ? start_shape : cand_shape));

      // No REFsb is counted while the start refresh is owed
      a_start_first : assert (!ref_event || refab_event || !start_q);

      // No set is refreshed twice in a round, so each is refreshed exactly
      // once before the round ends
      a_no_repeat : assert (!ref_event || refab_event || !done_q[ev_set]);

      // A forced candidate keeps its set until that set is refreshed
      a_forced_kept : assert (!cand_forced || !lock_q || (cand_set == lock_set_q));

      // A newly forced set is the oldest set not yet done
      a_forced_oldest : assert (!cand_forced || start_q || lock_q || oldest);

      // Where the rest of the round would pass the pull-in floor, only a set
      // at 4 * POSTPONE_MAX forces the rank
      a_forced_floor : assert (!floor_forced || overdue);

      // The taken request and a due event are for a set not yet done
      l_out_open : assert (!out_valid_q || out_all_bank_q || !done_q[out_set_q]);
      l_out_start : assert (!out_valid_q || !start_q || out_all_bank_q);
      l_start : assert (start_q == u_seq.g_rank[0].start_q);
      l_lock_open : assert (!lock_q || !done_q[lock_set_q]);

      // Induction helpers on the sequencer's own lock
      l_lock_state : assert (lock_q == u_seq.g_rank[0].lock_q);
      l_lock_set : assert (!lock_q || (lock_set_q == u_seq.g_rank[0].forced_set_q));
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (check) begin
      c_round_end : cover (ref_event && (&done_hit));
      c_forced_replace : cover (taken && out_valid_q && cand_forced);
      c_forced_other_done : cover (ref_event && lock_q && (ev_set != lock_set_q));
      c_settling_forced : cover (cand_forced && (state == RANK_SETTLING) && (done_q != '0));
      c_start_refab : cover (refab_event && start_q);
      c_aged_due : cover (aged_due && ((pending_q & cand_bus.banks[0]) != '0));
      c_forced_floor : cover (floor_forced);
      c_postponed :
      cover (running_q && (state == RANK_ACTIVE) && (owed_now >= 1)
                           && (owed_now < due_level) && !cand_valid);
    end
  end

endmodule
