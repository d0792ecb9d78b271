// =============================================================================
// crn_sched_events.sv : scheduler errors, interrupt and event counters
// =============================================================================

module crn_sched_events
  import crn_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Interrupt
    output logic irq,

    // Unit buses
    crn_sched_stat_if.regs    stat,
    crn_sched_issue_if.unit   issue,
    crn_sched_event_if.events events
);

  typedef logic [1:0] step_t;

  // ---------------------------------------------------------------------------
  // Errors and capture
  // ---------------------------------------------------------------------------
  logic         [NUM_ERRORS-1:0] status_q;
  err_capture_t                  capture_q;
  logic                          irq_q;

  logic         [NUM_ERRORS-1:0] raise;
  logic         [NUM_ERRORS-1:0] status_kept;
  logic         [NUM_ERRORS-1:0] status_next;
  err_capture_t                  raise_capture;

  assign raise[ERR_RD_RANK_OFF] = stat.drop[0];
  assign raise[ERR_WR_RANK_OFF] = stat.drop[1];
  assign raise[ERR_URGENT_LATE] = stat.urgent_late;
  assign raise[ERR_MAINT_RANK_OFF] = stat.maint_rank_off;

  assign status_kept = status_q & ~events.status_clear;
  assign status_next = status_kept | raise;

  // Lowest raised cause wins when several rise together
  always_comb begin
    raise_capture       = '0;
    raise_capture.valid = 1'b1;
    if (raise[ERR_RD_RANK_OFF]) begin
      raise_capture.cause = ERR_CAUSE_WIDTH'(ERR_RD_RANK_OFF);
      raise_capture.rank  = stat.drop_rank[0];
      raise_capture.tag   = stat.drop_tag[0];
    end else if (raise[ERR_WR_RANK_OFF]) begin
      raise_capture.cause = ERR_CAUSE_WIDTH'(ERR_WR_RANK_OFF);
      raise_capture.rank  = stat.drop_rank[1];
      raise_capture.tag   = stat.drop_tag[1];
    end else if (raise[ERR_URGENT_LATE]) begin
      raise_capture.cause = ERR_CAUSE_WIDTH'(ERR_URGENT_LATE);
      raise_capture.rank  = stat.maint_rank;
    end else begin
      raise_capture.cause = ERR_CAUSE_WIDTH'(ERR_MAINT_RANK_OFF);
      raise_capture.rank  = stat.maint_rank;
    end
  end

  // An error that arrives with a clear that empties ERR_STATUS is the first
  // one of the new set and is captured.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q  <= '0;
      capture_q <= '0;
      irq_q     <= 1'b0;
    end else begin
      status_q <= status_next;
      irq_q    <= |(status_q & events.irq_en);
      if ((raise != '0) && (status_kept == '0)) begin
        capture_q <= raise_capture;
      end else if (status_next == '0) begin
        capture_q <= '0;
      end
    end
  end

  // Reset forces irq low in its first cycle too, before the flop clears
  assign irq            = irq_q && rst_n;
  assign events.status  = status_q;
  assign events.capture = capture_q;

  // ---------------------------------------------------------------------------
  // Counter events
  // ---------------------------------------------------------------------------
  function automatic step_t pair_count(input logic [1:0] pair);
    return step_t'(pair[0]) + step_t'(pair[1]);
  endfunction

  logic  row_issued;
  logic  col_read;
  logic  col_write;
  logic  turn;
  logic  col_seen_q;
  logic  col_write_q;
  step_t step        [NUM_EVENT_COUNTERS];

  assign row_issued = issue.row_valid;
  assign col_read = issue.col_valid && ((issue.col_cmd == COL_RD) || (issue.col_cmd == COL_RDA));
  assign col_write = issue.col_valid && ((issue.col_cmd == COL_WR) || (issue.col_cmd == COL_WRA));
  assign turn = col_seen_q && ((col_read && col_write_q) || (col_write && !col_write_q));

  always_comb begin
    step[COUNT_RD] = step_t'(col_read);
    step[COUNT_WR] = step_t'(col_write);
    step[COUNT_ACT] = step_t'(row_issued && (issue.row_cmd == ROW_ACT));
    step[COUNT_PRE]      = step_t'(row_issued && ((issue.row_cmd == ROW_PRE)
                                               || (issue.row_cmd == ROW_PRESB)
                                               || (issue.row_cmd == ROW_PREAB)));
    step[COUNT_HIT] = pair_count(stat.alloc_hit);
    step[COUNT_MISS] = pair_count(stat.alloc_miss);
    step[COUNT_CONFLICT] = pair_count(stat.alloc_conflict);
    step[COUNT_TURN] = step_t'(turn);
    step[COUNT_REFAB] = step_t'(row_issued && issue.maint_hs && (issue.row_cmd == ROW_REFAB));
    step[COUNT_REFSB] = step_t'(row_issued && issue.maint_hs && (issue.row_cmd == ROW_REFSB));
    step[COUNT_RFMAB] = step_t'(row_issued && issue.maint_hs && (issue.row_cmd == ROW_RFMAB));
    step[COUNT_RFMSB] = step_t'(row_issued && issue.maint_hs && (issue.row_cmd == ROW_RFMSB));
    step[COUNT_VRR] = step_t'(row_issued && issue.maint_hs && issue.row_vrr);
  end

  // Direction of the last column command since reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      col_seen_q  <= 1'b0;
      col_write_q <= 1'b0;
    end else if (issue.col_valid) begin
      col_seen_q  <= 1'b1;
      col_write_q <= col_write;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // The sums are formed from the count alone and the event only selects one,
  // to keep the late kill of the issue stage off the 32-bit adders.
  event_count_t count_q[NUM_EVENT_COUNTERS];

  for (genvar c = 0; c < NUM_EVENT_COUNTERS; c++) begin : g_count
    event_count_t plus_one;
    event_count_t plus_two;

    assign plus_one = count_q[c] + event_count_t'(1);
    assign plus_two = count_q[c] + event_count_t'(2);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count_q[c] <= '0;
      end else begin
        unique case (step[c])
          step_t'(1): count_q[c] <= plus_one;
          step_t'(2): count_q[c] <= plus_two;
          default:    count_q[c] <= count_q[c];
        endcase
      end
    end

    assign events.count[c] = count_q[c];
  end

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic unused_inputs;

  assign unused_inputs = ^{issue.row_rank,
                           issue.row_group,
                           issue.row_bank,
                           issue.row_row,
                           issue.row_banks,
                           issue.row_queued,
                           issue.row_write,
                           issue.row_index,
                           issue.col_rank,
                           issue.col_group,
                           issue.col_bank,
                           issue.col_col,
                           issue.col_tag,
                           issue.col_write,
                           issue.col_index,
                           issue.col_auto_pre};

endmodule
