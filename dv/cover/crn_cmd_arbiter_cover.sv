// =============================================================================
// crn_cmd_arbiter_cover.sv : arbiter and output register cover points
// =============================================================================

module crn_cmd_arbiter_cover
  import crn_pkg::*;
#(
    parameter int SOURCES = 3 * NUM_RANKS
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 req_ready,
    input logic                 handshake,
    input logic                 out_valid_q,
    input logic                 out_urgent_q,
    input cmd_e                 out_cmd_q,
    input logic [RANK_WIDTH-1:0] out_rank_q,
    input logic                 out_settling,
    input logic                 load_new,
    input logic                 replace,
    input logic                 promote,
    input logic [  SOURCES-1:0] grant_new,
    input logic [  SOURCES-1:0] grant_urgent,
    input cmd_e                 urgent_cmd,
    input logic                 urgent_late,
    input logic [  SOURCES-1:0] pick_ok_q,
    input logic [  SOURCES-1:0] pick_present_q,
    input logic [NUM_RANKS-1:0] set_window_open,
    input logic [NUM_RANKS-1:0] per_bank,
    input logic [NUM_RANKS-1:0] rfm_valid,
    input logic [NUM_RANKS-1:0] rfm_ceiling
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Output register changes
  // ---------------------------------------------------------------------------
  c_arb_new_load :
  cover property (load_new && (|grant_new));

  c_arb_urgent_replace :
  cover property (replace);

  c_arb_promote :
  cover property (!load_new && !replace && promote && !out_urgent_q);

  c_arb_replace_meets_hs :
  cover property (handshake && !out_urgent_q && (|grant_urgent));

  c_urgent_late :
  cover property (urgent_late);

  // ---------------------------------------------------------------------------
  // Design review cases
  // ---------------------------------------------------------------------------
  // Forced REFab taken with ready high while a class-2 RFM of the rank waits
  c_dr2_refab_then_rfm :
  cover property (handshake && req_ready && out_urgent_q && (out_cmd_q == CMD_REFAB)
                  && rfm_valid[out_rank_q] && rfm_ceiling[out_rank_q]);

  // Per-bank REFsb free of windows on its own banks, held back by another set
  c_dr3_pb_set_window :
  cover property (|(pick_ok_q[NUM_RANKS-1:0] & pick_present_q[NUM_RANKS-1:0] & per_bank
                    & set_window_open));

  // Non-urgent request waiting when its rank starts settling
  c_dr4_settle_promote :
  cover property (out_valid_q && !out_urgent_q && out_settling && !handshake);

  // Class-1 RFMab replaced by a forced REFab of the rank
  c_rv1_refab_replaces_rfmab :
  cover property (replace && (out_cmd_q == CMD_RFMAB) && (urgent_cmd == CMD_REFAB));

endmodule

bind crn_cmd_arbiter crn_cmd_arbiter_cover u_crn_cmd_arbiter_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .req_ready      (req_ready),
    .handshake      (handshake),
    .out_valid_q    (out_valid_q),
    .out_urgent_q   (out_urgent_q),
    .out_cmd_q      (out_cmd_q),
    .out_rank_q     (out_rank_q),
    .out_settling   (out_settling),
    .load_new       (load_new),
    .replace        (replace),
    .promote        (promote),
    .grant_new      (grant_new),
    .grant_urgent   (grant_urgent),
    .urgent_cmd     (cmd_e'(urgent_payload[PAYLOAD_WIDTH-1-:3])),
    .urgent_late    (urgent_late_q),
    .pick_ok_q      (pick_ok_q),
    .pick_present_q (pick_present_q),
    .set_window_open(set_window_open),
    .per_bank       ({cfg.active[3].ref_per_bank, cfg.active[2].ref_per_bank,
                      cfg.active[1].ref_per_bank, cfg.active[0].ref_per_bank}),
    .rfm_valid      (rfm_cand.valid),
    .rfm_ceiling    ({rfm_cand.klass[3] == CLASS_CEILING, rfm_cand.klass[2] == CLASS_CEILING,
                      rfm_cand.klass[1] == CLASS_CEILING, rfm_cand.klass[0] == CLASS_CEILING})
);
