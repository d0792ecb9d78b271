// =============================================================================
// crn_credit_timer_props_sva.sv : proven timer properties as concurrent SVA
// =============================================================================

module crn_credit_timer_props_sva
  import crn_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           rate_2x,
    input rank_state_e                    state_q,
    input rank_state_e                    state_next,
    input logic                           earn,
    input logic        [             2:0] ev_slots,
    input logic signed [  OWED_WIDTH-1:0] owed_q,
    input logic        [ TREFI_WIDTH-1:0] acc_q,
    input cfg_t                           active,
    input logic                           load,
    input logic        [   AGE_WIDTH-1:0] age       [REFRESH_SETS],
    input logic        [REFRESH_SETS-1:0] round_done,
    input logic                           req_valid,
    input logic                           req_urgent,
    input logic                           hs,
    input logic                           hold_seen,
    input logic                           late
);

  localparam int WIDE = TREFI_WIDTH + 2;
  localparam int OWED_TOP = (1 << (OWED_WIDTH - 1)) - 1;
  localparam int OWED_BOTTOM = -(1 << (OWED_WIDTH - 1));
  localparam int EARLY_TOP = 7;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic runs(input rank_state_e state);
    return (state == RANK_ACTIVE) || (state == RANK_SETTLING);
  endfunction

  function automatic logic serves(input rank_state_e state);
    return runs(state) || (state == RANK_SELF_REFRESH);
  endfunction

  function automatic logic idle(input rank_state_e state);
    return (state == RANK_DISABLED) || (state == RANK_OPENING);
  endfunction

  logic [ TREFI_WIDTH-1:0] trefi;
  logic [ROUNDS_WIDTH-1:0] postpone_max;
  logic [ROUNDS_WIDTH-1:0] pullin_max;
  logic [ FORCE_WIDTH-1:0] force_level;

  assign trefi        = active.trefi;
  assign postpone_max = active.postpone_max;
  assign pullin_max   = active.pullin_max;
  assign force_level  = active.force_level;

  // ---------------------------------------------------------------------------
  // Hold and TREFI in force
  // ---------------------------------------------------------------------------
  // Cycles left of the hold from this cycle. A load gives W + 384 from the
  // next cycle or keeps a later end, and keeps the largest TREFI replaced.
  int                     hold_q;
  int                     hold_length;
  int                     hold_rest;
  logic [TREFI_WIDTH-1:0] held_q;
  logic                   holding;
  logic [TREFI_WIDTH-1:0] in_force;

  always_comb begin
    hold_length = int'(active.trfc_ab);
    if (int'(active.trfc_sb) > hold_length) hold_length = int'(active.trfc_sb);
    if (int'(active.trfm_ab) > hold_length) hold_length = int'(active.trfm_ab);
    if (int'(active.trfm_sb) > hold_length) hold_length = int'(active.trfm_sb);
    if (int'(active.tvrr) > hold_length) hold_length = int'(active.tvrr);
    hold_length = hold_length + URGENT_BUDGET;
    holding     = (hold_q > 0);
    hold_rest   = holding ? hold_q - 1 : 0;
    in_force    = (holding && (held_q > trefi)) ? held_q : trefi;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || idle(state_next)) begin
      hold_q <= 0;
    end else if (load) begin
      hold_q <= (hold_length > hold_rest) ? hold_length : hold_rest;
      held_q <= in_force;
    end else begin
      hold_q <= hold_rest;
    end
  end

  // ---------------------------------------------------------------------------
  // Excuses
  // ---------------------------------------------------------------------------
  logic [        WIDE-1:0] step;
  logic [        WIDE-1:0] phase_sum;
  logic [        WIDE-1:0] phase_paid;
  logic                    surplus;
  int                      owed_sum;
  int                      owed_next;
  int                      owed_prev_q;
  logic                    over;
  logic                    forced;
  logic                    high_excused;
  logic                    high_excused_q;
  logic                    low_excused;
  logic                    low_excused_q;
  logic [ROUNDS_WIDTH-1:0] postpone_prev_q;
  logic [ROUNDS_WIDTH-1:0] pullin_prev_q;
  logic                    overdue;
  logic                    overdue_q;
  logic [             2:0] drop_slots_q;
  int                      urgent_wait_q;
  logic                    urgent_broken;
  logic                    urgent_broken_q;
  int                      early_q;

  assign step = rate_2x ? WIDE'(8 << FRAC_BITS) : WIDE'(4 << FRAC_BITS);
  assign phase_sum = WIDE'(acc_q) + step;
  assign surplus = runs(state_q) && (acc_q >= in_force);
  assign phase_paid = surplus ? '0 : phase_sum - (earn ? WIDE'(in_force) : '0);
  assign owed_sum = int'(owed_q) + int'(earn) - int'(ev_slots);
  assign owed_next  = (owed_sum > OWED_TOP) ? OWED_TOP : ((owed_sum < OWED_BOTTOM) ? OWED_BOTTOM
                                                                                   : owed_sum);

  // A commit may lower POSTPONE_MAX below the balance or raise the pull-in
  // floor above it, and a broken urgent rule lets a forced rank pass its
  // limits. A refresh handshaken while an age was at or above 4 *
  // POSTPONE_MAX may take the balance below the floor, and so may the
  // settling refreshes that complete the round it began. Each excuse lasts
  // until the rank is back within its limits. Each slot that the end of a
  // hold adds early is allowed above the limits while the rank is forced.
  always_comb begin
    over    = int'(owed_q) > 4 * int'(postpone_max);
    forced  = int'(owed_q) >= int'(force_level);
    overdue = 1'b0;
    for (int s = 0; s < REFRESH_SETS; s++) begin
      over    = over || (int'(age[s]) > 4 * (int'(postpone_max) + 1));
      forced  = forced || (int'(age[s]) >= int'(force_level) + 4);
      overdue = overdue || (int'(age[s]) >= 4 * int'(postpone_max));
    end
    urgent_broken = urgent_broken_q || (urgent_wait_q >= T_URGENT_MAX);
    high_excused  = high_excused_q || (postpone_max < postpone_prev_q) || urgent_broken;
    low_excused   = low_excused_q || (pullin_max < pullin_prev_q) || (drop_slots_q != '0);
  end

  // The handshake is one cycle ahead of its event, so overdue_q holds the
  // state of the handshake cycle
  always_ff @(posedge clk) begin
    owed_prev_q     <= int'(owed_q);
    postpone_prev_q <= postpone_max;
    pullin_prev_q   <= pullin_max;
    overdue_q       <= overdue || ((state_q == RANK_SETTLING) && (round_done != '0));
    drop_slots_q    <= overdue_q ? ev_slots : '0;
    if (!rst_n) begin
      high_excused_q  <= 1'b0;
      low_excused_q   <= 1'b0;
      urgent_wait_q   <= 0;
      urgent_broken_q <= 1'b0;
      early_q         <= 0;
    end else begin
      high_excused_q <= high_excused && over;
      low_excused_q <= low_excused && (int'(owed_q) < -4 * int'(pullin_max));
      urgent_wait_q   <= (req_valid && req_urgent && !hs) ? ((urgent_wait_q < T_URGENT_MAX) ?
                                                             urgent_wait_q + 1 : T_URGENT_MAX) : 0;
      urgent_broken_q <= urgent_broken && (forced || over) && !idle(state_q);
      if (idle(state_q)) begin
        early_q <= 0;
      end else if (surplus) begin
        early_q <= (early_q < EARLY_TOP) ? early_q + 1 : EARLY_TOP;
      end else if (!forced && !over) begin
        early_q <= 0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phase and slots
  // ---------------------------------------------------------------------------
  // The phase adds the step of the rate in force and gives up the TREFI in
  // force per slot, so a rate switch carries the elapsed fraction over.
  p_phase_exact :
  assert property (runs(state_q) && runs(state_next) |=> WIDE'(acc_q) == $past(phase_paid));

  p_phase_kept :
  assert property (serves(
      state_q
  ) && !runs(
      state_q
  ) && serves(
      state_next
  ) |=> acc_q == $past(
      acc_q
  ));

  p_earn_exact :
  assert property (earn == (runs(state_q) && (phase_sum >= WIDE'(in_force))));

  p_no_backlog :
  assert property (runs(
      state_q
  ) && (acc_q < in_force) ##1 runs(
      state_q
  ) && (in_force >= $past(
      in_force
  )) |-> acc_q < in_force);

  // The end of a hold above a lower TREFI earns once and restarts the phase
  p_surplus :
  assert property (surplus |-> earn ##1 (acc_q == '0));

  p_hold_exact :
  assert property (hold_seen == holding);

  p_late_cause :
  assert property (late |-> over);

  // ---------------------------------------------------------------------------
  // Balance
  // ---------------------------------------------------------------------------
  p_credit_conserved :
  assert property (serves(state_q) && serves(state_next) |=> int'(owed_q) == $past(owed_next));

  p_owed_bounded :
  assert property (serves(
      state_q
  ) |-> ((int'(owed_q) <= 4 * int'(postpone_max) + early_q) || high_excused) &&
      ((int'(owed_q) >= -4 * int'(pullin_max)) ||
       (low_excused && (int'(owed_q) >= owed_prev_q - int'(drop_slots_q)))));

  // Set ages within the gap limit, in every refresh mode and across
  // self-refresh
  for (genvar s = 0; s < REFRESH_SETS; s++) begin : g_age
    p_age_gap :
    assert property (serves(
        state_q
    ) && !high_excused |-> int'(age[s]) <= 4 * (int'(postpone_max) + 1) + early_q);
  end

endmodule

bind crn_credit_timer crn_credit_timer_props_sva u_crn_credit_timer_props_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .rate_2x   (rate_2x),
    .state_q   (state_q),
    .state_next(state_next),
    .earn      (earn),
    .ev_slots  (ev_slots),
    .owed_q    (owed_q),
    .acc_q     (acc_q),
    .active    (cfg.active[RANK]),
    .load      (cfg.load[RANK]),
    .age       (age_q),
    .round_done(rank.round_done[RANK]),
    .req_valid (issue.req_valid),
    .req_urgent(issue.req_urgent),
    .hs        (issue.hs),
    .hold_seen (hold_count_q != '0),
    .late      (err.late_refresh[RANK])
);
