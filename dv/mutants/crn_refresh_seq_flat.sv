// =============================================================================
// crn_refresh_seq_flat.sv : refresh sequencer with flat ports for proofs
// =============================================================================

module crn_refresh_seq_flat
  import crn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration and scheduler
    input cfg_t [  NUM_RANKS-1:0] cfg_active,
    input logic [TOTAL_BANKS-1:0] pending,

    // Credit timers
    input rank_state_e [NUM_RANKS-1:0]                                  state_free,
    input logic        [NUM_RANKS-1:0][  OWED_WIDTH-1:0]                owed,
    input logic        [NUM_RANKS-1:0]                                  earn,
    input logic        [NUM_RANKS-1:0][REFRESH_SETS-1:0][AGE_WIDTH-1:0] age,
    input logic        [NUM_RANKS-1:0]                                  window_open,

    // Issue event
    input logic                  ev_valid,
    input cmd_e                  ev_cmd,
    input logic [RANK_WIDTH-1:0] ev_rank,
    input logic [     BANKS-1:0] ev_banks,

    // Outputs
    output logic   [NUM_RANKS-1:0][REFRESH_SETS-1:0] round_done,
    output logic   [NUM_RANKS-1:0]                   forced,
    output logic   [NUM_RANKS-1:0][       BANKS-1:0] drain_next,
    output logic   [NUM_RANKS-1:0]                   cand_valid,
    output class_e [NUM_RANKS-1:0]                   cand_klass,
    output cmd_e   [NUM_RANKS-1:0]                   cand_cmd,
    output logic   [NUM_RANKS-1:0][       BANKS-1:0] cand_banks
);

  crn_cfg_if cfg_bus ();
  crn_issue_if issue_bus ();
  crn_rank_if rank_bus ();
  crn_block_if block_bus ();
  crn_cand_if cand_bus ();

  // ---------------------------------------------------------------------------
  // Rank state after reset
  // ---------------------------------------------------------------------------
  // The credit timers share the reset and leave it in DISABLED, so the state
  // is DISABLED in the cycle after a reset cycle and free otherwise.
  logic reset_seen_q;

  always_ff @(posedge clk) begin
    reset_seen_q <= !rst_n;
  end

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      cfg_bus.active[r] = cfg_active[r];
      rank_bus.state[r] = reset_seen_q ? RANK_DISABLED : state_free[r];
      rank_bus.owed[r]  = owed[r];
      for (int s = 0; s < REFRESH_SETS; s++) begin
        rank_bus.age[r][s] = age[r][s];
      end
    end
  end

  assign cfg_bus.rank_en      = '1;
  assign cfg_bus.load         = '0;
  assign cfg_bus.shadow_trefi = '0;
  assign rank_bus.earn        = earn;
  assign rank_bus.window_open = window_open;
  assign issue_bus.hs         = 1'b0;
  assign issue_bus.ev_valid   = ev_valid;
  assign issue_bus.ev_cmd     = ev_cmd;
  assign issue_bus.ev_rank    = ev_rank;
  assign issue_bus.ev_banks   = ev_banks;
  assign issue_bus.ev_row     = '0;
  assign issue_bus.req_valid  = 1'b0;
  assign issue_bus.req_urgent = 1'b0;
  assign issue_bus.req_cmd    = CMD_REFAB;
  assign issue_bus.req_rank   = '0;
  assign issue_bus.req_banks  = '0;
  assign issue_bus.req_row    = '0;
  assign block_bus.window     = '0;
  assign block_bus.blocked    = '0;
  assign cand_bus.held        = '0;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  crn_refresh_seq u_seq (
      .clk    (clk),
      .rst_n  (rst_n),
      .pending(pending),
      .cfg    (cfg_bus.unit),
      .rank   (rank_bus.seq),
      .issue  (issue_bus.sink),
      .cand   (cand_bus.source),
      .block  (block_bus.seq)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      cand_klass[r] = cand_bus.klass[r];
      cand_cmd[r]   = cand_bus.cmd[r];
    end
  end

  assign round_done = rank_bus.round_done;
  assign forced     = rank_bus.forced;
  assign drain_next = block_bus.drain_next;
  assign cand_valid = cand_bus.valid;
  assign cand_banks = cand_bus.banks;

endmodule
