// =============================================================================
// crn_sched_regs_flat.sv : register unit with flat ports for layout
// =============================================================================

module crn_sched_regs_flat
  import crn_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                        psel,
    input  logic                        penable,
    input  logic                        pwrite,
    input  logic [  APB_ADDR_WIDTH-1:0] paddr,
    input  logic [  APB_DATA_WIDTH-1:0] pwdata,
    input  logic [APB_DATA_WIDTH/8-1:0] pstrb,
    input  logic [                 2:0] pprot,
    output logic [  APB_DATA_WIDTH-1:0] prdata,
    output logic                        pready,
    output logic                        pslverr,

    // Interrupt
    output logic irq,

    // Configuration
    output logic                    cfg_en,
    output logic                    cfg_page_close,
    output logic    [NUM_RANKS-1:0] cfg_rank_en,
    output timing_t                 cfg_timing,
    output policy_t                 cfg_policy,

    // Status
    input logic [RQ_COUNT_WIDTH-1:0]                 stat_rq_count,
    input logic [WQ_COUNT_WIDTH-1:0]                 stat_wq_count,
    input logic [               1:0]                 stat_alloc_hit,
    input logic [               1:0]                 stat_alloc_miss,
    input logic [               1:0]                 stat_alloc_conflict,
    input logic                                      stat_write_mode,
    input logic                                      stat_idle,
    input logic [     NUM_RANKS-1:0]                 stat_rank_closed,
    input logic [               1:0]                 stat_drop,
    input logic [               1:0][RANK_WIDTH-1:0] stat_drop_rank,
    input logic [               1:0][ TAG_WIDTH-1:0] stat_drop_tag,
    input logic                                      stat_urgent_late,
    input logic                                      stat_maint_rank_off,
    input logic [    RANK_WIDTH-1:0]                 stat_maint_rank,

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
    input logic                           issue_col_auto_pre
);

  crn_sched_cfg_if cfg_bus ();
  crn_sched_stat_if stat_bus ();
  crn_sched_issue_if issue_bus ();

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  assign cfg_en                  = cfg_bus.en;
  assign cfg_page_close          = cfg_bus.page_close;
  assign cfg_rank_en             = cfg_bus.rank_en;
  assign cfg_timing              = cfg_bus.timing;
  assign cfg_policy              = cfg_bus.policy;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign stat_bus.rq_count       = stat_rq_count;
  assign stat_bus.wq_count       = stat_wq_count;
  assign stat_bus.alloc_hit      = stat_alloc_hit;
  assign stat_bus.alloc_miss     = stat_alloc_miss;
  assign stat_bus.alloc_conflict = stat_alloc_conflict;
  assign stat_bus.write_mode     = stat_write_mode;
  assign stat_bus.idle           = stat_idle;
  assign stat_bus.rank_closed    = stat_rank_closed;
  assign stat_bus.drop           = stat_drop;
  assign stat_bus.drop_rank[0]   = stat_drop_rank[0];
  assign stat_bus.drop_rank[1]   = stat_drop_rank[1];
  assign stat_bus.drop_tag[0]    = stat_drop_tag[0];
  assign stat_bus.drop_tag[1]    = stat_drop_tag[1];
  assign stat_bus.urgent_late    = stat_urgent_late;
  assign stat_bus.maint_rank_off = stat_maint_rank_off;
  assign stat_bus.maint_rank     = stat_maint_rank;

  // ---------------------------------------------------------------------------
  // Issue broadcast
  // ---------------------------------------------------------------------------
  assign issue_bus.row_valid     = issue_row_valid;
  assign issue_bus.row_cmd       = issue_row_cmd;
  assign issue_bus.row_rank      = issue_row_rank;
  assign issue_bus.row_group     = issue_row_group;
  assign issue_bus.row_bank      = issue_row_bank;
  assign issue_bus.row_row       = issue_row_row;
  assign issue_bus.row_banks     = issue_row_banks;
  assign issue_bus.row_queued    = issue_row_queued;
  assign issue_bus.row_write     = issue_row_write;
  assign issue_bus.row_index     = issue_row_index;
  assign issue_bus.row_vrr       = issue_row_vrr;
  assign issue_bus.maint_hs      = issue_maint_hs;
  assign issue_bus.col_valid     = issue_col_valid;
  assign issue_bus.col_cmd       = issue_col_cmd;
  assign issue_bus.col_rank      = issue_col_rank;
  assign issue_bus.col_group     = issue_col_group;
  assign issue_bus.col_bank      = issue_col_bank;
  assign issue_bus.col_col       = issue_col_col;
  assign issue_bus.col_tag       = issue_col_tag;
  assign issue_bus.col_write     = issue_col_write;
  assign issue_bus.col_index     = issue_col_index;
  assign issue_bus.col_auto_pre  = issue_col_auto_pre;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  crn_sched_regs u_regs (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq),
      .cfg    (cfg_bus),
      .stat   (stat_bus),
      .issue  (issue_bus)
  );

endmodule
