// =============================================================================
// crn_ram_1r1w_free.sv : RAM stand-in with free read data for proofs
// =============================================================================

// Read data is left undriven and made free by the proof script, so a proof
// holds for every table content.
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
endmodule
