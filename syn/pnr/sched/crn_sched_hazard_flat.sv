// =============================================================================
// crn_sched_hazard_flat.sv : hazard unit with flat ports for layout
// =============================================================================

module crn_sched_hazard_flat
  import crn_sched_pkg::*;
#(
    localparam int ADDRESS_WIDTH = $bits(req_t) - TAG_WIDTH
) (
    // Request handshakes
    input logic rd_hs,
    input req_t rd_req,
    input logic wr_hs,
    input req_t wr_req,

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

    // Read queue allocation
    output logic                                               rq_valid,
    output req_t                                               rq_req,
    output logic       [      RQ_DEPTH-1:0]                    rq_dep_rd,
    output logic       [      WQ_DEPTH-1:0]                    rq_dep_wr,
    output row_state_e                                         rq_row_state,
    input  logic       [RQ_INDEX_WIDTH-1:0]                    rq_free_index,
    input  logic       [      RQ_DEPTH-1:0]                    rq_entry_valid,
    input  logic       [      RQ_DEPTH-1:0][ADDRESS_WIDTH-1:0] rq_entry_address,

    // Write queue allocation
    output logic                                               wq_valid,
    output req_t                                               wq_req,
    output logic       [      RQ_DEPTH-1:0]                    wq_dep_rd,
    output logic       [      WQ_DEPTH-1:0]                    wq_dep_wr,
    output row_state_e                                         wq_row_state,
    input  logic       [WQ_INDEX_WIDTH-1:0]                    wq_free_index,
    input  logic       [      WQ_DEPTH-1:0]                    wq_entry_valid,
    input  logic       [      WQ_DEPTH-1:0][ADDRESS_WIDTH-1:0] wq_entry_address,

    // Status
    output logic [1:0] stat_alloc_hit,
    output logic [1:0] stat_alloc_miss,
    output logic [1:0] stat_alloc_conflict
);

  crn_sched_cfg_if cfg_bus ();
  crn_sched_bank_if bank_bus ();
  crn_sched_issue_if issue_bus ();
  crn_sched_alloc_if #(.DEPTH(RQ_DEPTH)) rq_alloc ();
  crn_sched_alloc_if #(.DEPTH(WQ_DEPTH)) wq_alloc ();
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
  // Queues
  // ---------------------------------------------------------------------------
  assign rq_valid                    = rq_alloc.valid;
  assign rq_req                      = rq_alloc.req;
  assign rq_dep_rd                   = rq_alloc.dep_rd;
  assign rq_dep_wr                   = rq_alloc.dep_wr;
  assign rq_row_state                = rq_alloc.row_state;
  assign rq_alloc.free_index         = rq_free_index;
  assign rq_alloc.entry_valid        = rq_entry_valid;
  assign rq_alloc.entry_address      = rq_entry_address;

  assign wq_valid                    = wq_alloc.valid;
  assign wq_req                      = wq_alloc.req;
  assign wq_dep_rd                   = wq_alloc.dep_rd;
  assign wq_dep_wr                   = wq_alloc.dep_wr;
  assign wq_row_state                = wq_alloc.row_state;
  assign wq_alloc.free_index         = wq_free_index;
  assign wq_alloc.entry_valid        = wq_entry_valid;
  assign wq_alloc.entry_address      = wq_entry_address;

  assign stat_alloc_hit              = stat_bus.alloc_hit;
  assign stat_alloc_miss             = stat_bus.alloc_miss;
  assign stat_alloc_conflict         = stat_bus.alloc_conflict;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  crn_sched_hazard u_hazard (
      .rd_hs (rd_hs),
      .rd_req(rd_req),
      .wr_hs (wr_hs),
      .wr_req(wr_req),
      .cfg   (cfg_bus),
      .bank  (bank_bus),
      .issue (issue_bus),
      .rq    (rq_alloc),
      .wq    (wq_alloc),
      .stat  (stat_bus)
  );

endmodule
