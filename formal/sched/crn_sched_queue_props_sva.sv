// =============================================================================
// crn_sched_queue_props_sva.sv : proven queue properties as concurrent SVA
// =============================================================================

module crn_sched_queue_props_sva
  import crn_sched_pkg::*;
#(
    parameter int DEPTH = RQ_DEPTH
) (
    input logic                                            clk,
    input logic                                            rst_n,

    // Requests
    input logic                                            rd_hs,
    input req_t                                            rd_req,
    input logic                                            wr_hs,
    input req_t                                            wr_req,
    input logic       [           NUM_RANKS-1:0]           rank_en,

    // Column slot
    input logic                                            col_valid,
    input logic                                            col_write,
    input logic       [      RQ_INDEX_WIDTH-1:0]           col_index,
    input logic       [          RANK_WIDTH-1:0]           col_rank,
    input logic       [         GROUP_WIDTH-1:0]           col_group,
    input logic       [     BANK_ADDR_WIDTH-1:0]           col_bank,
    input logic       [           COL_WIDTH-1:0]           col_col,
    input logic       [           TAG_WIDTH-1:0]           col_tag,

    // Bank readiness
    input logic       [         TOTAL_BANKS-1:0]           act_ready,
    input logic       [         TOTAL_BANKS-1:0]           pre_ready,
    input logic       [1:0][    TOTAL_BANKS-1:0]           col_ready,
    input logic       [1:0][    TOTAL_BANKS-1:0]           col_no_switch,

    // Queues, [0] read, [1] write
    input logic       [1:0][           DEPTH-1:0]           valid,
    input logic       [1:0][           DEPTH-1:0][DEPTH-1:0] elder,
    input req_t       [1:0][           DEPTH-1:0]           entry,
    input row_state_e [1:0][           DEPTH-1:0]           state,
    input logic       [1:0][           DEPTH-1:0][RQ_DEPTH-1:0] dep_rd,
    input logic       [1:0][           DEPTH-1:0][WQ_DEPTH-1:0] dep_wr,
    input logic       [1:0][           DEPTH-1:0]           col_select,
    input logic       [1:0][           DEPTH-1:0]           row_select,
    input logic       [1:0][   $clog2(DEPTH)-1:0]           free_index,
    input logic       [1:0][ $clog2(DEPTH+1)-1:0]           count,

    // Candidates and pick masks
    input logic       [1:0]                                 cand_col_valid,
    input logic       [1:0][   $clog2(DEPTH)-1:0]           cand_col_index,
    input logic       [1:0][          RANK_WIDTH-1:0]       cand_col_rank,
    input logic       [1:0][         GROUP_WIDTH-1:0]       cand_col_group,
    input logic       [1:0][     BANK_ADDR_WIDTH-1:0]       cand_col_bank,
    input logic       [1:0][           COL_WIDTH-1:0]       cand_col_col,
    input logic       [1:0][           TAG_WIDTH-1:0]       cand_col_tag,
    input logic       [1:0]                                 cand_row_valid,
    input logic       [1:0]                                 cand_row_act,
    input logic       [1:0][   $clog2(DEPTH)-1:0]           cand_row_index,
    input logic       [1:0][         TOTAL_BANKS-1:0]       inelig_banks,
    input logic       [1:0][         TOTAL_BANKS-1:0]       cap_banks,
    input logic       [1:0][         TOTAL_BANKS-1:0]       pre_hold_banks,
    input logic       [1:0][         TOTAL_BANKS-1:0]       block_col_banks,
    input logic       [1:0][         TOTAL_BANKS-1:0]       block_row_banks,
    input logic       [1:0][         TOTAL_BANKS-1:0]       block_act_banks,
    input logic       [1:0][           DEPTH-1:0]           block_entries
);

  localparam int INDEX_WIDTH = $clog2(DEPTH);
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int ADDRESS_WIDTH = $bits(req_t) - TAG_WIDTH;

  typedef logic [DEPTH-1:0] entries_t;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic logic [ADDRESS_WIDTH-1:0] address(input req_t req);
    return req[$bits(req_t)-1:TAG_WIDTH];
  endfunction

  function automatic logic [FLAT_BANK_WIDTH-1:0] flat_of(input req_t req);
    return {req.rank, req.group, req.bank};
  endfunction

  // ---------------------------------------------------------------------------
  // Acceptance model
  // ---------------------------------------------------------------------------
  logic     [1:0]                  alloc;
  req_t     [1:0]                  new_req;
  entries_t [1:0]                  leave;
  entries_t [1:0]                  model_valid;
  req_t     [1:0][DEPTH-1:0]       model_req;
  entries_t [1:0][DEPTH-1:0]       model_older;
  entries_t [DEPTH-1:0]            model_write_first;

  assign alloc[0]   = rd_hs && rank_en[rd_req.rank];
  assign alloc[1]   = wr_hs && rank_en[wr_req.rank];
  assign new_req[0] = rd_req;
  assign new_req[1] = wr_req;

  for (genvar i = 0; i < DEPTH; i++) begin : g_leave
    assign leave[0][i] = col_valid && !col_write && (col_index == RQ_INDEX_WIDTH'(i));
    assign leave[1][i] = col_valid && col_write && (col_index == RQ_INDEX_WIDTH'(i));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_valid <= '0;
    end else begin
      for (int q = 0; q < 2; q++) begin
        for (int i = 0; i < DEPTH; i++) begin
          if (alloc[q] && (free_index[q] == INDEX_WIDTH'(i))) begin
            model_valid[q][i] <= 1'b1;
            model_req[q][i]   <= new_req[q];
            for (int j = 0; j < DEPTH; j++) begin
              model_older[q][i][j] <= (j != i);
              model_older[q][j][i] <= 1'b0;
            end
          end else if (leave[q][i]) begin
            model_valid[q][i] <= 1'b0;
          end
        end
      end
      for (int r = 0; r < DEPTH; r++) begin
        for (int w = 0; w < DEPTH; w++) begin
          if (alloc[0] && (free_index[0] == INDEX_WIDTH'(r))) begin
            model_write_first[r][w] <= 1'b1;
          end else if (alloc[1] && (free_index[1] == INDEX_WIDTH'(w))) begin
            model_write_first[r][w] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Expected state from the model
  // ---------------------------------------------------------------------------
  entries_t [1:0][DEPTH-1:0] want_rd;
  entries_t [1:0][DEPTH-1:0] want_wr;
  logic     [1:0][DEPTH-1:0] no_older;
  logic     [1:0]            age_mismatch;
  logic     [1:0]            age_asymmetric;
  logic     [1:0]            age_cycle;

  always_comb begin
    for (int q = 0; q < 2; q++) begin
      automatic logic [DEPTH-1:0] rank_seen = '0;
      age_mismatch[q]   = 1'b0;
      age_asymmetric[q] = 1'b0;
      age_cycle[q]      = 1'b0;
      for (int i = 0; i < DEPTH; i++) begin
        automatic int score = 0;
        for (int j = 0; j < DEPTH; j++) begin
          automatic logic same_rd = address(model_req[0][j]) == address(model_req[q][i]);
          automatic logic same_wr = address(model_req[1][j]) == address(model_req[q][i]);
          automatic logic read_first = q ? !model_write_first[j][i] : model_older[0][i][j];
          automatic logic write_first = q ? model_older[1][i][j] : model_write_first[i][j];
          want_rd[q][i][j] = (q == 1) && model_valid[0][j] && read_first && same_rd;
          want_wr[q][i][j] = model_valid[1][j] && write_first && same_wr;
          if (model_valid[q][i] && model_valid[q][j] && (i != j)) begin
            if (elder[q][i][j] != model_older[q][i][j]) age_mismatch[q] = 1'b1;
            if (elder[q][i][j] == elder[q][j][i]) age_asymmetric[q] = 1'b1;
            if (elder[q][i][j]) score++;
          end
        end
        no_older[q][i] = !(|(model_valid[0] & (q ? ~model_write_first_col(i) : model_older[0][i])))
            && !(|(model_valid[1] & (q ? model_older[1][i] : model_write_first[i])));
        // A strict total order ranks n entries 0 to n - 1, each rank once
        if (model_valid[q][i]) begin
          if (rank_seen[score]) age_cycle[q] = 1'b1;
          rank_seen[score] = 1'b1;
        end
      end
    end
  end

  // Reads accepted after write w
  function automatic entries_t model_write_first_col(input int w);
    entries_t column;
    for (int r = 0; r < DEPTH; r++) column[r] = model_write_first[r][w];
    return column;
  endfunction

  // Readiness restated from sections 6.1 to 6.4
  entries_t [1:0] eligible;
  entries_t [1:0] hit;
  entries_t [1:0] col_ok;
  entries_t [1:0] row_ok;
  entries_t [1:0] col_first;
  entries_t [1:0] row_first;
  logic     [1:0] hold;
  logic     [1:0][RANK_WIDTH-1:0] hold_rank;
  logic     [1:0][RANK_WIDTH-1:0] first_rank;

  always_comb begin
    for (int q = 0; q < 2; q++) begin
      for (int i = 0; i < DEPTH; i++) begin
        automatic logic [FLAT_BANK_WIDTH-1:0] flat = flat_of(entry[q][i]);
        hit[q][i] = model_valid[q][i] && (state[q][i] == ROW_STATE_HIT);
        eligible[q][i] = model_valid[q][i] && (dep_rd[q][i] == '0) && (dep_wr[q][i] == '0)
            && !inelig_banks[q][flat] && !(hit[q][i] && cap_banks[q][flat]);
        col_ok[q][i] = eligible[q][i] && hit[q][i] && col_ready[q][flat]
            && !block_col_banks[q][flat] && !block_entries[q][i];
        row_ok[q][i] = eligible[q][i] && !block_entries[q][i]
            && (((state[q][i] == ROW_STATE_MISS) && pre_ready[flat] && !pre_hold_banks[q][flat]
                 && !block_row_banks[q][flat])
                || ((state[q][i] == ROW_STATE_CLOSED) && act_ready[flat]
                    && !block_act_banks[q][flat]));
      end
      hold[q]       = 1'b0;
      hold_rank[q]  = '0;
      first_rank[q] = '0;
      for (int i = 0; i < DEPTH; i++) begin
        automatic logic [FLAT_BANK_WIDTH-1:0] flat = flat_of(entry[q][i]);
        col_first[q][i] = col_ok[q][i] && ((col_ok[q] & model_older[q][i]) == '0);
        row_first[q][i] = row_ok[q][i] && ((row_ok[q] & model_older[q][i]) == '0);
        if (eligible[q][i] && hit[q][i] && ((eligible[q] & hit[q] & model_older[q][i]) == '0)) begin
          hold[q]      = col_no_switch[q][flat] && !col_ready[q][flat];
          hold_rank[q] = entry[q][i].rank;
        end
        if (col_first[q][i]) first_rank[q] = entry[q][i].rank;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  for (genvar q = 0; q < 2; q++) begin : g_queue
    // An entry is allocated only into a free place
    p_alloc_free : assert property (alloc[q] |-> !valid[q][free_index[q]]);

    // Valid entries are exactly the accepted and not yet issued requests
    p_valid_exact : assert property (valid[q] == model_valid[q]);
    p_count_exact : assert property (count[q] == COUNT_WIDTH'($countones(valid[q])));

    // Age is the order of acceptance, a strict total order
    p_age_exact : assert property (!age_mismatch[q]);
    p_age_antisymmetric : assert property (!age_asymmetric[q]);
    p_age_transitive : assert property (!age_cycle[q]);

    // The choices are one-hot
    p_col_onehot : assert property ($onehot0(col_select[q]));
    p_row_onehot : assert property ($onehot0(row_select[q]));

    // The column candidate is the oldest ready eligible hit, held back only
    // for the rank switch of the oldest eligible hit (section 6.4)
    p_col_oldest : assert property (cand_col_valid[q] |-> col_first[q][cand_col_index[q]]);
    p_col_offered :
    assert property (cand_col_valid[q] == ((col_ok[q] != '0)
                                           && !(hold[q] && (first_rank[q] != hold_rank[q]))));
    p_col_fields :
    assert property (cand_col_valid[q] |-> (cand_col_rank[q] == model_req[q][cand_col_index[q]].rank)
                                           && (cand_col_group[q] == model_req[q][cand_col_index[q]].group)
                                           && (cand_col_bank[q] == model_req[q][cand_col_index[q]].bank)
                                           && (cand_col_col[q] == model_req[q][cand_col_index[q]].col)
                                           && (cand_col_tag[q] == model_req[q][cand_col_index[q]].tag));

    // The row candidate is the oldest entry whose ACT or PRE is ready
    p_row_oldest : assert property (cand_row_valid[q] |-> row_first[q][cand_row_index[q]]);
    p_row_offered : assert property (cand_row_valid[q] == (row_ok[q] != '0));
    p_row_act :
    assert property (cand_row_valid[q] |-> cand_row_act[q]
                                           == (state[q][cand_row_index[q]] == ROW_STATE_CLOSED));

    for (genvar i = 0; i < DEPTH; i++) begin : g_entry
      // A request enters the place offered and stays, unchanged, until its
      // column command, after which the place is free
      p_enter :
      assert property (alloc[q] && (free_index[q] == INDEX_WIDTH'(i))
                       |=> valid[q][i] && (entry[q][i] == $past(new_req[q])));
      p_stay : assert property (valid[q][i] && !leave[q][i] |=> valid[q][i] && $stable(entry[q][i]));
      p_leave : assert property (leave[q][i] |-> valid[q][i] ##1 !valid[q][i]);

      // The column command carries the request accepted into that place and
      // waits on nothing
      p_issue_request :
      assert property (leave[q][i] |-> (col_rank == model_req[q][i].rank)
                                       && (col_group == model_req[q][i].group)
                                       && (col_bank == model_req[q][i].bank)
                                       && (col_col == model_req[q][i].col)
                                       && (col_tag == model_req[q][i].tag));
      p_issue_free : assert property (leave[q][i] |-> (dep_rd[q][i] == '0) && (dep_wr[q][i] == '0));

      // A new entry is younger than every other valid entry
      p_new_youngest :
      assert property (alloc[q] && (free_index[q] == INDEX_WIDTH'(i))
                       |=> (elder[q][i] & valid[q] & ~entries_t'(1 << i))
                           == (valid[q] & ~entries_t'(1 << i)));

      // Dependencies name exactly the older valid entries to the same address
      // of the kinds of section 3.3
      p_dep_exact :
      assert property (valid[q][i] |-> (dep_rd[q][i] == RQ_DEPTH'(want_rd[q][i]))
                                       && (dep_wr[q][i] == WQ_DEPTH'(want_wr[q][i])));

      // The oldest valid entry of the block waits on nothing
      p_oldest_free :
      assert property (valid[q][i] && no_older[q][i] |-> (dep_rd[q][i] == '0) && (dep_wr[q][i] == '0));
    end
  end

endmodule

bind crn_sched_pick_tb crn_sched_queue_props_sva #(
    .DEPTH(RQ_DEPTH)
) u_crn_sched_queue_props_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .rd_hs          (rd_hs),
    .rd_req         (rd_req),
    .wr_hs          (wr_hs),
    .wr_req         (wr_req),
    .rank_en        (cfg_bus.rank_en),
    .col_valid      (issue_bus.col_valid),
    .col_write      (issue_bus.col_write),
    .col_index      (issue_bus.col_index),
    .col_rank       (issue_bus.col_rank),
    .col_group      (issue_bus.col_group),
    .col_bank       (issue_bus.col_bank),
    .col_col        (issue_bus.col_col),
    .col_tag        (issue_bus.col_tag),
    .act_ready      (bank_bus.act_ready),
    .pre_ready      (bank_bus.pre_ready),
    .col_ready      ({bank_bus.wr_ready, bank_bus.rd_ready}),
    .col_no_switch  ({bank_bus.wr_ready_no_switch, bank_bus.rd_ready_no_switch}),
    .valid          ({u_write_queue.valid_q, u_read_queue.valid_q}),
    .elder          ({u_write_queue.elder, u_read_queue.elder}),
    .entry          ({u_write_queue.entry_q, u_read_queue.entry_q}),
    .state          ({u_write_queue.state_q, u_read_queue.state_q}),
    .dep_rd         ({u_write_queue.dep_read_q, u_read_queue.dep_read_q}),
    .dep_wr         ({u_write_queue.dep_write_q, u_read_queue.dep_write_q}),
    .col_select     ({u_write_queue.col_select, u_read_queue.col_select}),
    .row_select     ({u_write_queue.row_select, u_read_queue.row_select}),
    .free_index     ({wq_alloc.free_index, rq_alloc.free_index}),
    .count          ({wq_cand.count, rq_cand.count}),
    .cand_col_valid ({wq_cand.col_valid, rq_cand.col_valid}),
    .cand_col_index ({wq_cand.col_index, rq_cand.col_index}),
    .cand_col_rank  ({wq_cand.col_rank, rq_cand.col_rank}),
    .cand_col_group ({wq_cand.col_group, rq_cand.col_group}),
    .cand_col_bank  ({wq_cand.col_bank, rq_cand.col_bank}),
    .cand_col_col   ({wq_cand.col_col, rq_cand.col_col}),
    .cand_col_tag   ({wq_cand.col_tag, rq_cand.col_tag}),
    .cand_row_valid ({wq_cand.row_valid, rq_cand.row_valid}),
    .cand_row_act   ({wq_cand.row_act, rq_cand.row_act}),
    .cand_row_index ({wq_cand.row_index, rq_cand.row_index}),
    .inelig_banks   ({wq_cand.inelig_banks, rq_cand.inelig_banks}),
    .cap_banks      ({wq_cand.cap_banks, rq_cand.cap_banks}),
    .pre_hold_banks ({wq_cand.pre_hold_banks, rq_cand.pre_hold_banks}),
    .block_col_banks({wq_cand.block_col_banks, rq_cand.block_col_banks}),
    .block_row_banks({wq_cand.block_row_banks, rq_cand.block_row_banks}),
    .block_act_banks({wq_cand.block_act_banks, rq_cand.block_act_banks}),
    .block_entries  ({wq_cand.block_entries, rq_cand.block_entries})
);
