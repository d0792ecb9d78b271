// =============================================================================
// crn_act_if.sv : ACT monitor lanes as seen at the top-level ports
// =============================================================================

interface crn_act_if;
  import crn_pkg::*;

  logic [ACT_LANES-1:0]                 valid;
  logic [ACT_LANES-1:0][RANK_WIDTH-1:0] rank;
  logic [ACT_LANES-1:0][BANK_WIDTH-1:0] bank;
  logic [ACT_LANES-1:0][ROW_WIDTH-1:0]  row;

  modport source(output valid, output rank, output bank, output row);
  modport sink(input valid, input rank, input bank, input row);
endinterface
