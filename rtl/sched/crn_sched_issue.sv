// =============================================================================
// crn_sched_issue.sv : slot registers, late kill and issue broadcast
// =============================================================================

module crn_sched_issue
  import crn_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Live blocked mask
    input logic [TOTAL_BANKS-1:0] blocked,

    // Live maintenance request
    input  logic                  maint_valid,
    input  logic [           2:0] maint_cmd,
    input  logic [RANK_WIDTH-1:0] maint_rank,
    input  logic [     BANKS-1:0] maint_banks,
    input  logic [ ROW_WIDTH-1:0] maint_row,
    output logic                  maint_ready,

    // Row slot
    output logic                       row_valid,
    output logic [                2:0] row_cmd,
    output logic [     RANK_WIDTH-1:0] row_rank,
    output logic [    GROUP_WIDTH-1:0] row_group,
    output logic [BANK_ADDR_WIDTH-1:0] row_bank,
    output logic [      ROW_WIDTH-1:0] row_row,

    // Column slot
    output logic                       col_valid,
    output logic [                1:0] col_cmd,
    output logic [     RANK_WIDTH-1:0] col_rank,
    output logic [    GROUP_WIDTH-1:0] col_group,
    output logic [BANK_ADDR_WIDTH-1:0] col_bank,
    output logic [      COL_WIDTH-1:0] col_col,
    output logic [      TAG_WIDTH-1:0] col_tag,

    // ACT monitor
    output logic                  act_valid,
    output logic [RANK_WIDTH-1:0] act_rank,
    output logic [BANK_WIDTH-1:0] act_bank,
    output logic [ ROW_WIDTH-1:0] act_row,

    // Unit buses
    crn_sched_slot_if.issue  slot,
    crn_sched_issue_if.issue issue
);

  localparam int PAYLOAD_WIDTH = 3 + RANK_WIDTH + BANKS + ROW_WIDTH;
  localparam logic [BANKS-1:0] FIRST_BANK = 1;

  // ---------------------------------------------------------------------------
  // Maintenance request copy
  // ---------------------------------------------------------------------------
  // The pick of cycle t serves the request shown in t - 1. Its payload is kept
  // with a handshake command so that the issue cycle compares the live
  // request with the one the command was picked for.
  logic [PAYLOAD_WIDTH-1:0] live_payload;
  logic [PAYLOAD_WIDTH-1:0] seen_payload_q;

  assign live_payload = {maint_cmd, maint_rank, maint_banks, maint_row};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_payload_q <= '0;
    end else begin
      seen_payload_q <= live_payload;
    end
  end

  // ---------------------------------------------------------------------------
  // Row-slot register
  // ---------------------------------------------------------------------------
  logic                           row_valid_q;
  row_cmd_e                       row_cmd_q;
  logic     [     RANK_WIDTH-1:0] row_rank_q;
  logic     [    GROUP_WIDTH-1:0] row_group_q;
  logic     [BANK_ADDR_WIDTH-1:0] row_bank_q;
  logic     [      ROW_WIDTH-1:0] row_row_q;
  logic     [          BANKS-1:0] row_banks_q;
  logic                           row_queued_q;
  logic                           row_write_q;
  logic     [ RQ_INDEX_WIDTH-1:0] row_index_q;
  logic                           row_vrr_q;
  logic                           row_hs_q;
  logic     [  PAYLOAD_WIDTH-1:0] row_payload_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_valid_q   <= 1'b0;
      row_cmd_q     <= ROW_ACT;
      row_rank_q    <= '0;
      row_group_q   <= '0;
      row_bank_q    <= '0;
      row_row_q     <= '0;
      row_banks_q   <= '0;
      row_queued_q  <= 1'b0;
      row_write_q   <= 1'b0;
      row_index_q   <= '0;
      row_vrr_q     <= 1'b0;
      row_hs_q      <= 1'b0;
      row_payload_q <= '0;
    end else begin
      row_valid_q   <= slot.row_load;
      row_cmd_q     <= slot.row_cmd;
      row_rank_q    <= slot.row_rank;
      row_group_q   <= slot.row_group;
      row_bank_q    <= slot.row_bank;
      row_row_q     <= slot.row_row;
      row_banks_q   <= slot.row_banks;
      row_queued_q  <= slot.row_load && slot.row_queued;
      row_write_q   <= slot.row_write;
      row_index_q   <= slot.row_index;
      row_vrr_q     <= slot.row_load && slot.row_vrr;
      row_hs_q      <= slot.row_load && slot.row_hs;
      row_payload_q <= seen_payload_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Queued ACT bank
  // ---------------------------------------------------------------------------
  // Kept one-hot over all ranks, so that the late kill from the live blocked
  // mask is an AND-OR of register and input, not a 128-way mux that waits for
  // its select. The pick forms it from the queued source ahead of the
  // row-slot mux, so the decode stays off the end of the pick, and act_q
  // tells whether the row slot took that source.
  logic                   act_load;
  logic                   act_q;
  logic [TOTAL_BANKS-1:0] act_select_q;

  assign act_load = slot.row_load && slot.row_queued && (slot.row_cmd == ROW_ACT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_q        <= 1'b0;
      act_select_q <= '0;
    end else begin
      act_q        <= act_load;
      act_select_q <= slot.act_select;
    end
  end

  // ---------------------------------------------------------------------------
  // Column-slot register
  // ---------------------------------------------------------------------------
  logic                           col_valid_q;
  col_cmd_e                       col_cmd_q;
  logic     [     RANK_WIDTH-1:0] col_rank_q;
  logic     [    GROUP_WIDTH-1:0] col_group_q;
  logic     [BANK_ADDR_WIDTH-1:0] col_bank_q;
  logic     [      COL_WIDTH-1:0] col_col_q;
  logic     [      TAG_WIDTH-1:0] col_tag_q;
  logic                           col_write_q;
  logic     [ RQ_INDEX_WIDTH-1:0] col_index_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      col_valid_q <= 1'b0;
      col_cmd_q   <= COL_RD;
      col_rank_q  <= '0;
      col_group_q <= '0;
      col_bank_q  <= '0;
      col_col_q   <= '0;
      col_tag_q   <= '0;
      col_write_q <= 1'b0;
      col_index_q <= '0;
    end else begin
      col_valid_q <= slot.col_load;
      col_cmd_q   <= slot.col_cmd;
      col_rank_q  <= slot.col_rank;
      col_group_q <= slot.col_group;
      col_bank_q  <= slot.col_bank;
      col_col_q   <= slot.col_col;
      col_tag_q   <= slot.col_tag;
      col_write_q <= slot.col_write;
      col_index_q <= slot.col_index;
    end
  end

  // ---------------------------------------------------------------------------
  // Register contents for the pick masks
  // ---------------------------------------------------------------------------
  assign slot.row_q_valid  = row_valid_q;
  assign slot.row_q_cmd    = row_cmd_q;
  assign slot.row_q_rank   = row_rank_q;
  assign slot.row_q_banks  = row_banks_q;
  assign slot.row_q_queued = row_queued_q;
  assign slot.row_q_write  = row_write_q;
  assign slot.row_q_index  = row_index_q;
  assign slot.col_q_valid  = col_valid_q;
  assign slot.col_q_rank   = col_rank_q;
  assign slot.col_q_banks  = FIRST_BANK << bank_index(col_group_q, col_bank_q);
  assign slot.col_q_write  = col_write_q;
  assign slot.col_q_index  = col_index_q;

  // ---------------------------------------------------------------------------
  // Late kill and handshake compare
  // ---------------------------------------------------------------------------
  // These two are the only paths from inputs to outputs of the block, so
  // both start from the live inputs and end at the slot and ACT outputs.
  logic act_killed;
  logic request_equal;
  logic hs_done;
  logic row_issued;
  logic col_issued;

  assign act_killed = act_q && ((blocked & act_select_q) != '0);
  assign request_equal = maint_valid && (live_payload == row_payload_q);
  assign hs_done = rst_n && row_valid_q && row_hs_q && request_equal;

  assign row_issued = rst_n && row_valid_q && !act_killed && (!row_hs_q || request_equal);
  assign col_issued = rst_n && col_valid_q;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign maint_ready = hs_done;

  assign row_valid = row_issued;
  assign row_cmd = row_cmd_q;
  assign row_rank = row_rank_q;
  assign row_group = row_group_q;
  assign row_bank = row_bank_q;
  assign row_row = row_row_q;

  assign col_valid = col_issued;
  assign col_cmd = col_cmd_q;
  assign col_rank = col_rank_q;
  assign col_group = col_group_q;
  assign col_bank = col_bank_q;
  assign col_col = col_col_q;
  assign col_tag = col_tag_q;

  // Only queued ACTs reach the monitor, the engine counts a VRR's ACT itself.
  // Taking them apart from the handshake compare keeps the request port off
  // the monitor's path.
  assign act_valid = rst_n && act_q && !act_killed;
  assign act_rank = row_rank_q;
  assign act_bank = bank_index(row_group_q, row_bank_q);
  assign act_row = row_row_q;

  // ---------------------------------------------------------------------------
  // Issue broadcast
  // ---------------------------------------------------------------------------
  assign issue.row_valid = row_issued;
  assign issue.row_cmd = row_cmd_q;
  assign issue.row_rank = row_rank_q;
  assign issue.row_group = row_group_q;
  assign issue.row_bank = row_bank_q;
  assign issue.row_row = row_row_q;
  assign issue.row_banks = row_banks_q;
  assign issue.row_queued = row_queued_q;
  assign issue.row_write = row_write_q;
  assign issue.row_index = row_index_q;
  assign issue.row_vrr = row_vrr_q;
  assign issue.maint_hs = hs_done;
  assign issue.col_valid = col_issued;
  assign issue.col_cmd = col_cmd_q;
  assign issue.col_rank = col_rank_q;
  assign issue.col_group = col_group_q;
  assign issue.col_bank = col_bank_q;
  assign issue.col_col = col_col_q;
  assign issue.col_tag = col_tag_q;
  assign issue.col_write = col_write_q;
  assign issue.col_index = col_index_q;
  assign issue.col_auto_pre = (col_cmd_q == COL_RDA) || (col_cmd_q == COL_WRA);

endmodule
