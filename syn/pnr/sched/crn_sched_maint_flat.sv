// =============================================================================
// crn_sched_maint_flat.sv : maintenance unit with flat ports for layout
// =============================================================================

module crn_sched_maint_flat
  import crn_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Maintenance request
    input logic                  maint_valid,
    input logic                  maint_urgent,
    input logic [           2:0] maint_cmd,
    input logic [RANK_WIDTH-1:0] maint_rank,
    input logic [     BANKS-1:0] maint_banks,
    input logic [ ROW_WIDTH-1:0] maint_row,

    // Rank stop and next-cycle queued banks of both queues
    input logic [  NUM_RANKS-1:0] rank_stop_q,
    input logic [TOTAL_BANKS-1:0] read_queued_next,
    input logic [TOTAL_BANKS-1:0] write_queued_next,

    // Configuration
    input logic                    cfg_en,
    input logic                    cfg_page_close,
    input logic    [NUM_RANKS-1:0] cfg_rank_en,
    input timing_t                 cfg_timing,
    input policy_t                 cfg_policy,

    // Bank table
    input logic [TOTAL_BANKS-1:0]                   bank_open,
    input logic [TOTAL_BANKS-1:0][   ROW_WIDTH-1:0] bank_open_row,
    input logic [  NUM_RANKS-1:0]                   bank_unknown,
    input logic [TOTAL_BANKS-1:0]                   bank_act_ready,
    input logic [TOTAL_BANKS-1:0]                   bank_pre_ready,
    input logic [TOTAL_BANKS-1:0]                   bank_rd_ready,
    input logic [TOTAL_BANKS-1:0]                   bank_wr_ready,
    input logic [TOTAL_BANKS-1:0]                   bank_idle,
    input logic [TOTAL_BANKS-1:0]                   bank_timeout,
    input logic [TOTAL_BANKS-1:0]                   bank_rd_ready_no_switch,
    input logic [TOTAL_BANKS-1:0]                   bank_wr_ready_no_switch,
    input logic [  NUM_RANKS-1:0]                   bank_rank_pre_ready,
    input logic [  NUM_RANKS-1:0]                   bank_rank_idle,
    input logic [  NUM_RANKS-1:0][REFRESH_SETS-1:0] bank_set_pre_ready,
    input logic [  NUM_RANKS-1:0][REFRESH_SETS-1:0] bank_set_idle,

    // Issue broadcast
    input logic                           issue_row_valid,
    input row_cmd_e                       issue_row_cmd,
    input logic     [     RANK_WIDTH-1:0] issue_row_rank,
    input logic     [    GROUP_WIDTH-1:0] issue_row_group,
    input logic     [BANK_ADDR_WIDTH-1:0] issue_row_bank,
    input logic     [      ROW_WIDTH-1:0] issue_row_row,
    input logic     [          BANKS-1:0] issue_row_banks,
    input logic                           issue_row_queued,
    input logic                           issue_row_write,
    input logic     [ RQ_INDEX_WIDTH-1:0] issue_row_index,
    input logic                           issue_row_vrr,
    input logic                           issue_maint_hs,
    input logic                           issue_col_valid,
    input col_cmd_e                       issue_col_cmd,
    input logic     [     RANK_WIDTH-1:0] issue_col_rank,
    input logic     [    GROUP_WIDTH-1:0] issue_col_group,
    input logic     [BANK_ADDR_WIDTH-1:0] issue_col_bank,
    input logic     [      COL_WIDTH-1:0] issue_col_col,
    input logic     [      TAG_WIDTH-1:0] issue_col_tag,
    input logic                           issue_col_write,
    input logic     [ RQ_INDEX_WIDTH-1:0] issue_col_index,
    input logic                           issue_col_auto_pre,

    // Holds and row-slot candidate
    output logic     [    TOTAL_BANKS-1:0] maint_held,
    output logic                           maint_cand_valid,
    output row_cmd_e                       maint_cand_cmd,
    output logic     [     RANK_WIDTH-1:0] maint_cand_rank,
    output logic     [    GROUP_WIDTH-1:0] maint_cand_group,
    output logic     [BANK_ADDR_WIDTH-1:0] maint_cand_bank,
    output logic     [      ROW_WIDTH-1:0] maint_cand_row,
    output logic     [          BANKS-1:0] maint_cand_banks,
    output logic                           maint_cand_hs,
    output logic                           maint_cand_vrr,
    output logic                           maint_cand_vrr_close,

    // Status
    input  logic                  stat_write_mode,
    output logic                  stat_vrr_open,
    output logic                  stat_urgent_late,
    output logic                  stat_maint_rank_off,
    output logic [RANK_WIDTH-1:0] stat_maint_rank
);

  crn_sched_cfg_if cfg_bus ();
  crn_sched_bank_if bank_bus ();
  crn_sched_issue_if issue_bus ();
  crn_sched_maint_if maint_bus ();
  crn_sched_stat_if stat_bus ();

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  assign cfg_bus.en                  = cfg_en;
  assign cfg_bus.page_close          = cfg_page_close;
  assign cfg_bus.rank_en             = cfg_rank_en;
  assign cfg_bus.timing              = cfg_timing;
  assign cfg_bus.policy              = cfg_policy;

  // ---------------------------------------------------------------------------
  // Bank table
  // ---------------------------------------------------------------------------
  assign bank_bus.open               = bank_open;
  assign bank_bus.open_row           = bank_open_row;
  assign bank_bus.unknown            = bank_unknown;
  assign bank_bus.act_ready          = bank_act_ready;
  assign bank_bus.pre_ready          = bank_pre_ready;
  assign bank_bus.rd_ready           = bank_rd_ready;
  assign bank_bus.wr_ready           = bank_wr_ready;
  assign bank_bus.idle               = bank_idle;
  assign bank_bus.timeout            = bank_timeout;
  assign bank_bus.rd_ready_no_switch = bank_rd_ready_no_switch;
  assign bank_bus.wr_ready_no_switch = bank_wr_ready_no_switch;
  assign bank_bus.rank_pre_ready     = bank_rank_pre_ready;
  assign bank_bus.rank_idle          = bank_rank_idle;
  assign bank_bus.set_pre_ready      = bank_set_pre_ready;
  assign bank_bus.set_idle           = bank_set_idle;

  // ---------------------------------------------------------------------------
  // Issue broadcast
  // ---------------------------------------------------------------------------
  assign issue_bus.row_valid         = issue_row_valid;
  assign issue_bus.row_cmd           = issue_row_cmd;
  assign issue_bus.row_rank          = issue_row_rank;
  assign issue_bus.row_group         = issue_row_group;
  assign issue_bus.row_bank          = issue_row_bank;
  assign issue_bus.row_row           = issue_row_row;
  assign issue_bus.row_banks         = issue_row_banks;
  assign issue_bus.row_queued        = issue_row_queued;
  assign issue_bus.row_write         = issue_row_write;
  assign issue_bus.row_index         = issue_row_index;
  assign issue_bus.row_vrr           = issue_row_vrr;
  assign issue_bus.maint_hs          = issue_maint_hs;
  assign issue_bus.col_valid         = issue_col_valid;
  assign issue_bus.col_cmd           = issue_col_cmd;
  assign issue_bus.col_rank          = issue_col_rank;
  assign issue_bus.col_group         = issue_col_group;
  assign issue_bus.col_bank          = issue_col_bank;
  assign issue_bus.col_col           = issue_col_col;
  assign issue_bus.col_tag           = issue_col_tag;
  assign issue_bus.col_write         = issue_col_write;
  assign issue_bus.col_index         = issue_col_index;
  assign issue_bus.col_auto_pre      = issue_col_auto_pre;

  // ---------------------------------------------------------------------------
  // Maintenance candidate and status
  // ---------------------------------------------------------------------------
  assign maint_held                  = maint_bus.held;
  assign maint_cand_valid            = maint_bus.cand_valid;
  assign maint_cand_cmd              = maint_bus.cand_cmd;
  assign maint_cand_rank             = maint_bus.cand_rank;
  assign maint_cand_group            = maint_bus.cand_group;
  assign maint_cand_bank             = maint_bus.cand_bank;
  assign maint_cand_row              = maint_bus.cand_row;
  assign maint_cand_banks            = maint_bus.cand_banks;
  assign maint_cand_hs               = maint_bus.cand_hs;
  assign maint_cand_vrr              = maint_bus.cand_vrr;
  assign maint_cand_vrr_close        = maint_bus.cand_vrr_close;

  assign stat_bus.write_mode         = stat_write_mode;

  assign stat_vrr_open               = stat_bus.vrr_open;
  assign stat_urgent_late            = stat_bus.urgent_late;
  assign stat_maint_rank_off         = stat_bus.maint_rank_off;
  assign stat_maint_rank             = stat_bus.maint_rank;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  crn_sched_maint u_maint (
      .clk              (clk),
      .rst_n            (rst_n),
      .maint_valid      (maint_valid),
      .maint_urgent     (maint_urgent),
      .maint_cmd        (maint_cmd),
      .maint_rank       (maint_rank),
      .maint_banks      (maint_banks),
      .maint_row        (maint_row),
      .rank_stop_q      (rank_stop_q),
      .read_queued_next (read_queued_next),
      .write_queued_next(write_queued_next),
      .cfg              (cfg_bus),
      .bank             (bank_bus),
      .issue            (issue_bus),
      .maint            (maint_bus),
      .stat             (stat_bus)
  );

endmodule
