// =============================================================================
// crn_sched_cand_if.sv : queue candidates and pick masks of one queue
// =============================================================================

interface crn_sched_cand_if #(
    parameter int DEPTH = 32
);
  import crn_sched_pkg::*;

  localparam int INDEX_WIDTH = $clog2(DEPTH);
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

  // Oldest ready eligible hit, for the column slot
  logic                       col_valid;
  logic [    INDEX_WIDTH-1:0] col_index;
  logic [     RANK_WIDTH-1:0] col_rank;
  logic [    GROUP_WIDTH-1:0] col_group;
  logic [BANK_ADDR_WIDTH-1:0] col_bank;
  logic [      COL_WIDTH-1:0] col_col;
  logic [      TAG_WIDTH-1:0] col_tag;
  logic                       col_other_hit;

  // Oldest ready eligible ACT or PRE, for the row slot
  logic                       row_valid;
  logic                       row_act;
  logic [    INDEX_WIDTH-1:0] row_index;
  logic [     RANK_WIDTH-1:0] row_rank;
  logic [    GROUP_WIDTH-1:0] row_group;
  logic [BANK_ADDR_WIDTH-1:0] row_bank;
  logic [      ROW_WIDTH-1:0] row_row;
  logic [          BANKS-1:0] row_banks;

  // Summaries for the policy, the bank table and the top
  logic                       elig_any;
  logic                       aged;
  logic [    TOTAL_BANKS-1:0] elig_hit_banks;
  logic [    TOTAL_BANKS-1:0] elig_miss_banks;
  logic [    TOTAL_BANKS-1:0] hit_banks;
  logic [    TOTAL_BANKS-1:0] queued_banks;
  logic [    TOTAL_BANKS-1:0] queued_banks_next;
  logic [    COUNT_WIDTH-1:0] count;

  // From the pick: the other queue's hits and the masks
  logic [    TOTAL_BANKS-1:0] other_hit_banks;
  logic [    TOTAL_BANKS-1:0] inelig_banks;
  logic [    TOTAL_BANKS-1:0] cap_banks;
  logic [    TOTAL_BANKS-1:0] pre_hold_banks;
  logic [    TOTAL_BANKS-1:0] block_col_banks;
  logic [    TOTAL_BANKS-1:0] block_row_banks;
  logic [    TOTAL_BANKS-1:0] block_act_banks;
  logic [          DEPTH-1:0] block_entries;

  modport queue(
      output col_valid,
      output col_index,
      output col_rank,
      output col_group,
      output col_bank,
      output col_col,
      output col_tag,
      output col_other_hit,
      output row_valid,
      output row_act,
      output row_index,
      output row_rank,
      output row_group,
      output row_bank,
      output row_row,
      output row_banks,
      output elig_any,
      output aged,
      output elig_hit_banks,
      output elig_miss_banks,
      output hit_banks,
      output queued_banks,
      output queued_banks_next,
      output count,
      input other_hit_banks,
      input inelig_banks,
      input cap_banks,
      input pre_hold_banks,
      input block_col_banks,
      input block_row_banks,
      input block_act_banks,
      input block_entries
  );

  modport pick(
      input col_valid,
      input col_index,
      input col_rank,
      input col_group,
      input col_bank,
      input col_col,
      input col_tag,
      input col_other_hit,
      input row_valid,
      input row_act,
      input row_index,
      input row_rank,
      input row_group,
      input row_bank,
      input row_row,
      input row_banks,
      input elig_any,
      input aged,
      input elig_hit_banks,
      input elig_miss_banks,
      input hit_banks,
      input queued_banks,
      input count,
      output other_hit_banks,
      output inelig_banks,
      output cap_banks,
      output pre_hold_banks,
      output block_col_banks,
      output block_row_banks,
      output block_act_banks,
      output block_entries
  );
endinterface
