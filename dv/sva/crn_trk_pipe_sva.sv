// =============================================================================
// crn_trk_pipe_sva.sv : assertions on the tracker table pipeline
// =============================================================================

module crn_trk_pipe_sva
  import crn_pkg::*;
#(
    parameter int STAGES       = 4,
    parameter int ENTRIES      = TRACKER_ENTRIES,
    parameter int QUEUE_DEPTH  = 4,
    parameter int QCOUNT_WIDTH = 3
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        trk_en,
    input logic                        p1_valid_q,
    input logic [         ENTRIES-1:0] hit,
    input logic                        read_en,
    input logic [      BANK_WIDTH-1:0] read_bank,
    input logic                        write_en,
    input logic [      BANK_WIDTH-1:0] p4_bank_q,
    input logic                        vrr_valid,
    input logic [    QCOUNT_WIDTH-1:0] queue_count_q,
    input logic                        queue_busy_q,
    input logic                        commit_vrr,
    input logic                        inject,
    input logic [          STAGES-1:0] flight_valid,
    input logic [          STAGES-1:0] flight_vrr,
    input logic                        p3_valid_q,
    input logic [ TRK_COUNT_WIDTH-1:0] p3_upd_count_q,
    input logic                        mit_valid,
    input logic                        hold_set,
    input logic [TRK_PERIOD_WIDTH-1:0] written_period
);

  // Lane-rule checks are switched off by +crn_act_errors in tests that break
  // the lane rules on purpose.
  bit lane_rules;
  initial lane_rules = !$test$plusargs("crn_act_errors");

  // ---------------------------------------------------------------------------
  // Table
  // ---------------------------------------------------------------------------
  a_single_hit :
  assert property (@(posedge clk) disable iff (!rst_n) p1_valid_q |-> $onehot0(hit));

  a_no_count_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) p3_valid_q |-> (p3_upd_count_q != '0));

  a_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !lane_rules)
                   (read_en && write_en) |-> (read_bank != p4_bank_q));

  a_mitigate_or_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !(mit_valid && hold_set));

  // A deferred mitigation must end the period at the next activation, even
  // after a commit that raises TRK_PERIOD
  a_deferred_period_parked :
  assert property (@(posedge clk) disable iff (!rst_n) hold_set |-> (&written_period));

  a_off_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) !trk_en |-> !write_en);

  // ---------------------------------------------------------------------------
  // VRR queue
  // ---------------------------------------------------------------------------
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (trk_en && vrr_valid) |-> (queue_count_q < QCOUNT_WIDTH'(QUEUE_DEPTH)));

  a_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_q <= QCOUNT_WIDTH'(QUEUE_DEPTH));

  a_inject_from_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
                   inject |-> ((queue_count_q != '0) && !queue_busy_q));

  a_commit_was_busy :
  assert property (@(posedge clk) disable iff (!rst_n) commit_vrr |-> queue_busy_q);

  a_off_queue_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !trk_en |=> ((queue_count_q == '0) && !queue_busy_q));

  a_one_vrr_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(flight_valid & flight_vrr));

  c_vrr_cancelled :
  cover property (@(posedge clk) disable iff (!rst_n)
                  queue_busy_q && !commit_vrr && !inject ##1 !queue_busy_q);

endmodule

bind crn_trk_pipe crn_trk_pipe_sva #(
    .STAGES      (STAGES),
    .ENTRIES     (ENTRIES),
    .QUEUE_DEPTH (QUEUE_DEPTH),
    .QCOUNT_WIDTH(QCOUNT_WIDTH)
) u_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .trk_en        (trk_en),
    .p1_valid_q    (p1_valid_q),
    .hit           (hit),
    .read_en       (read_en),
    .read_bank     (read_bank),
    .write_en      (write_en),
    .p4_bank_q     (p4_bank_q),
    .vrr_valid     (vrr_valid),
    .queue_count_q (queue_count_q),
    .queue_busy_q  (queue_busy_q),
    .commit_vrr    (commit_vrr),
    .inject        (inject),
    .flight_valid  (flight_valid),
    .flight_vrr    (flight_vrr),
    .p3_valid_q    (p3_valid_q),
    .p3_upd_count_q(p3_upd_count_q),
    .mit_valid     (mit_valid),
    .hold_set      (hold_set),
    .written_period(p4_word_q.period)
);
