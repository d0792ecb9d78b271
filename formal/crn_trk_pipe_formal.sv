// =============================================================================
// crn_trk_pipe_formal.sv : proof harness of the tracker's VRR queue
// =============================================================================

module crn_trk_pipe_formal
  import crn_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic [TRK_PERIOD_WIDTH-1:0]                 trk_period,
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
  // Properties
  // ---------------------------------------------------------------------------
  logic check;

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
      c_squash :
      cover (|(u_pipe.squash & u_pipe.flight_vrr & u_pipe.flight_valid) && (model_count_q == 3'd2));
    end
  end

endmodule
