// =============================================================================
// crn_trk_pipe_props_sva.sv : proven table pipeline properties as concurrent SVA
// =============================================================================

module crn_trk_pipe_props_sva
  import crn_pkg::*;
#(
    parameter int WORD_WIDTH = 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        trk_en,
    input logic [TRK_PERIOD_WIDTH-1:0] trk_period,
    input logic [   TRK_GAP_WIDTH-1:0] trk_gap,
    input logic                        vrr_valid,
    input logic [      BANK_WIDTH-1:0] vrr_bank,
    input logic [       ROW_WIDTH-1:0] vrr_row,
    input logic                        write_en,
    input logic                        write_vrr,
    input logic [      BANK_WIDTH-1:0] write_bank,
    input logic [       ROW_WIDTH-1:0] stage3_row,
    input logic [      WORD_WIDTH-1:0] read_word,
    input logic [       ROW_WIDTH-1:0] read_row,
    input logic [      BANK_WIDTH-1:0] read_bank,
    input logic [           BANKS-1:0] pending,
    input logic                        mit_valid,
    input logic                        hold_set,
    input logic [TRK_PERIOD_WIDTH-1:0] written_period,
    input logic [                 3:0] written_tie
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

  // ---------------------------------------------------------------------------
  // Period end
  // ---------------------------------------------------------------------------
  // Model of section 11.2 on the word read: counts after step 1, the lowest
  // count m before it, the period end with T of the cycle after the read.
  // TRK_GAP is taken one cycle later, the pending bit one cycle after that.
  localparam int ENTRIES = TRACKER_ENTRIES;
  localparam int ENTRY_WIDTH = ROW_WIDTH + TRK_COUNT_WIDTH;
  localparam int PERIOD_LSB = ENTRIES * ENTRY_WIDTH;
  localparam int TIE_LSB = PERIOD_LSB + TRK_PERIOD_WIDTH;

  typedef logic [TRK_COUNT_WIDTH-1:0] count_t;

  count_t                        counts   [ENTRIES];
  count_t                        read_min;
  count_t                        step1_top;
  logic                          read_end;
  int                            miss_idx;
  int                            hit_idx;

  always_comb begin
    read_min = read_word[0+:TRK_COUNT_WIDTH];
    miss_idx = 0;
    hit_idx  = -1;
    for (int i = 0; i < ENTRIES; i++) begin
      counts[i] = read_word[i*ENTRY_WIDTH+:TRK_COUNT_WIDTH];
      if (counts[i] < read_min) begin
        read_min = counts[i];
        miss_idx = i;
      end
      if ((counts[i] != '0)
          && (read_word[i*ENTRY_WIDTH+TRK_COUNT_WIDTH+:ROW_WIDTH] == read_row)) begin
        hit_idx = i;
      end
    end
    if (hit_idx >= 0) counts[hit_idx] = counts[hit_idx] + 1'b1;
    else counts[miss_idx] = read_min + 1'b1;
    step1_top = '0;
    for (int i = 0; i < ENTRIES; i++) step1_top = (counts[i] > step1_top) ? counts[i] : step1_top;
    read_end = ({1'b0, read_word[PERIOD_LSB+:TRK_PERIOD_WIDTH]} + 1'b1) >= {1'b0, trk_period};
  end

  logic                  s2_end;
  count_t                s2_top;
  count_t                s2_min;
  logic [           3:0] s2_tie;
  logic [BANK_WIDTH-1:0] s2_bank;
  logic                  s3_gap_met;
  logic [           3:0] s3_tie;
  logic [BANK_WIDTH-1:0] s3_bank;
  logic                  s4_gap_met;
  logic [           3:0] s4_tie;

  always_ff @(posedge clk) begin
    s2_end     <= read_end;
    s2_top     <= step1_top;
    s2_min     <= read_min;
    s2_tie     <= read_word[TIE_LSB+:4];
    s2_bank    <= read_bank;
    s3_gap_met <= {1'b0, s2_top} >= ({1'b0, s2_min} + (TRK_COUNT_WIDTH + 1)'(trk_gap));
    s3_tie     <= s2_tie;
    s3_bank    <= s2_bank;
    s4_gap_met <= s3_gap_met;
    s4_tie     <= s3_tie;
  end

  // A period end with no pending mitigation mitigates exactly when the top
  // count after step 1 is m + TRK_GAP or more
  p_gap_mitigate :
  assert property (read_end ##2 !pending[s3_bank] ##1 write_en |-> (mit_valid == s4_gap_met));

  // A skipped period end restarts the period and keeps the tie pointer
  p_gap_skip :
  assert property (read_end ##2 !pending[s3_bank] ##1 (write_en && !s4_gap_met)
                   |-> !hold_set && (written_period == '0) && (written_tie == s4_tie));

  // A period end with a pending mitigation holds the bank, whatever the gap
  p_gap_hold :
  assert property (read_end ##2 pending[s3_bank] ##1 write_en |-> hold_set && !mit_valid);

  // No mitigation and no hold without a period end
  p_gap_no_end :
  assert property (!read_end ##3 write_en |-> !mit_valid && !hold_set);

  // ---------------------------------------------------------------------------
  // VRR queue
  // ---------------------------------------------------------------------------
  // A VRR never arrives at a full queue
  p_no_overflow :
  assert property (vrr_valid |-> count < DEPTH);

  // Every VRR update written is the oldest queued VRR, with its bank and row
  p_commit_head :
  assert property (commit |-> (count != 0) && (write_bank == head_bank) && ($past(
      stage3_row
  ) == head_row));

endmodule

bind crn_trk_pipe crn_trk_pipe_props_sva #(
    .WORD_WIDTH(WORD_WIDTH)
) u_crn_trk_pipe_props_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .trk_en        (trk_en),
    .trk_period    (trk_period),
    .trk_gap       (trk_gap),
    .vrr_valid     (vrr_valid),
    .vrr_bank      (vrr_bank),
    .vrr_row       (vrr_row),
    .write_en      (write_en),
    .write_vrr     (p4_vrr_q),
    .write_bank    (p4_bank_q),
    .stage3_row    (p3_row_q),
    .read_word     (rd_word),
    .read_row      (p1_row_q),
    .read_bank     (p1_bank_q),
    .pending       (pending),
    .mit_valid     (mit_valid),
    .hold_set      (hold_set),
    .written_period(p4_word_q.period),
    .written_tie   (p4_word_q.tie)
);
