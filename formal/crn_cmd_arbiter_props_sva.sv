// =============================================================================
// crn_cmd_arbiter_props_sva.sv : proven arbiter properties as concurrent SVA
// =============================================================================

module crn_cmd_arbiter_props_sva
  import crn_pkg::*;
#(
    parameter int SOURCES = 3 * NUM_RANKS
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   req_ready,
    input logic                   req_valid,
    input logic                   req_urgent,
    input cmd_e                   req_cmd,
    input logic [ RANK_WIDTH-1:0] req_rank,
    input logic [      BANKS-1:0] req_banks,
    input logic [  ROW_WIDTH-1:0] req_row,
    input logic                   hs,
    input logic                   ev_valid,
    input cmd_e                   ev_cmd,
    input logic [ RANK_WIDTH-1:0] ev_rank,
    input logic [      BANKS-1:0] ev_banks,
    input logic [  ROW_WIDTH-1:0] ev_row,
    input logic [TOTAL_BANKS-1:0] window,
    input logic [    SOURCES-1:0] held,
    input logic [  NUM_RANKS-1:0] forced
);

  // Cycles after a handshake in which the issued candidate could still be
  // picked up again: the event cycle and the two pipeline stages behind it
  localparam int STALE_CYCLES = 3;

  default clocking cb @(posedge clk);
  endclocking

  logic [$bits(cmd_e)+RANK_WIDTH+BANKS+ROW_WIDTH-1:0] payload;

  assign payload = {req_cmd, req_rank, req_banks, req_row};

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  p_reset_idle :
  assert property (!rst_n |=> !req_valid && (held == '0));

  p_reset_port :
  assert property (!rst_n |-> !req_valid);

  p_no_window :
  assert property (disable iff (!rst_n)
    req_valid |-> (req_banks & window[req_rank*BANKS+:BANKS]) == '0);

  p_valid_held :
  assert property (disable iff (!rst_n) req_valid && !req_ready |=> req_valid);

  p_payload_stable :
  assert property (disable iff (!rst_n) req_valid && !req_ready |=> $stable(
      payload
  ) || ($past(
      !req_urgent
  ) && req_urgent));

  p_urgent_kept :
  assert property (disable iff (!rst_n)
    req_valid && req_urgent && !req_ready |=> req_urgent && $stable(
      payload
  ));

  p_one_source :
  assert property (disable iff (!rst_n) $onehot0(
      held
  ) && ((held != '0) == req_valid) && (hs == (req_valid && req_ready)));

  p_event_copy :
  assert property (disable iff (!rst_n)
    hs |=> ev_valid && ({ev_cmd, ev_rank, ev_banks, ev_row} == $past(
      payload
  )));

  p_event_only :
  assert property (disable iff (!rst_n) !hs |=> !ev_valid);

  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    p_issue_once :
    assert property (disable iff (!rst_n) hs && held[s] |=> !held[s] [* STALE_CYCLES]);
  end

  // No RFM of a rank loads at the end of t + 1 after the rank was forced in t
  logic waiting_q;
  logic [$bits(payload)-1:0] payload_q;
  logic fresh;

  always_ff @(posedge clk) begin
    waiting_q <= rst_n && req_valid && !req_ready;
    payload_q <= payload;
  end

  assign fresh = req_valid && (!waiting_q || (payload != payload_q));

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    p_no_rfm_when_forced :
    assert property (disable iff (!rst_n) forced[r] |-> ##2 !(fresh && held[NUM_RANKS+r]));
  end

endmodule

bind crn_cmd_arbiter crn_cmd_arbiter_props_sva u_crn_cmd_arbiter_props_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .req_ready (req_ready),
    .req_valid (issue.req_valid),
    .req_urgent(issue.req_urgent),
    .req_cmd   (issue.req_cmd),
    .req_rank  (issue.req_rank),
    .req_banks (issue.req_banks),
    .req_row   (issue.req_row),
    .hs        (issue.hs),
    .ev_valid  (issue.ev_valid),
    .ev_cmd    (issue.ev_cmd),
    .ev_rank   (issue.ev_rank),
    .ev_banks  (issue.ev_banks),
    .ev_row    (issue.ev_row),
    .window    (block.window),
    .held      ({vrr_cand.held, rfm_cand.held, refresh_cand.held}),
    .forced    (rank.forced)
);
