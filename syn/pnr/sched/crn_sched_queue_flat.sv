// =============================================================================
// crn_sched_queue_flat.sv : request queue with flat ports for layout
// =============================================================================

module crn_sched_queue_flat
  import crn_sched_pkg::*;
#(
    parameter  int DEPTH         = RQ_DEPTH,
    parameter  bit WRITE         = 1'b0,
    localparam int INDEX_WIDTH   = $clog2(DEPTH),
    localparam int COUNT_WIDTH   = $clog2(DEPTH + 1),
    localparam int ADDRESS_WIDTH = $bits(req_t) - TAG_WIDTH
) (
    input logic clk,
    input logic rst_n,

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

    // Allocation
    input  logic                                            alloc_valid,
    input  req_t                                            alloc_req,
    input  logic       [   RQ_DEPTH-1:0]                    alloc_dep_rd,
    input  logic       [   WQ_DEPTH-1:0]                    alloc_dep_wr,
    input  row_state_e                                      alloc_row_state,
    output logic       [INDEX_WIDTH-1:0]                    alloc_free_index,
    output logic       [      DEPTH-1:0]                    alloc_entry_valid,
    output logic       [      DEPTH-1:0][ADDRESS_WIDTH-1:0] alloc_entry_address,

    // Candidates and summaries
    output logic                       cand_col_valid,
    output logic [    INDEX_WIDTH-1:0] cand_col_index,
    output logic [     RANK_WIDTH-1:0] cand_col_rank,
    output logic [    GROUP_WIDTH-1:0] cand_col_group,
    output logic [BANK_ADDR_WIDTH-1:0] cand_col_bank,
    output logic [      COL_WIDTH-1:0] cand_col_col,
    output logic [      TAG_WIDTH-1:0] cand_col_tag,
    output logic                       cand_col_other_hit,
    output logic                       cand_row_valid,
    output logic                       cand_row_act,
    output logic [    INDEX_WIDTH-1:0] cand_row_index,
    output logic [     RANK_WIDTH-1:0] cand_row_rank,
    output logic [    GROUP_WIDTH-1:0] cand_row_group,
    output logic [BANK_ADDR_WIDTH-1:0] cand_row_bank,
    output logic [      ROW_WIDTH-1:0] cand_row_row,
    output logic [          BANKS-1:0] cand_row_banks,
    output logic                       cand_elig_any,
    output logic                       cand_aged,
    output logic [    TOTAL_BANKS-1:0] cand_elig_hit_banks,
    output logic [    TOTAL_BANKS-1:0] cand_elig_miss_banks,
    output logic [    TOTAL_BANKS-1:0] cand_hit_banks,
    output logic [    TOTAL_BANKS-1:0] cand_queued_banks,
    output logic [    TOTAL_BANKS-1:0] cand_queued_banks_next,
    output logic [    COUNT_WIDTH-1:0] cand_count,

    // Masks from the pick
    input logic [TOTAL_BANKS-1:0] cand_other_hit_banks,
    input logic [TOTAL_BANKS-1:0] cand_inelig_banks,
    input logic [TOTAL_BANKS-1:0] cand_cap_banks,
    input logic [TOTAL_BANKS-1:0] cand_pre_hold_banks,
    input logic [TOTAL_BANKS-1:0] cand_block_col_banks,
    input logic [TOTAL_BANKS-1:0] cand_block_row_banks,
    input logic [TOTAL_BANKS-1:0] cand_block_act_banks,
    input logic [      DEPTH-1:0] cand_block_entries
);

  crn_sched_cfg_if cfg_bus ();
  crn_sched_bank_if bank_bus ();
  crn_sched_issue_if issue_bus ();
  crn_sched_alloc_if #(.DEPTH(DEPTH)) alloc_bus ();
  crn_sched_cand_if #(.DEPTH(DEPTH)) cand_bus ();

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
  // Allocation
  // ---------------------------------------------------------------------------
  assign alloc_bus.valid             = alloc_valid;
  assign alloc_bus.req               = alloc_req;
  assign alloc_bus.dep_rd            = alloc_dep_rd;
  assign alloc_bus.dep_wr            = alloc_dep_wr;
  assign alloc_bus.row_state         = alloc_row_state;

  assign alloc_free_index            = alloc_bus.free_index;
  assign alloc_entry_valid           = alloc_bus.entry_valid;
  assign alloc_entry_address         = alloc_bus.entry_address;

  // ---------------------------------------------------------------------------
  // Candidates
  // ---------------------------------------------------------------------------
  assign cand_col_valid              = cand_bus.col_valid;
  assign cand_col_index              = cand_bus.col_index;
  assign cand_col_rank               = cand_bus.col_rank;
  assign cand_col_group              = cand_bus.col_group;
  assign cand_col_bank               = cand_bus.col_bank;
  assign cand_col_col                = cand_bus.col_col;
  assign cand_col_tag                = cand_bus.col_tag;
  assign cand_col_other_hit          = cand_bus.col_other_hit;
  assign cand_row_valid              = cand_bus.row_valid;
  assign cand_row_act                = cand_bus.row_act;
  assign cand_row_index              = cand_bus.row_index;
  assign cand_row_rank               = cand_bus.row_rank;
  assign cand_row_group              = cand_bus.row_group;
  assign cand_row_bank               = cand_bus.row_bank;
  assign cand_row_row                = cand_bus.row_row;
  assign cand_row_banks              = cand_bus.row_banks;
  assign cand_elig_any               = cand_bus.elig_any;
  assign cand_aged                   = cand_bus.aged;
  assign cand_elig_hit_banks         = cand_bus.elig_hit_banks;
  assign cand_elig_miss_banks        = cand_bus.elig_miss_banks;
  assign cand_hit_banks              = cand_bus.hit_banks;
  assign cand_queued_banks           = cand_bus.queued_banks;
  assign cand_queued_banks_next      = cand_bus.queued_banks_next;
  assign cand_count                  = cand_bus.count;

  assign cand_bus.other_hit_banks    = cand_other_hit_banks;
  assign cand_bus.inelig_banks       = cand_inelig_banks;
  assign cand_bus.cap_banks          = cand_cap_banks;
  assign cand_bus.pre_hold_banks     = cand_pre_hold_banks;
  assign cand_bus.block_col_banks    = cand_block_col_banks;
  assign cand_bus.block_row_banks    = cand_block_row_banks;
  assign cand_bus.block_act_banks    = cand_block_act_banks;
  assign cand_bus.block_entries      = cand_block_entries;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  crn_sched_queue #(
      .DEPTH(DEPTH),
      .WRITE(WRITE)
  ) u_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus),
      .bank (bank_bus),
      .issue(issue_bus),
      .alloc(alloc_bus),
      .cand (cand_bus)
  );

endmodule
