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
    input logic [     BANKS-1:0] vrr_banks,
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
  victims_t                 victims_q   [BANKS];
  victims_t                 victims_left[BANKS];
  victims_t                 victims_d   [BANKS];
  logic     [    BANKS-1:0] hold_q;
  logic     [    BANKS-1:0] hold_d;
  logic     [    BANKS-1:0] issued;
  logic     [    BANKS-1:0] busy;
  victims_t                 new_victims;
  logic     [    BANKS-1:0] mit_hit;
  logic     [    BANKS-1:0] hold_hit;

  // Bank decode in two halves, so that each bank bit of the table pipeline
  // drives a few gates rather than all 32 compares
  localparam int LOW_BITS = BANK_WIDTH / 2 + 1;
  localparam int LOW_SIZE = 1 << LOW_BITS;
  localparam int HIGH_SIZE = BANKS / LOW_SIZE;

  function automatic logic [BANKS-1:0] bank_decode(input logic [BANK_WIDTH-1:0] bank);
    logic [    BANKS-1:0] onehot;
    logic [HIGH_SIZE-1:0] high;
    logic [ LOW_SIZE-1:0] low;
    high = HIGH_SIZE'(1) << (bank >> LOW_BITS);
    low  = LOW_SIZE'(1) << bank[LOW_BITS-1:0];
    for (int b = 0; b < BANKS; b++) begin
      onehot[b] = high[b/LOW_SIZE] && low[b%LOW_SIZE];
    end
    return onehot;
  endfunction

  // The issued mask comes one-hot from the arbiter, rather than decoded from
  // vrr_bank, to keep the bank encode off the path to the candidate.
  assign issued      = vrr_banks;
  assign new_victims = victim_mask(mit_row, blast_radius, row_max);
  assign mit_hit     = mit_valid ? bank_decode(mit_bank) : '0;
  assign hold_hit    = hold_set ? bank_decode(hold_bank) : '0;

  // An issued VRR always takes the bank's lowest remaining slot. A bank is
  // mitigated only with nothing pending and never in the cycle of a hold, so
  // the hold follows the victims left alone. That keeps the new victims' row
  // compares off the path to the guard.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      busy[b]         = |victims_q[b];
      victims_left[b] = issued[b] ? (victims_q[b] & (victims_q[b] - 1'b1)) : victims_q[b];
      pending[b]      = |victims_left[b];
      victims_d[b]    = victims_left[b];
      if (mit_hit[b]) begin
        victims_d[b] = new_victims;
      end
      hold_d[b] = (hold_q[b] || hold_hit[b]) && pending[b];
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

  assign hold_next = hold_d;

  // ---------------------------------------------------------------------------
  // Victim rows
  // ---------------------------------------------------------------------------
  // Every bank forms its first victim row from registers alone, so only a
  // flat AND-OR mux is left behind the bank choice. Steps are two's
  // complement, -4 to +4.
  localparam int STEP_WIDTH = DIST_WIDTH + 1;

  logic [ROW_WIDTH-1:0] aggressor_q[BANKS];
  logic [ROW_WIDTH-1:0] first_row  [BANKS];

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (mit_hit[b]) begin
        aggressor_q[b] <= mit_row;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [STEP_WIDTH-1:0] step;
      step = '0;
      for (int j = VICTIMS - 1; j >= 0; j--) begin
        if (victims_q[b][j]) begin
          step = (j % 2 == 0) ? -STEP_WIDTH'(slot_dist(j)) : STEP_WIDTH'(slot_dist(j));
        end
      end
      first_row[b] = aggressor_q[b] + {{(ROW_WIDTH - STEP_WIDTH) {step[STEP_WIDTH-1]}}, step};
    end
  end

  // ---------------------------------------------------------------------------
  // Bank choice
  // ---------------------------------------------------------------------------
  // Held banks go first. Within a group banks rotate from the one after the
  // bank of the last issued VRR. The bank of this cycle's issued VRR waits a
  // cycle, so a candidate never repeats an issued victim.
  // The pick is one-hot, the first pool bank from rotate_q up, else the
  // first one from bank 0, so the row mux behind it is a flat AND-OR.
  logic [     BANKS-1:0] eligible;
  logic [     BANKS-1:0] held_eligible;
  logic [     BANKS-1:0] pool;
  logic [     BANKS-1:0] pool_upper;
  logic [     BANKS-1:0] first_upper;
  logic [     BANKS-1:0] first_any;
  logic [     BANKS-1:0] pick_onehot;
  logic [BANK_WIDTH-1:0] pick_bank;
  logic [ ROW_WIDTH-1:0] pick_row;
  logic [BANK_WIDTH-1:0] rotate_q;

  // Lowest set bit, with a prefix OR of log depth
  function automatic logic [BANKS-1:0] lowest_one(input logic [BANKS-1:0] banks);
    logic [BANKS-1:0] below;
    below = banks << 1;
    for (int shift = 1; shift < BANKS; shift *= 2) begin
      below |= below << shift;
    end
    return banks & ~below;
  endfunction

  assign eligible      = busy & ~issued & vrr_ok;
  assign held_eligible = eligible & hold_q;
  assign pool          = (|held_eligible) ? held_eligible : eligible;
  assign pool_upper    = pool & ({BANKS{1'b1}} << rotate_q);
  assign first_upper   = lowest_one(pool_upper);
  assign first_any     = lowest_one(pool);
  assign pick_onehot   = (|pool_upper) ? first_upper
                       : (|pool) ? first_any : (BANK_ONE << rotate_q);

  always_comb begin
    pick_bank = '0;
    pick_row  = '0;
    for (int b = 0; b < BANKS; b++) begin
      pick_bank |= pick_onehot[b] ? BANK_WIDTH'(b) : '0;
      pick_row  |= (pick_onehot[b] && busy[b]) ? first_row[b] : '0;
    end
  end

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
