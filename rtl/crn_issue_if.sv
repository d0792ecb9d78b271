// =============================================================================
// crn_issue_if.sv : handshake and registered issue event broadcast
// =============================================================================

interface crn_issue_if;
  import crn_pkg::*;

  // Handshake cycle: req_valid and req_ready, payload in req_*
  logic                  hs;

  // Registered issue event, one cycle after the handshake
  logic                  ev_valid;
  cmd_e                  ev_cmd;
  logic [RANK_WIDTH-1:0] ev_rank;
  logic [BANKS-1:0]      ev_banks;
  logic [ROW_WIDTH-1:0]  ev_row;

  // Output register, as driven on the request port
  logic                  req_valid;
  logic                  req_urgent;
  cmd_e                  req_cmd;
  logic [RANK_WIDTH-1:0] req_rank;
  logic [BANKS-1:0]      req_banks;
  logic [ROW_WIDTH-1:0]  req_row;

  modport arbiter(
      output hs,
      output ev_valid,
      output ev_cmd,
      output ev_rank,
      output ev_banks,
      output ev_row,
      output req_valid,
      output req_urgent,
      output req_cmd,
      output req_rank,
      output req_banks,
      output req_row
  );

  modport sink(
      input hs,
      input ev_valid,
      input ev_cmd,
      input ev_rank,
      input ev_banks,
      input ev_row,
      input req_valid,
      input req_urgent,
      input req_cmd,
      input req_rank,
      input req_banks,
      input req_row
  );
endinterface
