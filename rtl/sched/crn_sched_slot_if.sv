// =============================================================================
// crn_sched_slot_if.sv : picked commands and slot register contents
// =============================================================================

interface crn_sched_slot_if;
  import crn_sched_pkg::*;

  // Row-slot pick, loaded into the row register at the end of the cycle
  logic                       row_load;
  row_cmd_e                   row_cmd;
  logic [RANK_WIDTH-1:0]      row_rank;
  logic [GROUP_WIDTH-1:0]     row_group;
  logic [BANK_ADDR_WIDTH-1:0] row_bank;
  logic [ROW_WIDTH-1:0]       row_row;
  logic [BANKS-1:0]           row_banks;
  logic                       row_queued;
  logic                       row_write;
  logic [RQ_INDEX_WIDTH-1:0]  row_index;
  logic                       row_vrr;
  logic                       row_hs;

  // Bank of the queued row source if it is an ACT, one-hot over all ranks,
  // whether or not the row slot takes it
  logic [TOTAL_BANKS-1:0]     act_select;

  // Column-slot pick
  logic                       col_load;
  col_cmd_e                   col_cmd;
  logic [RANK_WIDTH-1:0]      col_rank;
  logic [GROUP_WIDTH-1:0]     col_group;
  logic [BANK_ADDR_WIDTH-1:0] col_bank;
  logic [COL_WIDTH-1:0]       col_col;
  logic [TAG_WIDTH-1:0]       col_tag;
  logic                       col_write;
  logic [RQ_INDEX_WIDTH-1:0]  col_index;

  // Slot registers as held in this cycle, before the late kill
  logic                       row_q_valid;
  row_cmd_e                   row_q_cmd;
  logic [RANK_WIDTH-1:0]      row_q_rank;
  logic [BANKS-1:0]           row_q_banks;
  logic                       row_q_queued;
  logic                       row_q_write;
  logic [RQ_INDEX_WIDTH-1:0]  row_q_index;
  logic                       col_q_valid;
  logic [RANK_WIDTH-1:0]      col_q_rank;
  logic [BANKS-1:0]           col_q_banks;
  logic                       col_q_write;
  logic [RQ_INDEX_WIDTH-1:0]  col_q_index;

  modport pick(
      output row_load,
      output row_cmd,
      output row_rank,
      output row_group,
      output row_bank,
      output row_row,
      output row_banks,
      output row_queued,
      output row_write,
      output row_index,
      output row_vrr,
      output row_hs,
      output act_select,
      output col_load,
      output col_cmd,
      output col_rank,
      output col_group,
      output col_bank,
      output col_col,
      output col_tag,
      output col_write,
      output col_index,
      input  row_q_valid,
      input  row_q_cmd,
      input  row_q_rank,
      input  row_q_banks,
      input  row_q_queued,
      input  row_q_write,
      input  row_q_index,
      input  col_q_valid,
      input  col_q_rank,
      input  col_q_banks,
      input  col_q_write,
      input  col_q_index
  );

  modport issue(
      input  row_load,
      input  row_cmd,
      input  row_rank,
      input  row_group,
      input  row_bank,
      input  row_row,
      input  row_banks,
      input  row_queued,
      input  row_write,
      input  row_index,
      input  row_vrr,
      input  row_hs,
      input  act_select,
      input  col_load,
      input  col_cmd,
      input  col_rank,
      input  col_group,
      input  col_bank,
      input  col_col,
      input  col_tag,
      input  col_write,
      input  col_index,
      output row_q_valid,
      output row_q_cmd,
      output row_q_rank,
      output row_q_banks,
      output row_q_queued,
      output row_q_write,
      output row_q_index,
      output col_q_valid,
      output col_q_rank,
      output col_q_banks,
      output col_q_write,
      output col_q_index
  );
endinterface
