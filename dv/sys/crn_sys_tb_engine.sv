// =============================================================================
// crn_sys_tb_engine.sv : engine, its APB requester, reference model and checker
// =============================================================================

// The engine testbench's model and rank checker reach their neighbours under
// the scope name crn_tb, so this module is instantiated with that name.
module crn_sys_tb_engine
  import crn_tb_pkg::*;
#(
    parameter bit TRACKER_EN = 1'b0
) (
    input  logic                  clk,
    input  int                    cycle,
    input  logic                  rst_n,
    input  logic                  lane_valid,
    input  logic [           1:0] lane_rank,
    input  logic [           4:0] lane_bank,
    input  logic [          17:0] lane_row,
    input  logic [FLAT_BANKS-1:0] pending_banks,
    output logic                  req_valid,
    input  logic                  req_ready,
    output logic                  req_urgent,
    output logic [           2:0] req_cmd,
    output logic [           1:0] req_rank,
    output logic [          31:0] req_banks,
    output logic [          17:0] req_row,
    output logic [FLAT_BANKS-1:0] blocked,
    input  logic [           3:0] rate_2x,
    input  logic [           3:0] sr_req,
    output logic [           3:0] sr_ack,
    output logic                  irq
);

  // ---------------------------------------------------------------------------
  // Test state read by the reused models
  // ---------------------------------------------------------------------------
  bit finished;
  bit failed;
  bit figure_only;

  initial begin
    finished    = 1'b0;
    failed      = 1'b0;
    figure_only = 1'b0;
  end

  function automatic void fail(input string msg);
    u_sys.fail({"engine side: ", msg});
  endfunction

  // ---------------------------------------------------------------------------
  // ACT lanes: lane 0 from the scheduler, lane 1 tied off
  // ---------------------------------------------------------------------------
  logic [1:0]       act_valid;
  logic [1:0][ 1:0] act_rank;
  logic [1:0][ 4:0] act_bank;
  logic [1:0][17:0] act_row;
  bit               act_injected;

  assign act_valid    = {1'b0, lane_valid};
  assign act_rank     = {2'b0, lane_rank};
  assign act_bank     = {5'b0, lane_bank};
  assign act_row      = {18'b0, lane_row};
  assign act_injected = 1'b0;

  // ---------------------------------------------------------------------------
  // APB4
  // ---------------------------------------------------------------------------
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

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
  // APB requester, reference model and rank checker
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

endmodule
