// =============================================================================
// crn_credit_timer.sv : per-rank refresh credit and rank life cycle
// =============================================================================

module crn_credit_timer
  import crn_pkg::*;
#(
    parameter int RANK = 0
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              rate_2x,
    input  logic              sr_req,
    output logic              sr_ack,
           crn_cfg_if.unit    cfg,
           crn_rank_if.timer  rank,
           crn_issue_if.sink  issue,
           crn_block_if.timer block,
           crn_err_if.timer   err
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int ACC_WIDTH = TREFI_WIDTH;
  localparam int SUM_WIDTH = OWED_WIDTH + 2;
  localparam int SINCE_WIDTH = $clog2(SLOTS_PER_ROUND + 1);
  localparam int NUM_WINDOWS = 5;

  localparam logic [ACC_WIDTH-1:0] STEP_1X = ACC_WIDTH'(REFRESH_SETS << FRAC_BITS);
  localparam logic [ACC_WIDTH-1:0] STEP_2X = ACC_WIDTH'((2 * REFRESH_SETS) << FRAC_BITS);
  localparam logic signed [SUM_WIDTH-1:0] OWED_HIGH = SUM_WIDTH'((1 << (OWED_WIDTH - 1)) - 1);
  localparam logic signed [SUM_WIDTH-1:0] OWED_LOW = -SUM_WIDTH'(1 << (OWED_WIDTH - 1));
  localparam logic [AGE_WIDTH-1:0] AGE_TOP = '1;
  localparam logic [SINCE_WIDTH-1:0] REENTRY_SLOTS = SINCE_WIDTH'(SLOTS_PER_ROUND);
  localparam logic [RANK_WIDTH-1:0] MY_RANK = RANK_WIDTH'(RANK);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  rank_state_e                    state_q;
  rank_state_e                    state_next;
  logic        [WINDOW_WIDTH-1:0] open_count_q;
  logic                           from_disabled_q;
  logic                           sr_ack_q;
  logic        [   ACC_WIDTH-1:0] acc_q;
  logic signed [  OWED_WIDTH-1:0] owed_q;
  logic        [   AGE_WIDTH-1:0] age_q           [REFRESH_SETS];
  logic        [ SINCE_WIDTH-1:0] since_q;
  logic                           over_q;

  logic        [ TREFI_WIDTH-1:0] trefi;
  logic        [ FORCE_WIDTH-1:0] force_level;
  logic        [ROUNDS_WIDTH-1:0] postpone_max;
  logic                           enabled;

  assign trefi        = cfg.active[RANK].trefi;
  assign force_level  = cfg.active[RANK].force_level;
  assign postpone_max = cfg.active[RANK].postpone_max;
  assign enabled      = cfg.rank_en[RANK];

  // ---------------------------------------------------------------------------
  // Issue event of this rank
  // ---------------------------------------------------------------------------
  logic                    ev_mine;
  logic [             2:0] ev_slots;
  logic [REFRESH_SETS-1:0] ev_covers;

  always_comb begin
    ev_mine   = issue.ev_valid && (issue.ev_rank == MY_RANK);
    ev_slots  = ev_mine ? refresh_slots(issue.ev_cmd) : 3'd0;
    ev_covers = '0;
    if (ev_mine && (issue.ev_cmd == CMD_REFAB)) begin
      ev_covers = '1;
    end else if (ev_mine && (issue.ev_cmd == CMD_REFSB)) begin
      // Lowest bank of the mask names the set
      for (int s = REFRESH_SETS - 1; s >= 0; s--) begin
        if (issue.ev_banks[s]) begin
          ev_covers = REFRESH_SETS'(1) << s;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Opening length
  // ---------------------------------------------------------------------------
  logic [WINDOW_WIDTH-1:0] windows     [NUM_WINDOWS];
  logic [ NUM_WINDOWS-1:0] widest;
  logic [WINDOW_WIDTH-1:0] open_length;

  assign windows[0] = cfg.active[RANK].trfc_ab;
  assign windows[1] = cfg.active[RANK].trfc_sb;
  assign windows[2] = cfg.active[RANK].trfm_ab;
  assign windows[3] = cfg.active[RANK].trfm_sb;
  assign windows[4] = cfg.active[RANK].tvrr;

  // Every window is compared with every other in parallel, because a chain
  // of compares misses the clock. Equal widest windows OR together safely.
  always_comb begin
    open_length = '0;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      widest[w] = 1'b1;
      for (int v = 0; v < NUM_WINDOWS; v++) begin
        if (windows[v] > windows[w]) begin
          widest[w] = 1'b0;
        end
      end
      if (widest[w]) begin
        open_length = open_length | windows[w];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Settle condition
  // ---------------------------------------------------------------------------
  logic settled;
  logic reentry_ok;

  assign settled = (owed_q <= 0)
                && (rank.round_done[RANK] == '0)
                && !(issue.req_valid && (issue.req_rank == MY_RANK))
                && !ev_mine
                && !rank.window_open[RANK];

  assign reentry_ok = (since_q >= REENTRY_SLOTS);

  // ---------------------------------------------------------------------------
  // Life cycle
  // ---------------------------------------------------------------------------
  always_comb begin
    state_next = state_q;
    case (state_q)
      RANK_DISABLED: begin
        if (enabled) begin
          state_next = sr_ack_q ? RANK_SELF_REFRESH : RANK_OPENING;
        end
      end

      RANK_OPENING: begin
        if (!enabled) begin
          state_next = RANK_DISABLED;
        end else if (open_count_q == '0) begin
          state_next = RANK_ACTIVE;
        end
      end

      RANK_ACTIVE: begin
        if (!enabled || (sr_req && reentry_ok)) begin
          state_next = RANK_SETTLING;
        end
      end

      RANK_SETTLING: begin
        if (enabled && !sr_req) begin
          state_next = RANK_ACTIVE;
        end else if (settled) begin
          state_next = enabled ? RANK_SELF_REFRESH : RANK_DISABLED;
        end
      end

      RANK_SELF_REFRESH: begin
        if (!sr_req) begin
          if (!enabled) begin
            state_next = RANK_DISABLED;
          end else if (from_disabled_q) begin
            state_next = RANK_OPENING;
          end else begin
            state_next = RANK_ACTIVE;
          end
        end
      end

      default: state_next = RANK_DISABLED;
    endcase
  end

  logic opening_done;
  logic cleared_next;
  logic running;

  assign opening_done = (state_q == RANK_OPENING) && (state_next == RANK_ACTIVE);
  assign cleared_next = (state_next == RANK_DISABLED) || (state_next == RANK_OPENING);
  assign running      = (state_q == RANK_ACTIVE) || (state_q == RANK_SETTLING);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q         <= RANK_DISABLED;
      open_count_q    <= '0;
      from_disabled_q <= 1'b0;
      sr_ack_q        <= 1'b0;
    end else begin
      state_q <= state_next;

      if ((state_next == RANK_OPENING) && (state_q != RANK_OPENING)) begin
        open_count_q <= (open_length == '0) ? '0 : open_length - WINDOW_WIDTH'(1);
      end else if (open_count_q != '0) begin
        open_count_q <= open_count_q - WINDOW_WIDTH'(1);
      end

      if ((state_q == RANK_DISABLED) && (state_next == RANK_SELF_REFRESH)) begin
        from_disabled_q <= 1'b1;
      end else if (state_next != RANK_SELF_REFRESH) begin
        from_disabled_q <= 1'b0;
      end

      // A disabled rank mirrors the power manager
      sr_ack_q <= (state_next == RANK_DISABLED) ? sr_req : (state_next == RANK_SELF_REFRESH);
    end
  end

  // ---------------------------------------------------------------------------
  // TREFI in force
  // ---------------------------------------------------------------------------
  // Windows opened under a replaced set can hold refresh back after a load,
  // for at most that set's widest window, and a held-back refresh then waits
  // at most the urgent budget more. A load therefore starts a hold of that
  // length in which the largest TREFI replaced since the hold began stays in
  // force while it is above the active one, so a commit that lowers TREFI
  // takes effect once such a refresh has had the time that its set's refresh
  // rule gives it (interface specification, section 6.1).
  //
  // The TREFI in force is a register, so the accumulator compares with one
  // register as before. Its next value follows the register unit's active
  // copy, which takes the shadow TREFI on a load and in every DISABLED
  // cycle. Each candidate is compared from registers alone and the load,
  // which comes from the APB access phase, only selects.
  localparam int HOLD_WIDTH = $clog2((1 << WINDOW_WIDTH) + URGENT_BUDGET);
  localparam logic [HOLD_WIDTH-1:0] HOLD_BUDGET = HOLD_WIDTH'(URGENT_BUDGET);

  logic [ HOLD_WIDTH-1:0] hold_count_q;
  logic [ HOLD_WIDTH-1:0] hold_count_next;
  logic [TREFI_WIDTH-1:0] held_q;
  logic [TREFI_WIDTH-1:0] held_next;
  logic [TREFI_WIDTH-1:0] force_q;
  logic [TREFI_WIDTH-1:0] force_next;
  logic                   holding;
  logic [ HOLD_WIDTH-1:0] hold_left;
  logic [ HOLD_WIDTH-1:0] hold_length;
  logic [TREFI_WIDTH-1:0] held_on_load;
  logic [TREFI_WIDTH-1:0] force_on_load;
  logic [TREFI_WIDTH-1:0] force_kept;

  always_comb begin
    holding         = (hold_count_q != '0);
    hold_left       = holding ? hold_count_q - HOLD_WIDTH'(1) : '0;
    hold_length     = HOLD_WIDTH'(open_length) + HOLD_BUDGET;

    // In a hold the TREFI in force is already the larger of the two
    held_on_load    = holding ? force_q : trefi;
    force_on_load   = (held_on_load > cfg.shadow_trefi) ? held_on_load : cfg.shadow_trefi;
    force_kept      = ((hold_left != '0) && (held_q > trefi)) ? held_q : trefi;

    hold_count_next = hold_left;
    held_next       = held_q;
    force_next      = force_kept;
    if (state_q == RANK_DISABLED) begin
      hold_count_next = '0;
      force_next      = cfg.shadow_trefi;
    end else if (cleared_next) begin
      hold_count_next = '0;
      force_next      = cfg.load[RANK] ? cfg.shadow_trefi : trefi;
    end else if (cfg.load[RANK]) begin
      hold_count_next = (hold_left > hold_length) ? hold_left : hold_length;
      held_next       = held_on_load;
      force_next      = force_on_load;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_count_q <= '0;
      held_q       <= '0;
      force_q      <= CFG_RESET.trefi;
    end else begin
      hold_count_q <= hold_count_next;
      held_q       <= held_next;
      force_q      <= force_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Interval accumulator
  // ---------------------------------------------------------------------------
  // Both sums are formed in parallel and the sign of the wrapped one selects,
  // so the earn bit is a single carry chain from the registers. An
  // accumulator at or above the TREFI in force, which only the end of a hold
  // leaves, earns one slot and restarts from zero.
  logic [ACC_WIDTH-1:0] step;
  logic [ACC_WIDTH-1:0] acc_sum;
  logic [ACC_WIDTH+1:0] acc_wrap;
  logic                 surplus;
  logic                 earn;
  logic [ACC_WIDTH-1:0] acc_next;

  always_comb begin
    step     = rate_2x ? STEP_2X : STEP_1X;
    acc_sum  = acc_q + step;
    acc_wrap = {2'b00, acc_q} + {2'b00, step} - {2'b00, force_q};
    surplus  = (acc_q >= force_q);
    earn     = running && !acc_wrap[ACC_WIDTH+1];

    if (cleared_next || opening_done) begin
      acc_next = '0;
    end else if (!running) begin
      acc_next = acc_q;
    end else if (earn) begin
      acc_next = surplus ? '0 : acc_wrap[ACC_WIDTH-1:0];
    end else begin
      acc_next = acc_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Balance
  // ---------------------------------------------------------------------------
  // Both results are formed before the earn bit arrives, which then selects.
  function automatic logic signed [OWED_WIDTH-1:0] clamp_owed(
      input logic signed [SUM_WIDTH-1:0] value);
    clamp_owed = value[OWED_WIDTH-1:0];
    if (value > OWED_HIGH) begin
      clamp_owed = OWED_HIGH[OWED_WIDTH-1:0];
    end else if (value < OWED_LOW) begin
      clamp_owed = OWED_LOW[OWED_WIDTH-1:0];
    end
  endfunction

  logic signed [ SUM_WIDTH-1:0] issue_term;
  logic signed [ SUM_WIDTH-1:0] owed_kept;
  logic signed [ SUM_WIDTH-1:0] owed_earned;
  logic signed [OWED_WIDTH-1:0] owed_next;

  always_comb begin
    issue_term  = SUM_WIDTH'(ev_slots);
    owed_kept   = SUM_WIDTH'(owed_q) - issue_term;
    owed_earned = owed_kept + SUM_WIDTH'(1);

    if (cleared_next) begin
      owed_next = '0;
    end else if (opening_done) begin
      owed_next = OWED_WIDTH'(force_level);
    end else if (earn) begin
      owed_next = clamp_owed(owed_earned);
    end else begin
      owed_next = clamp_owed(owed_kept);
    end
  end

  // ---------------------------------------------------------------------------
  // Set ages
  // ---------------------------------------------------------------------------
  logic [AGE_WIDTH-1:0] age_next[REFRESH_SETS];

  always_comb begin
    for (int s = 0; s < REFRESH_SETS; s++) begin
      if (cleared_next) begin
        age_next[s] = '0;
      end else if (opening_done) begin
        age_next[s] = AGE_WIDTH'(force_level) + AGE_WIDTH'(SLOTS_PER_ROUND);
      end else if (ev_covers[s]) begin
        age_next[s] = AGE_WIDTH'(earn);
      end else if (age_q[s] == AGE_TOP) begin
        age_next[s] = AGE_TOP;
      end else begin
        age_next[s] = age_q[s] + AGE_WIDTH'(earn);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slots issued since the last exit
  // ---------------------------------------------------------------------------
  logic [SINCE_WIDTH-1:0] since_next;
  logic [  SINCE_WIDTH:0] since_sum;
  logic                   left_idle;

  assign left_idle = (state_next == RANK_ACTIVE)
                  && ((state_q == RANK_OPENING) || (state_q == RANK_SELF_REFRESH));

  always_comb begin
    since_sum = {1'b0, since_q} + (SINCE_WIDTH + 1)'(ev_slots);
    if (cleared_next || left_idle) begin
      since_next = '0;
    end else if (since_sum >= {1'b0, REENTRY_SLOTS}) begin
      since_next = REENTRY_SLOTS;
    end else begin
      since_next = since_sum[SINCE_WIDTH-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Credit registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_q   <= '0;
      owed_q  <= '0;
      since_q <= '0;
      for (int s = 0; s < REFRESH_SETS; s++) begin
        age_q[s] <= '0;
      end
    end else begin
      acc_q   <= acc_next;
      owed_q  <= owed_next;
      since_q <= since_next;
      for (int s = 0; s < REFRESH_SETS; s++) begin
        age_q[s] <= age_next[s];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Late refresh
  // ---------------------------------------------------------------------------
  logic signed [SUM_WIDTH-1:0] owed_limit;
  logic        [  AGE_WIDTH:0] gap_limit;
  logic                        over;

  always_comb begin
    owed_limit = SUM_WIDTH'(postpone_max) * SUM_WIDTH'(SLOTS_PER_ROUND);
    gap_limit  = (AGE_WIDTH + 1)'(postpone_max) * (AGE_WIDTH + 1)'(SLOTS_PER_ROUND)
               + (AGE_WIDTH + 1)'(SLOTS_PER_ROUND);
    over = (SUM_WIDTH'(owed_q) > owed_limit);
    for (int s = 0; s < REFRESH_SETS; s++) begin
      if ({1'b0, age_q[s]} > gap_limit) begin
        over = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      over_q <= 1'b0;
    end else begin
      over_q <= over;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign sr_ack                      = sr_ack_q;
  assign rank.state[RANK]            = state_q;
  assign rank.owed[RANK]             = owed_q;
  assign rank.earn[RANK]             = earn;
  assign block.rank_block_next[RANK] = (state_next != RANK_ACTIVE);
  assign err.late_refresh[RANK]      = over && !over_q;

  for (genvar s = 0; s < REFRESH_SETS; s++) begin : g_age
    assign rank.age[RANK][s] = age_q[s];
  end

endmodule
