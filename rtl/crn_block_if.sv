// =============================================================================
// crn_block_if.sv : blocked-mask causes and the guard's window view
// =============================================================================

// Causes are next-state values: the guard ORs them straight into the blocked
// mask register, so a cause asserted here blocks the bank in the next cycle.
interface crn_block_if;
  import crn_pkg::*;

  logic [TOTAL_BANKS-1:0]          ceiling_next;
  logic [TOTAL_BANKS-1:0]          hold_next;
  logic [NUM_RANKS-1:0][BANKS-1:0] drain_next;
  logic [NUM_RANKS-1:0]            rank_block_next;

  // Guard outputs, registered
  logic [TOTAL_BANKS-1:0]          window;
  logic [TOTAL_BANKS-1:0]          blocked;

  modport account(output ceiling_next, input window, input blocked);
  modport tracker(output hold_next, input window, input blocked);
  modport seq(output drain_next, input window, input blocked);
  modport timer(output rank_block_next, input window, input blocked);

  modport guard(
      input ceiling_next,
      input hold_next,
      input drain_next,
      input rank_block_next,
      output window,
      output blocked
  );

  modport observer(input window, input blocked);
endinterface
