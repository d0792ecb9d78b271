// =============================================================================
// crn_sched_tb_tests_bound.svh : wait bound, rank_closed and write-heavy tests
// =============================================================================

// -----------------------------------------------------------------------------
// Wait monitor
// -----------------------------------------------------------------------------
// Every request is followed on the ports from its handshake to its column
// command, and its wait is held to the bound of section 11 of the
// specification. The counts of that section (N, K, L, A_r, A_w) are taken
// from the ports. L is counted from above: once per opening of the request's
// row, during its wait, in which HIT_CAP column commands reached the bank,
// because the hit count only grows by column commands and every ACT clears
// it. The tests keep maintenance, blocked bits and rank stops off, so every
// cycle is free.
localparam int WAIT_TAGS = 1 << TAG_WIDTH;
localparam int WAIT_SETS = 3;

bit     wait_on;
bit     wait_fresh;
int     wait_base;
int     wait_period;
int     wait_set_index;

// Commands issued and requests accepted in the cycles before each cycle
int     wait_cum_rd_issue [$];
int     wait_cum_wr_issue [$];
int     wait_cum_rd_accept[$];
int     wait_cum_wr_accept[$];
int     wait_issued_total [2];
int     wait_accept_total [2];

// Requests
int     wait_req_port     [$];
int     wait_req_accept   [$];
int     wait_req_done     [$];
int     wait_req_flat     [$];
int     wait_req_row      [$];
addr_t  wait_req_addr     [$];
int     wait_req_lapses   [$];
bit     wait_req_capped   [$];
int     wait_req_dep_first[$];
int     wait_req_dep_count[$];
int     wait_dep_pool     [$];
int     wait_out          [2][WAIT_TAGS];
int     wait_out_count    [2];

// Bank state from the row and column slots
bit     wait_bank_open    [TOTAL_BANKS];
int     wait_bank_row     [TOTAL_BANKS];
int     wait_bank_cols    [TOTAL_BANKS];

// Figures of the current register set
int     wait_checked      [2];
int     wait_worst_wait   [2];
int     wait_worst_bound  [2];
real    wait_worst_ratio  [2];
int     wait_ratio_wait   [2];
int     wait_ratio_bound  [2];
int     wait_max_count    [2];
int     wait_max_lapses   [2];
int     wait_lapse_total;
int     wait_aged         [2];
int     wait_cycles;
int     wait_high_cycles;
int     wait_full_cycles;

initial begin
  wait_on    = 1'b0;
  wait_fresh = 1'b1;
  for (int p = 0; p < 2; p++) begin
    for (int t = 0; t < WAIT_TAGS; t++) wait_out[p][t] = -1;
    wait_out_count[p]    = 0;
    wait_issued_total[p] = 0;
    wait_accept_total[p] = 0;
  end
  for (int b = 0; b < TOTAL_BANKS; b++) begin
    wait_bank_open[b] = 1'b0;
    wait_bank_row[b]  = 0;
    wait_bank_cols[b] = 0;
  end
end

function automatic void wait_clear_figures();
  for (int p = 0; p < 2; p++) begin
    wait_checked[p]     = 0;
    wait_worst_wait[p]  = 0;
    wait_worst_bound[p] = 0;
    wait_worst_ratio[p] = 0.0;
    wait_ratio_wait[p]  = 0;
    wait_ratio_bound[p] = 0;
    wait_max_count[p]   = 0;
    wait_max_lapses[p]  = 0;
    wait_aged[p]        = 0;
  end
  wait_lapse_total = 0;
  wait_cycles      = 0;
  wait_high_cycles = 0;
  wait_full_cycles = 0;
endfunction

function automatic int wait_issued(input int port, input int at);
  return port == RD ? wait_cum_rd_issue[at-wait_base] : wait_cum_wr_issue[at-wait_base];
endfunction

function automatic int wait_accepted(input int port, input int at);
  return port == RD ? wait_cum_rd_accept[at-wait_base] : wait_cum_wr_accept[at-wait_base];
endfunction

function automatic int wait_flat_of(input int rank, input int group, input int bank);
  return rank * BANKS + group * BANKS_PER_GROUP + bank;
endfunction

// -----------------------------------------------------------------------------
// Bound of one request at its column command
// -----------------------------------------------------------------------------
function automatic void wait_complete(input int s, input int at);
  int  port;
  int  accept;
  int  waited;
  int  ready_at;
  int  start_at;
  int  count;
  int  arrivals;
  int  depth;
  int  lapses;
  int  bound;
  int  dep;
  int  round;
  real ratio;

  port        = wait_req_port[s];
  accept      = wait_req_accept[s];
  waited      = at - accept;
  wait_req_done[s] = at;

  // T_r or T_w: the age limit, or the wait for the older request to the
  // address, whichever ends later
  ready_at = accept + (port == RD ? int'(policy.rd_age_max) : int'(policy.wr_age_max));
  for (int k = 0; k < wait_req_dep_count[s]; k++) begin
    dep = wait_dep_pool[wait_req_dep_first[s]+k];
    if (wait_req_done[dep] < 0) begin
      crn_sched_tb.fail($sformatf("%s accepted in cycle %0d issued in cycle %0d before the older request to its address accepted in cycle %0d",
                                  port == RD ? "read" : "write", accept, at, wait_req_accept[dep]));
    end else if (wait_req_done[dep] + 1 > ready_at) ready_at = wait_req_done[dep] + 1;
  end
  start_at = ready_at < at ? ready_at : at;

  // N or K, and the arrivals that limit them
  count    = wait_issued(port, at) - wait_issued(port, start_at);
  arrivals = accept + 1 < at ? wait_accepted(port, at) - wait_accepted(port, accept + 1) : 0;
  depth    = port == RD ? RQ_DEPTH : WQ_DEPTH;
  if (count > depth - 1 + arrivals) begin
    crn_sched_tb.fail($sformatf("%s accepted in cycle %0d: %0d other %ss issued after it aged, more than %0d - 1 + %0d accepted during its wait",
                                port == RD ? "read" : "write", accept, count, port == RD ? "read" : "write",
                                depth, arrivals));
  end

  if (port == RD) begin
    lapses = wait_req_lapses[s] < count + 1 ? wait_req_lapses[s] : count + 1;
    round  = (int'(policy.wr_min) + 2) * wait_period + 2;
    bound  = (ready_at - accept) + (count + lapses + 1) * round;
  end else begin
    lapses = wait_req_lapses[s];
    round  = 2 * wait_period + 2;
    bound  = (ready_at - accept) + wait_period * (count + 1) + (count / int'(policy.wr_min) + lapses + 1) * round;
  end

  if (waited > bound) begin
    crn_sched_tb.fail($sformatf("%s to rank %0d group %0d bank %0d row %0d accepted in cycle %0d issued in cycle %0d: wait %0d cycles, bound %0d (T %0d, %s %0d, L %0d, P %0d, register set %0d)",
                                port == RD ? "read" : "write", wait_req_addr[s].rank, wait_req_addr[s].group,
                                wait_req_addr[s].bank, wait_req_addr[s].row, accept, at, waited, bound,
                                ready_at - accept, port == RD ? "N" : "K", count, lapses, wait_period,
                                wait_set_index));
  end

  // Figures
  wait_checked[port]++;
  if (waited >= (port == RD ? int'(policy.rd_age_max) : int'(policy.wr_age_max))) wait_aged[port]++;
  if (waited > wait_worst_wait[port]) begin
    wait_worst_wait[port]  = waited;
    wait_worst_bound[port] = bound;
  end
  ratio = real'(waited) / real'(bound);
  if (ratio > wait_worst_ratio[port]) begin
    wait_worst_ratio[port] = ratio;
    wait_ratio_wait[port]  = waited;
    wait_ratio_bound[port] = bound;
  end
  if (count > wait_max_count[port]) wait_max_count[port] = count;
  if (lapses > wait_max_lapses[port]) wait_max_lapses[port] = lapses;
endfunction

// -----------------------------------------------------------------------------
// Acceptance of one request
// -----------------------------------------------------------------------------
function automatic void wait_accept(input int port, input addr_t a, input logic [TAG_WIDTH-1:0] tag,
                                   input int at);
  int s;
  int other;
  int flat;
  s    = wait_req_port.size();
  flat = addr_flat(a);
  wait_req_port.push_back(port);
  wait_req_accept.push_back(at);
  wait_req_done.push_back(-1);
  wait_req_flat.push_back(flat);
  wait_req_row.push_back(int'(a.row));
  wait_req_addr.push_back(a);

  // Older requests that this one waits for (section 3.3): writes for a
  // read, reads and writes for a write
  wait_req_dep_first.push_back(wait_dep_pool.size());
  wait_req_dep_count.push_back(0);
  for (int p = 0; p < 2; p++) begin
    if (port == WR || p == WR) begin
      for (int t = 0; t < WAIT_TAGS; t++) begin
        other = wait_out[p][t];
        if (other >= 0 && wait_req_addr[other] == a) begin
          wait_dep_pool.push_back(other);
          wait_req_dep_count[s]++;
        end
      end
    end
  end

  // A hit on a bank whose count already reached HIT_CAP in this opening
  if (wait_bank_open[flat] && wait_bank_row[flat] == int'(a.row) && wait_bank_cols[flat] >= int'(policy.hit_cap)) begin
    wait_req_lapses.push_back(1);
    wait_req_capped.push_back(1'b1);
    wait_lapse_total++;
  end else begin
    wait_req_lapses.push_back(0);
    wait_req_capped.push_back(1'b0);
  end

  if (!crn_sched_tb.u_front.rank_en[a.rank]) return;
  if (wait_out[port][tag] >= 0) crn_sched_tb.fail($sformatf("wait monitor: port %0d tag %0d accepted twice", port, tag));
  wait_out[port][tag] = s;
  wait_out_count[port]++;
endfunction

// -----------------------------------------------------------------------------
// Per-cycle step
// -----------------------------------------------------------------------------
function automatic void wait_close(input int flat);
  wait_bank_open[flat] = 1'b0;
endfunction

function automatic void wait_step();
  int    at;
  int    rank;
  int    flat;
  int    port;
  int    s;
  addr_t a;

  at = crn_sched_tb.cycle;
  if (wait_fresh) begin
    wait_base  = at;
    wait_fresh = 1'b0;
  end
  wait_cum_rd_issue.push_back(wait_issued_total[RD]);
  wait_cum_wr_issue.push_back(wait_issued_total[WR]);
  wait_cum_rd_accept.push_back(wait_accept_total[RD]);
  wait_cum_wr_accept.push_back(wait_accept_total[WR]);

  if (!crn_sched_tb.rst_n) begin
    for (int p = 0; p < 2; p++) begin
      for (int t = 0; t < WAIT_TAGS; t++) wait_out[p][t] = -1;
      wait_out_count[p] = 0;
    end
    for (int b = 0; b < TOTAL_BANKS; b++) wait_bank_open[b] = 1'b0;
    return;
  end

  // Occupancy of the cycle, before its events
  wait_cycles++;
  if (wait_out_count[WR] >= int'(policy.wr_high)) wait_high_cycles++;
  if (wait_out_count[WR] >= WQ_DEPTH) wait_full_cycles++;

  // Row slot
  if (crn_sched_tb.row_valid) begin
    rank = int'(crn_sched_tb.row_rank);
    flat = wait_flat_of(rank, int'(crn_sched_tb.row_group), int'(crn_sched_tb.row_bank));
    case (crn_sched_tb.row_cmd)
      ROW_ACT: begin
        wait_bank_open[flat] = 1'b1;
        wait_bank_row[flat]  = int'(crn_sched_tb.row_row);
        wait_bank_cols[flat] = 0;
        for (int p = 0; p < 2; p++) begin
          for (int t = 0; t < WAIT_TAGS; t++) begin
            s = wait_out[p][t];
            if (s >= 0 && wait_req_flat[s] == flat) wait_req_capped[s] = 1'b0;
          end
        end
      end
      ROW_PRE: wait_close(flat);
      ROW_PRESB, ROW_REFSB, ROW_RFMSB: begin
        for (int k = 0; k < BANKS; k++) begin
          if (k % BANKS_PER_GROUP == int'(crn_sched_tb.row_bank)) wait_close(rank * BANKS + k);
        end
      end
      default: for (int k = 0; k < BANKS; k++) wait_close(rank * BANKS + k);
    endcase
  end

  // Column slot: the leaving request first, then the hit count of its bank
  if (crn_sched_tb.col_valid) begin
    port = crn_sched_tb.col_cmd[1] ? WR : RD;
    flat = wait_flat_of(int'(crn_sched_tb.col_rank), int'(crn_sched_tb.col_group), int'(crn_sched_tb.col_bank));
    s    = wait_out[port][crn_sched_tb.col_tag];
    if (s >= 0) begin
      wait_complete(s, at);
      wait_out[port][crn_sched_tb.col_tag] = -1;
      wait_out_count[port]--;
    end
    wait_issued_total[port]++;
    wait_bank_cols[flat]++;
    if (wait_bank_cols[flat] >= int'(policy.hit_cap)) begin
      for (int p = 0; p < 2; p++) begin
        for (int t = 0; t < WAIT_TAGS; t++) begin
          s = wait_out[p][t];
          if (s >= 0 && wait_req_flat[s] == flat && wait_req_row[s] == wait_bank_row[flat] && !wait_req_capped[s]) begin
            wait_req_capped[s] = 1'b1;
            wait_req_lapses[s]++;
            wait_lapse_total++;
          end
        end
      end
    end
    if (crn_sched_tb.col_cmd[0]) wait_close(flat);
  end

  // Drops leave without a column command
  if (crn_sched_tb.rd_drop_valid && wait_out[RD][crn_sched_tb.rd_drop_tag] >= 0) begin
    wait_out[RD][crn_sched_tb.rd_drop_tag] = -1;
    wait_out_count[RD]--;
  end
  if (crn_sched_tb.wr_drop_valid && wait_out[WR][crn_sched_tb.wr_drop_tag] >= 0) begin
    wait_out[WR][crn_sched_tb.wr_drop_tag] = -1;
    wait_out_count[WR]--;
  end

  // Handshakes, the write first as the older of a pair
  if (crn_sched_tb.wr_valid && crn_sched_tb.wr_ready) begin
    a = make_addr(int'(crn_sched_tb.wr_rank), int'(crn_sched_tb.wr_group), int'(crn_sched_tb.wr_bank),
                  int'(crn_sched_tb.wr_row), int'(crn_sched_tb.wr_col));
    wait_accept(WR, a, crn_sched_tb.wr_tag, at);
    wait_accept_total[WR]++;
  end
  if (crn_sched_tb.rd_valid && crn_sched_tb.rd_ready) begin
    a = make_addr(int'(crn_sched_tb.rd_rank), int'(crn_sched_tb.rd_group), int'(crn_sched_tb.rd_bank),
                  int'(crn_sched_tb.rd_row), int'(crn_sched_tb.rd_col));
    wait_accept(RD, a, crn_sched_tb.rd_tag, at);
    wait_accept_total[RD]++;
  end
endfunction

always @(posedge crn_sched_tb.clk) begin
  if (wait_on) wait_step();
end

// -----------------------------------------------------------------------------
// Register sets
// -----------------------------------------------------------------------------
// Set 0 is the device model. Sets 1 and 2 are other legal values with
// HIT_CAP >= WR_MIN + 2, set 2 at the edge HIT_CAP = WR_MIN + 2 with the
// slower device of reg_write_traffic.
task automatic wait_program(input int index);
  timing_t t;
  policy_t p;
  t = TIMING_RESET;
  p = POLICY_RESET;
  case (index)
    1: begin
      p.wr_high    = 6'd8;
      p.wr_low     = 6'd2;
      p.wr_min     = 6'd2;
      p.hit_cap    = 6'd4;
      p.wr_age_max = 16'd150;
      p.rd_age_max = 16'd100;
    end
    2: begin
      t.trcd       = 6'd10;
      t.trp        = 6'd11;
      t.tras       = 6'd20;
      t.trc        = 6'd31;
      t.trrd_l     = 6'd4;
      t.tfaw       = 6'd12;
      t.twr        = 6'd28;
      t.tccd_l     = 6'd4;
      t.tccd_l_wr  = 6'd10;
      t.trtw       = 6'd4;
      p.wr_high    = 6'd16;
      p.wr_low     = 6'd4;
      p.wr_min     = 6'd4;
      p.hit_cap    = 6'd6;
      p.wr_age_max = 16'd300;
      p.rd_age_max = 16'd200;
    end
    default: ;
  endcase
  if (int'(p.hit_cap) < int'(p.wr_min) + 2) fail("register set outside HIT_CAP >= WR_MIN + 2");

  // Timing registers are written idle with EN clear, after every rule of
  // the old values has run out
  crn_sched_tb.u_front.stop_generators();
  wait_idle(40_000);
  wait_quiet(int'(policy.page_timeout) + 12);
  wr(A_CTRL, 32'h0);
  crn_sched_tb.timing = t;
  policy              = p;
  for (int k = 0; k < TIMING_REGS; k++) wr(A_TIMING0 + 12'(4 * k), timing_word(t, k));
  for (int k = 0; k < 3; k++) wr(A_POLICY0 + 12'(4 * k), policy_word(p, k));
  wr(A_CTRL, 32'h1);
  cyc(4);
  wait_period    = progress_period();
  wait_set_index = index;
  wait_clear_figures();
  crn_sched_tb.u_front.hot_list.delete();
  crn_sched_tb.u_front.hot_random = 1'b1;
  crn_sched_tb.u_front.bank_mask  = '1;
  crn_sched_tb.u_front.row_base   = 0;
  crn_sched_tb.u_front.col_count  = 1 << COL_WIDTH;
endtask

task automatic wait_begin();
  crn_sched_tb.watchdog_limit = 200_000;
  start(4'h1);
  wait_on = 1'b1;
endtask

// Drains the traffic of one set and prints its figures
task automatic wait_report(input string name);
  crn_sched_tb.u_front.stop_generators();
  wait_idle(40_000);
  cyc(4);
  $display("BOUND %s set %0d: P %0d, WR_MIN %0d, HIT_CAP %0d, WR_HIGH %0d, RD_AGE_MAX %0d, WR_AGE_MAX %0d, %0d cycles, write occupancy >= WR_HIGH in %0d, lapses %0d",
           name, wait_set_index, wait_period, policy.wr_min, policy.hit_cap, policy.wr_high, policy.rd_age_max,
           policy.wr_age_max, wait_cycles, wait_high_cycles, wait_lapse_total);
  for (int p = 0; p < 2; p++) begin
    $display("BOUND %s set %0d %s: %0d waits checked, longest %0d cycles against its bound %0d, highest share %0.3f (%0d of %0d), %0d waits at or past the age limit, largest %s %0d, largest L %0d",
             name, wait_set_index, p == RD ? "reads" : "writes", wait_checked[p], wait_worst_wait[p],
             wait_worst_bound[p], wait_worst_ratio[p], wait_ratio_wait[p], wait_ratio_bound[p], wait_aged[p],
             p == RD ? "N" : "K", wait_max_count[p], wait_max_lapses[p]);
  end
endtask

// -----------------------------------------------------------------------------
// bound_read_stream
// -----------------------------------------------------------------------------
// Reads to four rows of one bank X (group 5, bank 2) behind a write stream
// offered in every cycle, to row 1 of X and to three other bank groups, so
// the write queue keeps WR_HIGH met. Read mode gives way after one read, so
// the reads to other rows of X are the N of each other's bounds.
task automatic t_bound_read_stream();
  wait_begin();
  for (int set = 0; set < WAIT_SETS; set++) begin
    wait_program(set);
    crn_sched_tb.u_front.hot_list.push_back(make_addr(0, 5, 2, 1, 0));
    crn_sched_tb.u_front.hot_list.push_back(make_addr(0, 1, 0, 5, 0));
    crn_sched_tb.u_front.hot_list.push_back(make_addr(0, 2, 1, 7, 0));
    crn_sched_tb.u_front.hot_list.push_back(make_addr(0, 3, 3, 9, 0));
    crn_sched_tb.u_front.bank_mask = 32'h1 << (5 * BANKS_PER_GROUP + 2);
    crn_sched_tb.u_front.row_count = 4;
    crn_sched_tb.u_front.gen_kind         = '{1, 2};
    crn_sched_tb.u_front.arrival_permille = '{40, 1000};
    cyc(6000);
    wait_report("bound_read_stream");
    require(wait_high_cycles > wait_cycles / 2, "write occupancy at WR_HIGH in most cycles");
    require(wait_checked[RD] >= 100 && wait_max_count[RD] > 0, "reads passed by other reads");
    require(wait_aged[RD] > 0, "reads waiting past RD_AGE_MAX");
  end
  finish();
endtask

// -----------------------------------------------------------------------------
// bound_hit_cap
// -----------------------------------------------------------------------------
// A read hit stream to row 0 of bank X, writes to rows 0 and 1 of X and
// directed read misses to row 1. Each miss waits for the hit cap, and hits
// accepted while the cap has run out are the lapses of the bound.
task automatic t_bound_hit_cap();
  wait_begin();
  for (int set = 0; set < WAIT_SETS; set++) begin
    wait_program(set);
    crn_sched_tb.u_front.hot_list.push_back(make_addr(0, 5, 2, 0, 0));
    crn_sched_tb.u_front.hot_random = 1'b0;
    crn_sched_tb.u_front.bank_mask  = 32'h1 << (5 * BANKS_PER_GROUP + 2);
    crn_sched_tb.u_front.row_count  = 2;
    crn_sched_tb.u_front.gen_kind         = '{2, 1};
    crn_sched_tb.u_front.arrival_permille = '{600, 100};
    for (int k = 0; k < 30; k++) begin
      push(RD, 0, 5, 2, 1, k);
      cyc(200);
    end
    wait_report("bound_hit_cap");
    require(wait_lapse_total > 0, "hits accepted or held while the hit cap had run out");
    require(wait_checked[RD] >= 100 && wait_checked[WR] >= 50, "reads and writes to the capped bank");
  end
  finish();
endtask

// -----------------------------------------------------------------------------
// bound_write_aged
// -----------------------------------------------------------------------------
// A read stream offered in every cycle to four banks, and rare writes to the
// same banks, so write occupancy stays below WR_HIGH and the writes go by
// WR_AGE_MAX
task automatic t_bound_write_aged();
  wait_begin();
  for (int set = 0; set < WAIT_SETS; set++) begin
    wait_program(set);
    crn_sched_tb.u_front.bank_mask = 32'h0010_4201;
    crn_sched_tb.u_front.row_count = 2;
    crn_sched_tb.u_front.gen_kind         = '{1, 1};
    crn_sched_tb.u_front.arrival_permille = '{1000, 6};
    cyc(7000);
    wait_report("bound_write_aged");
    require(wait_aged[WR] >= 3, "writes waiting past WR_AGE_MAX");
    require(wait_high_cycles < wait_cycles / 10, "write occupancy below WR_HIGH");
  end
  finish();
endtask

// -----------------------------------------------------------------------------
// perf_write_heavy
// -----------------------------------------------------------------------------
// Writes offered in every cycle to eight rows of every bank keep the write
// queue full, while reads arrive at 300 per 1,000 cycles. Every read must end
// within its bound and return the data that the reference model expects. The
// read share is a figure, not a target.
task automatic t_perf_write_heavy();
  int  from;
  int  reads;
  int  writes;
  int  compares;
  int  span;
  real share;
  wait_begin();
  for (int set = 0; set < 2; set++) begin
    wait_program(set);
    crn_sched_tb.u_front.row_count        = 8;
    crn_sched_tb.u_front.gen_kind         = '{1, 1};
    crn_sched_tb.u_front.arrival_permille = '{300, 1000};
    cyc(1000);
    from     = now();
    reads    = crn_sched_tb.u_dram.count[C_RD];
    writes   = crn_sched_tb.u_dram.count[C_WR];
    compares = crn_sched_tb.u_dram.n_read_compares;
    span     = 10_000;
    wait_clear_figures();
    cyc(span);
    reads    = crn_sched_tb.u_dram.count[C_RD] - reads;
    writes   = crn_sched_tb.u_dram.count[C_WR] - writes;
    compares = crn_sched_tb.u_dram.n_read_compares - compares;
    share    = 100.0 * real'(reads) / real'(reads + writes);
    $display("BANDWIDTH perf_write_heavy set %0d: cycles %0d to %0d, %0d reads and %0d writes issued, read share %0.1f %%, %0.4f RD and %0.4f WR per cycle, write queue full in %0d of %0d cycles, %0d read data compares",
             set, from, now(), reads, writes, share, real'(reads) / real'(span), real'(writes) / real'(span),
             wait_full_cycles, wait_cycles, compares);
    wait_report("perf_write_heavy");
    require(wait_full_cycles > wait_cycles / 2, "write queue full in most cycles");
    require(reads > 0 && compares > 0, "reads served and compared under the write stream");
  end
  finish();
endtask

// -----------------------------------------------------------------------------
// rank_closed_stop
// -----------------------------------------------------------------------------
// The first cycle of rank_closed after rank_stop (section 8): an idle rank
// from the cycle after the stop, an open bank TRP after its PREab, and a
// maintenance request shown with the stop two cycles after its handshake.
// Stimulus is applied at the falling edge and the outputs are read there, in
// the cycle named by the cycle count.
task automatic closed_edge();
  @(negedge crn_sched_tb.clk);
endtask

task automatic closed_expect(input int rank, input bit level, input string what);
  if (crn_sched_tb.rank_closed[rank] != level) begin
    fail($sformatf("rank_closed[%0d] is %0d in cycle %0d, expected %0d: %s", rank, crn_sched_tb.rank_closed[rank],
                   now(), level, what));
  end
endtask

// Holds rank_closed high for some cycles, then releases the stop
task automatic closed_release(input int rank, input int hold);
  int fall;
  for (int k = 0; k < hold; k++) begin
    closed_edge();
    closed_expect(rank, 1'b1, "stopped and closed rank");
  end
  crn_sched_tb.u_maint.stop_set[rank] = 1'b0;
  fall = now() + 1;
  closed_edge();
  require(!crn_sched_tb.rank_stop[rank], "rank_stop falls");
  closed_expect(rank, 1'b1, "cycle the stop falls");
  closed_edge();
  closed_expect(rank, 1'b0, $sformatf("cycle after the stop fell in cycle %0d", fall));
endtask

task automatic t_rank_closed_stop();
  int stop_at;
  int preab_at;
  int hs_at;
  int limit;
  crn_sched_tb.watchdog_limit = 20_000;
  start(4'h3);
  cyc(200);

  // Idle rank: high from the cycle after the stop
  for (int k = 0; k < 2; k++) begin
    closed_edge();
    crn_sched_tb.u_maint.stop_set[k] = 1'b1;
    stop_at = now() + 1;
    closed_edge();
    require(crn_sched_tb.rank_stop[k], "rank_stop rises");
    closed_expect(k, 1'b0, "cycle the stop rises");
    closed_edge();
    closed_expect(k, 1'b1, $sformatf("idle rank, stop from cycle %0d", stop_at));
    $display("RANK_CLOSED idle rank %0d: stop in cycle %0d, rank_closed first high in cycle %0d, expected %0d",
             k, stop_at, now(), stop_at + 1);
    closed_release(k, 20);
    cyc(20);
  end

  // Open bank: the PREab in the second cycle of the stop, rank_closed TRP after it
  for (int k = 0; k < 3; k++) begin
    push(RD, 0, 2 + k, 1, 5 + k, 3, 1);
    wait_label(1, 200);
    cyc(30);
    require(crn_sched_tb.u_dram.open[(2 + k) * BANKS_PER_GROUP + 1], "bank open at the stop");
    closed_edge();
    crn_sched_tb.u_maint.stop_set[0] = 1'b1;
    stop_at  = now() + 1;
    preab_at = -1;
    limit    = stop_at + 100;
    while (now() < limit) begin
      closed_edge();
      if (preab_at < 0 && crn_sched_tb.row_valid && crn_sched_tb.row_cmd == ROW_PREAB && crn_sched_tb.row_rank == 0) begin
        preab_at = now();
      end
      if (preab_at >= 0 && now() >= preab_at + int'(crn_sched_tb.timing.trp)) break;
      closed_expect(0, 1'b0, "open bank or tRP after its PREab");
    end
    require(preab_at >= 0, "PREab of the stopped rank");
    if (preab_at != stop_at + 2) begin
      fail($sformatf("PREab of the stopped rank in cycle %0d, expected %0d (stop in cycle %0d)", preab_at,
                     stop_at + 2, stop_at));
    end
    closed_expect(0, 1'b1, $sformatf("TRP after the PREab of cycle %0d", preab_at));
    $display("RANK_CLOSED open bank: stop in cycle %0d, PREab in cycle %0d, rank_closed first high in cycle %0d, expected %0d",
             stop_at, preab_at, now(), preab_at + int'(crn_sched_tb.timing.trp));
    closed_release(0, 10);
    cyc(20);
  end

  // Maintenance request shown with the stop: low until two cycles after its
  // handshake
  for (int k = 0; k < 2; k++) begin
    while (crn_sched_tb.u_maint.busy() || crn_sched_tb.u_maint.win_end[0] > now()) cyc(1);
    cyc(10);
    closed_edge();
    crn_sched_tb.u_maint.stop_set[0] = 1'b1;
    crn_sched_tb.u_maint.push(k == 0 ? MAINT_REFAB : MAINT_RFMAB, 0, 0, 0, k[0]);
    stop_at = now() + 1;
    hs_at   = -1;
    limit   = stop_at + 100;
    while (now() < limit) begin
      closed_edge();
      if (hs_at < 0 && crn_sched_tb.maint_valid && crn_sched_tb.maint_ready) hs_at = now();
      if (hs_at >= 0 && now() >= hs_at + 2) break;
      closed_expect(0, 1'b0, "maintenance request shown in the cycle before or its command on the slot");
    end
    require(hs_at >= 0, "handshake of the maintenance request");
    closed_expect(0, 1'b1, $sformatf("two cycles after the handshake of cycle %0d", hs_at));
    $display("RANK_CLOSED maintenance: stop and request in cycle %0d, handshake in cycle %0d, rank_closed first high in cycle %0d, expected %0d",
             stop_at, hs_at, now(), hs_at + 2);
    closed_release(0, 10);
    cyc(20);
  end
  finish();
endtask

// -----------------------------------------------------------------------------
// rank_closed_passed_over
// -----------------------------------------------------------------------------
// A write E to a closed bank of rank 0 and a read to a closed bank of rank 1
// are accepted in cycle t, and rank 0 stops from cycle t + 1. The pick of
// t + 1, which still sees rank 0 running, takes the read's ACT, because read
// mode picks from the read queue first, and passes E over. In cycle t + 2
// the row-slot register holds the read's ACT to rank 1, every bank of rank 0
// is closed and no maintenance request is shown, so section 8 requires
// rank_closed[0] high in cycle t + 2. Each round starts with a lone read,
// which puts the block in read mode, because a round's write drained alone
// leaves it in write mode (section 6.7).
task automatic t_rank_closed_passed_over();
  int accept_at;
  int stop_at;
  crn_sched_tb.watchdog_limit = 20_000;
  start(4'h3);
  cyc(200);
  for (int k = 0; k < 6; k++) begin
    int group;
    group = k % BANK_GROUPS;
    push(RD, 1, (group + 6) % BANK_GROUPS, 2, 40 + k, 3, 3);
    wait_label(3, 400);
    wait_idle(400);
    closed_edge();
    push(WR, 0, group, k % BANKS_PER_GROUP, 7 + k, 1, 1);
    push(RD, 1, (group + 3) % BANK_GROUPS, 0, 9 + k, 2, 2);
    closed_edge();
    crn_sched_tb.u_maint.stop_set[0] = 1'b1;
    stop_at = now() + 1;
    closed_edge();
    accept_at = accepted_at(1);
    require(accept_at == accepted_at(2) && stop_at == accept_at + 1,
            "both requests accepted in the cycle before the stop");
    closed_expect(0, 1'b0, "cycle the stop rises");
    closed_edge();
    require(crn_sched_tb.row_valid && crn_sched_tb.row_cmd == ROW_ACT && crn_sched_tb.row_rank == 1,
            "the read's ACT to rank 1 on the row slot in cycle t + 2");
    if (!crn_sched_tb.rank_closed[0]) begin
      fail($sformatf("rank_closed[0] is 0 in cycle %0d, expected 1: rank 0 stopped from cycle %0d, its write accepted in cycle %0d passed over by the pick of cycle %0d",
                     now(), stop_at, accept_at, stop_at));
    end
    $display("RANK_CLOSED passed over: requests in cycle %0d, stop in cycle %0d, rank_closed first high in cycle %0d, expected %0d",
             accept_at, stop_at, now(), stop_at + 1);
    closed_release(0, 10);
    wait_label(1, 400);
    wait_idle(400);
    cyc(80);
  end
  finish();
endtask

// -----------------------------------------------------------------------------
// late_kill_seen
// -----------------------------------------------------------------------------
// A read to a closed idle bank accepted in cycle t has its ACT on the slot in
// t + 2 (section 10). In every other round its blocked bit is high in t + 2
// alone: the ACT is dropped in its issue cycle (M16), its entry is masked in
// the pick of t + 2 and sees the bit in the pick of t + 3, and the ACT goes
// in t + 5, the second cycle after the bit fell. The reference model must
// count each dropped ACT as a late kill seen at the ports.
task automatic t_late_kill_seen();
  int accept_at;
  int flat;
  int act_at;
  int kills;
  int expected;
  crn_sched_tb.watchdog_limit = 20_000;
  start(4'h1);
  cyc(100);
  kills = crn_sched_tb.u_ref.late_kills;
  for (int k = 0; k < 8; k++) begin
    flat = k * BANKS_PER_GROUP + k % BANKS_PER_GROUP;
    closed_edge();
    push(RD, 0, k, k % BANKS_PER_GROUP, 30 + k, k, 1);
    closed_edge();
    require(crn_sched_tb.rd_valid && crn_sched_tb.rd_ready, "read accepted in the cycle it is shown");
    accept_at = now();
    closed_edge();
    if (k % 2 == 1) crn_sched_tb.u_maint.force_block[flat] = 1'b1;
    act_at = -1;
    for (int c = accept_at + 2; c <= accept_at + 8; c++) begin
      closed_edge();
      if (c == accept_at + 2) crn_sched_tb.u_maint.force_block[flat] = 1'b0;
      if (act_at < 0 && crn_sched_tb.row_valid && crn_sched_tb.row_cmd == ROW_ACT) act_at = now();
    end
    expected = accept_at + (k % 2 == 1 ? 5 : 2);
    if (act_at != expected) begin
      fail($sformatf("read accepted in cycle %0d, blocked %0s: ACT in cycle %0d, expected %0d", accept_at,
                     k % 2 == 1 ? "high in its issue cycle only" : "low", act_at, expected));
    end
    wait_label(1, 200);
    cyc(40);
  end
  $display("LATE_KILL late_kill_seen: 4 ACTs dropped by the late kill, %0d late kills seen by the reference model, %0d empty row slots without a kill",
           crn_sched_tb.u_ref.late_kills - kills, crn_sched_tb.u_ref.row_idle_unexplained);
  if (crn_sched_tb.u_ref.late_kills - kills != 4) fail("the reference model did not count each late kill");
  finish();
endtask
