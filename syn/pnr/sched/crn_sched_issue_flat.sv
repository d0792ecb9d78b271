// =============================================================================
// crn_sched_issue_flat.sv : issue unit with flat ports for layout
// =============================================================================

module crn_sched_issue_flat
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

    // Slot picks
    input logic                           slot_row_load,
    input row_cmd_e                       slot_row_cmd,
    input logic     [     RANK_WIDTH-1:0] slot_row_rank,
    input logic     [    GROUP_WIDTH-1:0] slot_row_group,
    input logic     [BANK_ADDR_WIDTH-1:0] slot_row_bank,
    input logic     [      ROW_WIDTH-1:0] slot_row_row,
    input logic     [          BANKS-1:0] slot_row_banks,
    input logic                           slot_row_queued,
    input logic                           slot_row_write,
    input logic     [ RQ_INDEX_WIDTH-1:0] slot_row_index,
    input logic                           slot_row_vrr,
    input logic                           slot_row_hs,
    input logic     [    TOTAL_BANKS-1:0] slot_act_select,
    input logic                           slot_col_load,
    input col_cmd_e                       slot_col_cmd,
    input logic     [     RANK_WIDTH-1:0] slot_col_rank,
    input logic     [    GROUP_WIDTH-1:0] slot_col_group,
    input logic     [BANK_ADDR_WIDTH-1:0] slot_col_bank,
    input logic     [      COL_WIDTH-1:0] slot_col_col,
    input logic     [      TAG_WIDTH-1:0] slot_col_tag,
    input logic                           slot_col_write,
    input logic     [ RQ_INDEX_WIDTH-1:0] slot_col_index,

    // Slot registers
    output logic                          slot_row_q_valid,
    output row_cmd_e                      slot_row_q_cmd,
    output logic     [    RANK_WIDTH-1:0] slot_row_q_rank,
    output logic     [         BANKS-1:0] slot_row_q_banks,
    output logic                          slot_row_q_queued,
    output logic                          slot_row_q_write,
    output logic     [RQ_INDEX_WIDTH-1:0] slot_row_q_index,
    output logic                          slot_col_q_valid,
    output logic     [    RANK_WIDTH-1:0] slot_col_q_rank,
    output logic     [         BANKS-1:0] slot_col_q_banks,
    output logic                          slot_col_q_write,
    output logic     [RQ_INDEX_WIDTH-1:0] slot_col_q_index,

    // Issue broadcast
    output logic                           issue_row_valid,
    output row_cmd_e                       issue_row_cmd,
    output logic     [     RANK_WIDTH-1:0] issue_row_rank,
    output logic     [    GROUP_WIDTH-1:0] issue_row_group,
    output logic     [BANK_ADDR_WIDTH-1:0] issue_row_bank,
    output logic     [      ROW_WIDTH-1:0] issue_row_row,
    output logic     [          BANKS-1:0] issue_row_banks,
    output logic                           issue_row_queued,
    output logic                           issue_row_write,
    output logic     [ RQ_INDEX_WIDTH-1:0] issue_row_index,
    output logic                           issue_row_vrr,
    output logic                           issue_maint_hs,
    output logic                           issue_col_valid,
    output col_cmd_e                       issue_col_cmd,
    output logic     [     RANK_WIDTH-1:0] issue_col_rank,
    output logic     [    GROUP_WIDTH-1:0] issue_col_group,
    output logic     [BANK_ADDR_WIDTH-1:0] issue_col_bank,
    output logic     [      COL_WIDTH-1:0] issue_col_col,
    output logic     [      TAG_WIDTH-1:0] issue_col_tag,
    output logic                           issue_col_write,
    output logic     [ RQ_INDEX_WIDTH-1:0] issue_col_index,
    output logic                           issue_col_auto_pre
);

  crn_sched_slot_if slot_bus ();
  crn_sched_issue_if issue_bus ();

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------
  assign slot_bus.row_load   = slot_row_load;
  assign slot_bus.row_cmd    = slot_row_cmd;
  assign slot_bus.row_rank   = slot_row_rank;
  assign slot_bus.row_group  = slot_row_group;
  assign slot_bus.row_bank   = slot_row_bank;
  assign slot_bus.row_row    = slot_row_row;
  assign slot_bus.row_banks  = slot_row_banks;
  assign slot_bus.row_queued = slot_row_queued;
  assign slot_bus.row_write  = slot_row_write;
  assign slot_bus.row_index  = slot_row_index;
  assign slot_bus.row_vrr    = slot_row_vrr;
  assign slot_bus.row_hs     = slot_row_hs;
  assign slot_bus.act_select = slot_act_select;
  assign slot_bus.col_load   = slot_col_load;
  assign slot_bus.col_cmd    = slot_col_cmd;
  assign slot_bus.col_rank   = slot_col_rank;
  assign slot_bus.col_group  = slot_col_group;
  assign slot_bus.col_bank   = slot_col_bank;
  assign slot_bus.col_col    = slot_col_col;
  assign slot_bus.col_tag    = slot_col_tag;
  assign slot_bus.col_write  = slot_col_write;
  assign slot_bus.col_index  = slot_col_index;

  assign slot_row_q_valid    = slot_bus.row_q_valid;
  assign slot_row_q_cmd      = slot_bus.row_q_cmd;
  assign slot_row_q_rank     = slot_bus.row_q_rank;
  assign slot_row_q_banks    = slot_bus.row_q_banks;
  assign slot_row_q_queued   = slot_bus.row_q_queued;
  assign slot_row_q_write    = slot_bus.row_q_write;
  assign slot_row_q_index    = slot_bus.row_q_index;
  assign slot_col_q_valid    = slot_bus.col_q_valid;
  assign slot_col_q_rank     = slot_bus.col_q_rank;
  assign slot_col_q_banks    = slot_bus.col_q_banks;
  assign slot_col_q_write    = slot_bus.col_q_write;
  assign slot_col_q_index    = slot_bus.col_q_index;

  // ---------------------------------------------------------------------------
  // Issue broadcast
  // ---------------------------------------------------------------------------
  assign issue_row_valid     = issue_bus.row_valid;
  assign issue_row_cmd       = issue_bus.row_cmd;
  assign issue_row_rank      = issue_bus.row_rank;
  assign issue_row_group     = issue_bus.row_group;
  assign issue_row_bank      = issue_bus.row_bank;
  assign issue_row_row       = issue_bus.row_row;
  assign issue_row_banks     = issue_bus.row_banks;
  assign issue_row_queued    = issue_bus.row_queued;
  assign issue_row_write     = issue_bus.row_write;
  assign issue_row_index     = issue_bus.row_index;
  assign issue_row_vrr       = issue_bus.row_vrr;
  assign issue_maint_hs      = issue_bus.maint_hs;
  assign issue_col_valid     = issue_bus.col_valid;
  assign issue_col_cmd       = issue_bus.col_cmd;
  assign issue_col_rank      = issue_bus.col_rank;
  assign issue_col_group     = issue_bus.col_group;
  assign issue_col_bank      = issue_bus.col_bank;
  assign issue_col_col       = issue_bus.col_col;
  assign issue_col_tag       = issue_bus.col_tag;
  assign issue_col_write     = issue_bus.col_write;
  assign issue_col_index     = issue_bus.col_index;
  assign issue_col_auto_pre  = issue_bus.col_auto_pre;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  crn_sched_issue u_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .blocked    (blocked),
      .maint_valid(maint_valid),
      .maint_cmd  (maint_cmd),
      .maint_rank (maint_rank),
      .maint_banks(maint_banks),
      .maint_row  (maint_row),
      .maint_ready(maint_ready),
      .row_valid  (row_valid),
      .row_cmd    (row_cmd),
      .row_rank   (row_rank),
      .row_group  (row_group),
      .row_bank   (row_bank),
      .row_row    (row_row),
      .col_valid  (col_valid),
      .col_cmd    (col_cmd),
      .col_rank   (col_rank),
      .col_group  (col_group),
      .col_bank   (col_bank),
      .col_col    (col_col),
      .col_tag    (col_tag),
      .act_valid  (act_valid),
      .act_rank   (act_rank),
      .act_bank   (act_bank),
      .act_row    (act_row),
      .slot       (slot_bus),
      .issue      (issue_bus)
  );

endmodule
