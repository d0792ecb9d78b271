// =============================================================================
// crn_hot_row_tracker.sv : hot-row tracker with victim-row refresh
// =============================================================================

module crn_hot_row_tracker
  import crn_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
          crn_cfg_if.unit                        cfg,
          crn_rank_if.observer                   rank,
          crn_act_if.sink                        act,
          crn_issue_if.sink                      issue,
    input logic                [TOTAL_BANKS-1:0] vrr_ok,
    input logic                                  shadow_moved,
          crn_cand_if.source                     cand,
          crn_block_if.tracker                   block
);

  // ---------------------------------------------------------------------------
  // ACT lanes, registered on entry
  // ---------------------------------------------------------------------------
  logic [ACT_LANES-1:0]                 lane_valid_q;
  logic [ACT_LANES-1:0][RANK_WIDTH-1:0] lane_rank_q;
  logic [ACT_LANES-1:0][BANK_WIDTH-1:0] lane_bank_q;
  logic [ACT_LANES-1:0][ ROW_WIDTH-1:0] lane_row_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_valid_q <= '0;
      lane_rank_q  <= '0;
      lane_bank_q  <= '0;
      lane_row_q   <= '0;
    end else begin
      lane_valid_q <= act.valid;
      lane_rank_q  <= act.rank;
      lane_bank_q  <= act.bank;
      lane_row_q   <= act.row;
    end
  end

  // ---------------------------------------------------------------------------
  // Issued VRR
  // ---------------------------------------------------------------------------
  logic                  ev_vrr;
  logic [BANK_WIDTH-1:0] ev_bank;

  assign ev_vrr = issue.ev_valid && (issue.ev_cmd == CMD_VRR);

  always_comb begin
    ev_bank = '0;
    for (int b = 0; b < BANKS; b++) begin
      ev_bank |= issue.ev_banks[b] ? BANK_WIDTH'(b) : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-rank table and victim generator
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    logic                    trk_en;
    logic                    active;
    logic                    vrr_valid;
    logic   [     BANKS-1:0] vrr_banks;
    logic                    vrr_room;
    logic   [     BANKS-1:0] pending;
    logic                    mit_valid;
    logic   [BANK_WIDTH-1:0] mit_bank;
    logic   [ ROW_WIDTH-1:0] mit_row;
    logic                    hold_set;
    logic   [BANK_WIDTH-1:0] hold_bank;
    logic                    cand_valid;
    class_e                  cand_klass;

    assign trk_en    = cfg.active[r].trk_en;
    assign active    = rank.state[r] == RANK_ACTIVE;
    assign vrr_valid = ev_vrr && (issue.ev_rank == RANK_WIDTH'(r));
    assign vrr_banks = vrr_valid ? issue.ev_banks : '0;

    crn_trk_pipe #(
        .RANK(r)
    ) u_pipe (
        .clk       (clk),
        .rst_n     (rst_n),
        .trk_en    (trk_en),
        .trk_period(cfg.active[r].trk_period),
        .trk_gap   (cfg.active[r].trk_gap),
        .lane_valid(lane_valid_q),
        .lane_rank (lane_rank_q),
        .lane_bank (lane_bank_q),
        .lane_row  (lane_row_q),
        .vrr_valid (vrr_valid),
        .vrr_bank  (ev_bank),
        .vrr_row   (issue.ev_row),
        .vrr_room  (vrr_room),
        .pending   (pending),
        .mit_valid (mit_valid),
        .mit_bank  (mit_bank),
        .mit_row   (mit_row),
        .hold_set  (hold_set),
        .hold_bank (hold_bank)
    );

    crn_vrr_gen u_gen (
        .clk         (clk),
        .rst_n       (rst_n),
        .trk_en      (trk_en),
        .active      (active),
        .blast_radius(cfg.active[r].blast_radius),
        .row_max     (cfg.active[r].row_max),
        .vrr_valid   (vrr_valid),
        .vrr_bank    (ev_bank),
        .vrr_banks   (vrr_banks),
        .vrr_room    (vrr_room),
        .mit_valid   (mit_valid),
        .mit_bank    (mit_bank),
        .mit_row     (mit_row),
        .hold_set    (hold_set),
        .hold_bank   (hold_bank),
        .pending     (pending),
        .vrr_ok      (vrr_ok[r*BANKS+:BANKS]),
        .cand_held   (cand.held[r]),
        .cand_valid  (cand_valid),
        .cand_klass  (cand_klass),
        .cand_banks  (cand.banks[r]),
        .cand_row    (cand.row[r]),
        .hold_next   (block.hold_next[r*BANKS+:BANKS])
    );

    // A candidate checked against the shadow RAA_MMT before a shadow write
    // must not be shown in the cycle after it
    assign cand.valid[r] = cand_valid && !shadow_moved;
    assign cand.klass[r] = cand_klass;
    assign cand.cmd[r]   = CMD_VRR;
  end

endmodule
