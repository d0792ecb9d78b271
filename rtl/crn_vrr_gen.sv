// =============================================================================
// crn_vrr_gen.sv : victim-row refresh generator of one rank
// =============================================================================

module crn_vrr_gen
  import crn_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    trk_en,
    input logic                    active,
    input logic [RADIUS_WIDTH-1:0] blast_radius,
    input logic [   ROW_WIDTH-1:0] row_max,

    // Issued VRR of this rank
    input logic                  vrr_valid,
    input logic [BANK_WIDTH-1:0] vrr_bank,
    input logic                  vrr_room,

    // Table pipeline
    input  logic                  mit_valid,
    input  logic [BANK_WIDTH-1:0] mit_bank,
    input  logic [ ROW_WIDTH-1:0] mit_row,
    input  logic                  hold_set,
    input  logic [BANK_WIDTH-1:0] hold_bank,
    output logic [     BANKS-1:0] pending,

    // Candidate
    input  logic   [    BANKS-1:0] vrr_ok,
    input  logic                   cand_held,
    output logic                   cand_valid,
    output class_e                 cand_klass,
    output logic   [    BANKS-1:0] cand_banks,
    output logic   [ROW_WIDTH-1:0] cand_row,

    // Bank hold, next state
    output logic [BANKS-1:0] hold_next
);

  // ---------------------------------------------------------------------------
  // Victim slots
  // ---------------------------------------------------------------------------
  // Slot j is the victim at distance j/2 + 1, below the aggressor for even j
  // and above it for odd j, so the nearest victims go first.
  // verilog_format: off
  localparam int VICTIMS    = 2 * RADIUS_MAX;
  localparam int DIST_WIDTH = RADIUS_WIDTH;
  // verilog_format: on

  localparam logic [BANKS-1:0] BANK_ONE = 1;

  typedef logic [VICTIMS-1:0] victims_t;

  function automatic logic [DIST_WIDTH-1:0] slot_dist(input int slot);
    return DIST_WIDTH'(slot / 2 + 1);
  endfunction

  function automatic victims_t victim_mask(input logic [ROW_WIDTH-1:0] row,
                                           input logic [RADIUS_WIDTH-1:0] radius,
                                           input logic [ROW_WIDTH-1:0] max_row);
    logic     [ROW_WIDTH:0] lower;
    logic     [ROW_WIDTH:0] upper;
    victims_t               mask;
    for (int j = 0; j < VICTIMS; j++) begin
      lower = {1'b0, row} - (ROW_WIDTH + 1)'(slot_dist(j));
      upper = {1'b0, row} + (ROW_WIDTH + 1)'(slot_dist(j));
      mask[j] = (slot_dist(j) <= radius) &&
          ((j % 2 == 0) ?
           (!lower[ROW_WIDTH] && (lower <= {1'b0, max_row})) : (upper <= {1'b0, max_row}));
    end
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Pending mitigations
  // ---------------------------------------------------------------------------
  logic     [ROW_WIDTH-1:0] aggressor_q [BANKS];
  victims_t                 victims_q   [BANKS];
  victims_t                 victims_left[BANKS];
  victims_t                 victims_d   [BANKS];
  logic     [    BANKS-1:0] hold_q;
  logic     [    BANKS-1:0] hold_d;
  logic     [    BANKS-1:0] issued;
  logic     [    BANKS-1:0] busy;
  victims_t                 new_victims;

  assign issued      = vrr_valid ? (BANK_ONE << vrr_bank) : '0;
  assign new_victims = victim_mask(mit_row, blast_radius, row_max);

  // An issued VRR always takes the bank's lowest remaining slot
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      busy[b]         = |victims_q[b];
      victims_left[b] = issued[b] ? (victims_q[b] & (victims_q[b] - 1'b1)) : victims_q[b];
      pending[b]      = |victims_left[b];
      victims_d[b]    = victims_left[b];
      if (mit_valid && (mit_bank == BANK_WIDTH'(b))) begin
        victims_d[b] = new_victims;
      end
      hold_d[b] = (hold_q[b] || (hold_set && (hold_bank == BANK_WIDTH'(b)))) && (|victims_d[b]);
      if (!trk_en) begin
        victims_d[b] = '0;
        hold_d[b]    = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= '0;
      for (int b = 0; b < BANKS; b++) begin
        victims_q[b] <= '0;
      end
    end else begin
      hold_q <= hold_d;
      for (int b = 0; b < BANKS; b++) begin
        victims_q[b] <= victims_d[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mit_valid) begin
      aggressor_q[mit_bank] <= mit_row;
    end
  end

  assign hold_next = hold_d;

  // ---------------------------------------------------------------------------
  // Bank choice
  // ---------------------------------------------------------------------------
  // Held banks go first. Within a group banks rotate from the one after the
  // bank of the last issued VRR. The bank of this cycle's issued VRR waits a
  // cycle, so a candidate never repeats an issued victim.
  logic [     BANKS-1:0] eligible;
  logic [     BANKS-1:0] held_eligible;
  logic [     BANKS-1:0] pool;
  logic [     BANKS-1:0] pool_rotated;
  logic [BANK_WIDTH-1:0] pick_offset;
  logic [BANK_WIDTH-1:0] pick_bank;
  logic [ ROW_WIDTH-1:0] pick_row;
  logic [BANK_WIDTH-1:0] rotate_q;

  assign eligible      = busy & ~issued & vrr_ok;
  assign held_eligible = eligible & hold_q;
  assign pool          = (|held_eligible) ? held_eligible : eligible;
  assign pool_rotated  = (pool >> rotate_q)
                      | (pool << ((BANK_WIDTH + 1)'(BANKS) - (BANK_WIDTH + 1)'(rotate_q)));

  always_comb begin
    pick_offset = '0;
    for (int b = BANKS - 1; b >= 0; b--) begin
      if (pool_rotated[b]) begin
        pick_offset = BANK_WIDTH'(b);
      end
    end
  end

  assign pick_bank = rotate_q + pick_offset;

  // The step from the aggressor to each bank's first victim comes from
  // registers alone, so only one add is left behind the bank choice, which
  // otherwise misses the clock. Steps are two's complement, -4 to +4.
  localparam int STEP_WIDTH = DIST_WIDTH + 1;

  logic [STEP_WIDTH-1:0] first_step[BANKS];
  logic [STEP_WIDTH-1:0] pick_step;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      first_step[b] = '0;
      for (int j = VICTIMS - 1; j >= 0; j--) begin
        if (victims_q[b][j]) begin
          first_step[b] = (j % 2 == 0) ? -STEP_WIDTH'(slot_dist(j)) : STEP_WIDTH'(slot_dist(j));
        end
      end
    end
  end

  assign pick_step = first_step[pick_bank];
  assign pick_row  = busy[pick_bank] ?
      aggressor_q[pick_bank] + {{(ROW_WIDTH - STEP_WIDTH) {pick_step[STEP_WIDTH-1]}}, pick_step} : '0;

  // ---------------------------------------------------------------------------
  // Candidate register
  // ---------------------------------------------------------------------------
  // The candidate stays put while the arbiter holds it or while it is still
  // eligible. It moves early only to offer a held bank's VRR at class 2.
  logic                  cand_valid_q;
  logic [BANK_WIDTH-1:0] cand_bank_q;
  logic [ ROW_WIDTH-1:0] cand_row_q;
  logic                  cand_done;
  logic                  cand_to_held;
  logic                  cand_keep;

  assign cand_done    = issued[cand_bank_q] || !busy[cand_bank_q];
  assign cand_to_held = (|held_eligible) && !hold_q[cand_bank_q];
  assign cand_keep    = cand_valid_q && !cand_done && !cand_to_held
                     && (cand_held || vrr_ok[cand_bank_q]);

  always_ff @(posedge clk) begin
    if (!rst_n || !trk_en) begin
      cand_valid_q <= 1'b0;
      cand_bank_q  <= '0;
      cand_row_q   <= '0;
      rotate_q     <= '0;
    end else begin
      if (!cand_keep) begin
        cand_valid_q <= |pool;
        cand_bank_q  <= pick_bank;
        cand_row_q   <= pick_row;
      end
      if (vrr_valid) begin
        rotate_q <= vrr_bank + 1'b1;
      end
    end
  end

  assign cand_valid = cand_valid_q && trk_en && active && vrr_room && vrr_ok[cand_bank_q];
  assign cand_klass = hold_q[cand_bank_q] ? CLASS_CEILING : CLASS_DUE;
  assign cand_banks = BANK_ONE << cand_bank_q;
  assign cand_row   = cand_row_q;

endmodule
