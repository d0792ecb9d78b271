// =============================================================================
// crn_sched_tb.sv : command scheduler top-level testbench
// =============================================================================

module crn_sched_tb
  import crn_sched_pkg::*;
  import crn_sched_tb_pkg::*;
();

  // ---------------------------------------------------------------------------
  // Clock, cycle count and test control
  // ---------------------------------------------------------------------------
  logic    clk;
  int      cycle;
  string   test_name;
  int      seed;
  int      watchdog_limit;
  bit      finished;
  bit      failed;
  timing_t timing;

  initial begin
    clk            = 1'b0;
    cycle          = 0;
    finished       = 1'b0;
    failed         = 1'b0;
    watchdog_limit = 100_000;
    timing         = TIMING_RESET;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
  end

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!finished && (cycle >= watchdog_limit)) begin
      fail($sformatf("watchdog at cycle %0d", cycle));
    end
    if (!finished && (u_ref.errors != 0)) fail("the reference model flagged an error");
  end

  function automatic void fail(input string msg);
    if (!finished) begin
      finished = 1'b1;
      failed   = 1'b1;
      $display("TEST %s FAILED: seed %0d cycle %0d: %s", test_name, seed, cycle, msg);
      $finish;
    end
  endfunction

  function automatic void pass();
    if (!finished) begin
      finished = 1'b1;
      $display("TEST %s PASSED", test_name);
      $finish;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Scheduler ports
  // ---------------------------------------------------------------------------
  logic                        rst_n;
  logic                        rd_valid;
  logic                        rd_ready;
  logic [     RANK_WIDTH-1:0]  rd_rank;
  logic [    GROUP_WIDTH-1:0]  rd_group;
  logic [BANK_ADDR_WIDTH-1:0]  rd_bank;
  logic [      ROW_WIDTH-1:0]  rd_row;
  logic [      COL_WIDTH-1:0]  rd_col;
  logic [      TAG_WIDTH-1:0]  rd_tag;
  logic                        wr_valid;
  logic                        wr_ready;
  logic [     RANK_WIDTH-1:0]  wr_rank;
  logic [    GROUP_WIDTH-1:0]  wr_group;
  logic [BANK_ADDR_WIDTH-1:0]  wr_bank;
  logic [      ROW_WIDTH-1:0]  wr_row;
  logic [      COL_WIDTH-1:0]  wr_col;
  logic [      TAG_WIDTH-1:0]  wr_tag;
  logic                        rd_drop_valid;
  logic [      TAG_WIDTH-1:0]  rd_drop_tag;
  logic                        wr_drop_valid;
  logic [      TAG_WIDTH-1:0]  wr_drop_tag;
  logic                        row_valid;
  logic [                2:0]  row_cmd;
  logic [     RANK_WIDTH-1:0]  row_rank;
  logic [    GROUP_WIDTH-1:0]  row_group;
  logic [BANK_ADDR_WIDTH-1:0]  row_bank;
  logic [      ROW_WIDTH-1:0]  row_row;
  logic                        col_valid;
  logic [                1:0]  col_cmd;
  logic [     RANK_WIDTH-1:0]  col_rank;
  logic [    GROUP_WIDTH-1:0]  col_group;
  logic [BANK_ADDR_WIDTH-1:0]  col_bank;
  logic [      COL_WIDTH-1:0]  col_col;
  logic [      TAG_WIDTH-1:0]  col_tag;
  logic                        maint_valid;
  logic                        maint_ready;
  logic                        maint_urgent;
  logic [                2:0]  maint_cmd;
  logic [     RANK_WIDTH-1:0]  maint_rank;
  logic [          BANKS-1:0]  maint_banks;
  logic [      ROW_WIDTH-1:0]  maint_row;
  logic [    TOTAL_BANKS-1:0]  blocked;
  logic                        act_valid;
  logic [     RANK_WIDTH-1:0]  act_rank;
  logic [     BANK_WIDTH-1:0]  act_bank;
  logic [      ROW_WIDTH-1:0]  act_row;
  logic [    TOTAL_BANKS-1:0]  pending_banks;
  logic [      NUM_RANKS-1:0]  rank_stop;
  logic [      NUM_RANKS-1:0]  rank_closed;
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic [ APB_ADDR_WIDTH-1:0]  paddr;
  logic [ APB_DATA_WIDTH-1:0]  pwdata;
  logic [APB_DATA_WIDTH/8-1:0] pstrb;
  logic [                2:0]  pprot;
  logic [ APB_DATA_WIDTH-1:0]  prdata;
  logic                        pready;
  logic                        pslverr;
  logic                        irq;

  // The reset is a register, written by the tests through rst_set. Armed
  // by reset_on_hs, it falls in the cycle after the next REFab handshake.
  bit rst_set;
  bit reset_on_hs;
  int reset_hs_cycle;

  initial begin
    rst_set        = 1'b0;
    reset_on_hs    = 1'b0;
    reset_hs_cycle = LONG_AGO;
    rst_n          = 1'b0;
  end

  always @(posedge clk) begin
    if (reset_on_hs && maint_valid && maint_ready && maint_cmd == MAINT_REFAB) begin
      rst_set        = 1'b0;
      reset_on_hs    = 1'b0;
      reset_hs_cycle = cycle;
    end
    rst_n <= rst_set;
  end

  // ---------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------
  crn_sched u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_rank      (rd_rank),
      .rd_group     (rd_group),
      .rd_bank      (rd_bank),
      .rd_row       (rd_row),
      .rd_col       (rd_col),
      .rd_tag       (rd_tag),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_rank      (wr_rank),
      .wr_group     (wr_group),
      .wr_bank      (wr_bank),
      .wr_row       (wr_row),
      .wr_col       (wr_col),
      .wr_tag       (wr_tag),
      .rd_drop_valid(rd_drop_valid),
      .rd_drop_tag  (rd_drop_tag),
      .wr_drop_valid(wr_drop_valid),
      .wr_drop_tag  (wr_drop_tag),
      .row_valid    (row_valid),
      .row_cmd      (row_cmd),
      .row_rank     (row_rank),
      .row_group    (row_group),
      .row_bank     (row_bank),
      .row_row      (row_row),
      .col_valid    (col_valid),
      .col_cmd      (col_cmd),
      .col_rank     (col_rank),
      .col_group    (col_group),
      .col_bank     (col_bank),
      .col_col      (col_col),
      .col_tag      (col_tag),
      .maint_valid  (maint_valid),
      .maint_ready  (maint_ready),
      .maint_urgent (maint_urgent),
      .maint_cmd    (maint_cmd),
      .maint_rank   (maint_rank),
      .maint_banks  (maint_banks),
      .maint_row    (maint_row),
      .blocked      (blocked),
      .act_valid    (act_valid),
      .act_rank     (act_rank),
      .act_bank     (act_bank),
      .act_row      (act_row),
      .pending_banks(pending_banks),
      .rank_stop    (rank_stop),
      .rank_closed  (rank_closed),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // ---------------------------------------------------------------------------
  // Bus-functional models
  // ---------------------------------------------------------------------------
  crn_tb_apb #(
      .SWEEP    (1'b0),
      .PPROT_LSB(2)
  ) u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  always @(u_apb.failure) fail(u_apb.failure_msg);

  crn_sched_tb_front u_front (
      .clk          (clk),
      .rst_n        (rst_n),
      .cycle        (cycle),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_rank      (rd_rank),
      .rd_group     (rd_group),
      .rd_bank      (rd_bank),
      .rd_row       (rd_row),
      .rd_col       (rd_col),
      .rd_tag       (rd_tag),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_rank      (wr_rank),
      .wr_group     (wr_group),
      .wr_bank      (wr_bank),
      .wr_row       (wr_row),
      .wr_col       (wr_col),
      .wr_tag       (wr_tag),
      .rd_drop_valid(rd_drop_valid),
      .rd_drop_tag  (rd_drop_tag),
      .wr_drop_valid(wr_drop_valid),
      .wr_drop_tag  (wr_drop_tag),
      .row_valid    (row_valid),
      .row_cmd      (row_cmd),
      .row_rank     (row_rank),
      .row_group    (row_group),
      .row_bank     (row_bank),
      .row_row      (row_row),
      .col_valid    (col_valid),
      .col_cmd      (col_cmd),
      .col_rank     (col_rank),
      .col_group    (col_group),
      .col_bank     (col_bank),
      .col_col      (col_col),
      .col_tag      (col_tag),
      .maint_valid  (maint_valid),
      .maint_ready  (maint_ready),
      .maint_cmd    (maint_cmd),
      .pending_banks(pending_banks)
  );

  crn_sched_tb_maint u_maint (
      .clk         (clk),
      .rst_n       (rst_n),
      .cycle       (cycle),
      .maint_valid (maint_valid),
      .maint_ready (maint_ready),
      .maint_urgent(maint_urgent),
      .maint_cmd   (maint_cmd),
      .maint_rank  (maint_rank),
      .maint_banks (maint_banks),
      .maint_row   (maint_row),
      .blocked     (blocked),
      .rank_stop   (rank_stop),
      .rank_closed (rank_closed)
  );

  // ---------------------------------------------------------------------------
  // DRAM model and reference model
  // ---------------------------------------------------------------------------
  crn_sched_tb_dram u_dram (
      .clk        (clk),
      .rst_n      (rst_n),
      .cycle      (cycle),
      .rd_valid   (rd_valid),
      .rd_ready   (rd_ready),
      .rd_rank    (rd_rank),
      .rd_group   (rd_group),
      .rd_bank    (rd_bank),
      .rd_row     (rd_row),
      .wr_valid   (wr_valid),
      .wr_ready   (wr_ready),
      .wr_rank    (wr_rank),
      .wr_group   (wr_group),
      .wr_bank    (wr_bank),
      .wr_row     (wr_row),
      .row_valid  (row_valid),
      .row_cmd    (row_cmd),
      .row_rank   (row_rank),
      .row_group  (row_group),
      .row_bank   (row_bank),
      .row_row    (row_row),
      .col_valid  (col_valid),
      .col_cmd    (col_cmd),
      .col_rank   (col_rank),
      .col_group  (col_group),
      .col_bank   (col_bank),
      .col_col    (col_col),
      .col_tag    (col_tag),
      .maint_valid(maint_valid),
      .maint_ready(maint_ready),
      .maint_cmd  (maint_cmd),
      .maint_rank (maint_rank),
      .maint_banks(maint_banks),
      .maint_row  (maint_row),
      .blocked    (blocked),
      .act_valid  (act_valid),
      .act_rank   (act_rank),
      .act_bank   (act_bank),
      .act_row    (act_row),
      .rank_stop  (rank_stop),
      .rank_closed(rank_closed)
  );

  crn_sched_tb_ref u_ref (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_rank      (rd_rank),
      .rd_group     (rd_group),
      .rd_bank      (rd_bank),
      .rd_row       (rd_row),
      .rd_col       (rd_col),
      .rd_tag       (rd_tag),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_rank      (wr_rank),
      .wr_group     (wr_group),
      .wr_bank      (wr_bank),
      .wr_row       (wr_row),
      .wr_col       (wr_col),
      .wr_tag       (wr_tag),
      .rd_drop_valid(rd_drop_valid),
      .rd_drop_tag  (rd_drop_tag),
      .wr_drop_valid(wr_drop_valid),
      .wr_drop_tag  (wr_drop_tag),
      .row_valid    (row_valid),
      .row_cmd      (row_cmd),
      .row_rank     (row_rank),
      .row_group    (row_group),
      .row_bank     (row_bank),
      .row_row      (row_row),
      .col_valid    (col_valid),
      .col_cmd      (col_cmd),
      .col_rank     (col_rank),
      .col_group    (col_group),
      .col_bank     (col_bank),
      .col_col      (col_col),
      .col_tag      (col_tag),
      .maint_valid  (maint_valid),
      .maint_ready  (maint_ready),
      .maint_urgent (maint_urgent),
      .maint_cmd    (maint_cmd),
      .maint_rank   (maint_rank),
      .maint_banks  (maint_banks),
      .maint_row    (maint_row),
      .blocked      (blocked),
      .act_valid    (act_valid),
      .act_rank     (act_rank),
      .act_bank     (act_bank),
      .act_row      (act_row),
      .pending_banks(pending_banks),
      .rank_stop    (rank_stop),
      .rank_closed  (rank_closed),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  crn_sched_tb_tests u_tests ();

endmodule
