// =============================================================================
// crn_vrr_gen_cover.sv : victim generator cover points
// =============================================================================

module crn_vrr_gen_cover
  import crn_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    trk_en,
    input logic                    active,
    input logic [RADIUS_WIDTH-1:0] blast_radius,
    input logic [   ROW_WIDTH-1:0] row_max,
    input logic                    mit_valid,
    input logic [   ROW_WIDTH-1:0] mit_row,
    input logic [       BANKS-1:0] busy,
    input logic [       BANKS-1:0] vrr_ok
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Victim rows left out below row 0 and above ROW_MAX
  c_victim_clip_row0 :
  cover property (trk_en && mit_valid && (mit_row < ROW_WIDTH'(blast_radius)));

  c_victim_clip_row_max :
  cover property (trk_en && mit_valid
                  && ({1'b0, mit_row} + (ROW_WIDTH + 1)'(blast_radius) > {1'b0, row_max}));

  // A pending mitigation waits for its bank to leave the ceiling
  c_dr1_vrr_withheld :
  cover property (trk_en && active && (|(busy & ~vrr_ok)));

endmodule

bind crn_vrr_gen crn_vrr_gen_cover u_crn_vrr_gen_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .trk_en      (trk_en),
    .active      (active),
    .blast_radius(blast_radius),
    .row_max     (row_max),
    .mit_valid   (mit_valid),
    .mit_row     (mit_row),
    .busy        (busy),
    .vrr_ok      (vrr_ok)
);
