// =============================================================================
// crn_sched_maint.sv : maintenance holds, preparation and handshake candidate
// =============================================================================

module crn_sched_maint
  import crn_sched_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      maint_valid,
    input logic                                      maint_urgent,
    input logic                    [            2:0] maint_cmd,
    input logic                    [ RANK_WIDTH-1:0] maint_rank,
    input logic                    [      BANKS-1:0] maint_banks,
    input logic                    [  ROW_WIDTH-1:0] maint_row,
    input logic                    [  NUM_RANKS-1:0] rank_stop_q,
    input logic                    [TOTAL_BANKS-1:0] read_queued_next,
    input logic                    [TOTAL_BANKS-1:0] write_queued_next,
          crn_sched_cfg_if.unit                      cfg,
          crn_sched_bank_if.unit                     bank,
          crn_sched_issue_if.unit                    issue,
          crn_sched_maint_if.maint                   maint,
          crn_sched_stat_if.maint                    stat
);

  localparam int PAYLOAD_WIDTH = 3 + RANK_WIDTH + BANKS + ROW_WIDTH;
  localparam logic [BANKS-1:0] FIRST_BANK = 1;

  // ---------------------------------------------------------------------------
  // Live request decode
  // ---------------------------------------------------------------------------
  maint_cmd_e                     live_cmd;
  logic                           live_known;
  logic       [   BANK_WIDTH-1:0] live_lowest;
  logic       [        BANKS-1:0] live_target;
  logic       [PAYLOAD_WIDTH-1:0] live_payload;

  assign live_cmd     = maint_cmd_e'(maint_cmd);
  assign live_known   = maint_cmd <= 3'(MAINT_VRR);
  assign live_payload = {maint_cmd, maint_rank, maint_banks, maint_row};

  // Lowest bank of the mask gives the VRR bank and, modulo the set count,
  // the same-bank set.
  always_comb begin
    live_lowest = '0;
    for (int i = BANKS - 1; i >= 0; i--) begin
      if (maint_banks[i]) begin
        live_lowest = BANK_WIDTH'(i);
      end
    end
  end

  always_comb begin
    if (maint_all_bank(live_cmd)) begin
      live_target = '1;
    end else if (maint_same_bank(live_cmd)) begin
      live_target = set_banks(live_lowest[SET_WIDTH-1:0]);
    end else if (live_cmd == MAINT_VRR) begin
      live_target = FIRST_BANK << live_lowest;
    end else begin
      live_target = '0;
    end
  end

  // Queued entries on the target banks, one flag per mode
  logic [TOTAL_BANKS-1:0] live_flat_target;
  logic                   live_read_clear;
  logic                   live_write_clear;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_live_target
    assign live_flat_target[r*BANKS+:BANKS] = (maint_rank == RANK_WIDTH'(r)) ? live_target : '0;
  end

  assign live_read_clear  = (read_queued_next & live_flat_target) == '0;
  assign live_write_clear = (write_queued_next & live_flat_target) == '0;

  // ---------------------------------------------------------------------------
  // Request copy and per-request state
  // ---------------------------------------------------------------------------
  // State follows the live request into the copy. A changed payload, a
  // withdrawn request or a handshake starts the next request from scratch.
  logic                                req_valid_q;
  maint_cmd_e                          req_cmd_q;
  logic       [        RANK_WIDTH-1:0] req_rank_q;
  logic       [             BANKS-1:0] req_banks_q;
  logic       [         ROW_WIDTH-1:0] req_row_q;
  logic       [             BANKS-1:0] req_target_q;
  logic       [       TOTAL_BANKS-1:0] req_flat_target_q;
  logic       [        BANK_WIDTH-1:0] req_lowest_q;
  logic                                serve_q;
  logic                                read_clear_q;
  logic                                write_clear_q;
  logic       [       DEFER_WIDTH-1:0] wait_q;
  logic       [URGENT_TIMER_WIDTH-1:0] urgent_count_q;

  logic                                live_on;
  logic                                same;
  logic                                serving;
  logic       [       DEFER_WIDTH-1:0] wait_prior;
  logic       [       DEFER_WIDTH-1:0] wait_next;
  logic                                serve_next;
  logic       [URGENT_TIMER_WIDTH-1:0] urgent_prior;
  logic       [URGENT_TIMER_WIDTH-1:0] urgent_next;
  logic                                urgent_wait;

  assign live_on = maint_valid && live_known && !issue.maint_hs;
  assign same = live_on && req_valid_q
      && (live_payload == {3'(req_cmd_q), req_rank_q, req_banks_q, req_row_q});

  // Defer
  assign wait_prior = same ? wait_q : '0;
  assign wait_next = (wait_prior == '1) ? wait_prior : wait_prior + 1'b1;
  assign serve_next = live_on
      && (maint_urgent || (same && serving) || (wait_prior >= cfg.policy.maint_defer));

  // Urgent cycles without handshake
  assign urgent_prior = same ? urgent_count_q : '0;
  assign urgent_wait = live_on && maint_urgent;

  always_comb begin
    urgent_next = urgent_prior;
    if (urgent_wait && (urgent_prior != URGENT_TIMER_WIDTH'(T_URGENT_MAX))) begin
      urgent_next = urgent_prior + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q       <= 1'b0;
      req_cmd_q         <= MAINT_REFAB;
      req_rank_q        <= '0;
      req_banks_q       <= '0;
      req_row_q         <= '0;
      req_target_q      <= '0;
      req_flat_target_q <= '0;
      req_lowest_q      <= '0;
      serve_q           <= 1'b0;
      read_clear_q      <= 1'b0;
      write_clear_q     <= 1'b0;
      wait_q            <= '0;
      urgent_count_q    <= '0;
    end else begin
      req_valid_q       <= live_on;
      req_cmd_q         <= live_cmd;
      req_rank_q        <= maint_rank;
      req_banks_q       <= maint_banks;
      req_row_q         <= maint_row;
      req_target_q      <= live_target;
      req_flat_target_q <= live_flat_target;
      req_lowest_q      <= live_lowest;
      serve_q           <= serve_next;
      read_clear_q      <= live_read_clear;
      write_clear_q     <= live_write_clear;
      wait_q            <= live_on ? wait_next : '0;
      urgent_count_q    <= live_on ? urgent_next : '0;
    end
  end

  // A non-urgent request is served in any pick that finds no queued entry of
  // the current mode on its banks. Both queues' summaries are compared a
  // cycle ahead, from their next values, and the mode of this pick chooses
  // one flag, so the hold leaves the copy registers a few gates deep. The
  // defer compare is repeated here with the policy value of this cycle, so
  // that a lowered MAINT_DEFER acts in the cycle after its write.
  assign serving = req_valid_q
      && (serve_q || (wait_q > cfg.policy.maint_defer)
          || (stat.write_mode ? write_clear_q : read_clear_q));

  // ---------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------
  // Both are raised in the live cycle they describe: the last urgent cycle
  // without a handshake, and the first cycle of a request.
  assign stat.urgent_late = urgent_wait && (urgent_prior == URGENT_TIMER_WIDTH'(T_URGENT_MAX - 1));
  assign stat.maint_rank_off = live_on && !same && !cfg.rank_en[maint_rank];
  assign stat.maint_rank = maint_rank;

  // ---------------------------------------------------------------------------
  // Last issued row command
  // ---------------------------------------------------------------------------
  // Banks of a handshake and banks closed under a VRR stay held through the
  // pick of the cycle after the issue.
  logic                           last_valid_q;
  logic                           last_hs_q;
  row_cmd_e                       last_cmd_q;
  logic     [     RANK_WIDTH-1:0] last_rank_q;
  logic     [    GROUP_WIDTH-1:0] last_group_q;
  logic     [BANK_ADDR_WIDTH-1:0] last_bank_q;
  logic     [          BANKS-1:0] last_banks;
  logic                           last_pre;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_hs_q    <= 1'b0;
      last_cmd_q   <= ROW_ACT;
      last_rank_q  <= '0;
      last_group_q <= '0;
      last_bank_q  <= '0;
    end else begin
      last_valid_q <= issue.row_valid;
      last_hs_q    <= issue.maint_hs;
      last_cmd_q   <= issue.row_cmd;
      last_rank_q  <= issue.row_rank;
      last_group_q <= issue.row_group;
      last_bank_q  <= issue.row_bank;
    end
  end

  always_comb begin
    case (last_cmd_q)
      ROW_ACT, ROW_PRE:                last_banks = FIRST_BANK << {last_group_q, last_bank_q};
      ROW_PRESB, ROW_REFSB, ROW_RFMSB: last_banks = set_banks(last_bank_q);
      default:                         last_banks = '1;
    endcase
  end

  assign last_pre = last_valid_q
      && ((last_cmd_q == ROW_PRE) || (last_cmd_q == ROW_PRESB) || (last_cmd_q == ROW_PREAB));

  // ---------------------------------------------------------------------------
  // VRR open banks
  // ---------------------------------------------------------------------------
  // A bank opened by a VRR stays held until a precharge of any kind closes
  // it. Several can be open at once, because the engine may present the next
  // VRR in the cycle after a handshake.
  logic [    TOTAL_BANKS-1:0] vrr_open_q;
  logic [    TOTAL_BANKS-1:0] vrr_opened;
  logic [    TOTAL_BANKS-1:0] precharged;
  logic [    TOTAL_BANKS-1:0] hs_banks;
  logic [FLAT_BANK_WIDTH-1:0] issue_flat;

  assign issue_flat = flat_bank(issue.row_rank, issue.row_group, issue.row_bank);

  always_comb begin
    vrr_opened = '0;
    if (issue.maint_hs && issue.row_vrr) begin
      vrr_opened[issue_flat] = 1'b1;
    end
  end

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_last
    logic rank_hit;

    assign rank_hit = last_rank_q == RANK_WIDTH'(r);
    assign precharged[r*BANKS+:BANKS] = (last_pre && rank_hit) ? last_banks : '0;
    assign hs_banks[r*BANKS+:BANKS] = (last_hs_q && rank_hit) ? last_banks : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vrr_open_q <= '0;
    end else begin
      vrr_open_q <= (vrr_open_q & ~precharged) | vrr_opened;
    end
  end

  // A VRR is in progress until the cycle after its closing PRE
  assign stat.vrr_open = (vrr_open_q & ~precharged) != '0;

  // ---------------------------------------------------------------------------
  // Holds
  // ---------------------------------------------------------------------------
  logic [TOTAL_BANKS-1:0] served_banks;
  logic [TOTAL_BANKS-1:0] unknown_banks;

  assign served_banks = serving ? req_flat_target_q : '0;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_hold
    assign unknown_banks[r*BANKS+:BANKS] = {BANKS{bank.unknown[r]}};
  end

  assign maint.held = served_banks | hs_banks | vrr_open_q | unknown_banks;

  // ---------------------------------------------------------------------------
  // VRR closing precharge
  // ---------------------------------------------------------------------------
  logic [    TOTAL_BANKS-1:0] close_ready;
  logic                       close_valid;
  logic [FLAT_BANK_WIDTH-1:0] close_index;

  assign close_ready = vrr_open_q & bank.pre_ready;
  assign close_valid = close_ready != '0;

  always_comb begin
    close_index = '0;
    for (int i = TOTAL_BANKS - 1; i >= 0; i--) begin
      if (close_ready[i]) begin
        close_index = FLAT_BANK_WIDTH'(i);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Handshake and preparing precharge
  // ---------------------------------------------------------------------------
  logic                       req_all_bank;
  logic                       req_same_bank;
  logic                       req_vrr;
  logic                       req_known_rank;
  logic                       targets_idle;
  logic                       targets_open;
  logic                       prep_ready;
  logic                       hs_valid;
  logic                       prep_valid;

  // The target banks are kept flat over all ranks, so the bank state is read
  // by AND and OR rather than through a rank mux. A VRR has one target bank.
  assign req_all_bank    = maint_all_bank(req_cmd_q);
  assign req_same_bank   = maint_same_bank(req_cmd_q);
  assign req_vrr         = req_cmd_q == MAINT_VRR;
  assign req_known_rank  = !bank.unknown[req_rank_q];
  assign targets_idle    = (req_flat_target_q & ~bank.idle) == '0;
  assign targets_open    = (req_flat_target_q & bank.open) != '0;

  always_comb begin
    if (req_all_bank) begin
      prep_ready = bank.rank_pre_ready[req_rank_q];
    end else if (req_same_bank) begin
      prep_ready = bank.set_pre_ready[req_rank_q][req_lowest_q[SET_WIDTH-1:0]];
    end else begin
      prep_ready = (req_flat_target_q & bank.pre_ready) != '0;
    end
  end

  assign hs_valid = serving && req_known_rank && targets_idle
      && (!req_vrr || ((req_flat_target_q & bank.act_ready) != '0));
  assign prep_valid = serving && req_known_rank && targets_open && prep_ready;

  // ---------------------------------------------------------------------------
  // Start and rank-stop precharge
  // ---------------------------------------------------------------------------
  // An unknown rank gets its first PREab once the bank table reports the
  // start wait over. A stopped rank gets no start PREab, but its open banks
  // are closed by one.
  logic [ NUM_RANKS-1:0] rank_pre;
  logic                  rank_pre_valid;
  logic [RANK_WIDTH-1:0] rank_pre_index;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank_pre
    logic wanted;
    logic start;
    logic stop;

    assign wanted = cfg.rank_en[r] || (req_valid_q && (req_rank_q == RANK_WIDTH'(r)));
    assign start = bank.unknown[r] && bank.rank_pre_ready[r] && !rank_stop_q[r] && wanted;
    assign stop = rank_stop_q[r] && !bank.unknown[r] && bank.rank_pre_ready[r]
        && (bank.open[r*BANKS+:BANKS] != '0);
    assign rank_pre[r] = start || stop;
  end

  assign rank_pre_valid = rank_pre != '0;

  always_comb begin
    rank_pre_index = '0;
    for (int r = NUM_RANKS - 1; r >= 0; r--) begin
      if (rank_pre[r]) begin
        rank_pre_index = RANK_WIDTH'(r);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Candidate
  // ---------------------------------------------------------------------------
  row_cmd_e hs_cmd;
  row_cmd_e prep_cmd;

  always_comb begin
    case (req_cmd_q)
      MAINT_REFAB: hs_cmd = ROW_REFAB;
      MAINT_REFSB: hs_cmd = ROW_REFSB;
      MAINT_RFMAB: hs_cmd = ROW_RFMAB;
      MAINT_RFMSB: hs_cmd = ROW_RFMSB;
      default:     hs_cmd = ROW_ACT;
    endcase

    if (req_all_bank) begin
      prep_cmd = ROW_PREAB;
    end else if (req_same_bank) begin
      prep_cmd = ROW_PRESB;
    end else begin
      prep_cmd = ROW_PRE;
    end
  end

  always_comb begin
    maint.cand_valid     = 1'b0;
    maint.cand_cmd       = ROW_PREAB;
    maint.cand_rank      = '0;
    maint.cand_group     = '0;
    maint.cand_bank      = '0;
    maint.cand_row       = '0;
    maint.cand_banks     = '0;
    maint.cand_hs        = 1'b0;
    maint.cand_vrr       = 1'b0;
    maint.cand_vrr_close = 1'b0;

    if (close_valid) begin
      maint.cand_valid     = 1'b1;
      maint.cand_cmd       = ROW_PRE;
      maint.cand_rank      = close_index[FLAT_BANK_WIDTH-1-:RANK_WIDTH];
      maint.cand_group     = close_index[BANK_WIDTH-1-:GROUP_WIDTH];
      maint.cand_bank      = close_index[BANK_ADDR_WIDTH-1:0];
      maint.cand_banks     = FIRST_BANK << close_index[BANK_WIDTH-1:0];
      maint.cand_vrr_close = 1'b1;
    end else if (hs_valid || prep_valid) begin
      maint.cand_valid = 1'b1;
      maint.cand_cmd   = hs_valid ? hs_cmd : prep_cmd;
      maint.cand_rank  = req_rank_q;
      maint.cand_banks = req_target_q;
      maint.cand_hs    = hs_valid;
      maint.cand_vrr   = hs_valid && req_vrr;
      if (req_same_bank) begin
        maint.cand_bank = req_lowest_q[SET_WIDTH-1:0];
      end else if (req_vrr) begin
        maint.cand_group = req_lowest_q[BANK_WIDTH-1-:GROUP_WIDTH];
        maint.cand_bank  = req_lowest_q[BANK_ADDR_WIDTH-1:0];
        maint.cand_row   = hs_valid ? req_row_q : '0;
      end
    end else if (rank_pre_valid) begin
      maint.cand_valid = 1'b1;
      maint.cand_rank  = rank_pre_index;
      maint.cand_banks = '1;
    end
  end

endmodule
