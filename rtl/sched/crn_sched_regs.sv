// =============================================================================
// crn_sched_regs.sv : scheduler APB4 register file and access checks
// =============================================================================

module crn_sched_regs
  import crn_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                        psel,
    input  logic                        penable,
    input  logic                        pwrite,
    input  logic [  APB_ADDR_WIDTH-1:0] paddr,
    input  logic [  APB_DATA_WIDTH-1:0] pwdata,
    input  logic [APB_DATA_WIDTH/8-1:0] pstrb,
    input  logic [                 2:0] pprot,
    output logic [  APB_DATA_WIDTH-1:0] prdata,
    output logic                        pready,
    output logic                        pslverr,

    // Interrupt
    output logic irq,

    // Unit buses
    crn_sched_cfg_if.regs   cfg,
    crn_sched_stat_if.regs  stat,
    crn_sched_issue_if.unit issue
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  typedef logic [APB_ADDR_WIDTH-1:0] addr_t;
  typedef logic [APB_DATA_WIDTH-1:0] word_t;

  localparam addr_t ADDR_ID = 12'h000;
  localparam addr_t ADDR_BUILD = 12'h004;
  localparam addr_t ADDR_CTRL = 12'h008;
  localparam addr_t ADDR_RANK_EN = 12'h00C;
  localparam addr_t ADDR_STATUS = 12'h010;
  localparam addr_t ADDR_ERR_STATUS = 12'h014;
  localparam addr_t ADDR_ERR_CAPTURE = 12'h018;
  localparam addr_t ADDR_IRQ_EN = 12'h01C;
  localparam addr_t ADDR_TIMING0 = 12'h040;
  localparam addr_t ADDR_TIMING1 = 12'h044;
  localparam addr_t ADDR_TIMING2 = 12'h048;
  localparam addr_t ADDR_TIMING3 = 12'h04C;
  localparam addr_t ADDR_TIMING4 = 12'h050;
  localparam addr_t ADDR_POLICY0 = 12'h060;
  localparam addr_t ADDR_POLICY1 = 12'h064;
  localparam addr_t ADDR_POLICY2 = 12'h068;
  localparam addr_t ADDR_COUNTERS = 12'h080;

  localparam int VERSION_LSB = 24;

  // Writable registers, one select bit each
  typedef enum int unsigned {
    SEL_CTRL       = 0,
    SEL_RANK_EN    = 1,
    SEL_ERR_STATUS = 2,
    SEL_IRQ_EN     = 3,
    SEL_TIMING0    = 4,
    SEL_TIMING1    = 5,
    SEL_TIMING2    = 6,
    SEL_TIMING3    = 7,
    SEL_TIMING4    = 8,
    SEL_POLICY0    = 9,
    SEL_POLICY1    = 10,
    SEL_POLICY2    = 11
  } sel_e;

  localparam int NUM_SELS = 12;

  localparam int COUNTER_SPAN_WIDTH = 6;
  localparam int COUNTER_INDEX_WIDTH = $clog2(NUM_EVENT_COUNTERS);

  // ---------------------------------------------------------------------------
  // Field positions
  // ---------------------------------------------------------------------------
  localparam int FIELD1_LSB = 8;
  localparam int FIELD2_LSB = 16;
  localparam int FIELD3_LSB = 24;
  localparam int CTRL_EN_BIT = 0;
  localparam int CTRL_PAGE_POLICY_BIT = 1;
  localparam int STATUS_IDLE_BIT = 0;
  localparam int STATUS_WRITE_MODE_BIT = 1;
  localparam int STATUS_RANK_CLOSED_LSB = 4;
  localparam int STATUS_RQ_COUNT_LSB = 8;
  localparam int STATUS_WQ_COUNT_LSB = 16;
  localparam int BUILD_NUM_RANKS_LSB = 16;
  localparam int CAPTURE_RANK_LSB = 4;
  localparam int CAPTURE_TAG_LSB = 8;
  localparam int CAPTURE_VALID_BIT = 31;
  localparam int POLICY1_TIMEOUT_LSB = 16;
  localparam int POLICY2_RD_AGE_MAX_LSB = 16;

  // Policy ranges
  localparam int WR_HIGH_MAX = 32;
  localparam int WR_MIN_MAX = 32;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                     pready_q;
  logic                     pslverr_q;
  word_t                    prdata_q;
  logic    [  NUM_SELS-1:0] write_sel_q;
  word_t                    write_data_q;

  logic                     en_q;
  logic                     page_close_q;
  logic    [ NUM_RANKS-1:0] rank_en_q;
  timing_t                  timing_q;
  policy_t                  policy_q;
  logic    [NUM_ERRORS-1:0] irq_en_q;

  crn_sched_event_if event_bus ();

  // ---------------------------------------------------------------------------
  // APB phases
  // ---------------------------------------------------------------------------
  // A transfer is sampled in its setup phase, or again in an access phase that
  // waits, which happens only when the setup phase fell inside reset.
  logic sample;
  logic complete;

  assign sample   = psel && (!penable || !pready_q);
  assign complete = psel && penable && pready_q;

  // ---------------------------------------------------------------------------
  // Register words
  // ---------------------------------------------------------------------------
  function automatic word_t four_fields(
      input logic [TIMING_WIDTH-1:0] field0, input logic [TIMING_WIDTH-1:0] field1,
      input logic [TIMING_WIDTH-1:0] field2, input logic [TIMING_WIDTH-1:0] field3);
    return word_t'(field0) | (word_t'(field1) << FIELD1_LSB) | (word_t'(field2) << FIELD2_LSB) |
        (word_t'(field3) << FIELD3_LSB);
  endfunction

  word_t word_ctrl;
  word_t word_status;
  word_t word_capture;
  word_t word_build;
  word_t word_timing0;
  word_t word_timing1;
  word_t word_timing2;
  word_t word_timing3;
  word_t word_timing4;
  word_t word_policy0;
  word_t word_policy1;
  word_t word_policy2;

  always_comb begin
    word_ctrl = (word_t'(en_q) << CTRL_EN_BIT) | (word_t'(page_close_q) << CTRL_PAGE_POLICY_BIT);
    word_status  = (word_t'(stat.idle) << STATUS_IDLE_BIT)
                 | (word_t'(stat.write_mode) << STATUS_WRITE_MODE_BIT)
                 | (word_t'(stat.rank_closed) << STATUS_RANK_CLOSED_LSB)
                 | (word_t'(stat.rq_count) << STATUS_RQ_COUNT_LSB)
                 | (word_t'(stat.wq_count) << STATUS_WQ_COUNT_LSB);
    word_capture = (word_t'(event_bus.capture.valid) << CAPTURE_VALID_BIT)
                 | (word_t'(event_bus.capture.tag) << CAPTURE_TAG_LSB)
                 | (word_t'(event_bus.capture.rank) << CAPTURE_RANK_LSB)
                 | word_t'(event_bus.capture.cause);
    word_build   = word_t'(RQ_DEPTH)
                 | (word_t'(WQ_DEPTH) << FIELD1_LSB)
                 | (word_t'(NUM_RANKS) << BUILD_NUM_RANKS_LSB)
                 | (word_t'(SCHED_VERSION) << VERSION_LSB);
    word_timing0 = four_fields(timing_q.trcd, timing_q.trp, timing_q.tras, timing_q.trc);
    word_timing1 = four_fields(timing_q.trrd_s, timing_q.trrd_l, timing_q.tfaw, timing_q.trefsbrd);
    word_timing2 = four_fields(timing_q.trtp, timing_q.twr, timing_q.tccd_s, timing_q.tccd_l);
    word_timing3 = four_fields(timing_q.tccd_l_wr, timing_q.twtr_s, timing_q.twtr_l, timing_q.trtw);
    word_timing4 = word_t'(timing_q.trtrs);
    word_policy0 =
        four_fields(policy_q.wr_high, policy_q.wr_low, policy_q.wr_min, policy_q.hit_cap);
    word_policy1 = word_t'(policy_q.wr_age_max) |
        (word_t'(policy_q.page_timeout) << POLICY1_TIMEOUT_LSB);
    word_policy2 = word_t'(policy_q.maint_defer) |
        (word_t'(policy_q.rd_age_max) << POLICY2_RD_AGE_MAX_LSB);
  end

  // ---------------------------------------------------------------------------
  // Address decode and read mux
  // ---------------------------------------------------------------------------
  word_t                           read_word;
  logic                            mapped;
  logic                            read_only;
  logic  [           NUM_SELS-1:0] decode_sel;
  logic  [COUNTER_INDEX_WIDTH-1:0] counter_index;

  assign counter_index = paddr[2+:COUNTER_INDEX_WIDTH];

  always_comb begin
    read_word  = '0;
    mapped     = 1'b1;
    read_only  = 1'b0;
    decode_sel = '0;

    unique case (paddr)
      ADDR_ID: begin
        read_word = SCHED_ID;
        read_only = 1'b1;
      end
      ADDR_BUILD: begin
        read_word = word_build;
        read_only = 1'b1;
      end
      ADDR_CTRL: begin
        read_word            = word_ctrl;
        decode_sel[SEL_CTRL] = 1'b1;
      end
      ADDR_RANK_EN: begin
        read_word               = word_t'(rank_en_q);
        decode_sel[SEL_RANK_EN] = 1'b1;
      end
      ADDR_STATUS: begin
        read_word = word_status;
        read_only = 1'b1;
      end
      ADDR_ERR_STATUS: begin
        read_word                  = word_t'(event_bus.status);
        decode_sel[SEL_ERR_STATUS] = 1'b1;
      end
      ADDR_ERR_CAPTURE: begin
        read_word = word_capture;
        read_only = 1'b1;
      end
      ADDR_IRQ_EN: begin
        read_word              = word_t'(irq_en_q);
        decode_sel[SEL_IRQ_EN] = 1'b1;
      end
      ADDR_TIMING0: begin
        read_word               = word_timing0;
        decode_sel[SEL_TIMING0] = 1'b1;
      end
      ADDR_TIMING1: begin
        read_word               = word_timing1;
        decode_sel[SEL_TIMING1] = 1'b1;
      end
      ADDR_TIMING2: begin
        read_word               = word_timing2;
        decode_sel[SEL_TIMING2] = 1'b1;
      end
      ADDR_TIMING3: begin
        read_word               = word_timing3;
        decode_sel[SEL_TIMING3] = 1'b1;
      end
      ADDR_TIMING4: begin
        read_word               = word_timing4;
        decode_sel[SEL_TIMING4] = 1'b1;
      end
      ADDR_POLICY0: begin
        read_word               = word_policy0;
        decode_sel[SEL_POLICY0] = 1'b1;
      end
      ADDR_POLICY1: begin
        read_word               = word_policy1;
        decode_sel[SEL_POLICY1] = 1'b1;
      end
      ADDR_POLICY2: begin
        read_word               = word_policy2;
        decode_sel[SEL_POLICY2] = 1'b1;
      end
      default: begin
        mapped = 1'b0;
      end
    endcase

    // Counters
    if ((paddr[APB_ADDR_WIDTH-1:COUNTER_SPAN_WIDTH] == ADDR_COUNTERS[APB_ADDR_WIDTH-1:COUNTER_SPAN_WIDTH])
        && (paddr[1:0] == 2'b00) && (int'(counter_index) < NUM_EVENT_COUNTERS)) begin
      for (int k = 0; k < NUM_EVENT_COUNTERS; k++) begin
        if (int'(counter_index) == k) begin
          read_word = event_bus.count[k];
        end
      end
      mapped    = 1'b1;
      read_only = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Write merge
  // ---------------------------------------------------------------------------
  word_t strobe_mask;
  word_t merged;
  word_t write_word;

  always_comb begin
    for (int b = 0; b < APB_DATA_WIDTH / 8; b++) begin
      strobe_mask[8*b+:8] = {8{pstrb[b]}};
    end
  end

  function automatic word_t merge(input word_t old_word, input word_t data, input word_t mask);
    return (old_word & ~mask) | (data & mask);
  endfunction

  // ERR_STATUS takes the strobed write data, the others the merged word
  assign merged = merge(read_word, pwdata, strobe_mask);
  assign write_word = decode_sel[SEL_ERR_STATUS] ? (pwdata & strobe_mask) : merged;

  // ---------------------------------------------------------------------------
  // Legal ranges
  // ---------------------------------------------------------------------------
  // Every checked word is merged and checked in parallel, and the address only
  // picks the result, to keep the range checks off the read mux path. Each
  // check reads only its own fields of the word.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic timing_legal(input word_t w, input int fields);
    logic ok;
    ok = 1'b1;
    for (int f = 0; f < fields; f++) begin
      if (w[FIELD1_LSB*f+:TIMING_WIDTH] < TIMING_WIDTH'(TIMING_MIN)) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic logic policy0_legal(input word_t w);
    logic [   MARK_WIDTH-1:0] high;
    logic [   MARK_WIDTH-1:0] low;
    logic [   MARK_WIDTH-1:0] minimum;
    logic [HIT_CAP_WIDTH-1:0] hit_cap;
    high    = w[MARK_WIDTH-1:0];
    low     = w[FIELD1_LSB+:MARK_WIDTH];
    minimum = w[FIELD2_LSB+:MARK_WIDTH];
    hit_cap = w[FIELD3_LSB+:HIT_CAP_WIDTH];
    return (high != '0) && (high <= MARK_WIDTH'(WR_HIGH_MAX))
        && (low < high)
        && (minimum != '0) && (minimum <= MARK_WIDTH'(WR_MIN_MAX))
        && (hit_cap != '0);
  endfunction

  function automatic logic policy1_legal(input word_t w);
    return (w[AGE_MAX_WIDTH-1:0] != '0) && (w[POLICY1_TIMEOUT_LSB+:PAGE_TIMEOUT_WIDTH] != '0);
  endfunction

  function automatic logic policy2_legal(input word_t w);
    return w[POLICY2_RD_AGE_MAX_LSB+:AGE_MAX_WIDTH] != '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [NUM_SELS-1:0] sel_legal;
  logic                legal;

  always_comb begin
    sel_legal              = '1;
    sel_legal[SEL_TIMING0] = timing_legal(merge(word_timing0, pwdata, strobe_mask), 4);
    sel_legal[SEL_TIMING1] = timing_legal(merge(word_timing1, pwdata, strobe_mask), 4);
    sel_legal[SEL_TIMING2] = timing_legal(merge(word_timing2, pwdata, strobe_mask), 4);
    sel_legal[SEL_TIMING3] = timing_legal(merge(word_timing3, pwdata, strobe_mask), 4);
    sel_legal[SEL_TIMING4] = timing_legal(merge(word_timing4, pwdata, strobe_mask), 1);
    sel_legal[SEL_POLICY0] = policy0_legal(merge(word_policy0, pwdata, strobe_mask));
    sel_legal[SEL_POLICY1] = policy1_legal(merge(word_policy1, pwdata, strobe_mask));
    sel_legal[SEL_POLICY2] = policy2_legal(merge(word_policy2, pwdata, strobe_mask));
  end

  assign legal = (decode_sel & ~sel_legal) == '0;

  // ---------------------------------------------------------------------------
  // Access decision
  // ---------------------------------------------------------------------------
  // Every map entry is a whole aligned address, so an unaligned one is unmapped
  logic refused;
  logic locked;
  logic policy_change;
  logic lock_target;

  assign locked = en_q || (stat.rq_count != '0) || (stat.wq_count != '0);
  assign policy_change = merged[CTRL_PAGE_POLICY_BIT] != page_close_q;
  assign lock_target   = (|decode_sel[SEL_TIMING4:SEL_TIMING0])
                      || decode_sel[SEL_RANK_EN]
                      || (decode_sel[SEL_CTRL] && policy_change);

  assign refused = !mapped
                || (pwrite && read_only)
                || (pwrite && lock_target && locked)
                || (pwrite && !legal);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pready_q     <= 1'b0;
      pslverr_q    <= 1'b0;
      prdata_q     <= '0;
      write_sel_q  <= '0;
      write_data_q <= '0;
    end else begin
      pready_q     <= 1'b1;
      pslverr_q    <= sample && refused;
      prdata_q     <= (sample && !pwrite && !refused) ? read_word : '0;
      write_sel_q  <= (sample && pwrite && !refused) ? decode_sel : '0;
      write_data_q <= (sample && pwrite) ? write_word : '0;
    end
  end

  // Reset forces pready and pslverr low in its first cycle too
  assign pready  = pready_q && rst_n;
  assign pslverr = pslverr_q && rst_n;
  assign prdata  = prdata_q;

  logic [NUM_SELS-1:0] write_en;

  assign write_en = complete ? write_sel_q : '0;

  // ---------------------------------------------------------------------------
  // Control and enables
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      en_q         <= 1'b0;
      page_close_q <= 1'b0;
      rank_en_q    <= RANK_EN_RESET;
      irq_en_q     <= '0;
    end else begin
      if (write_en[SEL_CTRL]) begin
        en_q         <= write_data_q[CTRL_EN_BIT];
        page_close_q <= write_data_q[CTRL_PAGE_POLICY_BIT];
      end
      if (write_en[SEL_RANK_EN]) begin
        rank_en_q <= write_data_q[NUM_RANKS-1:0];
      end
      if (write_en[SEL_IRQ_EN]) begin
        irq_en_q <= write_data_q[NUM_ERRORS-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Timing and policy
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timing_q <= TIMING_RESET;
      policy_q <= POLICY_RESET;
    end else begin
      if (write_en[SEL_TIMING0]) begin
        timing_q.trcd <= write_data_q[0+:TIMING_WIDTH];
        timing_q.trp  <= write_data_q[FIELD1_LSB+:TIMING_WIDTH];
        timing_q.tras <= write_data_q[FIELD2_LSB+:TIMING_WIDTH];
        timing_q.trc  <= write_data_q[FIELD3_LSB+:TIMING_WIDTH];
      end
      if (write_en[SEL_TIMING1]) begin
        timing_q.trrd_s   <= write_data_q[0+:TIMING_WIDTH];
        timing_q.trrd_l   <= write_data_q[FIELD1_LSB+:TIMING_WIDTH];
        timing_q.tfaw     <= write_data_q[FIELD2_LSB+:TIMING_WIDTH];
        timing_q.trefsbrd <= write_data_q[FIELD3_LSB+:TIMING_WIDTH];
      end
      if (write_en[SEL_TIMING2]) begin
        timing_q.trtp   <= write_data_q[0+:TIMING_WIDTH];
        timing_q.twr    <= write_data_q[FIELD1_LSB+:TIMING_WIDTH];
        timing_q.tccd_s <= write_data_q[FIELD2_LSB+:TIMING_WIDTH];
        timing_q.tccd_l <= write_data_q[FIELD3_LSB+:TIMING_WIDTH];
      end
      if (write_en[SEL_TIMING3]) begin
        timing_q.tccd_l_wr <= write_data_q[0+:TIMING_WIDTH];
        timing_q.twtr_s    <= write_data_q[FIELD1_LSB+:TIMING_WIDTH];
        timing_q.twtr_l    <= write_data_q[FIELD2_LSB+:TIMING_WIDTH];
        timing_q.trtw      <= write_data_q[FIELD3_LSB+:TIMING_WIDTH];
      end
      if (write_en[SEL_TIMING4]) begin
        timing_q.trtrs <= write_data_q[0+:TIMING_WIDTH];
      end
      if (write_en[SEL_POLICY0]) begin
        policy_q.wr_high <= write_data_q[0+:MARK_WIDTH];
        policy_q.wr_low  <= write_data_q[FIELD1_LSB+:MARK_WIDTH];
        policy_q.wr_min  <= write_data_q[FIELD2_LSB+:MARK_WIDTH];
        policy_q.hit_cap <= write_data_q[FIELD3_LSB+:HIT_CAP_WIDTH];
      end
      if (write_en[SEL_POLICY1]) begin
        policy_q.wr_age_max   <= write_data_q[0+:AGE_MAX_WIDTH];
        policy_q.page_timeout <= write_data_q[POLICY1_TIMEOUT_LSB+:PAGE_TIMEOUT_WIDTH];
      end
      if (write_en[SEL_POLICY2]) begin
        policy_q.maint_defer <= write_data_q[0+:DEFER_WIDTH];
        policy_q.rd_age_max  <= write_data_q[POLICY2_RD_AGE_MAX_LSB+:AGE_MAX_WIDTH];
      end
    end
  end

  // The request ports get EN as it will be in the next cycle, because their
  // ready is a register that follows an EN write from the cycle after it.
  logic en_next;

  assign en_next                = write_en[SEL_CTRL] ? write_data_q[CTRL_EN_BIT] : en_q;

  assign cfg.en                 = en_next;
  assign cfg.page_close         = page_close_q;
  assign cfg.rank_en            = rank_en_q;
  assign cfg.timing             = timing_q;
  assign cfg.policy             = policy_q;

  // ---------------------------------------------------------------------------
  // Errors, interrupt and counters
  // ---------------------------------------------------------------------------
  assign event_bus.status_clear = write_en[SEL_ERR_STATUS] ? write_data_q[NUM_ERRORS-1:0] : '0;
  assign event_bus.irq_en       = irq_en_q;

  crn_sched_events u_events (
      .clk   (clk),
      .rst_n (rst_n),
      .irq   (irq),
      .stat  (stat),
      .issue (issue),
      .events(event_bus.events)
  );

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic unused_inputs;

  assign unused_inputs = ^{pprot};

endmodule
