// =============================================================================
// crn_bank_guard.sv : timed bank windows, blocked mask and ACT checks
// =============================================================================

module crn_bank_guard
  import crn_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          crn_cfg_if.unit    cfg,
          crn_rank_if.guard  rank,
          crn_issue_if.sink  issue,
          crn_act_if.sink    act,
          crn_block_if.guard block,
          crn_err_if.guard   err
);

  localparam int CAPTURE_WIDTH = 1 + RANK_WIDTH + BANK_WIDTH + ROW_WIDTH;
  localparam logic [SPACING_WIDTH-1:0] SPACING_LOAD = SPACING_WIDTH'(TRK_ACT_SPACING - 1);

  // ---------------------------------------------------------------------------
  // Window of the handshaken command
  // ---------------------------------------------------------------------------
  // Taken from the rank's active set in the handshake cycle, so a later
  // commit leaves an open window alone.
  logic [WINDOW_WIDTH-1:0] issue_window;
  logic [WINDOW_WIDTH-1:0] issue_window_last;
  logic [ TOTAL_BANKS-1:0] issue_target;

  always_comb begin
    case (issue.req_cmd)
      CMD_REFAB: issue_window = cfg.active[issue.req_rank].trfc_ab;
      CMD_REFSB: issue_window = cfg.active[issue.req_rank].trfc_sb;
      CMD_RFMAB: issue_window = cfg.active[issue.req_rank].trfm_ab;
      CMD_RFMSB: issue_window = cfg.active[issue.req_rank].trfm_sb;
      CMD_VRR:   issue_window = cfg.active[issue.req_rank].tvrr;
      default:   issue_window = '0;
    endcase
  end

  assign issue_window_last = (issue_window == '0) ? '0 : issue_window - 1'b1;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_target
    assign issue_target[r*BANKS+:BANKS] =
        (issue.hs && (issue.req_rank == RANK_WIDTH'(r))) ? issue.req_banks : '0;
  end

  // ---------------------------------------------------------------------------
  // Window counters
  // ---------------------------------------------------------------------------
  // A new window replaces the running one only if it ends later. The counter
  // holds the cycles still blocked, so a load of W-1 at the handshake blocks
  // exactly the W-1 cycles that follow it.
  logic [WINDOW_WIDTH-1:0] window_count_q   [TOTAL_BANKS];
  logic [WINDOW_WIDTH-1:0] window_count_next[TOTAL_BANKS];
  logic [ TOTAL_BANKS-1:0] window_next;
  logic [ TOTAL_BANKS-1:0] window_q;

  for (genvar b = 0; b < TOTAL_BANKS; b++) begin : g_window
    logic [WINDOW_WIDTH-1:0] count_down;
    logic                    extend;

    assign count_down = (window_count_q[b] == '0) ? '0 : window_count_q[b] - 1'b1;
    assign extend = issue_target[b] && (issue_window > window_count_q[b]);
    assign window_count_next[b] = extend ? issue_window_last : count_down;
    assign window_next[b] = window_count_next[b] != '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        window_count_q[b] <= '0;
      end else begin
        window_count_q[b] <= window_count_next[b];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Blocked mask
  // ---------------------------------------------------------------------------
  logic [TOTAL_BANKS-1:0] rank_block_banks;
  logic [TOTAL_BANKS-1:0] blocked_next;
  logic [TOTAL_BANKS-1:0] blocked_q;
  logic [  NUM_RANKS-1:0] window_open_next;
  logic [  NUM_RANKS-1:0] window_open_q;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank_block
    assign rank_block_banks[r*BANKS+:BANKS] = {BANKS{block.rank_block_next[r]}};
    assign window_open_next[r] = |window_next[r*BANKS+:BANKS];
  end

  assign blocked_next = window_next
      | block.ceiling_next
      | block.hold_next
      | TOTAL_BANKS'(block.drain_next)
      | rank_block_banks;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_q      <= '0;
      blocked_q     <= '1;
      window_open_q <= '0;
    end else begin
      window_q      <= window_next;
      blocked_q     <= blocked_next;
      window_open_q <= window_open_next;
    end
  end

  assign block.window = window_q;
  assign block.blocked = blocked_q;
  assign rank.window_open = window_open_q;

  // ---------------------------------------------------------------------------
  // ACT lane staging
  // ---------------------------------------------------------------------------
  // The lanes are registered on entry, together with the mask and rank state
  // that were in force in the ACT cycle, so the checks add no port path.
  logic [  ACT_LANES-1:0]                 act_valid_q;
  logic [  ACT_LANES-1:0][RANK_WIDTH-1:0] act_rank_q;
  logic [  ACT_LANES-1:0][BANK_WIDTH-1:0] act_bank_q;
  logic [  ACT_LANES-1:0][ ROW_WIDTH-1:0] act_row_q;
  logic [TOTAL_BANKS-1:0]                 act_blocked_q;
  logic [  NUM_RANKS-1:0]                 act_rank_off_q;
  logic [  NUM_RANKS-1:0]                 rank_off;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank_off
    assign rank_off[r] = (rank.state[r] == RANK_DISABLED) || (rank.state[r] == RANK_SELF_REFRESH);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_valid_q    <= '0;
      act_rank_q     <= '0;
      act_bank_q     <= '0;
      act_row_q      <= '0;
      act_blocked_q  <= '1;
      act_rank_off_q <= '0;
    end else begin
      act_valid_q    <= act.valid;
      act_rank_q     <= act.rank;
      act_bank_q     <= act.bank;
      act_row_q      <= act.row;
      act_blocked_q  <= blocked_q;
      act_rank_off_q <= rank_off;
    end
  end

  // ---------------------------------------------------------------------------
  // Same-bank spacing
  // ---------------------------------------------------------------------------
  logic [FLAT_BANK_WIDTH-1:0] act_flat     [  ACT_LANES];
  logic [  SPACING_WIDTH-1:0] spacing_q    [TOTAL_BANKS];
  logic [    TOTAL_BANKS-1:0] spacing_busy;
  logic [    TOTAL_BANKS-1:0] act_hit;

  for (genvar l = 0; l < ACT_LANES; l++) begin : g_flat
    assign act_flat[l] = {act_rank_q[l], act_bank_q[l]};
  end

  for (genvar b = 0; b < TOTAL_BANKS; b++) begin : g_spacing
    assign act_hit[b] = (act_valid_q[0] && (act_flat[0] == FLAT_BANK_WIDTH'(b)))
        || (act_valid_q[1] && (act_flat[1] == FLAT_BANK_WIDTH'(b)));
    assign spacing_busy[b] = spacing_q[b] != '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        spacing_q[b] <= '0;
      end else if (act_hit[b]) begin
        spacing_q[b] <= SPACING_LOAD;
      end else if (spacing_busy[b]) begin
        spacing_q[b] <= spacing_q[b] - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane checks
  // ---------------------------------------------------------------------------
  // A second ACT to one rank, or to one bank, in the same cycle is charged
  // to lane 1. Where both lanes raise one error, lane 0 is captured.
  logic [ACT_LANES-1:0] lane_blocked;
  logic [ACT_LANES-1:0] lane_same_rank;
  logic [ACT_LANES-1:0] lane_spacing;
  logic [ACT_LANES-1:0] lane_rank_off;
  logic                 same_rank;
  logic                 same_bank;

  assign same_rank = act_valid_q[0] && act_valid_q[1] && (act_rank_q[0] == act_rank_q[1]);
  assign same_bank = same_rank && (act_bank_q[0] == act_bank_q[1]);

  for (genvar l = 0; l < ACT_LANES; l++) begin : g_lane
    assign lane_blocked[l]  = act_valid_q[l] && act_blocked_q[act_flat[l]];
    assign lane_rank_off[l] = act_valid_q[l] && act_rank_off_q[act_rank_q[l]];
  end

  assign lane_same_rank[0] = 1'b0;
  assign lane_same_rank[1] = same_rank;
  assign lane_spacing[0]   = act_valid_q[0] && spacing_busy[act_flat[0]];
  assign lane_spacing[1]   = act_valid_q[1] && (spacing_busy[act_flat[1]] || same_bank);

  logic [ACT_LANES-1:0] lane_error[NUM_ACT_ERRORS];
  logic [CAPTURE_WIDTH-1:0] lane_capture[ACT_LANES];

  assign lane_error[ERR_ACT_BLOCKED]   = lane_blocked;
  assign lane_error[ERR_ACT_SAME_RANK] = lane_same_rank;
  assign lane_error[ERR_ACT_SPACING]   = lane_spacing;
  assign lane_error[ERR_ACT_RANK_OFF]  = lane_rank_off;

  for (genvar l = 0; l < ACT_LANES; l++) begin : g_capture
    assign lane_capture[l] = {1'(l), act_rank_q[l], act_bank_q[l], act_row_q[l]};
  end

  for (genvar e = 0; e < NUM_ACT_ERRORS; e++) begin : g_error
    assign err.act_error[e]   = |lane_error[e];
    assign err.act_capture[e] = lane_error[e][0] ? lane_capture[0] : lane_capture[1];
  end

endmodule
