// =============================================================================
// crn_rank_if.sv : per-rank refresh state shared by timer, sequencer and guard
// =============================================================================

interface crn_rank_if;
  import crn_pkg::*;

  // Credit timer
  rank_state_e                   state [NUM_RANKS];
  logic signed [OWED_WIDTH-1:0]  owed  [NUM_RANKS];
  logic [NUM_RANKS-1:0]          earn;
  logic [AGE_WIDTH-1:0]          age   [NUM_RANKS][REFRESH_SETS];

  // Refresh sequencer
  logic [NUM_RANKS-1:0][REFRESH_SETS-1:0] round_done;
  logic [NUM_RANKS-1:0]                   forced;

  // Bank guard
  logic [NUM_RANKS-1:0]          window_open;

  modport timer(
      output state,
      output owed,
      output earn,
      output age,
      input round_done,
      input forced,
      input window_open
  );

  modport seq(
      input state,
      input owed,
      input earn,
      input age,
      output round_done,
      output forced,
      input window_open
  );

  modport guard(
      input state,
      input owed,
      input earn,
      input age,
      input round_done,
      input forced,
      output window_open
  );

  modport observer(
      input state,
      input owed,
      input earn,
      input age,
      input round_done,
      input forced,
      input window_open
  );
endinterface
