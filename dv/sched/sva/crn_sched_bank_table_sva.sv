// =============================================================================
// crn_sched_bank_table_sva.sv : bank table state and issue readiness checks
// =============================================================================

module crn_sched_bank_table_sva
  import crn_sched_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             row_valid,
    input row_cmd_e                                         row_cmd,
    input logic     [     RANK_WIDTH-1:0]                   row_rank,
    input logic     [    GROUP_WIDTH-1:0]                   row_group,
    input logic     [BANK_ADDR_WIDTH-1:0]                   row_bank,
    input logic                                             col_valid,
    input col_cmd_e                                         col_cmd,
    input logic     [     RANK_WIDTH-1:0]                   col_rank,
    input logic     [    GROUP_WIDTH-1:0]                   col_group,
    input logic     [BANK_ADDR_WIDTH-1:0]                   col_bank,
    input logic     [    TOTAL_BANKS-1:0]                   open,
    input logic     [      NUM_RANKS-1:0]                   unknown,
    input logic     [    TOTAL_BANKS-1:0]                   act_ready,
    input logic     [    TOTAL_BANKS-1:0]                   pre_ready,
    input logic     [    TOTAL_BANKS-1:0]                   rd_ready,
    input logic     [    TOTAL_BANKS-1:0]                   wr_ready,
    input logic     [    TOTAL_BANKS-1:0]                   idle,
    input logic     [    TOTAL_BANKS-1:0]                   timeout,
    input logic     [    TOTAL_BANKS-1:0]                   rd_ready_no_switch,
    input logic     [    TOTAL_BANKS-1:0]                   wr_ready_no_switch,
    input logic     [      NUM_RANKS-1:0]                   rank_pre_ready,
    input logic     [      NUM_RANKS-1:0]                   rank_idle,
    input logic     [      NUM_RANKS-1:0][REFRESH_SETS-1:0] set_pre_ready,
    input logic     [      NUM_RANKS-1:0][REFRESH_SETS-1:0] set_idle
);

  localparam int CYCLE_WIDTH = 32;

  // ---------------------------------------------------------------------------
  // Cycles since reset
  // ---------------------------------------------------------------------------
  // The first cycle after reset is cycle 0, as for the start wait.
  logic [CYCLE_WIDTH-1:0] cycle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> (unknown == '1)
      && (act_ready == '0) && (pre_ready == '0) && (rd_ready == '0) && (wr_ready == '0)
      && (idle == '0) && (timeout == '0)
      && (rd_ready_no_switch == '0) && (wr_ready_no_switch == '0) && (rank_pre_ready == '0) && (rank_idle == '0)
      && (set_pre_ready == '0) && (set_idle == '0));

  // ---------------------------------------------------------------------------
  // Readiness against bank state
  // ---------------------------------------------------------------------------
  a_act_closed :
  assert property (@(posedge clk) disable iff (!rst_n) (act_ready & open) == '0);

  a_act_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (act_ready & ~idle) == '0);

  a_idle_closed :
  assert property (@(posedge clk) disable iff (!rst_n) (idle & open) == '0);

  a_pre_open :
  assert property (@(posedge clk) disable iff (!rst_n) (pre_ready & ~open) == '0);

  a_rd_open :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_ready & ~open) == '0);

  a_wr_open :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_ready & ~open) == '0);

  a_rd_switch_subset :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_ready & ~rd_ready_no_switch) == '0);

  a_wr_switch_subset :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_ready & ~wr_ready_no_switch) == '0);

  a_switch_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((rd_ready_no_switch | wr_ready_no_switch) & ~open) == '0);

  a_timeout_open :
  assert property (@(posedge clk) disable iff (!rst_n) (timeout & ~open) == '0);

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    logic [BANKS-1:0] any_ready;

    assign any_ready = act_ready[r*BANKS+:BANKS] | pre_ready[r*BANKS+:BANKS]
        | rd_ready[r*BANKS+:BANKS] | wr_ready[r*BANKS+:BANKS]
        | idle[r*BANKS+:BANKS] | timeout[r*BANKS+:BANKS]
        | rd_ready_no_switch[r*BANKS+:BANKS] | wr_ready_no_switch[r*BANKS+:BANKS];

    a_unknown_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) unknown[r] |->
        (any_ready == '0) && !rank_idle[r] && (set_pre_ready[r] == '0) && (set_idle[r] == '0));

    a_unknown_open :
    assert property (@(posedge clk) disable iff (!rst_n) unknown[r] |-> (&open[r*BANKS+:BANKS]));

    a_start_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        (rank_pre_ready[r] && unknown[r]) |-> (cycle_q >= START_WAIT - 1));

    a_rank_idle_closed :
    assert property (@(posedge clk) disable iff (!rst_n) rank_idle[r] |-> (&idle[r*BANKS+:BANKS]));

    a_rank_pre_not_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !(rank_pre_ready[r] && rank_idle[r]));

    // With no bank of the rank open, PREab readiness comes from banks
    // closing by auto-precharge, each in the one cycle before its point, so
    // it never lasts two cycles
    logic rank_pre_closed;
    logic rank_pre_closed_q;

    assign rank_pre_closed = rank_pre_ready[r] && (open[r*BANKS+:BANKS] == '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rank_pre_closed_q <= 1'b0;
      end else begin
        rank_pre_closed_q <= rank_pre_closed;
      end
    end

    a_rank_pre_point :
    assert property (@(posedge clk) disable iff (!rst_n) !(rank_pre_closed && rank_pre_closed_q));

    for (genvar s = 0; s < REFRESH_SETS; s++) begin : g_set
      localparam logic [BANKS-1:0] SET_MASK = SET0_BANKS << s;

      a_set_idle_closed :
      assert property (@(posedge clk) disable iff (!rst_n)
          set_idle[r][s] |-> ((idle[r*BANKS+:BANKS] & SET_MASK) == SET_MASK));
    end
  end

  // ---------------------------------------------------------------------------
  // Issued commands against the readiness of the cycle before
  // ---------------------------------------------------------------------------
  // A bit seen in cycle t - 1 allows the command in cycle t, so a command
  // whose bit was low breaks a timing rule or a state rule of the bank.
  logic [FLAT_BANK_WIDTH-1:0] row_flat;
  logic [FLAT_BANK_WIDTH-1:0] col_flat;
  logic [      SET_WIDTH-1:0] row_set;
  logic                       col_read;
  logic                       row_all_bank;
  logic                       row_same_bank;

  assign row_flat = flat_bank(row_rank, row_group, row_bank);
  assign col_flat = flat_bank(col_rank, col_group, col_bank);
  assign row_set = row_bank;
  assign col_read = (col_cmd == COL_RD) || (col_cmd == COL_RDA);
  assign row_all_bank = (row_cmd == ROW_PREAB) || (row_cmd == ROW_REFAB) || (row_cmd == ROW_RFMAB);
  assign row_same_bank = (row_cmd == ROW_PRESB) || (row_cmd == ROW_REFSB) || (row_cmd == ROW_RFMSB);

  logic [TOTAL_BANKS-1:0]                   act_ready_q;
  logic [TOTAL_BANKS-1:0]                   pre_ready_q;
  logic [TOTAL_BANKS-1:0]                   rd_ready_q;
  logic [TOTAL_BANKS-1:0]                   wr_ready_q;
  logic [  NUM_RANKS-1:0]                   rank_pre_ready_q;
  logic [  NUM_RANKS-1:0]                   rank_idle_q;
  logic [  NUM_RANKS-1:0][REFRESH_SETS-1:0] set_pre_ready_q;
  logic [  NUM_RANKS-1:0][REFRESH_SETS-1:0] set_idle_q;
  logic                                     row_allowed;
  logic                                     col_allowed;

  always_ff @(posedge clk) begin
    act_ready_q      <= act_ready;
    pre_ready_q      <= pre_ready;
    rd_ready_q       <= rd_ready;
    wr_ready_q       <= wr_ready;
    rank_pre_ready_q <= rank_pre_ready;
    rank_idle_q      <= rank_idle;
    set_pre_ready_q  <= set_pre_ready;
    set_idle_q       <= set_idle;
  end

  always_comb begin
    case (row_cmd)
      ROW_ACT:   row_allowed = act_ready_q[row_flat];
      ROW_PRE:   row_allowed = pre_ready_q[row_flat];
      ROW_PRESB: row_allowed = set_pre_ready_q[row_rank][row_set];
      ROW_PREAB: row_allowed = rank_pre_ready_q[row_rank];
      ROW_REFAB: row_allowed = rank_idle_q[row_rank];
      ROW_RFMAB: row_allowed = rank_idle_q[row_rank];
      default:   row_allowed = set_idle_q[row_rank][row_set];
    endcase
  end

  assign col_allowed = col_read ? rd_ready_q[col_flat] : wr_ready_q[col_flat];

  a_row_ready :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> row_allowed)
  else
    $error(
        "row command %0d to rank %0d group %0d bank %0d without readiness in the cycle before",
        row_cmd,
        row_rank,
        row_group,
        row_bank
    );

  a_col_ready :
  assert property (@(posedge clk) disable iff (!rst_n) col_valid |-> col_allowed)
  else
    $error(
        "column command %0d to rank %0d group %0d bank %0d without readiness in the cycle before",
        col_cmd,
        col_rank,
        col_group,
        col_bank
    );

  // The table updates each bank from one slot per cycle
  a_slots_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (row_valid && col_valid) |->
      (row_rank != col_rank)
      || (!row_all_bank && !row_same_bank && (row_flat != col_flat))
      || (row_same_bank && (row_set != col_bank)));

endmodule

bind crn_sched_bank_table crn_sched_bank_table_sva u_crn_sched_bank_table_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .row_valid         (issue.row_valid),
    .row_cmd           (issue.row_cmd),
    .row_rank          (issue.row_rank),
    .row_group         (issue.row_group),
    .row_bank          (issue.row_bank),
    .col_valid         (issue.col_valid),
    .col_cmd           (issue.col_cmd),
    .col_rank          (issue.col_rank),
    .col_group         (issue.col_group),
    .col_bank          (issue.col_bank),
    .open              (bank.open),
    .unknown           (bank.unknown),
    .act_ready         (bank.act_ready),
    .pre_ready         (bank.pre_ready),
    .rd_ready          (bank.rd_ready),
    .wr_ready          (bank.wr_ready),
    .idle              (bank.idle),
    .timeout           (bank.timeout),
    .rd_ready_no_switch(bank.rd_ready_no_switch),
    .wr_ready_no_switch(bank.wr_ready_no_switch),
    .rank_pre_ready    (bank.rank_pre_ready),
    .rank_idle         (bank.rank_idle),
    .set_pre_ready     (bank.set_pre_ready),
    .set_idle          (bank.set_idle)
);
