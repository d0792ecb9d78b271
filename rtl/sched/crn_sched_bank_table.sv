// =============================================================================
// crn_sched_bank_table.sv : bank state, timing counters and readiness
// =============================================================================

module crn_sched_bank_table
  import crn_sched_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
          crn_sched_cfg_if.unit                         cfg,
          crn_sched_issue_if.unit                       issue,
          crn_sched_bank_if.table_out                   bank,
    input logic                       [TOTAL_BANKS-1:0] queued_hit_banks
);

  localparam int TOTAL_GROUPS = NUM_RANKS * BANK_GROUPS;
  localparam int FAW_SLOTS = 4;
  localparam int FAW_POINTER_WIDTH = $clog2(FAW_SLOTS);
  localparam logic [START_WAIT_WIDTH-1:0] START_LOAD = START_WAIT_WIDTH'(START_WAIT - 1);

  typedef logic [TIMING_WIDTH-1:0] age_t;
  typedef logic [TIMING_WIDTH:0] bank_age_t;
  typedef logic [PAGE_TIMEOUT_WIDTH-1:0] page_age_t;

  // ---------------------------------------------------------------------------
  // Age arithmetic
  // ---------------------------------------------------------------------------
  // Each rule keeps the age of its first command, 1 in the cycle after it and
  // saturating at the top. A rule of N cycles from a command in cycle a lets
  // the second go in a + N, so its readiness flop, taken from the next age,
  // must be set in a + N - 1, when the age is N - 1 (for N = 2 the age is 1
  // in a + 1, the pick of a + 1 sees the bit and the command goes in a + 2).
  // The limit is compared in the cycle before the flop shows, so a timing
  // register governs a command issued two cycles after its value.
  function automatic age_t age_up(input age_t age);
    return (age == '1) ? age : age + 1'b1;
  endfunction

  function automatic age_t limit(input age_t cycles);
    return (cycles == '0) ? '0 : cycles - 1'b1;
  endfunction

  // A bank closed by auto-precharge is held to the sum of two rules, up to
  // 126 cycles, so its ACT, RD and WR ages carry one more bit
  function automatic bank_age_t bank_age_up(input bank_age_t age);
    return (age == '1) ? age : age + 1'b1;
  endfunction

  function automatic bank_age_t bank_limit(input age_t cycles);
    return bank_age_t'(limit(cycles));
  endfunction

  // ---------------------------------------------------------------------------
  // Limits
  // ---------------------------------------------------------------------------
  bank_age_t trcd_limit;
  age_t trp_limit;
  bank_age_t tras_limit;
  bank_age_t trc_limit;
  age_t trrd_s_limit;
  age_t trrd_l_limit;
  age_t tfaw_limit;
  age_t trefsbrd_limit;
  bank_age_t trtp_limit;
  bank_age_t twr_limit;
  age_t tccd_s_limit;
  age_t tccd_l_limit;
  age_t tccd_l_wr_limit;
  age_t twtr_s_limit;
  age_t twtr_l_limit;
  age_t trtw_limit;
  age_t trtrs_limit;

  assign trcd_limit      = bank_limit(cfg.timing.trcd);
  assign trp_limit       = limit(cfg.timing.trp);
  assign tras_limit      = bank_limit(cfg.timing.tras);
  assign trc_limit       = bank_limit(cfg.timing.trc);
  assign trrd_s_limit    = limit(cfg.timing.trrd_s);
  assign trrd_l_limit    = limit(cfg.timing.trrd_l);
  assign tfaw_limit      = limit(cfg.timing.tfaw);
  assign trefsbrd_limit  = limit(cfg.timing.trefsbrd);
  assign trtp_limit      = bank_limit(cfg.timing.trtp);
  assign twr_limit       = bank_limit(cfg.timing.twr);
  assign tccd_s_limit    = limit(cfg.timing.tccd_s);
  assign tccd_l_limit    = limit(cfg.timing.tccd_l);
  assign tccd_l_wr_limit = limit(cfg.timing.tccd_l_wr);
  assign twtr_s_limit    = limit(cfg.timing.twtr_s);
  assign twtr_l_limit    = limit(cfg.timing.twtr_l);
  assign trtw_limit      = limit(cfg.timing.trtw);
  assign trtrs_limit     = limit(cfg.timing.trtrs);

  // tRP after an auto-precharge point, one limit per term of the point
  bank_age_t tras_trp_limit;
  bank_age_t trtp_trp_limit;
  bank_age_t twr_trp_limit;

  assign tras_trp_limit = bank_age_t'(cfg.timing.tras) + bank_limit(cfg.timing.trp);
  assign trtp_trp_limit = bank_age_t'(cfg.timing.trtp) + bank_limit(cfg.timing.trp);
  assign twr_trp_limit  = bank_age_t'(cfg.timing.twr) + bank_limit(cfg.timing.trp);

  // ---------------------------------------------------------------------------
  // Broadcast decode
  // ---------------------------------------------------------------------------
  logic row_act;
  logic row_pre;
  logic row_presb;
  logic row_preab;
  logic row_refsb;
  logic col_read;
  logic col_write;
  logic [FLAT_BANK_WIDTH-1:0] row_flat;
  logic [FLAT_BANK_WIDTH-1:0] col_flat;
  logic [SET_WIDTH-1:0] row_set;

  assign row_act = issue.row_valid && (issue.row_cmd == ROW_ACT);
  assign row_pre = issue.row_valid && (issue.row_cmd == ROW_PRE);
  assign row_presb = issue.row_valid && (issue.row_cmd == ROW_PRESB);
  assign row_preab = issue.row_valid && (issue.row_cmd == ROW_PREAB);
  assign row_refsb = issue.row_valid
      && ((issue.row_cmd == ROW_REFSB) || (issue.row_cmd == ROW_RFMSB));
  assign col_read = issue.col_valid && ((issue.col_cmd == COL_RD) || (issue.col_cmd == COL_RDA));
  assign col_write = issue.col_valid && ((issue.col_cmd == COL_WR) || (issue.col_cmd == COL_WRA));
  assign row_flat = flat_bank(issue.row_rank, issue.row_group, issue.row_bank);
  assign col_flat = flat_bank(issue.col_rank, issue.col_group, issue.col_bank);
  assign row_set = issue.row_bank;

  // ---------------------------------------------------------------------------
  // Targets
  // ---------------------------------------------------------------------------
  logic [TOTAL_BANKS-1:0] act_target;
  logic [TOTAL_BANKS-1:0] precharge_target;
  logic [TOTAL_BANKS-1:0] col_target;
  logic [  NUM_RANKS-1:0] preab_rank;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank_target
    logic row_rank_match;
    logic [BANKS-1:0] precharge_banks;

    assign row_rank_match = issue.row_rank == RANK_WIDTH'(r);
    assign preab_rank[r]  = row_preab && row_rank_match;

    always_comb begin
      precharge_banks = '0;
      if (row_rank_match) begin
        if (row_preab) begin
          precharge_banks = '1;
        end else if (row_presb) begin
          precharge_banks = set_banks(row_set);
        end
      end
    end

    for (genvar i = 0; i < BANKS; i++) begin : g_bank_target
      localparam int B = r * BANKS + i;

      assign act_target[B] = row_act && (row_flat == FLAT_BANK_WIDTH'(B));
      assign precharge_target[B] = precharge_banks[i]
          || (row_pre && (row_flat == FLAT_BANK_WIDTH'(B)));
      assign col_target[B] = (col_read || col_write) && (col_flat == FLAT_BANK_WIDTH'(B));
    end
  end

  // ---------------------------------------------------------------------------
  // Start wait
  // ---------------------------------------------------------------------------
  // An unknown rank may get its PREab from cycle START_WAIT, counting the
  // first cycle after reset as cycle 0.
  logic [START_WAIT_WIDTH-1:0] start_count_q;
  logic [START_WAIT_WIDTH-1:0] start_count_next;
  logic start_done_next;

  assign start_count_next = (start_count_q == '0) ? '0 : start_count_q - 1'b1;
  assign start_done_next  = start_count_next == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_count_q <= START_LOAD;
    end else begin
      start_count_q <= start_count_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Data bus
  // ---------------------------------------------------------------------------
  age_t bus_read_age_q;
  age_t bus_read_age_next;
  logic bus_write_clear_next;

  assign bus_read_age_next = col_read ? age_t'(1) : age_up(bus_read_age_q);
  assign bus_write_clear_next = bus_read_age_next >= trtw_limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_read_age_q <= '1;
    end else begin
      bus_read_age_q <= bus_read_age_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Rank ages
  // ---------------------------------------------------------------------------
  logic [NUM_RANKS-1:0] unknown_q;
  logic [NUM_RANKS-1:0] unknown_next;
  logic [NUM_RANKS-1:0] rank_act_clear_next;
  logic [NUM_RANKS-1:0] rank_read_clear_next;
  logic [NUM_RANKS-1:0] rank_write_clear_next;
  logic [NUM_RANKS-1:0] switch_read_clear_next;
  logic [NUM_RANKS-1:0] switch_write_clear_next;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    age_t act_age_q;
    age_t act_age_next;
    age_t refsb_age_q;
    age_t refsb_age_next;
    age_t read_age_q;
    age_t read_age_next;
    age_t write_age_q;
    age_t write_age_next;
    age_t other_read_age_q;
    age_t other_read_age_next;
    age_t other_write_age_q;
    age_t other_write_age_next;
    age_t faw_age_q[FAW_SLOTS];
    age_t faw_age_next[FAW_SLOTS];
    logic [FAW_POINTER_WIDTH-1:0] faw_pointer_q;
    logic [FAW_POINTER_WIDTH-1:0] faw_pointer_next;
    logic rank_act;
    logic rank_refsb;
    logic col_here;

    assign rank_act = row_act && (issue.row_rank == RANK_WIDTH'(r));
    assign rank_refsb = row_refsb && (issue.row_rank == RANK_WIDTH'(r));
    assign col_here = issue.col_rank == RANK_WIDTH'(r);

    // Unknown state
    assign unknown_next[r] = unknown_q[r] && !preab_rank[r];

    // ACT spacing
    assign act_age_next = rank_act ? age_t'(1) : age_up(act_age_q);
    assign refsb_age_next = rank_refsb ? age_t'(1) : age_up(refsb_age_q);

    // Four-activate window: the pointer names the oldest of the last four
    for (genvar s = 0; s < FAW_SLOTS; s++) begin : g_faw
      assign faw_age_next[s] = (rank_act && (faw_pointer_q == FAW_POINTER_WIDTH'(s))) ?
          age_t'(1) : age_up(
          faw_age_q[s]
      );
    end

    assign faw_pointer_next = rank_act ? faw_pointer_q + 1'b1 : faw_pointer_q;

    // Column commands in this rank and in the others
    assign read_age_next = (col_read && col_here) ? age_t'(1) : age_up(read_age_q);
    assign write_age_next = (col_write && col_here) ? age_t'(1) : age_up(write_age_q);
    assign other_read_age_next = (col_read && !col_here) ? age_t'(1) : age_up(other_read_age_q);
    assign other_write_age_next = (col_write && !col_here) ? age_t'(1) : age_up(other_write_age_q);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        unknown_q[r]      <= 1'b1;
        act_age_q         <= '1;
        refsb_age_q       <= '1;
        read_age_q        <= '1;
        write_age_q       <= '1;
        other_read_age_q  <= '1;
        other_write_age_q <= '1;
        faw_pointer_q     <= '0;
        for (int s = 0; s < FAW_SLOTS; s++) begin
          faw_age_q[s] <= '1;
        end
      end else begin
        unknown_q[r]      <= unknown_next[r];
        act_age_q         <= act_age_next;
        refsb_age_q       <= refsb_age_next;
        read_age_q        <= read_age_next;
        write_age_q       <= write_age_next;
        other_read_age_q  <= other_read_age_next;
        other_write_age_q <= other_write_age_next;
        faw_pointer_q     <= faw_pointer_next;
        for (int s = 0; s < FAW_SLOTS; s++) begin
          faw_age_q[s] <= faw_age_next[s];
        end
      end
    end

    assign rank_act_clear_next[r] = (act_age_next >= trrd_s_limit)
        && (refsb_age_next >= trefsbrd_limit)
        && (faw_age_next[faw_pointer_next] >= tfaw_limit);
    assign rank_read_clear_next[r] = (read_age_next >= tccd_s_limit)
        && (write_age_next >= twtr_s_limit);
    assign rank_write_clear_next[r] = write_age_next >= tccd_s_limit;

    // Rank switch: RD to RD, WR to WR and WR to RD across ranks
    assign switch_read_clear_next[r] = (other_read_age_next >= trtrs_limit)
        && (other_write_age_next >= trtrs_limit);
    assign switch_write_clear_next[r] = other_write_age_next >= trtrs_limit;
  end

  // ---------------------------------------------------------------------------
  // Bank group ages
  // ---------------------------------------------------------------------------
  logic [TOTAL_GROUPS-1:0] group_act_clear_next;
  logic [TOTAL_GROUPS-1:0] group_read_clear_next;
  logic [TOTAL_GROUPS-1:0] group_write_clear_next;

  for (genvar g = 0; g < TOTAL_GROUPS; g++) begin : g_group
    localparam logic [RANK_WIDTH+GROUP_WIDTH-1:0] GROUP_ID = (RANK_WIDTH + GROUP_WIDTH)'(g);

    age_t act_age_q;
    age_t act_age_next;
    age_t read_age_q;
    age_t read_age_next;
    age_t write_age_q;
    age_t write_age_next;
    logic row_here;
    logic col_here;

    assign row_here = {issue.row_rank, issue.row_group} == GROUP_ID;
    assign col_here = {issue.col_rank, issue.col_group} == GROUP_ID;

    assign act_age_next = (row_act && row_here) ? age_t'(1) : age_up(act_age_q);
    assign read_age_next = (col_read && col_here) ? age_t'(1) : age_up(read_age_q);
    assign write_age_next = (col_write && col_here) ? age_t'(1) : age_up(write_age_q);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        act_age_q   <= '1;
        read_age_q  <= '1;
        write_age_q <= '1;
      end else begin
        act_age_q   <= act_age_next;
        read_age_q  <= read_age_next;
        write_age_q <= write_age_next;
      end
    end

    assign group_act_clear_next[g] = act_age_next >= trrd_l_limit;
    assign group_read_clear_next[g] = (read_age_next >= tccd_l_limit)
        && (write_age_next >= twtr_l_limit);
    assign group_write_clear_next[g] = write_age_next >= tccd_l_wr_limit;
  end

  // ---------------------------------------------------------------------------
  // Bank state and ages
  // ---------------------------------------------------------------------------
  logic [TOTAL_BANKS-1:0] open_q;
  logic [TOTAL_BANKS-1:0] open_next;
  logic [TOTAL_BANKS-1:0] closing_next;
  logic [TOTAL_BANKS-1:0][ROW_WIDTH-1:0] open_row_q;
  logic [TOTAL_BANKS-1:0] act_ready_next;
  logic [TOTAL_BANKS-1:0] pre_clear_next;
  logic [TOTAL_BANKS-1:0] pre_ready_next;
  logic [TOTAL_BANKS-1:0] rd_ready_next;
  logic [TOTAL_BANKS-1:0] wr_ready_next;
  logic [TOTAL_BANKS-1:0] rd_ready_no_switch_next;
  logic [TOTAL_BANKS-1:0] wr_ready_no_switch_next;
  logic [TOTAL_BANKS-1:0] idle_next;
  logic [TOTAL_BANKS-1:0] timeout_next;

  for (genvar b = 0; b < TOTAL_BANKS; b++) begin : g_bank
    localparam int RANK = b / BANKS;
    localparam int GROUP = b / BANKS_PER_GROUP;

    logic auto_q;
    logic auto_next;
    bank_age_t act_age_q;
    bank_age_t act_age_next;
    age_t precharge_age_q;
    age_t precharge_age_next;
    bank_age_t read_age_q;
    bank_age_t read_age_next;
    bank_age_t write_age_q;
    bank_age_t write_age_next;
    logic read_since_act_q;
    logic read_since_act_next;
    logic write_since_act_q;
    logic write_since_act_next;
    page_age_t page_age_q;
    page_age_t page_age_next;
    logic auto_precharge;
    logic precharge_point;
    logic column;

    assign column = col_target[b];
    assign auto_precharge = column && issue.col_auto_pre;

    // Auto-precharge point P: reached in P - 1, when tRAS and the tRTP and
    // tWR of the RD and WR since the bank's ACT allow a PRE in P. It is
    // taken afresh every cycle with the limits of the cycle, so a timing
    // write moves it. The write recovery of an earlier WR counts for an RDA
    // as well, because the DRAM holds its internal precharge for it. The RD
    // and WR ages run on across an ACT, because tRTP and tWR before a PRE
    // count every RD and WR of the bank. A flag per term marks a command
    // since the ACT, and the point leaves out a term whose flag is clear.
    assign precharge_point = auto_q
        && (act_age_q >= tras_limit)
        && (!read_since_act_q || (read_age_q >= trtp_limit))
        && (!write_since_act_q || (write_age_q >= twr_limit));

    // Closed by RDA or WRA until the next ACT. A PRE, PREsb or PREab
    // leaves a closed or closing bank as it is.
    assign auto_next = !act_target[b] && (auto_precharge || auto_q);
    assign open_next[b] = act_target[b] || (open_q[b] && !precharge_target[b] && !auto_precharge);
    assign closing_next[b] = !act_target[b] && (auto_precharge || (auto_q && !precharge_point));

    // Same-bank ages
    assign act_age_next = act_target[b] ? bank_age_t'(1) : bank_age_up(act_age_q);
    assign read_age_next = (column && col_read) ? bank_age_t'(1) : bank_age_up(read_age_q);
    assign write_age_next = (column && col_write) ? bank_age_t'(1) : bank_age_up(write_age_q);
    assign read_since_act_next = !act_target[b] && ((column && col_read) || read_since_act_q);
    assign write_since_act_next = !act_target[b] && ((column && col_write) || write_since_act_q);

    // tRP runs from every precharge that covers the bank, open or not
    assign precharge_age_next = precharge_target[b] ? age_t'(1) : age_up(precharge_age_q);

    // Page timeout: cycles since the later of the ACT and the last column
    // command
    assign page_age_next = (act_target[b] || column) ? page_age_t'(1)
        : (page_age_q == '1) ? page_age_q : page_age_q + 1'b1;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open_q[b]         <= 1'b1;
        open_row_q[b]     <= '0;
        auto_q            <= 1'b0;
        act_age_q         <= '1;
        precharge_age_q   <= '1;
        read_age_q        <= '1;
        write_age_q       <= '1;
        read_since_act_q  <= 1'b0;
        write_since_act_q <= 1'b0;
        page_age_q        <= '0;
      end else begin
        open_q[b]         <= open_next[b];
        open_row_q[b]     <= act_target[b] ? issue.row_row : open_row_q[b];
        auto_q            <= auto_next;
        act_age_q         <= act_age_next;
        precharge_age_q   <= precharge_age_next;
        read_age_q        <= read_age_next;
        write_age_q       <= write_age_next;
        read_since_act_q  <= read_since_act_next;
        write_since_act_q <= write_since_act_next;
        page_age_q        <= page_age_next;
      end
    end

    // Readiness from the next state
    logic settled;
    logic closed;
    logic column_clear;
    logic point_trp_clear;
    logic trp_clear;

    assign settled = !unknown_next[RANK];
    assign closed = !open_next[b] && !closing_next[b];
    assign column_clear = settled && open_next[b] && (act_age_next >= trcd_limit);

    // A closing bank meets the PRE rules at its point, with the RD and WR
    // since its ACT only
    assign pre_clear_next[b] = (act_age_next >= tras_limit)
        && ((read_age_next >= trtp_limit) || (auto_next && !read_since_act_next))
        && ((write_age_next >= twr_limit) || (auto_next && !write_since_act_next));

    // tRP from the last precharge, and after an RDA or WRA from P + TRP
    // with P taken with the limits of this cycle
    assign point_trp_clear = (act_age_next >= tras_trp_limit)
        && (!read_since_act_next || (read_age_next >= trtp_trp_limit))
        && (!write_since_act_next || (write_age_next >= twr_trp_limit));
    assign trp_clear = (precharge_age_next >= trp_limit) && (!auto_next || point_trp_clear);

    assign act_ready_next[b] = settled && closed
        && (act_age_next >= trc_limit)
        && trp_clear
        && group_act_clear_next[GROUP]
        && rank_act_clear_next[RANK];
    assign pre_ready_next[b] = settled && open_next[b] && pre_clear_next[b];
    assign rd_ready_no_switch_next[b] = column_clear
        && group_read_clear_next[GROUP]
        && rank_read_clear_next[RANK];
    assign wr_ready_no_switch_next[b] = column_clear
        && group_write_clear_next[GROUP]
        && rank_write_clear_next[RANK]
        && bus_write_clear_next;
    assign rd_ready_next[b] = rd_ready_no_switch_next[b] && switch_read_clear_next[RANK];
    assign wr_ready_next[b] = wr_ready_no_switch_next[b] && switch_write_clear_next[RANK];
    assign idle_next[b] = settled && closed && trp_clear;
    assign timeout_next[b] = settled && open_next[b] && !cfg.page_close
        && (page_age_next >= cfg.policy.page_timeout) && !queued_hit_banks[b];
  end

  // ---------------------------------------------------------------------------
  // Rank and set summaries
  // ---------------------------------------------------------------------------
  // A closing bank still counts as engaged, so a PREab or PREsb waits for
  // its auto-precharge point.
  logic [TOTAL_BANKS-1:0] engaged_next;
  logic [NUM_RANKS-1:0] rank_pre_ready_next;
  logic [NUM_RANKS-1:0] rank_idle_next;
  logic [NUM_RANKS-1:0][REFRESH_SETS-1:0] set_pre_ready_next;
  logic [NUM_RANKS-1:0][REFRESH_SETS-1:0] set_idle_next;

  assign engaged_next = open_next | closing_next;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_summary
    logic [BANKS-1:0] engaged;
    logic [BANKS-1:0] pre_met;
    logic [BANKS-1:0] idle;

    assign engaged = engaged_next[r*BANKS+:BANKS];
    assign pre_met = ~engaged | pre_clear_next[r*BANKS+:BANKS];
    assign idle = idle_next[r*BANKS+:BANKS];

    assign rank_pre_ready_next[r] = start_done_next && (|engaged) && (&pre_met);
    assign rank_idle_next[r] = &idle;

    for (genvar s = 0; s < REFRESH_SETS; s++) begin : g_set
      localparam logic [BANKS-1:0] SET_MASK = SET0_BANKS << s;

      assign set_pre_ready_next[r][s] = !unknown_next[r]
          && ((engaged & SET_MASK) != '0)
          && ((pre_met & SET_MASK) == SET_MASK);
      assign set_idle_next[r][s] = (idle & SET_MASK) == SET_MASK;
    end
  end

  // ---------------------------------------------------------------------------
  // Output registers
  // ---------------------------------------------------------------------------
  logic [TOTAL_BANKS-1:0] act_ready_q;
  logic [TOTAL_BANKS-1:0] pre_ready_q;
  logic [TOTAL_BANKS-1:0] rd_ready_q;
  logic [TOTAL_BANKS-1:0] wr_ready_q;
  logic [TOTAL_BANKS-1:0] idle_q;
  logic [TOTAL_BANKS-1:0] timeout_q;
  logic [TOTAL_BANKS-1:0] rd_ready_no_switch_q;
  logic [TOTAL_BANKS-1:0] wr_ready_no_switch_q;
  logic [NUM_RANKS-1:0] rank_pre_ready_q;
  logic [NUM_RANKS-1:0] rank_idle_q;
  logic [NUM_RANKS-1:0][REFRESH_SETS-1:0] set_pre_ready_q;
  logic [NUM_RANKS-1:0][REFRESH_SETS-1:0] set_idle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_ready_q          <= '0;
      pre_ready_q          <= '0;
      rd_ready_q           <= '0;
      wr_ready_q           <= '0;
      idle_q               <= '0;
      timeout_q            <= '0;
      rd_ready_no_switch_q <= '0;
      wr_ready_no_switch_q <= '0;
      rank_pre_ready_q     <= '0;
      rank_idle_q          <= '0;
      set_pre_ready_q      <= '0;
      set_idle_q           <= '0;
    end else begin
      act_ready_q          <= act_ready_next;
      pre_ready_q          <= pre_ready_next;
      rd_ready_q           <= rd_ready_next;
      wr_ready_q           <= wr_ready_next;
      idle_q               <= idle_next;
      timeout_q            <= timeout_next;
      rd_ready_no_switch_q <= rd_ready_no_switch_next;
      wr_ready_no_switch_q <= wr_ready_no_switch_next;
      rank_pre_ready_q     <= rank_pre_ready_next;
      rank_idle_q          <= rank_idle_next;
      set_pre_ready_q      <= set_pre_ready_next;
      set_idle_q           <= set_idle_next;
    end
  end

  assign bank.open               = open_q;
  assign bank.open_row           = open_row_q;
  assign bank.unknown            = unknown_q;
  assign bank.act_ready          = act_ready_q;
  assign bank.pre_ready          = pre_ready_q;
  assign bank.rd_ready           = rd_ready_q;
  assign bank.wr_ready           = wr_ready_q;
  assign bank.idle               = idle_q;
  assign bank.timeout            = timeout_q;
  assign bank.rd_ready_no_switch = rd_ready_no_switch_q;
  assign bank.wr_ready_no_switch = wr_ready_no_switch_q;
  assign bank.rank_pre_ready     = rank_pre_ready_q;
  assign bank.rank_idle          = rank_idle_q;
  assign bank.set_pre_ready      = set_pre_ready_q;
  assign bank.set_idle           = set_idle_q;

endmodule
