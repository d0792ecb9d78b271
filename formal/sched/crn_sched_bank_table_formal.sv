// =============================================================================
// crn_sched_bank_table_formal.sv : proof harness of the bank table timing
// =============================================================================

module crn_sched_bank_table_formal
  import crn_sched_pkg::*;
#(
    parameter int BANK = 0
) (
    input logic                       clk,
    input logic                       rst_n,
    input timing_t                    timing,
    input policy_t                    policy,
    input logic                       page_close,
    input logic [    TOTAL_BANKS-1:0] queued_hit_banks,

    // Row slot
    input logic                       row_valid,
    input row_cmd_e                   row_cmd,
    input logic [     RANK_WIDTH-1:0] row_rank,
    input logic [    GROUP_WIDTH-1:0] row_group,
    input logic [BANK_ADDR_WIDTH-1:0] row_bank,
    input logic [      ROW_WIDTH-1:0] row_row,

    // Column slot
    input logic                       col_valid,
    input col_cmd_e                   col_cmd,
    input logic [     RANK_WIDTH-1:0] col_rank,
    input logic [    GROUP_WIDTH-1:0] col_group,
    input logic [BANK_ADDR_WIDTH-1:0] col_bank
);

  localparam int RANK = BANK / BANKS;
  localparam int AGE_WIDTH = TIMING_WIDTH + 1;
  localparam logic [BANKS-1:0] FIRST_BANK = 1;

  typedef logic [AGE_WIDTH-1:0] age_t;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  crn_sched_cfg_if cfg_bus ();
  crn_sched_issue_if issue_bus ();
  crn_sched_bank_if bank_bus ();

  assign cfg_bus.en         = 1'b0;
  assign cfg_bus.page_close = page_close;
  assign cfg_bus.rank_en    = '1;
  assign cfg_bus.timing     = timing;
  assign cfg_bus.policy     = policy;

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
  assign issue_bus.col_valid    = rst_n && col_valid;
  assign issue_bus.col_cmd      = col_cmd;
  assign issue_bus.col_rank     = col_rank;
  assign issue_bus.col_group    = col_group;
  assign issue_bus.col_bank     = col_bank;
  assign issue_bus.col_col      = '0;
  assign issue_bus.col_tag      = '0;
  assign issue_bus.col_write    = col_cmd[1];
  assign issue_bus.col_index    = '0;
  assign issue_bus.col_auto_pre = col_cmd[0];

  crn_sched_bank_table u_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg_bus),
      .issue           (issue_bus),
      .bank            (bank_bus),
      .queued_hit_banks(queued_hit_banks)
  );

  // ---------------------------------------------------------------------------
  // Commands seen by the tracked bank and its rank
  // ---------------------------------------------------------------------------
  logic [FLAT_BANK_WIDTH-1:0] row_flat;
  logic [FLAT_BANK_WIDTH-1:0] col_flat;
  logic [          BANKS-1:0] precharge_banks;
  logic                       act_here;
  logic                       rank_act;
  logic                       precharge_here;
  logic                       column_here;
  logic                       read_here;
  logic                       write_here;
  logic                       auto_here;
  logic                       preab_rank;
  logic                       refresh_here;

  assign row_flat = {row_rank, row_group, row_bank};
  assign col_flat = {col_rank, col_group, col_bank};

  always_comb begin
    case (row_cmd)
      ROW_PRE: precharge_banks = FIRST_BANK << {row_group, row_bank};
      ROW_PRESB: precharge_banks = set_banks(row_bank[SET_WIDTH-1:0]);
      ROW_PREAB: precharge_banks = '1;
      default: precharge_banks = '0;
    endcase
  end

  assign act_here = issue_bus.row_valid && (row_cmd == ROW_ACT)
      && (row_flat == FLAT_BANK_WIDTH'(BANK));
  assign rank_act = issue_bus.row_valid && (row_cmd == ROW_ACT) && (row_rank == RANK_WIDTH'(RANK));
  assign precharge_here = issue_bus.row_valid && (row_rank == RANK_WIDTH'(RANK))
      && precharge_banks[BANK%BANKS];
  assign preab_rank = issue_bus.row_valid && (row_cmd == ROW_PREAB)
      && (row_rank == RANK_WIDTH'(RANK));
  assign refresh_here = issue_bus.row_valid && (row_rank == RANK_WIDTH'(RANK))
      && ((row_cmd == ROW_REFAB) || (row_cmd == ROW_RFMAB)
          || (((row_cmd == ROW_REFSB) || (row_cmd == ROW_RFMSB))
              && set_banks(row_bank[SET_WIDTH-1:0])[BANK%BANKS]));
  assign column_here = issue_bus.col_valid && (col_flat == FLAT_BANK_WIDTH'(BANK));
  assign read_here = column_here && !col_cmd[1];
  assign write_here = column_here && col_cmd[1];
  assign auto_here = column_here && col_cmd[0];

  // ---------------------------------------------------------------------------
  // DRAM model of the tracked bank
  // ---------------------------------------------------------------------------
  // Distances in cycle c count the commands up to c - 1: an age of n means
  // the last such command went in c - n. Ages saturate above every rule and
  // every sum of two. The bank is open from its ACT and closed by a PRE,
  // PREsb or PREab, or by an RDA or WRA. The precharge age restarts at every
  // precharge that covers the bank, open or not. After an RDA or WRA the
  // auto-precharge point of section 5.5 follows from the age of the bank's
  // ACT and the ages of the RD and WR issued since that ACT, with the
  // timing values of the cycle. The RD and WR ages run on across an ACT,
  // because tRTP and tWR before a PRE count every RD and WR of the bank.
  function automatic age_t older(input age_t age);
    return (age == '1) ? age : age + 1'b1;
  endfunction

  // Distance in the next cycle from an age of this one
  localparam int DISTANCE_WIDTH = AGE_WIDTH + 1;

  function automatic logic [DISTANCE_WIDTH-1:0] distance(input age_t age);
    return {1'b0, age} + 1'b1;
  endfunction

  logic unknown_q;
  logic open_q;
  logic auto_q;
  age_t act_age_q;
  age_t read_age_q;
  age_t write_age_q;
  logic read_since_act_q;
  logic write_since_act_q;
  age_t precharge_age_q;
  age_t faw_age_q[4];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unknown_q         <= 1'b1;
      open_q            <= 1'b1;
      auto_q            <= 1'b0;
      act_age_q         <= '1;
      read_age_q        <= '1;
      write_age_q       <= '1;
      read_since_act_q  <= 1'b0;
      write_since_act_q <= 1'b0;
      precharge_age_q   <= '1;
      for (int s = 0; s < 4; s++) faw_age_q[s] <= '1;
    end else begin
      if (preab_rank) unknown_q <= 1'b0;
      if (act_here) begin
        open_q            <= 1'b1;
        auto_q            <= 1'b0;
        read_since_act_q  <= 1'b0;
        write_since_act_q <= 1'b0;
      end else begin
        if (precharge_here || auto_here) open_q <= 1'b0;
        if (auto_here) auto_q <= 1'b1;
        if (read_here) read_since_act_q <= 1'b1;
        if (write_here) write_since_act_q <= 1'b1;
      end
      act_age_q       <= act_here ? AGE_WIDTH'(1) : older(act_age_q);
      read_age_q      <= read_here ? AGE_WIDTH'(1) : older(read_age_q);
      write_age_q     <= write_here ? AGE_WIDTH'(1) : older(write_age_q);
      precharge_age_q <= precharge_here ? AGE_WIDTH'(1) : older(precharge_age_q);
      // Ages of the last four ACTs of the rank, newest first
      if (rank_act) begin
        faw_age_q[0] <= AGE_WIDTH'(1);
        for (int s = 1; s < 4; s++) faw_age_q[s] <= older(faw_age_q[s-1]);
      end else begin
        for (int s = 0; s < 4; s++) faw_age_q[s] <= older(faw_age_q[s]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The timing values are free in every cycle within their range, so every
  // rule is proven with the values of the cycle before the readiness bit
  // (section 5.6), including a change after an RDA or WRA. The command
  // stream keeps the tracked bank's state rules that the timing rules
  // presume: an ACT only to a closed bank of a known rank, a column command
  // only to an open bank, a refresh only to a closed bank. A PRE, PREsb or
  // PREab may cover the bank in any state. Every other command and bank is
  // free.
  logic    init_q = 1'b1;
  timing_t timing_q;

  always_ff @(posedge clk) begin
    init_q   <= 1'b0;
    timing_q <= timing;
  end

  logic closed;

  assign closed = !open_q;

  for (genvar f = 0; f < $bits(timing_t) / TIMING_WIDTH; f++) begin : g_timing
    always_comb begin
      m_timing_legal : assume (timing[f*TIMING_WIDTH+:TIMING_WIDTH] >= TIMING_WIDTH'(TIMING_MIN));
    end
  end

  always_comb begin
    if (init_q) begin
      m_reset_first : assume (!rst_n);
    end
    m_act_closed : assume (!act_here || (closed && !unknown_q));
    m_column_open : assume (!column_here || (open_q && !unknown_q));
    m_refresh_closed : assume (!refresh_here || closed);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // A readiness bit in cycle p means the command is legal in p + 1, counting
  // every command issued up to p - 1 (section 6.2). With an age of n in p the
  // distance in p + 1 is n + 1. The rules take the timing values of p - 1.
  logic act_ready;
  logic pre_ready;
  logic col_ready;
  logic idle;
  logic check;
  logic point_trp_met;
  logic idle_expected;
  logic [DISTANCE_WIDTH-1:0] tras_trp;
  logic [DISTANCE_WIDTH-1:0] trtp_trp;
  logic [DISTANCE_WIDTH-1:0] twr_trp;

  assign tras_trp = DISTANCE_WIDTH'(timing_q.tras) + DISTANCE_WIDTH'(timing_q.trp);
  assign trtp_trp = DISTANCE_WIDTH'(timing_q.trtp) + DISTANCE_WIDTH'(timing_q.trp);
  assign twr_trp = DISTANCE_WIDTH'(timing_q.twr) + DISTANCE_WIDTH'(timing_q.trp);

  assign act_ready = bank_bus.act_ready[BANK];
  assign pre_ready = bank_bus.pre_ready[BANK];
  assign col_ready = bank_bus.rd_ready[BANK] || bank_bus.wr_ready[BANK]
      || bank_bus.rd_ready_no_switch[BANK] || bank_bus.wr_ready_no_switch[BANK];
  assign idle = bank_bus.idle[BANK];
  assign check = !init_q && rst_n;

  // P + TRP passed, an RD or WR term only for a command since the ACT
  assign point_trp_met = (distance(act_age_q) >= tras_trp)
      && (!read_since_act_q || (distance(read_age_q) >= trtp_trp))
      && (!write_since_act_q || (distance(write_age_q) >= twr_trp));

  // Closed with tRP passed, as a maintenance handshake needs it (section 7.3)
  assign idle_expected = !unknown_q && closed
      && (distance(precharge_age_q) >= DISTANCE_WIDTH'(timing_q.trp))
      && (!auto_q || point_trp_met);

  always_comb begin
    if (check) begin
      // Bank state: ACT to a closed bank, PRE and column commands to an open
      // one, nothing to a rank whose state is unknown
      a_act_closed : assert (!act_ready || (closed && !unknown_q));
      a_pre_open : assert (!pre_ready || (open_q && !unknown_q));
      a_col_open : assert (!col_ready || (open_q && !unknown_q));

      // tRCD: ACT to column command
      a_trcd : assert (!col_ready || (distance(act_age_q) >= DISTANCE_WIDTH'(timing_q.trcd)));

      // tRP: from the last PRE, PREsb or PREab covering the bank, open or
      // not, and after an RDA or WRA from P = max(A + TRAS, R + TRTP,
      // W + TWR) with the same timing values, R and W since the ACT
      a_trp : assert (!act_ready || (distance(precharge_age_q) >= DISTANCE_WIDTH'(timing_q.trp)));
      a_trp_point : assert (!act_ready || !auto_q || point_trp_met);

      // Idle exactly when closed with tRP passed, so the point is never
      // later than specified either
      a_idle_exact : assert (idle == idle_expected);

      // tRAS: ACT to PRE
      a_tras : assert (!pre_ready || (distance(act_age_q) >= DISTANCE_WIDTH'(timing_q.tras)));

      // tRTP and tWR: RD and WR to PRE
      a_trtp : assert (!pre_ready || (distance(read_age_q) >= DISTANCE_WIDTH'(timing_q.trtp)));
      a_twr : assert (!pre_ready || (distance(write_age_q) >= DISTANCE_WIDTH'(timing_q.twr)));

      // tRC: ACT to ACT of the bank
      a_trc : assert (!act_ready || (distance(act_age_q) >= DISTANCE_WIDTH'(timing_q.trc)));

      // tFAW: the fourth-last ACT of the rank at least TFAW cycles back
      a_tfaw : assert (!act_ready || (distance(faw_age_q[3]) >= DISTANCE_WIDTH'(timing_q.tfaw)));
    end
  end

  // Induction helpers: the unit's own registers against the model, its
  // bank ages as wide as the model's and its other ages saturating at 63
  function automatic logic [TIMING_WIDTH-1:0] unit_age(input age_t age);
    return (age > AGE_WIDTH'(6'h3f)) ? 6'h3f : age[TIMING_WIDTH-1:0];
  endfunction

  logic [1:0] faw_pointer;

  assign faw_pointer = u_table.g_rank[RANK].faw_pointer_q;

  always_comb begin
    if (check) begin
      l_unknown : assert (u_table.unknown_q[RANK] == unknown_q);
      l_open : assert (u_table.open_q[BANK] == open_q);
      l_open_or_auto : assert (!(open_q && auto_q));
      l_auto : assert (u_table.g_bank[BANK].auto_q == auto_q);
      l_act_age : assert (u_table.g_bank[BANK].act_age_q == act_age_q);
      l_read_age : assert (u_table.g_bank[BANK].read_age_q == read_age_q);
      l_write_age : assert (u_table.g_bank[BANK].write_age_q == write_age_q);
      l_read_since_act : assert (u_table.g_bank[BANK].read_since_act_q == read_since_act_q);
      l_write_since_act : assert (u_table.g_bank[BANK].write_since_act_q == write_since_act_q);
      l_precharge_age : assert (u_table.g_bank[BANK].precharge_age_q == unit_age(precharge_age_q));
    end
  end

  for (genvar s = 0; s < 4; s++) begin : g_faw
    always_comb begin
      if (check) begin
        l_faw_age :
        assert (u_table.g_rank[RANK].faw_age_q[2'(faw_pointer + 2'(3 - s))] == unit_age(faw_age_q[s]));
      end
    end
  end

  // Timing values changed after the bank's RDA or WRA, and a precharge
  // covering the bank while it was closed
  logic point_moved_q;
  logic closed_precharge_q;

  always_ff @(posedge clk) begin
    if (!rst_n || act_here) begin
      point_moved_q <= 1'b0;
    end else if (auto_q && (timing != timing_q)) begin
      point_moved_q <= 1'b1;
    end
    if (!rst_n || act_here || (precharge_here && open_q)) begin
      closed_precharge_q <= 1'b0;
    end else if (precharge_here) begin
      closed_precharge_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (check) begin
      c_act_at_trc : cover (act_ready && (distance(act_age_q) == DISTANCE_WIDTH'(timing_q.trc))
                            && (timing_q.trc > timing_q.trp) && (timing_q.trc > 6'd4));
      c_act_after_point : cover (act_ready && auto_q && point_moved_q && (timing_q.trp > 6'd2)
                                 && (distance(read_age_q) == trtp_trp));
      c_act_before_old_read : cover (act_ready && auto_q && point_moved_q && !read_since_act_q
                                     && (distance(read_age_q) < trtp_trp));
      c_act_after_closed_pre : cover (act_ready && closed_precharge_q && (timing_q.trp > 6'd2)
                                      && (distance(precharge_age_q) == DISTANCE_WIDTH'(timing_q.trp)));
      c_act_at_tfaw : cover (act_ready && (distance(faw_age_q[3]) == DISTANCE_WIDTH'(timing_q.tfaw))
                             && (timing_q.tfaw > 6'd6));
      c_col_at_trcd : cover (col_ready && (distance(act_age_q) == DISTANCE_WIDTH'(timing_q.trcd))
                             && (timing_q.trcd > 6'd2));
      c_pre_at_tras : cover (pre_ready && (distance(act_age_q) == DISTANCE_WIDTH'(timing_q.tras))
                             && (timing_q.tras > 6'd3));
    end
  end

endmodule
