// =============================================================================
// crn_sched_maint_sva.sv : holds, handshake and error rules of maintenance
// =============================================================================

module crn_sched_maint_sva
  import crn_sched_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       maint_valid,
    input logic                       maint_urgent,
    input logic [                2:0] maint_cmd,
    input logic [     RANK_WIDTH-1:0] maint_rank,
    input logic [          BANKS-1:0] maint_banks,
    input logic [      ROW_WIDTH-1:0] maint_row,
    input logic [      NUM_RANKS-1:0] rank_stop_q,
    input logic [    TOTAL_BANKS-1:0] read_queued_next,
    input logic [    TOTAL_BANKS-1:0] write_queued_next,
    input logic                       write_mode,
    input logic [    DEFER_WIDTH-1:0] maint_defer,
    input logic [      NUM_RANKS-1:0] rank_en,
    input logic [      NUM_RANKS-1:0] unknown,
    input logic [    TOTAL_BANKS-1:0] idle,
    input logic [    TOTAL_BANKS-1:0] act_ready,
    input logic [    TOTAL_BANKS-1:0] pre_ready,
    input logic                       row_valid,
    input logic [                2:0] row_cmd,
    input logic [     RANK_WIDTH-1:0] row_rank,
    input logic [    GROUP_WIDTH-1:0] row_group,
    input logic [BANK_ADDR_WIDTH-1:0] row_bank,
    input logic                       row_vrr,
    input logic                       maint_hs,
    input logic [    TOTAL_BANKS-1:0] held,
    input logic                       cand_valid,
    input logic [                2:0] cand_cmd,
    input logic [     RANK_WIDTH-1:0] cand_rank,
    input logic [    GROUP_WIDTH-1:0] cand_group,
    input logic [BANK_ADDR_WIDTH-1:0] cand_bank,
    input logic [          BANKS-1:0] cand_banks,
    input logic                       cand_hs,
    input logic                       cand_vrr,
    input logic                       cand_vrr_close,
    input logic                       urgent_late,
    input logic                       maint_rank_off
);

  localparam int PAYLOAD_WIDTH = 3 + RANK_WIDTH + BANKS + ROW_WIDTH;

  // ---------------------------------------------------------------------------
  // Request model
  // ---------------------------------------------------------------------------
  logic [PAYLOAD_WIDTH-1:0] payload;
  logic [PAYLOAD_WIDTH-1:0] payload_q;
  logic                     waiting;
  logic                     waiting_q;
  logic                     same;

  assign payload = {maint_cmd, maint_rank, maint_banks, maint_row};
  assign waiting = maint_valid && !maint_hs;
  assign same    = waiting && waiting_q && (payload == payload_q);

  always_ff @(posedge clk) begin
    waiting_q <= rst_n && waiting;
    payload_q <= payload;
  end

  // Target banks of the live request, flat
  logic [TOTAL_BANKS-1:0] target;

  always_comb begin
    int lowest;
    lowest = BANKS;
    for (int b = 0; b < BANKS; b++) begin
      if (maint_banks[b] && (lowest == BANKS)) begin
        lowest = b;
      end
    end
    target = '0;
    for (int b = 0; b < BANKS; b++) begin
      case (maint_cmd)
        3'd0, 3'd2: target[maint_rank*BANKS+b] = 1'b1;
        3'd1, 3'd3: target[maint_rank*BANKS+b] = (b % REFRESH_SETS) == (lowest % REFRESH_SETS);
        3'd4:       target[maint_rank*BANKS+b] = b == lowest;
        default:    target[maint_rank*BANKS+b] = 1'b0;
      endcase
    end
  end

  // Banks with a queued entry of the current mode in this cycle, from the
  // queues' next summaries of the cycle before
  logic [TOTAL_BANKS-1:0] read_queued_q;
  logic [TOTAL_BANKS-1:0] write_queued_q;
  logic [TOTAL_BANKS-1:0] mode_queued_banks;

  always_ff @(posedge clk) begin
    read_queued_q  <= read_queued_next;
    write_queued_q <= write_queued_next;
  end

  assign mode_queued_banks = write_mode ? write_queued_q : read_queued_q;

  // Serving in the pick of cycle p, from the request shown in p - 1: urgent,
  // seen for MAINT_DEFER cycles, or no queued entry of the current mode on
  // its banks in p. Once served, a request stays served.
  logic [TOTAL_BANKS-1:0] target_q;
  logic                   known_q;
  logic                   urgent_q;
  logic                   same_q;
  int                     seen;
  int                     seen_q;
  int                     prior_q;
  logic                   serving;
  logic                   served_q;

  assign seen = same ? seen_q + 1 : 1;
  assign serving = waiting_q && known_q
      && (urgent_q || ((mode_queued_banks & target_q) == '0)
          || (prior_q >= int'(maint_defer)) || (same_q && served_q));

  always_ff @(posedge clk) begin
    target_q <= target;
    known_q  <= maint_cmd <= 3'd4;
    urgent_q <= maint_urgent;
    same_q   <= same;
    if (!rst_n || !waiting) begin
      seen_q  <= 0;
      prior_q <= 0;
    end else begin
      seen_q  <= seen;
      prior_q <= seen - 1;
    end
    served_q <= rst_n && serving;
  end

  // Banks opened by a VRR, released in the cycle after the precharge
  logic [TOTAL_BANKS-1:0] vrr_open_q;
  logic [TOTAL_BANKS-1:0] closing_q;
  int                     issue_flat;

  assign issue_flat = int'(row_rank) * BANKS + int'(row_group) * BANKS_PER_GROUP + int'(row_bank);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vrr_open_q <= '0;
      closing_q  <= '0;
    end else begin
      for (int b = 0; b < TOTAL_BANKS; b++) begin
        closing_q[b] <= row_valid && (b / BANKS == int'(row_rank))
            && (((row_cmd == 3'(ROW_PRE)) && (b == issue_flat))
                || ((row_cmd == 3'(ROW_PRESB)) && (b % REFRESH_SETS == int'(row_bank)))
                || (row_cmd == 3'(ROW_PREAB)));
      end
      vrr_open_q <= vrr_open_q & ~closing_q;
      if (maint_hs && row_vrr) begin
        vrr_open_q[issue_flat] <= 1'b1;
      end
    end
  end

  logic hs_q;

  always_ff @(posedge clk) begin
    hs_q <= rst_n && maint_hs;
  end

  logic [TOTAL_BANKS-1:0] unknown_banks;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_unknown
    assign unknown_banks[r*BANKS+:BANKS] = {BANKS{unknown[r]}};
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_no_hold :
  assert property (@(posedge clk) !rst_n |=> (held & ~unknown_banks) == '0);

  // ---------------------------------------------------------------------------
  // Holds
  // ---------------------------------------------------------------------------
  a_held_serving :
  assert property (@(posedge clk) disable iff (!rst_n) serving |-> (held & target_q) == target_q);

  a_held_after_hs :
  assert property (@(posedge clk) disable iff (!rst_n) hs_q |-> (held & target_q) == target_q);

  a_held_only_served :
  assert property (@(posedge clk) disable iff (!rst_n)
    (held & ~(serving || hs_q ? target_q : '0) & ~vrr_open_q & ~unknown_banks) == '0);

  a_held_unknown :
  assert property (@(posedge clk) disable iff (!rst_n) (held & unknown_banks) == unknown_banks);

  // ---------------------------------------------------------------------------
  // Candidate
  // ---------------------------------------------------------------------------
  logic [          BANKS-1:0] cand_idle;
  logic [FLAT_BANK_WIDTH-1:0] cand_flat;

  assign cand_idle = idle[cand_rank*BANKS+:BANKS];
  assign cand_flat = {cand_rank, cand_group, cand_bank};

  a_hs_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    cand_valid && cand_hs |-> ((cand_banks & ~cand_idle) == '0) && !unknown[cand_rank]);

  a_hs_vrr_act :
  assert property (@(posedge clk) disable iff (!rst_n)
    cand_valid && cand_hs && cand_vrr |-> (cand_cmd == 3'(ROW_ACT)) && act_ready[cand_flat]);

  a_hs_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    cand_valid && cand_hs |-> serving
        && ({{(TOTAL_BANKS - BANKS) {1'b0}}, cand_banks} << (cand_rank * BANKS)) == target_q);

  a_vrr_close_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    cand_valid && cand_vrr_close |-> (cand_cmd == 3'(ROW_PRE)) && pre_ready[cand_flat]
        && vrr_open_q[cand_flat]);

  // A stopped rank sees only maintenance of its own, a VRR's closing PRE and
  // the PREab that closes it. An unknown stopped rank sees nothing.
  a_stop_only_maint :
  assert property (@(posedge clk) disable iff (!rst_n)
    cand_valid && rank_stop_q[cand_rank] |-> !unknown[cand_rank]
        && (cand_vrr_close || (cand_cmd == 3'(ROW_PREAB))
            || ($past(
      waiting
  ) && ($past(
      maint_rank
  ) == cand_rank))));

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  int   urgent_count_q;
  logic urgent_wait;
  logic late;
  logic late_seen_q;
  logic off;

  assign urgent_wait = waiting && maint_urgent && (maint_cmd <= 3'd4);
  assign late = urgent_wait && ((same ? urgent_count_q : 0) == T_URGENT_MAX - 1);
  assign off = waiting && !same && (maint_cmd <= 3'd4) && !rank_en[maint_rank];

  always_ff @(posedge clk) begin
    if (!rst_n || !waiting) begin
      urgent_count_q <= 0;
      late_seen_q    <= 1'b0;
    end else begin
      urgent_count_q <= (same ? urgent_count_q : 0) + (urgent_wait ? 1 : 0);
      late_seen_q    <= (same && late_seen_q) || late;
    end
  end

  // Raised in the last of T_URGENT_MAX urgent cycles without a handshake
  a_urgent_late_when :
  assert property (@(posedge clk) disable iff (!rst_n) urgent_late == late);

  a_urgent_late_once :
  assert property (@(posedge clk) disable iff (!rst_n) urgent_late |-> !(same && late_seen_q));

  // Raised in the first cycle of a request for a disabled rank
  a_rank_off_when :
  assert property (@(posedge clk) disable iff (!rst_n) maint_rank_off == off);

endmodule

bind crn_sched_maint crn_sched_maint_sva u_crn_sched_maint_sva (
    .clk(clk),
    .rst_n(rst_n),
    .maint_valid(maint_valid),
    .maint_urgent(maint_urgent),
    .maint_cmd(maint_cmd),
    .maint_rank(maint_rank),
    .maint_banks(maint_banks),
    .maint_row(maint_row),
    .rank_stop_q(rank_stop_q),
    .read_queued_next(read_queued_next),
    .write_queued_next(write_queued_next),
    .write_mode(stat.write_mode),
    .maint_defer(cfg.policy.maint_defer),
    .rank_en(cfg.rank_en),
    .unknown(bank.unknown),
    .idle(bank.idle),
    .act_ready(bank.act_ready),
    .pre_ready(bank.pre_ready),
    .row_valid(issue.row_valid),
    .row_cmd(issue.row_cmd),
    .row_rank(issue.row_rank),
    .row_group(issue.row_group),
    .row_bank(issue.row_bank),
    .row_vrr(issue.row_vrr),
    .maint_hs(issue.maint_hs),
    .held(maint.held),
    .cand_valid(maint.cand_valid),
    .cand_cmd(maint.cand_cmd),
    .cand_rank(maint.cand_rank),
    .cand_group(maint.cand_group),
    .cand_bank(maint.cand_bank),
    .cand_banks(maint.cand_banks),
    .cand_hs(maint.cand_hs),
    .cand_vrr(maint.cand_vrr),
    .cand_vrr_close(maint.cand_vrr_close),
    .urgent_late(stat.urgent_late),
    .maint_rank_off(stat.maint_rank_off)
);
