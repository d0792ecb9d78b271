// =============================================================================
// crn_tb_pkg.sv : testbench register map, configuration and helpers
// =============================================================================

package crn_tb_pkg;

  // ---------------------------------------------------------------------------
  // Geometry and constants
  // ---------------------------------------------------------------------------
  localparam int RANKS = 4;
  localparam int BANKS = 32;
  localparam int SETS = 4;
  localparam int FLAT_BANKS = RANKS * BANKS;
  localparam int LANES = 2;
  localparam int URGENT_MAX = 48;
  localparam int ACT_SPACING = 8;
  localparam int SLOTS_PER_ROUND = 4;
  localparam int FRAC_ONE = 256;
  localparam int RAA_SAT = 1023;

  // Largest TRK_GAP
  localparam int TRK_GAP_MAX = 255;

  // Bank closing time of the scheduler model (tRC in controller cycles)
  localparam int T_RC = 22;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [11:0] A_CTRL = 12'h000;
  localparam logic [11:0] A_RANK_EN = 12'h004;
  localparam logic [11:0] A_IRQ_EN = 12'h008;
  localparam logic [11:0] A_ERR_STATUS = 12'h00C;
  localparam logic [11:0] A_TREFI = 12'h010;
  localparam logic [11:0] A_TRFC = 12'h014;
  localparam logic [11:0] A_TRFM = 12'h018;
  localparam logic [11:0] A_TVRR = 12'h01C;
  localparam logic [11:0] A_CREDIT = 12'h020;
  localparam logic [11:0] A_MODE = 12'h024;
  localparam logic [11:0] A_RAA_TH = 12'h028;
  localparam logic [11:0] A_RAA_DEC = 12'h02C;
  localparam logic [11:0] A_TRK_CFG = 12'h030;
  localparam logic [11:0] A_ROW_MAX = 12'h034;
  localparam logic [11:0] A_ERR_CAPTURE = 12'h040;
  localparam logic [11:0] A_BUILD = 12'h0F8;
  localparam logic [11:0] A_ID = 12'h0FC;
  localparam logic [11:0] A_RANK_STATUS = 12'h100;
  localparam logic [11:0] A_REF_COUNT = 12'h104;
  localparam logic [11:0] A_RFM_COUNT = 12'h108;
  localparam logic [11:0] A_VRR_COUNT = 12'h10C;
  localparam int RANK_STRIDE = 32;

  localparam logic [31:0] ID_VALUE = 32'h4352_4E31;

  // ---------------------------------------------------------------------------
  // Commands, rank states and errors
  // ---------------------------------------------------------------------------
  localparam int C_REFAB = 0;
  localparam int C_REFSB = 1;
  localparam int C_RFMAB = 2;
  localparam int C_RFMSB = 3;
  localparam int C_VRR = 4;

  localparam int S_DISABLED = 0;
  localparam int S_OPENING = 1;
  localparam int S_ACTIVE = 2;
  localparam int S_SETTLING = 3;
  localparam int S_SELF_REFRESH = 4;

  localparam int E_ACT_BLOCKED = 0;
  localparam int E_ACT_SAME_RANK = 1;
  localparam int E_ACT_SPACING = 2;
  localparam int E_ACT_RANK_OFF = 3;
  localparam int E_LATE_REFRESH = 4;
  localparam int E_URGENT_LATE = 5;
  localparam int NUM_ERRORS = 6;

  // ---------------------------------------------------------------------------
  // Scheduler model settings
  // ---------------------------------------------------------------------------
  localparam int TRAFFIC_IDLE = 0;
  localparam int TRAFFIC_RANDOM = 1;
  localparam int TRAFFIC_SATURATED = 2;
  localparam int TRAFFIC_HAMMER = 3;

  localparam int READY_COOP = 0;
  localparam int READY_RANDOM = 1;
  localparam int READY_WITHHOLD = 2;
  localparam int READY_HIGH = 3;

  localparam int URGENT_EXACT = 0;
  localparam int URGENT_RANDOM = 1;

  // ---------------------------------------------------------------------------
  // Configuration set, as the registers hold it
  // ---------------------------------------------------------------------------
  typedef struct {
    int trefi;
    int trfc_ab;
    int trfc_sb;
    int trfm_ab;
    int trfm_sb;
    int tvrr;
    int postpone_max;
    int pullin_max;
    int force_level;
    int ref_per_bank;
    int rfm_all_bank;
    int trk_en;
    int raa_imt;
    int raa_mmt;
    int ref_dec;
    int rfm_dec;
    int trk_period;
    int blast_radius;
    int trk_gap;
    int row_max;
  } cfg_t;

  function automatic cfg_t cfg_reset();
    cfg_t c;
    c.trefi        = 'h0EA000;
    c.trfc_ab      = 168;
    c.trfc_sb      = 63;
    c.trfm_ab      = 168;
    c.trfm_sb      = 63;
    c.tvrr         = 23;
    c.postpone_max = 4;
    c.pullin_max   = 4;
    c.force_level  = 12;
    c.ref_per_bank = 0;
    c.rfm_all_bank = 0;
    c.trk_en       = 0;
    c.raa_imt      = 64;
    c.raa_mmt      = 192;
    c.ref_dec      = 64;
    c.rfm_dec      = 64;
    c.trk_period   = 64;
    c.blast_radius = 2;
    c.trk_gap      = 2;
    c.row_max      = 'h3FFFF;
    return c;
  endfunction

  // Longest of the five windows, the OPENING time
  function automatic int cfg_longest(input cfg_t c);
    int l;
    l = c.trfc_ab;
    if (c.trfc_sb > l) l = c.trfc_sb;
    if (c.trfm_ab > l) l = c.trfm_ab;
    if (c.trfm_sb > l) l = c.trfm_sb;
    if (c.tvrr > l) l = c.tvrr;
    return l;
  endfunction

  function automatic int cmd_window(input cfg_t c, input int cmd);
    case (cmd)
      C_REFAB: return c.trfc_ab;
      C_REFSB: return c.trfc_sb;
      C_RFMAB: return c.trfm_ab;
      C_RFMSB: return c.trfm_sb;
      default: return c.tvrr;
    endcase
  endfunction

  function automatic int cmd_slots(input int cmd);
    case (cmd)
      C_REFAB: return SLOTS_PER_ROUND;
      C_REFSB: return 1;
      default: return 0;
    endcase
  endfunction

  function automatic bit cmd_is_ref(input int cmd);
    return (cmd == C_REFAB) || (cmd == C_REFSB);
  endfunction

  function automatic bit cmd_is_rfm(input int cmd);
    return (cmd == C_RFMAB) || (cmd == C_RFMSB);
  endfunction

  function automatic logic [31:0] set_mask(input int set);
    logic [31:0] m;
    m = '0;
    for (int g = 0; g < BANKS / SETS; g++) m[g*SETS+set] = 1'b1;
    return m;
  endfunction

  function automatic string cmd_name(input int cmd);
    case (cmd)
      C_REFAB: return "REFab";
      C_REFSB: return "REFsb";
      C_RFMAB: return "RFMab";
      C_RFMSB: return "RFMsb";
      C_VRR:   return "VRR";
      default: return "bad";
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Register words
  // ---------------------------------------------------------------------------
  function automatic bit is_shadow(input logic [11:0] addr);
    return (addr >= A_TREFI) && (addr <= A_ROW_MAX);
  endfunction

  // Writable bits of each register, zero for read-only and unmapped words
  function automatic logic [31:0] write_mask(input logic [11:0] addr);
    case (addr)
      A_CTRL:       return 32'h0000_0001;
      A_RANK_EN:    return 32'h0000_000F;
      A_IRQ_EN:     return 32'h0000_003F;
      A_ERR_STATUS: return 32'h0000_003F;
      A_TREFI:      return 32'h00FF_FFFF;
      A_TRFC:       return 32'h03FF_03FF;
      A_TRFM:       return 32'h03FF_03FF;
      A_TVRR:       return 32'h0000_03FF;
      A_CREDIT:     return 32'h0000_1F77;
      A_MODE:       return 32'h0000_0007;
      A_RAA_TH:     return 32'h03FF_03FF;
      A_RAA_DEC:    return 32'h03FF_03FF;
      A_TRK_CFG:    return 32'hFF07_03FF;
      A_ROW_MAX:    return 32'h0003_FFFF;
      default:      return 32'h0;
    endcase
  endfunction

  function automatic bit addr_mapped(input logic [11:0] addr);
    if (addr[1:0] != 2'b00) return 1'b0;
    if (addr <= A_ROW_MAX) return 1'b1;
    if ((addr >= A_ERR_CAPTURE) && (int'(addr) < int'(A_ERR_CAPTURE) + 4 * NUM_ERRORS)) return 1'b1;
    if ((addr == A_BUILD) || (addr == A_ID)) return 1'b1;
    if ((addr >= A_RANK_STATUS) && (int'(addr) < int'(A_RANK_STATUS) + RANKS * RANK_STRIDE)) begin
      return (addr[4:0] <= 5'h0C);
    end
    return 1'b0;
  endfunction

  function automatic bit addr_read_only(input logic [11:0] addr);
    return addr_mapped(addr) && (write_mask(addr) == 32'h0);
  endfunction

  function automatic logic [31:0] cfg_word(input cfg_t c, input logic [11:0] addr);
    logic [31:0] w;
    w = '0;
    case (addr)
      A_TREFI:   w[23:0] = c.trefi[23:0];
      A_TRFC: begin
        w[9:0]   = c.trfc_ab[9:0];
        w[25:16] = c.trfc_sb[9:0];
      end
      A_TRFM: begin
        w[9:0]   = c.trfm_ab[9:0];
        w[25:16] = c.trfm_sb[9:0];
      end
      A_TVRR:    w[9:0] = c.tvrr[9:0];
      A_CREDIT: begin
        w[2:0]  = c.postpone_max[2:0];
        w[6:4]  = c.pullin_max[2:0];
        w[12:8] = c.force_level[4:0];
      end
      A_MODE: begin
        w[0] = c.ref_per_bank[0];
        w[1] = c.rfm_all_bank[0];
        w[2] = c.trk_en[0];
      end
      A_RAA_TH: begin
        w[9:0]   = c.raa_imt[9:0];
        w[25:16] = c.raa_mmt[9:0];
      end
      A_RAA_DEC: begin
        w[9:0]   = c.ref_dec[9:0];
        w[25:16] = c.rfm_dec[9:0];
      end
      A_TRK_CFG: begin
        w[9:0]   = c.trk_period[9:0];
        w[18:16] = c.blast_radius[2:0];
        w[31:24] = c.trk_gap[7:0];
      end
      A_ROW_MAX: w[17:0] = c.row_max[17:0];
      default:   w = '0;
    endcase
    return w;
  endfunction

  function automatic cfg_t cfg_apply(input cfg_t c, input logic [11:0] addr, input logic [31:0] w);
    cfg_t n;
    n = c;
    case (addr)
      A_TREFI:   n.trefi = int'(w[23:0]);
      A_TRFC: begin
        n.trfc_ab = int'(w[9:0]);
        n.trfc_sb = int'(w[25:16]);
      end
      A_TRFM: begin
        n.trfm_ab = int'(w[9:0]);
        n.trfm_sb = int'(w[25:16]);
      end
      A_TVRR:    n.tvrr = int'(w[9:0]);
      A_CREDIT: begin
        n.postpone_max = int'(w[2:0]);
        n.pullin_max   = int'(w[6:4]);
        n.force_level  = int'(w[12:8]);
      end
      A_MODE: begin
        n.ref_per_bank = int'(w[0]);
        n.rfm_all_bank = int'(w[1]);
        n.trk_en       = int'(w[2]);
      end
      A_RAA_TH: begin
        n.raa_imt = int'(w[9:0]);
        n.raa_mmt = int'(w[25:16]);
      end
      A_RAA_DEC: begin
        n.ref_dec = int'(w[9:0]);
        n.rfm_dec = int'(w[25:16]);
      end
      A_TRK_CFG: begin
        n.trk_period   = int'(w[9:0]);
        n.blast_radius = int'(w[18:16]);
        n.trk_gap      = int'(w[31:24]);
      end
      A_ROW_MAX: n.row_max = int'(w[17:0]);
      default:   n = c;
    endcase
    return n;
  endfunction

  // Largest window that can hold a REFab back: TRFC_AB, TRFM_AB, TRFM_SB, TVRR
  function automatic int cfg_longest_hold(input cfg_t c);
    int w;
    w = c.trfc_ab;
    if (c.trfm_ab > w) w = c.trfm_ab;
    if (c.trfm_sb > w) w = c.trfm_sb;
    if (c.tvrr > w) w = c.tvrr;
    return w;
  endfunction

  // Legal ranges, applied to a whole set
  function automatic bit cfg_legal(input cfg_t c, input bit tracker_build);
    if (c.trefi < 'h008000) return 1'b0;
    if ((c.trfc_ab < 2) || (c.trfc_sb < 2)) return 1'b0;
    if ((c.trfm_ab < 2) || (c.trfm_sb < 2)) return 1'b0;
    if (c.tvrr < 2) return 1'b0;
    if ((c.postpone_max < 2) || (c.postpone_max > 4)) return 1'b0;
    if ((c.pullin_max < 1) || (c.pullin_max > 4)) return 1'b0;
    if ((c.force_level < 1) || (c.force_level > 4 * c.postpone_max - 4)) return 1'b0;
    if ((c.rfm_all_bank != 0) && (c.ref_per_bank != 0)) return 1'b0;
    if ((c.trk_en != 0) && !tracker_build) return 1'b0;
    if (c.raa_imt < 1) return 1'b0;
    if (c.raa_mmt <= c.raa_imt) return 1'b0;
    if (c.trk_period < 16) return 1'b0;
    if ((c.blast_radius < 1) || (c.blast_radius > 4)) return 1'b0;
    if (c.row_max < 1) return 1'b0;
    // Refresh keeps up at 2x with the urgent budget (section 8.3)
    if (c.trefi < 512 * (cfg_longest_hold(c) + 384)) return 1'b0;
    if ((c.ref_per_bank != 0) && (c.trefi < 512 * (4 * c.trfc_sb + 1536))) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic [31:0] strobe_bits(input logic [3:0] strb);
    logic [31:0] m;
    for (int i = 0; i < 4; i++) m[i*8+:8] = {8{strb[i]}};
    return m;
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

  // Uniform in 0 .. n-1 from a state
  function automatic int rng_pick(input longint unsigned s, input int n);
    if (n <= 1) return 0;
    return int'((s >> 11) % longint'(n));
  endfunction

endpackage
