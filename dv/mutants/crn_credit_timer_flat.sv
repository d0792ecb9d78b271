// =============================================================================
// crn_credit_timer_flat.sv : one credit timer with flat ports for proofs
// =============================================================================

module crn_credit_timer_flat
  import crn_pkg::*;
#(
    parameter int RANK = 0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic rate_2x,
    input  logic sr_req,
    output logic sr_ack,

    // Configuration
    input cfg_t                   cfg_active,
    input logic [  NUM_RANKS-1:0] load,
    input logic [  NUM_RANKS-1:0] rank_en,
    input logic [TREFI_WIDTH-1:0] shadow_trefi,

    // Arbiter, sequencer and guard
    input logic                                   ev_valid,
    input cmd_e                                   ev_cmd,
    input logic [RANK_WIDTH-1:0]                  ev_rank,
    input logic [     BANKS-1:0]                  ev_banks,
    input logic                                   req_valid,
    input logic [RANK_WIDTH-1:0]                  req_rank,
    input logic [ NUM_RANKS-1:0][REFRESH_SETS-1:0] round_done,
    input logic [ NUM_RANKS-1:0]                  window_open,

    // Rank state
    output rank_state_e                                 state,
    output logic        [  OWED_WIDTH-1:0]               owed,
    output logic                                        earn,
    output logic        [REFRESH_SETS-1:0][AGE_WIDTH-1:0] age,
    output logic                                        rank_block_next,
    output logic                                        late_refresh
);

  crn_cfg_if cfg_bus ();
  crn_issue_if issue_bus ();
  crn_rank_if rank_bus ();
  crn_block_if block_bus ();
  crn_err_if err_bus ();

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      cfg_bus.active[r] = cfg_active;
    end
  end

  assign cfg_bus.load         = load;
  assign cfg_bus.rank_en      = rank_en;
  assign cfg_bus.shadow_trefi = shadow_trefi;
  assign issue_bus.hs         = 1'b0;
  assign issue_bus.ev_valid   = ev_valid;
  assign issue_bus.ev_cmd     = ev_cmd;
  assign issue_bus.ev_rank    = ev_rank;
  assign issue_bus.ev_banks   = ev_banks;
  assign issue_bus.ev_row     = '0;
  assign issue_bus.req_valid  = req_valid;
  assign issue_bus.req_urgent = 1'b0;
  assign issue_bus.req_cmd    = CMD_REFAB;
  assign issue_bus.req_rank   = req_rank;
  assign issue_bus.req_banks  = '0;
  assign issue_bus.req_row    = '0;
  assign rank_bus.round_done  = round_done;
  assign rank_bus.forced      = '0;
  assign rank_bus.window_open = window_open;
  assign block_bus.window     = '0;
  assign block_bus.blocked    = '0;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  crn_credit_timer #(
      .RANK(RANK)
  ) u_timer (
      .clk    (clk),
      .rst_n  (rst_n),
      .rate_2x(rate_2x),
      .sr_req (sr_req),
      .sr_ack (sr_ack),
      .cfg    (cfg_bus.unit),
      .rank   (rank_bus.timer),
      .issue  (issue_bus.sink),
      .block  (block_bus.timer),
      .err    (err_bus.timer)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int s = 0; s < REFRESH_SETS; s++) begin
      age[s] = rank_bus.age[RANK][s];
    end
  end

  assign state           = rank_bus.state[RANK];
  assign owed            = rank_bus.owed[RANK];
  assign earn            = rank_bus.earn[RANK];
  assign rank_block_next = block_bus.rank_block_next[RANK];
  assign late_refresh    = err_bus.late_refresh[RANK];

endmodule
