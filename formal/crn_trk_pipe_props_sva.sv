// =============================================================================
// crn_trk_pipe_props_sva.sv : proven VRR queue properties as concurrent SVA
// =============================================================================

module crn_trk_pipe_props_sva
  import crn_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  trk_en,
    input logic                  vrr_valid,
    input logic [BANK_WIDTH-1:0] vrr_bank,
    input logic [ ROW_WIDTH-1:0] vrr_row,
    input logic                  write_en,
    input logic                  write_vrr,
    input logic [BANK_WIDTH-1:0] write_bank,
    input logic [ ROW_WIDTH-1:0] stage3_row
);

  localparam int DEPTH = 4;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !trk_en);

  // Queue model: VRRs join in order and leave when their update is written
  logic [BANK_WIDTH-1:0] bank_q    [$];
  logic [ ROW_WIDTH-1:0] row_q     [$];
  logic                  commit;
  int                    count;
  logic [BANK_WIDTH-1:0] head_bank;
  logic [ ROW_WIDTH-1:0] head_row;

  assign commit = write_en && write_vrr;

  always_comb begin
    count     = bank_q.size();
    head_bank = (count != 0) ? bank_q[0] : '0;
    head_row  = (count != 0) ? row_q[0] : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !trk_en) begin
      bank_q.delete();
      row_q.delete();
    end else begin
      if (commit && (count != 0)) begin
        void'(bank_q.pop_front());
        void'(row_q.pop_front());
      end
      if (vrr_valid && (count < DEPTH)) begin
        bank_q.push_back(vrr_bank);
        row_q.push_back(vrr_row);
      end
    end
  end

  // A VRR never arrives at a full queue
  p_no_overflow :
  assert property (vrr_valid |-> count < DEPTH);

  // Every VRR update written is the oldest queued VRR, with its bank and row
  p_commit_head :
  assert property (commit |-> (count != 0) && (write_bank == head_bank) && ($past(
      stage3_row
  ) == head_row));

endmodule

bind crn_trk_pipe crn_trk_pipe_props_sva u_crn_trk_pipe_props_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .trk_en    (trk_en),
    .vrr_valid (vrr_valid),
    .vrr_bank  (vrr_bank),
    .vrr_row   (vrr_row),
    .write_en  (write_en),
    .write_vrr (p4_vrr_q),
    .write_bank(p4_bank_q),
    .stage3_row(p3_row_q)
);
