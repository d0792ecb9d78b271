// =============================================================================
// crn_vrr_gen_formal.sv : proof harness of the victim generator
// =============================================================================

module crn_vrr_gen_formal
  import crn_pkg::*;
#(
    parameter int TRACKED = 0
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    active,
    input logic [RADIUS_WIDTH-1:0] blast_radius,
    input logic [   ROW_WIDTH-1:0] row_max,
    input logic                    mit_valid,
    input logic [  BANK_WIDTH-1:0] mit_bank,
    input logic [   ROW_WIDTH-1:0] mit_row,
    input logic                    hold_set,
    input logic [  BANK_WIDTH-1:0] hold_bank,
    input logic [       BANKS-1:0] vrr_ok,
    input logic                    vrr_room,
    input logic                    take,
    input logic                    req_ready
);

  localparam int VICTIMS = 2 * RADIUS_MAX;
  localparam logic [BANK_WIDTH-1:0] TRACK_BANK = BANK_WIDTH'(TRACKED);

  typedef logic [VICTIMS-1:0] victims_t;

  // ---------------------------------------------------------------------------
  // Victim list of the specification
  // ---------------------------------------------------------------------------
  // Position 2k is row x - (k + 1) and position 2k + 1 is row x + (k + 1),
  // each present if within the radius and inside 0 to ROW_MAX.
  function automatic victims_t victim_list(input logic [ROW_WIDTH-1:0] row,
                                           input logic [RADIUS_WIDTH-1:0] radius,
                                           input logic [ROW_WIDTH-1:0] max_row);
    victims_t list;
    for (int k = 0; k < RADIUS_MAX; k++) begin
      list[2*k]   = (k < int'(radius)) && (int'(row) >= k + 1);
      list[2*k+1] = (k < int'(radius)) && (int'(row) + k + 1 <= int'(max_row));
    end
    return list;
  endfunction

  function automatic logic [ROW_WIDTH-1:0] victim_row(input logic [ROW_WIDTH-1:0] row,
                                                      input int position);
    int distance;
    distance = position / 2 + 1;
    return (position % 2 == 0) ? row - ROW_WIDTH'(distance) : row + ROW_WIDTH'(distance);
  endfunction

  function automatic int first_position(input victims_t list);
    int position;
    position = 0;
    for (int j = VICTIMS - 1; j >= 0; j--) begin
      if (list[j]) begin
        position = j;
      end
    end
    return position;
  endfunction

  // ---------------------------------------------------------------------------
  // Unit under proof, TRK_EN set
  // ---------------------------------------------------------------------------
  logic                    vrr_valid;
  logic   [BANK_WIDTH-1:0] vrr_bank;
  logic   [     BANKS-1:0] vrr_banks;
  logic                    cand_held;
  logic   [     BANKS-1:0] pending;
  logic                    cand_valid;
  class_e                  cand_klass;
  logic   [     BANKS-1:0] cand_banks;
  logic   [ ROW_WIDTH-1:0] cand_row;
  logic   [     BANKS-1:0] hold_next;

  crn_vrr_gen u_gen (
      .clk         (clk),
      .rst_n       (rst_n),
      .trk_en      (1'b1),
      .active      (active),
      .blast_radius(blast_radius),
      .row_max     (row_max),
      .vrr_valid   (vrr_valid),
      .vrr_bank    (vrr_bank),
      .vrr_banks   (vrr_banks),
      .vrr_room    (vrr_room),
      .mit_valid   (mit_valid),
      .mit_bank    (mit_bank),
      .mit_row     (mit_row),
      .hold_set    (hold_set),
      .hold_bank   (hold_bank),
      .pending     (pending),
      .vrr_ok      (vrr_ok),
      .cand_held   (cand_held),
      .cand_valid  (cand_valid),
      .cand_klass  (cand_klass),
      .cand_banks  (cand_banks),
      .cand_row    (cand_row),
      .hold_next   (hold_next)
  );

  // ---------------------------------------------------------------------------
  // Arbiter and scheduler model
  // ---------------------------------------------------------------------------
  // One VRR of the rank is between candidate and queue. A candidate is taken
  // when none is outstanding, or as a class-2 replacement of a waiting
  // class-1 request, never in the cycle of the rank's VRR event. The arbiter
  // holds the candidate while its request waits. A handshake is followed by
  // the issue event one cycle later.
  logic                  out_valid_q;
  logic                  out_high_q;
  logic [BANK_WIDTH-1:0] out_bank_q;
  logic [ ROW_WIDTH-1:0] out_row_q;
  logic                  handshake;
  logic                  taken;
  logic                  ev_valid_q;
  logic [BANK_WIDTH-1:0] ev_bank_q;
  logic [ ROW_WIDTH-1:0] ev_row_q;
  logic [BANK_WIDTH-1:0] cand_bank;
  logic                  init_q = 1'b1;

  always_comb begin
    cand_bank = '0;
    for (int b = 0; b < BANKS; b++) begin
      cand_bank |= cand_banks[b] ? BANK_WIDTH'(b) : '0;
    end
  end

  assign handshake = out_valid_q && req_ready;
  assign taken     = take && cand_valid && !vrr_valid && !handshake
                  && (!out_valid_q || ((cand_klass == CLASS_CEILING) && !out_high_q));
  assign cand_held = out_valid_q;
  assign vrr_valid = ev_valid_q;
  assign vrr_bank = ev_bank_q;
  assign vrr_banks = ev_valid_q ? (BANKS'(1) << ev_bank_q) : '0;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      ev_valid_q  <= 1'b0;
    end else begin
      if (taken) begin
        out_valid_q <= 1'b1;
      end else if (handshake) begin
        out_valid_q <= 1'b0;
      end
      ev_valid_q <= handshake;
    end
    if (taken) begin
      out_high_q <= cand_klass == CLASS_CEILING;
      out_bank_q <= cand_bank;
      out_row_q  <= cand_row;
    end
    ev_bank_q <= out_bank_q;
    ev_row_q  <= out_row_q;
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // A mitigation of a bank comes only when the bank had no pending
  // mitigation in the cycle before and none was written in that cycle, as
  // the table pipeline decides it one cycle ahead of its write. One update
  // makes a mitigation or a hold, never both.
  logic [     BANKS-1:0] pending_q;
  logic                  mit_q;
  logic [BANK_WIDTH-1:0] mit_bank_q;

  always_ff @(posedge clk) begin
    pending_q  <= pending;
    mit_q      <= rst_n && mit_valid;
    mit_bank_q <= mit_bank;
  end

  always_comb begin
    if (init_q) begin
      m_reset_first : assume (!rst_n);
    end
    m_radius_legal :
    assume ((blast_radius >= RADIUS_WIDTH'(RADIUS_MIN)) && (blast_radius <= RADIUS_WIDTH'(RADIUS_MAX)));
    m_row_max_legal : assume (row_max >= 1);
    m_row_legal : assume (mit_row <= row_max);
    if (mit_valid) begin
      m_mit_free : assume (!init_q && !pending_q[mit_bank] && !(mit_q && (mit_bank_q == mit_bank)));
    end
    m_mit_or_hold : assume (!(mit_valid && hold_set));
  end

  // ---------------------------------------------------------------------------
  // Model of the tracked bank
  // ---------------------------------------------------------------------------
  victims_t                 left_q;
  victims_t                 left_taken;
  logic     [ROW_WIDTH-1:0] aggressor_q;
  logic                     issue_mine;
  logic                     mit_mine;
  logic     [ROW_WIDTH-1:0] first_row;

  assign issue_mine = vrr_valid && (vrr_bank == TRACK_BANK);
  assign mit_mine   = mit_valid && (mit_bank == TRACK_BANK);
  assign first_row  = victim_row(aggressor_q, first_position(left_q));

  always_comb begin
    left_taken = left_q;
    if (issue_mine && (left_q != '0)) begin
      left_taken[first_position(left_q)] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_q <= '0;
    end else if (mit_mine) begin
      left_q <= victim_list(mit_row, blast_radius, row_max);
    end else begin
      left_q <= left_taken;
    end
    if (mit_mine) begin
      aggressor_q <= mit_row;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic check;

  assign check = !init_q && rst_n;

  always_comb begin
    if (check) begin
      // Pending until the last victim is taken
      a_pending_exact : assert (pending[TRACK_BANK] == (left_taken != '0));

      // Every VRR of the bank takes its first victim left, so none is issued
      // twice and none is skipped
      a_issue_first : assert (!issue_mine || ((left_q != '0) && (ev_row_q == first_row)));

      // The candidate of the bank is its first victim left
      a_cand_first :
      assert (!cand_valid || (cand_bank != TRACK_BANK) || ((left_q != '0) && (cand_row == first_row)));

      // A candidate is one bank
      a_cand_one_hot :
      assert (!cand_valid || ((cand_banks != '0) && ((cand_banks & (cand_banks - 1'b1)) == '0)));

      // Induction helpers on the generator's own state
      l_victims : assert (u_gen.victims_q[TRACK_BANK] == left_q);
      l_aggressor : assert ((left_q == '0) || (u_gen.aggressor_q[TRACK_BANK] == aggressor_q));
      l_cand_register :
      assert (!u_gen.cand_valid_q || (u_gen.cand_bank_q != TRACK_BANK)
              || ((left_q != '0) && (u_gen.cand_row_q == first_row)));
      l_out_first :
      assert (!out_valid_q || (out_bank_q != TRACK_BANK) || ((left_q != '0) && (out_row_q == first_row)));
      l_event_first :
      assert (!ev_valid_q || (ev_bank_q != TRACK_BANK) || ((left_q != '0) && (ev_row_q == first_row)));
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (check) begin
      c_last_victim : cover (issue_mine && (left_taken == '0) && (aggressor_q != '0));
      c_replaced : cover (taken && out_valid_q && (cand_bank == TRACK_BANK));
      c_second_victim :
      cover (issue_mine && (left_q != victim_list(aggressor_q, blast_radius, row_max)));
    end
  end

endmodule
