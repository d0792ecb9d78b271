// =============================================================================
// crn_sched_regs_sva.sv : scheduler register access and counter assertions
// =============================================================================

module crn_sched_regs_sva
  import crn_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input logic                        psel,
    input logic                        penable,
    input logic                        pwrite,
    input logic [  APB_ADDR_WIDTH-1:0] paddr,
    input logic [  APB_DATA_WIDTH-1:0] pwdata,
    input logic [APB_DATA_WIDTH/8-1:0] pstrb,
    input logic [  APB_DATA_WIDTH-1:0] prdata,
    input logic                        pready,
    input logic                        pslverr,
    input logic                        irq,

    // Unit state
    input logic                            en_q,
    input logic                            page_close_q,
    input logic    [        NUM_RANKS-1:0] rank_en_q,
    input timing_t                         timing_q,
    input policy_t                         policy_q,
    input logic    [       NUM_ERRORS-1:0] irq_en_q,
    input logic    [       NUM_ERRORS-1:0] status_q,
    input logic    [                 31:0] capture_word,
    input logic    [EVENT_COUNT_WIDTH-1:0] count_q     [13],

    // Status and issue buses
    input logic     [RQ_COUNT_WIDTH-1:0] rq_count,
    input logic     [WQ_COUNT_WIDTH-1:0] wq_count,
    input logic     [               1:0] alloc_hit,
    input logic     [               1:0] alloc_miss,
    input logic     [               1:0] alloc_conflict,
    input logic     [               1:0] drop,
    input logic                          urgent_late,
    input logic                          maint_rank_off,
    input logic                          row_valid,
    input row_cmd_e                      row_cmd,
    input logic                          row_vrr,
    input logic                          maint_hs,
    input logic                          col_valid,
    input col_cmd_e                      col_cmd
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_RANK_EN = 12'h00C;
  localparam logic [11:0] ADDR_ERR_STATUS = 12'h014;
  localparam logic [11:0] ADDR_TIMING0 = 12'h040;
  localparam logic [11:0] ADDR_TIMING4 = 12'h050;

  localparam int NUM_COUNTERS = 13;

  typedef logic [EVENT_COUNT_WIDTH-1:0] count_t;

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  // Kept as registers so that each property below reads one cycle only.
  // out_of_reset_q marks the first cycle after reset, valid_q every cycle
  // whose previous-cycle copies are from outside reset.
  logic                     out_of_reset_q;
  logic                     valid_q;
  logic                     refused_q;
  logic                     status_write_q;
  logic    [NUM_ERRORS-1:0] clear_bits_q;
  logic                     setup_locked_q;
  logic                     lock_hit_q;
  logic                     unlocked_write_q;
  logic                     en_prev_q;
  logic                     page_close_prev_q;
  logic    [ NUM_RANKS-1:0] rank_en_prev_q;
  timing_t                  timing_prev_q;
  policy_t                  policy_prev_q;
  logic    [NUM_ERRORS-1:0] irq_en_prev_q;
  logic    [NUM_ERRORS-1:0] status_prev_q;
  logic    [NUM_ERRORS-1:0] raise_prev_q;
  logic                     irq_expected_q;

  logic                     completes;
  logic                     setup;
  logic                     locked;
  logic    [NUM_ERRORS-1:0] raise;
  logic    [          31:0] strobe_mask;

  assign completes = psel && penable && pready;
  assign setup = psel && (!penable || !pready);
  assign locked = en_q || (rq_count != '0) || (wq_count != '0);
  assign raise = {maint_rank_off, urgent_late, drop};

  always_comb begin
    for (int b = 0; b < 4; b++) strobe_mask[8*b+:8] = {8{pstrb[b]}};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
      valid_q        <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
      valid_q        <= out_of_reset_q;
    end
    refused_q         <= completes && pwrite && pslverr;
    status_write_q    <= completes && pwrite && !pslverr && (paddr == ADDR_ERR_STATUS);
    clear_bits_q      <= pwdata[NUM_ERRORS-1:0] & strobe_mask[NUM_ERRORS-1:0];
    unlocked_write_q  <= completes && pwrite && !pslverr && !setup_locked_q;
    en_prev_q         <= en_q;
    page_close_prev_q <= page_close_q;
    rank_en_prev_q    <= rank_en_q;
    timing_prev_q     <= timing_q;
    policy_prev_q     <= policy_q;
    irq_en_prev_q     <= irq_en_q;
    status_prev_q     <= status_q;
    raise_prev_q      <= raise;
    irq_expected_q    <= |(status_q & irq_en_q);
  end

  logic                  nothing_written;
  logic [NUM_ERRORS-1:0] status_cleared;
  logic [NUM_ERRORS-1:0] status_raised;
  logic                  lock_state_moved;

  assign status_cleared = status_prev_q & ~status_q;
  assign status_raised = status_q & ~status_prev_q;
  assign lock_state_moved = (timing_q != timing_prev_q) || (rank_en_q != rank_en_prev_q)
                         || (page_close_q != page_close_prev_q);
  assign nothing_written = (en_q == en_prev_q)
                        && !lock_state_moved
                        && (policy_q == policy_prev_q)
                        && (irq_en_q == irq_en_prev_q)
                        && (status_cleared == '0);

  // ---------------------------------------------------------------------------
  // Legal values
  // ---------------------------------------------------------------------------
  function automatic logic timing_legal(input timing_t t);
    logic [TIMING_WIDTH*17-1:0] flat;
    logic                       ok;
    flat = t;
    ok   = 1'b1;
    for (int f = 0; f < 17; f++) begin
      if (int'(flat[TIMING_WIDTH*f+:TIMING_WIDTH]) < TIMING_MIN) ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic logic policy_legal(input policy_t p);
    return (int'(p.wr_high) >= 1) && (int'(p.wr_high) <= 32)
        && (p.wr_low < p.wr_high)
        && (int'(p.wr_min) >= 1) && (int'(p.wr_min) <= 32)
        && (p.hit_cap != '0)
        && (p.wr_age_max != '0)
        && (p.rd_age_max != '0)
        && (p.page_timeout != '0);
  endfunction

  // ---------------------------------------------------------------------------
  // Requester protocol
  // ---------------------------------------------------------------------------
  logic [APB_ADDR_WIDTH+APB_DATA_WIDTH+APB_DATA_WIDTH/8:0] request;

  assign request = {paddr, pwrite, pwdata, pstrb};

  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(request));

  a_wait_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready |=> $stable(
      request
  ));

  a_wait_held :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready |=> psel && penable);

  // ---------------------------------------------------------------------------
  // Completer handshake
  // ---------------------------------------------------------------------------
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  a_error_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pslverr);

  a_irq_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !irq);

  a_ready_low_after_reset :
  assert property (@(posedge clk) rst_n && !out_of_reset_q |-> !pready);

  a_zero_wait :
  assert property (@(posedge clk) rst_n && out_of_reset_q |-> pready);

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready);

  a_read_data_in_read_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(psel && penable && !pwrite) |-> prdata == '0);

  a_refused_read_no_data :
  assert property (@(posedge clk) disable iff (!rst_n) completes && pslverr |-> prdata == '0);

  // ---------------------------------------------------------------------------
  // Locks and ranges
  // ---------------------------------------------------------------------------
  logic lock_target;

  assign lock_target = (paddr >= ADDR_TIMING0 && paddr <= ADDR_TIMING4) || (paddr == ADDR_RANK_EN)
                    || ((paddr == ADDR_CTRL) && pstrb[0] && (pwdata[1] != page_close_q));

  // The outcome of a transfer is decided in its setup phase
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_locked_q <= 1'b0;
      lock_hit_q     <= 1'b0;
    end else if (setup) begin
      setup_locked_q <= locked;
      lock_hit_q     <= pwrite && lock_target && locked;
    end
  end

  a_locked_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n) completes && lock_hit_q |-> pslverr);

  a_lock_state_moves_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_q && lock_state_moved |-> unlocked_write_q);

  a_refused_write_no_change :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q && refused_q |-> nothing_written);

  a_timing_legal :
  assert property (@(posedge clk) disable iff (!rst_n) timing_legal(timing_q));

  a_policy_legal :
  assert property (@(posedge clk) disable iff (!rst_n) policy_legal(policy_q));

  // ---------------------------------------------------------------------------
  // Errors and interrupt
  // ---------------------------------------------------------------------------
  a_status_rises_by_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_q |-> (status_raised & ~raise_prev_q) == '0);

  a_status_clears_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_q |-> (status_cleared & ~(status_write_q ? clear_bits_q : '0)) == '0);

  a_raised_bit_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_q |-> (raise_prev_q & ~status_q) == '0);

  a_capture_valid :
  assert property (@(posedge clk) disable iff (!rst_n) capture_word[31] == (status_q != '0));

  a_irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q |-> irq == irq_expected_q);

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // Events counted here from the buses. An event shows in its counter from
  // the next cycle.
  function automatic count_t pair(input logic [1:0] bits);
    return count_t'(bits[0]) + count_t'(bits[1]);
  endfunction

  logic   col_seen_q;
  logic   col_write_q;
  logic   col_is_write;
  count_t events       [NUM_COUNTERS];
  count_t total_q      [NUM_COUNTERS];
  count_t events_prev_q[NUM_COUNTERS];
  count_t count_prev_q [NUM_COUNTERS];

  assign col_is_write = (col_cmd == COL_WR) || (col_cmd == COL_WRA);

  always_comb begin
    events[0]  = count_t'(col_valid && !col_is_write);
    events[1]  = count_t'(col_valid && col_is_write);
    events[2]  = count_t'(row_valid && (row_cmd == ROW_ACT));
    events[3]  = count_t'(row_valid && (row_cmd inside {ROW_PRE, ROW_PRESB, ROW_PREAB}));
    events[4]  = pair(alloc_hit);
    events[5]  = pair(alloc_miss);
    events[6]  = pair(alloc_conflict);
    events[7]  = count_t'(col_valid && col_seen_q && (col_is_write != col_write_q));
    events[8]  = count_t'(row_valid && maint_hs && (row_cmd == ROW_REFAB));
    events[9]  = count_t'(row_valid && maint_hs && (row_cmd == ROW_REFSB));
    events[10] = count_t'(row_valid && maint_hs && (row_cmd == ROW_RFMAB));
    events[11] = count_t'(row_valid && maint_hs && (row_cmd == ROW_RFMSB));
    events[12] = count_t'(row_valid && maint_hs && row_vrr);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      col_seen_q  <= 1'b0;
      col_write_q <= 1'b0;
    end else if (col_valid) begin
      col_seen_q  <= 1'b1;
      col_write_q <= col_is_write;
    end
  end

  for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_count
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        total_q[c] <= '0;
      end else begin
        total_q[c] <= total_q[c] + events[c];
      end
      events_prev_q[c] <= events[c];
      count_prev_q[c]  <= count_q[c];
    end

    a_counter_step :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid_q |-> (count_q[c] - count_prev_q[c]) <= events_prev_q[c]);

    a_counter_total :
    assert property (@(posedge clk) disable iff (!rst_n) count_q[c] == total_q[c]);
  end

endmodule

bind crn_sched_regs crn_sched_regs_sva u_crn_sched_regs_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .pstrb         (pstrb),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .irq           (irq),
    .en_q          (en_q),
    .page_close_q  (page_close_q),
    .rank_en_q     (rank_en_q),
    .timing_q      (timing_q),
    .policy_q      (policy_q),
    .irq_en_q      (irq_en_q),
    .status_q      (event_bus.status),
    .capture_word  (word_capture),
    .count_q       (event_bus.count),
    .rq_count      (stat.rq_count),
    .wq_count      (stat.wq_count),
    .alloc_hit     (stat.alloc_hit),
    .alloc_miss    (stat.alloc_miss),
    .alloc_conflict(stat.alloc_conflict),
    .drop          (stat.drop),
    .urgent_late   (stat.urgent_late),
    .maint_rank_off(stat.maint_rank_off),
    .row_valid     (issue.row_valid),
    .row_cmd       (issue.row_cmd),
    .row_vrr       (issue.row_vrr),
    .maint_hs      (issue.maint_hs),
    .col_valid     (issue.col_valid),
    .col_cmd       (issue.col_cmd)
);
