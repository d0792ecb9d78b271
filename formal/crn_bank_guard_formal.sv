// =============================================================================
// crn_bank_guard_formal.sv : proof harness of the bank guard
// =============================================================================

module crn_bank_guard_formal
  import crn_pkg::*;
#(
    parameter int NUM_WINDOWS = 5,
    parameter int FIRST_BANK  = 0,
    parameter int LAST_BANK   = TOTAL_BANKS - 1
) (
    input logic                                                      clk,
    input logic                                                      rst_n,
    input logic                                                      hs,
    input cmd_e                                                      req_cmd,
    input logic [ RANK_WIDTH-1:0]                                    req_rank,
    input logic [      BANKS-1:0]                                    req_banks,
    input logic [  NUM_RANKS-1:0][NUM_WINDOWS-1:0][WINDOW_WIDTH-1:0] windows,
    input logic [TOTAL_BANKS-1:0]                                    ceiling_next,
    input logic [TOTAL_BANKS-1:0]                                    hold_next,
    input logic [  NUM_RANKS-1:0][      BANKS-1:0]                   drain_next,
    input logic [  NUM_RANKS-1:0]                                    rank_block_next,
    input logic                                                      watch_start
);

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  crn_cfg_if cfg_bus ();
  crn_rank_if rank_bus ();
  crn_issue_if issue_bus ();
  crn_act_if act_bus ();
  crn_block_if block_bus ();
  crn_err_if err_bus ();

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_cfg
    always_comb begin
      cfg_bus.active[r]         = CFG_RESET;
      cfg_bus.active[r].trfc_ab = windows[r][0];
      cfg_bus.active[r].trfc_sb = windows[r][1];
      cfg_bus.active[r].trfm_ab = windows[r][2];
      cfg_bus.active[r].trfm_sb = windows[r][3];
      cfg_bus.active[r].tvrr    = windows[r][4];
    end
    assign rank_bus.state[r] = RANK_ACTIVE;
  end

  assign cfg_bus.rank_en           = '1;
  assign cfg_bus.load              = '0;
  assign cfg_bus.shadow_trefi      = '0;
  assign issue_bus.hs              = hs;
  assign issue_bus.req_valid       = hs;
  assign issue_bus.req_urgent      = 1'b0;
  assign issue_bus.req_cmd         = req_cmd;
  assign issue_bus.req_rank        = req_rank;
  assign issue_bus.req_banks       = req_banks;
  assign issue_bus.req_row         = '0;
  assign issue_bus.ev_valid        = 1'b0;
  assign issue_bus.ev_cmd          = CMD_REFAB;
  assign issue_bus.ev_rank         = '0;
  assign issue_bus.ev_banks        = '0;
  assign issue_bus.ev_row          = '0;
  assign act_bus.valid             = '0;
  assign act_bus.rank              = '0;
  assign act_bus.bank              = '0;
  assign act_bus.row               = '0;
  assign block_bus.ceiling_next    = ceiling_next;
  assign block_bus.hold_next       = hold_next;
  assign block_bus.drain_next      = drain_next;
  assign block_bus.rank_block_next = rank_block_next;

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
  // Reset in the first cycle, and again at any time. Windows are any value
  // in the legal range and may change in any cycle.
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      m_reset_first : assume (!rst_n);
    end
    m_cmd_legal : assume (req_cmd <= CMD_VRR);
  end

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_legal
    for (genvar w = 0; w < NUM_WINDOWS; w++) begin : g_window
      always_comb begin
        m_window_legal : assume (windows[r][w] >= WINDOW_MIN);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window model
  // ---------------------------------------------------------------------------
  // A handshake in cycle t with window W blocks its banks in t+1 .. t+W-1.
  // Each bank keeps the cycles still to block after this one by the latest
  // ending window, so a shorter window leaves it alone.
  logic [WINDOW_WIDTH-1:0] length;
  logic [WINDOW_WIDTH-1:0] left_q       [TOTAL_BANKS];
  logic [ TOTAL_BANKS-1:0] model_window;
  logic [ TOTAL_BANKS-1:0] causes;
  logic [ TOTAL_BANKS-1:0] causes_q;
  logic                    reset_q;

  always_comb begin
    case (req_cmd)
      CMD_REFAB: length = windows[req_rank][0];
      CMD_REFSB: length = windows[req_rank][1];
      CMD_RFMAB: length = windows[req_rank][2];
      CMD_RFMSB: length = windows[req_rank][3];
      CMD_VRR:   length = windows[req_rank][4];
      default:   length = '0;
    endcase
  end

  for (genvar b = 0; b < TOTAL_BANKS; b++) begin : g_model
    localparam int Rank = b / BANKS;
    localparam int Bank = b % BANKS;
    logic                    hit;
    logic [WINDOW_WIDTH-1:0] aged;
    logic [WINDOW_WIDTH-1:0] fresh;

    assign hit   = hs && (req_rank == RANK_WIDTH'(Rank)) && req_banks[Bank];
    assign aged  = (left_q[b] == '0) ? '0 : left_q[b] - 1'b1;
    assign fresh = length - 1'b1;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        left_q[b] <= '0;
      end else if (hit && (fresh > aged)) begin
        left_q[b] <= fresh;
      end else begin
        left_q[b] <= aged;
      end
    end

    assign model_window[b] = left_q[b] != '0;
    assign causes[b] = ceiling_next[b] | hold_next[b] | drain_next[Rank][Bank]
        | rank_block_next[Rank];
  end

  always_ff @(posedge clk) begin
    reset_q  <= !rst_n;
    causes_q <= causes;
  end

  // ---------------------------------------------------------------------------
  // Watched windows
  // ---------------------------------------------------------------------------
  // Each bank follows one of its windows, chosen by the solver through
  // watch_start, to its end. The watch is never reloaded, so any later
  // window, shorter or longer, is seen against it.
  logic [TOTAL_BANKS-1:0] watch_open;

  for (genvar b = 0; b < TOTAL_BANKS; b++) begin : g_watch
    logic                    used_q;
    logic [WINDOW_WIDTH-1:0] left_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        used_q <= 1'b0;
        left_q <= '0;
      end else if (g_model[b].hit && watch_start && !used_q) begin
        used_q <= 1'b1;
        left_q <= length - 1'b1;
      end else if (left_q != '0) begin
        left_q <= left_q - 1'b1;
      end
    end

    assign watch_open[b] = left_q != '0;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The per-bank properties are checked on banks FIRST_BANK to LAST_BANK.
  // Proof tasks take a few banks each, which keeps every induction step
  // small.
  logic reset_state;

  assign reset_state = (&block_bus.blocked) && (block_bus.window == '0)
      && (rank_bus.window_open == '0);

  always_comb begin
    if (!init_q) begin
      // Reset and the cycle after it
      a_reset_blocked : assert (!reset_q || reset_state);
    end
  end

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank_open
    always_comb begin
      if (!init_q) begin
        // A rank's window flag is the OR of its banks' windows
        a_window_open : assert (rank_bus.window_open[r] == (|block_bus.window[r*BANKS+:BANKS]));
      end
    end
  end

  for (genvar b = FIRST_BANK; b <= LAST_BANK; b++) begin : g_check
    always_comb begin
      if (!init_q) begin
        // Window exactness, overlaps included
        a_window_exact : assert (block_bus.window[b] == model_window[b]);

        // Blocked mask is the windows and the causes of the cycle before
        a_blocked_exact :
        assert (reset_q || (block_bus.blocked[b] == (model_window[b] | causes_q[b])));

        // A later window never shortens an open one
        a_no_shorten : assert (!watch_open[b] || block_bus.window[b]);

        // Induction lemmas: the guard's counter matches the model, and a
        // watch never outlasts the model
        l_count_model : assert (u_guard.window_count_q[b] == left_q[b]);
        l_watch_model : assert (g_watch[b].left_q <= left_q[b]);
        l_reset_model : assert (!reset_q || ((left_q[b] == '0) && (g_watch[b].left_q == '0)));
      end
    end

    // Reachability: a shorter window lands on an open one, and a window
    // closes while a cause still blocks the bank
    logic shorter;
    logic closed_blocked;

    assign shorter = g_model[b].hit && g_watch[b].used_q && (g_watch[b].left_q > 2)
        && (length == WINDOW_MIN);
    assign closed_blocked = g_watch[b].used_q && !block_bus.window[b] && block_bus.blocked[b];

    always_comb begin
      if (!init_q && !reset_q) begin
        c_shorter_window : cover (shorter);
        c_close_with_cause : cover (closed_blocked);
      end
    end
  end

endmodule
