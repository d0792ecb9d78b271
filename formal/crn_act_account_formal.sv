// =============================================================================
// crn_act_account_formal.sv : proof harness of the activation accounting
// =============================================================================

module crn_act_account_formal
  import crn_pkg::*;
#(
    parameter bit MMT_HELD   = 1'b0,
    parameter bit MMT_LOADED = 1'b0,
    parameter bit SPEC_RAISE = 1'b0,
    parameter int TRACKED    = 0
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [ NUM_RANKS-1:0][           2:0] rank_state,
    input logic [ NUM_RANKS-1:0][ RAA_WIDTH-1:0] raa_imt,
    input logic [ NUM_RANKS-1:0][ RAA_WIDTH-1:0] raa_mmt,
    input logic [ RAA_WIDTH-1:0]                 shadow_mmt,
    input logic                                  shadow_write,
    input logic [ RAA_WIDTH-1:0]                 shadow_value,
    input logic                                  commit,
    input logic [ NUM_RANKS-1:0][ RAA_WIDTH-1:0] ref_dec,
    input logic [ NUM_RANKS-1:0][ RAA_WIDTH-1:0] rfm_dec,
    input logic [ NUM_RANKS-1:0]                 ref_per_bank,
    input logic [ NUM_RANKS-1:0]                 rfm_all_bank,
    input logic [ ACT_LANES-1:0]                 act_valid,
    input logic [ ACT_LANES-1:0][RANK_WIDTH-1:0] act_rank,
    input logic [ ACT_LANES-1:0][BANK_WIDTH-1:0] act_bank,
    input logic                                  load,
    input logic [           2:0]                 load_cmd,
    input logic [RANK_WIDTH-1:0]                 load_rank,
    input logic [BANK_WIDTH-1:0]                 load_bank,
    input logic                                  req_ready
);

  localparam int GAP_WIDTH = $clog2(TRK_ACT_SPACING + 1);
  localparam int WIDE = RAA_WIDTH + 3;
  localparam int RAA_LIMIT = (1 << RAA_WIDTH) - 1;

  localparam logic [GAP_WIDTH-1:0] GAP_FULL = GAP_WIDTH'(TRK_ACT_SPACING);

  logic                      init_q = 1'b1;
  logic                      reset_q;
  logic [NUM_RANKS-1:0][2:0] state_q;
  logic [NUM_RANKS-1:0]      from_disabled_q;
  logic [NUM_RANKS-1:0]      busy_q;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  crn_cfg_if cfg_bus ();
  crn_rank_if rank_bus ();
  crn_act_if act_bus ();
  crn_issue_if issue_bus ();
  crn_cand_if cand_bus ();
  crn_block_if block_bus ();
  logic [TOTAL_BANKS-1:0] vrr_ok;
  logic                   shadow_moved;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    always_comb begin
      cfg_bus.active[r]              = CFG_RESET;
      cfg_bus.active[r].raa_imt      = raa_imt[r];
      cfg_bus.active[r].raa_mmt      = raa_mmt[r];
      cfg_bus.active[r].ref_dec      = ref_dec[r];
      cfg_bus.active[r].rfm_dec      = rfm_dec[r];
      cfg_bus.active[r].ref_per_bank = ref_per_bank[r];
      cfg_bus.active[r].rfm_all_bank = rfm_all_bank[r];
    end
    assign rank_bus.state[r] = rank_state_e'(rank_state[r]);
    assign rank_bus.owed[r]  = '0;
    assign rank_bus.earn[r]  = 1'b0;
    for (genvar s = 0; s < REFRESH_SETS; s++) begin : g_age
      assign rank_bus.age[r][s] = '0;
    end
  end

  assign cfg_bus.rank_en      = '1;
  assign cfg_bus.shadow_mmt   = shadow_mmt;
  assign cfg_bus.load         = '0;
  assign cfg_bus.shadow_trefi = '0;
  assign rank_bus.round_done  = '0;
  assign rank_bus.forced      = '0;
  assign rank_bus.window_open = '0;
  assign cand_bus.held        = '0;
  assign act_bus.valid        = act_valid;
  assign act_bus.rank         = act_rank;
  assign act_bus.bank         = act_bank;
  assign act_bus.row          = '0;
  assign block_bus.window     = '0;

  crn_act_account u_account (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg_bus.account),
      .rank  (rank_bus.observer),
      .act   (act_bus.sink),
      .issue (issue_bus.sink),
      .cand  (cand_bus.source),
      .block (block_bus.account),
      .vrr_ok(vrr_ok),
      .shadow_moved(shadow_moved)
  );

  // ---------------------------------------------------------------------------
  // Request port and issue event
  // ---------------------------------------------------------------------------
  // The request register takes any command of a legal shape in any cycle,
  // as a new request or as a replacement. The issue event repeats the
  // handshake one cycle later.
  logic                  req_valid_q;
  cmd_e                  req_cmd_q;
  logic [RANK_WIDTH-1:0] req_rank_q;
  logic [     BANKS-1:0] req_banks_q;
  logic                  ev_valid_q;
  cmd_e                  ev_cmd_q;
  logic [RANK_WIDTH-1:0] ev_rank_q;
  logic [     BANKS-1:0] ev_banks_q;
  logic                  handshake;
  cmd_e                  new_cmd;
  logic [     BANKS-1:0] new_banks;

  assign handshake = req_valid_q && req_ready;
  assign new_cmd   = cmd_e'(load_cmd);
  assign new_banks = cmd_banks(new_cmd, load_bank[SET_WIDTH-1:0], load_bank);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      ev_valid_q  <= 1'b0;
    end else begin
      if (load) begin
        req_valid_q <= 1'b1;
      end else if (handshake) begin
        req_valid_q <= 1'b0;
      end
      ev_valid_q <= handshake;
    end
    if (load) begin
      req_cmd_q   <= new_cmd;
      req_rank_q  <= load_rank;
      req_banks_q <= new_banks;
    end
    ev_cmd_q   <= req_cmd_q;
    ev_rank_q  <= req_rank_q;
    ev_banks_q <= req_banks_q;
  end

  assign issue_bus.hs         = handshake;
  assign issue_bus.ev_valid   = ev_valid_q;
  assign issue_bus.ev_cmd     = ev_cmd_q;
  assign issue_bus.ev_rank    = ev_rank_q;
  assign issue_bus.ev_banks   = ev_banks_q;
  assign issue_bus.ev_row     = '0;
  assign issue_bus.req_valid  = req_valid_q;
  assign issue_bus.req_urgent = 1'b0;
  assign issue_bus.req_cmd    = req_cmd_q;
  assign issue_bus.req_rank   = req_rank_q;
  assign issue_bus.req_banks  = req_banks_q;
  assign issue_bus.req_row    = '0;

  // ---------------------------------------------------------------------------
  // Blocked mask
  // ---------------------------------------------------------------------------
  // Only the ceiling cause and reset are modelled. The guard adds further
  // causes, which only forbid more ACTs.
  logic [TOTAL_BANKS-1:0] blocked_q;
  logic [TOTAL_BANKS-1:0] vrr_ok_q;
  logic                   shadow_moved_q;

  assign block_bus.blocked = blocked_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocked_q <= '1;
    end else begin
      blocked_q <= block_bus.ceiling_next;
    end
    vrr_ok_q       <= vrr_ok;
    shadow_moved_q <= shadow_moved;
  end

  // ---------------------------------------------------------------------------
  // Tracked bank
  // ---------------------------------------------------------------------------
  localparam logic [RANK_WIDTH-1:0] TRACK_RANK = RANK_WIDTH'(TRACKED / BANKS);
  localparam logic [BANK_WIDTH-1:0] TRACK_BANK = BANK_WIDTH'(TRACKED % BANKS);

  // ---------------------------------------------------------------------------
  // Shadow set and commit
  // ---------------------------------------------------------------------------
  // Register access rules of the specification. A register write completes
  // at most every other cycle, and a shadow write is refused while a commit
  // is pending. A commit loads a rank in SELF_REFRESH, or with no request of
  // the rank in the output register and none handshaken in the cycle before.
  // The round is taken as always empty, which allows every load the round
  // rule allows and more. A DISABLED rank follows the shadow set.
  logic                                write_done_q;
  logic [RAA_WIDTH-1:0]                shadow_q;
  logic [NUM_RANKS-1:0]                pending_q;
  logic [NUM_RANKS-1:0][RAA_WIDTH-1:0] active_mmt_q;
  logic                                commit_request;
  logic [NUM_RANKS-1:0]                rank_enabled;
  logic [NUM_RANKS-1:0]                rank_boundary;
  logic [NUM_RANKS-1:0]                commit_wanted;
  logic [NUM_RANKS-1:0]                commit_load;

  assign commit_request = commit && (pending_q == '0);

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      rank_enabled[r] = rank_state[r] != 3'(RANK_DISABLED);
      rank_boundary[r] = (rank_state[r] == 3'(RANK_SELF_REFRESH))
                      || (!(req_valid_q && (req_rank_q == RANK_WIDTH'(r)))
                      && !(ev_valid_q && (ev_rank_q == RANK_WIDTH'(r))));
      commit_wanted[r] = rank_enabled[r] && (pending_q[r] || commit_request);
      commit_load[r] = commit_wanted[r] && rank_boundary[r];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_done_q <= 1'b0;
      shadow_q     <= RAA_MMT_RESET;
      pending_q    <= '0;
      for (int r = 0; r < NUM_RANKS; r++) begin
        active_mmt_q[r] <= RAA_MMT_RESET;
      end
    end else begin
      write_done_q <= shadow_write || commit;
      if (shadow_write) begin
        shadow_q <= shadow_value;
      end
      pending_q <= commit_wanted & ~rank_boundary;
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (commit_load[r] || !rank_enabled[r]) begin
          active_mmt_q[r] <= shadow_q;
        end
      end
    end
  end

  if (MMT_LOADED) begin : g_loaded
    always_comb begin
      if (!init_q) begin
        m_one_write : assume (!(shadow_write && commit));
        m_write_spacing : assume (!write_done_q || !(shadow_write || commit));
        m_shadow_refused : assume (!shadow_write || (pending_q == '0));
        m_shadow_legal : assume (!shadow_write || (shadow_value >= RAA_WIDTH'(2)));
        m_shadow_mmt : assume (shadow_mmt == shadow_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Lane rules of the specification: one ACT per rank per cycle, none to a
  // blocked bank or a DISABLED or SELF_REFRESH rank, and TRK_ACT_SPACING
  // between two ACTs to the tracked bank. A VRR loads only for a bank whose
  // eligibility held in the cycle before with its rank ACTIVE and the shadow
  // RAA_MMT unchanged, which is when the tracker shows the candidate to the
  // arbiter's pick stage,
  // and none of whose banks is in the request register or was handshaken
  // in the previous cycle. Rules that only concern other banks are left out,
  // because no other bank's traffic reaches the tracked bank's count.
  logic [NUM_RANKS-1:0][RAA_WIDTH-1:0] mmt_q;
  logic [GAP_WIDTH-1:0]                gap_q;
  logic [ACT_LANES-1:0]                lane_tracked;
  logic [          1:0]                acts;

  always_comb begin
    acts = '0;
    for (int lane = 0; lane < ACT_LANES; lane++) begin
      lane_tracked[lane] = act_valid[lane] && ({act_rank[lane], act_bank[lane]} == {TRACK_RANK, TRACK_BANK});
      acts = acts + 2'(lane_tracked[lane]);
    end
  end

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    if (!rst_n) begin
      gap_q <= GAP_FULL;
    end else if (|lane_tracked) begin
      gap_q <= GAP_WIDTH'(1);
    end else if (gap_q != GAP_FULL) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  always_comb begin
    if (init_q) begin
      m_reset_first : assume (!rst_n);
    end
    m_cmd_legal : assume (load_cmd <= 3'(CMD_VRR));
    m_spacing : assume ((acts == '0) || ((acts == 2'd1) && (gap_q == GAP_FULL)));
    if (load && (new_cmd == CMD_VRR) && ({load_rank, load_bank} == {TRACK_RANK, TRACK_BANK})) begin
      m_vrr_eligible :
      assume (!init_q && vrr_ok_q[TRACKED] && !shadow_moved_q
              && (state_q[TRACK_RANK] == 3'(RANK_ACTIVE)));
      m_vrr_not_out : assume (!req_valid_q || (req_rank_q != load_rank) || !req_banks_q[load_bank]);
      m_vrr_not_event : assume (!ev_valid_q || (ev_rank_q != load_rank) || !ev_banks_q[load_bank]);
    end
  end

  // Rank life cycle of the specification: DISABLED after reset, legal
  // transitions only, SETTLING left for SELF_REFRESH or DISABLED only with no
  // request of the rank waiting, loading or handshaken in the cycle before, and a
  // SELF_REFRESH entered from DISABLED left through OPENING. Requests load
  // only for an ACTIVE rank, refresh also for a SETTLING one.

  always_ff @(posedge clk) begin
    reset_q <= !rst_n;
    state_q <= rank_state;
    for (int r = 0; r < NUM_RANKS; r++) begin
      busy_q[r] <= (req_valid_q && (req_rank_q == RANK_WIDTH'(r)))
                || (ev_valid_q && (ev_rank_q == RANK_WIDTH'(r)))
                || (load && (load_rank == RANK_WIDTH'(r)));
      if (rank_state[r] != 3'(RANK_SELF_REFRESH)) begin
        from_disabled_q[r] <= rank_state[r] == 3'(RANK_DISABLED);
      end
    end
  end

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank_rules
    rank_state_e prior;
    rank_state_e now;
    logic        step_legal;

    assign prior = rank_state_e'(state_q[r]);
    assign now   = rank_state_e'(rank_state[r]);

    always_comb begin
      case (prior)
        RANK_DISABLED:
        step_legal = (now == RANK_DISABLED) || (now == RANK_OPENING) || (now == RANK_SELF_REFRESH);
        RANK_OPENING:
        step_legal = (now == RANK_OPENING) || (now == RANK_ACTIVE) || (now == RANK_DISABLED);
        RANK_ACTIVE: step_legal = (now == RANK_ACTIVE) || (now == RANK_SETTLING);
        RANK_SETTLING:
        step_legal = (now == RANK_SETTLING) || (now == RANK_ACTIVE)
                  || (((now == RANK_SELF_REFRESH) || (now == RANK_DISABLED)) && !busy_q[r]);
        RANK_SELF_REFRESH:
        step_legal = (now == RANK_SELF_REFRESH) || (now == RANK_DISABLED)
                  || ((now == RANK_ACTIVE) && !from_disabled_q[r])
                  || ((now == RANK_OPENING) && from_disabled_q[r]);
        default: step_legal = 1'b0;
      endcase
    end

    always_comb begin
      m_state_legal : assume (rank_state[r] <= 3'(RANK_SELF_REFRESH));
      if (!init_q && reset_q) begin
        m_disabled_after_reset : assume (now == RANK_DISABLED);
      end
      if (!init_q && !reset_q) begin
        m_step_legal : assume (step_legal);
      end
      if (load && (load_rank == RANK_WIDTH'(r))) begin
        m_load_running :
        assume ((now == RANK_ACTIVE) || ((now == RANK_SETTLING) && is_refresh(new_cmd)));
      end
      m_imt_legal : assume (raa_imt[r] >= 1);
      m_mmt_legal : assume (raa_mmt[r] > raa_imt[r]);
      if (MMT_HELD && !init_q) begin
        m_mmt_held : assume (raa_mmt[r] == mmt_q[r]);
      end
      if (MMT_LOADED && !init_q) begin
        m_mmt_loaded : assume (raa_mmt[r] == active_mmt_q[r]);
      end
    end
  end

  for (genvar lane = 0; lane < ACT_LANES; lane++) begin : g_lane_rules
    always_comb begin
      if (lane_tracked[lane]) begin
        m_not_blocked : assume (!blocked_q[TRACKED]);
      end
      if (act_valid[lane]) begin
        m_rank_on :
        assume ((rank_state[act_rank[lane]] != 3'(RANK_DISABLED)) &&
                (rank_state[act_rank[lane]] != 3'(RANK_SELF_REFRESH)));
        for (int other = 0; other < lane; other++) begin
          m_one_per_rank : assume (!act_valid[other] || (act_rank[other] != act_rank[lane]));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Count model of the tracked bank
  // ---------------------------------------------------------------------------
  // count(t + 1) = min(1023, max(0, count(t) - D(t)) + A(t) + V(t)), held at
  // RAA_MMT while the rank is DISABLED or OPENING.
  logic [RAA_WIDTH-1:0] model_q;
  logic [RAA_WIDTH-1:0] model_next;
  logic [RAA_WIDTH-1:0] mmt;
  logic [RAA_WIDTH-1:0] mmt_before;
  logic                 held;
  logic                 runs_tracked;
  logic                 ev_hit;
  logic                 vrr_now;
  logic                 vrr_waiting;
  int                   lowered;
  int                   value;

  assign mmt = raa_mmt[TRACK_RANK];
  assign mmt_before = mmt_q[TRACK_RANK];
  assign runs_tracked = (rank_state[TRACK_RANK] == 3'(RANK_ACTIVE))
                     || (rank_state[TRACK_RANK] == 3'(RANK_SETTLING));
  assign held       = (rank_state[TRACK_RANK] == 3'(RANK_DISABLED))
                   || (rank_state[TRACK_RANK] == 3'(RANK_OPENING));
  assign ev_hit = ev_valid_q && (ev_rank_q == TRACK_RANK) && ev_banks_q[TRACK_BANK];
  assign vrr_now = ev_hit && (ev_cmd_q == CMD_VRR);
  assign vrr_waiting = req_valid_q && (req_cmd_q == CMD_VRR) && (req_rank_q == TRACK_RANK)
                    && req_banks_q[TRACK_BANK];

  always_comb begin
    lowered = 0;
    if (ev_hit && is_refresh(ev_cmd_q)) begin
      lowered = int'(ref_dec[TRACK_RANK]);
    end else if (ev_hit && is_rfm(ev_cmd_q)) begin
      lowered = int'(rfm_dec[TRACK_RANK]);
    end
    value = int'(model_q) - lowered;
    if (value < 0) begin
      value = 0;
    end
    value = value + int'(acts) + int'(vrr_now);
    if (value > RAA_LIMIT) begin
      value = RAA_LIMIT;
    end
    model_next = held ? mmt : RAA_WIDTH'(value);
  end

  logic [RAA_WIDTH-1:0] model_before_q;
  logic                 vrr_before_q;
  logic                 at_both_q;
  logic                 shadow_before_q;
  logic [RAA_WIDTH-1:0] shadow_mmt_q;
  logic                 vrr_ok_next;
  logic                 vrr_ok_model_q;

  // Eligibility of the next cycle: count, VRRs in flight, the reservation
  // and three of headroom below both RAA_MMTs, rank neither DISABLED nor
  // OPENING
  assign vrr_ok_next = !held
      && ((WIDE'(model_q) + WIDE'(vrr_now) + WIDE'(vrr_waiting) + WIDE'(3)) < WIDE'(mmt))
      && ((WIDE'(model_q) + WIDE'(vrr_now) + WIDE'(vrr_waiting) + WIDE'(3)) < WIDE'(shadow_mmt));

  always_ff @(posedge clk) begin
    mmt_q          <= raa_mmt;
    model_before_q <= model_q;
    vrr_before_q   <= vrr_now;
    at_both_q      <= !init_q && rst_n && (model_q >= mmt) && (model_q >= mmt_before);
    vrr_ok_model_q <= rst_n && vrr_ok_next;
    shadow_mmt_q   <= shadow_mmt;
    shadow_before_q <= !init_q && rst_n;
    if (!rst_n) begin
      model_q <= RAA_MMT_RESET;
    end else begin
      model_q <= model_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic check;

  assign check = !init_q && rst_n;

  always_comb begin
    if (check) begin
      // Every ACT and VRR counted once, every decrement applied
      l_count_model : assert (u_account.count_q[TRACKED] == model_q);
      l_gap_range : assert ((gap_q >= GAP_WIDTH'(1)) && (gap_q <= GAP_FULL));
      l_req_running : assert (!req_valid_q || (req_rank_q != TRACK_RANK) || runs_tracked);
      l_event_running : assert (!ev_valid_q || (ev_rank_q != TRACK_RANK) || runs_tracked);

      // Ceiling cause of the next cycle, with the waiting VRR reserved
      a_ceiling_exact :
      assert (block_bus.ceiling_next[TRACKED] ==
              (held || ((WIDE'(model_next) + WIDE'(vrr_waiting)) >= WIDE'(mmt))));

      // VRR eligibility registered from the cycle before
      a_vrr_ok_exact : assert (vrr_ok[TRACKED] == vrr_ok_model_q);

      // The shadow RAA_MMT changed since the cycle before
      a_shadow_moved : assert (!shadow_before_q || (shadow_moved == (shadow_mmt != shadow_mmt_q)));

      // No ACT raises a count at or above both the ceiling of this cycle and
      // the one of the cycle before
      a_no_raise_act :
      assert (!at_both_q || (WIDE'(model_q) <= (WIDE'(model_before_q) + WIDE'(vrr_before_q))));
    end
  end

  // Section 5.3 of the specification: nothing raises such a count, a VRR
  // included. With RAA_MMT free it fails when a commit lowers RAA_MMT while
  // a VRR to the bank waits, so it runs with RAA_MMT held, or loaded only as
  // the register access rules allow.
  if (SPEC_RAISE || MMT_HELD) begin : g_raise
    always_comb begin
      if (check) begin
        a_no_raise : assert (!at_both_q || (model_q <= model_before_q));
      end
    end
  end

  // With RAA_MMT held from reset no count passes it
  if (MMT_HELD) begin : g_held
    always_comb begin
      if (check) begin
        a_below_ceiling : assert (held || (model_q <= mmt));
      end
    end
  end

  // With RAA_MMT held, or loaded as the access rules allow, a waiting VRR
  // leaves room for its own count, and one more for an ACT until the
  // reservation reaches the mask.
  if (MMT_HELD || MMT_LOADED) begin : g_room
    always_comb begin
      if (check) begin
        l_reserve_room :
        assert (held || !vrr_waiting
                || ((WIDE'(model_q) + WIDE'(vrr_now) + WIDE'(1)) <= WIDE'(mmt)));
        l_reserve_act :
        assert (held || !vrr_waiting || blocked_q[TRACKED] || (gap_q != GAP_FULL)
                || ((WIDE'(model_q) + WIDE'(vrr_now) + WIDE'(2)) <= WIDE'(mmt)));
        l_count_room : assert (held || !vrr_now || (model_q < mmt));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (check) begin
      c_at_ceiling : cover (!held && (model_q == mmt) && (mmt != RAA_MMT_RESET));
      c_vrr_at_ceiling : cover (!held && vrr_now && (model_next == mmt));
      c_two_lanes : cover (act_valid == '1);
      c_decrement_with_act : cover (!held && (lowered > int'(model_q)) && (acts != '0));
    end
  end

endmodule
