// =============================================================================
// fakeregfile_32x46.sv : simulation model of the 32x46 register file
// =============================================================================

// The module takes the macro's own name and pins so that synthesis maps the
// wrapper onto the macro. Keep this file out of the synthesis file list.

module fakeregfile_32x46 #(
    parameter int BITS       = 46,
    parameter int WORD_DEPTH = 32,
    parameter int ADDR_WIDTH = 5
) (
    output logic [      BITS-1:0] rdata_out,
    input  logic [ADDR_WIDTH-1:0] raddr_in,
    input  logic                  ren_in,
    input  logic [      BITS-1:0] wdata_in,
    input  logic [ADDR_WIDTH-1:0] waddr_in,
    input  logic                  wen_in,
    input  logic [      BITS-1:0] wmask_in,
    input  logic                  rclk,
    input  logic                  wclk
);

  logic [BITS-1:0] mem_q[WORD_DEPTH];

  // ---------------------------------------------------------------------------
  // Write port, bit mask
  // ---------------------------------------------------------------------------
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (wdata_in & wmask_in) | (mem_q[waddr_in] & ~wmask_in);
    end
  end

  // ---------------------------------------------------------------------------
  // Read port, registered
  // ---------------------------------------------------------------------------
  // An unenabled read returns unknown data, as the macro gives no guarantee.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
