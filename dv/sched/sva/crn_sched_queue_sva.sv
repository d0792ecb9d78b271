// =============================================================================
// crn_sched_queue_sva.sv : queue age order, allocation and pick assertions
// =============================================================================

module crn_sched_queue_sva
  import crn_sched_pkg::*;
#(
    parameter int DEPTH = 32,
    parameter bit WRITE = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Entries
    input logic       [          DEPTH-1:0]               valid_q,
    input logic       [          DEPTH-1:0][   DEPTH-1:0] elder,
    input logic       [          DEPTH-1:0]               alloc_select,
    input logic                                           alloc_valid,
    input logic       [  $clog2(DEPTH)-1:0]               free_index,
    input req_t       [          DEPTH-1:0]               entry_q,
    input row_state_e [          DEPTH-1:0]               state_q,
    input logic       [          DEPTH-1:0][RQ_DEPTH-1:0] dep_read_q,
    input logic       [          DEPTH-1:0][WQ_DEPTH-1:0] dep_write_q,
    input logic       [$clog2(DEPTH+1)-1:0]               count,
    input logic       [          DEPTH-1:0][   DEPTH-1:0] same,
    input logic       [    TOTAL_BANKS-1:0]               hit_banks,
    input logic       [    TOTAL_BANKS-1:0]               free_hit_banks,
    input logic       [    TOTAL_BANKS-1:0]               free_miss_banks,
    input logic       [    TOTAL_BANKS-1:0]               queued_banks,

    // Bank readiness and pick masks
    input logic [TOTAL_BANKS-1:0] act_ready,
    input logic [TOTAL_BANKS-1:0] pre_ready,
    input logic [TOTAL_BANKS-1:0] col_ready_banks,
    input logic [TOTAL_BANKS-1:0] col_no_switch_banks,
    input logic [TOTAL_BANKS-1:0] inelig_banks,
    input logic [TOTAL_BANKS-1:0] cap_banks,
    input logic [TOTAL_BANKS-1:0] pre_hold_banks,
    input logic [TOTAL_BANKS-1:0] block_col_banks,
    input logic [TOTAL_BANKS-1:0] block_row_banks,
    input logic [TOTAL_BANKS-1:0] block_act_banks,
    input logic [      DEPTH-1:0] block_entries,

    // Candidates
    input logic                     col_valid,
    input logic [$clog2(DEPTH)-1:0] col_index,
    input logic                     row_valid,
    input logic                     row_act,
    input logic [$clog2(DEPTH)-1:0] row_index,
    input logic [        DEPTH-1:0] col_select,
    input logic [        DEPTH-1:0] row_select
);

  typedef logic [DEPTH-1:0] entries_t;

  // ---------------------------------------------------------------------------
  // Readiness restated from the specification
  // ---------------------------------------------------------------------------
  logic [DEPTH-1:0][FLAT_BANK_WIDTH-1:0] entry_flat;
  entries_t eligible;
  entries_t col_ok;
  entries_t row_ok;

  for (genvar i = 0; i < DEPTH; i++) begin : g_ready
    logic [FLAT_BANK_WIDTH-1:0] flat;
    logic hit;
    logic miss;
    logic closed;

    assign flat = {entry_q[i].rank, entry_q[i].group, entry_q[i].bank};
    assign entry_flat[i] = flat;
    assign hit = state_q[i] == ROW_STATE_HIT;
    assign miss = state_q[i] == ROW_STATE_MISS;
    assign closed = state_q[i] == ROW_STATE_CLOSED;

    assign eligible[i] = valid_q[i] && (dep_read_q[i] == '0) && (dep_write_q[i] == '0)
        && !inelig_banks[flat] && !(hit && cap_banks[flat]);
    assign col_ok[i] = eligible[i] && hit && col_ready_banks[flat] && !block_col_banks[flat]
        && !block_entries[i];
    assign row_ok[i] = eligible[i] && !block_entries[i]
        && ((miss && pre_ready[flat] && !pre_hold_banks[flat] && !block_row_banks[flat])
            || (closed && act_ready[flat] && !block_act_banks[flat]));
  end

  // ---------------------------------------------------------------------------
  // Age order
  // ---------------------------------------------------------------------------
  // Total and antisymmetric over valid pairs, transitive, a new entry is the
  // youngest, and the order of two entries never changes while both stay.
  entries_t order_error;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      order_error[i] = 1'b0;
      for (int j = 0; j < DEPTH; j++) begin
        if (valid_q[i] && valid_q[j] && (i != j)) begin
          if (elder[i][j] == elder[j][i]) begin
            order_error[i] = 1'b1;
          end
          if (elder[i][j] && ((elder[j] & valid_q & ~elder[i]) != '0)) begin
            order_error[i] = 1'b1;
          end
        end
      end
    end
  end

  a_age_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_error == '0);

  entries_t [DEPTH-1:0] elder_prev_q;
  entries_t             valid_prev_q;
  entries_t             alloc_prev_q;

  always_ff @(posedge clk) begin
    elder_prev_q <= elder;
    valid_prev_q <= valid_q;
    alloc_prev_q <= alloc_select;
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_order
    entries_t kept;

    assign kept = valid_q & valid_prev_q & ~alloc_prev_q & ~(entries_t'(1) << i);

    a_new_youngest :
    assert property (@(posedge clk) disable iff (!rst_n)
      alloc_prev_q[i] && valid_q[i] |-> ((valid_q & ~elder[i] & ~(entries_t'(1) << i)) == '0));

    a_order_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[i] && valid_prev_q[i] && !alloc_prev_q[i]
          |-> (((elder[i] ^ elder_prev_q[i]) & kept) == '0));
  end

  // ---------------------------------------------------------------------------
  // Allocation and occupancy
  // ---------------------------------------------------------------------------
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !valid_q[free_index]);

  a_alloc_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid |-> ((~valid_q & ((entries_t'(1) << free_index) - 1'b1)) == '0));

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == $countones(valid_q));

  // ---------------------------------------------------------------------------
  // Registered summaries equal the entries of this cycle
  // ---------------------------------------------------------------------------
  logic [TOTAL_BANKS-1:0] expect_hit;
  logic [TOTAL_BANKS-1:0] expect_free_hit;
  logic [TOTAL_BANKS-1:0] expect_free_miss;
  logic [TOTAL_BANKS-1:0] expect_queued;
  logic                   same_error;

  always_comb begin
    expect_hit       = '0;
    expect_free_hit  = '0;
    expect_free_miss = '0;
    expect_queued    = '0;
    same_error       = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (valid_q[i]) begin
        expect_queued[entry_flat[i]] = 1'b1;
        if (state_q[i] == ROW_STATE_HIT) begin
          expect_hit[entry_flat[i]] = 1'b1;
        end
        if ((dep_read_q[i] == '0) && (dep_write_q[i] == '0)) begin
          if (state_q[i] == ROW_STATE_HIT) begin
            expect_free_hit[entry_flat[i]] = 1'b1;
          end
          if (state_q[i] == ROW_STATE_MISS) begin
            expect_free_miss[entry_flat[i]] = 1'b1;
          end
        end
        for (int j = 0; j < DEPTH; j++) begin
          if (valid_q[j] && (i != j) && (same[i][j] != (entry_flat[i] == entry_flat[j]))) begin
            same_error = 1'b1;
          end
        end
      end
    end
  end

  a_summaries :
  assert property (@(posedge clk) disable iff (!rst_n)
    (hit_banks == expect_hit) && (free_hit_banks == expect_free_hit)
        && (free_miss_banks == expect_free_miss) && (queued_banks == expect_queued));

  a_same_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !same_error);

  // ---------------------------------------------------------------------------
  // Dependencies
  // ---------------------------------------------------------------------------
  // Reads never wait on reads. A wait on an entry of this queue names a valid
  // older entry; waits across queues are checked by crn_sched_order_sva.
  for (genvar i = 0; i < DEPTH; i++) begin : g_dep
    if (WRITE) begin : g_write
      a_dep_older :
      assert property (@(posedge clk) disable iff (!rst_n)
        valid_q[i] |-> ((dep_write_q[i][DEPTH-1:0] & ~(valid_q & elder[i])) == '0));
    end else begin : g_read
      a_dep_no_read :
      assert property (@(posedge clk) disable iff (!rst_n) valid_q[i] |-> dep_read_q[i] == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Candidates
  // ---------------------------------------------------------------------------
  a_one_column :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(col_select));

  a_one_row :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(row_select));

  a_col_ready :
  assert property (@(posedge clk) disable iff (!rst_n) col_valid |-> col_ok[col_index]);

  a_col_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_valid |-> ((col_ok & elder[col_index]) == '0));

  // Rank switch: while the oldest eligible hit waits for tRTRS alone, no
  // column command of another rank is offered
  entries_t                  first_hit;
  logic                      switch_hold;
  logic     [RANK_WIDTH-1:0] hold_rank;

  always_comb begin
    first_hit   = '0;
    switch_hold = 1'b0;
    hold_rank   = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (eligible[i] && (state_q[i] == ROW_STATE_HIT)) begin
        first_hit[i] = 1'b1;
        for (int j = 0; j < DEPTH; j++) begin
          if (eligible[j] && (state_q[j] == ROW_STATE_HIT) && elder[i][j]) begin
            first_hit[i] = 1'b0;
          end
        end
      end
      if (first_hit[i]) begin
        switch_hold = col_no_switch_banks[entry_flat[i]] && !col_ready_banks[entry_flat[i]];
        hold_rank   = entry_q[i].rank;
      end
    end
  end

  a_col_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_valid && switch_hold |-> entry_q[col_index].rank == hold_rank);

  a_row_ready :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> row_ok[row_index]);

  a_row_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_valid |-> ((row_ok & elder[row_index]) == '0));

  a_row_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_valid |-> (row_act == (state_q[row_index] == ROW_STATE_CLOSED)));

  a_row_offered :
  assert property (@(posedge clk) disable iff (!rst_n) (row_ok != '0) |-> row_valid);

endmodule

bind crn_sched_queue crn_sched_queue_sva #(
    .DEPTH(DEPTH),
    .WRITE(WRITE)
) u_crn_sched_queue_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .valid_q            (valid_q),
    .elder              (elder),
    .alloc_select       (alloc_select),
    .alloc_valid        (alloc.valid),
    .free_index         (free_index_q),
    .entry_q            (entry_q),
    .state_q            (state_q),
    .dep_read_q         (dep_read_q),
    .dep_write_q        (dep_write_q),
    .count              (count_q),
    .same               (same),
    .hit_banks          (cand.hit_banks),
    .free_hit_banks     (free_hit_banks),
    .free_miss_banks    (free_miss_banks),
    .queued_banks       (cand.queued_banks),
    .act_ready          (bank.act_ready),
    .pre_ready          (bank.pre_ready),
    .col_ready_banks    (WRITE ? bank.wr_ready : bank.rd_ready),
    .col_no_switch_banks(WRITE ? bank.wr_ready_no_switch : bank.rd_ready_no_switch),
    .inelig_banks       (cand.inelig_banks),
    .cap_banks          (cand.cap_banks),
    .pre_hold_banks     (cand.pre_hold_banks),
    .block_col_banks    (cand.block_col_banks),
    .block_row_banks    (cand.block_row_banks),
    .block_act_banks    (cand.block_act_banks),
    .block_entries      (cand.block_entries),
    .col_valid          (cand.col_valid),
    .col_index          (cand.col_index),
    .row_valid          (cand.row_valid),
    .row_act            (cand.row_act),
    .row_index          (cand.row_index),
    .col_select         (col_select),
    .row_select         (row_select)
);
