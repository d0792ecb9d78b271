// =============================================================================
// crn_sched_pick.sv : mode, slot choice, hit cap and masks
// =============================================================================

module crn_sched_pick
  import crn_sched_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                   [TOTAL_BANKS-1:0] blocked_q,
    input logic                   [  NUM_RANKS-1:0] rank_stop_q,
          crn_sched_cfg_if.unit                     cfg,
          crn_sched_bank_if.unit                    bank,
          crn_sched_issue_if.unit                   issue,
          crn_sched_maint_if.pick                   maint,
          crn_sched_cand_if.pick                    rq,
          crn_sched_cand_if.pick                    wq,
          crn_sched_slot_if.pick                    slot,
          crn_sched_stat_if.pick                    stat
);

  localparam logic [BANKS-1:0] FIRST_BANK = 1;
  localparam int DRAIN_WIDTH = MARK_WIDTH;

  typedef logic [HIT_CAP_WIDTH-1:0] hit_count_t;

  // Lowest set bit by a tree of pairs, log2(TOTAL_BANKS) levels deep
  function automatic logic [FLAT_BANK_WIDTH-1:0] lowest(input logic [TOTAL_BANKS-1:0] set);
    logic                       any [FLAT_BANK_WIDTH+1][TOTAL_BANKS];
    logic [FLAT_BANK_WIDTH-1:0] step[FLAT_BANK_WIDTH+1][TOTAL_BANKS];
    for (int level = 0; level <= FLAT_BANK_WIDTH; level++) begin
      for (int n = 0; n < TOTAL_BANKS; n++) begin
        any[level][n]  = 1'b0;
        step[level][n] = '0;
      end
    end
    for (int n = 0; n < TOTAL_BANKS; n++) begin
      any[0][n] = set[n];
    end
    for (int level = 1; level <= FLAT_BANK_WIDTH; level++) begin
      for (int n = 0; n < (TOTAL_BANKS >> level); n++) begin
        any[level][n] = any[level-1][2*n] || any[level-1][2*n+1];
        step[level][n] = any[level-1][2*n] ? step[level-1][2*n]
            : (step[level-1][2*n+1] | FLAT_BANK_WIDTH'(1 << (level - 1)));
      end
    end
    return step[FLAT_BANK_WIDTH][0];
  endfunction

  // ---------------------------------------------------------------------------
  // Slot register masks
  // ---------------------------------------------------------------------------
  // Commands in the slot registers are issued in this cycle and are not yet
  // in the bank table's readiness, so their banks, the ACTs of a rank that
  // takes an ACT, REFsb or RFMsb, and every column command behind a column
  // command wait one cycle. A command dropped in its issue cycle still masks.
  logic                   row_q_act_rank;
  logic [TOTAL_BANKS-1:0] touched;
  logic [TOTAL_BANKS-1:0] act_rank_block;
  logic [  NUM_RANKS-1:0] rank_act_block;

  assign row_q_act_rank = slot.row_q_valid && ((slot.row_q_cmd == ROW_ACT)
      || (slot.row_q_cmd == ROW_REFSB) || (slot.row_q_cmd == ROW_RFMSB));

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_touched
    logic row_here;
    logic col_here;

    assign row_here = slot.row_q_valid && (slot.row_q_rank == RANK_WIDTH'(r));
    assign col_here = slot.col_q_valid && (slot.col_q_rank == RANK_WIDTH'(r));
    assign rank_act_block[r] = row_q_act_rank && (slot.row_q_rank == RANK_WIDTH'(r));
    assign touched[r*BANKS+:BANKS] = (row_here ? slot.row_q_banks : '0)
        | (col_here ? slot.col_q_banks : '0);
    assign act_rank_block[r*BANKS+:BANKS] = {BANKS{rank_act_block[r]}};
  end

  logic [RQ_DEPTH-1:0] rq_block_entries;
  logic [WQ_DEPTH-1:0] wq_block_entries;

  for (genvar i = 0; i < RQ_DEPTH; i++) begin : g_rq_block
    assign rq_block_entries[i] =
        (slot.row_q_valid && slot.row_q_queued && !slot.row_q_write
            && (slot.row_q_index == RQ_INDEX_WIDTH'(i)))
        || (slot.col_q_valid && !slot.col_q_write && (slot.col_q_index == RQ_INDEX_WIDTH'(i)));
  end

  for (genvar i = 0; i < WQ_DEPTH; i++) begin : g_wq_block
    assign wq_block_entries[i] =
        (slot.row_q_valid && slot.row_q_queued && slot.row_q_write
            && (slot.row_q_index == WQ_INDEX_WIDTH'(i)))
        || (slot.col_q_valid && slot.col_q_write && (slot.col_q_index == WQ_INDEX_WIDTH'(i)));
  end

  logic [TOTAL_BANKS-1:0] block_col;
  logic [TOTAL_BANKS-1:0] block_row;
  logic [TOTAL_BANKS-1:0] block_act;

  assign block_col = slot.col_q_valid ? '1 : touched;
  assign block_row = touched;
  assign block_act = touched | act_rank_block | blocked_q;

  // ---------------------------------------------------------------------------
  // Eligibility
  // ---------------------------------------------------------------------------
  logic [TOTAL_BANKS-1:0] inelig;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_inelig
    logic rank_off;

    assign rank_off = rank_stop_q[r] || !cfg.rank_en[r] || bank.unknown[r];
    assign inelig[r*BANKS+:BANKS] = maint.held[r*BANKS+:BANKS] | {BANKS{rank_off}};
  end

  // ---------------------------------------------------------------------------
  // Hit cap
  // ---------------------------------------------------------------------------
  // A column command counts against its bank's open row while an eligible
  // entry of either queue misses the bank; every ACT to the bank clears it.
  logic [    TOTAL_BANKS-1:0] capped;
  logic [    TOTAL_BANKS-1:0] miss_waiting;
  logic                       issue_act;
  logic                       issue_col;
  logic [FLAT_BANK_WIDTH-1:0] issue_row_flat;
  logic [FLAT_BANK_WIDTH-1:0] issue_col_flat;

  assign miss_waiting   = rq.elig_miss_banks | wq.elig_miss_banks;
  assign issue_act      = issue.row_valid && (issue.row_cmd == ROW_ACT);
  assign issue_col      = issue.col_valid;
  assign issue_row_flat = flat_bank(issue.row_rank, issue.row_group, issue.row_bank);
  assign issue_col_flat = flat_bank(issue.col_rank, issue.col_group, issue.col_bank);

  for (genvar b = 0; b < TOTAL_BANKS; b++) begin : g_hit_cap
    hit_count_t count_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (issue_act && (issue_row_flat == FLAT_BANK_WIDTH'(b))) begin
        count_q <= '0;
      end else if (issue_col && (issue_col_flat == FLAT_BANK_WIDTH'(b)) && miss_waiting[b]
                   && (count_q != '1)) begin
        count_q <= count_q + 1'b1;
      end
    end

    assign capped[b] = count_q >= cfg.policy.hit_cap;
  end

  // ---------------------------------------------------------------------------
  // Read and write modes
  // ---------------------------------------------------------------------------
  logic                   write_mode_q;
  logic                   read_issued_q;
  logic [DRAIN_WIDTH-1:0] drain_q;
  logic                   write_high;
  logic                   write_low;
  logic                   drained;
  logic                   to_write;
  logic                   to_read;
  logic                   issue_read;
  logic                   issue_write;

  assign issue_read = issue.col_valid && !issue.col_write;
  assign issue_write = issue.col_valid && issue.col_write;
  assign write_high = wq.count >= cfg.policy.wr_high;
  assign write_low = wq.count <= cfg.policy.wr_low;
  assign drained = drain_q >= cfg.policy.wr_min;

  assign to_write = !write_mode_q && wq.elig_any
      && ((read_issued_q && (write_high || wq.aged)) || !rq.elig_any);
  assign to_read = write_mode_q && rq.elig_any
      && ((drained && (write_low || rq.aged)) || !wq.elig_any);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_mode_q  <= 1'b0;
      read_issued_q <= 1'b0;
      drain_q       <= '0;
    end else begin
      if (to_write) begin
        write_mode_q <= 1'b1;
        drain_q      <= '0;
      end else if (to_read) begin
        write_mode_q  <= 1'b0;
        read_issued_q <= 1'b0;
      end else begin
        if (!write_mode_q && issue_read) begin
          read_issued_q <= 1'b1;
        end
        if (write_mode_q && issue_write && (drain_q != '1)) begin
          drain_q <= drain_q + 1'b1;
        end
      end
    end
  end

  assign stat.write_mode = write_mode_q;

  // ---------------------------------------------------------------------------
  // Queue masks
  // ---------------------------------------------------------------------------
  // Capped hits are not eligible, so the current mode's eligible hits alone
  // hold back a PRE for a miss.
  logic [TOTAL_BANKS-1:0] pre_hold;

  assign pre_hold           = (write_mode_q ? wq.elig_hit_banks : rq.elig_hit_banks) & ~capped;

  assign rq.other_hit_banks = wq.hit_banks;
  assign rq.inelig_banks    = inelig;
  assign rq.cap_banks       = capped;
  assign rq.pre_hold_banks  = pre_hold;
  assign rq.block_col_banks = block_col;
  assign rq.block_row_banks = block_row;
  assign rq.block_act_banks = block_act;
  assign rq.block_entries   = rq_block_entries;

  assign wq.other_hit_banks = rq.hit_banks;
  assign wq.inelig_banks    = inelig;
  assign wq.cap_banks       = capped;
  assign wq.pre_hold_banks  = pre_hold;
  assign wq.block_col_banks = block_col;
  assign wq.block_row_banks = block_row;
  assign wq.block_act_banks = block_act;
  assign wq.block_entries   = wq_block_entries;

  // ---------------------------------------------------------------------------
  // Column slot
  // ---------------------------------------------------------------------------
  logic                       col_take;
  logic [     RANK_WIDTH-1:0] col_rank;
  logic [    GROUP_WIDTH-1:0] col_group;
  logic [BANK_ADDR_WIDTH-1:0] col_bank;
  logic [ RQ_INDEX_WIDTH-1:0] col_index;
  logic                       col_auto_pre;

  assign col_take = write_mode_q ? wq.col_valid : rq.col_valid;
  assign col_rank = write_mode_q ? wq.col_rank : rq.col_rank;
  assign col_group = write_mode_q ? wq.col_group : rq.col_group;
  assign col_bank = write_mode_q ? wq.col_bank : rq.col_bank;
  assign col_index = write_mode_q ? wq.col_index : rq.col_index;

  // Adaptive close: auto-precharge unless another valid entry hits the bank
  assign col_auto_pre = cfg.page_close && !(write_mode_q ? wq.col_other_hit : rq.col_other_hit);

  always_comb begin
    if (write_mode_q) begin
      slot.col_cmd = col_auto_pre ? COL_WRA : COL_WR;
    end else begin
      slot.col_cmd = col_auto_pre ? COL_RDA : COL_RD;
    end
  end

  assign slot.col_load  = col_take;
  assign slot.col_rank  = col_rank;
  assign slot.col_group = col_group;
  assign slot.col_bank  = col_bank;
  assign slot.col_col   = write_mode_q ? wq.col_col : rq.col_col;
  assign slot.col_tag   = write_mode_q ? wq.col_tag : rq.col_tag;
  assign slot.col_write = write_mode_q;
  assign slot.col_index = col_index;

  // ---------------------------------------------------------------------------
  // Row slot sources
  // ---------------------------------------------------------------------------
  // No source is compared with the column pick's bank. The column command is
  // an eligible hit of the current mode's queue, so its bank is open and not
  // held, holds back every PRE for a miss and has no page timeout, and every
  // row source is on another bank.
  logic maint_masked;
  logic maint_take;

  assign maint_masked = ((touched[maint.cand_rank*BANKS+:BANKS] & maint.cand_banks) != '0)
      || (maint.cand_hs && maint.cand_vrr && rank_act_block[maint.cand_rank]);
  assign maint_take = maint.cand_valid && !maint_masked;

  // Queue candidates, current mode's queue first
  typedef struct packed {
    logic                       act;
    logic                       write;
    logic [RQ_INDEX_WIDTH-1:0]  index;
    logic [RANK_WIDTH-1:0]      rank;
    logic [GROUP_WIDTH-1:0]     group;
    logic [BANK_ADDR_WIDTH-1:0] bank;
    logic [ROW_WIDTH-1:0]       row;
    logic [BANKS-1:0]           banks;
  } row_source_t;

  row_source_t read_source;
  row_source_t write_source;
  row_source_t first;
  row_source_t second;
  logic        first_take;
  logic        second_take;

  assign read_source = '{
          act: rq.row_act,
          write: 1'b0,
          index: rq.row_index,
          rank: rq.row_rank,
          group: rq.row_group,
          bank: rq.row_bank,
          row: rq.row_row,
          banks: rq.row_banks
      };
  assign write_source = '{
          act: wq.row_act,
          write: 1'b1,
          index: wq.row_index,
          rank: wq.row_rank,
          group: wq.row_group,
          bank: wq.row_bank,
          row: wq.row_row,
          banks: wq.row_banks
      };

  assign first = write_mode_q ? write_source : read_source;
  assign second = write_mode_q ? read_source : write_source;

  assign first_take = write_mode_q ? wq.row_valid : rq.row_valid;
  assign second_take = write_mode_q ? rq.row_valid : wq.row_valid;

  row_source_t queue_choice;

  assign queue_choice = first_take ? first : second;

  // The late kill's copy of a queued ACT is taken before the row-slot mux
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_act_select
    assign slot.act_select[r*BANKS+:BANKS] =
        (queue_choice.act && (queue_choice.rank == RANK_WIDTH'(r))) ? queue_choice.banks : '0;
  end

  // Page timeout, lowest flat bank first
  logic [    TOTAL_BANKS-1:0] timeout_ready;
  logic                       timeout_take;
  logic [FLAT_BANK_WIDTH-1:0] timeout_flat;

  assign timeout_ready = bank.timeout & bank.pre_ready & ~rq.hit_banks & ~wq.hit_banks & ~touched;
  assign timeout_take  = timeout_ready != '0;
  assign timeout_flat  = lowest(timeout_ready);

  // ---------------------------------------------------------------------------
  // Row slot
  // ---------------------------------------------------------------------------
  always_comb begin
    slot.row_load   = 1'b0;
    slot.row_cmd    = ROW_PRE;
    slot.row_rank   = '0;
    slot.row_group  = '0;
    slot.row_bank   = '0;
    slot.row_row    = '0;
    slot.row_banks  = '0;
    slot.row_queued = 1'b0;
    slot.row_write  = 1'b0;
    slot.row_index  = '0;
    slot.row_vrr    = 1'b0;
    slot.row_hs     = 1'b0;

    if (maint_take) begin
      slot.row_load  = 1'b1;
      slot.row_cmd   = maint.cand_cmd;
      slot.row_rank  = maint.cand_rank;
      slot.row_group = maint.cand_group;
      slot.row_bank  = maint.cand_bank;
      slot.row_row   = maint.cand_row;
      slot.row_banks = maint.cand_banks;
      slot.row_vrr   = maint.cand_vrr;
      slot.row_hs    = maint.cand_hs;
    end else if (first_take || second_take) begin
      slot.row_load   = 1'b1;
      slot.row_cmd    = queue_choice.act ? ROW_ACT : ROW_PRE;
      slot.row_rank   = queue_choice.rank;
      slot.row_group  = queue_choice.group;
      slot.row_bank   = queue_choice.bank;
      slot.row_row    = queue_choice.row;
      slot.row_banks  = queue_choice.banks;
      slot.row_queued = 1'b1;
      slot.row_write  = queue_choice.write;
      slot.row_index  = queue_choice.index;
    end else if (timeout_take) begin
      slot.row_load  = 1'b1;
      slot.row_cmd   = ROW_PRE;
      slot.row_rank  = timeout_flat[FLAT_BANK_WIDTH-1-:RANK_WIDTH];
      slot.row_group = timeout_flat[BANK_WIDTH-1-:GROUP_WIDTH];
      slot.row_bank  = timeout_flat[BANK_ADDR_WIDTH-1:0];
      slot.row_banks = FIRST_BANK << timeout_flat[BANK_WIDTH-1:0];
    end
  end

endmodule
