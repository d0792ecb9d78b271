// =============================================================================
// crn_sched_queue.sv : request queue with age order and candidates
// =============================================================================

module crn_sched_queue
  import crn_sched_pkg::*;
#(
    parameter int DEPTH = 32,
    parameter bit WRITE = 1'b0
) (
    input logic                    clk,
    input logic                    rst_n,
          crn_sched_cfg_if.unit    cfg,
          crn_sched_bank_if.unit   bank,
          crn_sched_issue_if.unit  issue,
          crn_sched_alloc_if.queue alloc,
          crn_sched_cand_if.queue  cand
);

  localparam int INDEX_WIDTH = $clog2(DEPTH);
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int PAIRS = DEPTH * (DEPTH - 1) / 2;
  localparam logic [BANKS-1:0] FIRST_BANK = 1;

  typedef logic [AGE_MAX_WIDTH-1:0] wait_t;
  typedef logic [DEPTH-1:0] entries_t;

  // Lowest set bit by a tree of pairs, log2(DEPTH) levels deep
  function automatic logic [INDEX_WIDTH-1:0] lowest(input entries_t set);
    logic                   any [INDEX_WIDTH+1][DEPTH];
    logic [INDEX_WIDTH-1:0] step[INDEX_WIDTH+1][DEPTH];
    for (int level = 0; level <= INDEX_WIDTH; level++) begin
      for (int n = 0; n < DEPTH; n++) begin
        any[level][n]  = 1'b0;
        step[level][n] = '0;
      end
    end
    for (int n = 0; n < DEPTH; n++) begin
      any[0][n] = set[n];
    end
    for (int level = 1; level <= INDEX_WIDTH; level++) begin
      for (int n = 0; n < (DEPTH >> level); n++) begin
        any[level][n] = any[level-1][2*n] || any[level-1][2*n+1];
        step[level][n] = any[level-1][2*n] ? step[level-1][2*n]
            : (step[level-1][2*n+1] | INDEX_WIDTH'(1 << (level - 1)));
      end
    end
    return step[INDEX_WIDTH][0];
  endfunction

  // Pair bit of entries i > j: entry i is older than entry j
  function automatic int pair_index(input int i, input int j);
    return i * (i - 1) / 2 + j;
  endfunction

  // ---------------------------------------------------------------------------
  // Broadcast decode
  // ---------------------------------------------------------------------------
  logic                    row_act;
  logic                    row_close;
  logic     [   BANKS-1:0] row_close_banks;
  logic                    col_auto_pre;
  logic                    col_here;
  entries_t                leave;
  logic     [RQ_DEPTH-1:0] read_done;
  logic     [WQ_DEPTH-1:0] write_done;

  assign row_act      = issue.row_valid && (issue.row_cmd == ROW_ACT);
  assign row_close    = issue.row_valid && (issue.row_cmd != ROW_ACT);
  assign col_auto_pre = issue.col_valid && issue.col_auto_pre;
  assign col_here     = issue.col_valid && (issue.col_write == WRITE);

  always_comb begin
    case (issue.row_cmd)
      ROW_PRE: row_close_banks = FIRST_BANK << {issue.row_group, issue.row_bank};
      ROW_PRESB, ROW_REFSB, ROW_RFMSB: row_close_banks = set_banks(issue.row_bank[SET_WIDTH-1:0]);
      default: row_close_banks = '1;
    endcase
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_leave
    assign leave[i] = col_here && (issue.col_index == RQ_INDEX_WIDTH'(i));
  end

  for (genvar j = 0; j < RQ_DEPTH; j++) begin : g_read_done
    assign read_done[j] = issue.col_valid && !issue.col_write
        && (issue.col_index == RQ_INDEX_WIDTH'(j));
  end

  for (genvar j = 0; j < WQ_DEPTH; j++) begin : g_write_done
    assign write_done[j] = issue.col_valid && issue.col_write
        && (issue.col_index == WQ_INDEX_WIDTH'(j));
  end

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------
  entries_t                   valid_q;
  entries_t                   valid_next;
  entries_t                   alloc_select;
  logic     [INDEX_WIDTH-1:0] free_index_q;
  logic     [INDEX_WIDTH-1:0] free_index_next;
  logic     [COUNT_WIDTH-1:0] count_q;

  for (genvar i = 0; i < DEPTH; i++) begin : g_alloc
    assign alloc_select[i] = alloc.valid && (free_index_q == INDEX_WIDTH'(i));
  end

  assign valid_next = (valid_q & ~leave) | alloc_select;

  // Lowest free entry of the next cycle
  assign free_index_next = lowest(~valid_next);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q      <= '0;
      free_index_q <= '0;
      count_q      <= '0;
    end else begin
      valid_q      <= valid_next;
      free_index_q <= free_index_next;
      count_q      <= count_q + COUNT_WIDTH'(|alloc_select) - COUNT_WIDTH'(|(leave & valid_q));
    end
  end

  // ---------------------------------------------------------------------------
  // Age order
  // ---------------------------------------------------------------------------
  // A new entry is younger than every other entry. Pairs with a free entry
  // carry stale bits, which every use masks with a valid set.
  logic     [PAIRS-1:0] pair_q;
  entries_t [DEPTH-1:0] elder;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_q <= '0;
    end else begin
      for (int i = 1; i < DEPTH; i++) begin
        for (int j = 0; j < i; j++) begin
          if (alloc_select[i]) begin
            pair_q[pair_index(i, j)] <= 1'b0;
          end else if (alloc_select[j]) begin
            pair_q[pair_index(i, j)] <= 1'b1;
          end
        end
      end
    end
  end

  // elder[i][j]: entry j is older than entry i
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      for (int j = 0; j < DEPTH; j++) begin
        if (j > i) begin
          elder[i][j] = pair_q[pair_index(j, i)];
        end else if (j < i) begin
          elder[i][j] = !pair_q[pair_index(i, j)];
        end else begin
          elder[i][j] = 1'b0;
        end
      end
    end
  end

  function automatic entries_t oldest(input entries_t set, input entries_t [DEPTH-1:0] older);
    entries_t choice;
    for (int i = 0; i < DEPTH; i++) begin
      choice[i] = set[i] && ((set & older[i]) == '0);
    end
    return choice;
  endfunction

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  req_t       [          DEPTH-1:0]                      entry_q;
  row_state_e [          DEPTH-1:0]                      state_q;
  logic       [          DEPTH-1:0][       RQ_DEPTH-1:0] dep_read_q;
  logic       [          DEPTH-1:0][       WQ_DEPTH-1:0] dep_write_q;
  wait_t      [          DEPTH-1:0]                      wait_q;
  logic       [          DEPTH-1:0][FLAT_BANK_WIDTH-1:0] flat;
  logic       [          DEPTH-1:0][          BANKS-1:0] bank_onehot;

  // Next state of every entry, shared by the entry flops and the bank
  // summaries below, and the state it keeps when not allocated
  row_state_e                                            state_kept    [DEPTH];
  row_state_e [          DEPTH-1:0]                      state_next;
  logic       [          DEPTH-1:0][       RQ_DEPTH-1:0] dep_read_next;
  logic       [          DEPTH-1:0][       WQ_DEPTH-1:0] dep_write_next;
  logic       [FLAT_BANK_WIDTH-1:0]                      alloc_flat;

  assign alloc_flat = flat_bank(alloc.req.rank, alloc.req.group, alloc.req.bank);

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic       act_here;
    logic       close_here;
    logic       auto_here;

    assign flat[i] = flat_bank(entry_q[i].rank, entry_q[i].group, entry_q[i].bank);
    assign bank_onehot[i] = FIRST_BANK << bank_index(entry_q[i].group, entry_q[i].bank);

    // Row state follows the broadcast
    assign act_here = row_act && (issue.row_rank == entry_q[i].rank)
        && (issue.row_group == entry_q[i].group) && (issue.row_bank == entry_q[i].bank);
    assign close_here = row_close && (issue.row_rank == entry_q[i].rank)
        && row_close_banks[bank_index(
        entry_q[i].group, entry_q[i].bank
    )];
    assign auto_here = col_auto_pre && (issue.col_rank == entry_q[i].rank)
        && (issue.col_group == entry_q[i].group) && (issue.col_bank == entry_q[i].bank);

    always_comb begin
      if (act_here) begin
        state_kept[i] = (issue.row_row == entry_q[i].row) ? ROW_STATE_HIT : ROW_STATE_MISS;
      end else if (close_here || auto_here) begin
        state_kept[i] = ROW_STATE_CLOSED;
      end else begin
        state_kept[i] = state_q[i];
      end
    end

    assign state_next[i]     = alloc_select[i] ? alloc.row_state : state_kept[i];
    assign dep_read_next[i]  = (alloc_select[i] ? alloc.dep_rd : dep_read_q[i]) & ~read_done;
    assign dep_write_next[i] = (alloc_select[i] ? alloc.dep_wr : dep_write_q[i]) & ~write_done;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entry_q[i]     <= '0;
        state_q[i]     <= ROW_STATE_CLOSED;
        dep_read_q[i]  <= '0;
        dep_write_q[i] <= '0;
        wait_q[i]      <= '0;
      end else begin
        state_q[i]     <= state_next[i];
        dep_read_q[i]  <= dep_read_next[i];
        dep_write_q[i] <= dep_write_next[i];
        if (alloc_select[i]) begin
          entry_q[i] <= alloc.req;
          wait_q[i]  <= wait_t'(1);
        end else if (valid_q[i] && (wait_q[i] != '1)) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
      end
    end
  end

  // Same bank as another entry, one bit per pair, written at allocation
  logic     [PAIRS-1:0] same_q;
  entries_t [DEPTH-1:0] same;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      same_q <= '0;
    end else begin
      for (int i = 1; i < DEPTH; i++) begin
        for (int j = 0; j < i; j++) begin
          if (alloc_select[i]) begin
            same_q[pair_index(i, j)] <= flat[j] == alloc_flat;
          end else if (alloc_select[j]) begin
            same_q[pair_index(i, j)] <= flat[i] == alloc_flat;
          end
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      for (int j = 0; j < DEPTH; j++) begin
        if (j > i) begin
          same[i][j] = same_q[pair_index(j, i)];
        end else if (j < i) begin
          same[i][j] = same_q[pair_index(i, j)];
        end else begin
          same[i][j] = 1'b0;
        end
      end
    end
  end

  // Valid and waiting on no other entry
  entries_t free;

  for (genvar i = 0; i < DEPTH; i++) begin : g_free
    assign free[i] = valid_q[i] && (dep_read_q[i] == '0) && (dep_write_q[i] == '0);
  end

  // ---------------------------------------------------------------------------
  // Eligibility and readiness
  // ---------------------------------------------------------------------------
  logic     [TOTAL_BANKS-1:0] col_ready_banks;
  logic     [TOTAL_BANKS-1:0] col_no_switch_banks;
  wait_t                      age_max;
  entries_t                   hit;
  entries_t                   miss;
  entries_t                   closed;
  entries_t                   eligible;
  entries_t                   col_ready;
  entries_t                   row_ready;
  entries_t                   switch_wait;
  entries_t                   keep_open;
  entries_t                   aged_entries;

  assign col_ready_banks     = WRITE ? bank.wr_ready : bank.rd_ready;
  assign col_no_switch_banks = WRITE ? bank.wr_ready_no_switch : bank.rd_ready_no_switch;
  assign age_max             = WRITE ? cfg.policy.wr_age_max : cfg.policy.rd_age_max;

  for (genvar i = 0; i < DEPTH; i++) begin : g_ready
    logic pre_ok;
    logic act_ok;

    assign hit[i] = valid_q[i] && (state_q[i] == ROW_STATE_HIT);
    assign miss[i] = valid_q[i] && (state_q[i] == ROW_STATE_MISS);
    assign closed[i] = valid_q[i] && (state_q[i] == ROW_STATE_CLOSED);

    assign eligible[i] = free[i] && !cand.inelig_banks[flat[i]]
        && !(hit[i] && cand.cap_banks[flat[i]]);

    assign col_ready[i] = eligible[i] && hit[i] && !cand.block_entries[i]
        && col_ready_banks[flat[i]] && !cand.block_col_banks[flat[i]];

    assign pre_ok = miss[i] && bank.pre_ready[flat[i]]
        && !cand.pre_hold_banks[flat[i]] && !cand.block_row_banks[flat[i]];
    assign act_ok = closed[i] && bank.act_ready[flat[i]] && !cand.block_act_banks[flat[i]];
    assign row_ready[i] = eligible[i] && !cand.block_entries[i] && (pre_ok || act_ok);

    // Another valid hit of either queue keeps the bank open (adaptive close)
    assign keep_open[i] = ((same[i] & hit) != '0) || cand.other_hit_banks[flat[i]];

    // Every column rule of the bank but the rank switch is met
    assign switch_wait[i] = col_no_switch_banks[flat[i]] && !col_ready_banks[flat[i]];

    assign aged_entries[i] = eligible[i] && (wait_q[i] >= age_max);
  end

  // ---------------------------------------------------------------------------
  // Bank summaries
  // ---------------------------------------------------------------------------
  // Registered from the next state of the entries, so each equals the same
  // summary of this cycle's entries and costs the pick no decode. Every hit on
  // a bank shares that bank's hold and cap, so eligibility is applied per bank.
  entries_t                   kept;
  entries_t                   hit_kept;
  entries_t                   miss_kept;
  entries_t                   free_kept;
  logic                       hit_new;
  logic                       miss_new;
  logic                       free_new;
  logic     [TOTAL_BANKS-1:0] new_banks;
  logic     [TOTAL_BANKS-1:0] hit_kept_next;
  logic     [TOTAL_BANKS-1:0] free_hit_kept_next;
  logic     [TOTAL_BANKS-1:0] free_miss_kept_next;
  logic     [TOTAL_BANKS-1:0] queued_banks_next;
  logic     [TOTAL_BANKS-1:0] hit_kept_q;
  logic     [TOTAL_BANKS-1:0] free_hit_kept_q;
  logic     [TOTAL_BANKS-1:0] free_miss_kept_q;
  logic     [TOTAL_BANKS-1:0] queued_banks_q;

  // Entries that stay, at their registered banks. The allocated entry is
  // free in this cycle, so it never counts twice, and a kept entry takes its
  // next state without the allocation mux, which keeps the request ports off
  // these sums.
  assign kept = valid_q & ~leave;

  for (genvar i = 0; i < DEPTH; i++) begin : g_next
    assign hit_kept[i]  = kept[i] && (state_kept[i] == ROW_STATE_HIT);
    assign miss_kept[i] = kept[i] && (state_kept[i] == ROW_STATE_MISS);
    assign free_kept[i] = kept[i] && ((dep_read_q[i] & ~read_done) == '0)
        && ((dep_write_q[i] & ~write_done) == '0);
  end

  // The new entry is decoded apart, so the request ports see a short path
  assign hit_new = alloc.valid && (alloc.row_state == ROW_STATE_HIT);
  assign miss_new = alloc.valid && (alloc.row_state == ROW_STATE_MISS);
  assign free_new = alloc.valid && ((alloc.dep_rd & ~read_done) == '0)
      && ((alloc.dep_wr & ~write_done) == '0);

  for (genvar b = 0; b < TOTAL_BANKS; b++) begin : g_summary
    entries_t here;

    for (genvar i = 0; i < DEPTH; i++) begin : g_here
      assign here[i] = flat[i] == FLAT_BANK_WIDTH'(b);
    end

    assign new_banks[b] = alloc.valid && (alloc_flat == FLAT_BANK_WIDTH'(b));

    assign hit_kept_next[b] = (here & hit_kept) != '0;
    assign free_hit_kept_next[b] = (here & hit_kept & free_kept) != '0;
    assign free_miss_kept_next[b] = (here & miss_kept & free_kept) != '0;
    assign queued_banks_next[b] = ((here & kept) != '0) || new_banks[b];
  end

  // The new entry's row state and dependencies come last from the request
  // ports, so they are registered as flags beside its bank and are merged
  // after the flops.
  logic [TOTAL_BANKS-1:0] new_banks_q;
  logic                   hit_new_q;
  logic                   free_hit_new_q;
  logic                   free_miss_new_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_kept_q       <= '0;
      free_hit_kept_q  <= '0;
      free_miss_kept_q <= '0;
      queued_banks_q   <= '0;
      new_banks_q      <= '0;
      hit_new_q        <= 1'b0;
      free_hit_new_q   <= 1'b0;
      free_miss_new_q  <= 1'b0;
    end else begin
      hit_kept_q       <= hit_kept_next;
      free_hit_kept_q  <= free_hit_kept_next;
      free_miss_kept_q <= free_miss_kept_next;
      queued_banks_q   <= queued_banks_next;
      new_banks_q      <= new_banks;
      hit_new_q        <= hit_new;
      free_hit_new_q   <= hit_new && free_new;
      free_miss_new_q  <= miss_new && free_new;
    end
  end

  logic [TOTAL_BANKS-1:0] hit_banks;
  logic [TOTAL_BANKS-1:0] free_hit_banks;
  logic [TOTAL_BANKS-1:0] free_miss_banks;

  assign hit_banks       = hit_kept_q | (hit_new_q ? new_banks_q : '0);
  assign free_hit_banks  = free_hit_kept_q | (free_hit_new_q ? new_banks_q : '0);
  assign free_miss_banks = free_miss_kept_q | (free_miss_new_q ? new_banks_q : '0);

  // ---------------------------------------------------------------------------
  // Oldest choices
  // ---------------------------------------------------------------------------
  entries_t                       col_select;
  entries_t                       row_select;
  entries_t                       first_hit;
  logic     [    INDEX_WIDTH-1:0] col_index;
  logic     [     RANK_WIDTH-1:0] col_rank;
  logic     [    GROUP_WIDTH-1:0] col_group;
  logic     [BANK_ADDR_WIDTH-1:0] col_bank;
  logic     [      COL_WIDTH-1:0] col_col;
  logic     [      TAG_WIDTH-1:0] col_tag;
  logic     [    INDEX_WIDTH-1:0] row_index;
  logic     [     RANK_WIDTH-1:0] row_rank;
  logic     [    GROUP_WIDTH-1:0] row_group;
  logic     [BANK_ADDR_WIDTH-1:0] row_bank;
  logic     [      ROW_WIDTH-1:0] row_row;
  logic     [          BANKS-1:0] row_banks;
  logic                           row_is_act;
  logic                           hold;
  logic     [     RANK_WIDTH-1:0] hold_rank;

  assign col_select = oldest(col_ready, elder);
  assign row_select = oldest(row_ready, elder);
  assign first_hit  = oldest(eligible & hit, elder);

  // One-hot choices, so the field muxes are AND-OR
  always_comb begin
    col_index  = '0;
    col_rank   = '0;
    col_group  = '0;
    col_bank   = '0;
    col_col    = '0;
    col_tag    = '0;
    row_index  = '0;
    row_rank   = '0;
    row_group  = '0;
    row_bank   = '0;
    row_row    = '0;
    row_banks  = '0;
    row_is_act = 1'b0;
    hold       = 1'b0;
    hold_rank  = '0;
    for (int i = 0; i < DEPTH; i++) begin
      col_index  = col_index | ({INDEX_WIDTH{col_select[i]}} & INDEX_WIDTH'(i));
      col_rank   = col_rank | ({RANK_WIDTH{col_select[i]}} & entry_q[i].rank);
      col_group  = col_group | ({GROUP_WIDTH{col_select[i]}} & entry_q[i].group);
      col_bank   = col_bank | ({BANK_ADDR_WIDTH{col_select[i]}} & entry_q[i].bank);
      col_col    = col_col | ({COL_WIDTH{col_select[i]}} & entry_q[i].col);
      col_tag    = col_tag | ({TAG_WIDTH{col_select[i]}} & entry_q[i].tag);
      row_index  = row_index | ({INDEX_WIDTH{row_select[i]}} & INDEX_WIDTH'(i));
      row_rank   = row_rank | ({RANK_WIDTH{row_select[i]}} & entry_q[i].rank);
      row_group  = row_group | ({GROUP_WIDTH{row_select[i]}} & entry_q[i].group);
      row_bank   = row_bank | ({BANK_ADDR_WIDTH{row_select[i]}} & entry_q[i].bank);
      row_row    = row_row | ({ROW_WIDTH{row_select[i]}} & entry_q[i].row);
      row_banks  = row_banks | ({BANKS{row_select[i]}} & bank_onehot[i]);
      row_is_act = row_is_act | (row_select[i] && closed[i]);
      hold       = hold | (first_hit[i] && switch_wait[i]);
      hold_rank  = hold_rank | ({RANK_WIDTH{first_hit[i]}} & entry_q[i].rank);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // While the oldest eligible hit waits for the rank switch alone, no column
  // command of another rank is offered.
  assign cand.col_valid       = (col_select != '0) && !(hold && (col_rank != hold_rank));
  assign cand.col_index       = col_index;
  assign cand.col_rank        = col_rank;
  assign cand.col_group       = col_group;
  assign cand.col_bank        = col_bank;
  assign cand.col_col         = col_col;
  assign cand.col_tag         = col_tag;
  assign cand.col_other_hit   = (col_select & keep_open) != '0;
  assign cand.row_valid       = row_select != '0;
  assign cand.row_act         = row_is_act;
  assign cand.row_index       = row_index;
  assign cand.row_rank        = row_rank;
  assign cand.row_group       = row_group;
  assign cand.row_bank        = row_bank;
  assign cand.row_row         = row_row;
  assign cand.row_banks       = row_banks;
  assign cand.elig_any        = eligible != '0;
  assign cand.aged            = aged_entries != '0;
  assign cand.elig_hit_banks  = free_hit_banks & ~cand.inelig_banks & ~cand.cap_banks;
  assign cand.elig_miss_banks = free_miss_banks & ~cand.inelig_banks;
  assign cand.hit_banks       = hit_banks;
  assign cand.queued_banks    = queued_banks_q;
  assign cand.queued_banks_next = queued_banks_next;
  assign cand.count           = count_q;

  assign alloc.free_index     = free_index_q;
  assign alloc.entry_valid    = valid_q;

  for (genvar i = 0; i < DEPTH; i++) begin : g_address
    assign alloc.entry_address[i] = entry_q[i][$bits(req_t)-1:TAG_WIDTH];
  end

endmodule
