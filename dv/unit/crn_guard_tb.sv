// =============================================================================
// crn_guard_tb.sv : bank guard unit testbench
// =============================================================================

module crn_guard_tb;
  import crn_pkg::*;

  // ---------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------
  localparam int CAPTURE_WIDTH = 1 + RANK_WIDTH + BANK_WIDTH + ROW_WIDTH;
  localparam int DEFAULT_CYCLES = 100000;
  localparam int MAX_ERRORS = 20;
  localparam int WATCHDOG = 2_000_000;

  string           test;
  int unsigned     seed;
  int              cycles;
  int              cycle;
  int              errors;
  longint unsigned prng_state;

  // ---------------------------------------------------------------------------
  // Clock, reset and buses
  // ---------------------------------------------------------------------------
  logic            clk;
  logic            rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  crn_cfg_if cfg_bus ();
  crn_rank_if rank_bus ();
  crn_issue_if issue_bus ();
  crn_act_if act_bus ();
  crn_block_if block_bus ();
  crn_err_if err_bus ();

  crn_bank_guard u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus.unit),
      .rank (rank_bus.guard),
      .issue(issue_bus.sink),
      .act  (act_bus.sink),
      .block(block_bus.guard),
      .err  (err_bus.guard)
  );

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  function automatic int unsigned next_random();
    prng_state ^= prng_state << 13;
    prng_state ^= prng_state >> 7;
    prng_state ^= prng_state << 17;
    return prng_state[47:16];
  endfunction

  function automatic int unsigned pick(input int unsigned range);
    return next_random() % range;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return pick(100) < percent;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= MAX_ERRORS) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  // Window ends are kept as absolute cycle numbers, and the last ACT to each
  // bank as the cycle it arrived in.
  longint                                              end_cycle     [   TOTAL_BANKS];
  longint                                              last_act      [   TOTAL_BANKS];
  logic        [   TOTAL_BANKS-1:0]                    exp_blocked;
  logic        [   TOTAL_BANKS-1:0]                    exp_window;
  logic        [NUM_ACT_ERRORS-1:0]                    exp_error;
  logic        [NUM_ACT_ERRORS-1:0][CAPTURE_WIDTH-1:0] exp_capture;

  int unsigned                                         window_cycles;
  int unsigned                                         lone_checks;
  int unsigned                                         error_count   [NUM_ACT_ERRORS];

  function automatic logic [WINDOW_WIDTH-1:0] window_of(input cfg_t c, input cmd_e cmd);
    case (cmd)
      CMD_REFAB: return c.trfc_ab;
      CMD_REFSB: return c.trfc_sb;
      CMD_RFMAB: return c.trfm_ab;
      CMD_RFMSB: return c.trfm_sb;
      default:   return c.tvrr;
    endcase
  endfunction

  task automatic reset_model();
    for (int b = 0; b < TOTAL_BANKS; b++) begin
      end_cycle[b] = -1;
      last_act[b]  = -1000;
    end
    exp_blocked = '1;
    exp_window  = '0;
    exp_error   = '0;
    exp_capture = '0;
  endtask

  // Called just before the rising edge with the inputs of this cycle
  task automatic step_model();
    logic [TOTAL_BANKS-1:0] causes;
    logic [NUM_ACT_ERRORS-1:0][ACT_LANES-1:0] raised;
    int flat[ACT_LANES];

    // ACT checks of this cycle use the mask shown in this cycle
    raised = '0;
    for (int l = 0; l < ACT_LANES; l++) begin
      flat[l] = int'(act_bus.rank[l]) * BANKS + int'(act_bus.bank[l]);
    end
    for (int l = 0; l < ACT_LANES; l++) begin
      if (act_bus.valid[l]) begin
        raised[ERR_ACT_BLOCKED][l] = exp_blocked[flat[l]];
        raised[ERR_ACT_SPACING][l] = (longint'(cycle) - last_act[flat[l]]) < longint'(TRK_ACT_SPACING);
        raised[ERR_ACT_RANK_OFF][l] = (rank_bus.state[act_bus.rank[l]] == RANK_DISABLED)
                                   || (rank_bus.state[act_bus.rank[l]] == RANK_SELF_REFRESH);
      end
    end
    if (act_bus.valid == 2'b11 && act_bus.rank[0] == act_bus.rank[1]) begin
      raised[ERR_ACT_SAME_RANK][1] = 1'b1;
      if (act_bus.bank[0] == act_bus.bank[1]) begin
        raised[ERR_ACT_SPACING][1] = 1'b1;
      end
    end
    for (int e = 0; e < NUM_ACT_ERRORS; e++) begin
      exp_error[e] = |raised[e];
      if (raised[e][0]) begin
        exp_capture[e] = {1'b0, act_bus.rank[0], act_bus.bank[0], act_bus.row[0]};
      end else if (raised[e][1]) begin
        exp_capture[e] = {1'b1, act_bus.rank[1], act_bus.bank[1], act_bus.row[1]};
      end else begin
        exp_capture[e] = 'x;
      end
      if (exp_error[e]) begin
        error_count[e]++;
      end
    end
    for (int l = 0; l < ACT_LANES; l++) begin
      if (act_bus.valid[l]) begin
        last_act[flat[l]] = longint'(cycle);
      end
    end

    // Windows opened by this cycle's handshake
    if (issue_bus.hs) begin
      longint ends;
      ends = longint'(cycle) +
          longint'(window_of(cfg_bus.active[issue_bus.req_rank], issue_bus.req_cmd)) - 1;
      for (int b = 0; b < BANKS; b++) begin
        int f;
        f = issue_bus.req_rank * BANKS + b;
        if (issue_bus.req_banks[b] && ends > end_cycle[f]) begin
          end_cycle[f] = ends;
        end
      end
    end

    // Mask shown in the next cycle
    for (int r = 0; r < NUM_RANKS; r++) begin
      causes[r*BANKS+:BANKS] = block_bus.ceiling_next[r*BANKS+:BANKS]
                             | block_bus.hold_next[r*BANKS+:BANKS]
                             | block_bus.drain_next[r]
                             | {BANKS{block_bus.rank_block_next[r]}};
    end
    for (int b = 0; b < TOTAL_BANKS; b++) begin
      exp_window[b] = (longint'(cycle) + 1) <= end_cycle[b];
    end
    exp_blocked = exp_window | causes;
  endtask

  // ---------------------------------------------------------------------------
  // Output checks, after the rising edge
  // ---------------------------------------------------------------------------
  logic [NUM_ACT_ERRORS-1:0] prev_error;
  logic [NUM_ACT_ERRORS-1:0][CAPTURE_WIDTH-1:0] prev_capture;

  task automatic check_outputs(input bit after_reset);
    if (block_bus.blocked !== exp_blocked) begin
      fail($sformatf("blocked %h, expected %h", block_bus.blocked, exp_blocked));
    end
    if (block_bus.window !== exp_window) begin
      fail($sformatf("window %h, expected %h", block_bus.window, exp_window));
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (rank_bus.window_open[r] !== (|exp_window[r*BANKS+:BANKS])) begin
        fail($sformatf("window_open[%0d] %b", r, rank_bus.window_open[r]));
      end
    end
    // Lane errors of the previous cycle's ACTs
    for (int e = 0; e < NUM_ACT_ERRORS; e++) begin
      logic want;
      want = after_reset ? 1'b0 : prev_error[e];
      if (err_bus.act_error[e] !== want) begin
        fail($sformatf("act_error[%0d] %b, expected %b", e, err_bus.act_error[e], want));
      end else if (want && err_bus.act_capture[e] !== prev_capture[e]) begin
        fail($sformatf(
             "act_capture[%0d] %h, expected %h", e, err_bus.act_capture[e], prev_capture[e]));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int unsigned act_rate;
  int unsigned hs_rate;
  int unsigned cause_rate;

  task automatic randomize_cfg();
    for (int r = 0; r < NUM_RANKS; r++) begin
      cfg_t c;
      c = CFG_RESET;
      c.trfc_ab = WINDOW_WIDTH'(chance(10) ? 168 : 2 + pick(40));
      c.trfc_sb = WINDOW_WIDTH'(2 + pick(30));
      c.trfm_ab = WINDOW_WIDTH'(2 + pick(40));
      c.trfm_sb = WINDOW_WIDTH'(2 + pick(30));
      c.tvrr    = WINDOW_WIDTH'(chance(20) ? 2 : 2 + pick(25));
      cfg_bus.active[r] = c;
    end
  endtask

  task automatic drive_idle();
    issue_bus.hs              = 1'b0;
    issue_bus.req_valid       = 1'b0;
    issue_bus.req_urgent      = 1'b0;
    issue_bus.req_cmd         = CMD_REFAB;
    issue_bus.req_rank        = '0;
    issue_bus.req_banks       = '0;
    issue_bus.req_row         = '0;
    issue_bus.ev_valid        = 1'b0;
    issue_bus.ev_cmd          = CMD_REFAB;
    issue_bus.ev_rank         = '0;
    issue_bus.ev_banks        = '0;
    issue_bus.ev_row          = '0;
    act_bus.valid             = '0;
    act_bus.rank              = '0;
    act_bus.bank              = '0;
    act_bus.row               = '0;
    block_bus.ceiling_next    = '0;
    block_bus.hold_next       = '0;
    block_bus.drain_next      = '0;
    block_bus.rank_block_next = '0;
  endtask

  task automatic drive_random();
    cmd_e cmd;
    logic [SET_WIDTH-1:0] set;

    // Handshake, sometimes into a window that is still open
    issue_bus.hs        = chance(hs_rate);
    issue_bus.req_valid = issue_bus.hs || chance(30);
    cmd                 = cmd_e'(pick(5));
    set                 = SET_WIDTH'(pick(REFRESH_SETS));
    issue_bus.req_cmd   = cmd;
    issue_bus.req_rank  = RANK_WIDTH'(pick(NUM_RANKS));
    issue_bus.req_banks = cmd_banks(cmd, set, BANK_WIDTH'(pick(BANKS)));
    issue_bus.req_row   = ROW_WIDTH'(next_random());

    // Block causes
    for (int b = 0; b < TOTAL_BANKS; b++) begin
      block_bus.ceiling_next[b] = chance(cause_rate);
      block_bus.hold_next[b]    = chance(cause_rate / 2);
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      block_bus.drain_next[r]      = chance(cause_rate) ? set_banks(SET_WIDTH'(pick(4))) : '0;
      block_bus.rank_block_next[r] = chance(cause_rate / 2);
      if (chance(2)) begin
        rank_bus.state[r] = rank_state_e'(pick(5));
      end
    end

    // ACT lanes, biased towards recent banks so spacing errors occur
    for (int l = 0; l < ACT_LANES; l++) begin
      act_bus.valid[l] = chance(act_rate);
      act_bus.rank[l]  = RANK_WIDTH'(pick(NUM_RANKS));
      act_bus.bank[l]  = BANK_WIDTH'(chance(50) ? pick(4) : pick(BANKS));
      act_bus.row[l]   = ROW_WIDTH'(next_random());
    end
    if (chance(10)) begin
      act_bus.rank[1] = act_bus.rank[0];
      if (chance(50)) begin
        act_bus.bank[1] = act_bus.bank[0];
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------
  task automatic run_cycle(input bit in_reset);
    if (!in_reset) begin
      step_model();
    end
    prev_error   = in_reset ? '0 : exp_error;
    prev_capture = exp_capture;
    @(posedge clk);
    #1;
    cycle++;
    if (in_reset) begin
      reset_model();
    end
    check_outputs(in_reset);
  endtask

  // Directed: a lone command on an idle rank, counted cycle by cycle
  task automatic lone_window(input cmd_e cmd, input int unsigned rank_index,
                             input int unsigned length);
    int unsigned open_cycles;
    int unsigned flat;
    cfg_t c;

    c = cfg_bus.active[rank_index];
    case (cmd)
      CMD_REFAB: c.trfc_ab = WINDOW_WIDTH'(length);
      CMD_REFSB: c.trfc_sb = WINDOW_WIDTH'(length);
      CMD_RFMAB: c.trfm_ab = WINDOW_WIDTH'(length);
      CMD_RFMSB: c.trfm_sb = WINDOW_WIDTH'(length);
      default:   c.tvrr = WINDOW_WIDTH'(length);
    endcase
    cfg_bus.active[rank_index] = c;

    drive_idle();
    issue_bus.hs        = 1'b1;
    issue_bus.req_valid = 1'b1;
    issue_bus.req_cmd   = cmd;
    issue_bus.req_rank  = RANK_WIDTH'(rank_index);
    issue_bus.req_banks = cmd_banks(cmd, SET_WIDTH'(1), BANK_WIDTH'(9));
    flat                = rank_index * BANKS + 9;
    run_cycle(1'b0);

    // A register write after the handshake must not move the end
    drive_idle();
    c.trfc_ab = 10'd1000;
    c.trfc_sb = 10'd1000;
    c.trfm_ab = 10'd1000;
    c.trfm_sb = 10'd1000;
    c.tvrr    = 10'd1000;
    cfg_bus.active[rank_index] = c;
    open_cycles = 0;
    for (int k = 0; k < length + 4; k++) begin
      if (block_bus.blocked[flat]) begin
        if (open_cycles != k) begin
          fail($sformatf("window of %0d gaps at offset %0d", length, k + 1));
        end
        open_cycles++;
      end
      run_cycle(1'b0);
    end
    if (open_cycles != length - 1) begin
      fail($sformatf(
           "%s window of %0d blocked %0d cycles, expected %0d",
           cmd.name(),
           length,
           open_cycles,
           length - 1
           ));
    end
    lone_checks++;
    randomize_cfg();
  endtask

  initial begin
    errors        = 0;
    cycle         = 0;
    window_cycles = 0;
    lone_checks   = 0;
    for (int e = 0; e < NUM_ACT_ERRORS; e++) begin
      error_count[e] = 0;
    end
    if (!$value$plusargs("TEST=%s", test)) begin
      test = "guard_random";
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("CYCLES=%d", cycles)) begin
      cycles = DEFAULT_CYCLES;
    end
    prng_state = 64'h9E37_79B9_7F4A_7C15 ^ {32'h0, seed};
    void'(next_random());

    randomize_cfg();
    cfg_bus.rank_en = '1;
    // The load strobe and the shadow TREFI are read by the credit timer only
    cfg_bus.load         = '0;
    cfg_bus.shadow_trefi = CFG_RESET.trefi;
    for (int r = 0; r < NUM_RANKS; r++) begin
      rank_bus.state[r] = RANK_ACTIVE;
      rank_bus.owed[r]  = '0;
      for (int s = 0; s < REFRESH_SETS; s++) begin
        rank_bus.age[r][s] = '0;
      end
    end
    rank_bus.earn       = '0;
    rank_bus.round_done = '0;
    rank_bus.forced     = '0;
    drive_idle();
    reset_model();

    // Reset with traffic on the inputs
    rst_n = 1'b0;
    act_rate   = 40;
    hs_rate    = 20;
    cause_rate = 2;
    for (int k = 0; k < 4; k++) begin
      drive_random();
      run_cycle(1'b1);
    end
    rst_n = 1'b1;

    case (test)
      "guard_window": begin
        for (int k = 0; k < 40; k++) begin
          drive_idle();
          run_cycle(1'b0);
        end
        for (int r = 0; r < NUM_RANKS; r++) begin
          for (int c = 0; c < 5; c++) begin
            lone_window(cmd_e'(c), r, 2);
            lone_window(cmd_e'(c), r, 3);
            lone_window(cmd_e'(c), r, 2 + pick(60));
          end
        end
        lone_window(CMD_REFAB, 0, 168);
        lone_window(CMD_REFAB, 3, 1023);
      end
      "guard_random": begin
        while (cycle < cycles && cycle < WATCHDOG) begin
          if (chance(1) && chance(5)) begin
            // Reset in mid-traffic, then the first cycle after it
            rst_n = 1'b0;
            for (int k = 0; k < 1 + pick(3); k++) begin
              drive_random();
              run_cycle(1'b1);
            end
            rst_n = 1'b1;
          end
          if (chance(1)) begin
            act_rate   = pick(90);
            hs_rate    = pick(60);
            cause_rate = pick(6);
          end
          if (chance(1) && chance(10)) begin
            randomize_cfg();
          end
          drive_random();
          run_cycle(1'b0);
          window_cycles += $countones(block_bus.window);
        end
        for (int e = 0; e < NUM_ACT_ERRORS; e++) begin
          if (error_count[e] == 0) begin
            fail($sformatf("lane error %0d never raised", e));
          end
        end
        if (window_cycles == 0) begin
          fail("no window was ever open");
        end
      end
      default: begin
        fail($sformatf("unknown test %s", test));
      end
    endcase

    $display("guard: %0d cycles, %0d lone windows, errors raised %0d/%0d/%0d/%0d", cycle,
             lone_checks, error_count[0], error_count[1], error_count[2], error_count[3]);
    if (errors == 0) begin
      $display("TEST %s PASSED", test);
    end else begin
      $display("TEST %s FAILED (%0d errors)", test, errors);
    end
    $finish;
  end

endmodule
