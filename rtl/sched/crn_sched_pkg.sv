// =============================================================================
// crn_sched_pkg.sv : command scheduler constants and types
// =============================================================================

package crn_sched_pkg;

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int NUM_RANKS       = 4;
  localparam int BANK_GROUPS     = 8;
  localparam int BANKS_PER_GROUP = 4;
  localparam int BANKS           = BANK_GROUPS * BANKS_PER_GROUP;
  localparam int REFRESH_SETS    = BANKS_PER_GROUP;
  localparam int TOTAL_BANKS     = NUM_RANKS * BANKS;
  localparam int ROW_WIDTH       = 18;
  localparam int COL_WIDTH       = 7;
  localparam int TAG_WIDTH       = 7;
  localparam int RQ_DEPTH        = 32;
  localparam int WQ_DEPTH        = 32;

  localparam int RANK_WIDTH      = $clog2(NUM_RANKS);
  localparam int GROUP_WIDTH     = $clog2(BANK_GROUPS);
  localparam int BANK_ADDR_WIDTH = $clog2(BANKS_PER_GROUP);
  localparam int BANK_WIDTH      = $clog2(BANKS);
  localparam int SET_WIDTH       = $clog2(REFRESH_SETS);
  localparam int FLAT_BANK_WIDTH = $clog2(TOTAL_BANKS);
  localparam int RQ_INDEX_WIDTH  = $clog2(RQ_DEPTH);
  localparam int WQ_INDEX_WIDTH  = $clog2(WQ_DEPTH);
  localparam int RQ_COUNT_WIDTH  = $clog2(RQ_DEPTH + 1);
  localparam int WQ_COUNT_WIDTH  = $clog2(WQ_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Specification constants
  // ---------------------------------------------------------------------------
  localparam int T_URGENT_MAX    = 48;
  localparam int START_WAIT      = 1024;
  localparam int TIMING_MIN      = 2;

  // ---------------------------------------------------------------------------
  // Field widths
  // ---------------------------------------------------------------------------
  localparam int TIMING_WIDTH       = 6;
  localparam int MARK_WIDTH         = 6;
  localparam int HIT_CAP_WIDTH      = 6;
  localparam int AGE_MAX_WIDTH      = 16;
  localparam int PAGE_TIMEOUT_WIDTH = 10;
  localparam int DEFER_WIDTH        = 8;
  localparam int EVENT_COUNT_WIDTH  = 32;
  localparam int APB_ADDR_WIDTH     = 12;
  localparam int APB_DATA_WIDTH     = 32;
  localparam int START_WAIT_WIDTH   = $clog2(START_WAIT + 1);
  localparam int URGENT_TIMER_WIDTH = $clog2(T_URGENT_MAX + 1);

  // ---------------------------------------------------------------------------
  // Maintenance commands, the engine's request codes
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    MAINT_REFAB = 3'd0,
    MAINT_REFSB = 3'd1,
    MAINT_RFMAB = 3'd2,
    MAINT_RFMSB = 3'd3,
    MAINT_VRR   = 3'd4
  } maint_cmd_e;

  // ---------------------------------------------------------------------------
  // Row-slot and column-slot commands
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ROW_ACT   = 3'd0,
    ROW_PRE   = 3'd1,
    ROW_PRESB = 3'd2,
    ROW_PREAB = 3'd3,
    ROW_REFAB = 3'd4,
    ROW_REFSB = 3'd5,
    ROW_RFMAB = 3'd6,
    ROW_RFMSB = 3'd7
  } row_cmd_e;

  typedef enum logic [1:0] {
    COL_RD  = 2'd0,
    COL_RDA = 2'd1,
    COL_WR  = 2'd2,
    COL_WRA = 2'd3
  } col_cmd_e;

  // ---------------------------------------------------------------------------
  // Request and entry row state
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [RANK_WIDTH-1:0]      rank;
    logic [GROUP_WIDTH-1:0]     group;
    logic [BANK_ADDR_WIDTH-1:0] bank;
    logic [ROW_WIDTH-1:0]       row;
    logic [COL_WIDTH-1:0]       col;
    logic [TAG_WIDTH-1:0]       tag;
  } req_t;

  typedef enum logic [1:0] {
    ROW_STATE_CLOSED = 2'd0,
    ROW_STATE_HIT    = 2'd1,
    ROW_STATE_MISS   = 2'd2
  } row_state_e;

  // ---------------------------------------------------------------------------
  // Timing registers, in controller cycles
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TIMING_WIDTH-1:0] trcd;
    logic [TIMING_WIDTH-1:0] trp;
    logic [TIMING_WIDTH-1:0] tras;
    logic [TIMING_WIDTH-1:0] trc;
    logic [TIMING_WIDTH-1:0] trrd_s;
    logic [TIMING_WIDTH-1:0] trrd_l;
    logic [TIMING_WIDTH-1:0] tfaw;
    logic [TIMING_WIDTH-1:0] trefsbrd;
    logic [TIMING_WIDTH-1:0] trtp;
    logic [TIMING_WIDTH-1:0] twr;
    logic [TIMING_WIDTH-1:0] tccd_s;
    logic [TIMING_WIDTH-1:0] tccd_l;
    logic [TIMING_WIDTH-1:0] tccd_l_wr;
    logic [TIMING_WIDTH-1:0] twtr_s;
    logic [TIMING_WIDTH-1:0] twtr_l;
    logic [TIMING_WIDTH-1:0] trtw;
    logic [TIMING_WIDTH-1:0] trtrs;
  } timing_t;

  // DDR5 at a 1,920 MHz DRAM clock, rounded per slot pair
  localparam timing_t TIMING_RESET = '{
    trcd:      6'd8,
    trp:       6'd8,
    tras:      6'd16,
    trc:       6'd24,
    trrd_s:    6'd2,
    trrd_l:    6'd3,
    tfaw:      6'd8,
    trefsbrd:  6'd15,
    trtp:      6'd5,
    twr:       6'd25,
    tccd_s:    6'd2,
    tccd_l:    6'd3,
    tccd_l_wr: 6'd5,
    twtr_s:    6'd11,
    twtr_l:    6'd15,
    trtw:      6'd3,
    trtrs:     6'd3
  };

  // ---------------------------------------------------------------------------
  // Policy registers
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [MARK_WIDTH-1:0]         wr_high;
    logic [MARK_WIDTH-1:0]         wr_low;
    logic [MARK_WIDTH-1:0]         wr_min;
    logic [HIT_CAP_WIDTH-1:0]      hit_cap;
    logic [AGE_MAX_WIDTH-1:0]      wr_age_max;
    logic [AGE_MAX_WIDTH-1:0]      rd_age_max;
    logic [PAGE_TIMEOUT_WIDTH-1:0] page_timeout;
    logic [DEFER_WIDTH-1:0]        maint_defer;
  } policy_t;

  localparam policy_t POLICY_RESET = '{
    wr_high:      6'd24,
    wr_low:       6'd8,
    wr_min:       6'd8,
    hit_cap:      6'd16,
    wr_age_max:   16'd1024,
    rd_age_max:   16'd512,
    page_timeout: 10'd64,
    maint_defer:  8'd64
  };

  localparam logic [NUM_RANKS-1:0] RANK_EN_RESET = '1;

  // ---------------------------------------------------------------------------
  // Error causes, in ERR_STATUS bit order
  // ---------------------------------------------------------------------------
  typedef enum int unsigned {
    ERR_RD_RANK_OFF    = 0,
    ERR_WR_RANK_OFF    = 1,
    ERR_URGENT_LATE    = 2,
    ERR_MAINT_RANK_OFF = 3
  } error_e;

  localparam int NUM_ERRORS = 4;
  localparam int ERR_CAUSE_WIDTH = $clog2(NUM_ERRORS);

  // First error of a set, as ERR_CAPTURE shows it
  typedef struct packed {
    logic                       valid;
    logic [TAG_WIDTH-1:0]       tag;
    logic [RANK_WIDTH-1:0]      rank;
    logic [ERR_CAUSE_WIDTH-1:0] cause;
  } err_capture_t;

  // ---------------------------------------------------------------------------
  // Event counters, in address order
  // ---------------------------------------------------------------------------
  typedef enum int unsigned {
    COUNT_RD       = 0,
    COUNT_WR       = 1,
    COUNT_ACT      = 2,
    COUNT_PRE      = 3,
    COUNT_HIT      = 4,
    COUNT_MISS     = 5,
    COUNT_CONFLICT = 6,
    COUNT_TURN     = 7,
    COUNT_REFAB    = 8,
    COUNT_REFSB    = 9,
    COUNT_RFMAB    = 10,
    COUNT_RFMSB    = 11,
    COUNT_VRR      = 12
  } count_e;

  localparam int NUM_EVENT_COUNTERS = 13;

  typedef logic [EVENT_COUNT_WIDTH-1:0] event_count_t;

  // ---------------------------------------------------------------------------
  // Block identifier
  // ---------------------------------------------------------------------------
  localparam logic [31:0] SCHED_ID = 32'h4352_4E53;
  localparam logic [7:0]  SCHED_VERSION = 8'h10;

  // ---------------------------------------------------------------------------
  // Bank helpers
  // ---------------------------------------------------------------------------
  // Bank index is group * BANKS_PER_GROUP + bank address, flat index is
  // rank * BANKS + bank index, as in the engine's masks.
  localparam logic [BANKS-1:0] SET0_BANKS = {BANK_GROUPS{{(BANKS_PER_GROUP - 1) {1'b0}}, 1'b1}};

  function automatic logic [BANKS-1:0] set_banks(input logic [SET_WIDTH-1:0] set);
    return SET0_BANKS << set;
  endfunction

  function automatic logic [BANK_WIDTH-1:0] bank_index(input logic [GROUP_WIDTH-1:0] group,
                                                       input logic [BANK_ADDR_WIDTH-1:0] bank);
    return {group, bank};
  endfunction

  function automatic logic [FLAT_BANK_WIDTH-1:0] flat_bank(input logic [RANK_WIDTH-1:0] rank,
                                                           input logic [GROUP_WIDTH-1:0] group,
                                                           input logic [BANK_ADDR_WIDTH-1:0] bank);
    return {rank, group, bank};
  endfunction

  function automatic logic maint_all_bank(input maint_cmd_e cmd);
    return (cmd == MAINT_REFAB) || (cmd == MAINT_RFMAB);
  endfunction

  function automatic logic maint_same_bank(input maint_cmd_e cmd);
    return (cmd == MAINT_REFSB) || (cmd == MAINT_RFMSB);
  endfunction

endpackage
