// =============================================================================
// crn_sched_pick_flat.sv : pick with flat ports for layout
// =============================================================================

module crn_sched_pick_flat
  import crn_sched_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [TOTAL_BANKS-1:0] blocked_q,
    input logic [  NUM_RANKS-1:0] rank_stop_q,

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

    // Maintenance candidate and holds
    input logic     [    TOTAL_BANKS-1:0] maint_held,
    input logic                           maint_cand_valid,
    input row_cmd_e                       maint_cand_cmd,
    input logic     [     RANK_WIDTH-1:0] maint_cand_rank,
    input logic     [    GROUP_WIDTH-1:0] maint_cand_group,
    input logic     [BANK_ADDR_WIDTH-1:0] maint_cand_bank,
    input logic     [      ROW_WIDTH-1:0] maint_cand_row,
    input logic     [          BANKS-1:0] maint_cand_banks,
    input logic                           maint_cand_hs,
    input logic                           maint_cand_vrr,
    input logic                           maint_cand_vrr_close,

    // Read queue candidates
    input  logic                       rq_col_valid,
    input  logic [ RQ_INDEX_WIDTH-1:0] rq_col_index,
    input  logic [     RANK_WIDTH-1:0] rq_col_rank,
    input  logic [    GROUP_WIDTH-1:0] rq_col_group,
    input  logic [BANK_ADDR_WIDTH-1:0] rq_col_bank,
    input  logic [      COL_WIDTH-1:0] rq_col_col,
    input  logic [      TAG_WIDTH-1:0] rq_col_tag,
    input  logic                       rq_col_other_hit,
    input  logic                       rq_row_valid,
    input  logic                       rq_row_act,
    input  logic [ RQ_INDEX_WIDTH-1:0] rq_row_index,
    input  logic [     RANK_WIDTH-1:0] rq_row_rank,
    input  logic [    GROUP_WIDTH-1:0] rq_row_group,
    input  logic [BANK_ADDR_WIDTH-1:0] rq_row_bank,
    input  logic [      ROW_WIDTH-1:0] rq_row_row,
    input  logic [          BANKS-1:0] rq_row_banks,
    input  logic                       rq_elig_any,
    input  logic                       rq_aged,
    input  logic [    TOTAL_BANKS-1:0] rq_elig_hit_banks,
    input  logic [    TOTAL_BANKS-1:0] rq_elig_miss_banks,
    input  logic [    TOTAL_BANKS-1:0] rq_hit_banks,
    input  logic [    TOTAL_BANKS-1:0] rq_queued_banks,
    input  logic [ RQ_COUNT_WIDTH-1:0] rq_count,
    output logic [    TOTAL_BANKS-1:0] rq_other_hit_banks,
    output logic [    TOTAL_BANKS-1:0] rq_inelig_banks,
    output logic [    TOTAL_BANKS-1:0] rq_cap_banks,
    output logic [    TOTAL_BANKS-1:0] rq_pre_hold_banks,
    output logic [    TOTAL_BANKS-1:0] rq_block_col_banks,
    output logic [    TOTAL_BANKS-1:0] rq_block_row_banks,
    output logic [    TOTAL_BANKS-1:0] rq_block_act_banks,
    output logic [       RQ_DEPTH-1:0] rq_block_entries,

    // Write queue candidates
    input  logic                       wq_col_valid,
    input  logic [ WQ_INDEX_WIDTH-1:0] wq_col_index,
    input  logic [     RANK_WIDTH-1:0] wq_col_rank,
    input  logic [    GROUP_WIDTH-1:0] wq_col_group,
    input  logic [BANK_ADDR_WIDTH-1:0] wq_col_bank,
    input  logic [      COL_WIDTH-1:0] wq_col_col,
    input  logic [      TAG_WIDTH-1:0] wq_col_tag,
    input  logic                       wq_col_other_hit,
    input  logic                       wq_row_valid,
    input  logic                       wq_row_act,
    input  logic [ WQ_INDEX_WIDTH-1:0] wq_row_index,
    input  logic [     RANK_WIDTH-1:0] wq_row_rank,
    input  logic [    GROUP_WIDTH-1:0] wq_row_group,
    input  logic [BANK_ADDR_WIDTH-1:0] wq_row_bank,
    input  logic [      ROW_WIDTH-1:0] wq_row_row,
    input  logic [          BANKS-1:0] wq_row_banks,
    input  logic                       wq_elig_any,
    input  logic                       wq_aged,
    input  logic [    TOTAL_BANKS-1:0] wq_elig_hit_banks,
    input  logic [    TOTAL_BANKS-1:0] wq_elig_miss_banks,
    input  logic [    TOTAL_BANKS-1:0] wq_hit_banks,
    input  logic [    TOTAL_BANKS-1:0] wq_queued_banks,
    input  logic [ WQ_COUNT_WIDTH-1:0] wq_count,
    output logic [    TOTAL_BANKS-1:0] wq_other_hit_banks,
    output logic [    TOTAL_BANKS-1:0] wq_inelig_banks,
    output logic [    TOTAL_BANKS-1:0] wq_cap_banks,
    output logic [    TOTAL_BANKS-1:0] wq_pre_hold_banks,
    output logic [    TOTAL_BANKS-1:0] wq_block_col_banks,
    output logic [    TOTAL_BANKS-1:0] wq_block_row_banks,
    output logic [    TOTAL_BANKS-1:0] wq_block_act_banks,
    output logic [       WQ_DEPTH-1:0] wq_block_entries,

    // Slot picks
    output logic                           slot_row_load,
    output row_cmd_e                       slot_row_cmd,
    output logic     [     RANK_WIDTH-1:0] slot_row_rank,
    output logic     [    GROUP_WIDTH-1:0] slot_row_group,
    output logic     [BANK_ADDR_WIDTH-1:0] slot_row_bank,
    output logic     [      ROW_WIDTH-1:0] slot_row_row,
    output logic     [          BANKS-1:0] slot_row_banks,
    output logic                           slot_row_queued,
    output logic                           slot_row_write,
    output logic     [ RQ_INDEX_WIDTH-1:0] slot_row_index,
    output logic                           slot_row_vrr,
    output logic                           slot_row_hs,
    output logic     [    TOTAL_BANKS-1:0] slot_act_select,
    output logic                           slot_col_load,
    output col_cmd_e                       slot_col_cmd,
    output logic     [     RANK_WIDTH-1:0] slot_col_rank,
    output logic     [    GROUP_WIDTH-1:0] slot_col_group,
    output logic     [BANK_ADDR_WIDTH-1:0] slot_col_bank,
    output logic     [      COL_WIDTH-1:0] slot_col_col,
    output logic     [      TAG_WIDTH-1:0] slot_col_tag,
    output logic                           slot_col_write,
    output logic     [ RQ_INDEX_WIDTH-1:0] slot_col_index,

    // Slot registers
    input logic                          slot_row_q_valid,
    input row_cmd_e                      slot_row_q_cmd,
    input logic     [    RANK_WIDTH-1:0] slot_row_q_rank,
    input logic     [         BANKS-1:0] slot_row_q_banks,
    input logic                          slot_row_q_queued,
    input logic                          slot_row_q_write,
    input logic     [RQ_INDEX_WIDTH-1:0] slot_row_q_index,
    input logic                          slot_col_q_valid,
    input logic     [    RANK_WIDTH-1:0] slot_col_q_rank,
    input logic     [         BANKS-1:0] slot_col_q_banks,
    input logic                          slot_col_q_write,
    input logic     [RQ_INDEX_WIDTH-1:0] slot_col_q_index,

    // Status
    output logic stat_write_mode
);

  crn_sched_cfg_if cfg_bus ();
  crn_sched_bank_if bank_bus ();
  crn_sched_issue_if issue_bus ();
  crn_sched_maint_if maint_bus ();
  crn_sched_cand_if #(.DEPTH(RQ_DEPTH)) rq_cand ();
  crn_sched_cand_if #(.DEPTH(WQ_DEPTH)) wq_cand ();
  crn_sched_slot_if slot_bus ();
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
  // Maintenance
  // ---------------------------------------------------------------------------
  assign maint_bus.held              = maint_held;
  assign maint_bus.cand_valid        = maint_cand_valid;
  assign maint_bus.cand_cmd          = maint_cand_cmd;
  assign maint_bus.cand_rank         = maint_cand_rank;
  assign maint_bus.cand_group        = maint_cand_group;
  assign maint_bus.cand_bank         = maint_cand_bank;
  assign maint_bus.cand_row          = maint_cand_row;
  assign maint_bus.cand_banks        = maint_cand_banks;
  assign maint_bus.cand_hs           = maint_cand_hs;
  assign maint_bus.cand_vrr          = maint_cand_vrr;
  assign maint_bus.cand_vrr_close    = maint_cand_vrr_close;

  // ---------------------------------------------------------------------------
  // Read queue
  // ---------------------------------------------------------------------------
  assign rq_cand.col_valid           = rq_col_valid;
  assign rq_cand.col_index           = rq_col_index;
  assign rq_cand.col_rank            = rq_col_rank;
  assign rq_cand.col_group           = rq_col_group;
  assign rq_cand.col_bank            = rq_col_bank;
  assign rq_cand.col_col             = rq_col_col;
  assign rq_cand.col_tag             = rq_col_tag;
  assign rq_cand.col_other_hit       = rq_col_other_hit;
  assign rq_cand.row_valid           = rq_row_valid;
  assign rq_cand.row_act             = rq_row_act;
  assign rq_cand.row_index           = rq_row_index;
  assign rq_cand.row_rank            = rq_row_rank;
  assign rq_cand.row_group           = rq_row_group;
  assign rq_cand.row_bank            = rq_row_bank;
  assign rq_cand.row_row             = rq_row_row;
  assign rq_cand.row_banks           = rq_row_banks;
  assign rq_cand.elig_any            = rq_elig_any;
  assign rq_cand.aged                = rq_aged;
  assign rq_cand.elig_hit_banks      = rq_elig_hit_banks;
  assign rq_cand.elig_miss_banks     = rq_elig_miss_banks;
  assign rq_cand.hit_banks           = rq_hit_banks;
  assign rq_cand.queued_banks        = rq_queued_banks;
  assign rq_cand.count               = rq_count;

  assign rq_other_hit_banks          = rq_cand.other_hit_banks;
  assign rq_inelig_banks             = rq_cand.inelig_banks;
  assign rq_cap_banks                = rq_cand.cap_banks;
  assign rq_pre_hold_banks           = rq_cand.pre_hold_banks;
  assign rq_block_col_banks          = rq_cand.block_col_banks;
  assign rq_block_row_banks          = rq_cand.block_row_banks;
  assign rq_block_act_banks          = rq_cand.block_act_banks;
  assign rq_block_entries            = rq_cand.block_entries;

  // ---------------------------------------------------------------------------
  // Write queue
  // ---------------------------------------------------------------------------
  assign wq_cand.col_valid           = wq_col_valid;
  assign wq_cand.col_index           = wq_col_index;
  assign wq_cand.col_rank            = wq_col_rank;
  assign wq_cand.col_group           = wq_col_group;
  assign wq_cand.col_bank            = wq_col_bank;
  assign wq_cand.col_col             = wq_col_col;
  assign wq_cand.col_tag             = wq_col_tag;
  assign wq_cand.col_other_hit       = wq_col_other_hit;
  assign wq_cand.row_valid           = wq_row_valid;
  assign wq_cand.row_act             = wq_row_act;
  assign wq_cand.row_index           = wq_row_index;
  assign wq_cand.row_rank            = wq_row_rank;
  assign wq_cand.row_group           = wq_row_group;
  assign wq_cand.row_bank            = wq_row_bank;
  assign wq_cand.row_row             = wq_row_row;
  assign wq_cand.row_banks           = wq_row_banks;
  assign wq_cand.elig_any            = wq_elig_any;
  assign wq_cand.aged                = wq_aged;
  assign wq_cand.elig_hit_banks      = wq_elig_hit_banks;
  assign wq_cand.elig_miss_banks     = wq_elig_miss_banks;
  assign wq_cand.hit_banks           = wq_hit_banks;
  assign wq_cand.queued_banks        = wq_queued_banks;
  assign wq_cand.count               = wq_count;

  assign wq_other_hit_banks          = wq_cand.other_hit_banks;
  assign wq_inelig_banks             = wq_cand.inelig_banks;
  assign wq_cap_banks                = wq_cand.cap_banks;
  assign wq_pre_hold_banks           = wq_cand.pre_hold_banks;
  assign wq_block_col_banks          = wq_cand.block_col_banks;
  assign wq_block_row_banks          = wq_cand.block_row_banks;
  assign wq_block_act_banks          = wq_cand.block_act_banks;
  assign wq_block_entries            = wq_cand.block_entries;

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------
  assign slot_row_load               = slot_bus.row_load;
  assign slot_row_cmd                = slot_bus.row_cmd;
  assign slot_row_rank               = slot_bus.row_rank;
  assign slot_row_group              = slot_bus.row_group;
  assign slot_row_bank               = slot_bus.row_bank;
  assign slot_row_row                = slot_bus.row_row;
  assign slot_row_banks              = slot_bus.row_banks;
  assign slot_row_queued             = slot_bus.row_queued;
  assign slot_row_write              = slot_bus.row_write;
  assign slot_row_index              = slot_bus.row_index;
  assign slot_row_vrr                = slot_bus.row_vrr;
  assign slot_row_hs                 = slot_bus.row_hs;
  assign slot_act_select             = slot_bus.act_select;
  assign slot_col_load               = slot_bus.col_load;
  assign slot_col_cmd                = slot_bus.col_cmd;
  assign slot_col_rank               = slot_bus.col_rank;
  assign slot_col_group              = slot_bus.col_group;
  assign slot_col_bank               = slot_bus.col_bank;
  assign slot_col_col                = slot_bus.col_col;
  assign slot_col_tag                = slot_bus.col_tag;
  assign slot_col_write              = slot_bus.col_write;
  assign slot_col_index              = slot_bus.col_index;

  assign slot_bus.row_q_valid        = slot_row_q_valid;
  assign slot_bus.row_q_cmd          = slot_row_q_cmd;
  assign slot_bus.row_q_rank         = slot_row_q_rank;
  assign slot_bus.row_q_banks        = slot_row_q_banks;
  assign slot_bus.row_q_queued       = slot_row_q_queued;
  assign slot_bus.row_q_write        = slot_row_q_write;
  assign slot_bus.row_q_index        = slot_row_q_index;
  assign slot_bus.col_q_valid        = slot_col_q_valid;
  assign slot_bus.col_q_rank         = slot_col_q_rank;
  assign slot_bus.col_q_banks        = slot_col_q_banks;
  assign slot_bus.col_q_write        = slot_col_q_write;
  assign slot_bus.col_q_index        = slot_col_q_index;

  assign stat_write_mode             = stat_bus.write_mode;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  crn_sched_pick u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .blocked_q  (blocked_q),
      .rank_stop_q(rank_stop_q),
      .cfg        (cfg_bus),
      .bank       (bank_bus),
      .issue      (issue_bus),
      .maint      (maint_bus),
      .rq         (rq_cand),
      .wq         (wq_cand),
      .slot       (slot_bus),
      .stat       (stat_bus)
  );

endmodule
