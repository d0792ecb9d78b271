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
    input logic        [ NUM_RANKS-1:0][ROUNDS_WIDTH-1:0]   pullin_max,
    input logic        [ NUM_RANKS-1:0][ FORCE_WIDTH-1:0]   force_level,
    input logic        [ NUM_RANKS-1:0]                     forced_next,
    input logic        [ NUM_RANKS-1:0]                     start,
    input logic        [ NUM_RANKS-1:0]                     ev_refab
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Per-bank pull-in that a single set would allow and the rest of the round
  // would not (section 6.3)
  logic [NUM_RANKS-1:0] pullin_refused;
  logic [NUM_RANKS-1:0] due_postponed;
  logic [NUM_RANKS-1:0] start_refab_pb;
  int                   balance;
  int                   floor;
  int                   due_level;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      balance = int'(owed[r]) - int'(ev_slots[r]) + int'(earn[r]);
      floor   = -SLOTS_PER_ROUND * int'(pullin_max[r]);
      pullin_refused[r] = (state[r] == RANK_ACTIVE) && per_bank[r] && (|free_set[r])
          && (balance < 1) && (balance - 1 >= floor) && (balance - int'(sets_left[r]) < floor);

      // Due REFsb held back below the due level while every open set has a
      // pending bank (section 6.4)
      due_level = int'(force_level[r]) - SLOTS_PER_ROUND;
      if (due_level < 1) begin
        due_level = 1;
      end
      due_postponed[r] = (state[r] == RANK_ACTIVE) && per_bank[r] && !start[r] && !forced_next[r]
          && !(|free_set[r]) && (balance >= 1) && (balance < due_level);

      // Start REFab of a per-bank rank counted (section 7.2)
      start_refab_pb[r] = per_bank[r] && start[r] && ev_refab[r];
    end
  end

  // Every rank forced at once in per-bank mode
  c_dr8_four_forced_pb :
  cover property ((&forced) && (&per_bank));

  c_dr11_pb_pullin_refused :
  cover property (|pullin_refused);

  c_l4_start_refab_pb :
  cover property (|start_refab_pb);

  c_pb_due_postponed :
  cover property (|due_postponed);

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
                 g_rank[0].pullin_cfg}),
    .force_level({g_rank[3].force_cfg, g_rank[2].force_cfg, g_rank[1].force_cfg,
                  g_rank[0].force_cfg}),
    .forced_next({g_rank[3].forced, g_rank[2].forced, g_rank[1].forced, g_rank[0].forced}),
    .start({g_rank[3].start_q, g_rank[2].start_q, g_rank[1].start_q, g_rank[0].start_q}),
    .ev_refab({g_rank[3].ev_refab, g_rank[2].ev_refab, g_rank[1].ev_refab, g_rank[0].ev_refab})
);
