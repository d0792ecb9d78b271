// =============================================================================
// crn_xstart_tb.sv : control outputs known after reset from X
// =============================================================================

module crn_xstart_tb;

  localparam int RESET_CYCLES_DEFAULT = 4;
  localparam int RUN_CYCLES = 64;

  logic         clk;
  logic         rst_n;
  logic [  1:0] act_valid;
  logic [  3:0] act_rank;
  logic [  9:0] act_bank;
  logic [ 35:0] act_row;
  logic [127:0] pending_banks;
  logic         req_valid;
  logic         req_ready;
  logic         req_urgent;
  logic [  2:0] req_cmd;
  logic [  1:0] req_rank;
  logic [ 31:0] req_banks;
  logic [ 17:0] req_row;
  logic [127:0] blocked;
  logic [  3:0] rate_2x;
  logic [  3:0] sr_req;
  logic [  3:0] sr_ack;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 11:0] paddr;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;
  logic         irq;

  crn_rfm_engine u_dut (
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
  // Stimulus
  // ---------------------------------------------------------------------------
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Inputs idle and known, every register of the netlist starts at X
  initial begin
    act_valid     = '0;
    act_rank      = '0;
    act_bank      = '0;
    act_row       = '0;
    pending_banks = '0;
    req_ready     = 1'b0;
    rate_2x       = '0;
    sr_req        = '0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
    rst_n         = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Check
  // ---------------------------------------------------------------------------
  int reset_cycles;
  int errors;

  task automatic check_known(input int cycle);
    if ($isunknown({req_valid, blocked, sr_ack, pready, pslverr, irq})) begin
      errors++;
      $display(
          "cycle %0d: unknown control output: req_valid %b sr_ack %b pready %b pslverr %b irq %b blocked %h",
          cycle, req_valid, sr_ack, pready, pslverr, irq, blocked);
    end
  endtask

  initial begin
    errors = 0;
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) begin
      reset_cycles = RESET_CYCLES_DEFAULT;
    end

    // Reset held low for the given number of rising edges
    rst_n = (reset_cycles == 0);
    repeat (reset_cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // From the first cycle after reset with the inputs idle
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(negedge clk);
      check_known(cycle);
    end

    if (errors == 0) begin
      $display("TEST xstart PASSED");
    end else begin
      $error("TEST xstart FAILED: %0d cycles with an unknown control output", errors);
    end
    $finish;
  end

endmodule
