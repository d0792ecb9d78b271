// =============================================================================
// crn_tb_apb.sv : APB4 requester bus-functional model
// =============================================================================

module crn_tb_apb (
    input  logic        clk,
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
  // Request slot
  // ---------------------------------------------------------------------------
  // Callers post one transfer and wait for it, so the bus sequence exists once
  // in the simulation model. A request posted at a clock edge starts its setup
  // phase at the next edge.
  bit          busy;
  bit          q_write;
  logic [11:0] q_addr;
  logic [31:0] q_wdata;
  logic [ 3:0] q_strb;
  logic [31:0] r_data;
  bit          r_err;
  int          last_wait_states;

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
  end

  // ---------------------------------------------------------------------------
  // Bus sequence
  // ---------------------------------------------------------------------------
  initial begin : server
    int waits;
    forever begin
      @(negedge clk);
      if (busy) begin
        @(posedge clk);
        psel    <= 1'b1;
        penable <= 1'b0;
        pwrite  <= q_write;
        paddr   <= q_addr;
        pwdata  <= q_write ? q_wdata : 32'h0;
        pstrb   <= q_write ? q_strb : 4'h0;
        pprot   <= 3'(q_addr[2:0]);
        @(posedge clk);
        penable <= 1'b1;
        waits = 0;
        forever begin
          @(posedge clk);
          if (pready) break;
          waits++;
          if (waits > 16) begin
            crn_tb.fail($sformatf("APB access to 0x%03h got no pready", q_addr));
            break;
          end
        end
        r_data           = prdata;
        r_err            = pslverr;
        last_wait_states = waits;
        psel    <= 1'b0;
        penable <= 1'b0;
        pwrite  <= 1'b0;
        busy = 1'b0;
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
    if (err) crn_tb.fail($sformatf("APB write 0x%03h data 0x%08h refused", addr, data));
  endtask

  task automatic write_strb(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output bit err);
    logic [31:0] rdata;
    xfer(1'b1, addr, data, strb, rdata, err);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    xfer(1'b0, addr, 32'h0, 4'h0, data, err);
    if (err) crn_tb.fail($sformatf("APB read 0x%03h refused", addr));
  endtask

  task automatic read_err(input logic [11:0] addr, output logic [31:0] data, output bit err);
    xfer(1'b0, addr, 32'h0, 4'h0, data, err);
  endtask

endmodule
