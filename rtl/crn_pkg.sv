// =============================================================================
// crn_pkg.sv : Cornet-RFM shared constants and types
// =============================================================================

package crn_pkg;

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
  localparam int TRACKER_ENTRIES = 16;
  localparam int ACT_LANES       = 2;

  localparam int RANK_WIDTH      = $clog2(NUM_RANKS);
  localparam int BANK_WIDTH      = $clog2(BANKS);
  localparam int SET_WIDTH       = $clog2(REFRESH_SETS);
  localparam int FLAT_BANK_WIDTH = $clog2(TOTAL_BANKS);

  // ---------------------------------------------------------------------------
  // Specification constants
  // ---------------------------------------------------------------------------
  localparam int T_URGENT_MAX    = 48;
  localparam int URGENT_BUDGET   = 2 * NUM_RANKS * T_URGENT_MAX;
  localparam int TRK_ACT_SPACING = 8;
  localparam int SLOTS_PER_ROUND = REFRESH_SETS;

  // ---------------------------------------------------------------------------
  // Field widths
  // ---------------------------------------------------------------------------
  localparam int FRAC_BITS          = 8;
  localparam int TREFI_INT_WIDTH    = 16;
  localparam int TREFI_WIDTH        = TREFI_INT_WIDTH + FRAC_BITS;
  localparam int WINDOW_WIDTH       = 10;
  localparam int RAA_WIDTH          = 10;
  localparam int OWED_WIDTH         = 8;
  localparam int AGE_WIDTH          = 7;
  localparam int ROUNDS_WIDTH       = 3;
  localparam int FORCE_WIDTH        = 5;
  localparam int TRK_PERIOD_WIDTH   = 10;
  localparam int RADIUS_WIDTH       = 3;
  localparam int TRK_GAP_WIDTH      = 8;
  localparam int TRK_COUNT_WIDTH    = 16;
  localparam int EVENT_COUNT_WIDTH  = 32;
  localparam int APB_ADDR_WIDTH     = 12;
  localparam int APB_DATA_WIDTH     = 32;
  localparam int URGENT_TIMER_WIDTH = $clog2(T_URGENT_MAX + 1);
  localparam int SPACING_WIDTH      = $clog2(TRK_ACT_SPACING);

  // ---------------------------------------------------------------------------
  // Legal register ranges
  // ---------------------------------------------------------------------------
  localparam logic [TREFI_WIDTH-1:0]  TREFI_MIN        = 24'h00_8000;
  localparam logic [WINDOW_WIDTH-1:0] WINDOW_MIN       = 10'd2;
  localparam int                      POSTPONE_MAX_MIN = 2;
  localparam int                      POSTPONE_MAX_MAX = 4;
  localparam int                      PULLIN_MAX_MAX   = 4;
  localparam int                      TRK_PERIOD_MIN   = 16;
  localparam int                      RADIUS_MIN       = 1;
  localparam int                      RADIUS_MAX       = 4;

  // ---------------------------------------------------------------------------
  // Reset values of the configuration set (480 MHz clock)
  // ---------------------------------------------------------------------------
  localparam logic [TREFI_WIDTH-1:0]      TREFI_RESET        = 24'(3744 << FRAC_BITS);
  localparam logic [WINDOW_WIDTH-1:0]     TRFC_AB_RESET      = 10'd168;
  localparam logic [WINDOW_WIDTH-1:0]     TRFC_SB_RESET      = 10'd63;
  localparam logic [WINDOW_WIDTH-1:0]     TRFM_AB_RESET      = 10'd168;
  localparam logic [WINDOW_WIDTH-1:0]     TRFM_SB_RESET      = 10'd63;
  localparam logic [WINDOW_WIDTH-1:0]     TVRR_RESET         = 10'd23;
  localparam logic [ROUNDS_WIDTH-1:0]     POSTPONE_MAX_RESET = 3'd4;
  localparam logic [ROUNDS_WIDTH-1:0]     PULLIN_MAX_RESET   = 3'd4;
  localparam logic [FORCE_WIDTH-1:0]      FORCE_LEVEL_RESET  = 5'd12;
  localparam logic [RAA_WIDTH-1:0]        RAA_IMT_RESET      = 10'd64;
  localparam logic [RAA_WIDTH-1:0]        RAA_MMT_RESET      = 10'd192;
  localparam logic [RAA_WIDTH-1:0]        REF_DEC_RESET      = 10'd64;
  localparam logic [RAA_WIDTH-1:0]        RFM_DEC_RESET      = 10'd64;
  localparam logic [TRK_PERIOD_WIDTH-1:0] TRK_PERIOD_RESET   = 10'd64;
  localparam logic [RADIUS_WIDTH-1:0]     RADIUS_RESET       = 3'd2;
  localparam logic [TRK_GAP_WIDTH-1:0]    TRK_GAP_RESET      = 8'd2;
  localparam logic [ROW_WIDTH-1:0]        ROW_MAX_RESET      = '1;

  // ---------------------------------------------------------------------------
  // Commands and deadline classes
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    CMD_REFAB = 3'd0,
    CMD_REFSB = 3'd1,
    CMD_RFMAB = 3'd2,
    CMD_RFMSB = 3'd3,
    CMD_VRR   = 3'd4
  } cmd_e;

  typedef enum logic [1:0] {
    CLASS_PULLIN  = 2'd0,
    CLASS_DUE     = 2'd1,
    CLASS_CEILING = 2'd2,
    CLASS_FORCED  = 2'd3
  } class_e;

  // ---------------------------------------------------------------------------
  // Rank life cycle
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    RANK_DISABLED     = 3'd0,
    RANK_OPENING      = 3'd1,
    RANK_ACTIVE       = 3'd2,
    RANK_SETTLING     = 3'd3,
    RANK_SELF_REFRESH = 3'd4
  } rank_state_e;

  // ---------------------------------------------------------------------------
  // Error causes, in ERR_STATUS bit order
  // ---------------------------------------------------------------------------
  typedef enum int unsigned {
    ERR_ACT_BLOCKED  = 0,
    ERR_ACT_SAME_RANK = 1,
    ERR_ACT_SPACING  = 2,
    ERR_ACT_RANK_OFF = 3,
    ERR_LATE_REFRESH = 4,
    ERR_URGENT_LATE  = 5
  } error_e;

  localparam int NUM_ERRORS     = 6;
  localparam int NUM_ACT_ERRORS = 4;

  // ---------------------------------------------------------------------------
  // Configuration set, one active copy per rank
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TREFI_WIDTH-1:0]      trefi;
    logic [WINDOW_WIDTH-1:0]     trfc_ab;
    logic [WINDOW_WIDTH-1:0]     trfc_sb;
    logic [WINDOW_WIDTH-1:0]     trfm_ab;
    logic [WINDOW_WIDTH-1:0]     trfm_sb;
    logic [WINDOW_WIDTH-1:0]     tvrr;
    logic [ROUNDS_WIDTH-1:0]     postpone_max;
    logic [ROUNDS_WIDTH-1:0]     pullin_max;
    logic [FORCE_WIDTH-1:0]      force_level;
    logic                        ref_per_bank;
    logic                        rfm_all_bank;
    logic                        trk_en;
    logic [RAA_WIDTH-1:0]        raa_imt;
    logic [RAA_WIDTH-1:0]        raa_mmt;
    logic [RAA_WIDTH-1:0]        ref_dec;
    logic [RAA_WIDTH-1:0]        rfm_dec;
    logic [TRK_PERIOD_WIDTH-1:0] trk_period;
    logic [RADIUS_WIDTH-1:0]     blast_radius;
    logic [TRK_GAP_WIDTH-1:0]    trk_gap;
    logic [ROW_WIDTH-1:0]        row_max;
  } cfg_t;

  localparam cfg_t CFG_RESET = '{
    trefi:        TREFI_RESET,
    trfc_ab:      TRFC_AB_RESET,
    trfc_sb:      TRFC_SB_RESET,
    trfm_ab:      TRFM_AB_RESET,
    trfm_sb:      TRFM_SB_RESET,
    tvrr:         TVRR_RESET,
    postpone_max: POSTPONE_MAX_RESET,
    pullin_max:   PULLIN_MAX_RESET,
    force_level:  FORCE_LEVEL_RESET,
    ref_per_bank: 1'b0,
    rfm_all_bank: 1'b0,
    trk_en:       1'b0,
    raa_imt:      RAA_IMT_RESET,
    raa_mmt:      RAA_MMT_RESET,
    ref_dec:      REF_DEC_RESET,
    rfm_dec:      RFM_DEC_RESET,
    trk_period:   TRK_PERIOD_RESET,
    blast_radius: RADIUS_RESET,
    trk_gap:      TRK_GAP_RESET,
    row_max:      ROW_MAX_RESET
  };

  // ---------------------------------------------------------------------------
  // Bank masks
  // ---------------------------------------------------------------------------
  // Bank index is group * BANKS_PER_GROUP + bank address, so a same-bank set
  // is every BANKS_PER_GROUP-th bit starting at the bank address.
  localparam logic [BANKS-1:0] SET0_BANKS = {BANK_GROUPS{{(BANKS_PER_GROUP - 1) {1'b0}}, 1'b1}};

  function automatic logic [BANKS-1:0] set_banks(input logic [SET_WIDTH-1:0] set);
    return SET0_BANKS << set;
  endfunction

  function automatic logic [SET_WIDTH-1:0] bank_set(input logic [BANK_WIDTH-1:0] bank);
    return bank[SET_WIDTH-1:0];
  endfunction

  function automatic logic [BANKS-1:0] cmd_banks(input cmd_e cmd, input logic [SET_WIDTH-1:0] set,
                                                 input logic [BANK_WIDTH-1:0] bank);
    case (cmd)
      CMD_REFAB, CMD_RFMAB: return '1;
      CMD_REFSB, CMD_RFMSB: return set_banks(set);
      default:              return {{(BANKS - 1) {1'b0}}, 1'b1} << bank;
    endcase
  endfunction

  function automatic logic is_refresh(input cmd_e cmd);
    return (cmd == CMD_REFAB) || (cmd == CMD_REFSB);
  endfunction

  function automatic logic is_rfm(input cmd_e cmd);
    return (cmd == CMD_RFMAB) || (cmd == CMD_RFMSB);
  endfunction

  // Slots consumed by a refresh command
  function automatic logic [2:0] refresh_slots(input cmd_e cmd);
    case (cmd)
      CMD_REFAB: return 3'(SLOTS_PER_ROUND);
      CMD_REFSB: return 3'd1;
      default:   return 3'd0;
    endcase
  endfunction

endpackage
