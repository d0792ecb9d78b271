// =============================================================================
// crn_rfm_engine.sv : netlist wrapper with the RTL's build parameter
// =============================================================================

// Stands in for the RTL top in gate-level runs. The synthesized netlist of
// one build is renamed crn_rfm_engine_netlist before it is read, and the
// testbench keeps its parameterized instance of crn_rfm_engine.
module crn_rfm_engine #(
    parameter bit TRACKER_EN = 1'b0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  1:0] act_valid,
    input  logic [  3:0] act_rank,
    input  logic [  9:0] act_bank,
    input  logic [ 35:0] act_row,
    input  logic [127:0] pending_banks,
    output logic         req_valid,
    input  logic         req_ready,
    output logic         req_urgent,
    output logic [  2:0] req_cmd,
    output logic [  1:0] req_rank,
    output logic [ 31:0] req_banks,
    output logic [ 17:0] req_row,
    output logic [127:0] blocked,
    input  logic [  3:0] rate_2x,
    input  logic [  3:0] sr_req,
    output logic [  3:0] sr_ack,
    input  logic         psel,
    input  logic         penable,
    input  logic         pwrite,
    input  logic [ 11:0] paddr,
    input  logic [ 31:0] pwdata,
    input  logic [  3:0] pstrb,
    input  logic [  2:0] pprot,
    output logic [ 31:0] prdata,
    output logic         pready,
    output logic         pslverr,
    output logic         irq
);

  initial begin
    if (TRACKER_EN) begin
      $fatal(1, "crn_rfm_engine: the gate-level runs take the base build only");
    end
  end

  crn_rfm_engine_netlist u_netlist (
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

endmodule
