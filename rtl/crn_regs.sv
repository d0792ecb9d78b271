// =============================================================================
// crn_regs.sv : APB4 registers, shadow set and status
// =============================================================================

module crn_regs
  import crn_pkg::*;
#(
    parameter bit TRACKER_EN = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                        psel,
    input  logic                        penable,
    input  logic                        pwrite,
    input  logic [  APB_ADDR_WIDTH-1:0] paddr,
    input  logic [  APB_DATA_WIDTH-1:0] pwdata,
    input  logic [APB_DATA_WIDTH/8-1:0] pstrb,
    input  logic [                 2:0] pprot,
    output logic [  APB_DATA_WIDTH-1:0] prdata,
    output logic                        pready,
    output logic                        pslverr,

    // Interrupt
    output logic irq,

    // Unit buses
    crn_cfg_if.regs      cfg,
    crn_rank_if.observer rank,
    crn_issue_if.sink    issue,
    crn_err_if.regs      err
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  typedef logic [APB_ADDR_WIDTH-1:0] addr_t;
  typedef logic [APB_DATA_WIDTH-1:0] word_t;

  localparam addr_t ADDR_CTRL = 12'h000;
  localparam addr_t ADDR_RANK_EN = 12'h004;
  localparam addr_t ADDR_IRQ_EN = 12'h008;
  localparam addr_t ADDR_ERR_STATUS = 12'h00C;
  localparam addr_t ADDR_TREFI = 12'h010;
  localparam addr_t ADDR_TRFC = 12'h014;
  localparam addr_t ADDR_TRFM = 12'h018;
  localparam addr_t ADDR_TVRR = 12'h01C;
  localparam addr_t ADDR_CREDIT = 12'h020;
  localparam addr_t ADDR_MODE = 12'h024;
  localparam addr_t ADDR_RAA_TH = 12'h028;
  localparam addr_t ADDR_RAA_DEC = 12'h02C;
  localparam addr_t ADDR_TRK_CFG = 12'h030;
  localparam addr_t ADDR_ROW_MAX = 12'h034;
  localparam addr_t ADDR_ERR_CAPTURE = 12'h040;
  localparam addr_t ADDR_BUILD = 12'h0F8;
  localparam addr_t ADDR_ID = 12'h0FC;
  localparam addr_t ADDR_RANK_STATUS = 12'h100;
  localparam addr_t ADDR_REF_COUNT = 12'h104;
  localparam addr_t ADDR_RFM_COUNT = 12'h108;
  localparam addr_t ADDR_VRR_COUNT = 12'h10C;

  localparam int RANK_STRIDE = 32;
  localparam int CAPTURE_STRIDE = 4;
  localparam word_t ID_VALUE = 32'h4352_4E31;

  // Writable registers, one select bit each
  typedef enum int unsigned {
    SEL_CTRL       = 0,
    SEL_RANK_EN    = 1,
    SEL_IRQ_EN     = 2,
    SEL_ERR_STATUS = 3,
    SEL_TREFI      = 4,
    SEL_TRFC       = 5,
    SEL_TRFM       = 6,
    SEL_TVRR       = 7,
    SEL_CREDIT     = 8,
    SEL_MODE       = 9,
    SEL_RAA_TH     = 10,
    SEL_RAA_DEC    = 11,
    SEL_TRK_CFG    = 12,
    SEL_ROW_MAX    = 13
  } sel_e;

  localparam int NUM_SELS = 14;

  // ---------------------------------------------------------------------------
  // Field positions
  // ---------------------------------------------------------------------------
  localparam int CTRL_COMMIT_LSB = 0;
  localparam int CTRL_PENDING_LSB = 4;
  localparam int HIGH_FIELD_LSB = 16;
  localparam int CREDIT_PULLIN_LSB = 4;
  localparam int CREDIT_FORCE_LSB = 8;
  localparam int MODE_REF_PER_BANK_LSB = 0;
  localparam int MODE_RFM_ALL_BANK_LSB = 1;
  localparam int MODE_TRK_EN_LSB = 2;
  localparam int TRK_GAP_LSB = 24;
  localparam int STATUS_ROUND_LSB = 8;
  localparam int STATUS_STATE_LSB = 12;
  localparam int STATUS_FORCED_LSB = 15;
  localparam int STATUS_PENDING_LSB = 16;
  localparam int CAPTURE_RANK_LSB = ROW_WIDTH + BANK_WIDTH;
  localparam int CAPTURE_CMD_WIDTH = 3;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  localparam int CAPTURE_WIDTH = 1 + RANK_WIDTH + BANK_WIDTH + ROW_WIDTH;

  typedef logic [CAPTURE_WIDTH-1:0] capture_t;
  typedef logic [EVENT_COUNT_WIDTH-1:0] count_t;

  logic                      pready_q;
  logic                      pslverr_q;
  word_t                     prdata_q;
  logic     [  NUM_SELS-1:0] write_sel_q;
  word_t                     write_data_q;

  cfg_t                      shadow_q;
  cfg_t                      active_q     [ NUM_RANKS];
  logic     [ NUM_RANKS-1:0] rank_en_q;
  logic     [ NUM_RANKS-1:0] pending_q;
  logic     [NUM_ERRORS-1:0] irq_en_q;
  logic     [NUM_ERRORS-1:0] status_q;
  capture_t                  capture_q    [NUM_ERRORS];
  logic                      irq_q;
  count_t                    ref_count    [ NUM_RANKS];
  count_t                    rfm_count    [ NUM_RANKS];
  count_t                    vrr_count    [ NUM_RANKS];

  // ---------------------------------------------------------------------------
  // APB phases
  // ---------------------------------------------------------------------------
  // A transfer is sampled in its setup phase, or again in an access phase that
  // waits, which happens only when the setup phase fell inside reset.
  logic                      sample;
  logic                      complete;

  assign sample   = psel && (!penable || !pready_q);
  assign complete = psel && penable && pready_q;

  // ---------------------------------------------------------------------------
  // Shadow register words
  // ---------------------------------------------------------------------------
  word_t word_trefi;
  word_t word_trfc;
  word_t word_trfm;
  word_t word_tvrr;
  word_t word_credit;
  word_t word_mode;
  word_t word_raa_th;
  word_t word_raa_dec;
  word_t word_trk_cfg;
  word_t word_row_max;

  always_comb begin
    word_trefi = word_t'(shadow_q.trefi);
    word_trfc = word_t'(shadow_q.trfc_ab) | (word_t'(shadow_q.trfc_sb) << HIGH_FIELD_LSB);
    word_trfm = word_t'(shadow_q.trfm_ab) | (word_t'(shadow_q.trfm_sb) << HIGH_FIELD_LSB);
    word_tvrr = word_t'(shadow_q.tvrr);
    word_credit  = word_t'(shadow_q.postpone_max)
                 | (word_t'(shadow_q.pullin_max) << CREDIT_PULLIN_LSB)
                 | (word_t'(shadow_q.force_level) << CREDIT_FORCE_LSB);
    word_mode    = (word_t'(shadow_q.ref_per_bank) << MODE_REF_PER_BANK_LSB)
                 | (word_t'(shadow_q.rfm_all_bank) << MODE_RFM_ALL_BANK_LSB)
                 | (word_t'(shadow_q.trk_en) << MODE_TRK_EN_LSB);
    word_raa_th = word_t'(shadow_q.raa_imt) | (word_t'(shadow_q.raa_mmt) << HIGH_FIELD_LSB);
    word_raa_dec = word_t'(shadow_q.ref_dec) | (word_t'(shadow_q.rfm_dec) << HIGH_FIELD_LSB);
    word_trk_cfg = word_t'(shadow_q.trk_period)
                 | (word_t'(shadow_q.blast_radius) << HIGH_FIELD_LSB)
                 | (word_t'(shadow_q.trk_gap) << TRK_GAP_LSB);
    word_row_max = word_t'(shadow_q.row_max);
  end

  // ---------------------------------------------------------------------------
  // Address decode and read mux
  // ---------------------------------------------------------------------------
  word_t                read_word;
  logic                 mapped;
  logic                 read_only;
  logic  [NUM_SELS-1:0] decode_sel;

  always_comb begin
    read_word  = '0;
    mapped     = 1'b1;
    read_only  = 1'b0;
    decode_sel = '0;

    unique case (paddr)
      ADDR_CTRL: begin
        read_word            = word_t'(pending_q) << CTRL_PENDING_LSB;
        decode_sel[SEL_CTRL] = 1'b1;
      end
      ADDR_RANK_EN: begin
        read_word               = word_t'(rank_en_q);
        decode_sel[SEL_RANK_EN] = 1'b1;
      end
      ADDR_IRQ_EN: begin
        read_word              = word_t'(irq_en_q);
        decode_sel[SEL_IRQ_EN] = 1'b1;
      end
      ADDR_ERR_STATUS: begin
        read_word                  = word_t'(status_q);
        decode_sel[SEL_ERR_STATUS] = 1'b1;
      end
      ADDR_TREFI: begin
        read_word             = word_trefi;
        decode_sel[SEL_TREFI] = 1'b1;
      end
      ADDR_TRFC: begin
        read_word            = word_trfc;
        decode_sel[SEL_TRFC] = 1'b1;
      end
      ADDR_TRFM: begin
        read_word            = word_trfm;
        decode_sel[SEL_TRFM] = 1'b1;
      end
      ADDR_TVRR: begin
        read_word            = word_tvrr;
        decode_sel[SEL_TVRR] = 1'b1;
      end
      ADDR_CREDIT: begin
        read_word              = word_credit;
        decode_sel[SEL_CREDIT] = 1'b1;
      end
      ADDR_MODE: begin
        read_word            = word_mode;
        decode_sel[SEL_MODE] = 1'b1;
      end
      ADDR_RAA_TH: begin
        read_word              = word_raa_th;
        decode_sel[SEL_RAA_TH] = 1'b1;
      end
      ADDR_RAA_DEC: begin
        read_word               = word_raa_dec;
        decode_sel[SEL_RAA_DEC] = 1'b1;
      end
      ADDR_TRK_CFG: begin
        read_word               = word_trk_cfg;
        decode_sel[SEL_TRK_CFG] = 1'b1;
      end
      ADDR_ROW_MAX: begin
        read_word               = word_row_max;
        decode_sel[SEL_ROW_MAX] = 1'b1;
      end
      ADDR_BUILD: begin
        read_word = word_t'(TRACKER_EN);
        read_only = 1'b1;
      end
      ADDR_ID: begin
        read_word = ID_VALUE;
        read_only = 1'b1;
      end
      default: begin
        mapped = 1'b0;
      end
    endcase

    // Error captures
    for (int e = 0; e < NUM_ERRORS; e++) begin
      if (paddr == ADDR_ERR_CAPTURE + addr_t'(CAPTURE_STRIDE * e)) begin
        read_word = word_t'(capture_q[e]);
        mapped    = 1'b1;
        read_only = 1'b1;
      end
    end

    // Rank status and counters
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (paddr == ADDR_RANK_STATUS + addr_t'(RANK_STRIDE * r)) begin
        read_word = word_t'($unsigned(rank.owed[r])) |
            (word_t'(rank.round_done[r]) << STATUS_ROUND_LSB) |
            (word_t'(rank.state[r]) << STATUS_STATE_LSB) |
            (word_t'(rank.forced[r]) << STATUS_FORCED_LSB) |
            (word_t'(pending_q[r]) << STATUS_PENDING_LSB);
        mapped = 1'b1;
        read_only = 1'b1;
      end
      if (paddr == ADDR_REF_COUNT + addr_t'(RANK_STRIDE * r)) begin
        read_word = ref_count[r];
        mapped    = 1'b1;
        read_only = 1'b1;
      end
      if (paddr == ADDR_RFM_COUNT + addr_t'(RANK_STRIDE * r)) begin
        read_word = rfm_count[r];
        mapped    = 1'b1;
        read_only = 1'b1;
      end
      if (paddr == ADDR_VRR_COUNT + addr_t'(RANK_STRIDE * r)) begin
        read_word = vrr_count[r];
        mapped    = 1'b1;
        read_only = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write merge
  // ---------------------------------------------------------------------------
  word_t strobe_mask;
  word_t merged;
  word_t write_word;
  logic  shadow_target;

  always_comb begin
    for (int b = 0; b < APB_DATA_WIDTH / 8; b++) begin
      strobe_mask[8*b+:8] = {8{pstrb[b]}};
    end
  end

  function automatic word_t merge(input word_t old_word, input word_t data, input word_t mask);
    return (old_word & ~mask) | (data & mask);
  endfunction

  assign shadow_target = |decode_sel[SEL_ROW_MAX:SEL_TREFI];

  // Action registers take the strobed write data, not the merged word
  assign merged = merge(read_word, pwdata, strobe_mask);
  assign write_word = (decode_sel[SEL_CTRL] || decode_sel[SEL_ERR_STATUS]) ?
                      (pwdata & strobe_mask) : merged;

  // ---------------------------------------------------------------------------
  // Legal ranges
  // ---------------------------------------------------------------------------
  // Every shadow word is merged and checked in parallel, and the address only
  // picks the result, to keep the range checks off the read mux path. Each
  // check reads only its own fields of the word.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic window_legal(input word_t w);
    return w[WINDOW_WIDTH-1:0] >= WINDOW_MIN;
  endfunction

  function automatic logic windows_legal(input word_t w);
    return (w[WINDOW_WIDTH-1:0] >= WINDOW_MIN) && (w[HIGH_FIELD_LSB+:WINDOW_WIDTH] >= WINDOW_MIN);
  endfunction

  function automatic logic credit_legal(input word_t w);
    logic [ROUNDS_WIDTH-1:0] postpone;
    logic [ROUNDS_WIDTH-1:0] pullin;
    logic [ FORCE_WIDTH-1:0] force_level;
    logic [   FORCE_WIDTH:0] force_limit;
    postpone    = w[ROUNDS_WIDTH-1:0];
    pullin      = w[CREDIT_PULLIN_LSB+:ROUNDS_WIDTH];
    force_level = w[CREDIT_FORCE_LSB+:FORCE_WIDTH];
    // FORCE_LEVEL upper bound, 4 * POSTPONE_MAX - 4
    force_limit = {postpone, 2'b00} - (FORCE_WIDTH + 1)'(SLOTS_PER_ROUND);
    return (postpone >= ROUNDS_WIDTH'(POSTPONE_MAX_MIN))
        && (postpone <= ROUNDS_WIDTH'(POSTPONE_MAX_MAX))
        && (pullin != '0)
        && (pullin <= ROUNDS_WIDTH'(PULLIN_MAX_MAX))
        && (force_level != '0)
        && ((FORCE_WIDTH + 1)'(force_level) <= force_limit);
  endfunction

  function automatic logic mode_legal(input word_t w);
    return !(w[MODE_REF_PER_BANK_LSB] && w[MODE_RFM_ALL_BANK_LSB])
        && (TRACKER_EN || !w[MODE_TRK_EN_LSB]);
  endfunction

  function automatic logic raa_th_legal(input word_t w);
    logic [RAA_WIDTH-1:0] imt;
    logic [RAA_WIDTH-1:0] mmt;
    imt = w[RAA_WIDTH-1:0];
    mmt = w[HIGH_FIELD_LSB+:RAA_WIDTH];
    return (imt != '0) && (mmt > imt);
  endfunction

  function automatic logic trk_cfg_legal(input word_t w);
    logic [TRK_PERIOD_WIDTH-1:0] period;
    logic [    RADIUS_WIDTH-1:0] radius;
    period = w[TRK_PERIOD_WIDTH-1:0];
    radius = w[HIGH_FIELD_LSB+:RADIUS_WIDTH];
    return (period >= TRK_PERIOD_WIDTH'(TRK_PERIOD_MIN))
        && (radius >= RADIUS_WIDTH'(RADIUS_MIN))
        && (radius <= RADIUS_WIDTH'(RADIUS_MAX));
  endfunction

  function automatic logic row_max_legal(input word_t w);
    return w[ROW_WIDTH-1:0] != '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Refresh rule
  // ---------------------------------------------------------------------------
  // Half of TREFI in whole cycles, less the urgent budget, must hold every
  // window, and in per-bank mode four REFsb windows less three more budgets.
  // Each window gets its own compare, so no max or adder sits on the path.
  localparam int HALF_WIDTH = TREFI_WIDTH - FRAC_BITS - 1;

  typedef logic [HALF_WIDTH:0] spare_t;

  // The timer earns at most one slot per cycle only from TREFI_MIN up
  if (((int'(WINDOW_MIN) + URGENT_BUDGET) << (FRAC_BITS + 1)) < int'(TREFI_MIN)) begin : g_floor
    $error("refresh rule admits TREFI below TREFI_MIN");
  end

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic refresh_rule(input cfg_t c);
    spare_t half;
    spare_t spare_ab;
    spare_t spare_pb;
    half     = spare_t'(c.trefi[TREFI_WIDTH-1:FRAC_BITS+1]);
    spare_ab = half - spare_t'(URGENT_BUDGET);
    spare_pb = half - spare_t'(SLOTS_PER_ROUND * URGENT_BUDGET);
    return !spare_ab[HALF_WIDTH]
        && (spare_ab >= spare_t'(c.trfc_ab))
        && (spare_ab >= spare_t'(c.trfm_ab))
        && (spare_ab >= spare_t'(c.trfm_sb))
        && (spare_ab >= spare_t'(c.tvrr))
        && (!c.ref_per_bank
        || (!spare_pb[HALF_WIDTH] && (spare_pb >= spare_t'({c.trfc_sb, 2'b00}))));
  endfunction

  // Shadow set as it would be after a write of each register
  cfg_t  after_trefi;
  cfg_t  after_trfc;
  cfg_t  after_trfm;
  cfg_t  after_tvrr;
  cfg_t  after_mode;
  word_t merged_trefi;
  word_t merged_trfc;
  word_t merged_trfm;
  word_t merged_tvrr;
  word_t merged_mode;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    merged_trefi = merge(word_trefi, pwdata, strobe_mask);
    merged_trfc = merge(word_trfc, pwdata, strobe_mask);
    merged_trfm = merge(word_trfm, pwdata, strobe_mask);
    merged_tvrr = merge(word_tvrr, pwdata, strobe_mask);
    merged_mode = merge(word_mode, pwdata, strobe_mask);

    after_trefi = shadow_q;
    after_trefi.trefi = merged_trefi[TREFI_WIDTH-1:0];

    after_trfc = shadow_q;
    after_trfc.trfc_ab = merged_trfc[WINDOW_WIDTH-1:0];
    after_trfc.trfc_sb = merged_trfc[HIGH_FIELD_LSB+:WINDOW_WIDTH];

    after_trfm = shadow_q;
    after_trfm.trfm_ab = merged_trfm[WINDOW_WIDTH-1:0];
    after_trfm.trfm_sb = merged_trfm[HIGH_FIELD_LSB+:WINDOW_WIDTH];

    after_tvrr = shadow_q;
    after_tvrr.tvrr = merged_tvrr[WINDOW_WIDTH-1:0];

    after_mode = shadow_q;
    after_mode.ref_per_bank = merged_mode[MODE_REF_PER_BANK_LSB];
  end

  logic [NUM_SELS-1:0] sel_legal;
  logic                legal;

  always_comb begin
    sel_legal              = '1;
    sel_legal[SEL_TREFI]   = refresh_rule(after_trefi);
    sel_legal[SEL_TRFC]    = windows_legal(merged_trfc) && refresh_rule(after_trfc);
    sel_legal[SEL_TRFM]    = windows_legal(merged_trfm) && refresh_rule(after_trfm);
    sel_legal[SEL_TVRR]    = window_legal(merged_tvrr) && refresh_rule(after_tvrr);
    sel_legal[SEL_CREDIT]  = credit_legal(merge(word_credit, pwdata, strobe_mask));
    sel_legal[SEL_MODE]    = mode_legal(merged_mode) && refresh_rule(after_mode);
    sel_legal[SEL_RAA_TH]  = raa_th_legal(merge(word_raa_th, pwdata, strobe_mask));
    sel_legal[SEL_TRK_CFG] = trk_cfg_legal(merge(word_trk_cfg, pwdata, strobe_mask));
    sel_legal[SEL_ROW_MAX] = row_max_legal(merge(word_row_max, pwdata, strobe_mask));
  end

  assign legal = (decode_sel & ~sel_legal) == '0;

  // ---------------------------------------------------------------------------
  // Access decision
  // ---------------------------------------------------------------------------
  // Every map entry is a whole aligned address, so an unaligned one is unmapped
  logic refused;

  assign refused = !mapped
                || (pwrite && read_only)
                || (pwrite && shadow_target && (pending_q != '0))
                || (pwrite && !legal);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pready_q     <= 1'b0;
      pslverr_q    <= 1'b0;
      prdata_q     <= '0;
      write_sel_q  <= '0;
      write_data_q <= '0;
    end else begin
      pready_q     <= 1'b1;
      pslverr_q    <= sample && refused;
      prdata_q     <= (sample && !pwrite && !refused) ? read_word : '0;
      write_sel_q  <= (sample && pwrite && !refused) ? decode_sel : '0;
      write_data_q <= (sample && pwrite) ? write_word : '0;
    end
  end

  // Reset forces pready low in its first cycle too, before the flop clears
  assign pready  = pready_q && rst_n;
  assign pslverr = pslverr_q;
  assign prdata  = prdata_q;

  logic [NUM_SELS-1:0] write_en;

  assign write_en = complete ? write_sel_q : '0;

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------
  logic [NUM_ERRORS-1:0] status_clear;

  assign status_clear = write_en[SEL_ERR_STATUS] ? write_data_q[NUM_ERRORS-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rank_en_q <= '0;
      irq_en_q  <= '0;
    end else begin
      if (write_en[SEL_RANK_EN]) begin
        rank_en_q <= write_data_q[NUM_RANKS-1:0];
      end
      if (write_en[SEL_IRQ_EN]) begin
        irq_en_q <= write_data_q[NUM_ERRORS-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow set
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_q <= CFG_RESET;
    end else begin
      if (write_en[SEL_TREFI]) begin
        shadow_q.trefi <= write_data_q[TREFI_WIDTH-1:0];
      end
      if (write_en[SEL_TRFC]) begin
        shadow_q.trfc_ab <= write_data_q[WINDOW_WIDTH-1:0];
        shadow_q.trfc_sb <= write_data_q[HIGH_FIELD_LSB+:WINDOW_WIDTH];
      end
      if (write_en[SEL_TRFM]) begin
        shadow_q.trfm_ab <= write_data_q[WINDOW_WIDTH-1:0];
        shadow_q.trfm_sb <= write_data_q[HIGH_FIELD_LSB+:WINDOW_WIDTH];
      end
      if (write_en[SEL_TVRR]) begin
        shadow_q.tvrr <= write_data_q[WINDOW_WIDTH-1:0];
      end
      if (write_en[SEL_CREDIT]) begin
        shadow_q.postpone_max <= write_data_q[ROUNDS_WIDTH-1:0];
        shadow_q.pullin_max   <= write_data_q[CREDIT_PULLIN_LSB+:ROUNDS_WIDTH];
        shadow_q.force_level  <= write_data_q[CREDIT_FORCE_LSB+:FORCE_WIDTH];
      end
      if (write_en[SEL_MODE]) begin
        shadow_q.ref_per_bank <= write_data_q[MODE_REF_PER_BANK_LSB];
        shadow_q.rfm_all_bank <= write_data_q[MODE_RFM_ALL_BANK_LSB];
        shadow_q.trk_en       <= write_data_q[MODE_TRK_EN_LSB];
      end
      if (write_en[SEL_RAA_TH]) begin
        shadow_q.raa_imt <= write_data_q[RAA_WIDTH-1:0];
        shadow_q.raa_mmt <= write_data_q[HIGH_FIELD_LSB+:RAA_WIDTH];
      end
      if (write_en[SEL_RAA_DEC]) begin
        shadow_q.ref_dec <= write_data_q[RAA_WIDTH-1:0];
        shadow_q.rfm_dec <= write_data_q[HIGH_FIELD_LSB+:RAA_WIDTH];
      end
      if (write_en[SEL_TRK_CFG]) begin
        shadow_q.trk_period   <= write_data_q[TRK_PERIOD_WIDTH-1:0];
        shadow_q.blast_radius <= write_data_q[HIGH_FIELD_LSB+:RADIUS_WIDTH];
        shadow_q.trk_gap      <= write_data_q[TRK_GAP_LSB+:TRK_GAP_WIDTH];
      end
      if (write_en[SEL_ROW_MAX]) begin
        shadow_q.row_max <= write_data_q[ROW_WIDTH-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commit and active copies
  // ---------------------------------------------------------------------------
  // A commit write counts in its own cycle, so a rank already at its boundary
  // loads at once and never shows pending. A commit while one is pending is
  // accepted and ignored.
  logic                 commit_request;
  logic [NUM_RANKS-1:0] rank_enabled;
  logic [NUM_RANKS-1:0] rank_boundary;
  logic [NUM_RANKS-1:0] commit_wanted;
  logic [NUM_RANKS-1:0] commit_load;

  assign commit_request = write_en[SEL_CTRL] && write_data_q[CTRL_COMMIT_LSB] && (pending_q == '0);

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      rank_enabled[r] = rank.state[r] != RANK_DISABLED;
      rank_boundary[r] = (rank.state[r] == RANK_SELF_REFRESH)
                      || ((rank.round_done[r] == '0)
                      && !(issue.req_valid && (issue.req_rank == RANK_WIDTH'(r)))
                      && !(issue.ev_valid && (issue.ev_rank == RANK_WIDTH'(r))));
      commit_wanted[r] = rank_enabled[r] && (pending_q[r] || commit_request);
      commit_load[r] = commit_wanted[r] && rank_boundary[r];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= commit_wanted & ~rank_boundary;
    end
  end

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_active
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        active_q[r] <= CFG_RESET;
      end else if (commit_load[r] || !rank_enabled[r]) begin
        active_q[r] <= shadow_q;
      end
    end

    assign cfg.active[r] = active_q[r];
  end

  assign cfg.load         = commit_load;
  assign cfg.rank_en      = rank_en_q;
  assign cfg.shadow_trefi = shadow_q.trefi;
  assign cfg.shadow_mmt   = shadow_q.raa_mmt;

  // Commit wish from registers alone, for the arbiter. The write of the
  // access phase is known from its setup phase, so the APB inputs stay off
  // the arbiter's paths.
  logic commit_armed;

  assign commit_armed = write_sel_q[SEL_CTRL] && write_data_q[CTRL_COMMIT_LSB] && (pending_q == '0);

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_commit_wanted
    assign cfg.commit_wanted[r] = rank_enabled[r] && (pending_q[r] || commit_armed);
  end

  // ---------------------------------------------------------------------------
  // Errors and captures
  // ---------------------------------------------------------------------------
  logic     [NUM_ERRORS-1:0] raise;
  capture_t                  raise_capture[NUM_ERRORS];
  logic     [RANK_WIDTH-1:0] late_rank;

  // Lowest late rank
  always_comb begin
    late_rank = '0;
    for (int r = NUM_RANKS - 1; r >= 0; r--) begin
      if (err.late_refresh[r]) begin
        late_rank = RANK_WIDTH'(r);
      end
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_ACT_ERRORS; e++) begin
      raise[e]         = err.act_error[e];
      raise_capture[e] = err.act_capture[e];
    end

    raise[ERR_LATE_REFRESH] = |err.late_refresh;
    raise_capture[ERR_LATE_REFRESH] = capture_t'(late_rank) << CAPTURE_RANK_LSB;

    raise[ERR_URGENT_LATE] = err.urgent_late;
    raise_capture[ERR_URGENT_LATE]  = (capture_t'(err.urgent_rank) << CAPTURE_RANK_LSB)
                                    | capture_t'(CAPTURE_CMD_WIDTH'(err.urgent_cmd));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      status_q <= (status_q & ~status_clear) | raise;
      irq_q    <= |(status_q & irq_en_q);
    end
  end

  for (genvar e = 0; e < NUM_ERRORS; e++) begin : g_capture
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        capture_q[e] <= '0;
      end else if (raise[e] && (!status_q[e] || status_clear[e])) begin
        capture_q[e] <= raise_capture[e];
      end
    end
  end

  // Reset forces irq low in its first cycle too, before the flop clears
  assign irq = irq_q && rst_n;

  // ---------------------------------------------------------------------------
  // Command counters
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_count
    logic   rank_event;
    count_t ref_q;
    count_t rfm_q;
    count_t vrr_q;

    assign rank_event = issue.ev_valid && (issue.ev_rank == RANK_WIDTH'(r));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ref_q <= '0;
        rfm_q <= '0;
        vrr_q <= '0;
      end else if (rank_event) begin
        if (is_refresh(issue.ev_cmd)) begin
          ref_q <= ref_q + 1'b1;
        end
        if (is_rfm(issue.ev_cmd)) begin
          rfm_q <= rfm_q + 1'b1;
        end
        if (issue.ev_cmd == CMD_VRR) begin
          vrr_q <= vrr_q + 1'b1;
        end
      end
    end

    assign ref_count[r] = ref_q;
    assign rfm_count[r] = rfm_q;
    assign vrr_count[r] = vrr_q;
  end

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic [NUM_RANKS-1:0] unused_age;
  logic                 unused_inputs;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      unused_age[r] = 1'b0;
      for (int s = 0; s < REFRESH_SETS; s++) begin
        unused_age[r] = unused_age[r] ^ (^rank.age[r][s]);
      end
    end
  end

  assign unused_inputs = ^{pprot,
                           unused_age,
                           issue.hs,
                           issue.ev_banks,
                           issue.ev_row,
                           issue.req_urgent,
                           issue.req_cmd,
                           issue.req_banks,
                           issue.req_row,
                           rank.earn,
                           rank.window_open};

endmodule
