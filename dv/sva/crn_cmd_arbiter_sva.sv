// =============================================================================
// crn_cmd_arbiter_sva.sv : request port and issue rules of the arbiter
// =============================================================================

module crn_cmd_arbiter_sva
  import crn_pkg::*;
#(
    parameter int SOURCES = 3 * NUM_RANKS
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          req_ready,
    input logic                          req_valid,
    input logic                          req_urgent,
    input logic        [            2:0] req_cmd,
    input logic        [ RANK_WIDTH-1:0] req_rank,
    input logic        [      BANKS-1:0] req_banks,
    input logic        [  ROW_WIDTH-1:0] req_row,
    input logic                          hs,
    input logic                          ev_valid,
    input logic        [            2:0] ev_cmd,
    input logic        [ RANK_WIDTH-1:0] ev_rank,
    input logic        [      BANKS-1:0] ev_banks,
    input logic        [  ROW_WIDTH-1:0] ev_row,
    input logic        [TOTAL_BANKS-1:0] window,
    input logic        [    SOURCES-1:0] held,
    input logic        [  NUM_RANKS-1:0] trk_en,
    input cfg_t                          active       [NUM_RANKS],
    input logic        [  NUM_RANKS-1:0] commit_wanted,
    input rank_state_e                   state        [NUM_RANKS],
    input logic        [  NUM_RANKS-1:0] forced,
    input logic                          urgent_late
);

  localparam int PAYLOAD_WIDTH = 3 + RANK_WIDTH + BANKS + ROW_WIDTH;

  logic [PAYLOAD_WIDTH-1:0] payload;
  logic [        BANKS-1:0] rank_window;
  logic                     urgent_wait;

  assign payload     = {req_cmd, req_rank, req_banks, req_row};
  assign rank_window = window[req_rank*BANKS+:BANKS];
  assign urgent_wait = req_valid && req_urgent && !req_ready;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_idle :
  assert property (@(posedge clk) !rst_n |=> !req_valid && !ev_valid && !urgent_late && (held == '0));

  // Also in the first cycle with rst_n low, before the registers clear
  a_reset_port :
  assert property (@(posedge clk) !rst_n |-> !req_valid);

  // ---------------------------------------------------------------------------
  // Windows
  // ---------------------------------------------------------------------------
  a_valid_no_window :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> (req_banks & rank_window) == '0);

  a_hs_no_window :
  assert property (@(posedge clk) disable iff (!rst_n) hs |-> (req_banks & rank_window) == '0);

  // ---------------------------------------------------------------------------
  // Handshake stability
  // ---------------------------------------------------------------------------
  a_hs_def :
  assert property (@(posedge clk) disable iff (!rst_n) hs == (req_valid && req_ready));

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid);

  // Payload changes only when a non-urgent request is replaced by an urgent one
  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> $stable(
      payload
  ) || ($past(
      !req_urgent
  ) && req_urgent));

  a_urgent_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && req_urgent && !req_ready |=> req_urgent && $stable(
      payload
  ));

  // ---------------------------------------------------------------------------
  // Issue event
  // ---------------------------------------------------------------------------
  a_event_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    hs |=> ev_valid && ({ev_cmd, ev_rank, ev_banks, ev_row} == $past(
      payload
  )));

  a_event_only :
  assert property (@(posedge clk) disable iff (!rst_n) !hs |=> !ev_valid);

  // ---------------------------------------------------------------------------
  // Rank state
  // ---------------------------------------------------------------------------
  a_valid_running :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> (state[req_rank] == RANK_ACTIVE) || (state[req_rank] == RANK_SETTLING))
  else $error("rank %0d: request shown in state %s", req_rank, state[req_rank].name());

  // ---------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------
  a_held_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      held
  ) && ((held != '0) == req_valid));

  // A handshaken source is not shown again before its issue event has
  // reached it, so no candidate goes out twice.
  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    a_no_duplicate :
    assert property (@(posedge clk) disable iff (!rst_n) hs && held[s] |=> !held[s] ##1 !held[s]);
  end

  // ---------------------------------------------------------------------------
  // TRK_EN cleared
  // ---------------------------------------------------------------------------
  // A VRR loaded in the last cycle with TRK_EN set may still go out, but no
  // VRR of the rank loads in the first cycle with TRK_EN clear.
  logic                     waiting_q;
  logic [PAYLOAD_WIDTH-1:0] payload_q;
  logic                     fresh;
  logic [    NUM_RANKS-1:0] vrr_loaded;

  always_ff @(posedge clk) begin
    waiting_q <= rst_n && req_valid && !req_ready;
    payload_q <= payload;
  end

  assign fresh = req_valid && (!waiting_q || (payload_q != payload));

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_trk_off
    assign vrr_loaded[r] = fresh && (req_cmd == 3'(CMD_VRR)) && (req_rank == RANK_WIDTH'(r));

    a_no_vrr_after_trk_off :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(trk_en[r]) |=> !vrr_loaded[r]);
  end

  // ---------------------------------------------------------------------------
  // No RFM of a forced rank
  // ---------------------------------------------------------------------------
  // Eligibility in cycle t governs the load at the end of t + 1, which shows
  // in t + 2 as a new request or an urgent replacement.
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_forced
    a_no_rfm_when_forced :
    assert property (@(posedge clk) disable iff (!rst_n)
      forced[r] |-> ##2 !(fresh && held[NUM_RANKS+r]))
    else $error("rank %0d: RFM loaded two cycles after the rank was forced", r);
  end

  // ---------------------------------------------------------------------------
  // No refresh or RFM of the old set after a commit load
  // ---------------------------------------------------------------------------
  // A rank loads only with no request of its own in the output register, so
  // a REF or RFM of the rank shown in the two cycles after the load was
  // loaded from a pick of the old set.
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_commit
    cfg_t active_q;
    logic wanted_q;
    logic loaded;
    logic ref_rfm;

    always_ff @(posedge clk) begin
      active_q <= active[r];
      wanted_q <= commit_wanted[r];
    end

    assign loaded = wanted_q && (active[r] != active_q);
    assign ref_rfm = req_valid && (req_rank == RANK_WIDTH'(r))
        && (is_refresh(cmd_e'(req_cmd)) || is_rfm(cmd_e'(req_cmd)));

    a_no_old_set_command :
    assert property (@(posedge clk) disable iff (!rst_n) loaded |-> !ref_rfm ##1 !ref_rfm)
    else $error("rank %0d: %s of the old set presented after a commit load", r, req_cmd);
  end

  // ---------------------------------------------------------------------------
  // Urgent deadline
  // ---------------------------------------------------------------------------
  sequence s_urgent_start;
    req_valid && req_urgent && !$past(
        req_valid && req_urgent && !req_ready
    );
  endsequence

  a_urgent_late :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_urgent_start ##0 urgent_wait [* T_URGENT_MAX] |=> urgent_late);

  a_urgent_late_cause :
  assert property (@(posedge clk) disable iff (!rst_n) urgent_late |-> $past(urgent_wait));

  a_urgent_late_once :
  assert property (@(posedge clk) disable iff (!rst_n) urgent_late |=> !urgent_late);

endmodule

bind crn_cmd_arbiter crn_cmd_arbiter_sva u_crn_cmd_arbiter_sva (
    .clk(clk),
    .rst_n(rst_n),
    .req_ready(req_ready),
    .req_valid(issue.req_valid),
    .req_urgent(issue.req_urgent),
    .req_cmd(issue.req_cmd),
    .req_rank(issue.req_rank),
    .req_banks(issue.req_banks),
    .req_row(issue.req_row),
    .hs(issue.hs),
    .ev_valid(issue.ev_valid),
    .ev_cmd(issue.ev_cmd),
    .ev_rank(issue.ev_rank),
    .ev_banks(issue.ev_banks),
    .ev_row(issue.ev_row),
    .window(block.window),
    .held({vrr_cand.held, rfm_cand.held, refresh_cand.held}),
    .trk_en({
      cfg.active[3].trk_en, cfg.active[2].trk_en, cfg.active[1].trk_en, cfg.active[0].trk_en
    }),
    .active(cfg.active),
    .commit_wanted(cfg.commit_wanted),
    .state(rank.state),
    .forced(rank.forced),
    .urgent_late(err.urgent_late)
);
