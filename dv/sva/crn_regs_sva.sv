// =============================================================================
// crn_regs_sva.sv : APB handshake and shadow set assertions
// =============================================================================

module crn_regs_sva
  import crn_pkg::*;
#(
    parameter bit TRACKER_EN = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input logic                        psel,
    input logic                        penable,
    input logic                        pwrite,
    input logic [  APB_ADDR_WIDTH-1:0] paddr,
    input logic [  APB_DATA_WIDTH-1:0] pwdata,
    input logic [APB_DATA_WIDTH/8-1:0] pstrb,
    input logic [  APB_DATA_WIDTH-1:0] prdata,
    input logic                        pready,
    input logic                        pslverr,
    input logic                        irq,

    // Unit state
    input cfg_t                         shadow_q,
    input cfg_t                         active_q   [NUM_RANKS],
    input logic        [ NUM_RANKS-1:0] rank_en_q,
    input logic        [ NUM_RANKS-1:0] pending_q,
    input logic        [ NUM_RANKS-1:0] commit_load,
    input logic        [NUM_ERRORS-1:0] irq_en_q,
    input logic        [NUM_ERRORS-1:0] status_q,
    input rank_state_e                  state      [NUM_RANKS]
);

  // ---------------------------------------------------------------------------
  // Packed views
  // ---------------------------------------------------------------------------
  cfg_t [NUM_RANKS-1:0] active;
  logic [NUM_RANKS-1:0] disabled;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      active[r]   = active_q[r];
      disabled[r] = state[r] == RANK_DISABLED;
    end
  end

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  // Kept as registers so that each property below reads one cycle only.
  // out_of_reset_q marks the first cycle after reset, valid_q every cycle
  // whose previous-cycle copies are from outside reset.
  logic                  out_of_reset_q;
  logic                  valid_q;
  logic                  refused_q;
  logic                  accepted_write_q;
  cfg_t                  shadow_prev_q;
  cfg_t [ NUM_RANKS-1:0] active_prev_q;
  logic [ NUM_RANKS-1:0] rank_en_prev_q;
  logic [ NUM_RANKS-1:0] pending_prev_q;
  logic [ NUM_RANKS-1:0] load_prev_q;
  logic [ NUM_RANKS-1:0] disabled_prev_q;
  logic [NUM_ERRORS-1:0] irq_en_prev_q;
  logic [NUM_ERRORS-1:0] status_prev_q;
  logic                  irq_expected_q;

  logic                  completes;

  assign completes = psel && penable && pready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
      valid_q        <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
      valid_q        <= out_of_reset_q;
    end
    refused_q        <= completes && pwrite && pslverr;
    accepted_write_q <= completes && pwrite && !pslverr;
    shadow_prev_q    <= shadow_q;
    active_prev_q    <= active;
    rank_en_prev_q   <= rank_en_q;
    pending_prev_q   <= pending_q;
    load_prev_q      <= commit_load;
    disabled_prev_q  <= disabled;
    irq_en_prev_q    <= irq_en_q;
    status_prev_q    <= status_q;
    irq_expected_q   <= |(status_q & irq_en_q);
  end

  logic                  nothing_written;
  logic [NUM_ERRORS-1:0] status_cleared;

  assign status_cleared = status_prev_q & ~status_q;
  assign nothing_written = (shadow_q == shadow_prev_q)
                        && (rank_en_q == rank_en_prev_q)
                        && (irq_en_q == irq_en_prev_q)
                        && (status_cleared == '0)
                        && ((pending_q & ~pending_prev_q) == '0);

  // ---------------------------------------------------------------------------
  // Legal configuration
  // ---------------------------------------------------------------------------
  // Refresh rule in the arithmetic of the interface specification, section 8.3
  function automatic logic refresh_rule(input cfg_t c);
    int widest;
    widest = int'(c.trfc_ab);
    if (int'(c.trfm_ab) > widest) widest = int'(c.trfm_ab);
    if (int'(c.trfm_sb) > widest) widest = int'(c.trfm_sb);
    if (int'(c.tvrr) > widest) widest = int'(c.tvrr);
    return (int'(c.trefi) >= 512 * (widest + 384))
        && (!c.ref_per_bank || (int'(c.trefi) >= 512 * (4 * int'(c.trfc_sb) + 1536)));
  endfunction

  function automatic logic cfg_legal(input cfg_t c);
    return (c.trefi >= TREFI_MIN)
        && refresh_rule(c)
        && (c.trfc_ab >= WINDOW_MIN) && (c.trfc_sb >= WINDOW_MIN)
        && (c.trfm_ab >= WINDOW_MIN) && (c.trfm_sb >= WINDOW_MIN)
        && (c.tvrr >= WINDOW_MIN)
        && (int'(c.postpone_max) >= POSTPONE_MAX_MIN)
        && (int'(c.postpone_max) <= POSTPONE_MAX_MAX)
        && (int'(c.pullin_max) >= 1)
        && (int'(c.pullin_max) <= PULLIN_MAX_MAX)
        && (int'(c.force_level) >= 1)
        && (int'(c.force_level) <= 4 * int'(c.postpone_max) - 4)
        && !(c.ref_per_bank && c.rfm_all_bank)
        && (TRACKER_EN || !c.trk_en)
        && (int'(c.raa_imt) >= 1)
        && (c.raa_mmt > c.raa_imt)
        && (int'(c.trk_period) >= TRK_PERIOD_MIN)
        && (int'(c.blast_radius) >= RADIUS_MIN)
        && (int'(c.blast_radius) <= RADIUS_MAX)
        && (c.row_max != '0);
  endfunction

  // ---------------------------------------------------------------------------
  // Requester protocol
  // ---------------------------------------------------------------------------
  logic [APB_ADDR_WIDTH+APB_DATA_WIDTH+APB_DATA_WIDTH/8:0] request;

  assign request = {paddr, pwrite, pwdata, pstrb};

  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(request));

  a_wait_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready |=> $stable(
      request
  ));

  a_wait_held :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready |=> psel && penable);

  // ---------------------------------------------------------------------------
  // Completer handshake
  // ---------------------------------------------------------------------------
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  a_irq_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !irq);

  a_ready_low_after_reset :
  assert property (@(posedge clk) rst_n && !out_of_reset_q |-> !pready);

  a_zero_wait :
  assert property (@(posedge clk) rst_n && out_of_reset_q |-> pready);

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable);

  a_read_data_in_read_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(psel && penable && !pwrite) |-> prdata == '0);

  // ---------------------------------------------------------------------------
  // Refused writes and the shadow set
  // ---------------------------------------------------------------------------
  a_refused_write_no_change :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q && refused_q |-> nothing_written);

  a_shadow_stable_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_q && (shadow_q != shadow_prev_q) |-> pending_prev_q == '0);

  a_shadow_legal :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_legal(shadow_q));

  a_status_clear_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_q && (status_cleared != '0) |-> accepted_write_q);

  a_irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q |-> irq == irq_expected_q);

  // ---------------------------------------------------------------------------
  // Active copies
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    a_disabled_follows_shadow :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid_q && disabled_prev_q[r] |-> active[r] == shadow_prev_q);

    a_load_takes_shadow :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid_q && load_prev_q[r] |-> (active[r] == shadow_prev_q) && !pending_q[r]);

    a_active_changes_only_on_load :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid_q && (active[r] != active_prev_q[r]) |-> load_prev_q[r] || disabled_prev_q[r]);

    a_active_legal :
    assert property (@(posedge clk) disable iff (!rst_n) cfg_legal(active[r]));

    a_pending_only_enabled :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid_q && pending_q[r] |-> !disabled_prev_q[r]);
  end

endmodule

bind crn_regs crn_regs_sva #(
    .TRACKER_EN(TRACKER_EN)
) u_crn_regs_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .psel       (psel),
    .penable    (penable),
    .pwrite     (pwrite),
    .paddr      (paddr),
    .pwdata     (pwdata),
    .pstrb      (pstrb),
    .prdata     (prdata),
    .pready     (pready),
    .pslverr    (pslverr),
    .irq        (irq),
    .shadow_q   (shadow_q),
    .active_q   (active_q),
    .rank_en_q  (rank_en_q),
    .pending_q  (pending_q),
    .commit_load(commit_load),
    .irq_en_q   (irq_en_q),
    .status_q   (status_q),
    .state      (rank.state)
);
