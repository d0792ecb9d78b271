// =============================================================================
// crn_sched_bank_table_props_sva.sv : proven bank timing rules as concurrent SVA
// =============================================================================

module crn_sched_bank_table_props_sva
  import crn_sched_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input timing_t                    timing,
    input logic                       row_valid,
    input row_cmd_e                   row_cmd,
    input logic [     RANK_WIDTH-1:0] row_rank,
    input logic [    GROUP_WIDTH-1:0] row_group,
    input logic [BANK_ADDR_WIDTH-1:0] row_bank,
    input logic                       col_valid,
    input col_cmd_e                   col_cmd,
    input logic [     RANK_WIDTH-1:0] col_rank,
    input logic [    GROUP_WIDTH-1:0] col_group,
    input logic [BANK_ADDR_WIDTH-1:0] col_bank,
    input logic [    TOTAL_BANKS-1:0] act_ready,
    input logic [    TOTAL_BANKS-1:0] pre_ready,
    input logic [    TOTAL_BANKS-1:0] rd_ready,
    input logic [    TOTAL_BANKS-1:0] wr_ready,
    input logic [    TOTAL_BANKS-1:0] rd_ready_no_switch,
    input logic [    TOTAL_BANKS-1:0] wr_ready_no_switch,
    input logic [    TOTAL_BANKS-1:0] idle
);

  localparam int NEVER = -1000;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // DRAM model
  // ---------------------------------------------------------------------------
  // Cycle stamps of the last commands of each bank, the last four ACTs of
  // each rank, and the bank state: open from its ACT, closed by a PRE,
  // PREsb, PREab, RDA or WRA. The precharge stamp is that of the last
  // precharge covering the bank, open or not. After an RDA or WRA the
  // auto-precharge point P of section 5.5 follows from the stamps of the
  // bank's ACT and of its RD and WR, each only if it is later than the ACT.
  // A rule, P included, is held with the timing values of the cycle before
  // the readiness bit, the values its pick used (section 5.6).
  int      cycle;
  timing_t timing_q;
  logic    unknown  [NUM_RANKS];
  logic    open     [TOTAL_BANKS];
  logic    auto_pre [TOTAL_BANKS];
  int      act_at   [TOTAL_BANKS];
  int      read_at  [TOTAL_BANKS];
  int      write_at [TOTAL_BANKS];
  int      close_at [TOTAL_BANKS];
  int      faw_at   [NUM_RANKS][4];

  logic [FLAT_BANK_WIDTH-1:0] row_flat;
  logic [FLAT_BANK_WIDTH-1:0] col_flat;
  logic [          BANKS-1:0] precharge_banks;

  assign row_flat = {row_rank, row_group, row_bank};
  assign col_flat = {col_rank, col_group, col_bank};

  always_comb begin
    case (row_cmd)
      ROW_PRE: precharge_banks = BANKS'(1) << {row_group, row_bank};
      ROW_PRESB: precharge_banks = set_banks(row_bank[SET_WIDTH-1:0]);
      ROW_PREAB: precharge_banks = '1;
      default: precharge_banks = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    timing_q <= timing;
    if (!rst_n) begin
      cycle <= 0;
      for (int r = 0; r < NUM_RANKS; r++) begin
        unknown[r] <= 1'b1;
        for (int s = 0; s < 4; s++) faw_at[r][s] <= NEVER;
      end
      for (int b = 0; b < TOTAL_BANKS; b++) begin
        open[b]     <= 1'b1;
        auto_pre[b] <= 1'b0;
        act_at[b]   <= NEVER;
        read_at[b]  <= NEVER;
        write_at[b] <= NEVER;
        close_at[b] <= NEVER;
      end
    end else begin
      cycle <= cycle + 1;
      if (row_valid && (row_cmd == ROW_PREAB)) unknown[row_rank] <= 1'b0;
      if (row_valid && (row_cmd == ROW_ACT)) begin
        faw_at[row_rank][0] <= cycle;
        for (int s = 1; s < 4; s++) faw_at[row_rank][s] <= faw_at[row_rank][s-1];
      end
      for (int b = 0; b < TOTAL_BANKS; b++) begin
        automatic logic act = row_valid && (row_cmd == ROW_ACT) && (row_flat == b);
        automatic logic pre = row_valid && (row_rank == b / BANKS) && precharge_banks[b%BANKS];
        automatic logic column = col_valid && (col_flat == b);
        automatic logic auto_here = column && col_cmd[0];
        if (act) begin
          open[b]     <= 1'b1;
          auto_pre[b] <= 1'b0;
          act_at[b]   <= cycle;
        end else begin
          if (pre || auto_here) open[b] <= 1'b0;
          if (auto_here) auto_pre[b] <= 1'b1;
        end
        if (pre) close_at[b] <= cycle;
        if (column && !col_cmd[1]) read_at[b] <= cycle;
        if (column && col_cmd[1]) write_at[b] <= cycle;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rules per bank
  // ---------------------------------------------------------------------------
  // A readiness bit in cycle p means the command is legal in p + 1, counting
  // the commands up to p - 1 (section 6.2).
  logic [TOTAL_BANKS-1:0] bad_act_state;
  logic [TOTAL_BANKS-1:0] bad_pre_state;
  logic [TOTAL_BANKS-1:0] bad_col_state;
  logic [TOTAL_BANKS-1:0] bad_trcd;
  logic [TOTAL_BANKS-1:0] bad_trp;
  logic [TOTAL_BANKS-1:0] bad_trp_point;
  logic [TOTAL_BANKS-1:0] bad_idle;
  logic [TOTAL_BANKS-1:0] bad_tras;
  logic [TOTAL_BANKS-1:0] bad_trtp;
  logic [TOTAL_BANKS-1:0] bad_twr;
  logic [TOTAL_BANKS-1:0] bad_trc;
  logic [TOTAL_BANKS-1:0] bad_tfaw;

  always_comb begin
    for (int b = 0; b < TOTAL_BANKS; b++) begin
      automatic int   next = cycle + 1;
      automatic logic col = rd_ready[b] || wr_ready[b] || rd_ready_no_switch[b]
          || wr_ready_no_switch[b];
      automatic logic known = !unknown[b/BANKS];
      automatic logic point_trp_met = (next - act_at[b] >= int'(timing_q.tras) + int'(timing_q.trp))
          && ((read_at[b] < act_at[b]) || (next - read_at[b] >= int'(timing_q.trtp) + int'(timing_q.trp)))
          && ((write_at[b] < act_at[b]) || (next - write_at[b] >= int'(timing_q.twr) + int'(timing_q.trp)));
      bad_act_state[b] = act_ready[b] && !(known && !open[b]);
      bad_pre_state[b] = pre_ready[b] && !(known && open[b]);
      bad_col_state[b] = col && !(known && open[b]);
      bad_trcd[b]      = col && (next - act_at[b] < int'(timing_q.trcd));
      bad_trp[b]       = act_ready[b] && (next - close_at[b] < int'(timing_q.trp));
      bad_trp_point[b] = act_ready[b] && auto_pre[b] && !point_trp_met;
      bad_idle[b]      = idle[b] != (known && !open[b] && (next - close_at[b] >= int'(timing_q.trp))
          && (!auto_pre[b] || point_trp_met));
      bad_tras[b]      = pre_ready[b] && (next - act_at[b] < int'(timing_q.tras));
      bad_trtp[b]      = pre_ready[b] && (next - read_at[b] < int'(timing_q.trtp));
      bad_twr[b]       = pre_ready[b] && (next - write_at[b] < int'(timing_q.twr));
      bad_trc[b]       = act_ready[b] && (next - act_at[b] < int'(timing_q.trc));
      bad_tfaw[b]      = act_ready[b] && (next - faw_at[b/BANKS][3] < int'(timing_q.tfaw));
    end
  end

  p_act_closed : assert property (bad_act_state == '0);
  p_pre_open : assert property (bad_pre_state == '0);
  p_col_open : assert property (bad_col_state == '0);
  p_trcd : assert property (bad_trcd == '0);
  p_trp : assert property (bad_trp == '0);
  p_trp_point : assert property (bad_trp_point == '0);
  p_idle_exact : assert property (bad_idle == '0);
  p_tras : assert property (bad_tras == '0);
  p_trtp : assert property (bad_trtp == '0);
  p_twr : assert property (bad_twr == '0);
  p_trc : assert property (bad_trc == '0);
  p_tfaw : assert property (bad_tfaw == '0);

endmodule

bind crn_sched_bank_table crn_sched_bank_table_props_sva u_crn_sched_bank_table_props_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .timing            (cfg.timing),
    .row_valid         (issue.row_valid),
    .row_cmd           (issue.row_cmd),
    .row_rank          (issue.row_rank),
    .row_group         (issue.row_group),
    .row_bank          (issue.row_bank),
    .col_valid         (issue.col_valid),
    .col_cmd           (issue.col_cmd),
    .col_rank          (issue.col_rank),
    .col_group         (issue.col_group),
    .col_bank          (issue.col_bank),
    .act_ready         (bank.act_ready),
    .pre_ready         (bank.pre_ready),
    .rd_ready          (bank.rd_ready),
    .wr_ready          (bank.wr_ready),
    .rd_ready_no_switch(bank.rd_ready_no_switch),
    .wr_ready_no_switch(bank.wr_ready_no_switch),
    .idle              (bank.idle)
);
