// =============================================================================
// crn_tb.sv : Cornet-RFM top-level testbench
// =============================================================================

module crn_tb
  import crn_tb_pkg::*;
#(
    parameter bit TRACKER_EN = 1'b0
);

  // ---------------------------------------------------------------------------
  // Clock, cycle count and test control
  // ---------------------------------------------------------------------------
  logic  clk;
  int    cycle;
  string test_name;
  int    watchdog_limit;
  bit    finished;
  bit    failed;

  // A missed figure is reported once every other check of the test has
  // passed, so the figure alone can be listed as a known issue
  string figure_miss;
  bit    figure_only;

  initial begin
    clk            = 1'b0;
    cycle          = 0;
    finished       = 1'b0;
    failed         = 1'b0;
    watchdog_limit = 1_000_000;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
  end

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!finished && (cycle >= watchdog_limit)) begin
      fail($sformatf("watchdog at cycle %0d", cycle));
    end
  end

  task automatic fail(input string msg);
    if (!finished) begin
      finished = 1'b1;
      failed   = 1'b1;
      $display("TEST %s FAILED: cycle %0d: %s", test_name, cycle, msg);
      $fflush;
      $finish;
    end
  endtask

  task automatic miss(input string msg);
    if (figure_miss == "") figure_miss = msg;
  endtask

  task automatic pass();
    if (!finished && (figure_miss != "")) begin
      figure_only = 1'b1;
      fail(figure_miss);
    end
    if (!finished) begin
      finished = 1'b1;
      $display("TEST %s PASSED", test_name);
      $finish;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Engine ports
  // ---------------------------------------------------------------------------
  logic                        rst_n;
  logic [           1:0]       act_valid;
  logic [           1:0][ 1:0] act_rank;
  logic [           1:0][ 4:0] act_bank;
  logic [           1:0][17:0] act_row;
  logic [FLAT_BANKS-1:0]       pending_banks;
  logic                        req_valid;
  logic                        req_ready;
  logic                        req_urgent;
  logic [           2:0]       req_cmd;
  logic [           1:0]       req_rank;
  logic [          31:0]       req_banks;
  logic [          17:0]       req_row;
  logic [FLAT_BANKS-1:0]       blocked;
  logic [           3:0]       rate_2x;
  logic [           3:0]       sr_req;
  logic [           3:0]       sr_ack;
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic [          11:0]       paddr;
  logic [          31:0]       pwdata;
  logic [           3:0]       pstrb;
  logic [           2:0]       pprot;
  logic [          31:0]       prdata;
  logic                        pready;
  logic                        pslverr;
  logic                        irq;
  bit                          act_injected;

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------
  crn_rfm_engine #(
      .TRACKER_EN(TRACKER_EN)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .act_valid    (act_valid),
      .act_rank     (act_rank),
      .act_bank     (act_bank),
      .act_row      (act_row),
      .pending_banks(pending_banks),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_urgent   (req_urgent),
      .req_cmd      (req_cmd),
      .req_rank     (req_rank),
      .req_banks    (req_banks),
      .req_row      (req_row),
      .blocked      (blocked),
      .rate_2x      (rate_2x),
      .sr_req       (sr_req),
      .sr_ack       (sr_ack),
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
  crn_tb_apb u_apb (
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

  crn_tb_sched u_sched (
      .clk          (clk),
      .cycle        (cycle),
      .act_valid    (act_valid),
      .act_rank     (act_rank),
      .act_bank     (act_bank),
      .act_row      (act_row),
      .pending_banks(pending_banks),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_urgent   (req_urgent),
      .req_cmd      (req_cmd),
      .req_rank     (req_rank),
      .req_banks    (req_banks),
      .blocked      (blocked),
      .act_injected (act_injected)
  );

  // ---------------------------------------------------------------------------
  // Reference model and rank checker
  // ---------------------------------------------------------------------------
  crn_tb_model #(
      .TRACKER_EN(TRACKER_EN)
  ) u_model (
      .clk       (clk),
      .cycle     (cycle),
      .rst_n     (rst_n),
      .act_valid (act_valid),
      .act_rank  (act_rank),
      .act_bank  (act_bank),
      .act_row   (act_row),
      .req_valid (req_valid),
      .req_ready (req_ready),
      .req_urgent(req_urgent),
      .req_cmd   (req_cmd),
      .req_rank  (req_rank),
      .req_banks (req_banks),
      .req_row   (req_row),
      .blocked   (blocked),
      .rate_2x   (rate_2x),
      .sr_req    (sr_req),
      .sr_ack    (sr_ack),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .irq       (irq)
  );

  crn_tb_rank_chk #(
      .TRACKER_EN(TRACKER_EN)
  ) u_chk (
      .clk         (clk),
      .cycle       (cycle),
      .rst_n       (rst_n),
      .act_valid   (act_valid),
      .act_rank    (act_rank),
      .act_bank    (act_bank),
      .act_row     (act_row),
      .req_valid   (req_valid),
      .req_ready   (req_ready),
      .req_urgent  (req_urgent),
      .req_cmd     (req_cmd),
      .req_rank    (req_rank),
      .req_banks   (req_banks),
      .req_row     (req_row),
      .blocked     (blocked),
      .sr_ack      (sr_ack),
      .pready      (pready),
      .irq         (irq),
      .act_injected(act_injected)
  );

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  crn_tb_tests_acc u_tests_acc ();

  crn_tb_tests_trk #(.TRACKER_EN(TRACKER_EN)) u_tests_trk ();

  crn_tb_tests_cov u_tests_cov ();

  crn_tb_tests_ref u_tests_ref ();

  crn_tb_tests_rep u_tests_rep ();

  crn_tb_tests_keep u_tests_keep ();

  crn_tb_tests u_tests (
      .clk    (clk),
      .rst_n  (rst_n),
      .rate_2x(rate_2x),
      .sr_req (sr_req)
  );

endmodule
