// =============================================================================
// crn_sched_sva.sv : port rules of the command scheduler top
// =============================================================================

module crn_sched_sva
  import crn_sched_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        rd_valid,
    input logic                        rd_ready,
    input logic [      RANK_WIDTH-1:0] rd_rank,
    input logic [     GROUP_WIDTH-1:0] rd_group,
    input logic [ BANK_ADDR_WIDTH-1:0] rd_bank,
    input logic [       TAG_WIDTH-1:0] rd_tag,
    input logic                        wr_valid,
    input logic                        wr_ready,
    input logic [      RANK_WIDTH-1:0] wr_rank,
    input logic [     GROUP_WIDTH-1:0] wr_group,
    input logic [ BANK_ADDR_WIDTH-1:0] wr_bank,
    input logic [       TAG_WIDTH-1:0] wr_tag,
    input logic                        rd_drop_valid,
    input logic [       TAG_WIDTH-1:0] rd_drop_tag,
    input logic                        wr_drop_valid,
    input logic [       TAG_WIDTH-1:0] wr_drop_tag,
    input logic                        row_valid,
    input logic [                 2:0] row_cmd,
    input logic [      RANK_WIDTH-1:0] row_rank,
    input logic [     GROUP_WIDTH-1:0] row_group,
    input logic [ BANK_ADDR_WIDTH-1:0] row_bank,
    input logic [       ROW_WIDTH-1:0] row_row,
    input logic                        col_valid,
    input logic [                 1:0] col_cmd,
    input logic [      RANK_WIDTH-1:0] col_rank,
    input logic [     GROUP_WIDTH-1:0] col_group,
    input logic [ BANK_ADDR_WIDTH-1:0] col_bank,
    input logic [       TAG_WIDTH-1:0] col_tag,
    input logic                        maint_valid,
    input logic                        maint_ready,
    input logic                        maint_urgent,
    input logic [                 2:0] maint_cmd,
    input logic [      RANK_WIDTH-1:0] maint_rank,
    input logic [           BANKS-1:0] maint_banks,
    input logic [       ROW_WIDTH-1:0] maint_row,
    input logic                        act_valid,
    input logic [      RANK_WIDTH-1:0] act_rank,
    input logic [      BANK_WIDTH-1:0] act_bank,
    input logic [       ROW_WIDTH-1:0] act_row,
    input logic [     TOTAL_BANKS-1:0] pending_banks,
    input logic [       NUM_RANKS-1:0] rank_stop,
    input logic [       NUM_RANKS-1:0] rank_closed,
    input logic                        slot_row_q_valid,
    input logic [      RANK_WIDTH-1:0] slot_row_q_rank,
    input logic                        slot_col_q_valid,
    input logic [      RANK_WIDTH-1:0] slot_col_q_rank,
    input logic                        psel,
    input logic                        penable,
    input logic                        pready,
    input logic                        pslverr,
    input logic [  APB_DATA_WIDTH-1:0] prdata,
    input logic                        irq
);

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  logic                   rst_q;
  logic                   first;
  logic                   hs;
  logic                   vrr_hs;
  logic                   row_all;
  logic                   row_set;
  logic                   row_one;
  logic                   col_covered;
  logic [TOTAL_BANKS-1:0] pending_count_nonzero;
  logic [            2:0] hs_row_cmd;

  always_ff @(posedge clk) rst_q <= rst_n;

  assign first   = rst_n && !rst_q;
  assign hs      = maint_valid && maint_ready;
  assign vrr_hs  = hs && (maint_cmd == MAINT_VRR);
  assign row_all = (row_cmd == ROW_PREAB) || (row_cmd == ROW_REFAB) || (row_cmd == ROW_RFMAB);
  assign row_set = (row_cmd == ROW_PRESB) || (row_cmd == ROW_REFSB) || (row_cmd == ROW_RFMSB);
  assign row_one = (row_cmd == ROW_ACT) || (row_cmd == ROW_PRE);

  // The column command's bank is among the banks of the row command
  assign col_covered = row_valid && col_valid && (row_rank == col_rank) &&
      (row_all || (row_set && (col_bank == row_bank)) ||
       (row_one && (col_group == row_group) && (col_bank == row_bank)));

  always_comb begin
    case (maint_cmd)
      MAINT_REFAB: hs_row_cmd = ROW_REFAB;
      MAINT_REFSB: hs_row_cmd = ROW_REFSB;
      MAINT_RFMAB: hs_row_cmd = ROW_RFMAB;
      MAINT_RFMSB: hs_row_cmd = ROW_RFMSB;
      default:     hs_row_cmd = ROW_ACT;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Reset and the first cycle after it
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
                   !rd_ready && !wr_ready && !maint_ready && !row_valid && !col_valid &&
                   !act_valid && !rd_drop_valid && !wr_drop_valid && !pready && !irq);

  a_first_cycle_quiet :
  assert property (@(posedge clk) first |->
                   !rd_ready && !wr_ready && !maint_ready && !row_valid && !col_valid &&
                   !act_valid && !rd_drop_valid && !wr_drop_valid && !pready);

  a_reset_clears :
  assert property (@(posedge clk) !rst_n |=> (pending_banks == '0) && (rank_closed == '0));

  // ---------------------------------------------------------------------------
  // Known values
  // ---------------------------------------------------------------------------
  a_known_controls :
  assert property (@(posedge clk) rst_n |->
                   !$isunknown({rd_ready, wr_ready, maint_ready, row_valid, col_valid, act_valid,
                                rd_drop_valid, wr_drop_valid, pending_banks, rank_closed, irq}));

  a_known_row :
  assert property (@(posedge clk) row_valid |->
                   !$isunknown({row_cmd, row_rank, row_group, row_bank, row_row}));

  a_known_col :
  assert property (@(posedge clk) col_valid |->
                   !$isunknown({col_cmd, col_rank, col_group, col_bank, col_tag}));

  // ---------------------------------------------------------------------------
  // Drops
  // ---------------------------------------------------------------------------
  a_rd_drop_after_hs :
  assert property (@(posedge clk) rd_drop_valid |-> $past(rd_valid && rd_ready) &&
                   (rd_drop_tag == $past(rd_tag)));

  a_wr_drop_after_hs :
  assert property (@(posedge clk) wr_drop_valid |-> $past(wr_valid && wr_ready) &&
                   (wr_drop_tag == $past(wr_tag)));

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------
  a_slots_other_banks :
  assert property (@(posedge clk) disable iff (!rst_n) !col_covered);

  a_act_monitor :
  assert property (@(posedge clk) disable iff (!rst_n)
                   act_valid == (row_valid && (row_cmd == ROW_ACT) && !vrr_hs));

  a_act_monitor_fields :
  assert property (@(posedge clk) disable iff (!rst_n) act_valid |->
                   (act_rank == row_rank) && (act_bank == {row_group, row_bank}) &&
                   (act_row == row_row));

  a_no_vrr_on_monitor :
  assert property (@(posedge clk) disable iff (!rst_n) vrr_hs |-> !act_valid);

  // ---------------------------------------------------------------------------
  // Maintenance handshake
  // ---------------------------------------------------------------------------
  a_ready_with_valid :
  assert property (@(posedge clk) maint_ready |-> maint_valid);

  a_hs_on_row_slot :
  assert property (@(posedge clk) disable iff (!rst_n) hs |->
                   row_valid && (row_cmd == hs_row_cmd) && (row_rank == maint_rank));

  a_vrr_act_row :
  assert property (@(posedge clk) disable iff (!rst_n) vrr_hs |->
                   (row_row == maint_row) && maint_banks[{row_group, row_bank}]);

  a_refresh_only_at_hs :
  assert property (@(posedge clk) disable iff (!rst_n)
                   row_valid && (row_cmd inside {ROW_REFAB, ROW_REFSB, ROW_RFMAB, ROW_RFMSB}) |-> hs);

  // Requester side, the engine's port rules. A request can be withdrawn at
  // a reset of the engine alone, so only an urgent one that stays is held.
  a_maint_urgent_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
                   maint_valid && !maint_ready && maint_urgent |=>
                   !maint_valid || (maint_urgent && $stable({maint_cmd, maint_rank, maint_banks, maint_row})));

  a_rd_valid_holds :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && !rd_ready |=> rd_valid);

  a_wr_valid_holds :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && !wr_ready |=> wr_valid);

  // ---------------------------------------------------------------------------
  // Rank stop
  // ---------------------------------------------------------------------------
  // rank_closed needs the stop of the cycle before, and no command to the
  // rank is on a slot while it is high or in the cycle after
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    a_closed_needs_stop :
    assert property (@(posedge clk) disable iff (!rst_n) rank_closed[r] |-> $past(rank_stop[r]));

    a_closed_no_row :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rank_closed[r] |-> !(row_valid && (row_rank == r)) && !(col_valid && (col_rank == r)));

    a_closed_no_command_next :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rank_closed[r] |=> !(row_valid && (row_rank == r)) && !(col_valid && (col_rank == r)));

    // Slot registers before the late kill, and the maintenance request
    a_closed_slots_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rank_closed[r] |-> !(slot_row_q_valid && (slot_row_q_rank == r))
                                     && !(slot_col_q_valid && (slot_col_q_rank == r)));

    a_closed_no_maint_before :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rank_closed[r] |-> !$past(maint_valid && (maint_rank == r)));
  end

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  a_prdata_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !(psel && penable) |-> prdata == '0);

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready);

endmodule

bind crn_sched crn_sched_sva u_crn_sched_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .rd_valid     (rd_valid),
    .rd_ready     (rd_ready),
    .rd_rank      (rd_rank),
    .rd_group     (rd_group),
    .rd_bank      (rd_bank),
    .rd_tag       (rd_tag),
    .wr_valid     (wr_valid),
    .wr_ready     (wr_ready),
    .wr_rank      (wr_rank),
    .wr_group     (wr_group),
    .wr_bank      (wr_bank),
    .wr_tag       (wr_tag),
    .rd_drop_valid(rd_drop_valid),
    .rd_drop_tag  (rd_drop_tag),
    .wr_drop_valid(wr_drop_valid),
    .wr_drop_tag  (wr_drop_tag),
    .row_valid    (row_valid),
    .row_cmd      (row_cmd),
    .row_rank     (row_rank),
    .row_group    (row_group),
    .row_bank     (row_bank),
    .row_row      (row_row),
    .col_valid    (col_valid),
    .col_cmd      (col_cmd),
    .col_rank     (col_rank),
    .col_group    (col_group),
    .col_bank     (col_bank),
    .col_tag      (col_tag),
    .maint_valid  (maint_valid),
    .maint_ready  (maint_ready),
    .maint_urgent (maint_urgent),
    .maint_cmd    (maint_cmd),
    .maint_rank   (maint_rank),
    .maint_banks  (maint_banks),
    .maint_row    (maint_row),
    .act_valid    (act_valid),
    .act_rank     (act_rank),
    .act_bank     (act_bank),
    .act_row      (act_row),
    .pending_banks(pending_banks),
    .rank_stop    (rank_stop),
    .rank_closed  (rank_closed),
    .slot_row_q_valid(slot_bus.row_q_valid),
    .slot_row_q_rank (slot_bus.row_q_rank),
    .slot_col_q_valid(slot_bus.col_q_valid),
    .slot_col_q_rank (slot_bus.col_q_rank),
    .psel         (psel),
    .penable      (penable),
    .pready       (pready),
    .pslverr      (pslverr),
    .prdata       (prdata),
    .irq          (irq)
);
