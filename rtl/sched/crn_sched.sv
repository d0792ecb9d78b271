// =============================================================================
// crn_sched.sv : command scheduler top level
// =============================================================================

module crn_sched
  import crn_sched_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,

    // Read request
    input  logic                        rd_valid,
    output logic                        rd_ready,
    input  logic [RANK_WIDTH-1:0]       rd_rank,
    input  logic [GROUP_WIDTH-1:0]      rd_group,
    input  logic [BANK_ADDR_WIDTH-1:0]  rd_bank,
    input  logic [ROW_WIDTH-1:0]        rd_row,
    input  logic [COL_WIDTH-1:0]        rd_col,
    input  logic [TAG_WIDTH-1:0]        rd_tag,

    // Write request
    input  logic                        wr_valid,
    output logic                        wr_ready,
    input  logic [RANK_WIDTH-1:0]       wr_rank,
    input  logic [GROUP_WIDTH-1:0]      wr_group,
    input  logic [BANK_ADDR_WIDTH-1:0]  wr_bank,
    input  logic [ROW_WIDTH-1:0]        wr_row,
    input  logic [COL_WIDTH-1:0]        wr_col,
    input  logic [TAG_WIDTH-1:0]        wr_tag,

    // Dropped requests
    output logic                        rd_drop_valid,
    output logic [TAG_WIDTH-1:0]        rd_drop_tag,
    output logic                        wr_drop_valid,
    output logic [TAG_WIDTH-1:0]        wr_drop_tag,

    // Row slot
    output logic                        row_valid,
    output logic [2:0]                  row_cmd,
    output logic [RANK_WIDTH-1:0]       row_rank,
    output logic [GROUP_WIDTH-1:0]      row_group,
    output logic [BANK_ADDR_WIDTH-1:0]  row_bank,
    output logic [ROW_WIDTH-1:0]        row_row,

    // Column slot
    output logic                        col_valid,
    output logic [1:0]                  col_cmd,
    output logic [RANK_WIDTH-1:0]       col_rank,
    output logic [GROUP_WIDTH-1:0]      col_group,
    output logic [BANK_ADDR_WIDTH-1:0]  col_bank,
    output logic [COL_WIDTH-1:0]        col_col,
    output logic [TAG_WIDTH-1:0]        col_tag,

    // Maintenance request
    input  logic                        maint_valid,
    output logic                        maint_ready,
    input  logic                        maint_urgent,
    input  logic [2:0]                  maint_cmd,
    input  logic [RANK_WIDTH-1:0]       maint_rank,
    input  logic [BANKS-1:0]            maint_banks,
    input  logic [ROW_WIDTH-1:0]        maint_row,

    // Blocked mask
    input  logic [TOTAL_BANKS-1:0]      blocked,

    // ACT monitor
    output logic                        act_valid,
    output logic [RANK_WIDTH-1:0]       act_rank,
    output logic [BANK_WIDTH-1:0]       act_bank,
    output logic [ROW_WIDTH-1:0]        act_row,

    // Pending banks
    output logic [TOTAL_BANKS-1:0]      pending_banks,

    // Rank stop
    input  logic [NUM_RANKS-1:0]        rank_stop,
    output logic [NUM_RANKS-1:0]        rank_closed,

    // APB4
    input  logic                        psel,
    input  logic                        penable,
    input  logic                        pwrite,
    input  logic [APB_ADDR_WIDTH-1:0]   paddr,
    input  logic [APB_DATA_WIDTH-1:0]   pwdata,
    input  logic [APB_DATA_WIDTH/8-1:0] pstrb,
    input  logic [2:0]                  pprot,
    output logic [APB_DATA_WIDTH-1:0]   prdata,
    output logic                        pready,
    output logic                        pslverr,

    // Interrupt
    output logic                        irq
);

  // ---------------------------------------------------------------------------
  // Unit buses
  // ---------------------------------------------------------------------------
  crn_sched_cfg_if cfg_bus ();
  crn_sched_stat_if stat_bus ();
  crn_sched_issue_if issue_bus ();
  crn_sched_bank_if bank_bus ();
  crn_sched_maint_if maint_bus ();
  crn_sched_slot_if slot_bus ();
  crn_sched_alloc_if #(.DEPTH(RQ_DEPTH)) rq_alloc ();
  crn_sched_alloc_if #(.DEPTH(WQ_DEPTH)) wq_alloc ();
  crn_sched_cand_if #(.DEPTH(RQ_DEPTH)) rq_cand ();
  crn_sched_cand_if #(.DEPTH(WQ_DEPTH)) wq_cand ();

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------
  // Until the first sample every bank counts as blocked and every rank as
  // stopped.
  logic [TOTAL_BANKS-1:0] blocked_q;
  logic [  NUM_RANKS-1:0] rank_stop_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocked_q   <= '1;
      rank_stop_q <= '1;
    end else begin
      blocked_q   <= blocked;
      rank_stop_q <= rank_stop;
    end
  end

  // ---------------------------------------------------------------------------
  // Request ports
  // ---------------------------------------------------------------------------
  logic rd_ready_q;
  logic wr_ready_q;
  logic rd_hs;
  logic wr_hs;
  req_t rd_req;
  req_t wr_req;

  assign rd_ready = rst_n && rd_ready_q;
  assign wr_ready = rst_n && wr_ready_q;
  assign rd_hs = rd_valid && rd_ready;
  assign wr_hs = wr_valid && wr_ready;

  assign rd_req = '{
          rank: rd_rank,
          group: rd_group,
          bank: rd_bank,
          row: rd_row,
          col: rd_col,
          tag: rd_tag
      };
  assign wr_req = '{
          rank: wr_rank,
          group: wr_group,
          bank: wr_bank,
          row: wr_row,
          col: wr_col,
          tag: wr_tag
      };

  // Occupancy of the next cycle, with this cycle's allocation and free
  logic                      rd_leave;
  logic                      wr_leave;
  logic [RQ_COUNT_WIDTH-1:0] rq_count_next;
  logic [WQ_COUNT_WIDTH-1:0] wq_count_next;

  assign rd_leave = issue_bus.col_valid && !issue_bus.col_write;
  assign wr_leave = issue_bus.col_valid && issue_bus.col_write;
  assign rq_count_next = rq_cand.count + RQ_COUNT_WIDTH'(rq_alloc.valid)
      - RQ_COUNT_WIDTH'(rd_leave);
  assign wq_count_next = wq_cand.count + WQ_COUNT_WIDTH'(wq_alloc.valid)
      - WQ_COUNT_WIDTH'(wr_leave);

  // The register unit gives EN as it stands in the next cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ready_q <= 1'b0;
      wr_ready_q <= 1'b0;
    end else begin
      rd_ready_q <= cfg_bus.en && (rq_count_next != RQ_COUNT_WIDTH'(RQ_DEPTH));
      wr_ready_q <= cfg_bus.en && (wq_count_next != WQ_COUNT_WIDTH'(WQ_DEPTH));
    end
  end

  // ---------------------------------------------------------------------------
  // Drops
  // ---------------------------------------------------------------------------
  logic                 rd_drop;
  logic                 wr_drop;
  logic                 rd_drop_q;
  logic                 wr_drop_q;
  logic [TAG_WIDTH-1:0] rd_drop_tag_q;
  logic [TAG_WIDTH-1:0] wr_drop_tag_q;

  assign rd_drop = rd_hs && !cfg_bus.rank_en[rd_rank];
  assign wr_drop = wr_hs && !cfg_bus.rank_en[wr_rank];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_drop_q     <= 1'b0;
      wr_drop_q     <= 1'b0;
      rd_drop_tag_q <= '0;
      wr_drop_tag_q <= '0;
    end else begin
      rd_drop_q     <= rd_drop;
      wr_drop_q     <= wr_drop;
      rd_drop_tag_q <= rd_tag;
      wr_drop_tag_q <= wr_tag;
    end
  end

  assign rd_drop_valid         = rst_n && rd_drop_q;
  assign rd_drop_tag           = rd_drop_tag_q;
  assign wr_drop_valid         = rst_n && wr_drop_q;
  assign wr_drop_tag           = wr_drop_tag_q;

  assign stat_bus.drop         = {wr_drop, rd_drop};
  assign stat_bus.drop_rank[0] = rd_rank;
  assign stat_bus.drop_rank[1] = wr_rank;
  assign stat_bus.drop_tag[0]  = rd_tag;
  assign stat_bus.drop_tag[1]  = wr_tag;

  // ---------------------------------------------------------------------------
  // Queued banks
  // ---------------------------------------------------------------------------
  logic [TOTAL_BANKS-1:0] queued_hit_banks;
  logic [TOTAL_BANKS-1:0] pending_banks_q;

  assign queued_hit_banks = rq_cand.hit_banks | wq_cand.hit_banks;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_banks_q <= '0;
    end else begin
      pending_banks_q <= rq_cand.queued_banks | wq_cand.queued_banks;
    end
  end

  assign pending_banks = pending_banks_q;

  // ---------------------------------------------------------------------------
  // Rank closed
  // ---------------------------------------------------------------------------
  // Found one cycle ahead. The bank table's idle bit already looks one cycle
  // forward but leaves out the commands issued now, so those keep the rank
  // open. With every bank of the rank idle, no column command can be picked
  // for it, and the row pick's load tells whether the row-slot register holds
  // a command to the rank in the next cycle. This adds a rank compare after
  // the row pick, as the issue stage's one-hot ACT select does.
  logic [NUM_RANKS-1:0] rank_closed_q;
  logic [NUM_RANKS-1:0] rank_closed_next;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank_closed
    logic issued_here;
    logic picked_here;
    logic maint_here;

    assign issued_here = (issue_bus.row_valid && (issue_bus.row_rank == RANK_WIDTH'(r)))
        || (issue_bus.col_valid && (issue_bus.col_rank == RANK_WIDTH'(r)));
    assign picked_here = slot_bus.row_load && (slot_bus.row_rank == RANK_WIDTH'(r));
    assign maint_here = maint_valid && (maint_rank == RANK_WIDTH'(r));

    assign rank_closed_next[r] = rank_stop[r] && bank_bus.rank_idle[r] && !bank_bus.unknown[r]
        && !issued_here && !picked_here && !maint_here;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rank_closed_q <= '0;
    end else begin
      rank_closed_q <= rank_closed_next;
    end
  end

  assign rank_closed          = rank_closed_q;
  assign stat_bus.rank_closed = rank_closed_q;

  // ---------------------------------------------------------------------------
  // Idle status
  // ---------------------------------------------------------------------------
  logic maint_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      maint_seen_q <= 1'b0;
    end else begin
      maint_seen_q <= maint_valid;
    end
  end

  assign stat_bus.idle = (rq_cand.count == '0) && (wq_cand.count == '0)
      && !slot_bus.row_q_valid && !slot_bus.col_q_valid
      && !maint_seen_q && !stat_bus.vrr_open;

  assign stat_bus.rq_count = rq_cand.count;
  assign stat_bus.wq_count = wq_cand.count;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  crn_sched_regs u_regs (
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
      .cfg    (cfg_bus),
      .stat   (stat_bus),
      .issue  (issue_bus)
  );

  // ---------------------------------------------------------------------------
  // Order and queues
  // ---------------------------------------------------------------------------
  crn_sched_hazard u_hazard (
      .rd_hs (rd_hs),
      .rd_req(rd_req),
      .wr_hs (wr_hs),
      .wr_req(wr_req),
      .cfg   (cfg_bus),
      .bank  (bank_bus),
      .issue (issue_bus),
      .rq    (rq_alloc),
      .wq    (wq_alloc),
      .stat  (stat_bus)
  );

  crn_sched_queue #(
      .DEPTH(RQ_DEPTH),
      .WRITE(1'b0)
  ) u_read_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus),
      .bank (bank_bus),
      .issue(issue_bus),
      .alloc(rq_alloc),
      .cand (rq_cand)
  );

  crn_sched_queue #(
      .DEPTH(WQ_DEPTH),
      .WRITE(1'b1)
  ) u_write_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus),
      .bank (bank_bus),
      .issue(issue_bus),
      .alloc(wq_alloc),
      .cand (wq_cand)
  );

  // ---------------------------------------------------------------------------
  // Bank state
  // ---------------------------------------------------------------------------
  crn_sched_bank_table u_bank_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg_bus),
      .issue           (issue_bus),
      .bank            (bank_bus),
      .queued_hit_banks(queued_hit_banks)
  );

  // ---------------------------------------------------------------------------
  // Maintenance
  // ---------------------------------------------------------------------------
  crn_sched_maint u_maint (
      .clk              (clk),
      .rst_n            (rst_n),
      .maint_valid      (maint_valid),
      .maint_urgent     (maint_urgent),
      .maint_cmd        (maint_cmd),
      .maint_rank       (maint_rank),
      .maint_banks      (maint_banks),
      .maint_row        (maint_row),
      .rank_stop_q      (rank_stop_q),
      .read_queued_next (rq_cand.queued_banks_next),
      .write_queued_next(wq_cand.queued_banks_next),
      .cfg              (cfg_bus),
      .bank             (bank_bus),
      .issue            (issue_bus),
      .maint            (maint_bus),
      .stat             (stat_bus)
  );

  // ---------------------------------------------------------------------------
  // Pick
  // ---------------------------------------------------------------------------
  crn_sched_pick u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .blocked_q  (blocked_q),
      .rank_stop_q(rank_stop_q),
      .cfg        (cfg_bus),
      .bank       (bank_bus),
      .issue      (issue_bus),
      .maint      (maint_bus),
      .rq         (rq_cand),
      .wq         (wq_cand),
      .slot       (slot_bus),
      .stat       (stat_bus)
  );

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  crn_sched_issue u_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .blocked    (blocked),
      .maint_valid(maint_valid),
      .maint_cmd  (maint_cmd),
      .maint_rank (maint_rank),
      .maint_banks(maint_banks),
      .maint_row  (maint_row),
      .maint_ready(maint_ready),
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
      .act_valid  (act_valid),
      .act_rank   (act_rank),
      .act_bank   (act_bank),
      .act_row    (act_row),
      .slot       (slot_bus),
      .issue      (issue_bus)
  );

endmodule
