// =============================================================================
// crn_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module crn_ram_1r1w #(
    parameter  int DEPTH      = 32,
    parameter  int WIDTH      = 32,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  rd_en,
    input  logic [ADDR_WIDTH-1:0] rd_addr,
    output logic [     WIDTH-1:0] rd_data,
    input  logic                  wr_en,
    input  logic [ADDR_WIDTH-1:0] wr_addr,
    input  logic [     WIDTH-1:0] wr_data
);

  // ---------------------------------------------------------------------------
  // Mapping limits
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int FLOP_MAX_BITS = 4096;
  localparam int RF_DEPTH      = 32;
  localparam int RF_WIDTH      = 46;
  localparam int RF_ADDR_WIDTH = $clog2(RF_DEPTH);
  // verilog_format: on

  // Read data appears in the cycle after rd_en. A read and a write of one
  // word in the same cycle return the old word, so callers must keep them
  // apart or bypass around the RAM.
  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data <= mem_q[rd_addr];
      end
    end

  end else if (DEPTH <= RF_DEPTH) begin : g_regfile

    // Register-file macros side by side, the last one partly filled
    // verilog_format: off
    localparam int MACROS     = (WIDTH + RF_WIDTH - 1) / RF_WIDTH;
    localparam int WIDE_WIDTH = MACROS * RF_WIDTH;
    // verilog_format: on

    logic [   WIDE_WIDTH-1:0] wr_wide;
    /* verilator lint_off UNUSEDSIGNAL */
    // Fill bits of the last macro are written as zero and never read
    logic [   WIDE_WIDTH-1:0] rd_wide;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [RF_ADDR_WIDTH-1:0] rd_addr_rf;
    logic [RF_ADDR_WIDTH-1:0] wr_addr_rf;

    assign wr_wide    = WIDE_WIDTH'(wr_data);
    assign rd_addr_rf = rd_addr;
    assign wr_addr_rf = wr_addr;
    assign rd_data    = rd_wide[WIDTH-1:0];

    for (genvar m = 0; m < MACROS; m++) begin : g_macro
      fakeregfile_32x46 u_macro (
          .rdata_out(rd_wide[m*RF_WIDTH+:RF_WIDTH]),
          .raddr_in (rd_addr_rf),
          .ren_in   (rd_en),
          .wdata_in (wr_wide[m*RF_WIDTH+:RF_WIDTH]),
          .waddr_in (wr_addr_rf),
          .wen_in   (wr_en),
          .wmask_in ({RF_WIDTH{1'b1}}),
          .rclk     (clk),
          .wclk     (clk)
      );
    end

  end else begin : g_unmapped

    $error("crn_ram_1r1w: no register-file mapping for this depth");

  end

endmodule
