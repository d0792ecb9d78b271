// =============================================================================
// crn_credit_timer_sva.sv : credit timer assertions
// =============================================================================

module crn_credit_timer_sva
  import crn_pkg::*;
#(
    parameter int RANK = 0
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           rate_2x,
    input rank_state_e                    state_q,
    input rank_state_e                    state_next,
    input logic                           sr_ack,
    input logic                           earn,
    input logic        [             2:0] ev_slots,
    input logic        [REFRESH_SETS-1:0] ev_covers,
    input logic signed [  OWED_WIDTH-1:0] owed_q,
    input logic        [   AGE_WIDTH-1:0] age_q          [REFRESH_SETS],
    input logic        [ TREFI_WIDTH-1:0] acc_q,
    input cfg_t                           active,
    input logic                           load,
    input logic        [ TREFI_WIDTH-1:0] shadow_trefi,
    input logic        [REFRESH_SETS-1:0] round_done,
    input logic        [WINDOW_WIDTH-1:0] open_length,
    input logic                           req_valid,
    input logic                           req_urgent,
    input logic                           hs,
    input logic                           hold_seen,
    input logic        [ TREFI_WIDTH-1:0] force_seen,
    input logic                           rank_block_next,
    input logic                           late
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int WIDE = TREFI_WIDTH + 2;
  localparam int OWED_TOP = (1 << (OWED_WIDTH - 1)) - 1;
  localparam int OWED_BOTTOM = -(1 << (OWED_WIDTH - 1));
  localparam int AGE_TOP = (1 << AGE_WIDTH) - 1;
  localparam int EARLY_TOP = 7;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic in_service(input rank_state_e state);
    return (state == RANK_ACTIVE) || (state == RANK_SETTLING) || (state == RANK_SELF_REFRESH);
  endfunction

  function automatic logic idle(input rank_state_e state);
    return (state == RANK_DISABLED) || (state == RANK_OPENING);
  endfunction

  function automatic logic legal_edge(input rank_state_e from, input rank_state_e to);
    if (from == to) begin
      return 1'b1;
    end
    case (from)
      RANK_DISABLED: return (to == RANK_OPENING) || (to == RANK_SELF_REFRESH);
      RANK_OPENING: return (to == RANK_ACTIVE) || (to == RANK_DISABLED);
      RANK_ACTIVE: return (to == RANK_SETTLING);
      RANK_SETTLING:
      return (to == RANK_ACTIVE) || (to == RANK_SELF_REFRESH) || (to == RANK_DISABLED);
      RANK_SELF_REFRESH:
      return (to == RANK_ACTIVE) || (to == RANK_OPENING) || (to == RANK_DISABLED);
      default: return 1'b0;
    endcase
  endfunction

  function automatic int clamp_owed(input int value);
    if (value > OWED_TOP) begin
      return OWED_TOP;
    end else if (value < OWED_BOTTOM) begin
      return OWED_BOTTOM;
    end
    return value;
  endfunction

  logic [TREFI_WIDTH-1:0] trefi;
  logic [FORCE_WIDTH-1:0] force_level;
  logic [ROUNDS_WIDTH-1:0] postpone_max;
  logic [ROUNDS_WIDTH-1:0] pullin_max;
  logic running;
  logic keeps;
  logic opening_done;
  int ledger_q;
  int ledger_sum;
  int owed_prev_q;
  logic [ROUNDS_WIDTH-1:0] postpone_prev_q;
  logic [ROUNDS_WIDTH-1:0] pullin_prev_q;
  logic high_excused_q;
  logic low_excused_q;
  logic high_excused;
  logic low_excused;
  logic overdue;
  logic overdue_q;
  logic [2:0] drop_slots_q;
  int open_cycles_q;
  int open_target_q;
  int owed_value;
  int owed_high;
  int owed_low;
  int gap_limit;
  int force_age;
  logic over;
  logic forced;
  logic [REFRESH_SETS-1:0][AGE_WIDTH-1:0] ages;

  assign trefi        = active.trefi;
  assign force_level  = active.force_level;
  assign postpone_max = active.postpone_max;
  assign pullin_max   = active.pullin_max;

  // ---------------------------------------------------------------------------
  // TREFI in force
  // ---------------------------------------------------------------------------
  // The hold is kept as the cycle of its end. A load in cycle L ends it at
  // L + W + 384, or at its own end if that is later, and the largest TREFI
  // replaced since it began stays in force while above the active one.
  longint                   cycle_q;
  longint                   hold_end_q;
  logic                     hold_on_q;
  logic   [TREFI_WIDTH-1:0] replaced_q;
  logic                     holding;
  logic                     holding_prev_q;
  logic   [TREFI_WIDTH-1:0] in_force;
  logic   [TREFI_WIDTH-1:0] in_force_prev_q;
  int                       widest;
  longint                   hold_length;
  logic                     dropped;
  logic                     dropped_q;

  always_comb begin
    widest = int'(active.trfc_ab);
    if (int'(active.trfc_sb) > widest) widest = int'(active.trfc_sb);
    if (int'(active.trfm_ab) > widest) widest = int'(active.trfm_ab);
    if (int'(active.trfm_sb) > widest) widest = int'(active.trfm_sb);
    if (int'(active.tvrr) > widest) widest = int'(active.tvrr);
    hold_length = longint'(widest) + longint'(URGENT_BUDGET);
    holding     = hold_on_q && (cycle_q <= hold_end_q);
    in_force    = (holding && (replaced_q > trefi)) ? replaced_q : trefi;

    // A hold that ends above a lower TREFI may leave the accumulator at or
    // above it, for the next running cycle
    dropped     = dropped_q || (holding_prev_q && !holding && (in_force < in_force_prev_q));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q         <= 0;
      hold_end_q      <= 0;
      hold_on_q       <= 1'b0;
      replaced_q      <= '0;
      holding_prev_q  <= 1'b0;
      in_force_prev_q <= '0;
      dropped_q       <= 1'b0;
    end else begin
      cycle_q <= cycle_q + 1;
      if (idle(state_next)) begin
        hold_on_q <= 1'b0;
      end else if (load) begin
        hold_on_q <= 1'b1;
        hold_end_q <= (holding && (hold_end_q > cycle_q + hold_length)) ? hold_end_q
                                                                          : cycle_q + hold_length;
        replaced_q <= (holding && (replaced_q > trefi)) ? replaced_q : trefi;
      end
      holding_prev_q  <= holding;
      in_force_prev_q <= in_force;
      dropped_q       <= dropped && !running && !idle(state_next);
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulator model
  // ---------------------------------------------------------------------------
  logic [WIDE-1:0] step;
  logic [WIDE-1:0] phase_sum;
  logic            earn_model;
  logic            surplus;
  logic [WIDE-1:0] phase_next;

  always_comb begin
    step = rate_2x ? WIDE'((2 * REFRESH_SETS) << FRAC_BITS) : WIDE'(REFRESH_SETS << FRAC_BITS);
    phase_sum = WIDE'(acc_q) + step;
    earn_model = running && (phase_sum >= WIDE'(in_force));
    surplus = running && (acc_q >= in_force);
    if (surplus) begin
      phase_next = '0;
    end else if (earn_model) begin
      phase_next = phase_sum - WIDE'(in_force);
    end else begin
      phase_next = phase_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Urgent rule and limit excuses
  // ---------------------------------------------------------------------------
  // An urgent request that waits T_URGENT_MAX cycles without a handshake
  // breaks the urgent rule and holds back every rank's refresh behind it.
  // Such a rank may then pass its limits and reach the register bounds,
  // until it is no longer forced.
  int   urgent_wait_q;
  logic urgent_late;
  logic urgent_broken;
  logic urgent_broken_q;
  int   early_q;

  assign urgent_late   = (urgent_wait_q >= T_URGENT_MAX);
  assign urgent_broken = urgent_broken_q || urgent_late;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      urgent_wait_q <= 0;
    end else if (req_valid && req_urgent && !hs) begin
      urgent_wait_q <= (urgent_wait_q < T_URGENT_MAX) ? urgent_wait_q + 1 : T_URGENT_MAX;
    end else begin
      urgent_wait_q <= 0;
    end
  end

  always_comb begin
    for (int s = 0; s < REFRESH_SETS; s++) begin
      ages[s] = age_q[s];
    end
    running      = (state_q == RANK_ACTIVE) || (state_q == RANK_SETTLING);
    keeps        = in_service(state_q) && in_service(state_next);
    opening_done = (state_q == RANK_OPENING) && (state_next == RANK_ACTIVE);
    owed_value   = int'(owed_q);
    owed_high    = SLOTS_PER_ROUND * int'(postpone_max);
    owed_low     = -SLOTS_PER_ROUND * int'(pullin_max);
    gap_limit    = SLOTS_PER_ROUND * (int'(postpone_max) + 1);
    force_age    = int'(force_level) + SLOTS_PER_ROUND;
    over         = (owed_value > owed_high);
    forced       = (owed_value >= int'(force_level));
    overdue      = 1'b0;
    for (int s = 0; s < REFRESH_SETS; s++) begin
      over    = over || (int'(age_q[s]) > gap_limit);
      forced  = forced || (int'(age_q[s]) >= force_age);
      overdue = overdue || (int'(age_q[s]) >= SLOTS_PER_ROUND * int'(postpone_max));
    end
    ledger_sum   = ledger_q + int'(earn) - int'(ev_slots);

    // A commit may lower POSTPONE_MAX below the balance or an age, or
    // PULLIN_MAX above the balance, and a broken urgent rule lets a rank pass
    // its limits. A refresh handshaken while an age was at or above 4 *
    // POSTPONE_MAX may take the balance below the floor, and so may the
    // settling refreshes that complete the round it began. Each excuse lasts
    // until the rank is back within its limits. The slot that the end of a
    // hold adds early is allowed above the limits on its own (early_q).
    high_excused = high_excused_q || (postpone_max < postpone_prev_q) || urgent_broken;
    low_excused  = low_excused_q || (pullin_max < pullin_prev_q) || (drop_slots_q != '0);
  end

  // Previous values, also through reset. The handshake comes one cycle
  // before its event, so overdue_q gives the state of the handshake cycle.
  always_ff @(posedge clk) begin
    owed_prev_q     <= owed_value;
    postpone_prev_q <= postpone_max;
    pullin_prev_q   <= pullin_max;
    overdue_q       <= overdue || ((state_q == RANK_SETTLING) && (round_done != '0));
    drop_slots_q    <= overdue_q ? ev_slots : '0;
  end

  // Ledger of earned and accounted slots since the rank left OPENING, within
  // the register bounds (interface specification, section 6.2)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ledger_q        <= 0;
      high_excused_q  <= 1'b0;
      low_excused_q   <= 1'b0;
      urgent_broken_q <= 1'b0;
      early_q         <= 0;
      open_cycles_q   <= 0;
      open_target_q   <= 0;
    end else begin
      if (opening_done) begin
        ledger_q <= int'(force_level);
      end else if (keeps) begin
        ledger_q <= clamp_owed(ledger_sum);
      end else begin
        ledger_q <= 0;
      end

      high_excused_q  <= high_excused && over;
      low_excused_q   <= low_excused && (owed_value < owed_low);
      urgent_broken_q <= urgent_broken && (forced || over) && !idle(state_q);

      if (idle(state_q)) begin
        early_q <= 0;
      end else if (surplus) begin
        early_q <= (early_q < EARLY_TOP) ? early_q + 1 : EARLY_TOP;
      end else if (!forced && !over) begin
        early_q <= 0;
      end

      if ((state_next == RANK_OPENING) && (state_q != RANK_OPENING)) begin
        open_cycles_q <= 1;
        open_target_q <= int'(open_length);
      end else if (state_q == RANK_OPENING) begin
        open_cycles_q <= open_cycles_q + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Credit conserved and bounded
  // ---------------------------------------------------------------------------
  a_owed_ledger :
  assert property (in_service(state_q) |-> owed_value == ledger_q)
  else $error("rank %0d: owed %0d differs from ledger %0d", RANK, owed_value, ledger_q);

  // Above a lowered limit the balance waits for the forced refresh. Below
  // the floor it only climbs, because no pull-in is allowed there, except
  // by the slots of a refresh forced by an overdue set and of the settling
  // refreshes that complete its round.
  a_owed_bounded :
  assert property (in_service(
      state_q
  ) |-> ((owed_value <= owed_high + early_q) || high_excused) &&
      ((owed_value >= owed_low) ||
       (low_excused && (owed_value >= owed_prev_q - int'(drop_slots_q)))))
  else
    $error(
        "rank %0d: owed %0d outside [%0d, %0d], previous %0d",
        RANK,
        owed_value,
        owed_low,
        owed_high + early_q,
        owed_prev_q
    );

  a_owed_idle :
  assert property ((state_q == RANK_DISABLED) || (state_q == RANK_OPENING) |-> owed_q == '0);

  // A scheduler that keeps the urgent rule never brings a rank to 127
  a_owed_top :
  assert property (in_service(state_q) && (owed_value == OWED_TOP) |-> urgent_broken)
  else $error("rank %0d: owed at %0d with the urgent rule kept", RANK, OWED_TOP);

  // ---------------------------------------------------------------------------
  // At most one slot per cycle
  // ---------------------------------------------------------------------------
  a_earn_in_force :
  assert property (earn == earn_model)
  else
    $error(
        "rank %0d: earn %0d, accumulator %0h, step %0h, TREFI in force %0h",
        RANK,
        earn,
        acc_q,
        step,
        in_force
    );

  a_phase_next :
  assert property (running && !idle(state_next) |=> WIDE'(acc_q) == $past(phase_next))
  else $error("rank %0d: accumulator %0h, expected %0h", RANK, acc_q, $past(phase_next));

  a_phase_below_interval :
  assert property (running && !dropped |-> acc_q < in_force)
  else $error("rank %0d: accumulator %0h at or above TREFI in force %0h", RANK, acc_q, in_force);

  // The end of a hold above a lower TREFI earns once and restarts
  a_phase_surplus :
  assert property (running && (acc_q >= in_force) |-> earn ##1 (acc_q == '0))
  else $error("rank %0d: accumulator %0h above TREFI in force %0h", RANK, $past(acc_q), in_force);

  a_no_earn_idle :
  assert property (!running |-> !earn);

  a_phase_kept :
  assert property ((state_q == RANK_SELF_REFRESH) && (state_next != RANK_OPENING)
                   && (state_next != RANK_DISABLED) |=> acc_q == $past(
      acc_q
  ));

  // ---------------------------------------------------------------------------
  // Hold
  // ---------------------------------------------------------------------------
  a_hold_exact :
  assert property (hold_seen == holding)
  else $error("rank %0d: hold %0d, expected %0d", RANK, hold_seen, holding);

  a_hold_idle :
  assert property (idle(state_q) |-> !hold_seen);

  a_hold_in_force :
  assert property (running |-> force_seen == in_force)
  else $error("rank %0d: TREFI in force %0h, expected %0h", RANK, force_seen, in_force);

  // The register unit loads a rank that is not DISABLED and gives it the
  // shadow TREFI of the load cycle
  a_load_enabled :
  assert property (load |-> state_q != RANK_DISABLED);

  a_load_shadow :
  assert property (load |=> trefi == $past(shadow_trefi));

  // ---------------------------------------------------------------------------
  // Ages
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < REFRESH_SETS; s++) begin : g_age
    a_age_restart :
    assert property (keeps && ev_covers[s] |=> ages[s] == AGE_WIDTH'($past(earn)));

    a_age_step :
    assert property (keeps && !ev_covers[s] && (ages[s] != '1) |=> ages[s] == $past(
        ages[s]
    ) + AGE_WIDTH'($past(
        earn
    )));

    a_age_top_kept :
    assert property (keeps && !ev_covers[s] && (ages[s] == '1) |=> ages[s] == '1);

    a_age_top :
    assert property (in_service(state_q) && (int'(ages[s]) == AGE_TOP) |-> urgent_broken)
    else $error("rank %0d: age of set %0d at %0d with the urgent rule kept", RANK, s, AGE_TOP);

    a_age_gap :
    assert property (in_service(state_q) && !high_excused |-> int'(ages[s]) <= gap_limit + early_q)
    else $error("rank %0d: age of set %0d at %0d above %0d", RANK, s, ages[s], gap_limit + early_q);

    a_age_start :
    assert property (opening_done |=> ages[s] == AGE_WIDTH'($past(
        force_level
    )) + AGE_WIDTH'(SLOTS_PER_ROUND));
  end

  a_start :
  assert property (opening_done |=> (owed_value == int'($past(force_level))) && (acc_q == '0));

  // ---------------------------------------------------------------------------
  // Life cycle
  // ---------------------------------------------------------------------------
  a_legal_edge :
  assert property (1'b1 |=> legal_edge($past(state_q), state_q))
  else $error("rank %0d: illegal edge %0d -> %0d", RANK, $past(state_q), state_q);

  a_opening_length :
  assert property (opening_done |-> open_cycles_q == open_target_q)
  else $error("rank %0d: OPENING lasted %0d, expected %0d", RANK, open_cycles_q, open_target_q);

  a_sr_ack_state :
  assert property (sr_ack |-> (state_q == RANK_SELF_REFRESH) || (state_q == RANK_DISABLED));

  a_sr_ack_in_sr :
  assert property ((state_q == RANK_SELF_REFRESH) |-> sr_ack);

  a_block_next_set :
  assert property (rank_block_next |=> state_q != RANK_ACTIVE);

  a_block_next_clear :
  assert property (!rank_block_next |=> state_q == RANK_ACTIVE);

  // ---------------------------------------------------------------------------
  // Late refresh
  // ---------------------------------------------------------------------------
  a_late_cause :
  assert property (late |-> over);

  a_late_pulse :
  assert property (late |=> !late);

  a_late_raised :
  assert property (over && !$past(over) && $past(rst_n) |-> late);

endmodule

bind crn_credit_timer crn_credit_timer_sva #(
    .RANK(RANK)
) u_credit_timer_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .rate_2x        (rate_2x),
    .state_q        (state_q),
    .state_next     (state_next),
    .sr_ack         (sr_ack),
    .earn           (earn),
    .ev_slots       (ev_slots),
    .ev_covers      (ev_covers),
    .owed_q         (owed_q),
    .age_q          (age_q),
    .acc_q          (acc_q),
    .active         (cfg.active[RANK]),
    .load           (cfg.load[RANK]),
    .shadow_trefi   (cfg.shadow_trefi),
    .round_done     (rank.round_done[RANK]),
    .open_length    (open_length),
    .req_valid      (issue.req_valid),
    .req_urgent     (issue.req_urgent),
    .hs             (issue.hs),
    .hold_seen      (hold_count_q != '0),
    .force_seen     (force_q),
    .rank_block_next(block.rank_block_next[RANK]),
    .late           (err.late_refresh[RANK])
);
