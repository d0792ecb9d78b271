// =============================================================================
// crn_trk_pipe.sv : hot-row table pipeline of one rank
// =============================================================================

module crn_trk_pipe
  import crn_pkg::*;
#(
    parameter int RANK = 0
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        trk_en,
    input logic [TRK_PERIOD_WIDTH-1:0] trk_period,
    input logic [   TRK_GAP_WIDTH-1:0] trk_gap,

    // ACT lanes, registered
    input logic [ACT_LANES-1:0]                 lane_valid,
    input logic [ACT_LANES-1:0][RANK_WIDTH-1:0] lane_rank,
    input logic [ACT_LANES-1:0][BANK_WIDTH-1:0] lane_bank,
    input logic [ACT_LANES-1:0][ ROW_WIDTH-1:0] lane_row,

    // Issued VRR of this rank
    input  logic                  vrr_valid,
    input  logic [BANK_WIDTH-1:0] vrr_bank,
    input  logic [ ROW_WIDTH-1:0] vrr_row,
    output logic                  vrr_room,

    // Victim generator
    input  logic [     BANKS-1:0] pending,
    output logic                  mit_valid,
    output logic [BANK_WIDTH-1:0] mit_bank,
    output logic [ ROW_WIDTH-1:0] mit_row,
    output logic                  hold_set,
    output logic [BANK_WIDTH-1:0] hold_bank
);

  // ---------------------------------------------------------------------------
  // Table word
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int ENTRIES      = TRACKER_ENTRIES;
  localparam int IDX_WIDTH    = $clog2(ENTRIES);
  localparam int PC_WIDTH     = TRK_PERIOD_WIDTH + 1;
  localparam int STAGES       = 4;
  localparam int TREE_LEAVES  = 4;
  localparam int QUEUE_DEPTH  = 4;
  localparam int QPTR_WIDTH   = $clog2(QUEUE_DEPTH);
  localparam int QCOUNT_WIDTH = QPTR_WIDTH + 1;
  // verilog_format: on

  typedef logic [TRK_COUNT_WIDTH-1:0] count_t;
  typedef logic [TRK_COUNT_WIDTH:0] gap_sum_t;
  typedef logic [IDX_WIDTH-1:0] idx_t;

  typedef struct packed {
    logic [ROW_WIDTH-1:0] row;
    count_t               count;
  } entry_t;

  typedef struct packed {
    idx_t                        tie;
    logic [TRK_PERIOD_WIDTH-1:0] period;
    entry_t [ENTRIES-1:0]        entry;
  } word_t;

  localparam int WORD_WIDTH = $bits(word_t);

  // Minimum tree node carries the count and its increment
  typedef struct packed {
    count_t count;
    count_t count_inc;
    idx_t   idx;
  } min_node_t;

  // The last two minimum levels also carry the count plus the gap
  typedef struct packed {
    count_t   count;
    count_t   count_inc;
    gap_sum_t count_gap;
    idx_t     idx;
  } min_top_node_t;

  // Maximum tree node orders by count, then by closeness to the tie pointer
  typedef struct packed {
    count_t count;
    idx_t   rdist;
    idx_t   idx;
  } max_node_t;

  function automatic min_node_t min_pick(input min_node_t low, input min_node_t high);
    return (high.count < low.count) ? high : low;
  endfunction

  function automatic min_top_node_t min_top_pick(input min_top_node_t low,
                                                 input min_top_node_t high);
    return (high.count < low.count) ? high : low;
  endfunction

  function automatic max_node_t max_pick(input max_node_t low, input max_node_t high);
    return ({high.count, high.rdist} > {low.count, low.rdist}) ? high : low;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------
  logic                             p1_valid_q;
  logic                             p1_vrr_q;
  logic      [      BANK_WIDTH-1:0] p1_bank_q;
  logic      [       ROW_WIDTH-1:0] p1_row_q;
  logic                             p1_fresh_q;

  logic                             p2_valid_q;
  logic                             p2_vrr_q;
  logic      [      BANK_WIDTH-1:0] p2_bank_q;
  logic      [       ROW_WIDTH-1:0] p2_row_q;
  word_t                            p2_word_q;
  logic                             p2_hit_q;
  idx_t                             p2_hit_idx_q;
  count_t                           p2_hit_inc_q;
  logic                             p2_period_end_q;
  logic      [TRK_PERIOD_WIDTH-1:0] p2_period_next_q;
  min_node_t                        p2_min_q         [TREE_LEAVES];
  max_node_t                        p2_max_q         [TREE_LEAVES];

  logic                             p3_valid_q;
  logic                             p3_vrr_q;
  logic      [      BANK_WIDTH-1:0] p3_bank_q;
  logic      [       ROW_WIDTH-1:0] p3_row_q;
  word_t                            p3_word_q;
  logic                             p3_hit_q;
  idx_t                             p3_upd_idx_q;
  count_t                           p3_upd_count_q;
  count_t                           p3_min_q;
  gap_sum_t                         p3_min_gap_q;
  max_node_t                        p3_max_q;
  logic                             p3_period_end_q;
  logic      [TRK_PERIOD_WIDTH-1:0] p3_period_next_q;

  logic                             p4_valid_q;
  logic                             p4_vrr_q;
  logic      [      BANK_WIDTH-1:0] p4_bank_q;
  word_t                            p4_word_q;
  logic                             p4_mitigate_q;
  logic                             p4_hold_q;
  logic      [       ROW_WIDTH-1:0] p4_mit_row_q;

  // In-flight view, index 0 is the stage after the read
  logic      [          STAGES-1:0] flight_valid;
  logic      [          STAGES-1:0] flight_vrr;
  logic      [      BANK_WIDTH-1:0] flight_bank      [     STAGES];

  assign flight_valid   = {p4_valid_q, p3_valid_q, p2_valid_q, p1_valid_q};
  assign flight_vrr     = {p4_vrr_q, p3_vrr_q, p2_vrr_q, p1_vrr_q};
  assign flight_bank[0] = p1_bank_q;
  assign flight_bank[1] = p2_bank_q;
  assign flight_bank[2] = p3_bank_q;
  assign flight_bank[3] = p4_bank_q;

  // ---------------------------------------------------------------------------
  // Lane select
  // ---------------------------------------------------------------------------
  // Two lanes to one rank in one cycle break the lane rules. Lane 0 is taken
  // and the other is lost to the table.
  logic                  lane_take;
  logic [BANK_WIDTH-1:0] lane_sel_bank;
  logic [ ROW_WIDTH-1:0] lane_sel_row;

  always_comb begin
    lane_take     = 1'b0;
    lane_sel_bank = '0;
    lane_sel_row  = '0;
    for (int l = ACT_LANES - 1; l >= 0; l--) begin
      if (lane_valid[l] && (lane_rank[l] == RANK_WIDTH'(RANK))) begin
        lane_take     = 1'b1;
        lane_sel_bank = lane_bank[l];
        lane_sel_row  = lane_row[l];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // VRR queue
  // ---------------------------------------------------------------------------
  logic [  BANK_WIDTH-1:0] queue_bank_q  [QUEUE_DEPTH];
  logic [   ROW_WIDTH-1:0] queue_row_q   [QUEUE_DEPTH];
  logic [  QPTR_WIDTH-1:0] queue_head_q;
  logic [  QPTR_WIDTH-1:0] queue_tail_q;
  logic [QCOUNT_WIDTH-1:0] queue_count_q;
  logic                    queue_busy_q;

  logic [  BANK_WIDTH-1:0] head_bank;
  logic [   ROW_WIDTH-1:0] head_row;
  logic                    head_conflict;
  logic                    inject;
  logic [      STAGES-1:0] squash;
  logic                    write_en;
  logic                    commit_vrr;
  logic                    queue_push;

  assign head_bank = queue_bank_q[queue_head_q];
  assign head_row  = queue_row_q[queue_head_q];

  always_comb begin
    head_conflict = 1'b0;
    squash        = '0;
    for (int s = 0; s < STAGES; s++) begin
      head_conflict |= flight_valid[s] && (flight_bank[s] == head_bank);
      squash[s] = lane_take && flight_valid[s] && flight_vrr[s] && (flight_bank[s] == lane_sel_bank);
    end
  end

  // The head enters in a cycle with no lane ACT to the rank, once no
  // operation on its bank is in flight. A lane ACT to that bank arriving while
  // the VRR update is in flight cancels the update, which is retried later.
  assign inject     = trk_en && !lane_take && (queue_count_q != '0) && !queue_busy_q
                   && !head_conflict;
  assign write_en   = trk_en && p4_valid_q && !squash[STAGES-1];
  assign commit_vrr = write_en && p4_vrr_q;
  assign queue_push = trk_en && vrr_valid && (queue_count_q != QCOUNT_WIDTH'(QUEUE_DEPTH));
  assign vrr_room   = queue_count_q < QCOUNT_WIDTH'(QUEUE_DEPTH - 1);

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_bank_q[queue_tail_q] <= vrr_bank;
      queue_row_q[queue_tail_q]  <= vrr_row;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !trk_en) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
      queue_busy_q  <= 1'b0;
    end else begin
      if (queue_push) begin
        queue_tail_q <= queue_tail_q + 1'b1;
      end
      if (commit_vrr) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
      queue_count_q <= queue_count_q + QCOUNT_WIDTH'(queue_push) - QCOUNT_WIDTH'(commit_vrr);

      if (inject) begin
        queue_busy_q <= 1'b1;
      end else if (commit_vrr || |(squash & flight_vrr)) begin
        queue_busy_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table RAM and fresh bits
  // ---------------------------------------------------------------------------
  logic                  read_en;
  logic [BANK_WIDTH-1:0] read_bank;
  logic [ ROW_WIDTH-1:0] read_row;
  logic [WORD_WIDTH-1:0] read_data;
  logic [     BANKS-1:0] fresh_q;

  assign read_en   = trk_en && (lane_take || inject);
  assign read_bank = lane_take ? lane_sel_bank : head_bank;
  assign read_row  = lane_take ? lane_sel_row : head_row;

  crn_ram_1r1w #(
      .DEPTH(BANKS),
      .WIDTH(WORD_WIDTH)
  ) u_table (
      .clk    (clk),
      .rd_en  (read_en),
      .rd_addr(read_bank),
      .rd_data(read_data),
      .wr_en  (write_en),
      .wr_addr(p4_bank_q),
      .wr_data(p4_word_q)
  );

  // RAM contents are never assumed. A bank reads as empty until written.
  always_ff @(posedge clk) begin
    if (!rst_n || !trk_en) begin
      fresh_q <= '1;
    end else if (write_en) begin
      fresh_q[p4_bank_q] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: read
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p1_vrr_q   <= 1'b0;
      p1_bank_q  <= '0;
      p1_row_q   <= '0;
      p1_fresh_q <= 1'b0;
    end else begin
      p1_valid_q <= read_en;
      p1_vrr_q   <= !lane_take;
      p1_bank_q  <= read_bank;
      p1_row_q   <= read_row;
      p1_fresh_q <= fresh_q[read_bank];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: compare, increments, first tree levels
  // ---------------------------------------------------------------------------
  word_t                    rd_word;
  logic      [ ENTRIES-1:0] hit;
  count_t                   count_inc   [    ENTRIES];
  logic                     hit_any;
  idx_t                     hit_idx;
  count_t                   hit_inc;
  logic      [PC_WIDTH-1:0] period_next;
  min_node_t                min_leaf    [    ENTRIES];
  max_node_t                max_leaf    [    ENTRIES];
  min_node_t                min_mid     [  ENTRIES/2];
  max_node_t                max_mid     [  ENTRIES/2];
  min_node_t                min_low     [TREE_LEAVES];
  max_node_t                max_low     [TREE_LEAVES];

  // An empty entry has count zero and never matches
  assign rd_word = p1_fresh_q ? '0 : word_t'(read_data);

  always_comb begin
    hit_idx = '0;
    hit_inc = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      hit[i]       = (rd_word.entry[i].count != '0) && (rd_word.entry[i].row == p1_row_q);
      count_inc[i] = rd_word.entry[i].count + 1'b1;
      hit_idx |= hit[i] ? idx_t'(i) : '0;
      hit_inc |= hit[i] ? count_inc[i] : '0;
      min_leaf[i] = '{count: rd_word.entry[i].count, count_inc: count_inc[i], idx: idx_t'(i)};
      max_leaf[i] = '{
          count: rd_word.entry[i].count,
          rdist: ~(idx_t'(i) - rd_word.tie),
          idx: idx_t'(i)
      };
    end
    hit_any = |hit;

    for (int i = 0; i < ENTRIES / 2; i++) begin
      min_mid[i] = min_pick(min_leaf[2*i], min_leaf[2*i+1]);
      max_mid[i] = max_pick(max_leaf[2*i], max_leaf[2*i+1]);
    end
    for (int i = 0; i < TREE_LEAVES; i++) begin
      min_low[i] = min_pick(min_mid[2*i], min_mid[2*i+1]);
      max_low[i] = max_pick(max_mid[2*i], max_mid[2*i+1]);
    end
  end

  assign period_next = PC_WIDTH'(rd_word.period) + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p2_valid_q       <= 1'b0;
      p2_vrr_q         <= 1'b0;
      p2_bank_q        <= '0;
      p2_row_q         <= '0;
      p2_word_q        <= '0;
      p2_hit_q         <= 1'b0;
      p2_hit_idx_q     <= '0;
      p2_hit_inc_q     <= '0;
      p2_period_end_q  <= 1'b0;
      p2_period_next_q <= '0;
      for (int i = 0; i < TREE_LEAVES; i++) begin
        p2_min_q[i] <= '0;
        p2_max_q[i] <= '0;
      end
    end else begin
      p2_valid_q       <= trk_en && p1_valid_q && !squash[0];
      p2_vrr_q         <= p1_vrr_q;
      p2_bank_q        <= p1_bank_q;
      p2_row_q         <= p1_row_q;
      p2_word_q        <= rd_word;
      p2_hit_q         <= hit_any;
      p2_hit_idx_q     <= hit_idx;
      p2_hit_inc_q     <= hit_inc;
      p2_period_end_q  <= period_next >= PC_WIDTH'(trk_period);
      p2_period_next_q <= period_next[TRK_PERIOD_WIDTH-1:0];
      for (int i = 0; i < TREE_LEAVES; i++) begin
        p2_min_q[i] <= min_low[i];
        p2_max_q[i] <= max_low[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: last tree levels, updated entry
  // ---------------------------------------------------------------------------
  min_top_node_t min_gap_leaf[TREE_LEAVES];
  min_top_node_t min_top     [TREE_LEAVES/2];
  max_node_t     max_top     [TREE_LEAVES/2];
  min_top_node_t min_all;
  max_node_t     max_all;

  // The gap add runs beside the first compare level
  always_comb begin
    for (int i = 0; i < TREE_LEAVES; i++) begin
      min_gap_leaf[i] = '{
          count: p2_min_q[i].count,
          count_inc: p2_min_q[i].count_inc,
          count_gap: gap_sum_t'(p2_min_q[i].count) + gap_sum_t'(trk_gap),
          idx: p2_min_q[i].idx
      };
    end
    for (int i = 0; i < TREE_LEAVES / 2; i++) begin
      min_top[i] = min_top_pick(min_gap_leaf[2*i], min_gap_leaf[2*i+1]);
      max_top[i] = max_pick(p2_max_q[2*i], p2_max_q[2*i+1]);
    end
    min_all = min_top_pick(min_top[0], min_top[1]);
    max_all = max_pick(max_top[0], max_top[1]);
  end

  // A miss takes the lowest-numbered entry with the minimum count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p3_valid_q       <= 1'b0;
      p3_vrr_q         <= 1'b0;
      p3_bank_q        <= '0;
      p3_row_q         <= '0;
      p3_word_q        <= '0;
      p3_hit_q         <= 1'b0;
      p3_upd_idx_q     <= '0;
      p3_upd_count_q   <= '0;
      p3_min_q         <= '0;
      p3_min_gap_q     <= '0;
      p3_max_q         <= '0;
      p3_period_end_q  <= 1'b0;
      p3_period_next_q <= '0;
    end else begin
      p3_valid_q       <= trk_en && p2_valid_q && !squash[1];
      p3_vrr_q         <= p2_vrr_q;
      p3_bank_q        <= p2_bank_q;
      p3_row_q         <= p2_row_q;
      p3_word_q        <= p2_word_q;
      p3_hit_q         <= p2_hit_q;
      p3_upd_idx_q     <= p2_hit_q ? p2_hit_idx_q : min_all.idx;
      p3_upd_count_q   <= p2_hit_q ? p2_hit_inc_q : min_all.count_inc;
      p3_min_q         <= min_all.count;
      p3_min_gap_q     <= min_all.count_gap;
      p3_max_q         <= max_all;
      p3_period_end_q  <= p2_period_end_q;
      p3_period_next_q <= p2_period_next_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: mitigation, normalization, write word
  // ---------------------------------------------------------------------------
  // The updated entry gained one count, so the new maximum is either the old
  // maximum or the updated entry. The gap test takes the larger of the two.
  idx_t                  upd_rdist;
  logic                  upd_beats;
  idx_t                  mit_idx;
  logic                  gap_met;
  logic                  mitigate;
  logic                  hold;
  logic                  skip;
  word_t                 new_word;
  logic                  normalize;
  logic  [ROW_WIDTH-1:0] new_mit_row;

  assign upd_rdist = ~(p3_upd_idx_q - p3_word_q.tie);
  assign upd_beats = (p3_max_q.idx == p3_upd_idx_q)
                  || ({p3_upd_count_q, upd_rdist} > {p3_max_q.count, p3_max_q.rdist});

  assign mit_idx  = upd_beats ? p3_upd_idx_q : p3_max_q.idx;
  assign gap_met  = (gap_sum_t'(p3_max_q.count) >= p3_min_gap_q)
                 || (gap_sum_t'(p3_upd_count_q) >= p3_min_gap_q);
  assign mitigate = p3_period_end_q && !pending[p3_bank_q] && gap_met;
  assign hold     = p3_period_end_q && pending[p3_bank_q];
  assign skip     = p3_period_end_q && !pending[p3_bank_q] && !gap_met;

  always_comb begin
    new_word                           = p3_word_q;

    // Update
    new_word.entry[p3_upd_idx_q].count = p3_upd_count_q;
    if (!p3_hit_q) begin
      new_word.entry[p3_upd_idx_q].row = p3_row_q;
    end
    new_mit_row = new_word.entry[mit_idx].row;

    // Mitigation to the minimum read with the word
    if (mitigate) begin
      new_word.entry[mit_idx].count = p3_min_q;
      new_word.tie                  = mit_idx + 1'b1;
      new_word.period               = '0;
    end else if (hold) begin
      // Deferred: park at the top, so that a commit raising TRK_PERIOD
      // cannot postpone the mitigation owed once the pending one is issued.
      new_word.period = '1;
    end else if (skip) begin
      new_word.period = '0;
    end else begin
      new_word.period = p3_period_next_q;
    end

    // Normalization by half the range
    normalize = 1'b1;
    for (int i = 0; i < ENTRIES; i++) begin
      normalize &= new_word.entry[i].count[TRK_COUNT_WIDTH-1];
    end
    if (normalize) begin
      for (int i = 0; i < ENTRIES; i++) begin
        new_word.entry[i].count[TRK_COUNT_WIDTH-1] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p4_valid_q    <= 1'b0;
      p4_vrr_q      <= 1'b0;
      p4_bank_q     <= '0;
      p4_word_q     <= '0;
      p4_mitigate_q <= 1'b0;
      p4_hold_q     <= 1'b0;
      p4_mit_row_q  <= '0;
    end else begin
      p4_valid_q    <= trk_en && p3_valid_q && !squash[2];
      p4_vrr_q      <= p3_vrr_q;
      p4_bank_q     <= p3_bank_q;
      p4_word_q     <= new_word;
      p4_mitigate_q <= mitigate;
      p4_hold_q     <= hold;
      p4_mit_row_q  <= new_mit_row;
    end
  end

  // ---------------------------------------------------------------------------
  // Write back and mitigation
  // ---------------------------------------------------------------------------
  assign mit_valid = write_en && p4_mitigate_q;
  assign mit_bank  = p4_bank_q;
  assign mit_row   = p4_mit_row_q;
  assign hold_set  = write_en && p4_hold_q;
  assign hold_bank = p4_bank_q;

endmodule
