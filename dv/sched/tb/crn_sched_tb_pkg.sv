// =============================================================================
// crn_sched_tb_pkg.sv : scheduler testbench constants and helpers
// =============================================================================

package crn_sched_tb_pkg;

  import crn_sched_pkg::*;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [11:0] A_ID          = 12'h000;
  localparam logic [11:0] A_BUILD       = 12'h004;
  localparam logic [11:0] A_CTRL        = 12'h008;
  localparam logic [11:0] A_RANK_EN     = 12'h00C;
  localparam logic [11:0] A_STATUS      = 12'h010;
  localparam logic [11:0] A_ERR_STATUS  = 12'h014;
  localparam logic [11:0] A_ERR_CAPTURE = 12'h018;
  localparam logic [11:0] A_IRQ_EN      = 12'h01C;
  localparam logic [11:0] A_TIMING0     = 12'h040;
  localparam logic [11:0] A_POLICY0     = 12'h060;
  localparam logic [11:0] A_POLICY1     = 12'h064;
  localparam logic [11:0] A_POLICY2     = 12'h068;
  localparam logic [11:0] A_COUNTERS    = 12'h080;

  localparam int TIMING_REGS = 5;
  localparam int NUM_COUNTERS = 13;

  // Counter order from A_COUNTERS
  localparam int C_RD       = 0;
  localparam int C_WR       = 1;
  localparam int C_ACT      = 2;
  localparam int C_PRE      = 3;
  localparam int C_HIT      = 4;
  localparam int C_MISS     = 5;
  localparam int C_CONFLICT = 6;
  localparam int C_TURN     = 7;
  localparam int C_REFAB    = 8;
  localparam int C_REFSB    = 9;
  localparam int C_RFMAB    = 10;
  localparam int C_RFMSB    = 11;
  localparam int C_VRR      = 12;

  localparam logic [31:0] BUILD_VALUE = {SCHED_VERSION, 4'h0, 4'(NUM_RANKS), 8'(WQ_DEPTH), 8'(RQ_DEPTH)};

  // ---------------------------------------------------------------------------
  // Maintenance windows of the device model
  // ---------------------------------------------------------------------------
  // The engine's reset values, except TVRR, which is raised to 24 so that
  // TRAS + TRP fits the VRR window
  localparam int W_REFAB = 168;
  localparam int W_REFSB = 63;
  localparam int W_RFMAB = 168;
  localparam int W_RFMSB = 63;
  localparam int W_VRR   = 24;

  function automatic int window_of(input int cmd);
    case (cmd)
      MAINT_REFAB: return W_REFAB;
      MAINT_REFSB: return W_REFSB;
      MAINT_RFMAB: return W_RFMAB;
      MAINT_RFMSB: return W_RFMSB;
      default:     return W_VRR;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Data values
  // ---------------------------------------------------------------------------
  localparam longint UNWRITTEN = -2;
  localparam longint UNKNOWN = -1;
  localparam int LONG_AGO = -1_000_000;

  // ---------------------------------------------------------------------------
  // Request addresses
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [RANK_WIDTH-1:0]      rank;
    logic [GROUP_WIDTH-1:0]     group;
    logic [BANK_ADDR_WIDTH-1:0] bank;
    logic [ROW_WIDTH-1:0]       row;
    logic [COL_WIDTH-1:0]       col;
  } addr_t;

  localparam int ADDR_WIDTH = $bits(addr_t);

  function automatic addr_t make_addr(input int rank, input int group, input int bank,
                                      input int row, input int col);
    addr_t a;
    a.rank  = RANK_WIDTH'(rank);
    a.group = GROUP_WIDTH'(group);
    a.bank  = BANK_ADDR_WIDTH'(bank);
    a.row   = ROW_WIDTH'(row);
    a.col   = COL_WIDTH'(col);
    return a;
  endfunction

  function automatic int addr_flat(input addr_t a);
    return int'(a.rank) * BANKS + int'(a.group) * BANKS_PER_GROUP + int'(a.bank);
  endfunction

  // Maintenance target banks as a 128-bit mask
  function automatic logic [TOTAL_BANKS-1:0] maint_targets(input int cmd, input int rank,
                                                           input logic [BANKS-1:0] banks);
    logic [TOTAL_BANKS-1:0] m;
    m = '0;
    if ((cmd == MAINT_REFAB) || (cmd == MAINT_RFMAB)) m[rank*BANKS+:BANKS] = '1;
    else m[rank*BANKS+:BANKS] = banks;
    return m;
  endfunction

  function automatic int lowest_bit(input logic [BANKS-1:0] banks);
    for (int b = 0; b < BANKS; b++) if (banks[b]) return b;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Register words
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] timing_word(input timing_t t, input int k);
    logic [5:0] f[20];
    f = '{t.trcd, t.trp, t.tras, t.trc, t.trrd_s, t.trrd_l, t.tfaw, t.trefsbrd, t.trtp, t.twr,
          t.tccd_s, t.tccd_l, t.tccd_l_wr, t.twtr_s, t.twtr_l, t.trtw, t.trtrs, 6'd0, 6'd0, 6'd0};
    return {2'b0, f[4*k+3], 2'b0, f[4*k+2], 2'b0, f[4*k+1], 2'b0, f[4*k]};
  endfunction

  // The values with register k set to word w, the fields in the order above
  function automatic timing_t timing_with_word(input timing_t t, input int k, input logic [31:0] w);
    logic [5:0] f[20];
    f = '{t.trcd, t.trp, t.tras, t.trc, t.trrd_s, t.trrd_l, t.tfaw, t.trefsbrd, t.trtp, t.twr,
          t.tccd_s, t.tccd_l, t.tccd_l_wr, t.twtr_s, t.twtr_l, t.trtw, t.trtrs, 6'd0, 6'd0, 6'd0};
    for (int j = 0; j < 4; j++) f[4*k+j] = w[8*j+:6];
    return '{f[0], f[1], f[2], f[3], f[4], f[5], f[6], f[7], f[8], f[9], f[10], f[11], f[12], f[13],
             f[14], f[15], f[16]};
  endfunction

  function automatic logic [31:0] policy_word(input policy_t p, input int k);
    case (k)
      0:       return {2'b0, p.hit_cap, 2'b0, p.wr_min, 2'b0, p.wr_low, 2'b0, p.wr_high};
      1:       return {6'b0, p.page_timeout, p.wr_age_max};
      default: return {p.rd_age_max, 8'b0, p.maint_defer};
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  // Each model keeps its own xorshift state seeded from +SEED, so a run
  // repeats exactly in every simulator.
  function automatic longint unsigned rng_step(input longint unsigned s);
    longint unsigned n;
    n = s ^ (s << 13);
    n = n ^ (n >> 7);
    n = n ^ (n << 17);
    return n;
  endfunction

  function automatic longint unsigned rng_seed(input int seed, input int stream);
    longint unsigned s;
    s = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) << 16) ^ longint'(stream * 7919 + 1);
    if (s == 0) s = 64'h1;
    return rng_step(rng_step(s));
  endfunction

  function automatic int rng_pick(input longint unsigned s, input int n);
    if (n <= 1) return 0;
    return int'((s >> 11) % longint'(n));
  endfunction

endpackage
