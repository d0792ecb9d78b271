// =============================================================================
// crn_trk_pipe_cover.sv : hot-row table and VRR queue cover points
// =============================================================================

module crn_trk_pipe_cover
  import crn_pkg::*;
#(
    parameter int WORD_WIDTH = 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       trk_en,
    input logic                       p3_valid_q,
    input logic                       p3_hit_q,
    input logic [TRK_COUNT_WIDTH-1:0] p3_min_q,
    input logic [  TRK_COUNT_WIDTH:0] p3_min_gap_q,
    input logic [     WORD_WIDTH-1:0] p3_word_q,
    input logic [              3:0]   p3_upd_idx_q,
    input logic [TRK_COUNT_WIDTH-1:0] p3_upd_count_q,
    input logic [TRK_COUNT_WIDTH-1:0] p3_max_count,
    input logic                       upd_beats,
    input logic [              3:0]   mit_idx,
    input logic                       mitigate,
    input logic                       skip,
    input logic                       normalize,
    input logic                       vrr_room,
    input logic                       vrr_cancel,
    input logic                       inject,
    input logic                       commit_vrr
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int ENTRY_WIDTH = ROW_WIDTH + TRK_COUNT_WIDTH;

  // ---------------------------------------------------------------------------
  // Ties at the maximum after the update
  // ---------------------------------------------------------------------------
  logic [TRK_COUNT_WIDTH-1:0] counts[TRACKER_ENTRIES];
  logic [TRK_COUNT_WIDTH-1:0] top;
  int                         ties;
  int                         first_top;

  always_comb begin
    top = '0;
    for (int i = 0; i < TRACKER_ENTRIES; i++) begin
      counts[i] = p3_word_q[i*ENTRY_WIDTH+:TRK_COUNT_WIDTH];
      if (i == int'(p3_upd_idx_q)) counts[i] = p3_upd_count_q;
      if (counts[i] > top) top = counts[i];
    end
    ties      = 0;
    first_top = -1;
    for (int i = 0; i < TRACKER_ENTRIES; i++) begin
      if (counts[i] == top) begin
        ties++;
        if (first_top < 0) first_top = i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table
  // ---------------------------------------------------------------------------
  // A new row takes an entry of a full table (the minimum is not zero)
  c_trk_overflow_decoy :
  cover property (trk_en && p3_valid_q && !p3_hit_q && (p3_min_q != '0));

  c_trk_normalize :
  cover property (trk_en && p3_valid_q && normalize);

  // ---------------------------------------------------------------------------
  // Mitigation gap
  // ---------------------------------------------------------------------------
  logic [TRK_PERIOD_WIDTH-1:0] p3_period;

  assign p3_period = p3_word_q[TRACKER_ENTRIES*ENTRY_WIDTH+:TRK_PERIOD_WIDTH];

  c_trk_gap_skip :
  cover property (trk_en && p3_valid_q && skip);

  // The top entry leads the minimum by exactly a non-zero TRK_GAP
  c_trk_gap_exact :
  cover property (trk_en && p3_valid_q && mitigate && ({1'b0, top} == p3_min_gap_q)
                  && (p3_min_gap_q != {1'b0, p3_min_q}));

  // A deferred period end, made after a hold, skipped by the gap
  c_trk_gap_deferred_skip :
  cover property (trk_en && p3_valid_q && skip && (&p3_period));

  // Equal counts at the top, the pointer picks one after the lowest
  c_trk_tie_rotation :
  cover property (trk_en && p3_valid_q && mitigate && (ties > 1) && (int'(mit_idx) != first_top));

  // ---------------------------------------------------------------------------
  // VRR queue
  // ---------------------------------------------------------------------------
  c_vrr_queue_full :
  cover property (trk_en && !vrr_room);

  logic cancelled_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !trk_en || commit_vrr) cancelled_q <= 1'b0;
    else if (vrr_cancel) cancelled_q <= 1'b1;
  end

  c_vrr_cancel :
  cover property (trk_en && vrr_cancel);

  c_vrr_retry :
  cover property (trk_en && inject && cancelled_q);

  // ---------------------------------------------------------------------------
  // Design review cases
  // ---------------------------------------------------------------------------
  // Periodic mitigation of a full table
  c_dr7_full_table_mitigation :
  cover property (trk_en && p3_valid_q && mitigate && (p3_min_q != '0));

  // The activated row is one count below the mitigated entry
  c_rv2_just_below :
  cover property (trk_en && p3_valid_q && mitigate && !upd_beats
                  && ({1'b0, p3_upd_count_q} + 1'b1 == {1'b0, p3_max_count}));

  c_rv5_vrr_entered :
  cover property (commit_vrr);

endmodule

bind crn_trk_pipe crn_trk_pipe_cover #(
    .WORD_WIDTH(WORD_WIDTH)
) u_crn_trk_pipe_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .trk_en        (trk_en),
    .p3_valid_q    (p3_valid_q),
    .p3_hit_q      (p3_hit_q),
    .p3_min_q      (p3_min_q),
    .p3_min_gap_q  (p3_min_gap_q),
    .p3_word_q     (p3_word_q),
    .p3_upd_idx_q  (p3_upd_idx_q),
    .p3_upd_count_q(p3_upd_count_q),
    .p3_max_count  (p3_max_q.count),
    .upd_beats     (upd_beats),
    .mit_idx       (mit_idx),
    .mitigate      (mitigate),
    .skip          (skip),
    .normalize     (normalize),
    .vrr_room      (vrr_room),
    .vrr_cancel    (|(squash & flight_vrr)),
    .inject        (inject),
    .commit_vrr    (commit_vrr)
);
