// =============================================================================
// crn_trk_pipe_formal.sv : proof harness of the VRR queue and period end
// =============================================================================

module crn_trk_pipe_formal
  import crn_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic [TRK_PERIOD_WIDTH-1:0]                 trk_period,
    input logic [   TRK_GAP_WIDTH-1:0]                 trk_gap,
    input logic [       ACT_LANES-1:0]                 lane_valid,
    input logic [       ACT_LANES-1:0][RANK_WIDTH-1:0] lane_rank,
    input logic [       ACT_LANES-1:0][BANK_WIDTH-1:0] lane_bank,
    input logic [       ACT_LANES-1:0][ ROW_WIDTH-1:0] lane_row,
    input logic                                        take,
    input logic                                        vrr_valid,
    input logic [      BANK_WIDTH-1:0]                 vrr_bank,
    input logic [       ROW_WIDTH-1:0]                 vrr_row,
    input logic [           BANKS-1:0]                 pending
);

  localparam int DEPTH = 4;
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int IDX_MODEL_WIDTH = $clog2(TRACKER_ENTRIES);

  // ---------------------------------------------------------------------------
  // Unit under proof, rank 0 with TRK_EN set
  // ---------------------------------------------------------------------------
  logic                  vrr_room;
  logic                  mit_valid;
  logic [BANK_WIDTH-1:0] mit_bank;
  logic [ ROW_WIDTH-1:0] mit_row;
  logic                  hold_set;
  logic [BANK_WIDTH-1:0] hold_bank;

  crn_trk_pipe #(
      .RANK(0)
  ) u_pipe (
      .clk       (clk),
      .rst_n     (rst_n),
      .trk_en    (1'b1),
      .trk_period(trk_period),
      .trk_gap   (trk_gap),
      .lane_valid(lane_valid),
      .lane_rank (lane_rank),
      .lane_bank (lane_bank),
      .lane_row  (lane_row),
      .vrr_valid (vrr_valid),
      .vrr_bank  (vrr_bank),
      .vrr_row   (vrr_row),
      .vrr_room  (vrr_room),
      .pending   (pending),
      .mit_valid (mit_valid),
      .mit_bank  (mit_bank),
      .mit_row   (mit_row),
      .hold_set  (hold_set),
      .hold_bank (hold_bank)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // One ACT per rank per cycle on the lanes. At most one VRR of the rank is
  // between candidate and queue: a candidate is taken only while the queue
  // leaves room and none is outstanding, and its VRR arrives in a later
  // cycle (section 11.3 of the specification).
  logic init_q = 1'b1;
  logic outstanding_q;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    if (!rst_n) begin
      outstanding_q <= 1'b0;
    end else if (take && vrr_room && !outstanding_q) begin
      outstanding_q <= 1'b1;
    end else if (vrr_valid) begin
      outstanding_q <= 1'b0;
    end
  end

  always_comb begin
    if (init_q) begin
      m_reset_first : assume (!rst_n);
    end
    m_period_legal : assume (trk_period >= TRK_PERIOD_WIDTH'(TRK_PERIOD_MIN));
    m_one_per_rank : assume (!(lane_valid[0] && lane_valid[1] && (lane_rank[0] == lane_rank[1])));
    m_vrr_taken : assume (!vrr_valid || outstanding_q);
  end

`ifdef CRN_PERIOD_END
  // The period-end task reads counts below 16, a reduced size at which the
  // induction step finishes. A row enters a table only on a miss, so at most
  // one non-empty entry holds the row looked up.
  for (genvar i = 0; i < TRACKER_ENTRIES; i++) begin : g_count_range
    always_comb begin
      m_count_range : assume (u_pipe.rd_word.entry[i].count < 16'd16);
    end
  end

  always_comb begin
    m_single_hit : assume ((u_pipe.hit & (u_pipe.hit - 1'b1)) == '0);
  end
`endif

  // ---------------------------------------------------------------------------
  // Queue model
  // ---------------------------------------------------------------------------
  // VRRs join in order and leave when their table update is written.
  logic [ BANK_WIDTH-1:0] model_bank_q   [DEPTH];
  logic [  ROW_WIDTH-1:0] model_row_q    [DEPTH];
  logic [COUNT_WIDTH-1:0] model_count_q;
  logic                   commit;
  logic [  ROW_WIDTH-1:0] row_at_write_q;
  logic                   vrr_read;

  assign commit   = u_pipe.write_en && u_pipe.p4_vrr_q;
  assign vrr_read = u_pipe.read_en && !u_pipe.lane_take;

  always_ff @(posedge clk) begin
    row_at_write_q <= u_pipe.p3_row_q;
    if (!rst_n) begin
      model_count_q <= '0;
    end else begin
      model_count_q <= model_count_q + COUNT_WIDTH'(vrr_valid && (model_count_q != DEPTH))
                     - COUNT_WIDTH'(commit && (model_count_q != '0));
      for (int i = 0; i < DEPTH; i++) begin
        automatic int slot = commit ? i + 1 : i;
        if (slot < DEPTH) begin
          model_bank_q[i] <= model_bank_q[slot];
          model_row_q[i]  <= model_row_q[slot];
        end
        if (vrr_valid && (COUNT_WIDTH'(i) == model_count_q - COUNT_WIDTH'(commit))) begin
          model_bank_q[i] <= vrr_bank;
          model_row_q[i]  <= vrr_row;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Period-end model
  // ---------------------------------------------------------------------------
  // Written from section 11.2 on the word read: the counts after step 1, the
  // lowest count m before it, and the period end with T of the cycle after
  // the read. TRK_GAP is taken one cycle later and the pending bit one cycle
  // after that, each in a register that moves with the pipeline.
  localparam int ENTRIES = TRACKER_ENTRIES;

  typedef logic [TRK_COUNT_WIDTH-1:0] count_t;

  count_t                        read_count        [ENTRIES];
  count_t                        step1_count       [ENTRIES];
  count_t                        read_min;
  count_t                        step1_top;
  int                            miss_idx;
  logic                          read_hit;
  logic                          read_period_end;

  always_comb begin
    read_min = u_pipe.rd_word.entry[0].count;
    miss_idx = 0;
    read_hit = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      read_count[i] = u_pipe.rd_word.entry[i].count;
      if (read_count[i] < read_min) begin
        read_min = read_count[i];
        miss_idx = i;
      end
    end
    for (int i = 0; i < ENTRIES; i++) begin
      step1_count[i] = read_count[i];
      if ((read_count[i] != '0) && (u_pipe.rd_word.entry[i].row == u_pipe.p1_row_q)) begin
        step1_count[i] = read_count[i] + 1'b1;
        read_hit       = 1'b1;
      end
    end
    if (!read_hit) step1_count[miss_idx] = read_min + 1'b1;
    step1_top = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (step1_count[i] > step1_top) step1_top = step1_count[i];
    end
    read_period_end = ({1'b0, u_pipe.rd_word.period} + 1'b1) >= {1'b0, trk_period};
  end

  // Stage registers of the model, named by the cycle after the read
  logic                        s2_end;
  count_t                      s2_top;
  count_t                      s2_min;
  logic [IDX_MODEL_WIDTH-1:0]  s2_tie;
  logic [     BANK_WIDTH-1:0]  s2_bank;
  logic                        s3_end;
  logic                        s3_gap_met;
  logic                        s3_exact;
  logic [IDX_MODEL_WIDTH-1:0]  s3_tie;
  logic [     BANK_WIDTH-1:0]  s3_bank;
  logic                        s4_end;
  logic                        s4_gap_met;
  logic                        s4_exact;
  logic                        s4_pending;
  logic [IDX_MODEL_WIDTH-1:0]  s4_tie;

  always_ff @(posedge clk) begin
    s2_end     <= read_period_end;
    s2_top     <= step1_top;
    s2_min     <= read_min;
    s2_tie     <= u_pipe.rd_word.tie;
    s2_bank    <= u_pipe.p1_bank_q;
    s3_end     <= s2_end;
    s3_gap_met <= {1'b0, s2_top} >= ({1'b0, s2_min} + (TRK_COUNT_WIDTH + 1)'(trk_gap));
    s3_exact   <= ({1'b0, s2_top} == ({1'b0, s2_min} + (TRK_COUNT_WIDTH + 1)'(trk_gap)))
               && (trk_gap != '0);
    s3_tie     <= s2_tie;
    s3_bank    <= s2_bank;
    s4_end     <= s3_end;
    s4_gap_met <= s3_gap_met;
    s4_exact   <= s3_exact;
    s4_pending <= pending[s3_bank];
    s4_tie     <= s3_tie;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic check;
  logic check_write;

  // The model registers hold the written update from the fourth cycle on
  logic [2:0] settle_q = '0;

  always_ff @(posedge clk) begin
    if (settle_q != 3'd4) settle_q <= settle_q + 1'b1;
  end

  assign check = !init_q && rst_n;

  always_comb begin
    if (check) begin
      // A VRR never arrives at a full queue
      a_no_overflow : assert (!vrr_valid || (model_count_q != DEPTH));

      // A VRR update is written only for a queued VRR, the oldest, with its
      // bank and row, so every queued VRR is entered exactly once and in order
      a_commit_head :
      assert (!commit || ((model_count_q != '0) && (u_pipe.p4_bank_q == model_bank_q[0])
                          && (row_at_write_q == model_row_q[0])));

      // A VRR read is for the oldest queued VRR
      a_read_head :
      assert (!vrr_read || ((model_count_q != '0) && (u_pipe.read_bank == model_bank_q[0])
                            && (u_pipe.read_row == model_row_q[0])));

      // Induction helpers on the queue registers
      l_count : assert (u_pipe.queue_count_q == model_count_q);
      l_room : assert (!outstanding_q || (model_count_q < DEPTH));
      l_count_range : assert (model_count_q <= DEPTH);
      l_tail : assert (u_pipe.queue_tail_q == (u_pipe.queue_head_q + 2'(model_count_q)));
    end
  end

  assign check_write = check && (settle_q == 3'd4) && u_pipe.write_en;

`ifdef CRN_PERIOD_END
  always_comb begin
    if (check_write) begin
      // A period end with no pending mitigation mitigates exactly when the
      // top count after step 1 is m + TRK_GAP or more
      a_gap_mitigate : assert (!(s4_end && !s4_pending) || (mit_valid == s4_gap_met));

      // A skipped period end restarts the period and keeps the tie pointer
      a_gap_skip :
      assert (!(s4_end && !s4_pending && !s4_gap_met)
              || (!hold_set && (u_pipe.p4_word_q.period == '0) && (u_pipe.p4_word_q.tie == s4_tie)));

      // A period end with a pending mitigation holds the bank, whatever the gap
      a_gap_hold : assert (!(s4_end && s4_pending) || (hold_set && !mit_valid));

      // No mitigation and no hold without a period end
      a_gap_no_end : assert (s4_end || (!mit_valid && !hold_set));
    end
  end
`endif

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    always_comb begin
      if (check && (i < int'(model_count_q))) begin
        l_bank : assert (u_pipe.queue_bank_q[u_pipe.queue_head_q+2'(i)] == model_bank_q[i]);
        l_row : assert (u_pipe.queue_row_q[u_pipe.queue_head_q+2'(i)] == model_row_q[i]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (check) begin
      c_commit : cover (commit && (model_count_q == 3'd3));
      c_gap_skip : cover (check_write && s4_end && !s4_pending && !s4_gap_met && (trk_gap != '0));
      c_gap_exact : cover (check_write && mit_valid && s4_exact);
      c_squash :
      cover (|(u_pipe.squash & u_pipe.flight_vrr & u_pipe.flight_valid) && (model_count_q == 3'd2));
    end
  end

endmodule
