// =============================================================================
// crn_cand_if.sv : command candidates of one source kind, one per rank
// =============================================================================

// A source presents at most one candidate per rank. The candidate is a function
// of registered source state. It is consumed only by the registered issue
// event: an event in cycle t is reflected in the candidate from cycle t+1 on.
// The arbiter raises held while its output register carries the candidate.
interface crn_cand_if;
  import crn_pkg::*;

  logic   [NUM_RANKS-1:0]                valid;
  class_e                                klass [NUM_RANKS];
  cmd_e                                  cmd   [NUM_RANKS];
  logic   [NUM_RANKS-1:0][BANKS-1:0]     banks;
  logic   [NUM_RANKS-1:0][ROW_WIDTH-1:0] row;
  logic   [NUM_RANKS-1:0]                held;

  modport source(
      output valid,
      output klass,
      output cmd,
      output banks,
      output row,
      input held
  );

  modport arbiter(
      input valid,
      input klass,
      input cmd,
      input banks,
      input row,
      output held
  );
endinterface
