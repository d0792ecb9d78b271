// =============================================================================
// crn_trk_pipe_tb.sv : one-rank table pipeline testbench with model
// =============================================================================

module crn_trk_pipe_tb;
  import crn_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int ENTRIES      = TRACKER_ENTRIES;
  localparam int HALF_RANGE   = 1 << (TRK_COUNT_WIDTH - 1);
  localparam int WRITE_DELAY  = 4;
  localparam int HOT_ROWS     = 16;
  localparam int DECOY_ROWS   = 40;
  localparam int LONG_PERIOD  = 1000;
  localparam int SHORT_PERIOD = 16;
  localparam int AFTER_CYCLES = 40000;
  localparam int HOT_BANK_A   = 0;
  localparam int HOT_BANK_B   = 9;
  localparam int GAP_CYCLES   = 200000;
  localparam int GAP_AHEAD    = 4;
  localparam int FAVOURITES   = 2;
  // verilog_format: on

  string                                              test_name;
  int unsigned                                        seed;
  int                                                 watchdog_limit;
  bit                                                 failed;
  string                                              fail_reason;
  int                                                 cycle;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                                               clk;
  logic                                               rst_n;
  logic                                               trk_en;
  logic        [TRK_PERIOD_WIDTH-1:0]                 trk_period;
  logic        [   TRK_GAP_WIDTH-1:0]                 trk_gap;
  logic        [       ACT_LANES-1:0]                 lane_valid;
  logic        [       ACT_LANES-1:0][RANK_WIDTH-1:0] lane_rank;
  logic        [       ACT_LANES-1:0][BANK_WIDTH-1:0] lane_bank;
  logic        [       ACT_LANES-1:0][ ROW_WIDTH-1:0] lane_row;
  logic                                               vrr_room;
  logic        [           BANKS-1:0]                 pending;
  logic                                               mit_valid;
  logic        [      BANK_WIDTH-1:0]                 mit_bank;
  logic        [       ROW_WIDTH-1:0]                 mit_row;
  logic                                               hold_set;
  logic        [      BANK_WIDTH-1:0]                 hold_bank;

  crn_trk_pipe #(
      .RANK(0)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .trk_en    (trk_en),
      .trk_period(trk_period),
      .trk_gap   (trk_gap),
      .lane_valid(lane_valid),
      .lane_rank (lane_rank),
      .lane_bank (lane_bank),
      .lane_row  (lane_row),
      .vrr_valid (1'b0),
      .vrr_bank  ('0),
      .vrr_row   ('0),
      .vrr_room  (vrr_room),
      .pending   (pending),
      .mit_valid (mit_valid),
      .mit_bank  (mit_bank),
      .mit_row   (mit_row),
      .hold_set  (hold_set),
      .hold_bank (hold_bank)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Failure reporting
  // ---------------------------------------------------------------------------
  function automatic void fail(input string reason);
    if (!failed) begin
      failed      = 1'b1;
      fail_reason = $sformatf("cycle %0d: %s", cycle, reason);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Table model, written from the update rules
  // ---------------------------------------------------------------------------
  int m_row         [BANKS] [ENTRIES];
  int m_cnt         [BANKS] [ENTRIES];
  int m_period      [BANKS];
  int m_tie         [BANKS];
  int m_normalized  [BANKS];
  int m_mit_after   [BANKS];
  int m_emptied     [BANKS];
  int m_mitigations;
  int m_skips;
  int m_gap_edges;
  int m_spread_max;

  function automatic void model_clear();
    for (int b = 0; b < BANKS; b++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        m_row[b][e] = 0;
        m_cnt[b][e] = 0;
      end
      m_period[b]     = 0;
      m_tie[b]        = 0;
      m_normalized[b] = 0;
      m_mit_after[b]  = 0;
      m_emptied[b]    = 0;
    end
    m_mitigations = 0;
    m_skips       = 0;
    m_gap_edges   = 0;
    m_spread_max  = 0;
  endfunction

  // One activation, returns whether it mitigates and which row. gap is the
  // TRK_GAP of the decision, gap_before and gap_after those of the cycles
  // next to it, to count decisions that a cycle off would change.
  function automatic void model_update(input int b, input int row, input int t_limit,
                                       input int gap, input int gap_before, input int gap_after,
                                       output bit mit_done, output int mit_row_out);
    int hit;
    int low;
    int low_idx;
    int top;
    int top_idx;
    int high;
    bit all_high;

    mit_done    = 1'b0;
    mit_row_out = 0;

    // Update
    low         = m_cnt[b][0];
    low_idx     = 0;
    for (int e = 1; e < ENTRIES; e++) begin
      if (m_cnt[b][e] < low) begin
        low     = m_cnt[b][e];
        low_idx = e;
      end
    end
    hit = -1;
    for (int e = 0; e < ENTRIES; e++) begin
      if (m_cnt[b][e] != 0 && m_row[b][e] == row) hit = e;
    end
    if (hit >= 0) begin
      m_cnt[b][hit]++;
    end else begin
      m_row[b][low_idx] = row;
      m_cnt[b][low_idx] = low + 1;
    end

    // Period and mitigation
    m_period[b]++;
    if (m_period[b] >= t_limit) begin
      top     = -1;
      top_idx = 0;
      for (int k = 0; k < ENTRIES; k++) begin
        int e;
        e = (m_tie[b] + k) % ENTRIES;
        if (m_cnt[b][e] > top) begin
          top     = m_cnt[b][e];
          top_idx = e;
        end
      end
      if ((top >= low + gap_before) != (top >= low + gap)
          || (top >= low + gap_after) != (top >= low + gap)) begin
        m_gap_edges++;
      end
      m_period[b] = 0;
      if (top >= low + gap) begin
        mit_done          = 1'b1;
        mit_row_out       = m_row[b][top_idx];
        m_cnt[b][top_idx] = low;
        m_tie[b]          = (top_idx + 1) % ENTRIES;
        m_mitigations++;
        if (m_normalized[b] != 0) m_mit_after[b]++;
      end else begin
        m_skips++;
      end
    end

    // Normalization
    all_high = 1'b1;
    for (int e = 0; e < ENTRIES; e++) all_high &= (m_cnt[b][e] >= HALF_RANGE);
    if (all_high) begin
      for (int e = 0; e < ENTRIES; e++) begin
        m_cnt[b][e] -= HALF_RANGE;
        if (m_cnt[b][e] == 0) m_emptied[b]++;
      end
      m_normalized[b]++;
    end

    low  = m_cnt[b][0];
    high = m_cnt[b][0];
    for (int e = 1; e < ENTRIES; e++) begin
      low  = (m_cnt[b][e] < low) ? m_cnt[b][e] : low;
      high = (m_cnt[b][e] > high) ? m_cnt[b][e] : high;
    end
    if (high - low > m_spread_max) m_spread_max = high - low;
    if (high >= 2 * HALF_RANGE) fail($sformatf("model count of bank %0d past the range", b));
  endfunction

  // ---------------------------------------------------------------------------
  // Expected mitigations, one per write cycle
  // ---------------------------------------------------------------------------
  typedef struct {
    int due;
    int bank;
    int row;
  } mit_t;

  mit_t expect_q [$];
  int   mit_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      if (hold_set) fail($sformatf("hold of bank %0d with no pending mitigation", hold_bank));
      while (expect_q.size() != 0 && expect_q[0].due < cycle) begin
        fail($sformatf(
             "mitigation of bank %0d row %0d due in cycle %0d not made",
             expect_q[0].bank,
             expect_q[0].row,
             expect_q[0].due
             ));
        void'(expect_q.pop_front());
      end
      if (mit_valid) begin
        mit_seen++;
        if (expect_q.size() == 0 || expect_q[0].due != cycle) begin
          fail($sformatf("unexpected mitigation of bank %0d row %0d", mit_bank, mit_row));
        end else begin
          if (int'(mit_bank) != expect_q[0].bank || int'(mit_row) != expect_q[0].row) begin
            fail($sformatf(
                 "mitigation of bank %0d row %0d, model bank %0d row %0d",
                 mit_bank,
                 mit_row,
                 expect_q[0].bank,
                 expect_q[0].row
                 ));
          end
          void'(expect_q.pop_front());
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ACT traffic
  // ---------------------------------------------------------------------------
  // The two hot banks take one ACT every TRK_ACT_SPACING cycles, the fastest
  // the lane rules allow, mostly in turn over their hot rows so that the
  // counts rise together. Other banks fill the free cycles.
  int last_act        [BANKS];
  int hot_step        [BANKS];
  bit traffic_on;
  bit skewed;
  int gap_plan        [GAP_AHEAD];
  bit gap_changes;
  int lane_acts;
  int other_rank_acts;
  int decoys;

  function automatic int hot_row(input int b);
    int row;
    if ($urandom_range(0, 31) == 0) begin
      decoys++;
      return 2000 + b * 100 + int'($urandom_range(0, DECOY_ROWS - 1));
    end
    // A few favourite rows pull ahead of the table minimum
    if (skewed && $urandom_range(0, 2) == 0) begin
      return 1000 + b * 100 + 1 + int'($urandom_range(0, FAVOURITES - 1)) * 3;
    end
    row         = 1000 + b * 100 + (hot_step[b] % HOT_ROWS) * 3;
    hot_step[b] = hot_step[b] + 1;
    return row;
  endfunction

  // TRK_GAP is planned GAP_AHEAD cycles ahead, so that the model knows the
  // value of the decision cycle, two cycles after the activation is entered
  function automatic int next_gap(input int current);
    if (!gap_changes || $urandom_range(0, 39) != 0) return current;
    case ($urandom_range(0, 9))
      0:       return 0;
      1:       return 255;
      default: return int'($urandom_range(1, 6));
    endcase
  endfunction

  task automatic drive_cycle();
    int bank;
    int row;
    int lane;
    bit act;
    bit mit_done;
    int mit_row_model;

    lane_valid = '0;
    lane_rank  = '0;
    lane_bank  = '0;
    lane_row   = '0;
    act        = 1'b0;
    bank       = 0;
    row        = 0;
    trk_gap    = TRK_GAP_WIDTH'(gap_plan[0]);

    if (traffic_on) begin
      if (cycle % TRK_ACT_SPACING == 0) begin
        act  = 1'b1;
        bank = HOT_BANK_A;
      end else if (cycle % TRK_ACT_SPACING == TRK_ACT_SPACING / 2) begin
        act  = 1'b1;
        bank = HOT_BANK_B;
      end else if ($urandom_range(0, 1) == 0) begin
        bank = int'($urandom_range(0, BANKS - 1));
        act  = (bank != HOT_BANK_A) && (bank != HOT_BANK_B)
            && (cycle - last_act[bank] >= TRK_ACT_SPACING);
      end
    end

    if (act) begin
      row = (bank == HOT_BANK_A || bank == HOT_BANK_B) ? hot_row(bank) :
          int'($urandom_range(0, 63));
      last_act[bank] = cycle;
      lane = int'($urandom_range(0, ACT_LANES - 1));
      lane_valid[lane] = 1'b1;
      lane_rank[lane] = '0;
      lane_bank[lane] = BANK_WIDTH'(bank);
      lane_row[lane] = ROW_WIDTH'(row);
      lane_acts++;
      model_update(bank, row, int'(trk_period), gap_plan[2], gap_plan[1], gap_plan[3], mit_done,
                   mit_row_model);
      if (mit_done)
        expect_q.push_back('{due: cycle + WRITE_DELAY, bank: bank, row: mit_row_model});
    end

    for (int k = 0; k < GAP_AHEAD - 1; k++) gap_plan[k] = gap_plan[k+1];
    gap_plan[GAP_AHEAD-1] = next_gap(gap_plan[GAP_AHEAD-1]);

    // Another rank's ACT on the other lane is not this table's
    if (traffic_on && $urandom_range(0, 3) == 0) begin
      lane = act ? (ACT_LANES - 1 - lane) : int'($urandom_range(0, ACT_LANES - 1));
      lane_valid[lane] = 1'b1;
      lane_rank[lane] = RANK_WIDTH'($urandom_range(1, NUM_RANKS - 1));
      lane_bank[lane] = BANK_WIDTH'($urandom_range(0, BANKS - 1));
      lane_row[lane] = ROW_WIDTH'($urandom_range(0, 63));
      other_rank_acts++;
    end
  endtask

  // Inputs change at the falling edge of the cycle they belong to
  task automatic step(input int count);
    repeat (count) begin
      @(negedge clk);
      drive_cycle();
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      fail("watchdog");
      $display("TEST %s FAILED: %s", test_name, fail_reason);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Test control
  // ---------------------------------------------------------------------------
  function automatic bit hot_normalized();
    return m_normalized[HOT_BANK_A] != 0 && m_normalized[HOT_BANK_B] != 0;
  endfunction

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "normalize";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    // Every count of a hot bank passes half its range after about 16 * 2^15
    // of its ACTs, one every TRK_ACT_SPACING cycles
    watchdog_limit  = ENTRIES * HALF_RANGE * TRK_ACT_SPACING * 11 / 10 + AFTER_CYCLES;
    failed          = 1'b0;
    cycle           = 0;
    lane_acts       = 0;
    other_rank_acts = 0;
    decoys          = 0;
    mit_seen        = 0;
    traffic_on      = 1'b0;
    skewed          = 1'b0;
    gap_changes     = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      last_act[b] = -TRK_ACT_SPACING;
      hot_step[b] = 0;
    end
    model_clear();
    if (test_name != "normalize" && test_name != "gap") fail($sformatf("unknown test %s", test_name));

    // The normalize test keeps TRK_GAP at 0, a mitigation every period
    for (int k = 0; k < GAP_AHEAD; k++) begin
      gap_plan[k] = (test_name == "gap") ? int'(TRK_GAP_RESET) : 0;
    end

    rst_n      = 1'b0;
    trk_en     = 1'b1;
    trk_period = TRK_PERIOD_WIDTH'(LONG_PERIOD);
    trk_gap    = TRK_GAP_WIDTH'(gap_plan[0]);
    pending    = '0;
    lane_valid = '0;
    lane_rank  = '0;
    lane_bank  = '0;
    lane_row   = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    if (test_name == "gap") run_gap();
    else run_normalize();

    if (failed) $display("TEST %s FAILED: %s", test_name, fail_reason);
    else $display("TEST %s PASSED", test_name);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // normalize
  // ---------------------------------------------------------------------------
  task automatic run_normalize();
    // Long periods until both hot tables are normalized
    traffic_on = 1'b1;
    while (!hot_normalized() && !failed) step(1);
    $display("pipe tb: both hot banks normalized by cycle %0d, bank %0d after %0d hot-row ACTs",
             cycle, HOT_BANK_B, hot_step[HOT_BANK_B]);

    // Short periods afterwards, changed with nothing in flight
    traffic_on = 1'b0;
    step(TRK_ACT_SPACING);
    trk_period = TRK_PERIOD_WIDTH'(SHORT_PERIOD);
    traffic_on = 1'b1;
    step(AFTER_CYCLES);

    // Drain
    traffic_on = 1'b0;
    step(TRK_ACT_SPACING);
    if (expect_q.size() != 0) fail("expected mitigations not made");

    $display("pipe tb: test %s seed %0d cycles %0d lane ACTs %0d other-rank ACTs %0d decoys %0d",
             test_name, seed, cycle, lane_acts, other_rank_acts, decoys);
    $display("pipe tb: mitigations model %0d seen %0d, model spread max %0d", m_mitigations,
             mit_seen, m_spread_max);
    foreach (m_normalized[b]) begin
      if (m_normalized[b] != 0) begin
        $display(
            "pipe tb: bank %0d normalized %0d times, %0d entries emptied, %0d mitigations after",
            b, m_normalized[b], m_emptied[b], m_mit_after[b]);
      end
    end
    if (m_normalized[HOT_BANK_A] == 0 || m_normalized[HOT_BANK_B] == 0) begin
      fail("no hot table was normalized");
    end
    if (m_mit_after[HOT_BANK_A] == 0 || m_mit_after[HOT_BANK_B] == 0) begin
      fail("no mitigation after normalization");
    end
  endtask

  // ---------------------------------------------------------------------------
  // gap
  // ---------------------------------------------------------------------------
  // Short periods, a few rows pulling ahead, and TRK_GAP changed at random
  // cycles, also between an activation's entry and its decision.
  task automatic run_gap();
    trk_period  = TRK_PERIOD_WIDTH'(SHORT_PERIOD);
    skewed      = 1'b1;
    gap_changes = 1'b1;
    traffic_on  = 1'b1;
    step(GAP_CYCLES);

    // Drain
    traffic_on = 1'b0;
    step(TRK_ACT_SPACING);
    if (expect_q.size() != 0) fail("expected mitigations not made");

    $display("pipe tb: test %s seed %0d cycles %0d lane ACTs %0d other-rank ACTs %0d decoys %0d",
             test_name, seed, cycle, lane_acts, other_rank_acts, decoys);
    $display(
        "pipe tb: model %0d period ends, %0d mitigated (seen %0d), %0d skipped, %0d decided differently by the gap of the cycle before or after",
        m_mitigations + m_skips, m_mitigations, mit_seen, m_skips, m_gap_edges);
    if (m_mitigations < 100) fail($sformatf("only %0d mitigations", m_mitigations));
    if (m_skips < 100) fail($sformatf("only %0d skipped periods", m_skips));
    if (m_gap_edges < 10) fail($sformatf("only %0d decisions at a gap change", m_gap_edges));
  endtask

endmodule
