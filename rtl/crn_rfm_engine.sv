// =============================================================================
// crn_rfm_engine.sv : Cornet-RFM top level
// =============================================================================

module crn_rfm_engine
  import crn_pkg::*;
#(
    parameter bit TRACKER_EN = 1'b0
) (
    input  logic                                 clk,
    input  logic                                 rst_n,

    // ACT monitor
    input  logic [ACT_LANES-1:0]                 act_valid,
    input  logic [ACT_LANES-1:0][RANK_WIDTH-1:0] act_rank,
    input  logic [ACT_LANES-1:0][BANK_WIDTH-1:0] act_bank,
    input  logic [ACT_LANES-1:0][ROW_WIDTH-1:0]  act_row,
    input  logic [TOTAL_BANKS-1:0]               pending_banks,

    // Command request
    output logic                                 req_valid,
    input  logic                                 req_ready,
    output logic                                 req_urgent,
    output logic [2:0]                           req_cmd,
    output logic [RANK_WIDTH-1:0]                req_rank,
    output logic [BANKS-1:0]                     req_banks,
    output logic [ROW_WIDTH-1:0]                 req_row,

    // Blocked mask
    output logic [TOTAL_BANKS-1:0]               blocked,

    // Temperature rate and self-refresh
    input  logic [NUM_RANKS-1:0]                 rate_2x,
    input  logic [NUM_RANKS-1:0]                 sr_req,
    output logic [NUM_RANKS-1:0]                 sr_ack,

    // APB4
    input  logic                                 psel,
    input  logic                                 penable,
    input  logic                                 pwrite,
    input  logic [APB_ADDR_WIDTH-1:0]            paddr,
    input  logic [APB_DATA_WIDTH-1:0]            pwdata,
    input  logic [APB_DATA_WIDTH/8-1:0]          pstrb,
    input  logic [2:0]                           pprot,
    output logic [APB_DATA_WIDTH-1:0]            prdata,
    output logic                                 pready,
    output logic                                 pslverr,

    // Interrupt
    output logic                                 irq
);

  // ---------------------------------------------------------------------------
  // Unit buses
  // ---------------------------------------------------------------------------
  crn_cfg_if   cfg_bus ();
  crn_act_if   act_bus ();
  crn_issue_if issue_bus ();
  crn_rank_if  rank_bus ();
  crn_block_if block_bus ();
  crn_err_if   err_bus ();
  crn_cand_if  refresh_cand ();
  crn_cand_if  rfm_cand ();
  crn_cand_if  vrr_cand ();

  logic [TOTAL_BANKS-1:0] pending_q;
  logic [NUM_RANKS-1:0]   rate_2x_q;
  logic [NUM_RANKS-1:0]   sr_req_sync;
  logic [TOTAL_BANKS-1:0] vrr_ok;
  logic                   shadow_moved;

  // ---------------------------------------------------------------------------
  // Input staging
  // ---------------------------------------------------------------------------
  // ACT lanes stay unregistered: the ceiling block must reach the mask
  // register in the cycle after the ACT.
  assign act_bus.valid = act_valid;
  assign act_bus.rank  = act_rank;
  assign act_bus.bank  = act_bank;
  assign act_bus.row   = act_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
      rate_2x_q <= '0;
    end else begin
      pending_q <= pending_banks;
      rate_2x_q <= rate_2x;
    end
  end

  crn_sync #(
      .WIDTH(NUM_RANKS)
  ) u_sr_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (sr_req),
      .q    (sr_req_sync)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  crn_regs #(
      .TRACKER_EN(TRACKER_EN)
  ) u_regs (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq),
      .cfg    (cfg_bus.regs),
      .rank   (rank_bus.observer),
      .issue  (issue_bus.sink),
      .err    (err_bus.regs)
  );

  // ---------------------------------------------------------------------------
  // Credit timers
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_timer
    crn_credit_timer #(
        .RANK(r)
    ) u_timer (
        .clk   (clk),
        .rst_n (rst_n),
        .rate_2x(rate_2x_q[r]),
        .sr_req(sr_req_sync[r]),
        .sr_ack(sr_ack[r]),
        .cfg   (cfg_bus.unit),
        .rank  (rank_bus.timer),
        .issue (issue_bus.sink),
        .block (block_bus.timer),
        .err   (err_bus.timer)
    );
  end

  // ---------------------------------------------------------------------------
  // Refresh sequencer
  // ---------------------------------------------------------------------------
  crn_refresh_seq u_seq (
      .clk    (clk),
      .rst_n  (rst_n),
      .pending(pending_q),
      .cfg    (cfg_bus.unit),
      .rank   (rank_bus.seq),
      .issue  (issue_bus.sink),
      .cand   (refresh_cand.source),
      .block  (block_bus.seq)
  );

  // ---------------------------------------------------------------------------
  // Activation accounting
  // ---------------------------------------------------------------------------
  crn_act_account #(
      .TRACKER_EN(TRACKER_EN)
  ) u_account (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg_bus.account),
      .rank        (rank_bus.observer),
      .act         (act_bus.sink),
      .issue       (issue_bus.sink),
      .cand        (rfm_cand.source),
      .block       (block_bus.account),
      .vrr_ok      (vrr_ok),
      .shadow_moved(shadow_moved)
  );

  // ---------------------------------------------------------------------------
  // Hot-row tracker
  // ---------------------------------------------------------------------------
  if (TRACKER_EN) begin : g_tracker
    crn_hot_row_tracker u_tracker (
        .clk         (clk),
        .rst_n       (rst_n),
        .cfg         (cfg_bus.unit),
        .rank        (rank_bus.observer),
        .act         (act_bus.sink),
        .issue       (issue_bus.sink),
        .vrr_ok      (vrr_ok),
        .shadow_moved(shadow_moved),
        .cand        (vrr_cand.source),
        .block       (block_bus.tracker)
    );
  end else begin : g_no_tracker
    assign vrr_cand.valid     = '0;
    assign vrr_cand.banks     = '0;
    assign vrr_cand.row       = '0;
    assign block_bus.hold_next = '0;
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      assign vrr_cand.klass[r] = CLASS_PULLIN;
      assign vrr_cand.cmd[r]   = CMD_VRR;
    end
  end

  // ---------------------------------------------------------------------------
  // Command arbiter
  // ---------------------------------------------------------------------------
  crn_cmd_arbiter u_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_ready   (req_ready),
      .cfg         (cfg_bus.unit),
      .rank        (rank_bus.observer),
      .refresh_cand(refresh_cand.arbiter),
      .rfm_cand    (rfm_cand.arbiter),
      .vrr_cand    (vrr_cand.arbiter),
      .block       (block_bus.observer),
      .issue       (issue_bus.arbiter),
      .err         (err_bus.arbiter)
  );

  assign req_valid  = issue_bus.req_valid;
  assign req_urgent = issue_bus.req_urgent;
  assign req_cmd    = issue_bus.req_cmd;
  assign req_rank   = issue_bus.req_rank;
  assign req_banks  = issue_bus.req_banks;
  assign req_row    = issue_bus.req_row;

  // ---------------------------------------------------------------------------
  // Bank-blocking guard
  // ---------------------------------------------------------------------------
  crn_bank_guard u_guard (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus.unit),
      .rank (rank_bus.guard),
      .issue(issue_bus.sink),
      .act  (act_bus.sink),
      .block(block_bus.guard),
      .err  (err_bus.guard)
  );

  assign blocked = block_bus.blocked;

endmodule
