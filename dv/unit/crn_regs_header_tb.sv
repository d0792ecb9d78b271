// =============================================================================
// crn_regs_header_tb.sv : register header and register unit checks
// =============================================================================

// The tables hold 64-bit values so that 32-bit fields and -1 both fit, and
// 32-bit integers are widened into them throughout.
/* verilator lint_off WIDTHEXPAND */
module crn_regs_header_tb;
  import crn_pkg::*;

  parameter bit TRACKER_EN = 1'b0;

  import "DPI-C" function longint crn_header_value(input string name);

  localparam int MAX_CYCLES = 400_000;
  localparam int MAX_WAITS = 16;
  localparam int RANDOM_OPS = 4000;
  localparam int COUNT_CYCLES = 600;

  // ---------------------------------------------------------------------------
  // Specification tables
  // ---------------------------------------------------------------------------
  // Typed from the interface specification, section 8 (register map and
  // fields) and section 9 (error bits). Nothing here is read from the RTL.
  typedef enum int {
    ACCESS_RW,
    ACCESS_W1C,
    ACCESS_S,
    ACCESS_RO
  } access_e;

  typedef struct {
    string           name;
    string           base;
    int              index;
    int              offset;
    access_e access;
  } reg_spec_t;

  typedef struct {
    string  base;
    string  name;
    int     lsb;
    int     width;
    longint reset;
    longint low;
    longint high;
    bit     read_only;
  } field_spec_t;

  reg_spec_t   regs  [$];
  field_spec_t fields[$];

  function automatic void add_reg(string name, string base, int index, int offset, access_e access);
    reg_spec_t r;
    r.name   = name;
    r.base   = base;
    r.index  = index;
    r.offset = offset;
    r.access = access;
    regs.push_back(r);
  endfunction

  function automatic void add_field(string base, string name, int lsb, int width, longint reset,
                                    longint low, longint high, bit read_only);
    field_spec_t f;
    f.base      = base;
    f.name      = name;
    f.lsb       = lsb;
    f.width     = width;
    f.reset     = reset;
    f.low       = low;
    f.high      = high;
    f.read_only = read_only;
    fields.push_back(f);
  endfunction

  function automatic void build_tables();
    // Register map
    add_reg("CTRL", "CTRL", -1, 'h000, ACCESS_RW);
    add_reg("RANK_EN", "RANK_EN", -1, 'h004, ACCESS_RW);
    add_reg("IRQ_EN", "IRQ_EN", -1, 'h008, ACCESS_RW);
    add_reg("ERR_STATUS", "ERR_STATUS", -1, 'h00C, ACCESS_W1C);
    add_reg("TREFI", "TREFI", -1, 'h010, ACCESS_S);
    add_reg("TRFC", "TRFC", -1, 'h014, ACCESS_S);
    add_reg("TRFM", "TRFM", -1, 'h018, ACCESS_S);
    add_reg("TVRR", "TVRR", -1, 'h01C, ACCESS_S);
    add_reg("CREDIT", "CREDIT", -1, 'h020, ACCESS_S);
    add_reg("MODE", "MODE", -1, 'h024, ACCESS_S);
    add_reg("RAA_TH", "RAA_TH", -1, 'h028, ACCESS_S);
    add_reg("RAA_DEC", "RAA_DEC", -1, 'h02C, ACCESS_S);
    add_reg("TRK_CFG", "TRK_CFG", -1, 'h030, ACCESS_S);
    add_reg("ROW_MAX", "ROW_MAX", -1, 'h034, ACCESS_S);
    for (int e = 0; e < 6; e++) begin
      add_reg($sformatf("ERR_CAPTURE%0d", e), "ERR_CAPTURE", e, 'h040 + 4 * e, ACCESS_RO);
    end
    add_reg("BUILD", "BUILD", -1, 'h0F8, ACCESS_RO);
    add_reg("ID", "ID", -1, 'h0FC, ACCESS_RO);
    for (int r = 0; r < 4; r++) begin
      add_reg($sformatf("RANK_STATUS%0d", r), "RANK_STATUS", r, 'h100 + 32 * r, ACCESS_RO);
      add_reg($sformatf("REF_COUNT%0d", r), "REF_COUNT", r, 'h104 + 32 * r, ACCESS_RO);
      add_reg($sformatf("RFM_COUNT%0d", r), "RFM_COUNT", r, 'h108 + 32 * r, ACCESS_RO);
      add_reg($sformatf("VRR_COUNT%0d", r), "VRR_COUNT", r, 'h10C + 32 * r, ACCESS_RO);
    end

    // Fields: base, name, lsb, width, reset, low, high, read-only
    add_field("CTRL", "COMMIT", 0, 1, 0, 0, 1, 0);
    add_field("CTRL", "COMMIT_PENDING", 4, 4, 0, 0, 15, 1);
    add_field("RANK_EN", "EN", 0, 4, 0, 0, 15, 0);
    add_field("IRQ_EN", "EN", 0, 6, 0, 0, 63, 0);
    add_field("ERR_STATUS", "ERR", 0, 6, 0, 0, 63, 0);
    add_field("TREFI", "TREFI", 0, 24, 'h0EA000, 'h030400, 'hFFFFFF, 0);
    add_field("TRFC", "TRFC_AB", 0, 10, 168, 2, 1023, 0);
    add_field("TRFC", "TRFC_SB", 16, 10, 63, 2, 1023, 0);
    add_field("TRFM", "TRFM_AB", 0, 10, 168, 2, 1023, 0);
    add_field("TRFM", "TRFM_SB", 16, 10, 63, 2, 1023, 0);
    add_field("TVRR", "TVRR", 0, 10, 23, 2, 1023, 0);
    add_field("CREDIT", "POSTPONE_MAX", 0, 3, 4, 2, 4, 0);
    add_field("CREDIT", "PULLIN_MAX", 4, 3, 4, 1, 4, 0);
    add_field("CREDIT", "FORCE_LEVEL", 8, 5, 12, 1, 12, 0);
    add_field("MODE", "REF_PER_BANK", 0, 1, 0, 0, 1, 0);
    add_field("MODE", "RFM_ALL_BANK", 1, 1, 0, 0, 1, 0);
    add_field("MODE", "TRK_EN", 2, 1, 0, 0, longint'(TRACKER_EN), 0);
    add_field("RAA_TH", "RAA_IMT", 0, 10, 64, 1, 1022, 0);
    add_field("RAA_TH", "RAA_MMT", 16, 10, 192, 2, 1023, 0);
    add_field("RAA_DEC", "REF_DEC", 0, 10, 64, 0, 1023, 0);
    add_field("RAA_DEC", "RFM_DEC", 16, 10, 64, 0, 1023, 0);
    add_field("TRK_CFG", "TRK_PERIOD", 0, 10, 64, 16, 1023, 0);
    add_field("TRK_CFG", "BLAST_RADIUS", 16, 3, 2, 1, 4, 0);
    add_field("TRK_CFG", "TRK_GAP", 24, 8, 2, 0, 255, 0);
    add_field("ROW_MAX", "ROW_MAX", 0, 18, 'h3FFFF, 1, 'h3FFFF, 0);
    add_field("ERR_CAPTURE", "ROW", 0, 18, 0, 0, 'h3FFFF, 1);
    add_field("ERR_CAPTURE", "BANK", 18, 5, 0, 0, 31, 1);
    add_field("ERR_CAPTURE", "RANK", 23, 2, 0, 0, 3, 1);
    add_field("ERR_CAPTURE", "LANE", 25, 1, 0, 0, 1, 1);
    add_field("BUILD", "TRACKER", 0, 1, longint'(TRACKER_EN), 0, 1, 1);
    add_field("ID", "ID", 0, 32, 'h43524E31, 0, 'hFFFFFFFF, 1);
    add_field("RANK_STATUS", "OWED", 0, 8, 0, 0, 255, 1);
    add_field("RANK_STATUS", "ROUND_DONE", 8, 4, 0, 0, 15, 1);
    add_field("RANK_STATUS", "STATE", 12, 3, 0, 0, 4, 1);
    add_field("RANK_STATUS", "FORCED", 15, 1, 0, 0, 1, 1);
    add_field("RANK_STATUS", "COMMIT_PENDING", 16, 1, 0, 0, 1, 1);
    add_field("REF_COUNT", "COUNT", 0, 32, 0, 0, 'hFFFFFFFF, 1);
    add_field("RFM_COUNT", "COUNT", 0, 32, 0, 0, 'hFFFFFFFF, 1);
    add_field("VRR_COUNT", "COUNT", 0, 32, 0, 0, 'hFFFFFFFF, 1);
  endfunction

  // Error bits and rank state codes, sections 7.1 and 9
  localparam int SPEC_ERR_ACT_BLOCKED = 0;
  localparam int SPEC_ERR_ACT_SAME_RANK = 1;
  localparam int SPEC_ERR_ACT_SPACING = 2;
  localparam int SPEC_ERR_ACT_RANK_OFF = 3;
  localparam int SPEC_ERR_LATE_REFRESH = 4;
  localparam int SPEC_ERR_URGENT_LATE = 5;

  // ---------------------------------------------------------------------------
  // Table lookups
  // ---------------------------------------------------------------------------
  function automatic int reg_index(string name);
    foreach (regs[i]) begin
      if (regs[i].name == name) return i;
    end
    $fatal(1, "unknown register %s", name);
    return -1;
  endfunction

  function automatic int reg_offset(string name);
    return regs[reg_index(name)].offset;
  endfunction

  function automatic int field_index(string base, string name);
    foreach (fields[i]) begin
      if (fields[i].base == base && fields[i].name == name) return i;
    end
    $fatal(1, "unknown field %s.%s", base, name);
    return -1;
  endfunction

  function automatic logic [31:0] field_mask(int f);
    return 32'((64'(1) << fields[f].width) - 1) << fields[f].lsb;
  endfunction

  function automatic logic [31:0] base_mask(string base);
    logic [31:0] mask = '0;
    foreach (fields[i]) begin
      if (fields[i].base == base) mask |= field_mask(i);
    end
    return mask;
  endfunction

  function automatic longint get_field(string base, string name, logic [31:0] word);
    int f = field_index(base, name);
    return longint'((word & field_mask(f)) >> fields[f].lsb);
  endfunction

  function automatic logic [31:0] set_field(string base, string name, logic [31:0] word,
                                            longint value);
    int f = field_index(base, name);
    return (word & ~field_mask(f)) | ((32'(value) << fields[f].lsb) & field_mask(f));
  endfunction

  function automatic logic [31:0] spec_reset(string base);
    logic [31:0] word = '0;
    foreach (fields[i]) begin
      if (fields[i].base == base) word = set_field(base, fields[i].name, word, fields[i].reset);
    end
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset, watchdog
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  int   cycle = 0;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  task automatic expect_eq(string what, longint seen, longint expected);
    if (seen !== expected) begin
      fail($sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
    end
  endtask

  // Commit load strobes per rank. A DISABLED rank follows the shadow set and
  // never loads (section 8.1).
  int load_count[NUM_RANKS];

  always @(posedge clk) begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (rst_n && (cfg_bus.load[r] === 1'b1)) begin
        load_count[r]++;
        if (rank_bus.state[r] == RANK_DISABLED) begin
          fail($sformatf("load strobe of DISABLED rank %0d", r));
        end
      end
    end
  end

  task automatic expect_loads(string tag, int r0, int r1, int r2, int r3);
    int want[NUM_RANKS] = '{r0, r1, r2, r3};
    for (int r = 0; r < NUM_RANKS; r++) begin
      expect_eq($sformatf("%s: loads of rank %0d", tag, r), longint'(load_count[r]),
                longint'(want[r]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  crn_cfg_if cfg_bus ();
  crn_rank_if rank_bus ();
  crn_issue_if issue_bus ();
  crn_err_if err_bus ();

  crn_regs #(
      .TRACKER_EN(TRACKER_EN)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq),
      .cfg    (cfg_bus.regs),
      .rank   (rank_bus.observer),
      .issue  (issue_bus.sink),
      .err    (err_bus.regs)
  );

  // ---------------------------------------------------------------------------
  // Unit bus drivers
  // ---------------------------------------------------------------------------
  task automatic idle_buses();
    for (int r = 0; r < NUM_RANKS; r++) begin
      rank_bus.state[r] = RANK_DISABLED;
      rank_bus.owed[r]  = '0;
      for (int s = 0; s < REFRESH_SETS; s++) rank_bus.age[r][s] = '0;
    end
    rank_bus.earn        = '0;
    rank_bus.round_done  = '0;
    rank_bus.forced      = '0;
    rank_bus.window_open = '0;
    issue_bus.hs         = 1'b0;
    issue_bus.ev_valid   = 1'b0;
    issue_bus.ev_cmd     = CMD_REFAB;
    issue_bus.ev_rank    = '0;
    issue_bus.ev_banks   = '0;
    issue_bus.ev_row     = '0;
    issue_bus.req_valid  = 1'b0;
    issue_bus.req_urgent = 1'b0;
    issue_bus.req_cmd    = CMD_REFAB;
    issue_bus.req_rank   = '0;
    issue_bus.req_banks  = '0;
    issue_bus.req_row    = '0;
    err_bus.act_error    = '0;
    err_bus.act_capture  = '0;
    err_bus.late_refresh = '0;
    err_bus.urgent_late  = 1'b0;
    err_bus.urgent_rank  = '0;
    err_bus.urgent_cmd   = CMD_REFAB;
  endtask

  // ---------------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------------
  // Writable words, captures, counters and pending bits as the specification
  // says they must be. RANK_STATUS is built from the driven rank bus.
  logic [         31:0] model         [string];
  logic [         31:0] model_capture [6];
  logic [         31:0] model_count   [string];
  logic [NUM_RANKS-1:0] model_pending;

  function automatic void model_reset();
    foreach (regs[i]) begin
      if (regs[i].access != ACCESS_RO) model[regs[i].name] = spec_reset(regs[i].base);
      if (regs[i].base inside {"REF_COUNT", "RFM_COUNT", "VRR_COUNT"}) begin
        model_count[regs[i].name] = '0;
      end
    end
    foreach (model_capture[e]) model_capture[e] = '0;
    model_pending = '0;
  endfunction

  function automatic logic [31:0] rank_status_word(int r);
    logic [31:0] word = '0;
    word = set_field("RANK_STATUS", "OWED", word, longint'($unsigned(rank_bus.owed[r])));
    word = set_field("RANK_STATUS", "ROUND_DONE", word, longint'(rank_bus.round_done[r]));
    word = set_field("RANK_STATUS", "STATE", word, longint'(rank_bus.state[r]));
    word = set_field("RANK_STATUS", "FORCED", word, longint'(rank_bus.forced[r]));
    word = set_field("RANK_STATUS", "COMMIT_PENDING", word, longint'(model_pending[r]));
    return word;
  endfunction

  function automatic logic [31:0] expected_read(int i);
    reg_spec_t r = regs[i];
    case (r.base)
      "CTRL": return set_field("CTRL", "COMMIT_PENDING", '0, longint'(model_pending));
      "ERR_CAPTURE": return model_capture[r.index];
      "BUILD": return spec_reset("BUILD");
      "ID": return spec_reset("ID");
      "RANK_STATUS": return rank_status_word(r.index);
      "REF_COUNT", "RFM_COUNT", "VRR_COUNT": return model_count[r.name];
      default: return model[r.name];
    endcase
  endfunction

  // Refresh rule of section 8.3 on the shadow words, one of them replaced
  function automatic bit refresh_rule(string base, logic [31:0] word);
    logic   [31:0] w       [string];
    longint        trefi;
    longint        widest;
    longint        trfc_sb;
    w = model;
    w[base] = word;
    trefi = get_field("TREFI", "TREFI", w["TREFI"]);
    widest = get_field("TRFC", "TRFC_AB", w["TRFC"]);
    if (get_field("TRFM", "TRFM_AB", w["TRFM"]) > widest)
      widest = get_field("TRFM", "TRFM_AB", w["TRFM"]);
    if (get_field("TRFM", "TRFM_SB", w["TRFM"]) > widest)
      widest = get_field("TRFM", "TRFM_SB", w["TRFM"]);
    if (get_field("TVRR", "TVRR", w["TVRR"]) > widest)
      widest = get_field("TVRR", "TVRR", w["TVRR"]);
    trfc_sb = get_field("TRFC", "TRFC_SB", w["TRFC"]);
    if (trefi < 512 * (widest + 384)) return 1'b0;
    if (get_field("MODE", "REF_PER_BANK", w["MODE"]) == 1 && trefi < 512 * (4 * trfc_sb + 1536))
      return 1'b0;
    return 1'b1;
  endfunction

  // Legal range of a merged shadow word, section 8.3
  function automatic bit shadow_legal(string base, logic [31:0] word);
    bit ok = 1'b1;
    foreach (fields[i]) begin
      if (fields[i].base == base) begin
        longint value = get_field(base, fields[i].name, word);
        if (value < fields[i].low || value > fields[i].high) ok = 1'b0;
      end
    end
    if (base == "CREDIT") begin
      if (get_field(
              base, "FORCE_LEVEL", word
          ) > 4 * get_field(
              base, "POSTPONE_MAX", word
          ) - 4) begin
        ok = 1'b0;
      end
    end
    if (base == "RAA_TH") begin
      if (get_field(base, "RAA_MMT", word) <= get_field(base, "RAA_IMT", word)) ok = 1'b0;
    end
    if (base == "MODE") begin
      if (get_field(
              base, "REF_PER_BANK", word
          ) == 1 && get_field(
              base, "RFM_ALL_BANK", word
          ) == 1) begin
        ok = 1'b0;
      end
    end
    if (base inside {"TREFI", "TRFC", "TRFM", "TVRR", "MODE"} && !refresh_rule(base, word))
      ok = 1'b0;
    return ok;
  endfunction

  // Configuration set expected from the shadow words
  function automatic cfg_t expected_cfg();
    cfg_t c;
    c.trefi        = TREFI_WIDTH'(get_field("TREFI", "TREFI", model["TREFI"]));
    c.trfc_ab      = WINDOW_WIDTH'(get_field("TRFC", "TRFC_AB", model["TRFC"]));
    c.trfc_sb      = WINDOW_WIDTH'(get_field("TRFC", "TRFC_SB", model["TRFC"]));
    c.trfm_ab      = WINDOW_WIDTH'(get_field("TRFM", "TRFM_AB", model["TRFM"]));
    c.trfm_sb      = WINDOW_WIDTH'(get_field("TRFM", "TRFM_SB", model["TRFM"]));
    c.tvrr         = WINDOW_WIDTH'(get_field("TVRR", "TVRR", model["TVRR"]));
    c.postpone_max = ROUNDS_WIDTH'(get_field("CREDIT", "POSTPONE_MAX", model["CREDIT"]));
    c.pullin_max   = ROUNDS_WIDTH'(get_field("CREDIT", "PULLIN_MAX", model["CREDIT"]));
    c.force_level  = FORCE_WIDTH'(get_field("CREDIT", "FORCE_LEVEL", model["CREDIT"]));
    c.ref_per_bank = 1'(get_field("MODE", "REF_PER_BANK", model["MODE"]));
    c.rfm_all_bank = 1'(get_field("MODE", "RFM_ALL_BANK", model["MODE"]));
    c.trk_en       = 1'(get_field("MODE", "TRK_EN", model["MODE"]));
    c.raa_imt      = RAA_WIDTH'(get_field("RAA_TH", "RAA_IMT", model["RAA_TH"]));
    c.raa_mmt      = RAA_WIDTH'(get_field("RAA_TH", "RAA_MMT", model["RAA_TH"]));
    c.ref_dec      = RAA_WIDTH'(get_field("RAA_DEC", "REF_DEC", model["RAA_DEC"]));
    c.rfm_dec      = RAA_WIDTH'(get_field("RAA_DEC", "RFM_DEC", model["RAA_DEC"]));
    c.trk_period   = TRK_PERIOD_WIDTH'(get_field("TRK_CFG", "TRK_PERIOD", model["TRK_CFG"]));
    c.blast_radius = RADIUS_WIDTH'(get_field("TRK_CFG", "BLAST_RADIUS", model["TRK_CFG"]));
    c.trk_gap      = TRK_GAP_WIDTH'(get_field("TRK_CFG", "TRK_GAP", model["TRK_CFG"]));
    c.row_max      = ROW_WIDTH'(get_field("ROW_MAX", "ROW_MAX", model["ROW_MAX"]));
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // APB requester
  // ---------------------------------------------------------------------------
  // Setup is driven at a falling edge; the task returns just after the rising
  // edge that completes the transfer, so two calls in a row are back to back.
  int last_waits;

  task automatic apb_transfer(input bit write, input int addr, input logic [31:0] data,
                              input logic [3:0] strb, output logic [31:0] rdata, output bit error);
    int waits = 0;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = 12'(addr);
    pwdata  = data;
    pstrb   = write ? strb : 4'b0000;
    pprot   = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    while (!pready) begin
      @(negedge clk);
      waits++;
      if (waits > MAX_WAITS) begin
        fail($sformatf("no pready at 0x%03h", addr));
        break;
      end
    end
    last_waits = waits;
    rdata      = prdata;
    error      = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    pwdata  = $urandom();
    paddr   = 12'($urandom);
  endtask

  task automatic apb_write(input int addr, input logic [31:0] data, input logic [3:0] strb,
                           output bit error);
    logic [31:0] unused_rdata;
    apb_transfer(1'b1, addr, data, strb, unused_rdata, error);
  endtask

  task automatic apb_read(input int addr, output logic [31:0] data, output bit error);
    apb_transfer(1'b0, addr, '0, '0, data, error);
  endtask

  // Write expected to be accepted or refused, model updated on acceptance
  task automatic write_expect(string name, logic [31:0] data, logic [3:0] strb, bit accept);
    bit          error;
    int          i = reg_index(name);
    logic [31:0] strobe_mask;
    for (int b = 0; b < 4; b++) strobe_mask[8*b+:8] = {8{strb[b]}};
    apb_write(regs[i].offset, data, strb, error);
    if (error !== !accept) begin
      fail($sformatf(
           "write %s = 0x%08h strb %b: pslverr %b, expected %b", name, data, strb, error, !accept));
    end
    if (!error && accept) begin
      case (regs[i].access)
        ACCESS_W1C: model[name] &= ~(data & strobe_mask);
        ACCESS_RW, ACCESS_S: begin
          if (regs[i].base != "CTRL") begin
            model[name] = ((model[name] & ~strobe_mask) | (data & strobe_mask)) &
                base_mask(regs[i].base);
          end
        end
        default: ;
      endcase
    end
  endtask

  task automatic read_expect(string name);
    bit          error;
    logic [31:0] data;
    int          i = reg_index(name);
    apb_read(regs[i].offset, data, error);
    if (error) fail($sformatf("read %s: pslverr", name));
    expect_eq($sformatf("read %s", name), longint'(data), longint'(expected_read(i)));
  endtask

  task automatic check_all(string tag);
    bit          error;
    logic [31:0] data;
    foreach (regs[i]) begin
      apb_read(regs[i].offset, data, error);
      if (error) fail($sformatf("%s: read %s pslverr", tag, regs[i].name));
      expect_eq($sformatf("%s: %s", tag, regs[i].name), longint'(data), longint'(expected_read(i)));
    end
  endtask

  task automatic check_active(string tag, int r);
    cfg_t want = expected_cfg();
    if (cfg_bus.active[r] !== want) begin
      fail($sformatf("%s: active[%0d] = %p, expected %p", tag, r, cfg_bus.active[r], want));
    end
  endtask

  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    repeat (cycles) begin
      #1;
      if (pready !== 1'b0) fail("pready high in reset");
      if (irq !== 1'b0) fail("irq high in reset");
      @(negedge clk);
    end
    rst_n = 1'b1;
    model_reset();
  endtask

  // ---------------------------------------------------------------------------
  // Header against the specification
  // ---------------------------------------------------------------------------
  function automatic longint header(string name);
    longint value = crn_header_value(name);
    if (value < 0) begin
      $display("ERROR: header has no %s", name);
      errors++;
    end
    return value;
  endfunction

  int rule_windows[3] = '{2, 168, 1023};

  task automatic test_header();
    foreach (regs[i]) begin
      string  base = regs[i].base;
      longint offset;
      if (regs[i].index < 0) begin
        offset = header({"CRN_", base, "_OFFSET"});
      end else begin
        offset = header($sformatf("CRN_%s_OFFSET(%0d)", base, regs[i].index));
      end
      expect_eq({"header offset ", regs[i].name}, offset, regs[i].offset);
    end

    foreach (regs[i]) begin
      if (regs[i].index <= 0) begin
        string base = regs[i].base;
        if (base == "BUILD") begin
          expect_eq("header BUILD reset", header(
                    TRACKER_EN ? "CRN_BUILD_RESET_TRACKER" : "CRN_BUILD_RESET_BASE"), spec_reset(
                    base));
        end else begin
          expect_eq({"header reset ", base}, header({"CRN_", base, "_RESET"}), spec_reset(base));
        end
      end
    end

    foreach (fields[i]) begin
      string prefix = {"CRN_", fields[i].base, "_", fields[i].name};
      expect_eq({"header shift ", prefix}, header({prefix, "_SHIFT"}), fields[i].lsb);
      expect_eq({"header mask ", prefix}, header({prefix, "_MASK"}), longint'(field_mask(i)));
    end

    // Legal ranges
    expect_eq("CRN_TREFI_MIN", header("CRN_TREFI_MIN"), fields[field_index("TREFI", "TREFI")].low);
    expect_eq("CRN_WINDOW_MIN", header("CRN_WINDOW_MIN"), fields[field_index("TRFC", "TRFC_AB"
              )].low);
    expect_eq("CRN_POSTPONE_MAX_MIN", header("CRN_POSTPONE_MAX_MIN"), fields[field_index(
              "CREDIT", "POSTPONE_MAX")].low);
    expect_eq("CRN_POSTPONE_MAX_MAX", header("CRN_POSTPONE_MAX_MAX"), fields[field_index(
              "CREDIT", "POSTPONE_MAX")].high);
    expect_eq("CRN_PULLIN_MAX_MIN", header("CRN_PULLIN_MAX_MIN"), fields[field_index(
              "CREDIT", "PULLIN_MAX")].low);
    expect_eq("CRN_PULLIN_MAX_MAX", header("CRN_PULLIN_MAX_MAX"), fields[field_index(
              "CREDIT", "PULLIN_MAX")].high);
    expect_eq("CRN_URGENT_BUDGET", header("CRN_URGENT_BUDGET"), 2 * 4 * 48);
    foreach (rule_windows[k]) begin
      expect_eq($sformatf("CRN_TREFI_MIN_WINDOW(%0d)", rule_windows[k]), header(
                $sformatf("CRN_TREFI_MIN_WINDOW(%0d)", rule_windows[k])),
                512 * (rule_windows[k] + 384));
      expect_eq($sformatf("CRN_TREFI_MIN_PER_BANK(%0d)", rule_windows[k]), header(
                $sformatf("CRN_TREFI_MIN_PER_BANK(%0d)", rule_windows[k])),
                512 * (4 * rule_windows[k] + 1536));
    end
    expect_eq("CRN_FORCE_LEVEL_MIN", header("CRN_FORCE_LEVEL_MIN"), fields[field_index(
              "CREDIT", "FORCE_LEVEL")].low);
    for (int p = 2; p <= 4; p++) begin
      expect_eq($sformatf("CRN_FORCE_LEVEL_MAX(%0d)", p), header(
                $sformatf("CRN_FORCE_LEVEL_MAX(%0d)", p)), 4 * p - 4);
    end
    expect_eq("CRN_RAA_IMT_MIN", header("CRN_RAA_IMT_MIN"), fields[field_index("RAA_TH", "RAA_IMT"
              )].low);
    expect_eq("CRN_TRK_PERIOD_MIN", header("CRN_TRK_PERIOD_MIN"), fields[field_index(
              "TRK_CFG", "TRK_PERIOD")].low);
    expect_eq("CRN_BLAST_RADIUS_MIN", header("CRN_BLAST_RADIUS_MIN"), fields[field_index(
              "TRK_CFG", "BLAST_RADIUS")].low);
    expect_eq("CRN_BLAST_RADIUS_MAX", header("CRN_BLAST_RADIUS_MAX"), fields[field_index(
              "TRK_CFG", "BLAST_RADIUS")].high);
    expect_eq("CRN_TRK_GAP_MAX", header("CRN_TRK_GAP_MAX"), fields[field_index("TRK_CFG", "TRK_GAP"
              )].high);
    expect_eq("CRN_ROW_MAX_MIN", header("CRN_ROW_MAX_MIN"), fields[field_index("ROW_MAX", "ROW_MAX"
              )].low);
    expect_eq("CRN_TREFI_FRAC_BITS", header("CRN_TREFI_FRAC_BITS"), 8);

    // Codes
    expect_eq("CRN_ERR_ACT_BLOCKED", header("CRN_ERR_ACT_BLOCKED"), SPEC_ERR_ACT_BLOCKED);
    expect_eq("CRN_ERR_ACT_SAME_RANK", header("CRN_ERR_ACT_SAME_RANK"), SPEC_ERR_ACT_SAME_RANK);
    expect_eq("CRN_ERR_ACT_SPACING", header("CRN_ERR_ACT_SPACING"), SPEC_ERR_ACT_SPACING);
    expect_eq("CRN_ERR_ACT_RANK_OFF", header("CRN_ERR_ACT_RANK_OFF"), SPEC_ERR_ACT_RANK_OFF);
    expect_eq("CRN_ERR_LATE_REFRESH", header("CRN_ERR_LATE_REFRESH"), SPEC_ERR_LATE_REFRESH);
    expect_eq("CRN_ERR_URGENT_LATE", header("CRN_ERR_URGENT_LATE"), SPEC_ERR_URGENT_LATE);
    expect_eq("CRN_STATE_DISABLED", header("CRN_STATE_DISABLED"), 0);
    expect_eq("CRN_STATE_OPENING", header("CRN_STATE_OPENING"), 1);
    expect_eq("CRN_STATE_ACTIVE", header("CRN_STATE_ACTIVE"), 2);
    expect_eq("CRN_STATE_SETTLING", header("CRN_STATE_SETTLING"), 3);
    expect_eq("CRN_STATE_SELF_REFRESH", header("CRN_STATE_SELF_REFRESH"), 4);
    expect_eq("CRN_CMD_REFAB", header("CRN_CMD_REFAB"), 0);
    expect_eq("CRN_CMD_REFSB", header("CRN_CMD_REFSB"), 1);
    expect_eq("CRN_CMD_RFMAB", header("CRN_CMD_RFMAB"), 2);
    expect_eq("CRN_CMD_RFMSB", header("CRN_CMD_RFMSB"), 3);
    expect_eq("CRN_CMD_VRR", header("CRN_CMD_VRR"), 4);
    expect_eq("CRN_ERR_CAPTURE_CMD_SHIFT", header("CRN_ERR_CAPTURE_CMD_SHIFT"), 0);
    expect_eq("CRN_ERR_CAPTURE_CMD_MASK", header("CRN_ERR_CAPTURE_CMD_MASK"), 'h7);
    expect_eq("CRN_ID_VALUE", header("CRN_ID_VALUE"), 'h43524E31);
    expect_eq("CRN_NUM_RANKS", header("CRN_NUM_RANKS"), 4);
    expect_eq("CRN_NUM_ERRORS", header("CRN_NUM_ERRORS"), 6);

    // An unknown name must be reported as missing
    if (crn_header_value("CRN_NO_SUCH_NAME") != -1) fail("header lookup accepts unknown names");
  endtask

  // ---------------------------------------------------------------------------
  // Reset and the first cycle after it
  // ---------------------------------------------------------------------------
  task automatic test_first_cycle_access();
    bit          error;
    logic [31:0] data;

    // Access phase in the first cycle after reset: one wait state
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (pready !== 1'b0) fail("pready high in reset");
    end
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'(reg_offset("ID"));
    pstrb   = '0;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    model_reset();
    #1;
    if (pready !== 1'b0) fail("pready high in the first cycle after reset");
    @(negedge clk);
    if (pready !== 1'b1) fail("more than one wait state after reset");
    expect_eq("first-cycle read of ID", longint'(prdata), longint'(spec_reset("ID")));
    if (pslverr !== 1'b0) fail("first-cycle read of ID: pslverr");
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;

    // Write whose access phase is the first cycle after reset
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 12'(reg_offset("TVRR"));
    pwdata  = 32'd77;
    pstrb   = 4'b1111;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    model_reset();
    #1;
    if (pready !== 1'b0) fail("pready high in the first cycle after reset (write)");
    @(negedge clk);
    if (pready !== 1'b1 || pslverr !== 1'b0) fail("first-cycle write not completed cleanly");
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    model["TVRR"] = 32'd77;
    read_expect("TVRR");

    // Setup phase in the first cycle after reset: no wait state
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    apb_read(reg_offset("TREFI"), data, error);
    expect_eq("setup in first cycle: waits", last_waits, 0);
    expect_eq("setup in first cycle: TREFI", longint'(data), longint'(spec_reset("TREFI")));
  endtask

  task automatic test_reset_mid_transfer();
    bit error;
    int waits;

    // Master holds its transfer through reset: it completes after reset
    write_expect("TREFI", 32'h0012_3456, 4'b1111, 1'b1);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 12'(reg_offset("IRQ_EN"));
    pwdata  = 32'h0000_003F;
    pstrb   = 4'b1111;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    waits   = 0;
    repeat (3) begin
      #1;
      if (pready !== 1'b0) fail("pready high while reset cuts a transfer");
      @(negedge clk);
      waits++;
    end
    rst_n = 1'b1;
    model_reset();
    while (!pready && waits < MAX_WAITS) begin
      @(negedge clk);
      waits++;
    end
    expect_eq("held transfer: cycles to complete", waits, 4);
    if (pslverr !== 1'b0) fail("held transfer: pslverr");
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    model["IRQ_EN"] = 32'h0000_003F;
    check_all("after held transfer");

    // Master drops its transfer in reset: nothing is written
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 12'(reg_offset("RANK_EN"));
    pwdata  = 32'h0000_000F;
    pstrb   = 4'b1111;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    check_all("after dropped transfer");
    write_expect("IRQ_EN", 32'h0, 4'b1111, 1'b1);
    error = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Reset values and field positions
  // ---------------------------------------------------------------------------
  task automatic test_reset_values();
    check_all("reset values");
    for (int r = 0; r < NUM_RANKS; r++) check_active("reset", r);
    if (cfg_bus.active[0] !== CFG_RESET) fail("CFG_RESET differs from the register reset values");
    expect_eq("rank_en after reset", longint'(cfg_bus.rank_en), 0);
    expect_eq("commit_pending after reset", longint'(dut.pending_q), 0);
  endtask

  // Each writable field alone to values across its range. Every rank is
  // DISABLED, so each active copy must follow the shadow set.
  task automatic test_field_walk();
    foreach (fields[f]) begin
      string         base = fields[f].base;
      int            i;
      longint        values                [$];
      logic   [31:0] word;
      if (fields[f].read_only) continue;
      if (base inside {"CTRL", "ERR_STATUS"}) continue;
      i = reg_index(base);
      values = '{
          fields[f].low,
          fields[f].high,
          (fields[f].low + fields[f].high) / 2,
          fields[f].reset
      };
      foreach (values[v]) begin
        word = set_field(base, fields[f].name, model[base], values[v]);
        // Keep the cross-field rules met while the field walks
        if (base == "CREDIT" && fields[f].name == "FORCE_LEVEL") begin
          word = set_field(base, "POSTPONE_MAX", word, 4);
        end
        if (base == "CREDIT" && fields[f].name == "POSTPONE_MAX") begin
          word = set_field(base, "FORCE_LEVEL", word, 1);
        end
        if (base == "RAA_TH" && fields[f].name == "RAA_IMT") begin
          word = set_field(base, "RAA_MMT", word, 1023);
        end
        if (base == "RAA_TH" && fields[f].name == "RAA_MMT") begin
          word = set_field(base, "RAA_IMT", word, 1);
        end
        if (base == "MODE") word = set_field(base, "REF_PER_BANK", word, 0);
        if (base == "TREFI" && v == 0) begin
          write_expect("TRFC", 32'h0002_0002, 4'b1111, 1'b1);
          write_expect("TRFM", 32'h0002_0002, 4'b1111, 1'b1);
          write_expect("TVRR", 32'h0000_0002, 4'b1111, 1'b1);
        end
        // Unlisted bits are written as ones and must read back as zero
        write_expect(base, word | ~base_mask(base), 4'b1111, 1'b1);
        read_expect(base);
        @(negedge clk);
        @(negedge clk);
        for (int r = 0; r < NUM_RANKS; r++) check_active({"field ", fields[f].name}, r);
      end
    end
    expect_eq("rank_en drive", longint'(cfg_bus.rank_en), longint'(model["RANK_EN"]));

    // Byte strobes merge with the old value
    write_expect("TRFC", 32'h0055_0099, 4'b0100, 1'b1);
    read_expect("TRFC");
    write_expect("TRFC", 32'h0300_0000, 4'b1000, 1'b1);
    read_expect("TRFC");
    write_expect("TREFI", 32'h00AA_BBCC, 4'b0010, 1'b1);
    read_expect("TREFI");
    write_expect("TREFI", 32'h00AA_BBCC, 4'b0000, 1'b1);
    read_expect("TREFI");

    // Back to the reset values for the following tests
    reset_dut(2);
  endtask

  // ---------------------------------------------------------------------------
  // Refused accesses
  // ---------------------------------------------------------------------------
  function automatic bit is_mapped(int addr);
    foreach (regs[i]) begin
      if (regs[i].offset == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic test_unmapped();
    bit          error;
    logic [31:0] data;
    int          count = 0;
    for (int addr = 0; addr < 4096; addr += 4) begin
      if (is_mapped(addr)) continue;
      apb_read(addr, data, error);
      if (!error) fail($sformatf("read of unmapped 0x%03h accepted", addr));
      apb_write(addr, $urandom(), 4'($urandom), error);
      if (!error) fail($sformatf("write of unmapped 0x%03h accepted", addr));
      count++;
      if (count % 128 == 0) check_all("unmapped sweep");
    end
    check_all("after unmapped sweep");

    // Unaligned addresses of mapped registers
    foreach (regs[i]) begin
      for (int low = 1; low < 4; low++) begin
        apb_read(regs[i].offset + low, data, error);
        if (!error) fail($sformatf("unaligned read 0x%03h accepted", regs[i].offset + low));
        apb_write(regs[i].offset + low, 32'h0000_0010, 4'b1111, error);
        if (!error) fail($sformatf("unaligned write 0x%03h accepted", regs[i].offset + low));
      end
    end
    check_all("after unaligned");
  endtask

  task automatic test_read_only();
    foreach (regs[i]) begin
      if (regs[i].access != ACCESS_RO) continue;
      write_expect(regs[i].name, 32'hFFFF_FFFF, 4'b1111, 1'b0);
      write_expect(regs[i].name, 32'h0000_0000, 4'b1111, 1'b0);
    end
    check_all("after read-only writes");
  endtask

  task automatic test_illegal_ranges();
    // Every field just outside and just inside its bounds
    foreach (fields[f]) begin
      string         base = fields[f].base;
      longint        limit = (64'(1) << fields[f].width) - 1;
      logic   [31:0] base_word;
      if (fields[f].read_only) continue;
      if (regs[reg_index(base)].access != ACCESS_S) continue;
      base_word = model[base];
      if (base == "RAA_TH")
        base_word = set_field(base, "RAA_MMT", set_field(base, "RAA_IMT", base_word, 1), 1023);
      if (base == "RAA_TH" && fields[f].name == "RAA_MMT") begin
        base_word = set_field(base, "RAA_IMT", base_word, 1);
      end
      if (base == "CREDIT") base_word = set_field(base, "FORCE_LEVEL", base_word, 1);
      if (fields[f].low > 0) begin
        write_expect(base, set_field(base, fields[f].name, base_word, fields[f].low - 1), 4'b1111,
                     1'b0);
      end
      if (fields[f].high < limit) begin
        write_expect(base, set_field(base, fields[f].name, base_word, fields[f].high + 1), 4'b1111,
                     1'b0);
        write_expect(base, set_field(base, fields[f].name, base_word, limit), 4'b1111, 1'b0);
      end
      write_expect(base, set_field(base, fields[f].name, base_word, fields[f].low), 4'b1111,
                   shadow_legal(base, set_field(base, fields[f].name, base_word, fields[f].low)));
      write_expect(base, set_field(base, fields[f].name, base_word, fields[f].high), 4'b1111,
                   shadow_legal(base, set_field(base, fields[f].name, base_word, fields[f].high)));
      read_expect(base);
    end

    // FORCE_LEVEL against POSTPONE_MAX
    for (int p = 2; p <= 4; p++) begin
      logic [31:0] word = set_field("CREDIT", "POSTPONE_MAX", model["CREDIT"], p);
      write_expect("CREDIT", set_field("CREDIT", "FORCE_LEVEL", word, 4 * p - 3), 4'b1111, 1'b0);
      write_expect("CREDIT", set_field("CREDIT", "FORCE_LEVEL", word, 4 * p - 4), 4'b1111, 1'b1);
      read_expect("CREDIT");
    end
    // Merged value: lowering POSTPONE_MAX alone under a high FORCE_LEVEL
    write_expect("CREDIT", 32'h0000_0C14, 4'b1111, 1'b1);
    write_expect("CREDIT", 32'h0000_0012, 4'b0001, 1'b0);
    write_expect("CREDIT", 32'h0000_0013, 4'b0001, 1'b0);
    read_expect("CREDIT");
    write_expect("CREDIT", 32'h0000_0412, 4'b1111, 1'b1);
    write_expect("CREDIT", 32'h0000_0500, 4'b0010, 1'b0);
    write_expect("CREDIT", 32'h0000_0400, 4'b0010, 1'b1);
    write_expect("CREDIT", 32'h0000_0033, 4'b0001, 1'b1);
    write_expect("CREDIT", 32'h0000_0800, 4'b0010, 1'b1);
    write_expect("CREDIT", 32'h0000_0012, 4'b0001, 1'b0);
    read_expect("CREDIT");

    // RAA_MMT above RAA_IMT
    write_expect("RAA_TH", 32'h0064_0064, 4'b1111, 1'b0);
    write_expect("RAA_TH", 32'h0065_0064, 4'b1111, 1'b1);
    write_expect("RAA_TH", 32'h0030_0000, 4'b0100, 1'b0);
    write_expect("RAA_TH", 32'h0000_0065, 4'b0001, 1'b0);
    write_expect("RAA_TH", 32'h0000_0063, 4'b0001, 1'b1);
    read_expect("RAA_TH");

    // RFM_ALL_BANK with REF_PER_BANK, tracker enable in the base build
    write_expect("MODE", 32'h0000_0003, 4'b1111, 1'b0);
    write_expect("MODE", 32'h0000_0001, 4'b1111, 1'b1);
    write_expect("MODE", 32'h0000_0003, 4'b0001, 1'b0);
    write_expect("MODE", 32'h0000_0003, 4'b0000, 1'b1);
    read_expect("MODE");
    write_expect("MODE", 32'h0000_0002, 4'b1111, 1'b1);
    write_expect("MODE", 32'h0000_0004, 4'b1111, TRACKER_EN);
    write_expect("MODE", 32'h0000_0000, 4'b1111, 1'b1);
    read_expect("MODE");

    check_all("after illegal ranges");
    for (int r = 0; r < NUM_RANKS; r++) check_active("after illegal ranges", r);
    reset_dut(2);
  endtask

  // ---------------------------------------------------------------------------
  // PULLIN_MAX floor and the refresh rule
  // ---------------------------------------------------------------------------
  task automatic test_refresh_rule();
    // PULLIN_MAX 0 with every legal POSTPONE_MAX and FORCE_LEVEL
    write_expect("CREDIT", 32'h0000_0C04, 4'b1111, 1'b0);
    for (int p = 2; p <= 4; p++) begin
      for (int f = 1; f <= 4 * p - 4; f++) begin
        write_expect("CREDIT", 32'(f << 8 | p), 4'b1111, 1'b0);
        write_expect("CREDIT", 32'(f << 8 | 1 << 4 | p), 4'b1111, 1'b1);
      end
    end
    write_expect("CREDIT", 32'h0000_0004, 4'b0001, 1'b0);
    write_expect("CREDIT", 32'h0000_0044, 4'b0001, 1'b1);
    read_expect("CREDIT");

    // TREFI 128.0 with TRFC_AB 750 in either order
    write_expect("TRFC", 32'h003F_02EE, 4'b1111, 1'b1);
    write_expect("TREFI", 32'h0000_8000, 4'b1111, 1'b0);
    write_expect("TRFC", 32'h003F_00A8, 4'b1111, 1'b1);
    write_expect("TREFI", 32'h0000_8000, 4'b1111, 1'b0);
    write_expect("TRFC", 32'h003F_00A2, 4'b1111, 1'b1);
    write_expect("TRFM", 32'h0002_0002, 4'b1111, 1'b1);
    write_expect("TVRR", 32'h0000_0002, 4'b1111, 1'b1);
    write_expect("TRFC", 32'h003F_0002, 4'b1111, 1'b1);
    write_expect("TREFI", 32'h0000_8000, 4'b1111, 1'b0);
    write_expect("TREFI", 32'h0003_03FF, 4'b1111, 1'b0);
    write_expect("TREFI", 32'h0003_0400, 4'b1111, 1'b1);
    write_expect("TRFC", 32'h02EE_0002, 4'b1111, 1'b1);
    write_expect("TRFC", 32'h003F_02EE, 4'b1111, 1'b0);
    read_expect("TREFI");
    read_expect("TRFC");

    // All-bank edge with the reset windows, one window at a time
    write_expect("TREFI", 32'h000E_A000, 4'b1111, 1'b1);
    write_expect("TRFC", 32'h003F_00A8, 4'b1111, 1'b1);
    write_expect("TRFM", 32'h003F_00A8, 4'b1111, 1'b1);
    write_expect("TVRR", 32'h0000_0017, 4'b1111, 1'b1);
    write_expect("TREFI", 32'h0004_4FFF, 4'b1111, 1'b0);
    write_expect("TREFI", 32'h0004_5000, 4'b1111, 1'b1);
    write_expect("TRFC", 32'h003F_00A9, 4'b1111, 1'b0);
    write_expect("TRFM", 32'h003F_00A9, 4'b1111, 1'b0);
    write_expect("TRFM", 32'h00A9_0000, 4'b0100, 1'b0);
    write_expect("TVRR", 32'h0000_00A9, 4'b1111, 1'b0);
    write_expect("TRFC", 32'h03FF_00A8, 4'b1111, 1'b1);
    write_expect("TRFC", 32'h003F_00A8, 4'b1111, 1'b1);
    write_expect("TRFM", 32'h0002_00A8, 4'b1111, 1'b1);
    write_expect("TRFC", 32'h003F_0002, 4'b1111, 1'b1);
    write_expect("TREFI", 32'h0004_4FFF, 4'b1111, 1'b0);
    write_expect("TRFM", 32'h0002_0002, 4'b1111, 1'b1);
    write_expect("TREFI", 32'h0002_0000, 4'b0100, 1'b0);
    write_expect("TREFI", 32'h0003_2DFF, 4'b1111, 1'b0);
    write_expect("TREFI", 32'h0003_2E00, 4'b1111, 1'b1);
    read_expect("TREFI");
    write_expect("TVRR", 32'h0000_0018, 4'b1111, 1'b0);
    write_expect("TVRR", 32'h0000_0017, 4'b1111, 1'b1);

    // Per-bank edge: the mode write and TRFC_SB against TREFI
    write_expect("TREFI", 32'h000E_A000, 4'b1111, 1'b1);
    write_expect("TRFC", 32'h003F_00A8, 4'b1111, 1'b1);
    write_expect("TREFI", 32'h000D_F7FF, 4'b1111, 1'b1);
    write_expect("MODE", 32'h0000_0001, 4'b1111, 1'b0);
    write_expect("TREFI", 32'h000D_F800, 4'b1111, 1'b1);
    write_expect("MODE", 32'h0000_0001, 4'b1111, 1'b1);
    write_expect("TREFI", 32'h000D_F7FF, 4'b1111, 1'b0);
    write_expect("TREFI", 32'h000C_0000, 4'b0100, 1'b0);
    write_expect("TRFC", 32'h0040_00A8, 4'b1111, 1'b0);
    write_expect("TRFC", 32'h003E_00A8, 4'b1111, 1'b1);
    write_expect("TREFI", 32'h0000_EF00, 4'b0010, 1'b0);
    write_expect("TREFI", 32'h000D_F000, 4'b1111, 1'b1);
    write_expect("TRFC", 32'h003F_00A8, 4'b1111, 1'b0);
    write_expect("MODE", 32'h0000_0000, 4'b1111, 1'b1);
    write_expect("TRFC", 32'h03FF_00A8, 4'b1111, 1'b1);
    write_expect("MODE", 32'h0000_0001, 4'b1111, 1'b0);
    read_expect("TREFI");
    read_expect("TRFC");
    read_expect("MODE");

    check_all("after refresh rule");
    for (int r = 0; r < NUM_RANKS; r++) check_active("after refresh rule", r);
    reset_dut(2);
  endtask

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------
  task automatic test_commit();
    cfg_t old_cfg;
    cfg_t new_cfg;

    // Rank 0 mid-round, rank 1 in self-refresh, rank 2 disabled, rank 3 idle
    @(negedge clk);
    rank_bus.state[0]      = RANK_ACTIVE;
    rank_bus.state[1]      = RANK_SELF_REFRESH;
    rank_bus.state[2]      = RANK_DISABLED;
    rank_bus.state[3]      = RANK_ACTIVE;
    rank_bus.round_done    = '0;
    rank_bus.round_done[0] = 4'b0011;
    rank_bus.round_done[1] = 4'b0001;
    write_expect("RANK_EN", 32'h0000_000B, 4'b1111, 1'b1);

    old_cfg = expected_cfg();
    write_expect("TREFI", 32'h000F_0000, 4'b1111, 1'b1);
    write_expect("RAA_TH", 32'h0100_0020, 4'b1111, 1'b1);
    new_cfg = expected_cfg();
    expect_eq("shadow TREFI", longint'(cfg_bus.shadow_trefi), longint'(new_cfg.trefi));
    load_count = '{default: 0};

    // Commit bit without its strobe is no commit
    write_expect("CTRL", 32'h0000_0001, 4'b1110, 1'b1);
    expect_eq("commit without strobe", longint'(dut.pending_q), 0);

    write_expect("CTRL", 32'h0000_0001, 4'b1111, 1'b1);
    model_pending = 4'b0001;
    expect_eq("pending after commit", longint'(dut.pending_q), 1);
    expect_loads("commit", 0, 1, 0, 1);
    if (cfg_bus.active[0] !== old_cfg) fail("rank 0 loaded mid-round");
    if (cfg_bus.active[1] !== new_cfg) fail("rank 1 in self-refresh did not load");
    if (cfg_bus.active[2] !== new_cfg) fail("disabled rank 2 does not follow the shadow set");
    if (cfg_bus.active[3] !== new_cfg) fail("idle rank 3 did not load");
    read_expect("CTRL");
    read_expect("RANK_STATUS0");
    read_expect("RANK_STATUS1");

    // Every shadow write is refused while pending
    foreach (regs[i]) begin
      if (regs[i].access == ACCESS_S)
        write_expect(regs[i].name, model[regs[i].name], 4'b1111, 1'b0);
    end
    // Another commit is accepted and has no further effect
    write_expect("CTRL", 32'h0000_0001, 4'b1111, 1'b1);
    expect_eq("pending after second commit", longint'(dut.pending_q), 1);
    // Non-shadow registers still take writes
    write_expect("IRQ_EN", 32'h0000_0021, 4'b1111, 1'b1);

    // Round empties, but a request of rank 0 sits in the output register
    @(negedge clk);
    rank_bus.round_done[0] = '0;
    issue_bus.req_valid    = 1'b1;
    issue_bus.req_rank     = 2'd0;
    repeat (3) @(negedge clk);
    if (dut.pending_q[0] !== 1'b1) fail("rank 0 loaded with its request waiting");

    // Request handshaken, its issue event follows
    issue_bus.req_valid = 1'b0;
    issue_bus.ev_valid  = 1'b1;
    issue_bus.ev_rank   = 2'd0;
    issue_bus.ev_cmd    = CMD_REFAB;
    model_count["REF_COUNT0"]++;
    @(negedge clk);
    if (dut.pending_q[0] !== 1'b1) fail("rank 0 loaded with its issue event");
    if (cfg_bus.active[0] !== old_cfg) fail("rank 0 active changed before its boundary");

    // Requests and events of other ranks do not hold rank 0
    issue_bus.ev_rank   = 2'd2;
    issue_bus.ev_cmd    = CMD_RFMSB;
    issue_bus.req_valid = 1'b1;
    issue_bus.req_rank  = 2'd1;
    model_count["RFM_COUNT2"]++;
    @(negedge clk);
    issue_bus.ev_valid  = 1'b0;
    issue_bus.req_valid = 1'b0;
    if (dut.pending_q[0] !== 1'b0) fail("idle rank 0 did not load");
    if (cfg_bus.active[0] !== new_cfg) fail("rank 0 active not the shadow set");
    expect_loads("rank 0 at its boundary", 1, 1, 0, 1);
    model_pending = '0;
    read_expect("CTRL");
    read_expect("RANK_STATUS0");
    write_expect("TVRR", 32'h0000_0030, 4'b1111, 1'b1);
    @(negedge clk);
    @(negedge clk);
    if (cfg_bus.active[0] !== new_cfg) fail("active rank 0 follows a shadow write without commit");
    if (cfg_bus.active[2] !== expected_cfg()) fail("disabled rank 2 does not follow TVRR");

    // A pending rank that is disabled drops its commit and follows the shadow set
    rank_bus.round_done[0] = 4'b0100;
    write_expect("CTRL", 32'h0000_0001, 4'b0001, 1'b1);
    model_pending = 4'b0001;
    read_expect("CTRL");
    @(negedge clk);
    rank_bus.state[0] = RANK_DISABLED;
    @(negedge clk);
    @(negedge clk);
    model_pending = '0;
    read_expect("CTRL");
    check_active("disabled while pending", 0);
    expect_loads("disabled while pending", 1, 2, 0, 2);

    // Opening and settling ranks take part in the commit
    rank_bus.state[0]      = RANK_OPENING;
    rank_bus.round_done[0] = '0;
    rank_bus.state[3]      = RANK_SETTLING;
    rank_bus.round_done[3] = 4'b1000;
    write_expect("ROW_MAX", 32'h0000_1000, 4'b1111, 1'b1);
    write_expect("CTRL", 32'h0000_0001, 4'b1111, 1'b1);
    model_pending = 4'b1000;
    read_expect("CTRL");
    check_active("opening rank loads at once", 0);
    rank_bus.round_done[3] = '0;
    @(negedge clk);
    @(negedge clk);
    model_pending = '0;
    read_expect("CTRL");
    check_active("settling rank loads at its boundary", 3);
    expect_loads("opening and settling", 2, 3, 0, 3);

    idle_buses();
    reset_dut(2);
  endtask

  // ---------------------------------------------------------------------------
  // Errors, captures and interrupt
  // ---------------------------------------------------------------------------
  function automatic logic [25:0] act_capture(int lane, int rank, int bank, int row);
    return {1'(lane), 2'(rank), 5'(bank), 18'(row)};
  endfunction

  function automatic logic [31:0] capture_word(int lane, int rank, int bank, int row);
    logic [31:0] word = '0;
    word = set_field("ERR_CAPTURE", "LANE", word, lane);
    word = set_field("ERR_CAPTURE", "RANK", word, rank);
    word = set_field("ERR_CAPTURE", "BANK", word, bank);
    word = set_field("ERR_CAPTURE", "ROW", word, row);
    return word;
  endfunction

  task automatic raise_act(int e, int lane, int rank, int bank, int row);
    err_bus.act_error[e]   = 1'b1;
    err_bus.act_capture[e] = act_capture(lane, rank, bank, row);
    if (!model["ERR_STATUS"][e]) model_capture[e] = capture_word(lane, rank, bank, row);
    model["ERR_STATUS"][e] = 1'b1;
  endtask

  task automatic test_errors();
    write_expect("IRQ_EN", 32'h0000_0001, 4'b1111, 1'b1);

    // Raise, then irq one cycle after the status bit
    @(negedge clk);
    raise_act(SPEC_ERR_ACT_BLOCKED, 0, 2, 17, 'h2_1234);
    @(negedge clk);
    err_bus.act_error = '0;
    if (irq !== 1'b0) fail("irq before the status bit");
    @(negedge clk);
    if (irq !== 1'b1) fail("irq not one cycle after the status bit");
    read_expect("ERR_STATUS");
    read_expect("ERR_CAPTURE0");

    // A second offender keeps the first capture
    @(negedge clk);
    raise_act(SPEC_ERR_ACT_BLOCKED, 1, 3, 5, 'h0_0042);
    @(negedge clk);
    err_bus.act_error = '0;
    read_expect("ERR_CAPTURE0");

    // Two errors in one cycle, each with its own capture
    @(negedge clk);
    raise_act(SPEC_ERR_ACT_SAME_RANK, 1, 1, 9, 'h1_0001);
    raise_act(SPEC_ERR_ACT_SPACING, 1, 0, 31, 'h3_FFFF);
    raise_act(SPEC_ERR_ACT_RANK_OFF, 0, 3, 0, 'h0_0000);
    @(negedge clk);
    err_bus.act_error = '0;
    check_all("three act errors");

    // Late refresh and urgent late capture the rank, urgent late the command
    @(negedge clk);
    err_bus.late_refresh = 4'b0100;
    err_bus.urgent_late = 1'b1;
    err_bus.urgent_rank = 2'd1;
    err_bus.urgent_cmd = CMD_VRR;
    model["ERR_STATUS"][SPEC_ERR_LATE_REFRESH] = 1'b1;
    model["ERR_STATUS"][SPEC_ERR_URGENT_LATE] = 1'b1;
    model_capture[SPEC_ERR_LATE_REFRESH] = set_field("ERR_CAPTURE", "RANK", '0, 2);
    model_capture[SPEC_ERR_URGENT_LATE] = set_field("ERR_CAPTURE", "RANK", '0, 1) | 32'(CMD_VRR);
    @(negedge clk);
    err_bus.late_refresh = '0;
    err_bus.urgent_late  = 1'b0;
    check_all("late and urgent errors");

    // Write one to clear, byte strobes respected
    write_expect("ERR_STATUS", 32'h0000_0000, 4'b1111, 1'b1);
    write_expect("ERR_STATUS", 32'h0000_0003, 4'b0000, 1'b1);
    read_expect("ERR_STATUS");
    write_expect("ERR_STATUS", 32'h0000_0002, 4'b0001, 1'b1);
    read_expect("ERR_STATUS");
    if (irq !== 1'b1) fail("irq dropped with bit 0 still set");
    write_expect("ERR_STATUS", 32'h0000_0001, 4'b0001, 1'b1);
    @(negedge clk);
    if (irq !== 1'b1) fail("irq fell in the cycle the status bit cleared");
    @(negedge clk);
    if (irq !== 1'b0) fail("irq still high one cycle after the clear");
    read_expect("ERR_STATUS");

    // A cleared bit captures the next offender
    @(negedge clk);
    raise_act(SPEC_ERR_ACT_BLOCKED, 1, 0, 12, 'h0_0777);
    @(negedge clk);
    err_bus.act_error = '0;
    read_expect("ERR_CAPTURE0");

    // Clear and raise in one cycle: the bit stays and takes the new capture
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 12'(reg_offset("ERR_STATUS"));
    pwdata  = 32'h0000_0001;
    pstrb   = 4'b1111;
    @(negedge clk);
    penable = 1'b1;
    if (pready !== 1'b1) fail("wait state on ERR_STATUS clear");
    err_bus.act_error[0]   = 1'b1;
    err_bus.act_capture[0] = act_capture(0, 1, 22, 'h1_5555);
    model_capture[0]       = capture_word(0, 1, 22, 'h1_5555);
    @(negedge clk);
    psel              = 1'b0;
    penable           = 1'b0;
    err_bus.act_error = '0;
    if (irq !== 1'b1) fail("irq dropped on a clear that met a new error");
    read_expect("ERR_STATUS");
    read_expect("ERR_CAPTURE0");

    // Enabling an already set error raises irq one cycle later
    write_expect("IRQ_EN", 32'h0000_0000, 4'b1111, 1'b1);
    @(negedge clk);
    if (irq !== 1'b1) fail("irq fell in the cycle the enable cleared");
    @(negedge clk);
    if (irq !== 1'b0) fail("irq with no enable");
    write_expect("IRQ_EN", 32'h0000_0020, 4'b1111, 1'b1);
    @(negedge clk);
    if (irq !== 1'b0) fail("irq in the cycle the enable changed");
    @(negedge clk);
    if (irq !== 1'b1) fail("irq not raised by the enable of a set error");

    // Reset clears errors, captures and irq
    reset_dut(2);
    if (irq !== 1'b0) fail("irq after reset");
    check_all("errors after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Rank status and counters
  // ---------------------------------------------------------------------------
  task automatic test_status_and_counters();
    // Status fields from the rank bus
    @(negedge clk);
    rank_bus.owed[0]       = -8'sd3;
    rank_bus.owed[1]       = 8'sd16;
    rank_bus.owed[2]       = -8'sd16;
    rank_bus.owed[3]       = 8'sd127;
    rank_bus.round_done    = {4'b1111, 4'b1010, 4'b0101, 4'b0001};
    rank_bus.state[0]      = RANK_OPENING;
    rank_bus.round_done[0] = '0;
    rank_bus.state[1]      = RANK_ACTIVE;
    rank_bus.state[2]      = RANK_SETTLING;
    rank_bus.state[3]      = RANK_SELF_REFRESH;
    rank_bus.forced        = 4'b1010;
    for (int r = 0; r < NUM_RANKS; r++) read_expect($sformatf("RANK_STATUS%0d", r));
    idle_buses();

    // Issue events on random ranks and commands
    for (int c = 0; c < COUNT_CYCLES; c++) begin
      int rank_number;
      int cmd_code;
      @(negedge clk);
      rank_number        = $urandom_range(0, 3);
      cmd_code           = $urandom_range(0, 4);
      issue_bus.ev_valid = ($urandom_range(0, 3) != 0);
      issue_bus.ev_rank  = 2'(rank_number);
      issue_bus.ev_cmd   = cmd_e'(cmd_code);
      issue_bus.ev_banks = $urandom();
      issue_bus.ev_row   = 18'($urandom);
      issue_bus.hs       = 1'($urandom);
      if (issue_bus.ev_valid) begin
        case (cmd_code)
          0, 1:    model_count[$sformatf("REF_COUNT%0d", rank_number)]++;
          2, 3:    model_count[$sformatf("RFM_COUNT%0d", rank_number)]++;
          default: model_count[$sformatf("VRR_COUNT%0d", rank_number)]++;
        endcase
      end
    end
    @(negedge clk);
    idle_buses();
    check_all("counters");

    reset_dut(2);
    check_all("counters after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Random accesses against the model
  // ---------------------------------------------------------------------------
  task automatic test_random();
    bit          error;
    logic [31:0] data;
    for (int n = 0; n < RANDOM_OPS; n++) begin
      int          pick = $urandom_range(0, 99);
      int          i = $urandom_range(0, regs.size() - 1);
      int          addr = regs[i].offset;
      bit          write = 1'($urandom_range(0, 1));
      logic [ 3:0] strb = ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'b1111;
      logic [31:0] wdata;
      logic [31:0] strobe_mask;
      logic [31:0] merged;
      bit          accept;

      // Mostly legal-looking values near the current word
      wdata = ($urandom_range(0, 1) == 0) ? $urandom() : (
          model.exists(regs[i].name) ? model[regs[i].name] : '0) ^ (32'd1 << $urandom_range(0, 31));
      if (pick < 5) addr = 4 * $urandom_range(0, 1023);
      if (pick >= 5 && pick < 8) addr = addr + $urandom_range(1, 3);
      for (int b = 0; b < 4; b++) strobe_mask[8*b+:8] = {8{strb[b]}};

      if (!is_mapped(addr)) begin
        apb_transfer(write, addr, wdata, strb, data, error);
        if (!error) fail($sformatf("random: 0x%03h accepted", addr));
        continue;
      end
      i = -1;
      foreach (regs[k]) if (regs[k].offset == addr) i = k;

      if (!write) begin
        apb_read(addr, data, error);
        if (error) fail($sformatf("random: read %s pslverr", regs[i].name));
        expect_eq({"random read ", regs[i].name}, longint'(data), longint'(expected_read(i)));
        continue;
      end

      case (regs[i].access)
        ACCESS_RO: accept = 1'b0;
        ACCESS_S: begin
          merged = (model[regs[i].name] & ~strobe_mask) | (wdata & strobe_mask);
          accept = shadow_legal(regs[i].base, merged);
        end
        default:   accept = 1'b1;
      endcase
      // A commit would load at once: every rank is DISABLED here
      write_expect(regs[i].name, wdata, strb, accept);
      if (pick > 95) check_all("random");
    end
    check_all("after random");
    for (int r = 0; r < NUM_RANKS; r++) check_active("after random", r);
    expect_eq("random irq", longint'(irq), 0);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  int    seed;
  string test_name;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "regs_header";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    process::self().srandom(seed);
    errors  = 0;
    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
    idle_buses();
    build_tables();
    model_reset();

    test_header();
    reset_dut(4);
    test_reset_values();
    test_first_cycle_access();
    test_reset_mid_transfer();
    test_field_walk();
    test_unmapped();
    test_read_only();
    test_illegal_ranges();
    test_refresh_rule();
    test_commit();
    test_errors();
    test_status_and_counters();
    test_random();

    $display("crn_regs_header_tb: TRACKER_EN %0d, seed %0d, %0d cycles, %0d errors", TRACKER_EN,
             seed, cycle, errors);
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED", test_name);
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
/* verilator lint_on WIDTHEXPAND */
