// =============================================================================
// crn_cfg_if.sv : per-rank active configuration and rank enables
// =============================================================================

interface crn_cfg_if;
  import crn_pkg::*;

  cfg_t                 active [NUM_RANKS];
  logic [NUM_RANKS-1:0] rank_en;

  modport regs(output active, output rank_en);
  modport unit(input active, input rank_en);
endinterface
