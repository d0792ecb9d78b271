// =============================================================================
// crn_tb_apb.sv : APB4 requester bus-functional model
// =============================================================================

module crn_tb_apb
  import crn_tb_pkg::*;
#(
    // Engine register sweep after each reset
    parameter bit SWEEP     = 1'b1,
    // Lowest address bit driven on PPROT
    parameter int PPROT_LSB = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    input  int          cycle,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  // ---------------------------------------------------------------------------
  // Failure report
  // ---------------------------------------------------------------------------
  // The testbench waits on failure and ends the test with failure_msg. Only
  // the first message is kept, because the test ends with it.
  event  failure;
  string failure_msg;
  bit    failure_seen;

  task automatic report_failure(input string msg);
    if (!failure_seen) begin
      failure_seen = 1'b1;
      failure_msg  = msg;
      ->failure;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Request slot
  // ---------------------------------------------------------------------------
  // Callers post one transfer and wait for it, so the bus sequence exists once
  // in the simulation model. A request posted at a clock edge starts its setup
  // phase at the next edge, so a test that posts one right after it lets reset
  // go places the setup phase in the first cycle after reset.
  bit          busy;
  bit          q_write;
  logic [11:0] q_addr;
  logic [31:0] q_wdata;
  logic [ 3:0] q_strb;
  logic [31:0] r_data;
  bit          r_err;
  int          last_wait_states;
  int          setup_cycle;

  // ---------------------------------------------------------------------------
  // Register sweep after reset
  // ---------------------------------------------------------------------------
  // Every readable register of the engine is read once after each reset, the
  // first setup phase in the first cycle after it, and the reference model
  // compares each word in full. A request already posted goes first. A reset
  // during the sweep drops the transfer under way and starts the sweep again.
  localparam int SWEEP_LEN = 38;

  logic [11:0] sweep_addr     [SWEEP_LEN];
  bit          sweep_due;
  bit          sweep_active;
  int          sweeps_done;
  int          sweep_reads;

  // Two transfers never meet at one edge: the simulator orders the updates of
  // one variable within a time step by their place in the code, not by time
  time         last_end;

  initial begin
    psel             = 1'b0;
    penable          = 1'b0;
    pwrite           = 1'b0;
    paddr            = '0;
    pwdata           = '0;
    pstrb            = '0;
    pprot            = '0;
    busy             = 1'b0;
    last_wait_states = 0;
    setup_cycle      = 0;
    failure_seen     = 1'b0;
    failure_msg      = "";
    sweep_due        = 1'b0;
    sweep_active     = 1'b0;
    sweeps_done      = 0;
    sweep_reads      = 0;
    last_end         = 0;

    // Status first, then the shadow set
    sweep_addr[0] = A_CTRL;
    sweep_addr[1] = A_RANK_EN;
    sweep_addr[2] = A_IRQ_EN;
    sweep_addr[3] = A_ERR_STATUS;
    for (int r = 0; r < RANKS; r++) begin
      sweep_addr[4+4*r] = A_RANK_STATUS + 12'(r * RANK_STRIDE);
      sweep_addr[5+4*r] = A_REF_COUNT + 12'(r * RANK_STRIDE);
      sweep_addr[6+4*r] = A_RFM_COUNT + 12'(r * RANK_STRIDE);
      sweep_addr[7+4*r] = A_VRR_COUNT + 12'(r * RANK_STRIDE);
    end
    for (int e = 0; e < NUM_ERRORS; e++) sweep_addr[20+e] = A_ERR_CAPTURE + 12'(4 * e);
    sweep_addr[26] = A_BUILD;
    sweep_addr[27] = A_ID;
    for (int k = 0; k < 10; k++) sweep_addr[28+k] = A_TREFI + 12'(4 * k);
  end

  always @(posedge rst_n) if (SWEEP) sweep_due = 1'b1;

  // ---------------------------------------------------------------------------
  // Bus sequence
  // ---------------------------------------------------------------------------
  // Only clock edges and the slot wake the sequence, never the falling edge,
  // so the design is evaluated once per cycle.
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, input bit drop_in_reset,
                          output logic [31:0] rdata, output bit err, output bit dropped);
    int waits;
    if ($time == last_end) @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= write ? wdata : 32'h0;
    pstrb   <= write ? strb : 4'h0;
    pprot   <= 3'(addr[PPROT_LSB+:3]);
    dropped = 1'b0;
    setup_cycle = cycle + 1;
    @(posedge clk);
    penable <= 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      if (drop_in_reset && !rst_n) begin
        dropped = 1'b1;
        break;
      end
      waits++;
      if (waits > 16) begin
        report_failure($sformatf("APB access to 0x%03h got no pready", addr));
        break;
      end
    end
    rdata            = prdata;
    err              = pslverr;
    last_wait_states = waits;
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    last_end = $time;
  endtask

  task automatic sweep();
    logic [31:0] rdata;
    bit          err;
    bit          dropped;
    sweep_active = 1'b1;
    for (int k = 0; k < SWEEP_LEN; k++) begin
      transfer(1'b0, sweep_addr[k], 32'h0, 4'h0, 1'b1, rdata, err, dropped);
      if (dropped) break;
      if (err) report_failure($sformatf("APB read 0x%03h after reset refused", sweep_addr[k]));
      sweep_reads++;
    end
    sweep_active = 1'b0;
    if (!dropped) sweeps_done++;
  endtask

  initial begin : server
    logic [31:0] rdata;
    bit          err;
    bit          dropped;
    forever begin
      wait (busy || sweep_due);
      if (busy) begin
        @(posedge clk);
        transfer(q_write, q_addr, q_wdata, q_strb, 1'b0, rdata, err, dropped);
        r_data = rdata;
        r_err  = err;
        busy   = 1'b0;
      end else begin
        // A sweep starts in the cycle after the reset, or at once after the
        // request that was waiting then
        if (!rst_n) wait (rst_n);
        sweep_due = 1'b0;
        sweep();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Caller tasks
  // ---------------------------------------------------------------------------
  task automatic xfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                      input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    q_write = write;
    q_addr  = addr;
    q_wdata = wdata;
    q_strb  = strb;
    busy    = 1'b1;
    wait (!busy);
    rdata = r_data;
    err   = r_err;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit          err;
    xfer(1'b1, addr, data, 4'hF, rdata, err);
    if (err) report_failure($sformatf("APB write 0x%03h data 0x%08h refused", addr, data));
  endtask

  task automatic write_strb(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output bit err);
    logic [31:0] rdata;
    xfer(1'b1, addr, data, strb, rdata, err);
  endtask

  // A write that the specification refuses: PSLVERR and no change
  task automatic write_refused(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit          err;
    xfer(1'b1, addr, data, 4'hF, rdata, err);
    if (!err) report_failure($sformatf("APB write 0x%03h data 0x%08h not refused", addr, data));
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    xfer(1'b0, addr, 32'h0, 4'h0, data, err);
    if (err) report_failure($sformatf("APB read 0x%03h refused", addr));
  endtask

  task automatic read_err(input logic [11:0] addr, output logic [31:0] data, output bit err);
    xfer(1'b0, addr, 32'h0, 4'h0, data, err);
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value,
                             input logic [31:0] mask);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) != (value & mask)) begin
      report_failure($sformatf("APB read 0x%03h gave 0x%08h, expected 0x%08h under mask 0x%08h",
                               addr, data, value, mask));
    end
  endtask

endmodule
