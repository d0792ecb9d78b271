// =============================================================================
// crn_bank_guard_sva.sv : window exactness and blocked mask of the guard
// =============================================================================

module crn_bank_guard_sva
  import crn_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input cfg_t                              active         [NUM_RANKS],
    input logic                              hs,
    input logic [            2:0]            req_cmd,
    input logic [ RANK_WIDTH-1:0]            req_rank,
    input logic [      BANKS-1:0]            req_banks,
    input logic [TOTAL_BANKS-1:0]            ceiling_next,
    input logic [TOTAL_BANKS-1:0]            hold_next,
    input logic [  NUM_RANKS-1:0][BANKS-1:0] drain_next,
    input logic [  NUM_RANKS-1:0]            rank_block_next,
    input logic [TOTAL_BANKS-1:0]            window,
    input logic [TOTAL_BANKS-1:0]            blocked,
    input logic [  NUM_RANKS-1:0]            window_open
);

  localparam int STAMP_WIDTH = 32;

  // ---------------------------------------------------------------------------
  // Window end model
  // ---------------------------------------------------------------------------
  // Each bank keeps the last cycle of its latest-ending window as a cycle
  // stamp. A command handshaken in cycle t with window W ends in t + W - 1.
  logic [ STAMP_WIDTH-1:0] now_q;
  logic [ STAMP_WIDTH-1:0] end_q    [TOTAL_BANKS];
  logic [WINDOW_WIDTH-1:0] length;
  logic [ TOTAL_BANKS-1:0] open_now;
  logic [ TOTAL_BANKS-1:0] causes;

  always_comb begin
    case (req_cmd)
      3'd0:    length = active[req_rank].trfc_ab;
      3'd1:    length = active[req_rank].trfc_sb;
      3'd2:    length = active[req_rank].trfm_ab;
      3'd3:    length = active[req_rank].trfm_sb;
      default: length = active[req_rank].tvrr;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q <= 1;
      for (int b = 0; b < TOTAL_BANKS; b++) begin
        end_q[b] <= '0;
      end
    end else begin
      now_q <= now_q + 1'b1;

      // Only the handshaken rank's banks can move, so the others are not
      // visited
      if (hs) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          if (req_banks[bank]
              && (now_q + STAMP_WIDTH'(length) - 1 > end_q[int'(req_rank)*BANKS+bank])) begin
            end_q[int'(req_rank)*BANKS+bank] <= now_q + STAMP_WIDTH'(length) - 1;
          end
        end
      end
    end
  end

  for (genvar b = 0; b < TOTAL_BANKS; b++) begin : g_open
    assign open_now[b] = now_q <= end_q[b];
  end

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_causes
    assign causes[r*BANKS+:BANKS] = ceiling_next[r*BANKS+:BANKS]
                                  | hold_next[r*BANKS+:BANKS]
                                  | drain_next[r]
                                  | {BANKS{rank_block_next[r]}};
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_blocked :
  assert property (@(posedge clk) !rst_n |=> (&blocked) && (window == '0) && (window_open == '0));

  // ---------------------------------------------------------------------------
  // Window exactness
  // ---------------------------------------------------------------------------
  a_window_exact :
  assert property (@(posedge clk) disable iff (!rst_n) window == open_now);

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    a_window_open :
    assert property (@(posedge clk) disable iff (!rst_n) window_open[r] == (|open_now[r*BANKS+:BANKS]));
  end

  // A lone command on a closed bank blocks it for exactly the W-1 cycles
  // after the handshake. Asserted once over all banks, because every
  // assertion evaluation costs the simulator two calls to its assertion
  // controls.
  logic [TOTAL_BANKS-1:0] lone;
  logic [TOTAL_BANKS-1:0] lone_q;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_lone
    assign lone[r*BANKS+:BANKS] = (hs && (req_rank == RANK_WIDTH'(r))) ?
        req_banks & ~open_now[r*BANKS+:BANKS] : '0;
  end

  always_ff @(posedge clk) begin
    lone_q <= lone;
  end

  function automatic int first_bank(input logic [TOTAL_BANKS-1:0] banks);
    for (int b = 0; b < TOTAL_BANKS; b++) begin
      if (banks[b]) return b;
    end
    return -1;
  endfunction

  a_lone_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lone != '0) |=> (lone_q & ~(window & blocked)) == '0)
  else
    $error(
        "rank %0d bank %0d not in its window after a lone command",
        first_bank(lone_q & ~(window & blocked)) / BANKS,
        first_bank(lone_q & ~(window & blocked)) % BANKS
    );

  // ---------------------------------------------------------------------------
  // Blocked mask
  // ---------------------------------------------------------------------------
  a_blocked_causes :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> blocked == (open_now | $past(
      causes
  )));

endmodule

bind crn_bank_guard crn_bank_guard_sva u_crn_bank_guard_sva (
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
    .window         (block.window),
    .blocked        (block.blocked),
    .window_open    (rank.window_open)
);
