// =============================================================================
// crn_err_if.sv : error events with their offenders
// =============================================================================

interface crn_err_if;
  import crn_pkg::*;

  // ACT lane errors, capture = {lane, rank, bank, row}
  localparam int CAPTURE_WIDTH = 1 + RANK_WIDTH + BANK_WIDTH + ROW_WIDTH;

  logic [NUM_ACT_ERRORS-1:0]                    act_error;
  logic [NUM_ACT_ERRORS-1:0][CAPTURE_WIDTH-1:0] act_capture;

  // Late refresh, per rank
  logic [NUM_RANKS-1:0]                         late_refresh;

  // Urgent request not accepted within T_URGENT_MAX
  logic                                         urgent_late;
  logic [RANK_WIDTH-1:0]                        urgent_rank;
  cmd_e                                         urgent_cmd;

  modport guard(output act_error, output act_capture);
  modport timer(output late_refresh);
  modport arbiter(output urgent_late, output urgent_rank, output urgent_cmd);

  modport regs(
      input act_error,
      input act_capture,
      input late_refresh,
      input urgent_late,
      input urgent_rank,
      input urgent_cmd
  );
endinterface
