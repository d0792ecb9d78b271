// =============================================================================
// crn_sched_tb_dram.sv : DRAM device model and timing checker
// =============================================================================

module crn_sched_tb_dram
  import crn_sched_pkg::*;
  import crn_sched_tb_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input int                         cycle,
    input logic                       rd_valid,
    input logic                       rd_ready,
    input logic [     RANK_WIDTH-1:0] rd_rank,
    input logic [    GROUP_WIDTH-1:0] rd_group,
    input logic [BANK_ADDR_WIDTH-1:0] rd_bank,
    input logic [      ROW_WIDTH-1:0] rd_row,
    input logic                       wr_valid,
    input logic                       wr_ready,
    input logic [     RANK_WIDTH-1:0] wr_rank,
    input logic [    GROUP_WIDTH-1:0] wr_group,
    input logic [BANK_ADDR_WIDTH-1:0] wr_bank,
    input logic [      ROW_WIDTH-1:0] wr_row,
    input logic                       row_valid,
    input logic [                2:0] row_cmd,
    input logic [     RANK_WIDTH-1:0] row_rank,
    input logic [    GROUP_WIDTH-1:0] row_group,
    input logic [BANK_ADDR_WIDTH-1:0] row_bank,
    input logic [      ROW_WIDTH-1:0] row_row,
    input logic                       col_valid,
    input logic [                1:0] col_cmd,
    input logic [     RANK_WIDTH-1:0] col_rank,
    input logic [    GROUP_WIDTH-1:0] col_group,
    input logic [BANK_ADDR_WIDTH-1:0] col_bank,
    input logic [      COL_WIDTH-1:0] col_col,
    input logic [      TAG_WIDTH-1:0] col_tag,
    input logic                       maint_valid,
    input logic                       maint_ready,
    input logic [                2:0] maint_cmd,
    input logic [     RANK_WIDTH-1:0] maint_rank,
    input logic [          BANKS-1:0] maint_banks,
    input logic [      ROW_WIDTH-1:0] maint_row,
    input logic [    TOTAL_BANKS-1:0] blocked,
    input logic                       act_valid,
    input logic [     RANK_WIDTH-1:0] act_rank,
    input logic [     BANK_WIDTH-1:0] act_bank,
    input logic [      ROW_WIDTH-1:0] act_row,
    input logic [      NUM_RANKS-1:0] rank_stop,
    input logic [      NUM_RANKS-1:0] rank_closed
);

  localparam int GROUPS = NUM_RANKS * BANK_GROUPS;

  // ---------------------------------------------------------------------------
  // Bank, bank-group and rank state
  // ---------------------------------------------------------------------------
  bit                     open        [TOTAL_BANKS];
  bit                     ap_closed   [TOTAL_BANKS];
  logic [ ROW_WIDTH-1:0]  open_row    [TOTAL_BANKS];
  int                     act_at      [TOTAL_BANKS];
  int                     pre_at      [TOTAL_BANKS];
  int                     rd_at       [TOTAL_BANKS];
  int                     wr_at       [TOTAL_BANKS];
  int                     ref_win_end [TOTAL_BANKS];
  int                     any_win_end [TOTAL_BANKS];
  int                     group_act   [GROUPS];
  int                     group_rd    [GROUPS];
  int                     group_wr    [GROUPS];
  int                     rank_rd     [NUM_RANKS];
  int                     rank_wr     [NUM_RANKS];
  int                     rank_sb     [NUM_RANKS];
  int                     all_win_end [NUM_RANKS];
  int                     faw         [NUM_RANKS] [4];
  bit                     unknown     [NUM_RANKS];
  bit                     in_sr       [NUM_RANKS];
  logic [ NUM_RANKS-1:0]  stop_q1;
  logic [ NUM_RANKS-1:0]  stop_q2;
  bit                     maint_q1    [NUM_RANKS];
  bit                     maint_q2    [NUM_RANKS];
  int                     first_after_reset;
  int                     vrr_pre_due;
  int                     vrr_pre_bank;
  longint                 mem         [logic [ADDR_WIDTH-1:0]];
  timing_t                tm;
  timing_t                tm_reg;
  timing_t                tm_hist     [3];

  // ---------------------------------------------------------------------------
  // Statistics and counts since reset
  // ---------------------------------------------------------------------------
  int                     count       [NUM_COUNTERS];
  int                     last_col_dir;
  int                     last_act_cycle[TOTAL_BANKS];
  int                     last_start_preab[NUM_RANKS];
  int                     n_rule_checks;
  int                     n_read_compares;
  int                     n_act_blocked_bits;
  int                     n_refsb_act_spaced;
  int                     n_ap_then_maint;
  int                     n_rank_closed_checks;
  int                     n_vrr_pre;
  int                     n_pre_at_col;
  int                     n_commands;
  int                     last_command_cycle;
  int                     errors;

  function automatic void error(input string msg);
    errors++;
    crn_sched_tb.fail({"DRAM model: ", msg});
  endfunction

  function automatic void clear_counts();
    for (int k = 0; k < NUM_COUNTERS; k++) count[k] = 0;
    last_col_dir = -1;
  endfunction

  initial begin
    for (int b = 0; b < TOTAL_BANKS; b++) begin
      open[b]           = 1'b0;
      ap_closed[b]      = 1'b0;
      open_row[b]       = '0;
      act_at[b]         = LONG_AGO;
      pre_at[b]         = LONG_AGO;
      rd_at[b]          = LONG_AGO;
      wr_at[b]          = LONG_AGO;
      ref_win_end[b]    = LONG_AGO;
      any_win_end[b]    = LONG_AGO;
      last_act_cycle[b] = LONG_AGO;
    end
    for (int g = 0; g < GROUPS; g++) begin
      group_act[g] = LONG_AGO;
      group_rd[g]  = LONG_AGO;
      group_wr[g]  = LONG_AGO;
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      rank_rd[r]          = LONG_AGO;
      rank_wr[r]          = LONG_AGO;
      rank_sb[r]          = LONG_AGO;
      all_win_end[r]      = LONG_AGO;
      unknown[r]          = 1'b1;
      in_sr[r]            = 1'b0;
      maint_q1[r]         = 1'b0;
      maint_q2[r]         = 1'b0;
      last_start_preab[r] = LONG_AGO;
      for (int k = 0; k < 4; k++) faw[r][k] = LONG_AGO;
    end
    stop_q1              = '0;
    stop_q2              = '0;
    first_after_reset    = 0;
    vrr_pre_due          = LONG_AGO;
    vrr_pre_bank         = 0;
    tm                   = TIMING_RESET;
    tm_reg               = TIMING_RESET;
    for (int k = 0; k < 3; k++) tm_hist[k] = TIMING_RESET;
    n_rule_checks        = 0;
    n_read_compares      = 0;
    n_act_blocked_bits   = 0;
    n_refsb_act_spaced   = 0;
    n_ap_then_maint      = 0;
    n_rank_closed_checks = 0;
    n_vrr_pre            = 0;
    n_pre_at_col         = 0;
    n_commands           = 0;
    last_command_cycle   = LONG_AGO;
    errors               = 0;
    clear_counts();
  end

  // ---------------------------------------------------------------------------
  // Rule helpers
  // ---------------------------------------------------------------------------
  function automatic void rule(input bit ok, input string name, input string where);
    n_rule_checks++;
    if (!ok) error($sformatf("%s broken by %s", name, where));
  endfunction

  // Auto-precharge point, from the ACT, RD and WR of the bank since its ACT
  function automatic int ap_point(input int b);
    int point;
    point = act_at[b] + int'(tm.tras);
    if (rd_at[b] >= act_at[b] && rd_at[b] + int'(tm.trtp) > point) point = rd_at[b] + int'(tm.trtp);
    if (wr_at[b] >= act_at[b] && wr_at[b] + int'(tm.twr) > point) point = wr_at[b] + int'(tm.twr);
    return point;
  endfunction

  // First cycle in which the bank is closed
  function automatic int closed_from(input int b);
    if (open[b]) return cycle + 1;
    if (ap_closed[b]) return ap_point(b);
    return LONG_AGO;
  endfunction

  // First cycle of an ACT or a maintenance handshake by tRP. Every PRE, PREsb
  // and PREab restarts tRP of each bank it covers, a closed one included.
  function automatic int trp_from(input int b);
    int start;
    start = pre_at[b];
    if (ap_closed[b] && ap_point(b) > start) start = ap_point(b);
    return start + int'(tm.trp);
  endfunction

  function automatic bit bank_idle(input int b, input int at);
    return !open[b] && (closed_from(b) <= at) && (at >= trp_from(b));
  endfunction

  // ACT timing of one bank, the blocked bit and the windows aside
  function automatic void check_act_rules(input int b, input string where);
    int r;
    int g;
    r = b / BANKS;
    g = b / BANKS_PER_GROUP;
    rule(!open[b] && closed_from(b) <= cycle, "ACT to a closed bank", where);
    rule(cycle >= trp_from(b), "tRP", where);
    rule(cycle >= act_at[b] + int'(tm.trc), "tRC", where);
    rule(cycle >= group_act[g] + int'(tm.trrd_l), "tRRD_L", where);
    for (int k = r * BANK_GROUPS; k < (r + 1) * BANK_GROUPS; k++) begin
      if (k != g) rule(cycle >= group_act[k] + int'(tm.trrd_s), "tRRD_S", where);
    end
    rule(cycle >= faw[r][0] + int'(tm.tfaw), "tFAW", where);
    rule(cycle >= rank_sb[r] + int'(tm.trefsbrd), "tREFSBRD", where);
    rule(cycle >= any_win_end[b], "the engine's window", where);
    if (rank_sb[r] > cycle - int'(tm.trefsbrd) - 4) n_refsb_act_spaced++;
  endfunction

  function automatic void do_act(input int b, input logic [ROW_WIDTH-1:0] row);
    int r;
    r              = b / BANKS;
    open[b]        = 1'b1;
    ap_closed[b]   = 1'b0;
    open_row[b]    = row;
    act_at[b]      = cycle;
    last_act_cycle[b] = cycle;
    group_act[b/BANKS_PER_GROUP] = cycle;
    faw[r][0]      = faw[r][1];
    faw[r][1]      = faw[r][2];
    faw[r][2]      = faw[r][3];
    faw[r][3]      = cycle;
    count[C_ACT]++;
  endfunction

  // PRE rules of one open bank
  function automatic void do_pre(input int b, input string where);
    rule(cycle >= act_at[b] + int'(tm.tras), "tRAS", where);
    rule(cycle >= rd_at[b] + int'(tm.trtp), "tRTP", where);
    rule(cycle >= wr_at[b] + int'(tm.twr), "tWR", where);
    open[b]      = 1'b0;
    ap_closed[b] = 1'b0;
  endfunction

  function automatic void check_maint_banks(input logic [TOTAL_BANKS-1:0] targets,
                                            input string where);
    for (int b = 0; b < TOTAL_BANKS; b++) begin
      if (targets[b]) begin
        rule(!open[b] && closed_from(b) <= cycle, "maintenance to a closed bank", where);
        rule(cycle >= trp_from(b), "tRP before maintenance", where);
        rule(cycle >= any_win_end[b], "the engine's window", where);
        if (ap_closed[b] && ap_point(b) + int'(tm.trp) > cycle - 4) n_ap_then_maint++;
      end
    end
  endfunction

  function automatic void open_windows(input logic [TOTAL_BANKS-1:0] targets, input int cmd,
                                       input int rank);
    int w;
    w = window_of(cmd);
    for (int b = 0; b < TOTAL_BANKS; b++) begin
      if (targets[b]) begin
        if (cycle + w > any_win_end[b]) any_win_end[b] = cycle + w;
        if (cmd != MAINT_VRR && cycle + w > ref_win_end[b]) ref_win_end[b] = cycle + w;
      end
    end
    if ((cmd == MAINT_REFAB || cmd == MAINT_RFMAB) && cycle + w > all_win_end[rank]) begin
      all_win_end[rank] = cycle + w;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Row slot
  // ---------------------------------------------------------------------------
  function automatic void row_command(input bit hs);
    int                     r;
    int                     b;
    int                     set;
    string                  where;
    logic [TOTAL_BANKS-1:0] targets;
    bit                     vrr;
    r     = int'(row_rank);
    b     = r * BANKS + int'(row_group) * BANKS_PER_GROUP + int'(row_bank);
    set   = int'(row_bank);
    where = $sformatf("row command %0d rank %0d group %0d bank %0d in cycle %0d", row_cmd, row_rank,
                      row_group, row_bank, cycle);
    vrr   = hs && (maint_cmd == MAINT_VRR);
    n_commands++;
    last_command_cycle = cycle;

    // Rank state
    if (in_sr[r]) error({"command to a stopped and closed rank: ", where});
    if (cycle < all_win_end[r]) error({"command inside an all-bank refresh or RFM window: ", where});
    if (unknown[r]) begin
      if (row_cmd != ROW_PREAB) error({"command other than the start PREab to an unknown rank: ", where});
      else if (cycle < first_after_reset + START_WAIT) begin
        error($sformatf("start PREab of rank %0d in cycle %0d, before START_WAIT after the reset at %0d",
                        r, cycle, first_after_reset));
      end
    end
    if (row_cmd == ROW_ACT && !vrr && stop_q2[r]) begin
      error({"ACT of a queued request two cycles after rank_stop: ", where});
    end

    case (row_cmd)
      ROW_ACT: begin
        check_act_rules(b, where);
        if (vrr) begin
          if (b != r * BANKS + lowest_bit(maint_banks) || r != int'(maint_rank) ||
              row_row != maint_row) begin
            error({"VRR handshake with an ACT to another bank or row: ", where});
          end
          open_windows(maint_targets(MAINT_VRR, r, maint_banks), MAINT_VRR, r);
          vrr_pre_due  = cycle + int'(tm.tras);
          vrr_pre_bank = b;
          count[C_VRR]++;
        end else begin
          if (blocked[b]) error({"ACT to a blocked bank: ", where});
        end
        do_act(b, row_row);
      end
      ROW_PRE: begin
        rule(open[b], "PRE to an open bank", where);
        if (cycle == rd_at[b] + int'(tm.trtp) || cycle == wr_at[b] + int'(tm.twr)) n_pre_at_col++;
        if (open[b]) do_pre(b, where);
        pre_at[b] = cycle;
        if (cycle == vrr_pre_due && b == vrr_pre_bank) n_vrr_pre++;
        count[C_PRE]++;
      end
      ROW_PRESB, ROW_PREAB: begin
        if (row_cmd == ROW_PREAB) begin
          rule(row_group == '0 && row_bank == '0, "PREab encoding", where);
          if (unknown[r]) last_start_preab[r] = cycle;
        end else rule(row_group == '0, "PREsb encoding", where);
        for (int k = 0; k < BANKS; k++) begin
          if (row_cmd == ROW_PREAB || (k % BANKS_PER_GROUP) == set) begin
            if (open[r*BANKS+k]) do_pre(r * BANKS + k, where);
            pre_at[r*BANKS+k] = cycle;
          end
        end
        if (row_cmd == ROW_PREAB) unknown[r] = 1'b0;
        count[C_PRE]++;
      end
      default: begin
        // REFab, REFsb, RFMab, RFMsb: only as the row-slot cycle of their handshake
        if (!hs) error({"refresh or RFM without a maintenance handshake: ", where});
        else begin
          rule(int'(row_cmd) - int'(ROW_REFAB) == int'(maint_cmd) && r == int'(maint_rank),
               "handshake command on the row slot", where);
          if (maint_same_bank(maint_cmd_e'(maint_cmd))) begin
            rule(set == lowest_bit(maint_banks) % REFRESH_SETS && row_group == '0,
                 "same-bank set of the handshake", where);
          end else begin
            rule(row_group == '0 && row_bank == '0, "all-bank encoding", where);
          end
          targets = maint_targets(int'(maint_cmd), r, maint_banks);
          check_maint_banks(targets, where);
          open_windows(targets, int'(maint_cmd), r);
          if (maint_same_bank(maint_cmd_e'(maint_cmd))) rank_sb[r] = cycle;
          count[C_REFAB+int'(maint_cmd)]++;
        end
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Column slot
  // ---------------------------------------------------------------------------
  function automatic void column_command();
    int                    r;
    int                    g;
    int                    b;
    bit                    write;
    string                 where;
    logic [ADDR_WIDTH-1:0] key;
    longint                got;
    longint                want;
    r     = int'(col_rank);
    g     = r * BANK_GROUPS + int'(col_group);
    b     = r * BANKS + int'(col_group) * BANKS_PER_GROUP + int'(col_bank);
    write = (col_cmd == COL_WR) || (col_cmd == COL_WRA);
    where = $sformatf("%s rank %0d group %0d bank %0d tag %0d in cycle %0d",
                      write ? "WR" : "RD", col_rank, col_group, col_bank, col_tag, cycle);
    n_commands++;
    last_command_cycle = cycle;

    if (in_sr[r]) error({"command to a stopped and closed rank: ", where});
    if (unknown[r]) error({"column command to an unknown rank: ", where});
    if (cycle < all_win_end[r]) error({"command inside an all-bank refresh or RFM window: ", where});
    if (stop_q2[r]) error({"column command two cycles after rank_stop: ", where});
    rule(open[b], "column command to an open bank", where);
    rule(cycle >= act_at[b] + int'(tm.trcd), "tRCD", where);

    if (!write) begin
      rule(cycle >= group_rd[g] + int'(tm.tccd_l), "tCCD_L", where);
      rule(cycle >= group_wr[g] + int'(tm.twtr_l), "tWTR_L", where);
      for (int k = r * BANK_GROUPS; k < (r + 1) * BANK_GROUPS; k++) begin
        if (k != g) begin
          rule(cycle >= group_rd[k] + int'(tm.tccd_s), "tCCD_S", where);
          rule(cycle >= group_wr[k] + int'(tm.twtr_s), "tWTR_S", where);
        end
      end
      for (int k = 0; k < NUM_RANKS; k++) begin
        if (k != r) begin
          rule(cycle >= rank_rd[k] + int'(tm.trtrs), "tRTRS", where);
          rule(cycle >= rank_wr[k] + int'(tm.trtrs), "tRTRS", where);
        end
      end
    end else begin
      rule(cycle >= group_wr[g] + int'(tm.tccd_l_wr), "tCCD_L_WR", where);
      for (int k = r * BANK_GROUPS; k < (r + 1) * BANK_GROUPS; k++) begin
        if (k != g) rule(cycle >= group_wr[k] + int'(tm.tccd_s), "tCCD_S", where);
      end
      for (int k = 0; k < NUM_RANKS; k++) begin
        rule(cycle >= rank_rd[k] + int'(tm.trtw), "tRTW", where);
        if (k != r) rule(cycle >= rank_wr[k] + int'(tm.trtrs), "tRTRS", where);
      end
    end

    // Data by address, the row taken from the open bank
    key = make_addr(r, int'(col_group), int'(col_bank), int'(open_row[b]), int'(col_col));
    if (write) begin
      mem[key] = crn_sched_tb.u_front.out_data[1][col_tag];
    end else begin
      got  = mem.exists(key) ? mem[key] : UNWRITTEN;
      want = crn_sched_tb.u_front.out_data[0][col_tag];
      if (want != UNKNOWN) begin
        n_read_compares++;
        if (got != want) begin
          error($sformatf("%s returned 0x%0h, the last write accepted before it wrote 0x%0h", where,
                          got, want));
        end
      end
    end

    if (write) begin
      wr_at[b]    = cycle;
      group_wr[g] = cycle;
      rank_wr[r]  = cycle;
      count[C_WR]++;
    end else begin
      rd_at[b]    = cycle;
      group_rd[g] = cycle;
      rank_rd[r]  = cycle;
      count[C_RD]++;
    end
    if (last_col_dir >= 0 && last_col_dir != int'(write)) count[C_TURN]++;
    last_col_dir = int'(write);

    // The auto-precharge point is found whenever it is needed, because a
    // timing write after the column command can still move it
    if (col_cmd == COL_RDA || col_cmd == COL_WRA) begin
      open[b]      = 1'b0;
      ap_closed[b] = 1'b1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Request class at acceptance, after the commands of the cycle
  // ---------------------------------------------------------------------------
  function automatic void classify(input int rank, input int group, input int bank,
                                   input logic [ROW_WIDTH-1:0] row);
    int b;
    if (!crn_sched_tb.u_front.rank_en[rank]) return;
    b = rank * BANKS + group * BANKS_PER_GROUP + bank;
    if (unknown[rank]) count[C_CONFLICT]++;
    else if (open[b] && open_row[b] == row) count[C_HIT]++;
    else if (open[b]) count[C_CONFLICT]++;
    else count[C_MISS]++;
  endfunction

  // ---------------------------------------------------------------------------
  // rank_closed
  // ---------------------------------------------------------------------------
  // Checked before the commands of the cycle are applied. The if direction
  // is skipped where a killed ACT could sit unseen in the row-slot register.
  function automatic void check_rank_closed();
    bit expect_high;
    bit quiet;
    bit may_hide;
    for (int r = 0; r < NUM_RANKS; r++) begin
      expect_high = stop_q1[r] && !unknown[r] && !maint_q1[r];
      for (int b = r * BANKS; b < (r + 1) * BANKS; b++) begin
        if (!bank_idle(b, cycle)) expect_high = 1'b0;
      end
      if (row_valid && int'(row_rank) == r) expect_high = 1'b0;
      if (col_valid && int'(col_rank) == r) expect_high = 1'b0;
      may_hide = (!stop_q2[r] && (blocked[r*BANKS+:BANKS] != '0)) || maint_q2[r];
      n_rank_closed_checks++;
      if (rank_closed[r] && !expect_high) begin
        error($sformatf("rank_closed[%0d] high in cycle %0d, but the rank is not stopped and closed", r,
                        cycle));
      end
      if (!rank_closed[r] && expect_high && !may_hide) begin
        error($sformatf("rank_closed[%0d] low in cycle %0d, though the rank is stopped and closed", r,
                        cycle));
      end
    end
  endfunction

  bit hs;
  int act_b;

  // ---------------------------------------------------------------------------
  // Timing register values
  // ---------------------------------------------------------------------------
  // The registers are followed from the APB port in mid-cycle. A rule checked
  // in cycle i takes the values of cycle i - 2.
  logic [31:0] timing_strobe;
  logic [31:0] timing_merged;
  int          timing_index;

  always @(negedge clk) begin
    tm_hist[2] = tm_hist[1];
    tm_hist[1] = tm_hist[0];
    tm_hist[0] = tm_reg;
    if (!rst_n) tm_reg = TIMING_RESET;
    else if (crn_sched_tb.psel && crn_sched_tb.penable && crn_sched_tb.pready && crn_sched_tb.pwrite &&
             !crn_sched_tb.pslverr && crn_sched_tb.paddr >= A_TIMING0 &&
             crn_sched_tb.paddr < A_TIMING0 + 12'(4 * TIMING_REGS) && crn_sched_tb.paddr[1:0] == 2'd0) begin
      timing_index = int'(crn_sched_tb.paddr - A_TIMING0) / 4;
      for (int k = 0; k < 4; k++) timing_strobe[8*k+:8] = {8{crn_sched_tb.pstrb[k]}};
      timing_merged = (timing_word(tm_reg, timing_index) & ~timing_strobe) |
                      (crn_sched_tb.pwdata & timing_strobe);
      tm_reg = timing_with_word(tm_reg, timing_index, timing_merged);
    end
  end

  // ---------------------------------------------------------------------------
  // Per-cycle step
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    tm = tm_hist[2];
    hs = maint_valid && maint_ready;

    if (!rst_n) begin
      if (row_valid || col_valid || hs) error($sformatf("command in reset cycle %0d", cycle));
      for (int r = 0; r < NUM_RANKS; r++) unknown[r] = 1'b1;
      first_after_reset = cycle + 1;
      vrr_pre_due       = LONG_AGO;
      clear_counts();
    end else begin
      check_rank_closed();

      // Handshake and row slot agree
      if (hs && !row_valid) error($sformatf("maintenance handshake in cycle %0d with no row command", cycle));
      if (hs && maint_cmd == MAINT_VRR && !(row_valid && row_cmd == ROW_ACT)) begin
        error($sformatf("VRR handshake in cycle %0d without its ACT", cycle));
      end
      if (hs && maint_cmd != MAINT_VRR && row_valid && row_cmd == ROW_ACT) begin
        error($sformatf("refresh handshake in cycle %0d with an ACT on the row slot", cycle));
      end

      // ACT monitor
      if (act_valid != (row_valid && row_cmd == ROW_ACT && !(hs && maint_cmd == MAINT_VRR))) begin
        error($sformatf("act_valid %0d in cycle %0d does not follow the row slot", act_valid, cycle));
      end
      if (act_valid && (act_rank != row_rank || act_bank != {row_group, row_bank} || act_row != row_row)) begin
        error($sformatf("ACT monitor fields differ from the row slot in cycle %0d", cycle));
      end

      // VRR closing PRE, exactly TRAS after its handshake
      if (cycle == vrr_pre_due) begin
        if (!(row_valid && row_cmd == ROW_PRE && int'(row_rank) * BANKS + int'(row_group) * BANKS_PER_GROUP +
              int'(row_bank) == vrr_pre_bank)) begin
          error($sformatf("no closing PRE of the VRR bank %0d in cycle %0d", vrr_pre_bank, cycle));
        end
      end

      if (row_valid) row_command(hs);
      if (col_valid) column_command();
      if (row_valid && col_valid) begin
        act_b = int'(row_rank) * BANKS + int'(row_group) * BANKS_PER_GROUP + int'(row_bank);
        if ((row_cmd == ROW_ACT || row_cmd == ROW_PRE) && row_rank == col_rank &&
            row_group == col_group && row_bank == col_bank) begin
          error($sformatf("row and column slot carry bank %0d in cycle %0d", act_b, cycle));
        end
      end
      for (int b = 0; b < TOTAL_BANKS; b++) if (blocked[b]) n_act_blocked_bits++;

      if (wr_valid && wr_ready) classify(int'(wr_rank), int'(wr_group), int'(wr_bank), wr_row);
      if (rd_valid && rd_ready) classify(int'(rd_rank), int'(rd_group), int'(rd_bank), rd_row);
    end

    // Rank stop history and the power manager's self-refresh
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (rank_stop[r] && rank_closed[r] && !(maint_valid && int'(maint_rank) == r)) in_sr[r] = 1'b1;
      else if (!stop_q1[r] && !rank_stop[r]) in_sr[r] = 1'b0;
      maint_q2[r] = maint_q1[r];
      maint_q1[r] = maint_valid && int'(maint_rank) == r;
    end
    stop_q2 = stop_q1;
    stop_q1 = rank_stop;
  end

endmodule
