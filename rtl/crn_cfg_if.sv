// =============================================================================
// crn_cfg_if.sv : per-rank active configuration and rank enables
// =============================================================================

interface crn_cfg_if;
  import crn_pkg::*;

  cfg_t                   active        [NUM_RANKS];
  logic [  NUM_RANKS-1:0] load;
  logic [  NUM_RANKS-1:0] rank_en;
  logic [TREFI_WIDTH-1:0] shadow_trefi;
  logic [  RAA_WIDTH-1:0] shadow_mmt;
  logic [  NUM_RANKS-1:0] commit_wanted;

  modport regs(
      output active,
      output load,
      output rank_en,
      output shadow_trefi,
      output shadow_mmt,
      output commit_wanted
  );
  modport unit(input active, input load, input rank_en, input shadow_trefi, input commit_wanted);
  modport account(input active, input rank_en, input shadow_mmt);
endinterface
