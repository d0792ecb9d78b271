// =============================================================================
// crn_sys_tb_sched.sv : scheduler, front end, DRAM model and reference model
// =============================================================================

// The scheduler testbench's models reach their neighbours under the scope
// name crn_sched_tb, so this module is instantiated with that name.
module crn_sys_tb_sched
  import crn_sched_pkg::*;
  import crn_sched_tb_pkg::*;
(
    input  logic                   clk,
    input  int                     cycle,
    input  logic                   rst_n,
    input  logic                   maint_valid,
    output logic                   maint_ready,
    input  logic                   maint_urgent,
    input  logic [            2:0] maint_cmd,
    input  logic [ RANK_WIDTH-1:0] maint_rank,
    input  logic [      BANKS-1:0] maint_banks,
    input  logic [  ROW_WIDTH-1:0] maint_row,
    input  logic [TOTAL_BANKS-1:0] blocked,
    output logic                   act_valid,
    output logic [ RANK_WIDTH-1:0] act_rank,
    output logic [ BANK_WIDTH-1:0] act_bank,
    output logic [  ROW_WIDTH-1:0] act_row,
    output logic [TOTAL_BANKS-1:0] pending_banks,
    input  logic [  NUM_RANKS-1:0] rank_stop,
    output logic [  NUM_RANKS-1:0] rank_closed,
    output logic                   irq
);

  // ---------------------------------------------------------------------------
  // Test state read by the reused models
  // ---------------------------------------------------------------------------
  bit      finished;
  bit      failed;
  timing_t timing;

  initial begin
    finished = 1'b0;
    failed   = 1'b0;
    timing   = TIMING_RESET;
  end

  function automatic void fail(input string msg);
    u_sys.fail({"scheduler side: ", msg});
  endfunction

  always @(posedge clk) begin
    if (!finished && (u_ref.errors != 0)) fail("the reference model flagged an error");
  end

  // The front end compares pending_banks from the first edge, but the
  // register holds its random start value until the first edge that samples
  // the reset, so the front end sees zero until then
  bit                   reset_seen;
  logic [TOTAL_BANKS-1:0] front_pending;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  assign front_pending = reset_seen ? pending_banks : '0;

  // ---------------------------------------------------------------------------
  // Request, drop and slot ports
  // ---------------------------------------------------------------------------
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

  // ---------------------------------------------------------------------------
  // APB4
  // ---------------------------------------------------------------------------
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
  // APB requester and front end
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
      .pending_banks(front_pending)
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

endmodule
