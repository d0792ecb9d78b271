// =============================================================================
// crn_sched_tb_ref.sv : transaction-level reference model of the scheduler
// =============================================================================

module crn_sched_tb_ref
  import crn_sched_pkg::*;
#(
    parameter int READY_SLACK = 0
) (
    input logic                        clk,
    input logic                        rst_n,

    // Read request
    input logic                        rd_valid,
    input logic                        rd_ready,
    input logic [RANK_WIDTH-1:0]       rd_rank,
    input logic [GROUP_WIDTH-1:0]      rd_group,
    input logic [BANK_ADDR_WIDTH-1:0]  rd_bank,
    input logic [ROW_WIDTH-1:0]        rd_row,
    input logic [COL_WIDTH-1:0]        rd_col,
    input logic [TAG_WIDTH-1:0]        rd_tag,

    // Write request
    input logic                        wr_valid,
    input logic                        wr_ready,
    input logic [RANK_WIDTH-1:0]       wr_rank,
    input logic [GROUP_WIDTH-1:0]      wr_group,
    input logic [BANK_ADDR_WIDTH-1:0]  wr_bank,
    input logic [ROW_WIDTH-1:0]        wr_row,
    input logic [COL_WIDTH-1:0]        wr_col,
    input logic [TAG_WIDTH-1:0]        wr_tag,

    // Dropped requests
    input logic                        rd_drop_valid,
    input logic [TAG_WIDTH-1:0]        rd_drop_tag,
    input logic                        wr_drop_valid,
    input logic [TAG_WIDTH-1:0]        wr_drop_tag,

    // Row slot
    input logic                        row_valid,
    input logic [2:0]                  row_cmd,
    input logic [RANK_WIDTH-1:0]       row_rank,
    input logic [GROUP_WIDTH-1:0]      row_group,
    input logic [BANK_ADDR_WIDTH-1:0]  row_bank,
    input logic [ROW_WIDTH-1:0]        row_row,

    // Column slot
    input logic                        col_valid,
    input logic [1:0]                  col_cmd,
    input logic [RANK_WIDTH-1:0]       col_rank,
    input logic [GROUP_WIDTH-1:0]      col_group,
    input logic [BANK_ADDR_WIDTH-1:0]  col_bank,
    input logic [COL_WIDTH-1:0]        col_col,
    input logic [TAG_WIDTH-1:0]        col_tag,

    // Maintenance request
    input logic                        maint_valid,
    input logic                        maint_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Urgency changes no rule that the model checks
    input logic                        maint_urgent,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [2:0]                  maint_cmd,
    input logic [RANK_WIDTH-1:0]       maint_rank,
    input logic [BANKS-1:0]            maint_banks,
    input logic [ROW_WIDTH-1:0]        maint_row,

    // Blocked mask
    input logic [TOTAL_BANKS-1:0]      blocked,

    // ACT monitor
    input logic                        act_valid,
    input logic [RANK_WIDTH-1:0]       act_rank,
    input logic [BANK_WIDTH-1:0]       act_bank,
    input logic [ROW_WIDTH-1:0]        act_row,

    // Pending banks and rank stop
    /* verilator lint_off UNUSEDSIGNAL */
    // Outputs that this model does not check
    input logic [TOTAL_BANKS-1:0]      pending_banks,
    input logic [NUM_RANKS-1:0]        rank_stop,
    input logic [NUM_RANKS-1:0]        rank_closed,

    // APB4
    input logic                        psel,
    input logic                        penable,
    input logic                        pwrite,
    input logic [APB_ADDR_WIDTH-1:0]   paddr,
    input logic [APB_DATA_WIDTH-1:0]   pwdata,
    input logic [APB_DATA_WIDTH/8-1:0] pstrb,
    input logic [2:0]                  pprot,
    input logic [APB_DATA_WIDTH-1:0]   prdata,
    input logic                        pready,
    input logic                        pslverr,

    // Interrupt
    input logic                        irq
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ---------------------------------------------------------------------------
  // Model sizes
  // ---------------------------------------------------------------------------
  // Each queue gets twice its depth of model slots, so that an overfilled
  // queue is reported instead of lost
  localparam int QUEUE_SLOTS = 64;
  localparam int SLOTS       = 2 * QUEUE_SLOTS;
  localparam int GROUPS      = NUM_RANKS * BANK_GROUPS;
  localparam int TAGS        = 1 << TAG_WIDTH;
  localparam int NEVER       = -1000000;
  localparam int HISTORY     = 6;

  // ---------------------------------------------------------------------------
  // Register addresses
  // ---------------------------------------------------------------------------
  localparam logic [APB_ADDR_WIDTH-1:0] A_ID          = 12'h000;
  localparam logic [APB_ADDR_WIDTH-1:0] A_BUILD       = 12'h004;
  localparam logic [APB_ADDR_WIDTH-1:0] A_CTRL        = 12'h008;
  localparam logic [APB_ADDR_WIDTH-1:0] A_RANK_EN     = 12'h00C;
  localparam logic [APB_ADDR_WIDTH-1:0] A_STATUS      = 12'h010;
  localparam logic [APB_ADDR_WIDTH-1:0] A_ERR_CAPTURE = 12'h018;
  localparam logic [APB_ADDR_WIDTH-1:0] A_IRQ_EN      = 12'h01C;
  localparam logic [APB_ADDR_WIDTH-1:0] A_TIMING0     = 12'h040;
  localparam logic [APB_ADDR_WIDTH-1:0] A_TIMING4     = 12'h050;
  localparam logic [APB_ADDR_WIDTH-1:0] A_POLICY0     = 12'h060;
  localparam logic [APB_ADDR_WIDTH-1:0] A_POLICY1     = 12'h064;
  localparam logic [APB_ADDR_WIDTH-1:0] A_POLICY2     = 12'h068;
  localparam logic [APB_ADDR_WIDTH-1:0] A_COUNT_FIRST = 12'h080;
  localparam logic [APB_ADDR_WIDTH-1:0] A_COUNT_LAST  = 12'h0B0;

  // ---------------------------------------------------------------------------
  // Results read by the testbench
  // ---------------------------------------------------------------------------
  // Indices and cycle numbers are int throughout, wider than the tables they
  // address, and some results are read only by the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  int                      errors;
  int                      cycle;
  int                      column_checks;
  int                      column_decided;
  int                      column_undecided;
  int                      row_checks;
  int                      row_decided;
  int                      row_undecided;
  int                      row_maintenance;
  int                      late_kills;
  int                      row_idle_unexplained;
  int                      mode_decided;
  int                      mode_undecided;
  int                      accepted;
  int                      completed;
  int                      dropped;

  // Latency per tag, of the last request with that tag
  int                      read_handshake_cycle [TAGS];
  int                      read_column_cycle    [TAGS];
  int                      write_handshake_cycle[TAGS];
  int                      write_column_cycle   [TAGS];
  int                      read_latency_count;
  int                      read_latency_sum;
  int                      read_latency_max;
  int                      write_latency_count;
  int                      write_latency_sum;
  int                      write_latency_max;
  int                      last_latency;

  // ---------------------------------------------------------------------------
  // Registers as decoded from APB
  // ---------------------------------------------------------------------------
  timing_t                 timing;
  policy_t                 policy;
  logic [NUM_RANKS-1:0]    rank_enable;
  logic                    ctrl_enable;
  logic                    page_close;

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  bit                      e_valid [SLOTS];
  bit                      e_write [SLOTS];
  int                      e_seq   [SLOTS];
  int                      e_hs    [SLOTS];
  int                      e_rank  [SLOTS];
  int                      e_flat  [SLOTS];
  logic [ROW_WIDTH-1:0]    e_row   [SLOTS];
  logic [COL_WIDTH-1:0]    e_col   [SLOTS];
  logic [TAG_WIDTH-1:0]    e_tag   [SLOTS];
  logic [SLOTS-1:0]        e_deps  [SLOTS];
  int                      next_seq;

  // Drops owed in this cycle, from handshakes of the previous one
  bit                      read_drop_due;
  logic [TAG_WIDTH-1:0]    read_drop_tag;
  bit                      write_drop_due;
  logic [TAG_WIDTH-1:0]    write_drop_tag;

  // ---------------------------------------------------------------------------
  // Bank table rebuilt from the issued commands
  // ---------------------------------------------------------------------------
  bit                      b_open      [TOTAL_BANKS];
  logic [ROW_WIDTH-1:0]    b_row       [TOTAL_BANKS];
  int                      b_act       [TOTAL_BANKS];
  int                      b_pre       [TOTAL_BANKS];
  bit                      b_ap        [TOTAL_BANKS];
  int                      b_read      [TOTAL_BANKS];
  int                      b_write     [TOTAL_BANKS];
  int                      b_use       [TOTAL_BANKS];
  int                      b_hits_high [TOTAL_BANKS];
  int                      b_hits_low  [TOTAL_BANKS];
  bit                      b_vrr_hold  [TOTAL_BANKS];
  int                      b_vrr_start [TOTAL_BANKS];
  int                      b_vrr_end   [TOTAL_BANKS];
  int                      g_act       [GROUPS];
  int                      g_read      [GROUPS];
  int                      g_write     [GROUPS];
  int                      r_acts      [NUM_RANKS][4];
  int                      r_refsb     [NUM_RANKS];
  int                      r_read      [NUM_RANKS];
  int                      r_write     [NUM_RANKS];
  bit                      r_unknown   [NUM_RANKS];
  int                      bus_read;
  int                      reset_end;

  // ---------------------------------------------------------------------------
  // Port history
  // ---------------------------------------------------------------------------
  logic [TOTAL_BANKS-1:0]  blocked_d1;
  logic [TOTAL_BANKS-1:0]  blocked_d2;
  logic [NUM_RANKS-1:0]    stop_d1;
  logic [TOTAL_BANKS-1:0]  maint_target_d[HISTORY];
  bit                      maint_valid_d [HISTORY];
  int                      maint_rank_d  [HISTORY];
  bit                      in_reset_d1;

  // Maintenance request, as the pick's registered copy sees it
  bit                      req_valid_d1;
  bit                      req_valid_d2;
  logic [2:0]              req_cmd_d1;
  logic [2:0]              req_cmd_d2;
  int                      req_rank_d1;
  int                      req_rank_d2;
  logic [BANKS-1:0]        req_banks_d1;
  logic [BANKS-1:0]        req_banks_d2;
  logic [ROW_WIDTH-1:0]    req_row_d1;
  logic [ROW_WIDTH-1:0]    req_row_d2;
  bit                      req_urgent_d1;
  bit                      req_handshake_d1;
  int                      req_first_seen;
  bit                      served_surely;
  bit                      served_maybe;

  // APB outcome, decided in the setup phase
  bit                      setup_enable;
  bit                      setup_empty;
  int                      setup_read_count;
  int                      setup_write_count;
  bit                      setup_mode_known;
  bit                      setup_mode_write;
  logic [NUM_RANKS-1:0]    setup_rank_closed;
  bit                      setup_busy;
  int                      status_checks;

  // ---------------------------------------------------------------------------
  // Pick snapshot, the registered state that the pick of one cycle saw
  // ---------------------------------------------------------------------------
  int                      s_cycle;
  bit                      s_visible     [SLOTS];
  bit                      s_write       [SLOTS];
  int                      s_seq         [SLOTS];
  int                      s_flat        [SLOTS];
  int                      s_rank        [SLOTS];
  logic [ROW_WIDTH-1:0]    s_row         [SLOTS];
  row_state_e              s_state       [SLOTS];
  bit                      s_ready_strict[SLOTS];
  bit                      s_ready_loose [SLOTS];
  bit                      s_elig_strict [SLOTS];
  bit                      s_elig_loose  [SLOTS];
  bit                      s_base_strict [SLOTS];
  bit                      s_base_loose  [SLOTS];
  bit                      s_miss_strict [TOTAL_BANKS];
  bit                      s_miss_loose  [TOTAL_BANKS];
  bit                      s_rank_wait   [SLOTS];
  int                      s_read_count;
  int                      s_write_count;
  bit                      s_mode_read;
  bit                      s_mode_write;
  int                      s_occupancy;
  int                      s_page_timeout;
  int                      s_page_timeout_prev;

  // Mode trackers, one on strict and one on loose eligibility
  typedef struct {
    int occupancy_write;
    bit eligible_read;
    bit eligible_write;
    bit aged;
    bit aged_read;
  } mode_inputs_t;

  localparam int TRACKERS = 2;
  mode_inputs_t            inputs_now [TRACKERS];
  bit                      mode_prev  [TRACKERS];
  bit                      mode_cur   [TRACKERS];
  int                      drain      [TRACKERS];
  int                      reads      [TRACKERS];

  // ---------------------------------------------------------------------------
  // Errors and summary
  // ---------------------------------------------------------------------------
  task automatic flag(input string rule, input int tag, input string detail);
    errors++;
    $error("sched ref: cycle %0d tag %0d rule %s: %s", cycle, tag, rule, detail);
  endtask

  function automatic string direction(input bit write);
    return write ? "write" : "read";
  endfunction

  function automatic int outstanding();
    int count;
    count = int'(read_drop_due) + int'(write_drop_due);
    for (int i = 0; i < SLOTS; i++) if (e_valid[i]) count++;
    return count;
  endfunction

  function automatic int read_latency(input int tag);
    if (read_column_cycle[tag] < read_handshake_cycle[tag]) return -1;
    return read_column_cycle[tag] - read_handshake_cycle[tag];
  endfunction

  function automatic int write_latency(input int tag);
    if (write_column_cycle[tag] < write_handshake_cycle[tag]) return -1;
    return write_column_cycle[tag] - write_handshake_cycle[tag];
  endfunction

  function automatic int last_handshake_cycle(input bit write, input int tag);
    return write ? write_handshake_cycle[tag] : read_handshake_cycle[tag];
  endfunction

  task automatic report();
    $display("sched ref: %0d accepted, %0d completed, %0d dropped, %0d outstanding, %0d errors",
             accepted, completed, dropped, outstanding(), errors);
    $display("sched ref: column order %0d checked, %0d decided, %0d undecided",
             column_checks, column_decided, column_undecided);
    $display("sched ref: row order %0d checked, %0d decided, %0d undecided, %0d left to maintenance",
             row_checks, row_decided, row_undecided, row_maintenance);
    $display("sched ref: mode %0d decided, %0d undecided, %0d STATUS reads checked", mode_decided, mode_undecided,
             status_checks);
    $display("sched ref: %0d late kills seen at the ports, %0d empty row slots with a command surely ready and no kill",
             late_kills, row_idle_unexplained);
  endtask

  task automatic final_check();
    for (int i = 0; i < SLOTS; i++) begin
      if (e_valid[i]) begin
        flag("completeness", int'(e_tag[i]), $sformatf(
             "%s handshaken in cycle %0d never got its column command",
             direction(e_write[i]), e_hs[i]));
      end
    end
    if (read_drop_due) flag("completeness", int'(read_drop_tag), "read drop still owed");
    if (write_drop_due) flag("completeness", int'(write_drop_tag), "write drop still owed");
    report();
  endtask

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int flat_of(input int rank, input int group, input int bank);
    return rank * BANKS + group * BANKS_PER_GROUP + bank;
  endfunction

  function automatic logic [TOTAL_BANKS-1:0] rank_mask(input int rank);
    logic [TOTAL_BANKS-1:0] mask;
    mask = '0;
    for (int b = 0; b < BANKS; b++) mask[rank*BANKS+b] = 1'b1;
    return mask;
  endfunction

  function automatic int lowest_bit(input logic [BANKS-1:0] banks);
    for (int b = 0; b < BANKS; b++) if (banks[b]) return b;
    return 0;
  endfunction

  function automatic logic [TOTAL_BANKS-1:0] maint_targets(input logic [2:0] cmd, input int rank,
                                                             input logic [BANKS-1:0] banks);
    logic [TOTAL_BANKS-1:0] mask;
    int                     set;
    mask = '0;
    set  = lowest_bit(banks) % REFRESH_SETS;
    for (int b = 0; b < BANKS; b++) begin
      case (cmd)
        3'(MAINT_REFAB), 3'(MAINT_RFMAB): mask[rank*BANKS+b] = 1'b1;
        3'(MAINT_REFSB), 3'(MAINT_RFMSB): mask[rank*BANKS+b] = (b % REFRESH_SETS) == set;
        default: mask[rank*BANKS+b] = (b == lowest_bit(banks));
      endcase
    end
    return mask;
  endfunction

  // Banks that a row-slot command covers
  function automatic logic [TOTAL_BANKS-1:0] row_targets(input logic [2:0] cmd, input int rank,
                                                           input int group, input int bank);
    logic [TOTAL_BANKS-1:0] mask;
    mask = '0;
    for (int b = 0; b < BANKS; b++) begin
      case (cmd)
        3'(ROW_ACT), 3'(ROW_PRE):
        mask[rank*BANKS+b] = (b == group * BANKS_PER_GROUP + bank);
        3'(ROW_PRESB), 3'(ROW_REFSB), 3'(ROW_RFMSB):
        mask[rank*BANKS+b] = (b % REFRESH_SETS) == bank;
        default: mask[rank*BANKS+b] = 1'b1;
      endcase
    end
    return mask;
  endfunction

  function automatic bit same_address(input int i, input int rank, input int group, input int bank,
                                      input logic [ROW_WIDTH-1:0] row,
                                      input logic [COL_WIDTH-1:0] col);
    return (e_flat[i] == flat_of(rank, group, bank)) && (e_row[i] == row) && (e_col[i] == col);
  endfunction

  function automatic bit same_request(input logic [2:0] cmd, input int rank, input logic [BANKS-1:0] banks,
                                      input logic [ROW_WIDTH-1:0] row);
    return (maint_cmd == cmd) && (int'(maint_rank) == rank) && (maint_banks == banks) && (maint_row == row);
  endfunction

  // ---------------------------------------------------------------------------
  // Timing rules, command legal in cycle at
  // ---------------------------------------------------------------------------
  // Last precharge of the bank: a PRE, PREsb or PREab covering it, or the
  // auto-precharge point, found with the timing values in force
  function automatic int pre_point(input int flat);
    int point;
    point = b_pre[flat];
    if (b_ap[flat]) begin
      if (b_act[flat] + int'(timing.tras) > point) point = b_act[flat] + int'(timing.tras);
      if (b_read[flat] >= b_act[flat] && b_read[flat] + int'(timing.trtp) > point) begin
        point = b_read[flat] + int'(timing.trtp);
      end
      if (b_write[flat] >= b_act[flat] && b_write[flat] + int'(timing.twr) > point) begin
        point = b_write[flat] + int'(timing.twr);
      end
    end
    return point;
  endfunction

  function automatic bit act_legal(input int flat, input int at);
    int rank;
    int group;
    rank  = flat / BANKS;
    group = flat / BANKS_PER_GROUP;
    if (r_unknown[rank] || b_open[flat]) return 1'b0;
    if (at < pre_point(flat) + int'(timing.trp)) return 1'b0;
    if (at < b_act[flat] + int'(timing.trc)) return 1'b0;
    for (int g = rank * BANK_GROUPS; g < (rank + 1) * BANK_GROUPS; g++) begin
      if (at < g_act[g] + ((g == group) ? int'(timing.trrd_l) : int'(timing.trrd_s))) return 1'b0;
    end
    if (at < r_acts[rank][3] + int'(timing.tfaw)) return 1'b0;
    if (at < r_refsb[rank] + int'(timing.trefsbrd)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit pre_legal(input int flat, input int at);
    if (r_unknown[flat/BANKS] || !b_open[flat]) return 1'b0;
    if (at < b_act[flat] + int'(timing.tras)) return 1'b0;
    if (at < b_read[flat] + int'(timing.trtp)) return 1'b0;
    if (at < b_write[flat] + int'(timing.twr)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit column_legal(input int flat, input bit write, input int at, input bit rank_switch);
    int rank;
    int group;
    rank  = flat / BANKS;
    group = flat / BANKS_PER_GROUP;
    if (r_unknown[rank] || !b_open[flat]) return 1'b0;
    if (at < b_act[flat] + int'(timing.trcd)) return 1'b0;
    for (int g = rank * BANK_GROUPS; g < (rank + 1) * BANK_GROUPS; g++) begin
      if (write) begin
        if (at < g_write[g] + ((g == group) ? int'(timing.tccd_l_wr) : int'(timing.tccd_s))) return 1'b0;
      end else begin
        if (at < g_read[g] + ((g == group) ? int'(timing.tccd_l) : int'(timing.tccd_s))) return 1'b0;
        if (at < g_write[g] + ((g == group) ? int'(timing.twtr_l) : int'(timing.twtr_s))) return 1'b0;
      end
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (rank_switch && (r != rank)) begin
        if (at < r_write[r] + int'(timing.trtrs)) return 1'b0;
        if (!write && (at < r_read[r] + int'(timing.trtrs))) return 1'b0;
      end
    end
    if (write && (at < bus_read + int'(timing.trtw))) return 1'b0;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Mode rules
  // ---------------------------------------------------------------------------
  function automatic bit mode_next(input bit mode, input mode_inputs_t in, input int drained,
                                   input int read_count);
    if (mode) begin
      return !(in.eligible_read &&
               (!in.eligible_write ||
                ((drained >= int'(policy.wr_min)) &&
                 ((in.occupancy_write <= int'(policy.wr_low)) || in.aged_read))));
    end
    return in.eligible_write &&
           (!in.eligible_read ||
            ((read_count >= 1) && ((in.occupancy_write >= int'(policy.wr_high)) || in.aged)));
  endfunction


  // ---------------------------------------------------------------------------
  // State at reset
  // ---------------------------------------------------------------------------
  task automatic clear_state();
    for (int i = 0; i < SLOTS; i++) begin
      e_valid[i]   = 1'b0;
      e_deps[i]    = '0;
      s_visible[i] = 1'b0;
    end
    for (int b = 0; b < TOTAL_BANKS; b++) begin
      b_open[b]       = 1'b0;
      b_row[b]        = '0;
      b_act[b]        = NEVER;
      b_pre[b]        = NEVER;
      b_ap[b]         = 1'b0;
      b_read[b]       = NEVER;
      b_write[b]      = NEVER;
      b_use[b]        = NEVER;
      b_hits_high[b]  = 0;
      b_hits_low[b]   = 0;
      b_vrr_hold[b]   = 1'b0;
      b_vrr_start[b]  = NEVER;
      b_vrr_end[b]    = NEVER;
      s_miss_strict[b] = 1'b0;
      s_miss_loose[b]  = 1'b0;
    end
    for (int g = 0; g < GROUPS; g++) begin
      g_act[g]   = NEVER;
      g_read[g]  = NEVER;
      g_write[g] = NEVER;
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int k = 0; k < 4; k++) r_acts[r][k] = NEVER;
      r_refsb[r]   = NEVER;
      r_read[r]    = NEVER;
      r_write[r]   = NEVER;
      r_unknown[r] = 1'b1;
    end
    for (int h = 0; h < HISTORY; h++) begin
      maint_target_d[h] = '0;
      maint_valid_d[h]  = 1'b0;
      maint_rank_d[h]   = 0;
    end
    for (int k = 0; k < TRACKERS; k++) begin
      inputs_now[k] = '{0, 1'b0, 1'b0, 1'b0, 1'b0};
      mode_prev[k] = 1'b0;
      mode_cur[k]  = 1'b0;
      drain[k]     = 0;
      reads[k]     = 0;
    end
    bus_read       = NEVER;
    read_drop_due  = 1'b0;
    write_drop_due = 1'b0;
    blocked_d1     = '0;
    blocked_d2     = '0;
    stop_d1        = '0;
    req_valid_d1     = 1'b0;
    req_valid_d2     = 1'b0;
    req_cmd_d1       = '0;
    req_cmd_d2       = '0;
    req_rank_d1      = 0;
    req_rank_d2      = 0;
    req_banks_d1     = '0;
    req_banks_d2     = '0;
    req_row_d1       = '0;
    req_row_d2       = '0;
    req_urgent_d1    = 1'b0;
    req_handshake_d1 = 1'b0;
    req_first_seen   = NEVER;
    served_surely    = 1'b0;
    served_maybe     = 1'b0;
    setup_enable     = 1'b0;
    setup_empty      = 1'b1;
    s_read_count     = 0;
    s_write_count    = 0;
    s_cycle        = NEVER;
    s_mode_read    = 1'b1;
    s_mode_write   = 1'b0;
    s_occupancy    = 0;
    s_page_timeout = int'(POLICY_RESET.page_timeout);
    s_page_timeout_prev = int'(POLICY_RESET.page_timeout);
    timing         = TIMING_RESET;
    policy         = POLICY_RESET;
    rank_enable    = RANK_EN_RESET;
    ctrl_enable    = 1'b0;
    page_close     = 1'b0;
  endtask

  initial begin
    errors              = 0;
    cycle               = 0;
    column_checks       = 0;
    column_decided      = 0;
    column_undecided    = 0;
    row_checks          = 0;
    row_decided         = 0;
    row_undecided       = 0;
    row_maintenance     = 0;
    late_kills          = 0;
    row_idle_unexplained = 0;
    mode_decided        = 0;
    status_checks       = 0;
    mode_undecided      = 0;
    accepted            = 0;
    completed           = 0;
    dropped             = 0;
    next_seq            = 0;
    reset_end           = 0;
    in_reset_d1         = 1'b1;
    read_latency_count  = 0;
    read_latency_sum    = 0;
    read_latency_max    = 0;
    write_latency_count = 0;
    write_latency_sum   = 0;
    write_latency_max   = 0;
    last_latency        = -1;
    for (int t = 0; t < TAGS; t++) begin
      read_handshake_cycle[t]  = NEVER;
      read_column_cycle[t]     = NEVER;
      write_handshake_cycle[t] = NEVER;
      write_column_cycle[t]    = NEVER;
    end
    clear_state();
  end

  // ---------------------------------------------------------------------------
  // Pick snapshot
  // ---------------------------------------------------------------------------
  logic [TOTAL_BANKS-1:0] mask_bank_seen;
  logic [TOTAL_BANKS-1:0] mask_bank_maybe;
  logic [NUM_RANKS-1:0]   mask_act_seen;
  logic [NUM_RANKS-1:0]   mask_act_maybe;
  logic [TOTAL_BANKS-1:0] held_maybe;
  logic [TOTAL_BANKS-1:0] held_surely;
  logic [TOTAL_BANKS-1:0] cap_maybe;
  logic [TOTAL_BANKS-1:0] cap_surely;
  logic [TOTAL_BANKS-1:0] hit_block_maybe;
  logic [TOTAL_BANKS-1:0] hit_block_surely;
  bit                     s_deps_clear[SLOTS];

  task automatic take_snapshot();
    int           flat;
    int           rank;
    int           at;
    bit           queue_maybe;
    bit           queue_surely;
    bit           target_entry[2];
    logic [TOTAL_BANKS-1:0] kill;
    logic [TOTAL_BANKS-1:0] targets;
    mode_inputs_t in;

    at = cycle + 1;

    // Masks of the slot registers
    mask_bank_seen = '0;
    mask_act_seen  = '0;
    if (row_valid) begin
      mask_bank_seen = row_targets(row_cmd, int'(row_rank), int'(row_group), int'(row_bank));
      if ((row_cmd == 3'(ROW_ACT)) || (row_cmd == 3'(ROW_REFSB)) || (row_cmd == 3'(ROW_RFMSB))) begin
        mask_act_seen[row_rank] = 1'b1;
      end
    end
    if (col_valid) mask_bank_seen[flat_of(int'(col_rank), int'(col_group), int'(col_bank))] = 1'b1;

    // A row command killed or dropped in this cycle is not on the port, but
    // its masks still apply to this pick
    mask_bank_maybe = mask_bank_seen;
    mask_act_maybe  = mask_act_seen;
    if (!row_valid) begin
      kill = blocked & ~blocked_d2;
      for (int b = 0; b < TOTAL_BANKS; b++) begin
        if (kill[b]) begin
          mask_bank_maybe[b]      = 1'b1;
          mask_act_maybe[b/BANKS] = 1'b1;
        end
      end
      if (req_valid_d2 && !(maint_valid && same_request(req_cmd_d2, req_rank_d2, req_banks_d2, req_row_d2))) begin
        mask_bank_maybe |= rank_mask(req_rank_d2);
        mask_act_maybe[req_rank_d2] = 1'b1;
      end
    end

    // Mode of this pick
    s_mode_read  = 1'b0;
    s_mode_write = 1'b0;
    for (int k = 0; k < TRACKERS; k++) begin
      if (mode_cur[k]) s_mode_write = 1'b1;
      else s_mode_read = 1'b1;
    end

    // Maintenance holds, from the registered copy of the request
    held_maybe  = '0;
    held_surely = '0;
    if (req_valid_d1) begin
      targets = maint_targets(req_cmd_d1, req_rank_d1, req_banks_d1);
      if (req_handshake_d1) begin
        held_maybe  = targets;
        held_surely = targets;
      end else begin
        target_entry[0] = 1'b0;
        target_entry[1] = 1'b0;
        for (int i = 0; i < SLOTS; i++) if (e_valid[i] && targets[e_flat[i]]) target_entry[e_write[i]] = 1'b1;
        if (req_urgent_d1 || (cycle >= req_first_seen + 1 + int'(policy.maint_defer))) begin
          served_surely = 1'b1;
          served_maybe  = 1'b1;
        end
        if ((!s_mode_read || !target_entry[0]) && (!s_mode_write || !target_entry[1])) served_surely = 1'b1;
        if ((s_mode_read && !target_entry[0]) || (s_mode_write && !target_entry[1])) served_maybe = 1'b1;
        if (served_maybe) held_maybe = targets;
        if (served_surely) held_surely = targets;
      end
    end
    for (int b = 0; b < TOTAL_BANKS; b++) begin
      if (b_vrr_hold[b] || (b_vrr_end[b] >= cycle - 1)) begin
        held_maybe[b]  = 1'b1;
        held_surely[b] = 1'b1;
      end
      s_miss_strict[b] = 1'b0;
      s_miss_loose[b]  = 1'b0;
    end

    // Entry state and eligibility before the hit cap
    s_read_count  = 0;
    s_write_count = 0;
    for (int i = 0; i < SLOTS; i++) begin
      s_visible[i] = e_valid[i];
      if (e_valid[i]) begin
        if (e_write[i]) s_write_count++;
        else s_read_count++;
        flat         = e_flat[i];
        rank         = e_rank[i];
        s_write[i]   = e_write[i];
        s_seq[i]     = e_seq[i];
        s_flat[i]    = flat;
        s_rank[i]    = rank;
        s_row[i]     = e_row[i];
        if (r_unknown[rank]) s_state[i] = ROW_STATE_MISS;
        else if (b_open[flat] && (b_row[flat] == e_row[i])) s_state[i] = ROW_STATE_HIT;
        else if (b_open[flat]) s_state[i] = ROW_STATE_MISS;
        else s_state[i] = ROW_STATE_CLOSED;
        s_deps_clear[i]  = (e_deps[i] == '0);
        s_base_strict[i] = s_deps_clear[i] && !stop_d1[rank] && !r_unknown[rank] && !held_maybe[flat];
        s_base_loose[i]  = s_deps_clear[i] && !stop_d1[rank] && !r_unknown[rank] && !held_surely[flat];
        if (s_state[i] == ROW_STATE_MISS) begin
          if (s_base_strict[i]) s_miss_strict[flat] = 1'b1;
          if (s_base_loose[i]) s_miss_loose[flat] = 1'b1;
        end
      end
    end
    s_occupancy = s_read_count + s_write_count;

    // Hit cap, with the count bounded from both sides
    for (int b = 0; b < TOTAL_BANKS; b++) begin
      cap_surely[b] = b_hits_low[b] >= int'(policy.hit_cap);
      cap_maybe[b]  = b_hits_high[b] >= int'(policy.hit_cap);
    end

    // Eligible hits that hold back a PRE for a miss
    hit_block_maybe  = '0;
    hit_block_surely = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (s_visible[i]) begin
        flat = s_flat[i];
        if (s_state[i] == ROW_STATE_HIT) begin
          s_elig_strict[i] = s_base_strict[i] && !cap_maybe[flat];
          s_elig_loose[i]  = s_base_loose[i] && !cap_surely[flat];
          queue_maybe  = s_write[i] ? s_mode_write : s_mode_read;
          queue_surely = queue_maybe && (s_mode_read != s_mode_write);
          if (queue_maybe && s_base_loose[i]) hit_block_maybe[flat] = 1'b1;
          if (queue_surely && s_base_strict[i]) hit_block_surely[flat] = 1'b1;
        end else begin
          s_elig_strict[i] = s_base_strict[i];
          s_elig_loose[i]  = s_base_loose[i];
        end
      end
    end

    // Readiness of each entry's next command in the issue cycle
    for (int i = 0; i < SLOTS; i++) begin
      if (s_visible[i]) begin
        flat = s_flat[i];
        rank = s_rank[i];
        s_rank_wait[i] = 1'b0;
        case (s_state[i])
          ROW_STATE_HIT: begin
            s_ready_strict[i] = column_legal(flat, s_write[i], at - READY_SLACK, 1'b1) &&
                                !mask_bank_maybe[flat] && !col_valid;
            s_ready_loose[i]  = column_legal(flat, s_write[i], at, 1'b1) &&
                                !mask_bank_seen[flat] && !col_valid;
            s_rank_wait[i]    = column_legal(flat, s_write[i], at, 1'b0) && !s_ready_loose[i] &&
                                !mask_bank_maybe[flat] && !col_valid;
          end
          ROW_STATE_CLOSED: begin
            s_ready_strict[i] = act_legal(flat, at - READY_SLACK) && !blocked_d1[flat] &&
                                !mask_bank_maybe[flat] && !mask_act_maybe[rank];
            s_ready_loose[i]  = act_legal(flat, at) && !blocked_d1[flat] &&
                                !mask_bank_seen[flat] && !mask_act_seen[rank];
          end
          default: begin
            s_ready_strict[i] = pre_legal(flat, at - READY_SLACK) && !mask_bank_maybe[flat] &&
                                !(hit_block_maybe[flat] && !cap_surely[flat]);
            s_ready_loose[i]  = pre_legal(flat, at) && !mask_bank_seen[flat] &&
                                !(hit_block_surely[flat] && !cap_maybe[flat]);
          end
        endcase
      end
    end

    // Inputs of the mode rules, strict and loose
    for (int e = 0; e < TRACKERS; e++) begin
      in = '{0, 1'b0, 1'b0, 1'b0, 1'b0};
      for (int i = 0; i < SLOTS; i++) begin
        if (s_visible[i]) begin
          if (s_write[i]) in.occupancy_write++;
          if ((e == 0) ? s_elig_strict[i] : s_elig_loose[i]) begin
            if (s_write[i]) begin
              in.eligible_write = 1'b1;
              if (cycle - e_hs[i] >= int'(policy.wr_age_max)) in.aged = 1'b1;
            end else begin
              in.eligible_read = 1'b1;
              if (cycle - e_hs[i] >= int'(policy.rd_age_max)) in.aged_read = 1'b1;
            end
          end
        end
      end
      inputs_now[e] = in;
    end

    // The bank table can take the timeout with the value of the cycle before
    // the pick, which section 6.8 leaves open
    s_page_timeout_prev = s_page_timeout;
    s_page_timeout      = int'(policy.page_timeout);
    s_cycle = cycle;
  endtask

  // ---------------------------------------------------------------------------
  // Checks of the commands on the slots against the pick snapshot
  // ---------------------------------------------------------------------------
  int column_entry;

  function automatic longint priority_key(input int i, input bit write_mode);
    return (s_write[i] != write_mode) ? (longint'(1) << 40) + longint'(s_seq[i]) : longint'(s_seq[i]);
  endfunction

  task automatic check_column();
    bit     write;
    int     flat;
    int     near;
    int     passed;
    bit     undecided;
    int     others;
    int     oldest_loose;
    int     oldest_strict;
    bit     auto_pre;
    int     tag;

    column_entry = -1;
    if (!col_valid) return;
    write = col_cmd[1];
    auto_pre = col_cmd[0];
    tag   = int'(col_tag);
    flat  = flat_of(int'(col_rank), int'(col_group), int'(col_bank));
    near  = -1;
    for (int i = 0; i < SLOTS; i++) begin
      if (e_valid[i] && (e_write[i] == write) && (e_tag[i] == col_tag)) begin
        if ((e_flat[i] == flat) && (e_col[i] == col_col)) begin
          if ((column_entry < 0) || (e_seq[i] < e_seq[column_entry])) column_entry = i;
        end else if ((near < 0) || (e_seq[i] < e_seq[near])) begin
          near = i;
        end
      end
    end
    if (column_entry < 0) begin
      if (near >= 0) begin
        flag("completeness", tag, $sformatf(
             "%s column command to rank %0d bank %0d column 0x%0h, the request has bank %0d column 0x%0h",
             direction(write), int'(col_rank), flat % BANKS, col_col, e_flat[near] % BANKS,
             e_col[near]));
        column_entry = near;
      end else begin
        flag("completeness", tag, $sformatf("%s column command for a tag not outstanding",
                                            direction(write)));
      end
      return;
    end

    if ((s_cycle != cycle - 1) || !s_visible[column_entry] ||
        (s_seq[column_entry] != e_seq[column_entry])) begin
      flag("pipeline", tag, $sformatf("column command before the pick saw the request (handshake cycle %0d)",
                                      e_hs[column_entry]));
      return;
    end

    // Issued entry
    if (s_state[column_entry] != ROW_STATE_HIT) begin
      flag("row state", tag, "column command for a request that was no row hit in the pick cycle");
    end
    if (s_deps_clear[column_entry] && !s_elig_loose[column_entry]) begin
      flag("eligibility", tag, $sformatf(
           "column command while the request was not eligible (rank stop 0x%0h, hold %0d, hit cap %0d)",
           stop_d1, held_surely[flat], cap_surely[flat]));
    end
    if (r_unknown[col_rank]) begin
      flag("reset", tag, "column command to a rank before its start PREab");
    end

    // Mode
    if (s_mode_read != s_mode_write) begin
      mode_decided++;
      if (write != s_mode_write) begin
        flag("mode", tag, $sformatf("%s column command in %s mode", direction(write),
                                    direction(s_mode_write)));
      end
    end else begin
      mode_undecided++;
    end

    // FR-FCFS within the queue
    column_checks++;
    passed    = -1;
    undecided = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (s_visible[i] && (s_write[i] == write) && (s_seq[i] < s_seq[column_entry]) &&
          (s_state[i] == ROW_STATE_HIT)) begin
        if (s_ready_strict[i] && s_elig_strict[i]) begin
          if ((passed < 0) || (s_seq[i] < s_seq[passed])) passed = i;
        end else if (s_ready_loose[i] && s_elig_loose[i]) begin
          undecided = 1'b1;
        end
      end
    end
    oldest_loose  = -1;
    oldest_strict = -1;
    for (int i = 0; i < SLOTS; i++) begin
      if (s_visible[i] && (s_write[i] == write) && (s_state[i] == ROW_STATE_HIT)) begin
        if (s_elig_loose[i] && ((oldest_loose < 0) || (s_seq[i] < s_seq[oldest_loose]))) oldest_loose = i;
        if (s_elig_strict[i] && ((oldest_strict < 0) || (s_seq[i] < s_seq[oldest_strict]))) oldest_strict = i;
      end
    end
    if ((oldest_strict >= 0) && (oldest_strict == oldest_loose) && s_rank_wait[oldest_strict] &&
        s_elig_strict[oldest_strict] && (s_rank[oldest_strict] != int'(col_rank))) begin
      flag("fr-fcfs rank switch", tag, $sformatf(
           "column command to rank %0d while the oldest eligible hit tag %0d of rank %0d waited only for TRTRS",
           int'(col_rank), int'(e_tag[oldest_strict]), s_rank[oldest_strict]));
    end else if ((oldest_loose >= 0) && (oldest_strict != oldest_loose) && (s_rank[oldest_loose] != int'(col_rank)) &&
                 s_rank_wait[oldest_loose]) begin
      undecided = 1'b1;
    end
    if (passed >= 0) begin
      column_decided++;
      flag("fr-fcfs column", tag, $sformatf(
           "passed over the older ready eligible hit tag %0d (rank %0d bank %0d) in pick cycle %0d",
           int'(e_tag[passed]), s_rank[passed], s_flat[passed] % BANKS, s_cycle));
    end else if (undecided) begin
      column_undecided++;
    end else begin
      column_decided++;
    end

    // Auto-precharge choice
    others = 0;
    for (int i = 0; i < SLOTS; i++) begin
      if (s_visible[i] && (i != column_entry) && (s_flat[i] == flat) && (s_state[i] == ROW_STATE_HIT)) others++;
    end
    if (!page_close && auto_pre) begin
      flag("page policy", tag, "column command with auto-precharge in open-page mode");
    end else if (page_close && (auto_pre != (others == 0))) begin
      flag("page policy", tag, $sformatf("auto-precharge %0d with %0d other queued hits to the bank",
                                         auto_pre, others));
    end

    // Mode seen on the slot
    for (int k = 0; k < TRACKERS; k++) begin
      if (mode_prev[k] != write) begin
        mode_prev[k] = write;
        if (write) drain[k] = 0;
        else reads[k] = 0;
        mode_cur[k] = mode_next(write, inputs_now[k], drain[k], reads[k]);
      end
    end
  endtask

  // Pick state behind an order error, for triage
  task automatic describe_pick(input int passed, input int flat);
    int pf;
    pf = s_flat[passed];
    $display("sched ref: pick %0d mode read %0d write %0d (trackers %0d %0d, drain %0d %0d, reads %0d %0d)",
             s_cycle, s_mode_read, s_mode_write, mode_cur[0], mode_cur[1], drain[0], drain[1], reads[0],
             reads[1]);
    $display("sched ref: passed entry seq %0d hs %0d state %0d deps %0d base %0d %0d ready %0d %0d, bank open %0d row 0x%0h hit block %0d %0d cap %0d %0d hits %0d %0d held %0d %0d",
             s_seq[passed], e_hs[passed], s_state[passed], !s_deps_clear[passed], s_base_strict[passed],
             s_base_loose[passed], s_ready_strict[passed], s_ready_loose[passed], b_open[pf], b_row[pf],
             hit_block_maybe[pf], hit_block_surely[pf], cap_maybe[pf], cap_surely[pf], b_hits_low[pf],
             b_hits_high[pf], held_maybe[pf], held_surely[pf]);
    for (int i = 0; i < SLOTS; i++) begin
      if (s_visible[i] && (s_flat[i] == flat || s_flat[i] == pf)) begin
        $display("sched ref:   entry %s tag %0d seq %0d hs %0d bank %0d row 0x%0h state %0d elig %0d %0d ready %0d %0d",
                 direction(s_write[i]), int'(e_tag[i]), s_seq[i], e_hs[i], s_flat[i], s_row[i], s_state[i],
                 s_elig_strict[i], s_elig_loose[i], s_ready_strict[i], s_ready_loose[i]);
      end
    end
    $display("sched ref: issued bank %0d open %0d row 0x%0h, use %0d, policy HIT_CAP %0d PAGE_TIMEOUT %0d WR_HIGH %0d WR_LOW %0d WR_MIN %0d WR_AGE_MAX %0d RD_AGE_MAX %0d",
             flat, b_open[flat], b_row[flat], b_use[flat], policy.hit_cap, policy.page_timeout, policy.wr_high,
             policy.wr_low, policy.wr_min, policy.wr_age_max, policy.rd_age_max);
  endtask

  task automatic check_row_order(input bit is_act, input int flat);
    int     candidates;
    int     col_flat;
    int     passed   [2];
    bit     undecided;
    bit     any_eligible;
    bit     any_hit;
    bit     mode_possible[2];
    longint best     [2];

    if (s_cycle != cycle - 1) return;
    mode_possible[0] = s_mode_read;
    mode_possible[1] = s_mode_write;
    candidates   = 0;
    any_eligible = 1'b0;
    any_hit      = 1'b0;
    best[0]      = longint'(1) << 50;
    best[1]      = longint'(1) << 50;
    for (int i = 0; i < SLOTS; i++) begin
      if (s_visible[i] && (s_flat[i] == flat)) begin
        if (s_state[i] == ROW_STATE_HIT) any_hit = 1'b1;
        if (is_act ? ((s_state[i] == ROW_STATE_CLOSED) && (s_row[i] == row_row)) :
                     (s_state[i] == ROW_STATE_MISS)) begin
          candidates++;
          if (s_base_loose[i]) any_eligible = 1'b1;
          for (int m = 0; m < 2; m++) begin
            if (priority_key(i, m[0]) < best[m]) best[m] = priority_key(i, m[0]);
          end
        end
      end
    end

    // Cause of the command
    if (is_act && (candidates == 0)) begin
      flag("row order", -1, $sformatf("ACT to rank %0d bank %0d row 0x%0h with no queued request for it",
                                      flat / BANKS, flat % BANKS, row_row));
      return;
    end
    if (is_act && !any_eligible) begin
      flag("eligibility", -1, $sformatf("ACT to rank %0d bank %0d row 0x%0h for requests that were not eligible",
                                        flat / BANKS, flat % BANKS, row_row));
    end
    if (!is_act && (candidates > 0) && hit_block_surely[flat] && !cap_maybe[flat]) begin
      flag("row order", -1, $sformatf("PRE to rank %0d bank %0d while an eligible hit of the current mode waited",
                                      flat / BANKS, flat % BANKS));
    end
    if (!is_act && (candidates == 0)) begin
      if (page_close) begin
        flag("row order", -1, $sformatf("PRE to rank %0d bank %0d with no queued miss in adaptive close",
                                        flat / BANKS, flat % BANKS));
      end else if (any_hit || (cycle - b_use[flat] < s_page_timeout) &&
                               (cycle - b_use[flat] < s_page_timeout_prev)) begin
        flag("page timeout", -1, $sformatf(
             "PRE to rank %0d bank %0d with no queued miss, last used in cycle %0d, queued hit %0d",
             flat / BANKS, flat % BANKS, b_use[flat], any_hit));
      end
    end

    // Older ready requests of higher row-slot priority
    row_checks++;
    col_flat  = col_valid ? flat_of(int'(col_rank), int'(col_group), int'(col_bank)) : -1;
    undecided = 1'b0;
    for (int m = 0; m < 2; m++) begin
      passed[m] = -1;
      if (mode_possible[m]) begin
        for (int i = 0; i < SLOTS; i++) begin
          if (s_visible[i] && (s_state[i] != ROW_STATE_HIT) && (s_flat[i] != col_flat) &&
              (priority_key(i, m[0]) < best[m])) begin
            if (s_ready_strict[i] && s_elig_strict[i]) begin
              if ((passed[m] < 0) || (priority_key(i, m[0]) < priority_key(passed[m], m[0]))) passed[m] = i;
            end else if (s_ready_loose[i] && s_elig_loose[i]) begin
              undecided = 1'b1;
            end
          end
        end
      end
    end
    if ((!mode_possible[0] || (passed[0] >= 0)) && (!mode_possible[1] || (passed[1] >= 0))) begin
      row_decided++;
      describe_pick(mode_possible[0] ? passed[0] : passed[1], flat);
      flag("fr-fcfs row", -1, $sformatf(
           "%s to rank %0d bank %0d passed over the ready eligible %s tag %0d (rank %0d bank %0d, %s) in pick cycle %0d",
           is_act ? "ACT" : "PRE", flat / BANKS, flat % BANKS,
           direction(s_write[mode_possible[0] ? passed[0] : passed[1]]),
           int'(e_tag[mode_possible[0] ? passed[0] : passed[1]]),
           s_rank[mode_possible[0] ? passed[0] : passed[1]],
           s_flat[mode_possible[0] ? passed[0] : passed[1]] % BANKS,
           (s_state[mode_possible[0] ? passed[0] : passed[1]] == ROW_STATE_CLOSED) ? "ACT" : "PRE",
           s_cycle));
    end else if (undecided || (passed[0] >= 0) || (passed[1] >= 0)) begin
      row_undecided++;
    end else begin
      row_decided++;
    end
  endtask

  // Late kill seen at the ports (section 6.9). The row slot is empty,
  // although the pick of the cycle before had a row command of a queued entry
  // surely ready and eligible, and no maintenance command can have been
  // dropped by the handshake compare. Only the late kill of a queued ACT
  // empties the slot then, and it needs a bank with a queued ACT whose
  // blocked bit was low two cycles ago and is high now.
  task automatic check_idle_row();
    int col_flat;
    bit surely;
    bit cause;
    if (s_cycle != cycle - 1) return;
    if (req_valid_d2 && !(maint_valid && same_request(req_cmd_d2, req_rank_d2, req_banks_d2, req_row_d2))) return;
    col_flat = col_valid ? flat_of(int'(col_rank), int'(col_group), int'(col_bank)) : -1;
    surely   = 1'b0;
    cause    = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (s_visible[i]) begin
        if ((s_state[i] != ROW_STATE_HIT) && (s_flat[i] != col_flat) && s_ready_strict[i] && s_elig_strict[i]) begin
          surely = 1'b1;
        end
        if ((s_state[i] == ROW_STATE_CLOSED) && blocked[s_flat[i]] && !blocked_d2[s_flat[i]]) cause = 1'b1;
      end
    end
    if (!surely) return;
    if (cause) late_kills++;
    else row_idle_unexplained++;
  endtask

  task automatic check_row();
    int  flat;
    bit  handshake;
    bit  vrr;
    logic [TOTAL_BANKS-1:0] recent;

    // Closing PRE of a VRR, exactly TRAS after its handshake
    for (int b = 0; b < TOTAL_BANKS; b++) begin
      if (b_vrr_hold[b] && (cycle == b_vrr_start[b] + int'(timing.tras)) &&
          !(row_valid && (row_cmd == 3'(ROW_PRE)) &&
            (flat_of(int'(row_rank), int'(row_group), int'(row_bank)) == b))) begin
        flag("maintenance", -1, $sformatf("no closing PRE to rank %0d bank %0d of the VRR of cycle %0d",
                                          b / BANKS, b % BANKS, b_vrr_start[b]));
      end
    end

    if (!row_valid) begin
      check_idle_row();
      return;
    end
    handshake = maint_valid && maint_ready;
    vrr       = handshake && (maint_cmd == 3'(MAINT_VRR));
    flat      = flat_of(int'(row_rank), int'(row_group), int'(row_bank));

    // Start of a rank after reset
    if (r_unknown[row_rank]) begin
      if (row_cmd != 3'(ROW_PREAB)) begin
        flag("reset", -1, $sformatf("row command %0d to rank %0d before its first PREab", row_cmd, row_rank));
      end else if (cycle < reset_end + START_WAIT) begin
        flag("reset", -1, $sformatf("first PREab to rank %0d %0d cycles after reset", row_rank,
                                    cycle - reset_end));
      end
      return;
    end

    if ((row_cmd == 3'(ROW_ACT)) && !vrr) begin
      check_row_order(1'b1, flat);
    end else if ((row_cmd == 3'(ROW_PRE)) && !handshake) begin
      recent = maint_valid ? maint_targets(maint_cmd, int'(maint_rank), maint_banks) : '0;
      for (int h = 0; h < HISTORY; h++) if (maint_valid_d[h]) recent |= maint_target_d[h];
      if (recent[flat] || b_vrr_hold[flat]) row_maintenance++;
      else check_row_order(1'b0, flat);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Events of the cycle
  // ---------------------------------------------------------------------------
  task automatic complete(input int x);
    int flat;
    int group;
    int rank;
    int tag;
    int latency;
    bit write;

    write = e_write[x];
    flat  = e_flat[x];
    group = flat / BANKS_PER_GROUP;
    rank  = flat / BANKS;
    tag   = int'(e_tag[x]);

    // Dependencies
    for (int i = 0; i < SLOTS; i++) begin
      if (e_deps[x][i] && e_valid[i]) begin
        flag("order", tag, $sformatf("%s column command while the older %s tag %0d (handshake cycle %0d) to its address waits",
                                     direction(write), direction(e_write[i]),
                                     int'(e_tag[i]), e_hs[i]));
      end
    end

    // Latency
    latency      = cycle - e_hs[x];
    last_latency = latency;
    if (write) begin
      write_column_cycle[tag] = cycle;
      write_latency_count++;
      write_latency_sum += latency;
      if (latency > write_latency_max) write_latency_max = latency;
    end else begin
      read_column_cycle[tag] = cycle;
      read_latency_count++;
      read_latency_sum += latency;
      if (latency > read_latency_max) read_latency_max = latency;
    end

    // Bank table
    if (write) begin
      b_write[flat]  = cycle;
      g_write[group] = cycle;
      r_write[rank]  = cycle;
    end else begin
      b_read[flat]  = cycle;
      g_read[group] = cycle;
      r_read[rank]  = cycle;
      bus_read      = cycle;
    end
    b_use[flat] = cycle;
    if (s_miss_strict[flat]) b_hits_low[flat]++;
    if (s_miss_loose[flat]) b_hits_high[flat]++;
    // Auto-precharge, its point found in pre_point
    if (col_cmd[0]) begin
      b_open[flat] = 1'b0;
      b_ap[flat]   = 1'b1;
    end

    e_valid[x] = 1'b0;
    for (int i = 0; i < SLOTS; i++) e_deps[i][x] = 1'b0;
    completed++;
  endtask

  // A closed target bank of PREsb or PREab stays closed, and its tRP
  // restarts
  task automatic close_bank(input int flat);
    b_pre[flat]  = cycle;
    b_open[flat] = 1'b0;
    if (b_vrr_hold[flat]) begin
      b_vrr_hold[flat] = 1'b0;
      b_vrr_end[flat]  = cycle;
    end
  endtask

  task automatic apply_row();
    int                     flat;
    int                     rank;
    bit                     handshake;
    bit                     vrr;
    bit                     act_expected;
    logic [2:0]             expected_cmd;
    logic [TOTAL_BANKS-1:0] targets;

    handshake = maint_valid && maint_ready;
    vrr       = handshake && (maint_cmd == 3'(MAINT_VRR));
    rank      = int'(row_rank);
    flat      = flat_of(rank, int'(row_group), int'(row_bank));

    // Maintenance handshake and its row command
    if (handshake) begin
      case (maint_cmd)
        3'(MAINT_REFAB): expected_cmd = 3'(ROW_REFAB);
        3'(MAINT_REFSB): expected_cmd = 3'(ROW_REFSB);
        3'(MAINT_RFMAB): expected_cmd = 3'(ROW_RFMAB);
        3'(MAINT_RFMSB): expected_cmd = 3'(ROW_RFMSB);
        default:         expected_cmd = 3'(ROW_ACT);
      endcase
      if (!row_valid || (row_cmd != expected_cmd) || (row_rank != maint_rank) ||
          (vrr && ((row_row != maint_row) ||
                   (flat % BANKS != lowest_bit(maint_banks))))) begin
        flag("maintenance", -1, $sformatf("handshake of command %0d rank %0d without its row command", maint_cmd,
                                          maint_rank));
      end
    end

    // ACT monitor
    act_expected = row_valid && (row_cmd == 3'(ROW_ACT)) && !vrr;
    if (act_valid != act_expected) begin
      flag("act monitor", -1, $sformatf("act_valid %0d for row command valid %0d cmd %0d", act_valid,
                                        row_valid, row_cmd));
    end else if (act_expected && ((act_rank != row_rank) || (act_bank != {row_group, row_bank}) ||
                                  (act_row != row_row))) begin
      flag("act monitor", -1, "ACT monitor fields differ from the row slot");
    end

    if (!row_valid) return;
    case (row_cmd)
      3'(ROW_ACT): begin
        b_open[flat]      = 1'b1;
        b_ap[flat]        = 1'b0;
        b_row[flat]       = row_row;
        b_act[flat]       = cycle;
        b_use[flat]       = cycle;
        b_hits_high[flat] = 0;
        b_hits_low[flat]  = 0;
        g_act[flat/BANKS_PER_GROUP] = cycle;
        for (int k = 3; k > 0; k--) r_acts[rank][k] = r_acts[rank][k-1];
        r_acts[rank][0] = cycle;
        if (vrr) begin
          b_vrr_hold[flat]  = 1'b1;
          b_vrr_start[flat] = cycle;
        end
      end
      3'(ROW_PRE): close_bank(flat);
      3'(ROW_PRESB), 3'(ROW_PREAB): begin
        targets = row_targets(row_cmd, rank, int'(row_group), int'(row_bank));
        for (int b = 0; b < TOTAL_BANKS; b++) if (targets[b]) close_bank(b);
        if ((row_cmd == 3'(ROW_PREAB)) && r_unknown[rank]) begin
          for (int b = rank * BANKS; b < (rank + 1) * BANKS; b++) b_pre[b] = cycle;
          r_unknown[rank] = 1'b0;
        end
      end
      3'(ROW_REFSB), 3'(ROW_RFMSB): r_refsb[rank] = cycle;
      default: ;
    endcase
  endtask

  task automatic handshake(input bit write, input logic [RANK_WIDTH-1:0] rank,
                           input logic [GROUP_WIDTH-1:0] group, input logic [BANK_ADDR_WIDTH-1:0] bank,
                           input logic [ROW_WIDTH-1:0] row, input logic [COL_WIDTH-1:0] col,
                           input logic [TAG_WIDTH-1:0] tag);
    int slot;
    int youngest;
    int base;

    accepted++;
    if (write) begin
      write_handshake_cycle[tag] = cycle;
      write_column_cycle[tag]    = NEVER;
    end else begin
      read_handshake_cycle[tag] = cycle;
      read_column_cycle[tag]    = NEVER;
    end
    if (!ctrl_enable) begin
      flag("request port", int'(tag), $sformatf("%s handshake while CTRL.EN is clear", direction(write)));
    end
    if ((write ? s_write_count : s_read_count) >= (write ? WQ_DEPTH : RQ_DEPTH)) begin
      flag("request port", int'(tag), $sformatf("%s handshake with the queue full", direction(write)));
    end

    // Disabled rank
    if (!rank_enable[rank]) begin
      if (write) begin
        write_drop_due = 1'b1;
        write_drop_tag = tag;
      end else begin
        read_drop_due = 1'b1;
        read_drop_tag = tag;
      end
      return;
    end

    // Entry
    base = write ? QUEUE_SLOTS : 0;
    slot = -1;
    for (int i = base; i < base + QUEUE_SLOTS; i++) if (!e_valid[i] && (slot < 0)) slot = i;
    if (slot < 0) return;

    // Dependencies on older entries to the same address
    e_deps[slot] = '0;
    youngest     = -1;
    for (int i = 0; i < SLOTS; i++) begin
      if (e_valid[i] && same_address(i, int'(rank), int'(group), int'(bank), row, col)) begin
        if (e_write[i]) begin
          if ((youngest < 0) || (e_seq[i] > e_seq[youngest])) youngest = i;
        end else if (write) begin
          e_deps[slot][i] = 1'b1;
        end
      end
    end
    if (youngest >= 0) e_deps[slot][youngest] = 1'b1;

    e_valid[slot] = 1'b1;
    e_write[slot] = write;
    e_seq[slot]   = next_seq;
    e_hs[slot]    = cycle;
    e_rank[slot]  = int'(rank);
    e_flat[slot]  = flat_of(int'(rank), int'(group), int'(bank));
    e_row[slot]   = row;
    e_col[slot]   = col;
    e_tag[slot]   = tag;
    next_seq++;
  endtask

  // ---------------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------------
  function automatic bit mapped(input logic [APB_ADDR_WIDTH-1:0] addr);
    if (addr[1:0] != 2'b00) return 1'b0;
    if (addr <= A_IRQ_EN) return 1'b1;
    if ((addr >= A_TIMING0) && (addr <= A_TIMING4)) return 1'b1;
    if ((addr >= A_POLICY0) && (addr <= A_POLICY2)) return 1'b1;
    if ((addr >= A_COUNT_FIRST) && (addr <= A_COUNT_LAST)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit read_only(input logic [APB_ADDR_WIDTH-1:0] addr);
    return (addr == A_ID) || (addr == A_BUILD) || (addr == A_STATUS) || (addr == A_ERR_CAPTURE) ||
           (addr >= A_COUNT_FIRST);
  endfunction

  function automatic logic [31:0] pack4(input logic [5:0] f0, input logic [5:0] f1, input logic [5:0] f2,
                                        input logic [5:0] f3);
    return {2'b00, f3, 2'b00, f2, 2'b00, f1, 2'b00, f0};
  endfunction

  function automatic logic [31:0] register_word(input logic [APB_ADDR_WIDTH-1:0] addr);
    case (addr)
      A_CTRL:        return {30'd0, page_close, ctrl_enable};
      A_RANK_EN:     return {28'd0, rank_enable};
      12'h040:       return pack4(timing.trcd, timing.trp, timing.tras, timing.trc);
      12'h044:       return pack4(timing.trrd_s, timing.trrd_l, timing.tfaw, timing.trefsbrd);
      12'h048:       return pack4(timing.trtp, timing.twr, timing.tccd_s, timing.tccd_l);
      12'h04C:       return pack4(timing.tccd_l_wr, timing.twtr_s, timing.twtr_l, timing.trtw);
      A_TIMING4:     return {26'd0, timing.trtrs};
      A_POLICY0:     return pack4(policy.wr_high, policy.wr_low, policy.wr_min, policy.hit_cap);
      A_POLICY1:     return {6'd0, policy.page_timeout, policy.wr_age_max};
      A_POLICY2:     return {policy.rd_age_max, 8'd0, policy.maint_defer};
      default:       return 32'd0;
    endcase
  endfunction

  function automatic bit fields_below_min(input logic [APB_ADDR_WIDTH-1:0] addr, input logic [31:0] word);
    int fields;
    fields = (addr == A_TIMING4) ? 1 : 4;
    for (int f = 0; f < fields; f++) if (int'(word[8*f+:6]) < TIMING_MIN) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit policy_refused(input logic [APB_ADDR_WIDTH-1:0] addr, input logic [31:0] word);
    int high;
    int low;
    case (addr)
      A_POLICY0: begin
        high = int'(word[5:0]);
        low  = int'(word[13:8]);
        if ((high < 1) || (high > 32) || (low > 31) || (low >= high)) return 1'b1;
        if ((int'(word[21:16]) < 1) || (int'(word[21:16]) > 32)) return 1'b1;
        if (int'(word[29:24]) < 1) return 1'b1;
      end
      A_POLICY1: begin
        if (word[15:0] == 16'd0) return 1'b1;
        if (word[25:16] == 10'd0) return 1'b1;
      end
      A_POLICY2: if (word[31:16] == 16'd0) return 1'b1;
      default: ;
    endcase
    return 1'b0;
  endfunction

  task automatic apply_write(input logic [APB_ADDR_WIDTH-1:0] addr, input logic [31:0] word);
    case (addr)
      A_CTRL: begin
        ctrl_enable = word[0];
        page_close  = word[1];
      end
      A_RANK_EN: rank_enable = word[NUM_RANKS-1:0];
      12'h040: begin
        timing.trcd = word[5:0];
        timing.trp  = word[13:8];
        timing.tras = word[21:16];
        timing.trc  = word[29:24];
      end
      12'h044: begin
        timing.trrd_s   = word[5:0];
        timing.trrd_l   = word[13:8];
        timing.tfaw     = word[21:16];
        timing.trefsbrd = word[29:24];
      end
      12'h048: begin
        timing.trtp   = word[5:0];
        timing.twr    = word[13:8];
        timing.tccd_s = word[21:16];
        timing.tccd_l = word[29:24];
      end
      12'h04C: begin
        timing.tccd_l_wr = word[5:0];
        timing.twtr_s    = word[13:8];
        timing.twtr_l    = word[21:16];
        timing.trtw      = word[29:24];
      end
      A_TIMING4: timing.trtrs = word[5:0];
      A_POLICY0: begin
        policy.wr_high = word[5:0];
        policy.wr_low  = word[13:8];
        policy.wr_min  = word[21:16];
        policy.hit_cap = word[29:24];
      end
      A_POLICY1: begin
        policy.wr_age_max   = word[15:0];
        policy.page_timeout = word[25:16];
      end
      A_POLICY2: begin
        policy.maint_defer = word[7:0];
        policy.rd_age_max  = word[31:16];
      end
      default: ;
    endcase
  endtask

  task automatic apply_apb();
    logic [31:0] strobe;
    logic [31:0] merged;
    bit          refused;

    // The lock is taken in the setup phase, from the state of that cycle
    if (psel && !penable) begin
      setup_enable      = ctrl_enable;
      setup_empty       = s_occupancy == 0;
      setup_read_count  = s_read_count;
      setup_write_count = s_write_count;
      setup_mode_known  = s_mode_read != s_mode_write;
      setup_mode_write  = s_mode_write;
      setup_rank_closed = rank_closed;
      setup_busy        = (s_occupancy != 0) || row_valid || col_valid;
    end
    if (!(psel && penable && pready)) return;

    // STATUS, read in the setup phase
    if (!pwrite && (paddr == A_STATUS) && !pslverr) begin
      status_checks++;
      if ((int'(prdata[13:8]) != setup_read_count) || (int'(prdata[21:16]) != setup_write_count) ||
          (prdata[7:4] != setup_rank_closed) || (setup_mode_known && (prdata[1] != setup_mode_write)) ||
          (prdata[0] && setup_busy)) begin
        flag("register", -1, $sformatf(
             "STATUS 0x%08h, expected %0d reads, %0d writes, rank_closed 0x%0h, write mode %0d%s, idle only when empty",
             prdata, setup_read_count, setup_write_count, setup_rank_closed, setup_mode_write,
             setup_mode_known ? "" : " (undecided)"));
      end
    end
    for (int b = 0; b < 4; b++) strobe[8*b+:8] = {8{pstrb[b]}};
    merged  = (register_word(paddr) & ~strobe) | (pwdata & strobe);
    refused = !mapped(paddr);
    if (!refused && pwrite) begin
      if (read_only(paddr)) refused = 1'b1;
      else if ((paddr == A_CTRL) && (merged[1] != page_close)) refused = setup_enable || !setup_empty;
      else if ((paddr == A_RANK_EN) || ((paddr >= A_TIMING0) && (paddr <= A_TIMING4))) begin
        refused = setup_enable || !setup_empty;
        if ((paddr != A_RANK_EN) && fields_below_min(paddr, merged)) refused = 1'b1;
      end else if (policy_refused(paddr, merged)) refused = 1'b1;
    end
    if (pslverr != refused) begin
      flag("register", -1, $sformatf("APB %s 0x%03h data 0x%08h: PSLVERR expected %0d seen %0d",
                                     pwrite ? "write" : "read", paddr, pwdata, refused, pslverr));
    end
    if (pwrite && !refused) apply_write(paddr, merged);
  endtask

  // ---------------------------------------------------------------------------
  // Cycle step
  // ---------------------------------------------------------------------------
  task automatic check_quiet(input string when);
    if (rd_ready || wr_ready || maint_ready || row_valid || col_valid || act_valid || rd_drop_valid ||
        wr_drop_valid) begin
      flag("reset", -1, $sformatf("ready or valid output high %s", when));
    end
  endtask

  // Ready is a register that follows EN and the valid entries of the cycle
  task automatic check_ready();
    bit read_expected;
    bit write_expected;
    read_expected  = ctrl_enable && (s_read_count < RQ_DEPTH);
    write_expected = ctrl_enable && (s_write_count < WQ_DEPTH);
    if (rd_ready != read_expected) begin
      flag("request port", -1, $sformatf("rd_ready %0d with EN %0d and %0d valid read entries", rd_ready,
                                         ctrl_enable, s_read_count));
    end
    if (wr_ready != write_expected) begin
      flag("request port", -1, $sformatf("wr_ready %0d with EN %0d and %0d valid write entries", wr_ready,
                                         ctrl_enable, s_write_count));
    end
  endtask

  task automatic apply_events();
    // Drops owed from the previous cycle
    if (rd_drop_valid != read_drop_due) begin
      flag("drop", int'(rd_drop_tag), $sformatf("rd_drop_valid %0d, a drop was %0sowed", rd_drop_valid,
                                                read_drop_due ? "" : "not "));
    end else if (read_drop_due && (rd_drop_tag != read_drop_tag)) begin
      flag("drop", int'(rd_drop_tag), $sformatf("read drop tag, expected %0d", read_drop_tag));
    end
    if (wr_drop_valid != write_drop_due) begin
      flag("drop", int'(wr_drop_tag), $sformatf("wr_drop_valid %0d, a drop was %0sowed", wr_drop_valid,
                                                write_drop_due ? "" : "not "));
    end else if (write_drop_due && (wr_drop_tag != write_drop_tag)) begin
      flag("drop", int'(wr_drop_tag), $sformatf("write drop tag, expected %0d", write_drop_tag));
    end
    dropped += int'(read_drop_due) + int'(write_drop_due);
    read_drop_due  = 1'b0;
    write_drop_due = 1'b0;

    if (column_entry >= 0) complete(column_entry);
    apply_row();

    // The write of a pair is the older one
    if (wr_valid && wr_ready) handshake(1'b1, wr_rank, wr_group, wr_bank, wr_row, wr_col, wr_tag);
    if (rd_valid && rd_ready) handshake(1'b0, rd_rank, rd_group, rd_bank, rd_row, rd_col, rd_tag);

    // Port history
    blocked_d2 = blocked_d1;
    blocked_d1 = blocked;
    stop_d1    = rank_stop;
    for (int h = HISTORY - 1; h > 0; h--) begin
      maint_valid_d[h]  = maint_valid_d[h-1];
      maint_target_d[h] = maint_target_d[h-1];
      maint_rank_d[h]   = maint_rank_d[h-1];
    end
    maint_valid_d[0]  = maint_valid;
    maint_target_d[0] = maint_valid ? maint_targets(maint_cmd, int'(maint_rank), maint_banks) : '0;
    maint_rank_d[0]   = int'(maint_rank);

    // Request as first seen, served, handshaken or withdrawn
    if (!maint_valid || !req_valid_d1 || req_handshake_d1 ||
        !same_request(req_cmd_d1, req_rank_d1, req_banks_d1, req_row_d1)) begin
      req_first_seen = cycle;
      served_surely  = 1'b0;
      served_maybe   = 1'b0;
    end
    req_valid_d2     = req_valid_d1;
    req_cmd_d2       = req_cmd_d1;
    req_rank_d2      = req_rank_d1;
    req_banks_d2     = req_banks_d1;
    req_row_d2       = req_row_d1;
    req_valid_d1     = maint_valid;
    req_cmd_d1       = maint_cmd;
    req_rank_d1      = int'(maint_rank);
    req_banks_d1     = maint_banks;
    req_row_d1       = maint_row;
    req_urgent_d1    = maint_urgent;
    req_handshake_d1 = maint_valid && maint_ready;
  endtask

  // The drain and read counts of a decision cover the commands up to the
  // cycle before
  task automatic advance_modes();
    for (int k = 0; k < TRACKERS; k++) begin
      mode_prev[k] = mode_cur[k];
      mode_cur[k]  = mode_next(mode_prev[k], inputs_now[k], drain[k], reads[k]);
      if (mode_cur[k] && !mode_prev[k]) drain[k] = 0;
      else if (col_valid && col_cmd[1]) drain[k]++;
      if (!mode_cur[k] && mode_prev[k]) reads[k] = 0;
      else if (col_valid && !col_cmd[1]) reads[k]++;
    end
  endtask

  // Slot trace for triage, +REF_TRACE=FIRST:LAST
  int    trace_first = 0;
  int    trace_last = -1;
  string trace_range;
  initial begin
    if ($value$plusargs("REF_TRACE=%s", trace_range)) begin
      if ($sscanf(trace_range, "%d:%d", trace_first, trace_last) != 2) trace_last = -1;
    end
  end

  task automatic trace();
    if ((cycle < trace_first) || (cycle > trace_last)) return;
    $display("trace %0d: mode %0d %0d drain %0d reads %0d | row %0d cmd %0d bank %0d row 0x%0h | col %0d cmd %0d bank %0d tag %0d | hs %0d | rd %0d%0d wr %0d%0d | occ rd %0d wr %0d",
             cycle, mode_cur[0], mode_cur[1], drain[0], reads[0], row_valid, row_cmd,
             flat_of(int'(row_rank), int'(row_group), int'(row_bank)), row_row, col_valid, col_cmd,
             flat_of(int'(col_rank), int'(col_group), int'(col_bank)), col_tag, maint_valid && maint_ready,
             rd_valid, rd_ready, wr_valid, wr_ready, s_read_count, s_write_count);
    $display("trace %0d: maint valid %0d urgent %0d cmd %0d rank %0d banks 0x%08h ready %0d, first seen %0d served %0d %0d, MAINT_DEFER %0d, APB %0d%0d%0d 0x%03h 0x%08h",
             cycle, maint_valid, maint_urgent, maint_cmd, maint_rank, maint_banks, maint_ready, req_first_seen,
             served_maybe, served_surely, policy.maint_defer, psel, penable, pwrite, paddr, pwdata);
    $display("trace %0d: mode inputs of the last decision: write occupancy %0d eligible read %0d write %0d aged write %0d read %0d",
             cycle, inputs_now[0].occupancy_write, inputs_now[0].eligible_read, inputs_now[0].eligible_write,
             inputs_now[0].aged, inputs_now[0].aged_read);
  endtask

  task automatic step();
    trace();
    if (!rst_n) begin
      check_quiet("in reset");
      clear_state();
      in_reset_d1 = 1'b1;
    end else begin
      if (in_reset_d1) begin
        check_quiet("in the first cycle after reset");
        reset_end = cycle;
      end
      check_column();
      check_row();
      take_snapshot();
      if (!in_reset_d1) check_ready();
      apply_events();
      advance_modes();

      // A register write of this cycle is in force from the next one, so the
      // mode decision of this cycle uses the old policy
      apply_apb();
      in_reset_d1 = 1'b0;
    end
    cycle++;
  endtask

  always @(posedge clk) step();
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
