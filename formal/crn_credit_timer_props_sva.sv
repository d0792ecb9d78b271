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
    input logic        [ TREFI_WIDTH-1:0] trefi,
    input logic        [ROUNDS_WIDTH-1:0] postpone_max,
    input logic        [ROUNDS_WIDTH-1:0] pullin_max,
    input logic        [   AGE_WIDTH-1:0] age         [REFRESH_SETS],
    input logic        [REFRESH_SETS-1:0] round_done,
    input logic                           late
);

  localparam int WIDE = TREFI_WIDTH + 2;
  localparam int OWED_TOP = (1 << (OWED_WIDTH - 1)) - 1;
  localparam int OWED_BOTTOM = -(1 << (OWED_WIDTH - 1));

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

  logic [        WIDE-1:0] step;
  logic [        WIDE-1:0] phase_sum;
  logic [        WIDE-1:0] phase_paid;
  int                      owed_sum;
  int                      owed_prev_q;
  logic                    over;
  logic                    high_excused;
  logic                    high_excused_q;
  logic                    low_excused;
  logic                    low_excused_q;
  logic [ROUNDS_WIDTH-1:0] postpone_prev_q;
  logic [ROUNDS_WIDTH-1:0] pullin_prev_q;
  logic                    overdue;
  logic                    overdue_q;
  logic [             2:0] drop_slots_q;

  assign step       = rate_2x ? WIDE'(8 << FRAC_BITS) : WIDE'(4 << FRAC_BITS);
  assign phase_sum  = WIDE'(acc_q) + step;
  assign phase_paid = phase_sum - (earn ? WIDE'(trefi) : '0);
  assign owed_sum   = int'(owed_q) + int'(earn) - int'(ev_slots);

  // A commit may lower POSTPONE_MAX below the balance or raise the pull-in
  // floor above it, and a broken urgent rule raises LATE_REFRESH. A refresh
  // handshaken while an age was at or above 4 * POSTPONE_MAX may take the
  // balance below the floor, and so may the settling refreshes that complete
  // the round it began. Each excuse lasts until the rank is back within its
  // limits.
  always_comb begin
    over    = int'(owed_q) > 4 * int'(postpone_max);
    overdue = 1'b0;
    for (int s = 0; s < REFRESH_SETS; s++) begin
      over    = over || (int'(age[s]) > 4 * (int'(postpone_max) + 1));
      overdue = overdue || (int'(age[s]) >= 4 * int'(postpone_max));
    end
    high_excused = high_excused_q || (postpone_max < postpone_prev_q) || late;
    low_excused  = low_excused_q || (pullin_max < pullin_prev_q) || (drop_slots_q != '0);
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
      high_excused_q <= 1'b0;
      low_excused_q  <= 1'b0;
    end else begin
      high_excused_q <= high_excused && over;
      low_excused_q  <= low_excused && (int'(owed_q) < -4 * int'(pullin_max));
    end
  end

  // ---------------------------------------------------------------------------
  // Phase and slots
  // ---------------------------------------------------------------------------
  // The phase adds the step of the rate in force and gives up TREFI per
  // slot, so a rate switch carries the elapsed fraction over.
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
  assert property (earn == (runs(state_q) && (phase_sum >= WIDE'(trefi))));

  p_no_backlog :
  assert property (runs(
      state_q
  ) && (acc_q < trefi) ##1 runs(
      state_q
  ) && (trefi >= $past(
      trefi
  )) |-> acc_q < trefi);

  // ---------------------------------------------------------------------------
  // Balance
  // ---------------------------------------------------------------------------
  p_credit_conserved :
  assert property (serves(
      state_q
  ) && serves(
      state_next
  ) && (owed_sum <= OWED_TOP) && (owed_sum >= OWED_BOTTOM) |=> int'(owed_q) == $past(
      owed_sum
  ));

  p_owed_bounded :
  assert property (serves(
      state_q
  ) |-> ((int'(owed_q) <= 4 * int'(postpone_max)) || high_excused) &&
      ((int'(owed_q) >= -4 * int'(pullin_max))
       || (low_excused && (int'(owed_q) >= owed_prev_q - int'(drop_slots_q)))));

  // Set ages within the gap limit, in every refresh mode and across
  // self-refresh
  for (genvar s = 0; s < REFRESH_SETS; s++) begin : g_age
    p_age_gap :
    assert property (serves(
        state_q
    ) && !high_excused |-> int'(age[s]) <= 4 * (int'(postpone_max) + 1));
  end

endmodule

bind crn_credit_timer crn_credit_timer_props_sva u_crn_credit_timer_props_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .rate_2x     (rate_2x),
    .state_q     (state_q),
    .state_next  (state_next),
    .earn        (earn),
    .ev_slots    (ev_slots),
    .owed_q      (owed_q),
    .acc_q       (acc_q),
    .trefi       (trefi),
    .postpone_max(postpone_max),
    .pullin_max  (cfg.active[RANK].pullin_max),
    .age         (age_q),
    .round_done  (rank.round_done[RANK]),
    .late        (err.late_refresh[RANK])
);
