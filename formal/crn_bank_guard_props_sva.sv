// =============================================================================
// crn_bank_guard_props_sva.sv : proven guard properties as concurrent SVA
// =============================================================================

module crn_bank_guard_props_sva
  import crn_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input cfg_t                               active         [  NUM_RANKS],
    input logic                               hs,
    input cmd_e                               req_cmd,
    input logic [  RANK_WIDTH-1:0]            req_rank,
    input logic [       BANKS-1:0]            req_banks,
    input logic [ TOTAL_BANKS-1:0]            ceiling_next,
    input logic [ TOTAL_BANKS-1:0]            hold_next,
    input logic [   NUM_RANKS-1:0][BANKS-1:0] drain_next,
    input logic [   NUM_RANKS-1:0]            rank_block_next,
    input logic [WINDOW_WIDTH-1:0]            count          [TOTAL_BANKS],
    input logic [ TOTAL_BANKS-1:0]            window,
    input logic [ TOTAL_BANKS-1:0]            blocked,
    input logic [   NUM_RANKS-1:0]            window_open
);

  localparam int STAMP_WIDTH = 32;

  default clocking cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Window ends
  // ---------------------------------------------------------------------------
  // Each bank keeps the last blocked cycle of its latest-ending window.
  logic [STAMP_WIDTH-1:0] now_q;
  logic [STAMP_WIDTH-1:0] end_q[TOTAL_BANKS];
  logic [WINDOW_WIDTH-1:0] length;
  logic [TOTAL_BANKS-1:0] hit;
  logic [TOTAL_BANKS-1:0] open_now;
  logic [TOTAL_BANKS-1:0] causes;

  always_comb begin
    case (req_cmd)
      CMD_REFAB: length = active[req_rank].trfc_ab;
      CMD_REFSB: length = active[req_rank].trfc_sb;
      CMD_RFMAB: length = active[req_rank].trfm_ab;
      CMD_RFMSB: length = active[req_rank].trfm_sb;
      default:   length = active[req_rank].tvrr;
    endcase
  end

  for (genvar b = 0; b < TOTAL_BANKS; b++) begin : g_bank
    localparam int Rank = b / BANKS;
    localparam int Bank = b % BANKS;

    assign hit[b] = hs && (req_rank == RANK_WIDTH'(Rank)) && req_banks[Bank];
    assign open_now[b] = now_q <= end_q[b];
    assign causes[b]   = ceiling_next[b] | hold_next[b] | drain_next[Rank][Bank]
        | rank_block_next[Rank];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        end_q[b] <= '0;
      end else if (hit[b] && (now_q + STAMP_WIDTH'(length) - 1 > end_q[b])) begin
        end_q[b] <= now_q + STAMP_WIDTH'(length) - 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q <= 1;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  p_reset_blocked :
  assert property (!rst_n |=> (&blocked) && (window == '0) && (window_open == '0));

  p_window_exact :
  assert property (disable iff (!rst_n) window == open_now);

  p_blocked_exact :
  assert property (disable iff (!rst_n) rst_n |=> blocked == (open_now | $past(causes)));

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    p_window_open :
    assert property (disable iff (!rst_n) window_open[r] == (|window[r*BANKS+:BANKS]));
  end

  // A handshake never lowers the cycles still blocked on its banks. The
  // count of the handshake cycle is kept in a register of its own, because
  // the check falls one cycle later.
  for (genvar b = 0; b < TOTAL_BANKS; b++) begin : g_shorten
    logic [WINDOW_WIDTH-1:0] left;
    logic [WINDOW_WIDTH-1:0] left_q;

    assign left = count[b];

    always_ff @(posedge clk) begin
      left_q <= left;
    end

    p_no_shorten :
    assert property (disable iff (!rst_n) hit[b] && (left > 1) |=> left >= left_q - 1'b1);
  end

endmodule

bind crn_bank_guard crn_bank_guard_props_sva u_crn_bank_guard_props_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .active         (cfg.active),
    .hs             (issue.hs),
    .req_cmd        (issue.req_cmd),
    .req_rank       (issue.req_rank),
    .req_banks      (issue.req_banks),
    .ceiling_next   (block.ceiling_next),
    .hold_next      (block.hold_next),
    .drain_next     (block.drain_next),
    .rank_block_next(block.rank_block_next),
    .count          (window_count_q),
    .window         (block.window),
    .blocked        (block.blocked),
    .window_open    (rank.window_open)
);
