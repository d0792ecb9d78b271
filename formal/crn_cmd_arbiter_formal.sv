// =============================================================================
// crn_cmd_arbiter_formal.sv : proof harness of the arbiter with the guard
// =============================================================================

module crn_cmd_arbiter_formal
  import crn_pkg::*;
#(
    parameter int NUM_WINDOWS = 5,
    parameter int SOURCES     = 3 * NUM_RANKS
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic                                                    req_ready,
    input logic [NUM_RANKS-1:0][NUM_WINDOWS-1:0][WINDOW_WIDTH-1:0] windows,
    input logic [NUM_RANKS-1:0]                                    ref_per_bank,
    input logic [NUM_RANKS-1:0][            2:0]                   rank_state,
    input logic [NUM_RANKS-1:0][ OWED_WIDTH-1:0]                   owed,
    input logic [NUM_RANKS-1:0]                                    forced,
    input logic [  SOURCES-1:0]                                    next_valid,
    input logic [  SOURCES-1:0][            1:0]                   next_klass,
    input logic [  SOURCES-1:0][            2:0]                   next_cmd,
    input logic [  SOURCES-1:0][      BANKS-1:0]                   next_banks
);

  localparam int KIND_REFRESH = 0;
  localparam int KIND_RFM = 1;
  localparam int KIND_VRR = 2;
  localparam int GEN_WIDTH = 2;
  localparam int SOURCE_WIDTH = $clog2(SOURCES);
  localparam int PAYLOAD_WIDTH = $bits(cmd_e) + RANK_WIDTH + BANKS + ROW_WIDTH;

  // Candidate row carrying its source and generation
  function automatic logic [ROW_WIDTH-1:0] tag(input int source, input logic [GEN_WIDTH-1:0] gen);
    return ROW_WIDTH'({SOURCE_WIDTH'(source), gen});
  endfunction

  // ---------------------------------------------------------------------------
  // Units under proof
  // ---------------------------------------------------------------------------
  crn_cfg_if cfg_bus ();
  crn_rank_if rank_bus ();
  crn_issue_if issue_bus ();
  crn_act_if act_bus ();
  crn_block_if block_bus ();
  crn_err_if err_bus ();
  crn_cand_if refresh_bus ();
  crn_cand_if rfm_bus ();
  crn_cand_if vrr_bus ();

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    always_comb begin
      cfg_bus.active[r]              = CFG_RESET;
      cfg_bus.active[r].trfc_ab      = windows[r][0];
      cfg_bus.active[r].trfc_sb      = windows[r][1];
      cfg_bus.active[r].trfm_ab      = windows[r][2];
      cfg_bus.active[r].trfm_sb      = windows[r][3];
      cfg_bus.active[r].tvrr         = windows[r][4];
      cfg_bus.active[r].ref_per_bank = ref_per_bank[r];
    end
    assign rank_bus.state[r] = rank_state_e'(rank_state[r]);
    assign rank_bus.owed[r]  = owed[r];
    assign rank_bus.earn[r]  = 1'b0;
    for (genvar s = 0; s < REFRESH_SETS; s++) begin : g_age
      assign rank_bus.age[r][s] = '0;
    end
  end

  assign cfg_bus.rank_en           = '1;
  assign cfg_bus.commit_wanted     = '0;
  assign cfg_bus.load              = '0;
  assign cfg_bus.shadow_trefi      = '0;
  assign rank_bus.round_done       = '0;
  assign rank_bus.forced           = forced;
  assign act_bus.valid             = '0;
  assign act_bus.rank              = '0;
  assign act_bus.bank              = '0;
  assign act_bus.row               = '0;
  assign block_bus.ceiling_next    = '0;
  assign block_bus.hold_next       = '0;
  assign block_bus.drain_next      = '0;
  assign block_bus.rank_block_next = '0;

  crn_cmd_arbiter u_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_ready   (req_ready),
      .cfg         (cfg_bus.unit),
      .rank        (rank_bus.observer),
      .refresh_cand(refresh_bus.arbiter),
      .rfm_cand    (rfm_bus.arbiter),
      .vrr_cand    (vrr_bus.arbiter),
      .block       (block_bus.observer),
      .issue       (issue_bus.arbiter),
      .err         (err_bus.arbiter)
  );

  crn_bank_guard u_guard (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus.unit),
      .rank (rank_bus.guard),
      .issue(issue_bus.sink),
      .act  (act_bus.sink),
      .block(block_bus.guard),
      .err  (err_bus.guard)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      m_reset_first : assume (!rst_n);
    end
  end

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_legal
    for (genvar w = 0; w < NUM_WINDOWS; w++) begin : g_window
      always_comb begin
        m_window_legal : assume (windows[r][w] >= WINDOW_MIN);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------
  // Every candidate is a register loaded with any value in any cycle. Its
  // row carries the source index and a generation that steps on the
  // source's issue event, so a candidate from cycle t+1 on differs from the
  // one issued by the event of cycle t.
  logic [SOURCES-1:0]                cand_valid_q;
  logic [SOURCES-1:0][          1:0] cand_klass_q;
  logic [SOURCES-1:0][          2:0] cand_cmd_q;
  logic [SOURCES-1:0][    BANKS-1:0] cand_banks_q;
  logic [SOURCES-1:0][GEN_WIDTH-1:0] gen_q;
  logic [SOURCES-1:0]                held;
  logic [SOURCES-1:0]                issued_q;
  logic [SOURCES-1:0]                event_source;

  assign held = {vrr_bus.held, rfm_bus.held, refresh_bus.held};
  assign event_source = issue_bus.ev_valid ? issued_q : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_q <= '0;
      gen_q        <= '0;
      issued_q     <= '0;
    end else begin
      cand_valid_q <= next_valid;
      issued_q     <= issue_bus.hs ? held : '0;
      for (int s = 0; s < SOURCES; s++) begin
        gen_q[s] <= gen_q[s] + GEN_WIDTH'(event_source[s]);
      end
    end
    cand_klass_q <= next_klass;
    cand_cmd_q   <= next_cmd;
    cand_banks_q <= next_banks;
  end

  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    localparam int Kind = s / NUM_RANKS;
    localparam int Rank = s % NUM_RANKS;

    always_comb begin
      case (Kind)
        KIND_REFRESH:
        m_refresh_cmd : assume ((next_cmd[s] == CMD_REFAB) || (next_cmd[s] == CMD_REFSB));
        KIND_RFM: m_rfm_cmd : assume ((next_cmd[s] == CMD_RFMAB) || (next_cmd[s] == CMD_RFMSB));
        default: m_vrr_cmd : assume (next_cmd[s] == CMD_VRR);
      endcase
    end

    if (Kind == KIND_REFRESH) begin : g_refresh
      assign refresh_bus.valid[Rank] = cand_valid_q[s];
      assign refresh_bus.klass[Rank] = class_e'(cand_klass_q[s]);
      assign refresh_bus.cmd[Rank]   = cmd_e'(cand_cmd_q[s]);
      assign refresh_bus.banks[Rank] = cand_banks_q[s];
      assign refresh_bus.row[Rank]   = tag(s, gen_q[s]);
    end else if (Kind == KIND_RFM) begin : g_rfm
      assign rfm_bus.valid[Rank] = cand_valid_q[s];
      assign rfm_bus.klass[Rank] = class_e'(cand_klass_q[s]);
      assign rfm_bus.cmd[Rank]   = cmd_e'(cand_cmd_q[s]);
      assign rfm_bus.banks[Rank] = cand_banks_q[s];
      assign rfm_bus.row[Rank]   = tag(s, gen_q[s]);
    end else begin : g_vrr
      assign vrr_bus.valid[Rank] = cand_valid_q[s];
      assign vrr_bus.klass[Rank] = class_e'(cand_klass_q[s]);
      assign vrr_bus.cmd[Rank]   = cmd_e'(cand_cmd_q[s]);
      assign vrr_bus.banks[Rank] = cand_banks_q[s];
      assign vrr_bus.row[Rank]   = tag(s, gen_q[s]);
    end
  end

  // ---------------------------------------------------------------------------
  // Port history
  // ---------------------------------------------------------------------------
  logic [PAYLOAD_WIDTH-1:0] payload;
  logic [PAYLOAD_WIDTH-1:0] payload_q;
  logic                     waiting_q;
  logic                     urgent_q;
  logic                     hs_q;
  logic                     reset_q;
  logic [   RANK_WIDTH-1:0] req_rank;
  logic [        BANKS-1:0] rank_window;

  assign payload = {issue_bus.req_cmd, issue_bus.req_rank, issue_bus.req_banks, issue_bus.req_row};
  assign req_rank = issue_bus.req_rank;
  assign rank_window = block_bus.window[req_rank*BANKS+:BANKS];

  logic                     held_onehot;
  logic                     hs_exact;
  logic [PAYLOAD_WIDTH-1:0] event_payload;

  assign held_onehot = (held & (held - 1'b1)) == '0;
  assign hs_exact = issue_bus.hs == (issue_bus.req_valid && req_ready);
  assign event_payload = {
    issue_bus.ev_cmd, issue_bus.ev_rank, issue_bus.ev_banks, issue_bus.ev_row
  };

  always_ff @(posedge clk) begin
    reset_q   <= !rst_n;
    waiting_q <= rst_n && issue_bus.req_valid && !req_ready;
    urgent_q  <= issue_bus.req_urgent;
    payload_q <= payload;
    hs_q      <= rst_n && issue_bus.hs;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!init_q) begin
      a_reset_idle : assert (!reset_q || (!issue_bus.req_valid && (held == '0)));
      // No request is shown in a cycle with rst_n low
      a_reset_port : assert (rst_n || !issue_bus.req_valid);

      // No request shows a bank inside a window
      a_no_window : assert (!issue_bus.req_valid || ((issue_bus.req_banks & rank_window) == '0));

      // Valid stays high until the handshake or reset
      a_valid_held : assert (!waiting_q || !rst_n || issue_bus.req_valid);

      // Payload stable, or replaced by an urgent request
      a_payload_stable :
      assert (!waiting_q || (payload == payload_q) || (!urgent_q && issue_bus.req_urgent));

      // Urgent never falls while waiting, and an urgent request is kept
      a_urgent_kept :
      assert (!waiting_q || !urgent_q || (issue_bus.req_urgent && (payload == payload_q)));

      // One source per request, one event per handshake
      a_one_source :
      assert (held_onehot && (!rst_n || ((held != '0) == issue_bus.req_valid)) && hs_exact);

      a_event_copy :
      assert ((issue_bus.ev_valid == hs_q) && (!hs_q || (event_payload == payload_q)));
    end
  end

  // A request carries the live generation of its source: an issued
  // candidate is not shown again before its event has reached the source,
  // so no command is issued twice.
  for (genvar s = 0; s < SOURCES; s++) begin : g_once
    logic [ROW_WIDTH-1:0] live;

    assign live = tag(s, gen_q[s] + GEN_WIDTH'(issued_q[s]));

    always_comb begin
      if (!init_q) begin
        a_issue_once : assert (!(issue_bus.req_valid && held[s]) || (issue_bus.req_row == live));
      end
    end
  end

  // No RFM of a rank is loaded at the end of cycle t + 1 when the rank was
  // forced in cycle t. A load shows in t + 2 as a new request or an urgent
  // replacement.
  logic [NUM_RANKS-1:0] forced_q;
  logic [NUM_RANKS-1:0] forced_qq;
  logic                 fresh;

  always_ff @(posedge clk) begin
    forced_q  <= forced;
    forced_qq <= forced_q;
  end

  assign fresh = issue_bus.req_valid && (!waiting_q || (payload != payload_q));

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_forced
    localparam int Rfm = KIND_RFM * NUM_RANKS + r;

    always_comb begin
      if (!init_q && !reset_q) begin
        a_no_rfm_when_forced : assert (!(fresh && held[Rfm] && forced_qq[r]));
        c_rfm_after_forced : cover (fresh && held[Rfm] && forced_q[r] && !forced_qq[r]);
      end
    end
  end

  // Reachability: an urgent replacement, handshakes in back-to-back
  // cycles, a source issued again after its event, and a request waiting
  // beside an open window of its rank
  always_comb begin
    if (!init_q && !reset_q) begin
      c_replace : cover (waiting_q && !urgent_q && issue_bus.req_urgent && (payload != payload_q));
      c_back_to_back : cover (hs_q && issue_bus.hs);
      c_issue_again : cover (issue_bus.hs && held[0] && (gen_q[0] == GEN_WIDTH'(1)));
      c_beside_window : cover (issue_bus.req_valid && (rank_window != '0));
    end
  end

  // ---------------------------------------------------------------------------
  // Induction lemmas
  // ---------------------------------------------------------------------------
  // Internal relations that only help the induction step.
  for (genvar b = 0; b < TOTAL_BANKS; b++) begin : g_lemma_window
    always_comb begin
      if (!init_q) begin
        l_window_count : assert (block_bus.window[b] == (u_guard.window_count_q[b] != '0));
      end
    end
  end

  for (genvar i = 0; i < SOURCES; i++) begin : g_lemma_source
    localparam int Rank = i % NUM_RANKS;
    logic [BANKS-1:0] event_banks;
    logic [BANKS-1:0] pick_open;

    assign event_banks = (issue_bus.ev_valid && (issue_bus.ev_rank == RANK_WIDTH'(Rank)))
        ? issue_bus.ev_banks : '0;
    assign pick_open = u_arbiter.pick_banks_q[i] & block_bus.window[Rank*BANKS+:BANKS] & ~event_banks;

    always_comb begin
      if (!init_q) begin
        l_pick_window : assert (!u_arbiter.pick_ok_q[i] || (pick_open == '0));
        l_pick_tag :
        assert (!u_arbiter.pick_ok_q[i] || (u_arbiter.pick_row_q[i] == tag(i, gen_q[i])));
        l_out_rank : assert (!u_arbiter.out_source_q[i] || (req_rank == RANK_WIDTH'(Rank)));
        if (i / NUM_RANKS == KIND_RFM) begin
          l_pick_forced : assert (!u_arbiter.pick_ok_q[i] || !forced_q[Rank]);
        end
      end
    end

    for (genvar j = i + 1; j < SOURCES; j++) begin : g_pair
      always_comb begin
        if (!init_q) begin
          l_order : assert (!(u_arbiter.beats_q[i][j] && u_arbiter.beats_q[j][i]));
        end
      end
    end
  end

  logic [SOURCES-1:0] out_source;
  logic               out_onehot;

  assign out_source = u_arbiter.out_source_q;
  assign out_onehot = (out_source & (out_source - 1'b1)) == '0;

  always_comb begin
    if (!init_q) begin
      l_event_source :
      assert ((u_arbiter.ev_source_q == issued_q) && (issue_bus.ev_valid == (issued_q != '0)));
      l_out_source : assert (out_onehot && (u_arbiter.out_valid_q == (out_source != '0)));
    end
  end

endmodule
