// =============================================================================
// crn_sched_queue_formal.sv : proof harness of both queues and the hazard
// =============================================================================

module crn_sched_queue_formal
  import crn_sched_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic                   clk,
    input logic                   rst_n,

    // Request ports, already handshaken
    input logic                   rd_hs,
    input req_t                   rd_req,
    input logic                   wr_hs,
    input req_t                   wr_req,

    // Configuration
    input logic [  NUM_RANKS-1:0] rank_en,
    input policy_t                policy,

    // Bank table outputs
    input logic [TOTAL_BANKS-1:0]                open,
    input logic [TOTAL_BANKS-1:0][ROW_WIDTH-1:0] open_row,
    input logic [  NUM_RANKS-1:0]                unknown,
    input logic [TOTAL_BANKS-1:0]                act_ready,
    input logic [TOTAL_BANKS-1:0]                pre_ready,
    input logic [TOTAL_BANKS-1:0]                rd_ready,
    input logic [TOTAL_BANKS-1:0]                wr_ready,
    input logic [TOTAL_BANKS-1:0]                rd_ready_no_switch,
    input logic [TOTAL_BANKS-1:0]                wr_ready_no_switch,

    // Row slot, any command
    input logic                       row_valid,
    input row_cmd_e                   row_cmd,
    input logic [     RANK_WIDTH-1:0] row_rank,
    input logic [    GROUP_WIDTH-1:0] row_group,
    input logic [BANK_ADDR_WIDTH-1:0] row_bank,
    input logic [      ROW_WIDTH-1:0] row_row,

    // Column pick: take a candidate, of which queue, with auto-precharge
    input logic                   col_take,
    input logic                   col_take_write,
    input logic                   col_take_auto,

    // Pick masks of each queue, [0] read, [1] write
    input logic [1:0][TOTAL_BANKS-1:0] other_hit_banks,
    input logic [1:0][TOTAL_BANKS-1:0] inelig_banks,
    input logic [1:0][TOTAL_BANKS-1:0] cap_banks,
    input logic [1:0][TOTAL_BANKS-1:0] pre_hold_banks,
    input logic [1:0][TOTAL_BANKS-1:0] block_col_banks,
    input logic [1:0][TOTAL_BANKS-1:0] block_row_banks,
    input logic [1:0][TOTAL_BANKS-1:0] block_act_banks,
    input logic [1:0][      DEPTH-1:0] block_entries
);

  localparam int INDEX_WIDTH = $clog2(DEPTH);
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int ADDRESS_WIDTH = $bits(req_t) - TAG_WIDTH;

  typedef logic [DEPTH-1:0] entries_t;
  typedef logic [ADDRESS_WIDTH-1:0] address_t;

  // ---------------------------------------------------------------------------
  // Buses
  // ---------------------------------------------------------------------------
  crn_sched_cfg_if cfg_bus ();
  crn_sched_bank_if bank_bus ();
  crn_sched_issue_if issue_bus ();
  crn_sched_stat_if stat_bus ();
  crn_sched_alloc_if #(.DEPTH(RQ_DEPTH)) rq_hazard ();
  crn_sched_alloc_if #(.DEPTH(WQ_DEPTH)) wq_hazard ();
  crn_sched_alloc_if #(.DEPTH(DEPTH)) rq_alloc ();
  crn_sched_alloc_if #(.DEPTH(DEPTH)) wq_alloc ();
  crn_sched_cand_if #(.DEPTH(DEPTH)) rq_cand ();
  crn_sched_cand_if #(.DEPTH(DEPTH)) wq_cand ();

  assign cfg_bus.en         = 1'b1;
  assign cfg_bus.page_close = 1'b0;
  assign cfg_bus.rank_en    = rank_en;
  assign cfg_bus.timing     = TIMING_RESET;
  assign cfg_bus.policy     = policy;

  assign bank_bus.open               = open;
  assign bank_bus.open_row           = open_row;
  assign bank_bus.unknown            = unknown;
  assign bank_bus.act_ready          = act_ready;
  assign bank_bus.pre_ready          = pre_ready;
  assign bank_bus.rd_ready           = rd_ready;
  assign bank_bus.wr_ready           = wr_ready;
  assign bank_bus.idle               = '0;
  assign bank_bus.timeout            = '0;
  assign bank_bus.rd_ready_no_switch = rd_ready_no_switch;
  assign bank_bus.wr_ready_no_switch = wr_ready_no_switch;
  assign bank_bus.rank_pre_ready     = '0;
  assign bank_bus.rank_idle          = '0;
  assign bank_bus.set_pre_ready      = '0;
  assign bank_bus.set_idle           = '0;

  // ---------------------------------------------------------------------------
  // Column slot register
  // ---------------------------------------------------------------------------
  // Loaded from the chosen queue's candidate, issued in the next cycle. The
  // pick masks the entry in the register (section 6.9), which the harness
  // adds to the free entry masks.
  logic                       col_q_valid;
  logic                       col_q_write;
  logic                       col_q_auto;
  logic [    INDEX_WIDTH-1:0] col_q_index;
  logic [     RANK_WIDTH-1:0] col_q_rank;
  logic [    GROUP_WIDTH-1:0] col_q_group;
  logic [BANK_ADDR_WIDTH-1:0] col_q_bank;
  logic [      COL_WIDTH-1:0] col_q_col;
  logic [      TAG_WIDTH-1:0] col_q_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      col_q_valid <= 1'b0;
    end else begin
      col_q_valid <= col_take && (col_take_write ? wq_cand.col_valid : rq_cand.col_valid);
    end
    col_q_write <= col_take_write;
    col_q_auto  <= col_take_auto;
    col_q_index <= col_take_write ? wq_cand.col_index : rq_cand.col_index;
    col_q_rank  <= col_take_write ? wq_cand.col_rank : rq_cand.col_rank;
    col_q_group <= col_take_write ? wq_cand.col_group : rq_cand.col_group;
    col_q_bank  <= col_take_write ? wq_cand.col_bank : rq_cand.col_bank;
    col_q_col   <= col_take_write ? wq_cand.col_col : rq_cand.col_col;
    col_q_tag   <= col_take_write ? wq_cand.col_tag : rq_cand.col_tag;
  end

  entries_t [1:0] slot_mask;

  for (genvar i = 0; i < DEPTH; i++) begin : g_slot_mask
    assign slot_mask[0][i] = col_q_valid && !col_q_write && (col_q_index == INDEX_WIDTH'(i));
    assign slot_mask[1][i] = col_q_valid && col_q_write && (col_q_index == INDEX_WIDTH'(i));
  end

  assign issue_bus.row_valid    = rst_n && row_valid;
  assign issue_bus.row_cmd      = row_cmd;
  assign issue_bus.row_rank     = row_rank;
  assign issue_bus.row_group    = row_group;
  assign issue_bus.row_bank     = row_bank;
  assign issue_bus.row_row      = row_row;
  assign issue_bus.row_banks    = '0;
  assign issue_bus.row_queued   = 1'b0;
  assign issue_bus.row_write    = 1'b0;
  assign issue_bus.row_index    = '0;
  assign issue_bus.row_vrr      = 1'b0;
  assign issue_bus.maint_hs     = 1'b0;
  assign issue_bus.col_valid    = rst_n && col_q_valid;
  assign issue_bus.col_cmd      = col_cmd_e'({col_q_write, col_q_auto});
  assign issue_bus.col_rank     = col_q_rank;
  assign issue_bus.col_group    = col_q_group;
  assign issue_bus.col_bank     = col_q_bank;
  assign issue_bus.col_col      = col_q_col;
  assign issue_bus.col_tag      = col_q_tag;
  assign issue_bus.col_write    = col_q_write;
  assign issue_bus.col_index    = RQ_INDEX_WIDTH'(col_q_index);
  assign issue_bus.col_auto_pre = col_q_auto;

  // ---------------------------------------------------------------------------
  // Units under proof
  // ---------------------------------------------------------------------------
  // The hazard unit sees full-size queues of which only the first DEPTH
  // entries can be valid.
  crn_sched_hazard u_hazard (
      .rd_hs (rd_hs),
      .rd_req(rd_req),
      .wr_hs (wr_hs),
      .wr_req(wr_req),
      .cfg   (cfg_bus),
      .bank  (bank_bus),
      .issue (issue_bus),
      .rq    (rq_hazard),
      .wq    (wq_hazard),
      .stat  (stat_bus)
  );

  assign rq_alloc.valid     = rq_hazard.valid;
  assign rq_alloc.req       = rq_hazard.req;
  assign rq_alloc.dep_rd    = rq_hazard.dep_rd;
  assign rq_alloc.dep_wr    = rq_hazard.dep_wr;
  assign rq_alloc.row_state = rq_hazard.row_state;
  assign wq_alloc.valid     = wq_hazard.valid;
  assign wq_alloc.req       = wq_hazard.req;
  assign wq_alloc.dep_rd    = wq_hazard.dep_rd;
  assign wq_alloc.dep_wr    = wq_hazard.dep_wr;
  assign wq_alloc.row_state = wq_hazard.row_state;

  assign rq_hazard.free_index  = RQ_INDEX_WIDTH'(rq_alloc.free_index);
  assign rq_hazard.entry_valid = RQ_DEPTH'(rq_alloc.entry_valid);
  assign wq_hazard.free_index  = WQ_INDEX_WIDTH'(wq_alloc.free_index);
  assign wq_hazard.entry_valid = WQ_DEPTH'(wq_alloc.entry_valid);

  for (genvar j = 0; j < RQ_DEPTH; j++) begin : g_address
    if (j < DEPTH) begin : g_live
      assign rq_hazard.entry_address[j] = rq_alloc.entry_address[j];
      assign wq_hazard.entry_address[j] = wq_alloc.entry_address[j];
    end else begin : g_none
      assign rq_hazard.entry_address[j] = '0;
      assign wq_hazard.entry_address[j] = '0;
    end
  end

  crn_sched_queue #(
      .DEPTH(DEPTH),
      .WRITE(1'b0)
  ) u_rq (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus),
      .bank (bank_bus),
      .issue(issue_bus),
      .alloc(rq_alloc),
      .cand (rq_cand)
  );

  crn_sched_queue #(
      .DEPTH(DEPTH),
      .WRITE(1'b1)
  ) u_wq (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus),
      .bank (bank_bus),
      .issue(issue_bus),
      .alloc(wq_alloc),
      .cand (wq_cand)
  );

  assign rq_cand.other_hit_banks = other_hit_banks[0];
  assign rq_cand.inelig_banks    = inelig_banks[0];
  assign rq_cand.cap_banks       = cap_banks[0];
  assign rq_cand.pre_hold_banks  = pre_hold_banks[0];
  assign rq_cand.block_col_banks = block_col_banks[0];
  assign rq_cand.block_row_banks = block_row_banks[0];
  assign rq_cand.block_act_banks = block_act_banks[0];
  assign rq_cand.block_entries   = block_entries[0] | slot_mask[0];
  assign wq_cand.other_hit_banks = other_hit_banks[1];
  assign wq_cand.inelig_banks    = inelig_banks[1];
  assign wq_cand.cap_banks       = cap_banks[1];
  assign wq_cand.pre_hold_banks  = pre_hold_banks[1];
  assign wq_cand.block_col_banks = block_col_banks[1];
  assign wq_cand.block_row_banks = block_row_banks[1];
  assign wq_cand.block_act_banks = block_act_banks[1];
  assign wq_cand.block_entries   = block_entries[1] | slot_mask[1];

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Ready is low in reset and in the first cycle after it, and high only
  // while the queue holds fewer than DEPTH valid entries (section 3.1).
  logic init_q = 1'b1;
  logic reset_q;

  always_ff @(posedge clk) begin
    init_q  <= 1'b0;
    reset_q <= !rst_n;
  end

  always_comb begin
    if (init_q) begin
      m_reset_first : assume (!rst_n);
    end
    m_rd_ready : assume (!rd_hs || (rst_n && !reset_q && (rq_cand.count != COUNT_WIDTH'(DEPTH))));
    m_wr_ready : assume (!wr_hs || (rst_n && !reset_q && (wq_cand.count != COUNT_WIDTH'(DEPTH))));
  end

  // ---------------------------------------------------------------------------
  // Views of both queues, [0] read, [1] write
  // ---------------------------------------------------------------------------
  entries_t   [1:0]                              q_valid;
  entries_t   [1:0][DEPTH-1:0]                   q_elder;
  req_t       [1:0][DEPTH-1:0]                   q_entry;
  row_state_e [1:0][DEPTH-1:0]                   q_state;
  logic       [1:0][DEPTH-1:0][RQ_DEPTH-1:0]     q_dep_rd;
  logic       [1:0][DEPTH-1:0][WQ_DEPTH-1:0]     q_dep_wr;
  entries_t   [1:0]                              q_col_select;
  entries_t   [1:0]                              q_row_select;
  logic       [1:0][INDEX_WIDTH-1:0]             q_free_index;
  logic       [1:0][COUNT_WIDTH-1:0]             q_count;
  logic       [1:0]                              q_alloc;
  req_t       [1:0]                              q_new;

  assign q_valid[0]      = u_rq.valid_q;
  assign q_valid[1]      = u_wq.valid_q;
  assign q_elder[0]      = u_rq.elder;
  assign q_elder[1]      = u_wq.elder;
  assign q_entry[0]      = u_rq.entry_q;
  assign q_entry[1]      = u_wq.entry_q;
  assign q_state[0]      = u_rq.state_q;
  assign q_state[1]      = u_wq.state_q;
  assign q_dep_rd[0]     = u_rq.dep_read_q;
  assign q_dep_rd[1]     = u_wq.dep_read_q;
  assign q_dep_wr[0]     = u_rq.dep_write_q;
  assign q_dep_wr[1]     = u_wq.dep_write_q;
  assign q_col_select[0] = u_rq.col_select;
  assign q_col_select[1] = u_wq.col_select;
  assign q_row_select[0] = u_rq.row_select;
  assign q_row_select[1] = u_wq.row_select;
  assign q_free_index[0] = rq_alloc.free_index;
  assign q_free_index[1] = wq_alloc.free_index;
  assign q_count[0]      = rq_cand.count;
  assign q_count[1]      = wq_cand.count;

  // A request to an enabled rank is queued (section 3.2)
  assign q_alloc[0]      = rd_hs && rank_en[rd_req.rank];
  assign q_alloc[1]      = wr_hs && rank_en[wr_req.rank];
  assign q_new[0]        = rd_req;
  assign q_new[1]        = wr_req;

  // Column command of each queue on the slot in this cycle
  logic [1:0] q_issue;

  assign q_issue[0] = issue_bus.col_valid && !col_q_write;
  assign q_issue[1] = issue_bus.col_valid && col_q_write;

  function automatic address_t address(input req_t req);
    return req[$bits(req_t)-1:TAG_WIDTH];
  endfunction

  function automatic logic [FLAT_BANK_WIDTH-1:0] flat_of(input req_t req);
    return {req.rank, req.group, req.bank};
  endfunction

  // ---------------------------------------------------------------------------
  // Acceptance model
  // ---------------------------------------------------------------------------
  // Each entry holds the request accepted into the place the queue offered,
  // from the cycle after acceptance until the cycle of its column command.
  // Age is the order of acceptance, with the write older for a read and a
  // write accepted together (section 6.4).
  entries_t [1:0]                  model_valid;
  req_t     [1:0][DEPTH-1:0]       model_req;
  entries_t [1:0][DEPTH-1:0]       model_older;
  entries_t [DEPTH-1:0]            model_write_first;
  entries_t [1:0]                  model_alloc;
  entries_t [1:0]                  model_leave;

  for (genvar q = 0; q < 2; q++) begin : g_model_events
    for (genvar i = 0; i < DEPTH; i++) begin : g_entry
      assign model_alloc[q][i] = q_alloc[q] && (q_free_index[q] == INDEX_WIDTH'(i));
      assign model_leave[q][i] = q_issue[q] && (col_q_index == INDEX_WIDTH'(i));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_valid <= '0;
    end else begin
      for (int q = 0; q < 2; q++) begin
        for (int i = 0; i < DEPTH; i++) begin
          if (model_alloc[q][i]) begin
            model_valid[q][i] <= 1'b1;
            model_req[q][i]   <= q_new[q];
            for (int j = 0; j < DEPTH; j++) begin
              model_older[q][i][j] <= (j != i);
              model_older[q][j][i] <= 1'b0;
            end
          end else if (model_leave[q][i]) begin
            model_valid[q][i] <= 1'b0;
          end
        end
      end
      // model_write_first[r][w]: write w was accepted before read r
      for (int r = 0; r < DEPTH; r++) begin
        for (int w = 0; w < DEPTH; w++) begin
          if (model_alloc[0][r]) begin
            model_write_first[r][w] <= 1'b1;
          end else if (model_alloc[1][w]) begin
            model_write_first[r][w] <= 1'b0;
          end
        end
      end
    end
  end

  // Entries of either queue accepted before entry i of queue q
  entries_t [1:0][DEPTH-1:0] older_reads;
  entries_t [1:0][DEPTH-1:0] older_writes;

  for (genvar i = 0; i < DEPTH; i++) begin : g_older
    for (genvar j = 0; j < DEPTH; j++) begin : g_pair
      assign older_reads[0][i][j]  = model_valid[0][j] && model_older[0][i][j];
      assign older_writes[0][i][j] = model_valid[1][j] && model_write_first[i][j];
      assign older_reads[1][i][j]  = model_valid[0][j] && !model_write_first[j][i];
      assign older_writes[1][i][j] = model_valid[1][j] && model_older[1][i][j];
    end
  end

  // Lowest free place, written as a priority loop
  logic [1:0][INDEX_WIDTH-1:0] model_free;
  logic [1:0][COUNT_WIDTH-1:0] model_count;

  always_comb begin
    for (int q = 0; q < 2; q++) begin
      model_free[q]  = '0;
      model_count[q] = '0;
      for (int i = DEPTH - 1; i >= 0; i--) begin
        if (!model_valid[q][i]) model_free[q] = INDEX_WIDTH'(i);
      end
      for (int i = 0; i < DEPTH; i++) begin
        model_count[q] = model_count[q] + COUNT_WIDTH'(model_valid[q][i]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Readiness restated from sections 6.1 to 6.4
  // ---------------------------------------------------------------------------
  entries_t [1:0] eligible;
  entries_t [1:0] hit;
  entries_t [1:0] col_ok;
  entries_t [1:0] row_ok;
  entries_t [1:0] col_first;
  entries_t [1:0] row_first;
  entries_t [1:0] hit_first;
  logic     [1:0] col_any;
  logic     [1:0] row_any;
  logic     [1:0] hold;
  logic     [1:0][RANK_WIDTH-1:0] hold_rank;
  logic     [1:0][RANK_WIDTH-1:0] first_rank;

  for (genvar q = 0; q < 2; q++) begin : g_ready
    for (genvar i = 0; i < DEPTH; i++) begin : g_entry
      logic [FLAT_BANK_WIDTH-1:0] flat;
      logic                       col_bank_ok;
      logic                       no_switch;

      assign flat = flat_of(q_entry[q][i]);
      assign col_bank_ok = q ? wr_ready[flat] : rd_ready[flat];
      assign no_switch = q ? wr_ready_no_switch[flat] : rd_ready_no_switch[flat];
      assign hit[q][i] = model_valid[q][i] && (q_state[q][i] == ROW_STATE_HIT);
      assign eligible[q][i] = model_valid[q][i] && (q_dep_rd[q][i] == '0)
          && (q_dep_wr[q][i] == '0) && !inelig_banks[q][flat]
          && !(hit[q][i] && cap_banks[q][flat]);
      assign col_ok[q][i] = eligible[q][i] && hit[q][i] && col_bank_ok
          && !block_col_banks[q][flat] && !block_entries[q][i] && !slot_mask[q][i];
      assign row_ok[q][i] = eligible[q][i] && !block_entries[q][i] && !slot_mask[q][i]
          && (((q_state[q][i] == ROW_STATE_MISS) && pre_ready[flat] && !pre_hold_banks[q][flat]
               && !block_row_banks[q][flat])
              || ((q_state[q][i] == ROW_STATE_CLOSED) && act_ready[flat]
                  && !block_act_banks[q][flat]));
    end

    // Oldest of a set by the acceptance model
    always_comb begin
      col_first[q]  = '0;
      row_first[q]  = '0;
      hit_first[q]  = '0;
      hold[q]       = 1'b0;
      hold_rank[q]  = '0;
      first_rank[q] = '0;
      for (int i = 0; i < DEPTH; i++) begin
        col_first[q][i] = col_ok[q][i] && ((col_ok[q] & model_older[q][i]) == '0);
        row_first[q][i] = row_ok[q][i] && ((row_ok[q] & model_older[q][i]) == '0);
        hit_first[q][i] = eligible[q][i] && hit[q][i]
            && ((eligible[q] & hit[q] & model_older[q][i]) == '0);
      end
      for (int i = 0; i < DEPTH; i++) begin
        if (hit_first[q][i]) begin
          hold[q] = (q ? wr_ready_no_switch[flat_of(q_entry[q][i])]
                       : rd_ready_no_switch[flat_of(q_entry[q][i])])
              && !(q ? wr_ready[flat_of(q_entry[q][i])] : rd_ready[flat_of(q_entry[q][i])]);
          hold_rank[q] = q_entry[q][i].rank;
        end
        if (col_first[q][i]) first_rank[q] = q_entry[q][i].rank;
      end
    end

    assign col_any[q] = col_ok[q] != '0;
    assign row_any[q] = row_ok[q] != '0;
  end

  // Candidate views
  logic [1:0]                  cand_col_valid;
  logic [1:0][INDEX_WIDTH-1:0] cand_col_index;
  logic [1:0]                  cand_row_valid;
  logic [1:0]                  cand_row_act;
  logic [1:0][INDEX_WIDTH-1:0] cand_row_index;
  req_t [1:0]                  cand_col_req;
  logic [1:0][ADDRESS_WIDTH-1:0] cand_row_address;

  assign cand_col_valid[0] = rq_cand.col_valid;
  assign cand_col_valid[1] = wq_cand.col_valid;
  assign cand_col_index[0] = rq_cand.col_index;
  assign cand_col_index[1] = wq_cand.col_index;
  assign cand_row_valid[0] = rq_cand.row_valid;
  assign cand_row_valid[1] = wq_cand.row_valid;
  assign cand_row_act[0]   = rq_cand.row_act;
  assign cand_row_act[1]   = wq_cand.row_act;
  assign cand_row_index[0] = rq_cand.row_index;
  assign cand_row_index[1] = wq_cand.row_index;
  assign cand_col_req[0]   = '{rq_cand.col_rank, rq_cand.col_group, rq_cand.col_bank, '0,
                               rq_cand.col_col, rq_cand.col_tag};
  assign cand_col_req[1]   = '{wq_cand.col_rank, wq_cand.col_group, wq_cand.col_bank, '0,
                               wq_cand.col_col, wq_cand.col_tag};
  assign cand_row_address[0] = {rq_cand.row_rank, rq_cand.row_group, rq_cand.row_bank,
                                rq_cand.row_row};
  assign cand_row_address[1] = {wq_cand.row_rank, wq_cand.row_group, wq_cand.row_bank,
                                wq_cand.row_row};

  // Place freed by the last read issue, for the reuse cover
  logic                   leave_q;
  logic [INDEX_WIDTH-1:0] leave_index_q;

  always_ff @(posedge clk) begin
    leave_q       <= q_issue[0];
    leave_index_q <= col_q_index;
  end

  // Place taken by the last allocation, for the youngest check
  logic [1:0]                  alloc_q;
  logic [1:0][INDEX_WIDTH-1:0] alloc_index_q;

  always_ff @(posedge clk) begin
    for (int q = 0; q < 2; q++) begin
      alloc_q[q]       <= rst_n && q_alloc[q];
      alloc_index_q[q] <= q_free_index[q];
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic check;

  assign check = !init_q && rst_n;

  for (genvar q = 0; q < 2; q++) begin : g_queue
    always_comb begin
      if (check) begin
        // An entry is allocated only into a free place
        a_alloc_free : assert (!q_alloc[q] || !q_valid[q][q_free_index[q]]);

        // A column command is issued only for a valid entry, which then
        // leaves, so no request is issued twice
        a_issue_valid : assert (!q_issue[q] || model_valid[q][col_q_index]);

        // The command carries the request accepted into that place
        a_issue_request :
        assert (!q_issue[q] || ((col_q_rank == model_req[q][col_q_index].rank)
                                && (col_q_group == model_req[q][col_q_index].group)
                                && (col_q_bank == model_req[q][col_q_index].bank)
                                && (col_q_col == model_req[q][col_q_index].col)
                                && (col_q_tag == model_req[q][col_q_index].tag)));

        // Valid entries are exactly the accepted and not yet issued requests
        a_valid_exact : assert (q_valid[q] == model_valid[q]);
        a_count_exact : assert (q_count[q] == model_count[q]);

        // The issued entry waits on nothing
        a_issue_free :
        assert (!q_issue[q] || ((q_dep_rd[q][col_q_index] == '0)
                                && (q_dep_wr[q][col_q_index] == '0)));

        // The choices are one-hot
        a_col_onehot : assert ((q_col_select[q] & (q_col_select[q] - 1'b1)) == '0);
        a_row_onehot : assert ((q_row_select[q] & (q_row_select[q] - 1'b1)) == '0);

        // The column candidate is the oldest ready eligible hit, held back
        // only for the rank switch of the oldest eligible hit (section 6.4)
        a_col_oldest : assert (!cand_col_valid[q] || col_first[q][cand_col_index[q]]);
        a_col_offered :
        assert (cand_col_valid[q] == (col_any[q] && !(hold[q] && (first_rank[q] != hold_rank[q]))));
        a_col_fields :
        assert (!cand_col_valid[q]
                || ((cand_col_req[q].rank == model_req[q][cand_col_index[q]].rank)
                    && (cand_col_req[q].group == model_req[q][cand_col_index[q]].group)
                    && (cand_col_req[q].bank == model_req[q][cand_col_index[q]].bank)
                    && (cand_col_req[q].col == model_req[q][cand_col_index[q]].col)
                    && (cand_col_req[q].tag == model_req[q][cand_col_index[q]].tag)));

        // The row candidate is the oldest entry whose ACT or PRE is ready
        a_row_oldest : assert (!cand_row_valid[q] || row_first[q][cand_row_index[q]]);
        a_row_offered : assert (cand_row_valid[q] == row_any[q]);
        a_row_fields :
        assert (!cand_row_valid[q]
                || ((cand_row_address[q] == address(model_req[q][cand_row_index[q]]) >> COL_WIDTH)
                    && (cand_row_act[q]
                        == (q_state[q][cand_row_index[q]] == ROW_STATE_CLOSED))));

        // Helpers
        l_free : assert ((model_count[q] == COUNT_WIDTH'(DEPTH)) || (q_free_index[q] == model_free[q]));
        l_slot_valid : assert (!col_q_valid || (col_q_write != q) || model_valid[q][col_q_index]);
        l_slot_request :
        assert (!col_q_valid || (col_q_write != q)
                || ((col_q_rank == model_req[q][col_q_index].rank)
                    && (col_q_group == model_req[q][col_q_index].group)
                    && (col_q_bank == model_req[q][col_q_index].bank)
                    && (col_q_col == model_req[q][col_q_index].col)
                    && (col_q_tag == model_req[q][col_q_index].tag)));
        l_slot_free :
        assert (!col_q_valid || (col_q_write != q)
                || ((q_dep_rd[q][col_q_index] == '0) && (q_dep_wr[q][col_q_index] == '0)));
      end
    end

    for (genvar i = 0; i < DEPTH; i++) begin : g_entry
      always_comb begin
        if (check && model_valid[q][i]) begin
          l_entry : assert (q_entry[q][i] == model_req[q][i]);
          l_not_self : assert (!model_older[q][i][i]);

          // Dependencies name exactly the older valid entries to the same
          // address of the kinds of section 3.3, and nothing beyond the queue
          a_dep_reads :
          assert (q_dep_rd[q][i] == (q ? RQ_DEPTH'(older_reads[q][i] & same_reads(i, q)) : '0));
          a_dep_writes :
          assert (q_dep_wr[q][i] == WQ_DEPTH'(older_writes[q][i] & same_writes(i, q)));

          // The oldest valid entry of the block waits on nothing
          a_oldest_free :
          assert ((older_reads[q][i] != '0) || (older_writes[q][i] != '0)
                  || ((q_dep_rd[q][i] == '0) && (q_dep_wr[q][i] == '0)));
        end

        // A new entry is younger than every other valid entry
        if (check && alloc_q[q] && (alloc_index_q[q] == INDEX_WIDTH'(i))) begin
          a_new_youngest :
          assert ((q_elder[q][i] & q_valid[q] & ~entries_t'(1 << i)) == (q_valid[q] & ~entries_t'(1 << i)));
        end
      end

      for (genvar j = 0; j < DEPTH; j++) begin : g_pair
        always_comb begin
          if (check && model_valid[q][i] && model_valid[q][j] && (i != j)) begin
            // Age is the order of acceptance, a strict total order
            a_age_exact : assert (q_elder[q][i][j] == model_older[q][i][j]);
            a_age_antisymmetric : assert (q_elder[q][i][j] != q_elder[q][j][i]);
          end
        end

        for (genvar k = 0; k < DEPTH; k++) begin : g_triple
          always_comb begin
            if (check && model_valid[q][i] && model_valid[q][j] && model_valid[q][k]
                && q_elder[q][i][j] && q_elder[q][j][k]) begin
              a_age_transitive : assert (q_elder[q][i][k]);
            end
          end
        end
      end
    end
  end

  // Entries of the other kinds to the address of entry i of queue q
  function automatic entries_t same_reads(input int i, input int q);
    entries_t same;
    for (int j = 0; j < DEPTH; j++) begin
      same[j] = address(model_req[0][j]) == address(model_req[q][i]);
    end
    return same;
  endfunction

  function automatic entries_t same_writes(input int i, input int q);
    entries_t same;
    for (int j = 0; j < DEPTH; j++) begin
      same[j] = address(model_req[1][j]) == address(model_req[q][i]);
    end
    return same;
  endfunction

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (check) begin
      c_full_reads : cover (model_count[0] == COUNT_WIDTH'(DEPTH));
      c_full_writes : cover (model_count[1] == COUNT_WIDTH'(DEPTH));
      c_dep_chain : cover ((u_rq.dep_write_q[0] != '0) && (u_wq.dep_read_q[1] != '0)
                           && (u_wq.dep_write_q[2] != '0));
      c_reuse : cover (leave_q && q_alloc[0] && (q_free_index[0] == leave_index_q));
      c_hold : cover (hold[0] && rq_cand.col_valid && (first_rank[0] == hold_rank[0]));
      c_issue_both : cover (q_issue[1] && rq_cand.col_valid && wq_cand.row_valid);
    end
  end

endmodule
