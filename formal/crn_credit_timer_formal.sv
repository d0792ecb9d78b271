// =============================================================================
// crn_credit_timer_formal.sv : proof harness of the credit timer
// =============================================================================

module crn_credit_timer_formal
  import crn_pkg::*;
#(
    parameter bit RESPONSIVE   = 1'b0,
    parameter bit SELF_REFRESH = 1'b0,
    parameter bit PER_BANK     = 1'b0,
    parameter int DEADLINE     = T_URGENT_MAX + 8,
    parameter int TREFI_LOW    = int'(TREFI_MIN),
    parameter int TREFI_SPAN   = 'h100
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      rate_2x,
    input logic                                      sr_req,
    input logic                                      rank_en,
    input logic                                      load,
    input logic [ TREFI_WIDTH-1:0]                   shadow_trefi,
    input logic [ROUNDS_WIDTH-1:0]                   shadow_postpone,
    input logic [ROUNDS_WIDTH-1:0]                   shadow_pullin,
    input logic [ FORCE_WIDTH-1:0]                   shadow_force,
    input logic [             4:0][WINDOW_WIDTH-1:0] shadow_windows,
    input logic                                      ev_valid,
    input cmd_e                                      ev_cmd,
    input logic [  RANK_WIDTH-1:0]                   ev_rank,
    input logic [       BANKS-1:0]                   ev_banks,
    input logic                                      req_valid,
    input logic [  RANK_WIDTH-1:0]                   req_rank,
    input logic [REFRESH_SETS-1:0]                   round_done,
    input logic                                      window_open
);

  localparam int ACC_WIDTH = TREFI_WIDTH;
  localparam logic [ROUNDS_WIDTH-1:0] POSTPONE_MIN = ROUNDS_WIDTH'(POSTPONE_MAX_MIN);
  localparam logic [ROUNDS_WIDTH-1:0] POSTPONE_TOP = ROUNDS_WIDTH'(POSTPONE_MAX_MAX);
  localparam int WIDE = ACC_WIDTH + 2;
  localparam int LEDGER_WIDTH = OWED_WIDTH + 4;
  localparam int WAIT_WIDTH = $clog2(DEADLINE + 2);
  localparam int HOLD_WIDTH = $clog2((1 << WINDOW_WIDTH) + URGENT_BUDGET);
  localparam int EARLY_WIDTH = 3;
  localparam logic [WIDE-1:0] STEP_1X = WIDE'(4 << FRAC_BITS);
  localparam logic [WIDE-1:0] STEP_2X = WIDE'(8 << FRAC_BITS);
  localparam logic signed [LEDGER_WIDTH-1:0] OWED_TOP = LEDGER_WIDTH'((1 << (OWED_WIDTH - 1)) - 1);
  localparam logic signed [LEDGER_WIDTH-1:0] OWED_BOTTOM = -LEDGER_WIDTH'(1 << (OWED_WIDTH - 1));

  // ---------------------------------------------------------------------------
  // Unit under proof, rank 0
  // ---------------------------------------------------------------------------
  crn_cfg_if cfg_bus ();
  crn_rank_if rank_bus ();
  crn_issue_if issue_bus ();
  crn_block_if block_bus ();
  crn_err_if err_bus ();
  logic                                      sr_ack;

  logic [ TREFI_WIDTH-1:0]                   trefi;
  logic [ROUNDS_WIDTH-1:0]                   postpone_max;
  logic [ROUNDS_WIDTH-1:0]                   pullin_max;
  logic [ FORCE_WIDTH-1:0]                   force_level;
  logic [             4:0][WINDOW_WIDTH-1:0] windows;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      cfg_bus.active[r] = CFG_RESET;
    end
    cfg_bus.active[0].trefi        = trefi;
    cfg_bus.active[0].postpone_max = postpone_max;
    cfg_bus.active[0].pullin_max   = pullin_max;
    cfg_bus.active[0].force_level  = force_level;
    cfg_bus.active[0].trfc_ab      = windows[0];
    cfg_bus.active[0].trfc_sb      = windows[1];
    cfg_bus.active[0].trfm_ab      = windows[2];
    cfg_bus.active[0].trfm_sb      = windows[3];
    cfg_bus.active[0].tvrr         = windows[4];
  end

  assign cfg_bus.load          = {{(NUM_RANKS - 1) {1'b0}}, load};
  assign cfg_bus.rank_en       = {{(NUM_RANKS - 1) {1'b0}}, rank_en};
  assign cfg_bus.shadow_trefi  = shadow_trefi;
  assign cfg_bus.shadow_mmt    = '0;
  assign cfg_bus.commit_wanted = '0;
  assign rank_bus.round_done   = {{(NUM_RANKS - 1) * REFRESH_SETS{1'b0}}, round_done};
  assign rank_bus.forced       = '0;
  assign rank_bus.window_open  = {{(NUM_RANKS - 1) {1'b0}}, window_open};
  assign issue_bus.hs          = 1'b0;
  assign issue_bus.ev_valid    = ev_valid;
  assign issue_bus.ev_cmd      = ev_cmd;
  assign issue_bus.ev_rank     = ev_rank;
  assign issue_bus.ev_banks    = ev_banks;
  assign issue_bus.ev_row      = '0;
  assign issue_bus.req_valid   = req_valid;
  assign issue_bus.req_urgent  = 1'b0;
  assign issue_bus.req_cmd     = CMD_REFAB;
  assign issue_bus.req_rank    = req_rank;
  assign issue_bus.req_banks   = '0;
  assign issue_bus.req_row     = '0;

  crn_credit_timer #(
      .RANK(0)
  ) u_timer (
      .clk    (clk),
      .rst_n  (rst_n),
      .rate_2x(rate_2x),
      .sr_req (sr_req),
      .sr_ack (sr_ack),
      .cfg    (cfg_bus.unit),
      .rank   (rank_bus.timer),
      .issue  (issue_bus.sink),
      .block  (block_bus.timer),
      .err    (err_bus.timer)
  );

  rank_state_e                  state;
  logic signed [OWED_WIDTH-1:0] owed;
  logic                         earn;
  logic                         running;
  logic                         idle;

  assign state   = rank_bus.state[0];
  assign owed    = rank_bus.owed[0];
  assign earn    = rank_bus.earn[0];
  assign running = (state == RANK_ACTIVE) || (state == RANK_SETTLING);
  assign idle    = (state == RANK_DISABLED) || (state == RANK_OPENING);

  // ---------------------------------------------------------------------------
  // Active set
  // ---------------------------------------------------------------------------
  // As the register unit keeps it: the shadow set is loaded on a commit load
  // and in every DISABLED cycle, and here also in reset
  always_ff @(posedge clk) begin
    if (!rst_n || load || (state == RANK_DISABLED)) begin
      trefi        <= shadow_trefi;
      postpone_max <= shadow_postpone;
      pullin_max   <= shadow_pullin;
      force_level  <= shadow_force;
      windows      <= shadow_windows;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Reset first. Shadow fields stay in their legal ranges. A load comes only
  // for a rank that is not DISABLED (section 8.1 of the interface
  // specification). An issue event of rank 0 follows a request of rank 0 in
  // the cycle before and comes only while the rank runs, as the arbiter and
  // the settle rule give.
  logic init_q = 1'b1;
  logic req_mine_q;
  logic ev_mine;

  assign ev_mine = ev_valid && (ev_rank == '0);

  always_ff @(posedge clk) begin
    init_q     <= 1'b0;
    req_mine_q <= req_valid && (req_rank == '0);
  end

  always_comb begin
    if (init_q) begin
      m_reset_first : assume (!rst_n);
    end
    m_trefi_legal : assume (shadow_trefi >= TREFI_WIDTH'(TREFI_LOW));
    m_postpone_legal :
    assume ((shadow_postpone >= POSTPONE_MIN) && (shadow_postpone <= POSTPONE_TOP));
    m_pullin_legal :
    assume ((shadow_pullin >= 1) && (shadow_pullin <= ROUNDS_WIDTH'(PULLIN_MAX_MAX)));
    m_force_legal :
    assume ((shadow_force >= 1) && (int'(shadow_force) + 4 <= int'(shadow_postpone) * 4));
    m_cmd_legal : assume (ev_cmd <= CMD_VRR);
    if (!init_q) begin
      m_event_after_request : assume (!ev_mine || (req_mine_q && running));
      m_load_enabled : assume (!load || (state != RANK_DISABLED));
    end
  end

  for (genvar w = 0; w < 5; w++) begin : g_window
    always_comb begin
      m_window_legal : assume (shadow_windows[w] >= WINDOW_MIN);
    end
  end

  // ---------------------------------------------------------------------------
  // Slots of the issue event
  // ---------------------------------------------------------------------------
  logic [2:0] slots;

  always_comb begin
    slots = 3'd0;
    if (ev_mine && (ev_cmd == CMD_REFAB)) begin
      slots = 3'd4;
    end else if (ev_mine && (ev_cmd == CMD_REFSB)) begin
      slots = 3'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Hold and TREFI in force
  // ---------------------------------------------------------------------------
  // The hold counts the cycles left from this cycle. A load starts or
  // lengthens it to W + 384 cycles from the next, W the widest window of the
  // replaced set, and keeps the largest TREFI replaced since it began. A
  // rank that is DISABLED or OPENING has no hold.
  logic [  HOLD_WIDTH-1:0] hold;
  logic [  HOLD_WIDTH-1:0] hold_pre_q;
  logic [  HOLD_WIDTH-1:0] hold_rest;
  logic [  HOLD_WIDTH-1:0] hold_length;
  logic [  HOLD_WIDTH-1:0] hold_next;
  logic [ TREFI_WIDTH-1:0] held;
  logic [ TREFI_WIDTH-1:0] held_pre_q;
  logic [ TREFI_WIDTH-1:0] held_next;
  logic [ TREFI_WIDTH-1:0] in_force;
  logic [WINDOW_WIDTH-1:0] widest;
  logic                    holding;

  always_comb begin
    widest = windows[0];
    for (int w = 1; w < 5; w++) begin
      if (windows[w] > widest) begin
        widest = windows[w];
      end
    end
    hold_length = HOLD_WIDTH'(widest) + HOLD_WIDTH'(URGENT_BUDGET);

    hold        = idle ? '0 : hold_pre_q;
    held        = held_pre_q;
    holding     = (hold != '0);
    in_force    = (holding && (held > trefi)) ? held : trefi;
    hold_rest   = holding ? hold - HOLD_WIDTH'(1) : '0;
    hold_next   = hold_rest;
    held_next   = held;
    if (load) begin
      hold_next = (hold_length > hold_rest) ? hold_length : hold_rest;
      held_next = (holding && (held > trefi)) ? held : trefi;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_pre_q <= '0;
      held_pre_q <= '0;
    end else begin
      hold_pre_q <= hold_next;
      held_pre_q <= held_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Phase and balance model
  // ---------------------------------------------------------------------------
  // The model advances from what it saw in the cycle before and the state
  // of this cycle, so it needs none of the timer's next-state terms. The
  // phase adds 4.0 or 8.0 in each running cycle and gives up the TREFI in
  // force for every slot, across rate changes and loads alike. A phase at or
  // above the TREFI in force earns one slot and restarts from zero.
  logic        [        WIDE-1:0] step;
  logic        [        WIDE-1:0] phase;
  logic        [        WIDE-1:0] phase_next;
  logic        [        WIDE-1:0] phase_pre_q;
  logic                           earn_model;
  logic                           surplus;
  logic signed [LEDGER_WIDTH-1:0] ledger;
  logic signed [LEDGER_WIDTH-1:0] ledger_sum;
  logic signed [LEDGER_WIDTH-1:0] ledger_next;
  logic signed [LEDGER_WIDTH-1:0] ledger_pre_q;
  logic        [ FORCE_WIDTH-1:0] force_level_q;
  rank_state_e                    state_q;
  logic                           opened;
  logic                           holding_q;
  logic        [ TREFI_WIDTH-1:0] in_force_q;
  logic                           dropped;
  logic                           dropped_q;
  logic                           surplus_q;

  assign step   = rate_2x ? STEP_2X : STEP_1X;
  assign opened = (state_q == RANK_OPENING) && (state == RANK_ACTIVE);

  always_comb begin
    if (idle || opened) begin
      phase = '0;
    end else begin
      phase = phase_pre_q;
    end
    earn_model = running && (phase + step >= WIDE'(in_force));
    surplus    = running && (phase >= WIDE'(in_force));
    phase_next = phase;
    if (surplus) begin
      phase_next = '0;
    end else if (running) begin
      phase_next = phase + step - (earn_model ? WIDE'(in_force) : '0);
    end

    // Only a hold that ends above a lower TREFI leaves the phase at or above
    // the TREFI in force, until the next running cycle
    dropped = dropped_q || (holding_q && !holding && (in_force < in_force_q));

    if (idle) begin
      ledger = '0;
    end else if (opened) begin
      ledger = LEDGER_WIDTH'(force_level_q);
    end else begin
      ledger = ledger_pre_q;
    end
    ledger_sum = ledger + LEDGER_WIDTH'(earn) - LEDGER_WIDTH'(slots);
    if (ledger_sum > OWED_TOP) begin
      ledger_next = OWED_TOP;
    end else if (ledger_sum < OWED_BOTTOM) begin
      ledger_next = OWED_BOTTOM;
    end else begin
      ledger_next = ledger_sum;
    end
  end

  always_ff @(posedge clk) begin
    state_q       <= state;
    force_level_q <= force_level;
    phase_pre_q   <= phase_next;
    ledger_pre_q  <= ledger_next;
    holding_q     <= holding;
    in_force_q    <= in_force;
    dropped_q     <= dropped && !running && !idle;
    surplus_q     <= surplus;
  end

  // ---------------------------------------------------------------------------
  // Free environment properties
  // ---------------------------------------------------------------------------
  logic check;

  assign check = !init_q;

  always_comb begin
    if (check) begin
      // Phase conserved across rate changes and loads
      a_phase_exact : assert (WIDE'(u_timer.acc_q) == phase);

      // A slot is earned exactly when the phase reaches the TREFI in force
      a_earn_exact : assert (earn == earn_model);

      // At most one slot per cycle: no backlog left behind, except by the
      // end of a hold above a lower TREFI
      a_no_backlog : assert (idle || dropped || (phase < WIDE'(in_force)));

      // That backlog earns one slot and restarts the phase from zero
      a_surplus_earn : assert (!surplus || earn);
      a_surplus_restart : assert (!surplus_q || (u_timer.acc_q == '0));

      // The hold of the unit is the hold of the specification
      a_hold_exact : assert ((u_timer.hold_count_q != '0) == holding);

      // Earned equals issued plus owed, within the register bounds
      a_credit_conserved : assert (owed == ledger[OWED_WIDTH-1:0]);

      // Helper lemmas for the induction step
      l_hold_count : assert (u_timer.hold_count_q == hold);
      l_held : assert (!holding || (u_timer.held_q == held));
      l_in_force : assert ((state == RANK_DISABLED) || (u_timer.force_q == in_force));
      l_trefi_legal :
      assert ((trefi >= TREFI_WIDTH'(TREFI_LOW)) && (!holding || (held >= TREFI_WIDTH'(TREFI_LOW))));
    end
  end

  // Reachability: a slot earned in the cycle after a rate switch, a refresh
  // accounted with a slot earned, a load in a hold that lengthens it and,
  // where TREFI can change, one that raises it
  logic rate_q;

  always_ff @(posedge clk) begin
    rate_q <= rate_2x;
  end

  always_comb begin
    if (check) begin
      c_switch_earn : cover (running && earn && (rate_2x != rate_q) && (phase != '0));
      c_refresh_and_earn :
      cover (earn && (slots == (PER_BANK ? 3'd1 : 3'd4)) && (state == RANK_ACTIVE));
      c_hold_lengthened : cover (running && load && holding && (hold_length > hold_rest));
    end
  end

  if (!RESPONSIVE || (TREFI_SPAN != 0)) begin : g_cover_raise
    always_comb begin
      if (check) begin
        c_hold_raised : cover (running && load && holding && (shadow_trefi > in_force));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Responsive environment
  // ---------------------------------------------------------------------------
  // Limits held from reset, and loads that change TREFI within TREFI_SPAN
  // and the windows in any cycle. The rank is refreshed within DEADLINE
  // cycles of turning forced, and no pull-in passes PULLIN_MAX. All-bank
  // refresh without self-refresh by default. With SELF_REFRESH the power
  // manager requests and drops self-refresh freely, and a SETTLING rank with
  // a positive balance counts as forced. With PER_BANK every refresh is a
  // REFsb of one whole set, and a REFsb while the rank is forced is for a set
  // of the largest age, as the sequencer's forced choice gives.
  if (RESPONSIVE) begin : g_responsive
    logic        [  WAIT_WIDTH-1:0] wait_q;
    logic                           forced;
    logic signed [LEDGER_WIDTH-1:0] owed_wide;
    logic signed [LEDGER_WIDTH-1:0] owed_high;
    logic signed [LEDGER_WIDTH-1:0] owed_low;
    logic        [     AGE_WIDTH:0] gap_limit;
    logic        [     AGE_WIDTH:0] force_age;
    logic                           age_forced;
    logic                           age_over;
    logic                           settle_work;
    logic signed [LEDGER_WIDTH-1:0] slots_wide;
    logic        [   SET_WIDTH-1:0] ev_set;
    logic                           ev_oldest;
    logic                           pressed;
    logic                           over;
    logic        [ EARLY_WIDTH-1:0] early_q;
    logic signed [LEDGER_WIDTH-1:0] early_wide;
    logic        [     AGE_WIDTH:0] age_limit;
    logic                           age_past;

    always_comb begin
      owed_wide = LEDGER_WIDTH'(owed);
      owed_high = LEDGER_WIDTH'(postpone_max) * LEDGER_WIDTH'(SLOTS_PER_ROUND);
      owed_low = -(LEDGER_WIDTH'(pullin_max) * LEDGER_WIDTH'(SLOTS_PER_ROUND));
      gap_limit  = (AGE_WIDTH + 1)'(postpone_max) * (AGE_WIDTH + 1)'(SLOTS_PER_ROUND)
          + (AGE_WIDTH + 1)'(SLOTS_PER_ROUND);
      force_age = (AGE_WIDTH + 1)'(force_level) + (AGE_WIDTH + 1)'(SLOTS_PER_ROUND);
      age_limit = gap_limit + (AGE_WIDTH + 1)'(early_q);
      age_forced = 1'b0;
      age_over = 1'b0;
      age_past = 1'b0;
      for (int s = 0; s < REFRESH_SETS; s++) begin
        age_forced |= {1'b0, rank_bus.age[0][s]} >= force_age;
        age_over |= {1'b0, rank_bus.age[0][s]} > gap_limit;
        age_past |= {1'b0, rank_bus.age[0][s]} > age_limit;
      end
      pressed = (owed_wide >= LEDGER_WIDTH'(force_level)) || age_forced;
      over = (owed_wide > owed_high) || age_over;
      slots_wide = LEDGER_WIDTH'(slots);
      early_wide = LEDGER_WIDTH'(early_q);
      settle_work = SELF_REFRESH && (state == RANK_SETTLING) && (owed_wide > 0);
      forced = running && ((owed_wide >= LEDGER_WIDTH'(force_level)) || age_forced || settle_work);

      ev_set = '0;
      for (int s = REFRESH_SETS - 1; s >= 0; s--) begin
        if (ev_banks[s]) begin
          ev_set = SET_WIDTH'(s);
        end
      end
      ev_oldest = 1'b1;
      for (int s = 0; s < REFRESH_SETS; s++) begin
        if (rank_bus.age[0][s] > rank_bus.age[0][ev_set]) begin
          ev_oldest = 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !forced || ev_mine) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    // Slots that the end of a hold adds early, each allowed above the limits
    // until the rank is no longer forced (section 6.2 of the interface
    // specification)
    always_ff @(posedge clk) begin
      if (!rst_n || idle) begin
        early_q <= '0;
      end else if (surplus) begin
        early_q <= (early_q == '1) ? early_q : early_q + 1'b1;
      end else if (!pressed && !over) begin
        early_q <= '0;
      end
    end

    logic [ROUNDS_WIDTH-1:0] postpone_prev_q;
    logic [ROUNDS_WIDTH-1:0] pullin_prev_q;
    logic [ FORCE_WIDTH-1:0] force_prev_q;
    logic                    config_held;

    always_ff @(posedge clk) begin
      postpone_prev_q <= shadow_postpone;
      pullin_prev_q   <= shadow_pullin;
      force_prev_q    <= shadow_force;
    end

    assign config_held = (shadow_postpone == postpone_prev_q) && (shadow_pullin == pullin_prev_q)
        && (shadow_force == force_prev_q);

    always_comb begin
      m_enabled : assume (rank_en && (SELF_REFRESH || !sr_req));
      m_pullin_limit : assume (!ev_mine || (owed_wide - slots_wide >= owed_low));
      m_deadline : assume (wait_q < WAIT_WIDTH'(DEADLINE));
      m_trefi_small : assume (shadow_trefi <= TREFI_WIDTH'(TREFI_LOW + TREFI_SPAN));
      if (SELF_REFRESH) begin
        m_round_empty : assume (round_done == '0);
      end
      if (PER_BANK) begin
        m_per_bank :
        assume (!ev_mine || ((ev_cmd == CMD_REFSB) && (ev_banks == set_banks(ev_set))));
        m_forced_oldest : assume (!ev_mine || !forced || ev_oldest);
      end else begin
        m_all_bank : assume (!ev_mine || (ev_cmd == CMD_REFAB));
      end
      if (!init_q) begin
        m_config_held : assume (config_held);
      end
    end

    always_comb begin
      if (check) begin
        l_trefi_small :
        assert ((trefi <= TREFI_WIDTH'(TREFI_LOW + TREFI_SPAN))
                                && (held <= TREFI_WIDTH'(TREFI_LOW + TREFI_SPAN)));
        a_owed_upper : assert (owed_wide <= owed_high + early_wide);
        a_owed_lower : assert (owed_wide >= owed_low);
        a_age_gap : assert (!age_past);
        a_no_late : assert (!err_bus.late_refresh[0] || (early_q != '0));
        // Reachability: postponed, fully pulled in, refreshed at the deadline
        c_postponed : cover (owed_wide > LEDGER_WIDTH'(force_level));
        c_pulled_in : cover (owed_wide == owed_low);
        c_deadline_refresh : cover (wait_q == WAIT_WIDTH'(DEADLINE - 1));
      end
    end

    // Reachability: a forced rank that loads a lower TREFI
    if (TREFI_SPAN != 0) begin : g_cover_trefi
      always_comb begin
        if (check) begin
          c_load_lower : cover (forced && load && (shadow_trefi < in_force));
        end
      end
    end

    // Reachability: self-refresh entered and left with credit owed, and a
    // forced REFsb while another set is as old
    if (SELF_REFRESH) begin : g_cover_sr
      logic left_sr_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          left_sr_q <= 1'b0;
        end else if ((state_q == RANK_SELF_REFRESH) && (state == RANK_ACTIVE)) begin
          left_sr_q <= 1'b1;
        end
      end

      always_comb begin
        if (check) begin
          c_settling_forced : cover (settle_work && ev_mine);
          c_back_and_forced :
          cover (left_sr_q && forced && (owed_wide >= LEDGER_WIDTH'(force_level)));
        end
      end
    end

    if (PER_BANK) begin : g_cover_pb
      always_comb begin
        if (check) begin
          c_forced_set : cover (ev_mine && forced && age_forced);
        end
      end
    end
  end

endmodule
