// =============================================================================
// crn_cmd_arbiter.sv : deadline arbiter and request output register
// =============================================================================

module crn_cmd_arbiter
  import crn_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 req_ready,
          crn_cfg_if.unit       cfg,
          crn_rank_if.observer  rank,
          crn_cand_if.arbiter   refresh_cand,
          crn_cand_if.arbiter   rfm_cand,
          crn_cand_if.arbiter   vrr_cand,
          crn_block_if.observer block,
          crn_issue_if.arbiter  issue,
          crn_err_if.arbiter    err
);

  // ---------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------
  // Source index is kind * NUM_RANKS + rank, refresh first. Refresh sources
  // are ordered by balance within a class, the others take turns.
  localparam int SOURCE_KINDS = 3;
  localparam int SOURCES = SOURCE_KINDS * NUM_RANKS;
  localparam int KIND_REFRESH = 0;
  localparam int KIND_RFM = 1;
  localparam int KIND_VRR = 2;
  localparam int ROTATING = SOURCES - NUM_RANKS;
  localparam int PAYLOAD_WIDTH = $bits(cmd_e) + BANKS + ROW_WIDTH;

  logic   [  SOURCES-1:0] cand_valid;
  class_e                 cand_klass [SOURCES];
  cmd_e                   cand_cmd   [SOURCES];
  logic   [    BANKS-1:0] cand_banks [SOURCES];
  logic   [ROW_WIDTH-1:0] cand_row   [SOURCES];

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_gather
    localparam int Refresh = KIND_REFRESH * NUM_RANKS + r;
    localparam int Rfm = KIND_RFM * NUM_RANKS + r;
    localparam int Vrr = KIND_VRR * NUM_RANKS + r;

    assign cand_valid[Refresh] = refresh_cand.valid[r];
    assign cand_klass[Refresh] = refresh_cand.klass[r];
    assign cand_cmd[Refresh] = refresh_cand.cmd[r];
    assign cand_banks[Refresh] = refresh_cand.banks[r];
    assign cand_row[Refresh] = refresh_cand.row[r];

    assign cand_valid[Rfm] = rfm_cand.valid[r];
    assign cand_klass[Rfm] = rfm_cand.klass[r];
    assign cand_cmd[Rfm] = rfm_cand.cmd[r];
    assign cand_banks[Rfm] = rfm_cand.banks[r];
    assign cand_row[Rfm] = rfm_cand.row[r];

    assign cand_valid[Vrr] = vrr_cand.valid[r];
    assign cand_klass[Vrr] = vrr_cand.klass[r];
    assign cand_cmd[Vrr] = vrr_cand.cmd[r];
    assign cand_banks[Vrr] = vrr_cand.banks[r];
    assign cand_row[Vrr] = vrr_cand.row[r];
  end

  // ---------------------------------------------------------------------------
  // Output register and issue event
  // ---------------------------------------------------------------------------
  logic                  out_valid_q;
  logic                  out_urgent_q;
  cmd_e                  out_cmd_q;
  logic [RANK_WIDTH-1:0] out_rank_q;
  logic [     BANKS-1:0] out_banks_q;
  logic [ ROW_WIDTH-1:0] out_row_q;
  logic [   SOURCES-1:0] out_source_q;
  logic                  port_valid;
  logic                  handshake;

  logic                  ev_valid_q;
  cmd_e                  ev_cmd_q;
  logic [RANK_WIDTH-1:0] ev_rank_q;
  logic [     BANKS-1:0] ev_banks_q;
  logic [ ROW_WIDTH-1:0] ev_row_q;
  logic [   SOURCES-1:0] ev_source_q;

  // Reset clears the register only at the next edge, so rst_n gates the port
  assign port_valid = out_valid_q && rst_n;
  assign handshake  = port_valid && req_ready;

  // ---------------------------------------------------------------------------
  // Refresh and RFM windows per rank
  // ---------------------------------------------------------------------------
  // Per-bank mode lets one set of a rank at a time sit in a REF or RFM
  // window. VRR windows do not count, so the guard's mask cannot tell.
  logic [WINDOW_WIDTH-1:0] out_window;
  logic                    out_set_window;
  logic [WINDOW_WIDTH-1:0] set_window_q    [NUM_RANKS];
  logic [   NUM_RANKS-1:0] set_window_open;

  assign out_set_window = is_refresh(out_cmd_q) || is_rfm(out_cmd_q);

  always_comb begin
    case (out_cmd_q)
      CMD_REFAB: out_window = cfg.active[out_rank_q].trfc_ab;
      CMD_REFSB: out_window = cfg.active[out_rank_q].trfc_sb;
      CMD_RFMAB: out_window = cfg.active[out_rank_q].trfm_ab;
      CMD_RFMSB: out_window = cfg.active[out_rank_q].trfm_sb;
      default:   out_window = '0;
    endcase
  end

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_set_window
    logic                    load;
    logic [WINDOW_WIDTH-1:0] count_down;

    assign load = handshake && out_set_window && (out_rank_q == RANK_WIDTH'(r))
        && (out_window > set_window_q[r]);
    assign count_down = (set_window_q[r] == '0) ? '0 : set_window_q[r] - 1'b1;
    assign set_window_open[r] = set_window_q[r] != '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        set_window_q[r] <= '0;
      end else if (load) begin
        set_window_q[r] <= out_window - 1'b1;
      end else begin
        set_window_q[r] <= count_down;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: eligibility and class order
  // ---------------------------------------------------------------------------
  // Window and reservation terms are taken from this cycle's candidates and
  // registered with a copy of each candidate, so the final pick works on
  // flops alone. A source handshaken in the previous cycle is skipped: its
  // candidate is updated only at the end of this cycle.
  logic [BANKS-1:0] reserve_banks[NUM_RANKS];
  logic [SOURCES-1:0] eligible;
  logic [SOURCES-1:0] beats[SOURCES];

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_reserve
    always_comb begin
      reserve_banks[r] = '0;
      for (int k = 0; k < SOURCE_KINDS; k++) begin
        if (cand_valid[k*NUM_RANKS+r] && (cand_klass[k*NUM_RANKS+r] == CLASS_FORCED)) begin
          reserve_banks[r] |= cand_banks[k*NUM_RANKS+r];
        end
      end
    end
  end

  // An RFM of a forced rank is held back, also in the cycle after a refresh
  // handshake in which the stale refresh candidate is skipped, because its
  // window would keep the rank's next forced refresh off the port.
  for (genvar i = 0; i < SOURCES; i++) begin : g_eligible
    localparam int Rank = i % NUM_RANKS;
    localparam int Kind = i / NUM_RANKS;
    logic window_hit;
    logic reserve_hit;
    logic stale;
    logic rank_forced;

    assign window_hit = |(cand_banks[i] & block.window[Rank*BANKS+:BANKS]);
    assign reserve_hit = (cand_klass[i] != CLASS_FORCED) && |(cand_banks[i] & reserve_banks[Rank]);
    assign stale = ev_valid_q && ev_source_q[i];
    assign rank_forced = (Kind == KIND_RFM) && rank.forced[Rank];
    assign eligible[i] = cand_valid[i] && !window_hit && !reserve_hit && !stale && !rank_forced;
  end

  // Rotation among RFM and VRR sources: rotate_q[a][b], a < b, is set while
  // rotating source a goes before b. An issued source moves to the back.
  logic [ROTATING-1:0] rotate_q[ROTATING];

  for (genvar i = 0; i < SOURCES; i++) begin : g_beats
    for (genvar j = 0; j < SOURCES; j++) begin : g_pair
      if (i == j) begin : g_self
        assign beats[i][j] = 1'b1;
      end else if ((i < NUM_RANKS) && (j < NUM_RANKS)) begin : g_refresh
        assign beats[i][j] = (cand_klass[i] > cand_klass[j])
            || ((cand_klass[i] == cand_klass[j])
                && ((rank.owed[i] > rank.owed[j])
                    || ((rank.owed[i] == rank.owed[j]) && (i < j))));
      end else if (i < NUM_RANKS) begin : g_refresh_first
        assign beats[i][j] = cand_klass[i] >= cand_klass[j];
      end else if (j < NUM_RANKS) begin : g_refresh_second
        assign beats[i][j] = cand_klass[i] > cand_klass[j];
      end else if (i < j) begin : g_rotating_ahead
        assign beats[i][j] = (cand_klass[i] > cand_klass[j])
            || ((cand_klass[i] == cand_klass[j])
                && rotate_q[i-NUM_RANKS][j-NUM_RANKS]);
      end else begin : g_rotating_behind
        assign beats[i][j] = (cand_klass[i] > cand_klass[j])
            || ((cand_klass[i] == cand_klass[j])
                && !rotate_q[j-NUM_RANKS][i-NUM_RANKS]);
      end
    end
  end

  logic   [  SOURCES-1:0] pick_ok_q;
  logic   [  SOURCES-1:0] pick_present_q;
  class_e                 pick_klass_q   [SOURCES];
  cmd_e                   pick_cmd_q     [SOURCES];
  logic   [    BANKS-1:0] pick_banks_q   [SOURCES];
  logic   [ROW_WIDTH-1:0] pick_row_q     [SOURCES];
  logic   [  SOURCES-1:0] beats_q        [SOURCES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_ok_q      <= '0;
      pick_present_q <= '0;
      for (int i = 0; i < SOURCES; i++) begin
        pick_klass_q[i] <= CLASS_PULLIN;
        pick_cmd_q[i]   <= CMD_REFAB;
        pick_banks_q[i] <= '0;
        pick_row_q[i]   <= '0;
        beats_q[i]      <= '0;
      end
    end else begin
      pick_ok_q      <= eligible;
      pick_present_q <= cand_valid;
      for (int i = 0; i < SOURCES; i++) begin
        pick_klass_q[i] <= cand_klass[i];
        pick_cmd_q[i]   <= cand_cmd[i];
        pick_banks_q[i] <= cand_banks[i];
        pick_row_q[i]   <= cand_row[i];
        beats_q[i]      <= beats[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: final pick
  // ---------------------------------------------------------------------------
  // The request in the output register and the one handshaken last cycle are
  // treated as open windows. Two picks are made: one for an empty or
  // handshaken output register, and one of class 2 or 3 that may replace a
  // waiting class 0 or 1 request even where the two share banks. Rank state
  // and refresh mode are taken from this cycle, because a commit or a state
  // change may land between the two stages.
  //
  // A refresh pick of a SETTLING rank loads only while the rank still
  // presents a refresh candidate. Without one the rank may be settled in
  // this cycle and enter SELF_REFRESH or DISABLED with the pick in the
  // output register.
  //
  // A VRR pick registered in the last cycle with TRK_EN set is dropped when
  // a commit has just cleared TRK_EN. The tracker hides its candidate from
  // that cycle on, so no VRR of the rank loads after the commit.
  logic [NUM_RANKS-1:0] trk_en_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trk_en_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        trk_en_q[r] <= cfg.active[r].trk_en;
      end
    end
  end

  // A REF or RFM pick of a rank is not loaded in the cycle in which the rank
  // may load its shadow set, nor in the next one, because it was formed
  // under the old set. The load condition is rebuilt here from registers,
  // so it may hold in a cycle without a load, which only delays the pick.
  logic [NUM_RANKS-1:0] load_cycle;
  logic [NUM_RANKS-1:0] load_cycle_q;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_load_cycle
    logic boundary;

    assign boundary = (rank.state[r] == RANK_SELF_REFRESH)
        || ((rank.round_done[r] == '0)
            && !(out_valid_q && (out_rank_q == RANK_WIDTH'(r)))
            && !(ev_valid_q && (ev_rank_q == RANK_WIDTH'(r))));
    assign load_cycle[r] = cfg.commit_wanted[r] && boundary;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_cycle_q <= '0;
    end else begin
      load_cycle_q <= load_cycle;
    end
  end

  logic [SOURCES-1:0] select_new;
  logic [SOURCES-1:0] select_urgent;
  logic [SOURCES-1:0] grant_new;
  logic [SOURCES-1:0] grant_urgent;
  logic               held_same;

  for (genvar i = 0; i < SOURCES; i++) begin : g_select
    localparam int Rank = i % NUM_RANKS;
    localparam int Kind = i / NUM_RANKS;
    logic out_rank_hit;
    logic out_hit;
    logic ev_hit;
    logic per_bank;
    logic set_cmd;
    logic mode_hit;
    logic state_ok;
    logic trk_off;
    logic old_set;
    logic base;

    assign out_rank_hit = out_valid_q && (out_rank_q == RANK_WIDTH'(Rank));
    assign per_bank = cfg.active[Rank].ref_per_bank;
    assign set_cmd = (pick_cmd_q[i] == CMD_REFSB) || (pick_cmd_q[i] == CMD_RFMSB);
    assign mode_hit = per_bank
        && ((pick_cmd_q[i] == CMD_RFMAB) || (set_cmd && set_window_open[Rank]));
    assign out_hit = out_rank_hit
        && (|(pick_banks_q[i] & out_banks_q) || (per_bank && set_cmd && out_set_window));
    assign ev_hit = ev_valid_q && (ev_rank_q == RANK_WIDTH'(Rank))
        && |(pick_banks_q[i] & ev_banks_q);
    assign state_ok = (rank.state[Rank] == RANK_ACTIVE)
        || ((Kind == KIND_REFRESH) && (rank.state[Rank] == RANK_SETTLING) && cand_valid[i]);
    assign trk_off = (Kind == KIND_VRR) && trk_en_q[Rank] && !cfg.active[Rank].trk_en;
    assign old_set = (Kind != KIND_VRR) && (load_cycle[Rank] || load_cycle_q[Rank]);
    assign base = pick_ok_q[i] && state_ok && !trk_off && !old_set && !mode_hit && !ev_hit
        && !ev_source_q[i];

    assign select_new[i] = base && !out_hit && !out_source_q[i];
    assign select_urgent[i] = base && (pick_klass_q[i] >= CLASS_CEILING)
        && !(out_source_q[i] && held_same);
  end

  for (genvar i = 0; i < SOURCES; i++) begin : g_grant
    logic [SOURCES-1:0] wins_new;
    logic [SOURCES-1:0] wins_urgent;

    for (genvar j = 0; j < SOURCES; j++) begin : g_pair
      assign wins_new[j] = !select_new[j] || beats_q[i][j];
      assign wins_urgent[j] = !select_urgent[j] || beats_q[i][j];
    end

    assign grant_new[i] = select_new[i] && (&wins_new);
    assign grant_urgent[i] = select_urgent[i] && (&wins_urgent);
  end

  // ---------------------------------------------------------------------------
  // Payload of the picks
  // ---------------------------------------------------------------------------
  logic [PAYLOAD_WIDTH-1:0] pick_payload   [SOURCES];
  logic [PAYLOAD_WIDTH-1:0] new_payload;
  logic [PAYLOAD_WIDTH-1:0] urgent_payload;
  logic [PAYLOAD_WIDTH-1:0] held_payload;
  logic [PAYLOAD_WIDTH-1:0] out_payload;
  logic                     new_urgent;
  logic                     held_present;
  logic                     held_raised;

  for (genvar i = 0; i < SOURCES; i++) begin : g_payload
    assign pick_payload[i] = {pick_cmd_q[i], pick_banks_q[i], pick_row_q[i]};
  end

  assign out_payload = {out_cmd_q, out_banks_q, out_row_q};

  always_comb begin
    new_payload    = '0;
    urgent_payload = '0;
    new_urgent     = 1'b0;
    for (int i = 0; i < SOURCES; i++) begin
      new_payload |= grant_new[i] ? pick_payload[i] : '0;
      urgent_payload |= grant_urgent[i] ? pick_payload[i] : '0;
      new_urgent |= grant_new[i] && (pick_klass_q[i] >= CLASS_CEILING);
    end
  end

  always_comb begin
    held_payload = '0;
    held_present = 1'b0;
    held_raised  = 1'b0;
    for (int i = 0; i < SOURCES; i++) begin
      held_payload |= out_source_q[i] ? pick_payload[i] : '0;
      held_present |= out_source_q[i] && pick_present_q[i];
      held_raised |= out_source_q[i] && (pick_klass_q[i] >= CLASS_CEILING);
    end
  end

  function automatic logic [RANK_WIDTH-1:0] source_rank(input logic [SOURCES-1:0] onehot);
    logic [RANK_WIDTH-1:0] result;
    result = '0;
    for (int i = 0; i < SOURCES; i++) begin
      if (onehot[i]) begin
        result |= RANK_WIDTH'(i % NUM_RANKS);
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Output register update
  // ---------------------------------------------------------------------------
  // A waiting request is kept unless it is handshaken or a class 2 or 3 pick
  // replaces it. If the handshake and the replacement meet, the replacement
  // is dropped and the pick for an empty register is loaded instead. A
  // request that turns urgent in this cycle is no longer replaced.
  logic load_new;
  logic replace;
  logic promote;
  logic out_settling;

  assign held_same = held_present && (held_payload == out_payload);
  assign out_settling = rank.state[out_rank_q] == RANK_SETTLING;
  assign load_new = handshake || !out_valid_q;
  assign promote = out_settling || (held_same && held_raised);
  assign replace = !load_new && !out_urgent_q && !promote && (|grant_urgent);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_urgent_q <= 1'b0;
      out_cmd_q    <= CMD_REFAB;
      out_rank_q   <= '0;
      out_banks_q  <= '0;
      out_row_q    <= '0;
      out_source_q <= '0;
    end else if (load_new) begin
      out_valid_q <= |grant_new;
      out_urgent_q <= new_urgent;
      {out_cmd_q, out_banks_q, out_row_q} <= new_payload;
      out_rank_q <= source_rank(grant_new);
      out_source_q <= grant_new;
    end else if (replace) begin
      out_urgent_q <= 1'b1;
      {out_cmd_q, out_banks_q, out_row_q} <= urgent_payload;
      out_rank_q <= source_rank(grant_urgent);
      out_source_q <= grant_urgent;
    end else if (promote) begin
      out_urgent_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_valid_q  <= 1'b0;
      ev_cmd_q    <= CMD_REFAB;
      ev_rank_q   <= '0;
      ev_banks_q  <= '0;
      ev_row_q    <= '0;
      ev_source_q <= '0;
    end else begin
      ev_valid_q  <= handshake;
      ev_cmd_q    <= out_cmd_q;
      ev_rank_q   <= out_rank_q;
      ev_banks_q  <= out_banks_q;
      ev_row_q    <= out_row_q;
      ev_source_q <= handshake ? out_source_q : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Rotation update
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int a = 0; a < ROTATING; a++) begin
        rotate_q[a] <= '1;
      end
    end else begin
      for (int g = 0; g < ROTATING; g++) begin
        if (ev_source_q[NUM_RANKS+g]) begin
          for (int b = 0; b < ROTATING; b++) begin
            if (b > g) begin
              rotate_q[g][b] <= 1'b0;
            end
            if (b < g) begin
              rotate_q[b][g] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Urgent deadline
  // ---------------------------------------------------------------------------
  logic [URGENT_TIMER_WIDTH-1:0] urgent_count_q;
  logic                          urgent_wait;
  logic                          urgent_late_q;
  logic [        RANK_WIDTH-1:0] urgent_rank_q;
  cmd_e                          urgent_cmd_q;

  assign urgent_wait = out_valid_q && out_urgent_q && !req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      urgent_count_q <= '0;
      urgent_late_q  <= 1'b0;
      urgent_rank_q  <= '0;
      urgent_cmd_q   <= CMD_REFAB;
    end else begin
      urgent_late_q <= urgent_wait && (urgent_count_q == URGENT_TIMER_WIDTH'(T_URGENT_MAX - 1));
      urgent_rank_q <= out_rank_q;
      urgent_cmd_q  <= out_cmd_q;
      if (load_new || replace) begin
        urgent_count_q <= '0;
      end else if (urgent_wait && (urgent_count_q != URGENT_TIMER_WIDTH'(T_URGENT_MAX))) begin
        urgent_count_q <= urgent_count_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interface outputs
  // ---------------------------------------------------------------------------
  assign issue.hs = handshake;
  assign issue.req_valid = port_valid;
  assign issue.req_urgent = out_urgent_q;
  assign issue.req_cmd = out_cmd_q;
  assign issue.req_rank = out_rank_q;
  assign issue.req_banks = out_banks_q;
  assign issue.req_row = out_row_q;
  assign issue.ev_valid = ev_valid_q;
  assign issue.ev_cmd = ev_cmd_q;
  assign issue.ev_rank = ev_rank_q;
  assign issue.ev_banks = ev_banks_q;
  assign issue.ev_row = ev_row_q;

  assign refresh_cand.held = out_source_q[KIND_REFRESH*NUM_RANKS+:NUM_RANKS];
  assign rfm_cand.held = out_source_q[KIND_RFM*NUM_RANKS+:NUM_RANKS];
  assign vrr_cand.held = out_source_q[KIND_VRR*NUM_RANKS+:NUM_RANKS];

  assign err.urgent_late = urgent_late_q;
  assign err.urgent_rank = urgent_rank_q;
  assign err.urgent_cmd = urgent_cmd_q;

endmodule
