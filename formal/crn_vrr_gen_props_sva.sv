// =============================================================================
// crn_vrr_gen_props_sva.sv : proven victim generator properties as SVA
// =============================================================================

module crn_vrr_gen_props_sva
  import crn_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    trk_en,
    input logic [RADIUS_WIDTH-1:0] blast_radius,
    input logic [   ROW_WIDTH-1:0] row_max,
    input logic                    vrr_valid,
    input logic [  BANK_WIDTH-1:0] vrr_bank,
    input logic                    mit_valid,
    input logic [  BANK_WIDTH-1:0] mit_bank,
    input logic [   ROW_WIDTH-1:0] mit_row,
    input logic [       BANKS-1:0] pending,
    input logic                    cand_valid,
    input logic [       BANKS-1:0] cand_banks,
    input logic [   ROW_WIDTH-1:0] cand_row
);

  localparam int VICTIMS = 2 * RADIUS_MAX;

  typedef logic [VICTIMS-1:0] victims_t;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Position 2k is row x - (k + 1) and position 2k + 1 is row x + (k + 1)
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

  function automatic logic [ROW_WIDTH-1:0] victim_row(input logic [ROW_WIDTH-1:0] row,
                                                      input int position);
    int distance;
    distance = position / 2 + 1;
    return (position % 2 == 0) ? row - ROW_WIDTH'(distance) : row + ROW_WIDTH'(distance);
  endfunction

  // Tracking restarts whenever TRK_EN is low
  logic trk_en_q;

  always_ff @(posedge clk) begin
    trk_en_q <= rst_n && trk_en;
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    victims_t                 left_q;
    victims_t                 left_taken;
    logic     [ROW_WIDTH-1:0] aggressor_q;
    logic                     issue_mine;
    logic                     mit_mine;
    logic                     tracking;

    assign issue_mine = vrr_valid && (vrr_bank == BANK_WIDTH'(b));
    assign mit_mine   = mit_valid && (mit_bank == BANK_WIDTH'(b));
    assign tracking   = trk_en && trk_en_q;

    always_comb begin
      left_taken = left_q;
      if (issue_mine && (left_q != '0)) begin
        left_taken[first_position(left_q)] = 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !trk_en) begin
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

    // Pending until the last victim is taken
    p_pending_exact :
    assert property (tracking |-> pending[b] == (left_taken != '0));

    // A VRR of the bank takes a victim that is left, and the candidate is
    // the first victim left
    p_issue_victim :
    assert property (tracking && issue_mine |-> left_q != '0);

    p_cand_first :
    assert property (tracking && cand_valid && cand_banks[b] |->
        (left_q != '0) && (cand_row == victim_row(
        aggressor_q, first_position(left_q)
    )));
  end

endmodule

bind crn_vrr_gen crn_vrr_gen_props_sva u_crn_vrr_gen_props_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .trk_en      (trk_en),
    .blast_radius(blast_radius),
    .row_max     (row_max),
    .vrr_valid   (vrr_valid),
    .vrr_bank    (vrr_bank),
    .mit_valid   (mit_valid),
    .mit_bank    (mit_bank),
    .mit_row     (mit_row),
    .pending     (pending),
    .cand_valid  (cand_valid),
    .cand_banks  (cand_banks),
    .cand_row    (cand_row)
);
