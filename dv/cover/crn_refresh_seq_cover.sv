// =============================================================================
// crn_refresh_seq_cover.sv : refresh sequencer cover points
// =============================================================================

module crn_refresh_seq_cover
  import crn_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input rank_state_e                                      state     [NUM_RANKS],
    input logic        [ NUM_RANKS-1:0]                     per_bank,
    input logic        [ NUM_RANKS-1:0]                     forced,
    input logic signed [OWED_WIDTH-1:0]                     owed      [NUM_RANKS],
    input logic        [ NUM_RANKS-1:0]                     earn,
    input logic        [ NUM_RANKS-1:0][               2:0] ev_slots,
    input logic        [ NUM_RANKS-1:0][   SET_WIDTH:0]     sets_left,
    input logic        [ NUM_RANKS-1:0][REFRESH_SETS-1:0]   free_set,
    input logic        [ NUM_RANKS-1:0][ROUNDS_WIDTH-1:0]   pullin_max
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Per-bank pull-in that a single set would allow and the rest of the round
  // would not (section 6.3)
  logic [NUM_RANKS-1:0] pullin_refused;
  int                   balance;
  int                   floor;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      balance = int'(owed[r]) - int'(ev_slots[r]) + int'(earn[r]);
      floor   = -SLOTS_PER_ROUND * int'(pullin_max[r]);
      pullin_refused[r] = (state[r] == RANK_ACTIVE) && per_bank[r] && (|free_set[r])
          && (balance < 1) && (balance - 1 >= floor) && (balance - int'(sets_left[r]) < floor);
    end
  end

  // Every rank forced at once in per-bank mode
  c_dr8_four_forced_pb :
  cover property ((&forced) && (&per_bank));

  c_dr11_pb_pullin_refused :
  cover property (|pullin_refused);

endmodule

bind crn_refresh_seq crn_refresh_seq_cover u_crn_refresh_seq_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .state     (rank.state),
    .per_bank  ({g_rank[3].per_bank, g_rank[2].per_bank, g_rank[1].per_bank, g_rank[0].per_bank}),
    .forced    (rank.forced),
    .owed      (rank.owed),
    .earn      (rank.earn),
    .ev_slots  ({g_rank[3].ev_slots, g_rank[2].ev_slots, g_rank[1].ev_slots, g_rank[0].ev_slots}),
    .sets_left ({g_rank[3].sets_left, g_rank[2].sets_left, g_rank[1].sets_left,
                 g_rank[0].sets_left}),
    .free_set  ({g_rank[3].free_set, g_rank[2].free_set, g_rank[1].free_set, g_rank[0].free_set}),
    .pullin_max({g_rank[3].pullin_cfg, g_rank[2].pullin_cfg, g_rank[1].pullin_cfg,
                 g_rank[0].pullin_cfg})
);
