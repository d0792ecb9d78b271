// =============================================================================
// crn_credit_timer_cover.sv : rank life cycle and credit cover points
// =============================================================================

module crn_credit_timer_cover
  import crn_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input rank_state_e                    state_q,
    input rank_state_e                    state_next,
    input logic                           enabled,
    input logic                           rate_2x,
    input logic                           sr_req,
    input logic                           sr_ack,
    input logic                           earn,
    input logic                           reentry_ok,
    input logic signed [OWED_WIDTH-1:0]   owed_q,
    input logic signed [OWED_WIDTH-1:0]   owed_next,
    input logic        [FORCE_WIDTH-1:0]  force_level,
    input logic        [TREFI_WIDTH-1:0]  trefi,
    input logic        [ AGE_WIDTH-1:0]   age_q      [REFRESH_SETS],
    input logic                           load,
    input logic                           cleared_next,
    input logic                           holding,
    input logic                           lengthens,
    input logic        [TREFI_WIDTH-1:0]  shadow_trefi,
    input logic                           surplus
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam logic [TREFI_WIDTH-1:0] TREFI_64MS = 24'h0E_A600;

  logic signed [OWED_WIDTH:0] level;
  logic                       age_forced;
  logic                       rate_q;
  logic                       sr_req_q;

  assign level = (OWED_WIDTH + 1)'(force_level);

  always_comb begin
    age_forced = 1'b0;
    for (int s = 0; s < REFRESH_SETS; s++) begin
      if ({1'b0, age_q[s]} >= (AGE_WIDTH + 1)'(force_level) + (AGE_WIDTH + 1)'(SLOTS_PER_ROUND)) begin
        age_forced = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    rate_q   <= rate_2x;
    sr_req_q <= sr_req;
  end

  // ---------------------------------------------------------------------------
  // Rank state transitions
  // ---------------------------------------------------------------------------
  c_rank_disabled_opening :
  cover property (state_q == RANK_DISABLED && state_next == RANK_OPENING);

  c_rank_disabled_self_refresh :
  cover property (state_q == RANK_DISABLED && state_next == RANK_SELF_REFRESH);

  c_rank_opening_disabled :
  cover property (state_q == RANK_OPENING && state_next == RANK_DISABLED);

  c_rank_opening_active :
  cover property (state_q == RANK_OPENING && state_next == RANK_ACTIVE);

  c_rank_active_settling_sr :
  cover property (state_q == RANK_ACTIVE && state_next == RANK_SETTLING && enabled);

  c_rank_active_settling_disable :
  cover property (state_q == RANK_ACTIVE && state_next == RANK_SETTLING && !enabled);

  c_rank_settling_active :
  cover property (state_q == RANK_SETTLING && state_next == RANK_ACTIVE);

  c_rank_settling_self_refresh :
  cover property (state_q == RANK_SETTLING && state_next == RANK_SELF_REFRESH);

  c_rank_settling_disabled :
  cover property (state_q == RANK_SETTLING && state_next == RANK_DISABLED);

  c_rank_self_refresh_active :
  cover property (state_q == RANK_SELF_REFRESH && state_next == RANK_ACTIVE);

  c_rank_self_refresh_opening :
  cover property (state_q == RANK_SELF_REFRESH && state_next == RANK_OPENING);

  c_rank_self_refresh_disabled :
  cover property (state_q == RANK_SELF_REFRESH && state_next == RANK_DISABLED);

  // ---------------------------------------------------------------------------
  // Corner cases of the requirements
  // ---------------------------------------------------------------------------
  // The new rate is applied in the cycle whose slot makes the rank forced
  c_rate_switch_forced :
  cover property (state_q == RANK_ACTIVE && (rate_2x != rate_q) && earn
                  && ((OWED_WIDTH + 1)'(owed_q) < level) && ((OWED_WIDTH + 1)'(owed_next) >= level));

  c_sr_full_credit :
  cover property (state_q == RANK_ACTIVE && sr_req && !sr_req_q
                  && ((OWED_WIDTH + 1)'(owed_q) >= level));

  // ---------------------------------------------------------------------------
  // Design review cases
  // ---------------------------------------------------------------------------
  c_dr5_reentry_wait :
  cover property (state_q == RANK_ACTIVE && enabled && sr_req && !reentry_ok);

  c_dr9_trefi_3750 :
  cover property (earn && (trefi == TREFI_64MS));

  c_rv3_enable_in_sr :
  cover property (state_q == RANK_DISABLED && enabled && sr_ack);

  c_rv4_age_forced :
  cover property (state_q == RANK_ACTIVE && age_forced && ((OWED_WIDTH + 1)'(owed_q) < level));

  // ---------------------------------------------------------------------------
  // Hold of the TREFI in force
  // ---------------------------------------------------------------------------
  c_hold_lengthened :
  cover property (load && !cleared_next && holding && lengthens);

  c_hold_raised :
  cover property (load && !cleared_next && holding && (shadow_trefi > trefi));

  // The accumulator left above a lower TREFI earns once and restarts
  c_hold_surplus :
  cover property (earn && surplus);

endmodule

bind crn_credit_timer crn_credit_timer_cover u_crn_credit_timer_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .state_q     (state_q),
    .state_next  (state_next),
    .enabled     (enabled),
    .rate_2x     (rate_2x),
    .sr_req      (sr_req),
    .sr_ack      (sr_ack_q),
    .earn        (earn),
    .reentry_ok  (reentry_ok),
    .owed_q      (owed_q),
    .owed_next   (owed_next),
    .force_level (force_level),
    .trefi       (trefi),
    .age_q       (age_q),
    .load        (cfg.load[RANK]),
    .cleared_next(cleared_next),
    .holding     (holding),
    .lengthens   (hold_length > hold_left),
    .shadow_trefi(cfg.shadow_trefi),
    .surplus     (surplus)
);
