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
    input rank_state_e                    state_q,
    input rank_state_e                    state_next,
    input logic                           sr_ack,
    input logic                           earn,
    input logic        [             2:0] ev_slots,
    input logic        [REFRESH_SETS-1:0] ev_covers,
    input logic signed [  OWED_WIDTH-1:0] owed_q,
    input logic        [   AGE_WIDTH-1:0] age_q          [REFRESH_SETS],
    input logic        [ TREFI_WIDTH-1:0] acc_q,
    input logic        [ TREFI_WIDTH-1:0] trefi,
    input logic        [ FORCE_WIDTH-1:0] force_level,
    input logic        [ROUNDS_WIDTH-1:0] postpone_max,
    input logic        [ROUNDS_WIDTH-1:0] pullin_max,
    input logic        [REFRESH_SETS-1:0] round_done,
    input logic        [WINDOW_WIDTH-1:0] open_length,
    input logic                           rank_block_next,
    input logic                           late
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic in_service(input rank_state_e state);
    return (state == RANK_ACTIVE) || (state == RANK_SETTLING) || (state == RANK_SELF_REFRESH);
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

  logic running;
  logic keeps;
  logic opening_done;
  int ledger_q;
  int owed_prev_q;
  logic [TREFI_WIDTH-1:0] trefi_prev_q;
  logic [ROUNDS_WIDTH-1:0] postpone_prev_q;
  logic [ROUNDS_WIDTH-1:0] pullin_prev_q;
  logic lowered_q;
  logic high_excused_q;
  logic low_excused_q;
  logic lowered;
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
  logic over;
  logic [REFRESH_SETS-1:0][AGE_WIDTH-1:0] ages;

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
    over         = (owed_value > owed_high);
    overdue      = 1'b0;
    for (int s = 0; s < REFRESH_SETS; s++) begin
      over    = over || (int'(age_q[s]) > gap_limit);
      overdue = overdue || (int'(age_q[s]) >= SLOTS_PER_ROUND * int'(postpone_max));
    end

    // A commit may lower TREFI below the accumulator, POSTPONE_MAX below the
    // balance or PULLIN_MAX above it, and a scheduler that breaks the urgent
    // rule raises LATE_REFRESH. A refresh handshaken while an age was at or
    // above 4 * POSTPONE_MAX may take the balance below the floor, and so may
    // the settling refreshes that complete the round it began. Each excuse
    // lasts until the rank is back within its limits.
    lowered      = lowered_q || (trefi < trefi_prev_q);
    high_excused = high_excused_q || (postpone_max < postpone_prev_q) || late;
    low_excused  = low_excused_q || (pullin_max < pullin_prev_q) || (drop_slots_q != '0);
  end

  // Previous values, also through reset. The handshake comes one cycle
  // before its event, so overdue_q gives the state of the handshake cycle.
  always_ff @(posedge clk) begin
    owed_prev_q     <= owed_value;
    trefi_prev_q    <= trefi;
    postpone_prev_q <= postpone_max;
    pullin_prev_q   <= pullin_max;
    overdue_q       <= overdue || ((state_q == RANK_SETTLING) && (round_done != '0));
    drop_slots_q    <= overdue_q ? ev_slots : '0;
  end

  // Ledger of earned and accounted slots since the rank left OPENING
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ledger_q       <= 0;
      lowered_q      <= 1'b0;
      high_excused_q <= 1'b0;
      low_excused_q  <= 1'b0;
      open_cycles_q  <= 0;
      open_target_q  <= 0;
    end else begin
      if (opening_done) begin
        ledger_q <= int'(force_level);
      end else if (keeps) begin
        ledger_q <= ledger_q + int'(earn) - int'(ev_slots);
      end else begin
        ledger_q <= 0;
      end

      lowered_q      <= lowered && (acc_q >= trefi);
      high_excused_q <= high_excused && over;
      low_excused_q  <= low_excused && (owed_value < owed_low);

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
  ) |-> ((owed_value <= owed_high) || high_excused) &&
      ((owed_value >= owed_low)
       || (low_excused && (owed_value >= owed_prev_q - int'(drop_slots_q)))))
  else
    $error(
        "rank %0d: owed %0d outside [%0d, %0d], previous %0d",
        RANK,
        owed_value,
        owed_low,
        owed_high,
        owed_prev_q
    );

  a_owed_idle :
  assert property ((state_q == RANK_DISABLED) || (state_q == RANK_OPENING) |-> owed_q == '0);

  // ---------------------------------------------------------------------------
  // At most one slot per cycle
  // ---------------------------------------------------------------------------
  a_phase_below_interval :
  assert property (running && !lowered |-> acc_q < trefi)
  else $error("rank %0d: accumulator %0h at or above TREFI %0h", RANK, acc_q, trefi);

  a_phase_catch_up :
  assert property (running && (acc_q >= trefi) |-> earn)
  else $error("rank %0d: accumulator %0h above TREFI %0h earns nothing", RANK, acc_q, trefi);

  a_no_earn_idle :
  assert property (!running |-> !earn);

  a_phase_kept :
  assert property ((state_q == RANK_SELF_REFRESH) && (state_next != RANK_OPENING)
                   && (state_next != RANK_DISABLED) |=> acc_q == $past(
      acc_q
  ));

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
    .state_q        (state_q),
    .state_next     (state_next),
    .sr_ack         (sr_ack),
    .earn           (earn),
    .ev_slots       (ev_slots),
    .ev_covers      (ev_covers),
    .owed_q         (owed_q),
    .age_q          (age_q),
    .acc_q          (acc_q),
    .trefi          (trefi),
    .force_level    (force_level),
    .postpone_max   (postpone_max),
    .pullin_max     (cfg.active[RANK].pullin_max),
    .round_done     (rank.round_done[RANK]),
    .open_length    (open_length),
    .rank_block_next(block.rank_block_next[RANK]),
    .late           (err.late_refresh[RANK])
);
