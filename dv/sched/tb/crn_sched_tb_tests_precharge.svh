// =============================================================================
// crn_sched_tb_tests_precharge.svh : tRP after precharges and auto-precharge
// =============================================================================

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
// Mid-cycle steps, so that every model has taken the last edge
task automatic half_step(input int n);
  repeat (n) @(negedge crn_sched_tb.clk);
endtask

// First precharge covering a bank after cycle mark
task automatic wait_precharge(input int flat, input int mark, input int timeout, output int at);
  int limit;
  limit = now() + timeout;
  while (crn_sched_tb.u_dram.pre_at[flat] <= mark) begin
    if (now() > limit) fail($sformatf("no precharge of bank %0d in %0d cycles", flat, timeout));
    half_step(1);
  end
  at = crn_sched_tb.u_dram.pre_at[flat];
endtask

task automatic wait_handshake(input int hs_count, input int timeout, output int at);
  int limit;
  limit = now() + timeout;
  while (crn_sched_tb.u_maint.n_hs_total == hs_count) begin
    if (now() > limit) fail($sformatf("no maintenance handshake in %0d cycles", timeout));
    half_step(1);
  end
  at = crn_sched_tb.u_maint.last_hs_cycle;
endtask

// Withdraw the waiting request at the next edge, as at a reset of the engine
task automatic withdraw_now();
  crn_sched_tb.u_maint.withdraw_delay = now() + 1 - crn_sched_tb.u_maint.req_first;
endtask

// Open a bank of rank 0 with a read and let every PRE rule of it pass
task automatic open_bank(input int flat, input int row, input int label);
  push(RD, 0, flat / BANKS_PER_GROUP, flat % BANKS_PER_GROUP, row, 0, label);
  wait_label(label, 300);
  cyc(40);
  require(crn_sched_tb.u_dram.open[flat], $sformatf("bank %0d open", flat));
endtask

// ACT of the bank at or after the end of tRP from the precharge in cycle pre
task automatic check_act_after(input int flat, input int pre, input int label);
  int act;
  int trp;
  trp = int'(TIMING_RESET.trp);
  wait_label(label, 400);
  act = crn_sched_tb.u_dram.last_act_cycle[flat];
  if (act < pre + trp) begin
    fail($sformatf("ACT of closed bank %0d in cycle %0d, precharged in cycle %0d, expected from %0d", flat,
                   act, pre, pre + trp));
  end
  $display("bank %0d: precharge %0d, ACT %0d, expected from %0d", flat, pre, act, pre + trp);
endtask

task automatic check_hs_after(input int hs, input int pre, input string what);
  int trp;
  trp = int'(TIMING_RESET.trp);
  if (hs < pre + trp) begin
    fail($sformatf("%s handshaken in cycle %0d, its bank precharged in cycle %0d, expected from %0d", what, hs,
                   pre, pre + trp));
  end
  $display("%s: precharge %0d, handshake %0d, expected from %0d", what, pre, hs, pre + trp);
endtask

// -----------------------------------------------------------------------------
// rep_pre_closed_trp
// -----------------------------------------------------------------------------
// A PREab restarts tRP of every bank of the rank, a bank closed long before
// included. Bank 14 is closed since the start PREab, bank 0 open. The PREab
// comes from a rank stop, then from an urgent REFab that is withdrawn after
// its PREab. A read to bank 14 waits and is let go right after the PREab.
task automatic t_rep_pre_closed_trp();
  int mark;
  int pre;
  int fall;
  crn_sched_tb.watchdog_limit = 6000;
  policy.page_timeout = 10'd1023;
  start(4'h1);

  // PREab of a stopped rank
  open_bank(0, 1, 1);
  require(crn_sched_tb.u_dram.pre_at[14] < now() - 4 * int'(TIMING_RESET.trp), "bank 14 closed long ago");
  mark = now();
  crn_sched_tb.u_maint.stop_set = 4'h1;
  push(RD, 0, 3, 2, 5, 0, 2);
  wait_precharge(14, mark, 300, pre);
  require(crn_sched_tb.u_dram.pre_at[0] == pre, "one PREab closed bank 0 and covered bank 14");
  crn_sched_tb.u_maint.stop_set = 4'h0;
  fall = now() + 1;
  require(fall + 2 < pre + int'(TIMING_RESET.trp), "rank_stop low well hs_count tRP ends");
  check_act_after(14, pre, 2);

  // PREab of a withdrawn REFab
  open_bank(0, 2, 3);
  require(crn_sched_tb.u_dram.pre_at[21] < now() - 4 * int'(TIMING_RESET.trp), "bank 21 closed long ago");
  crn_sched_tb.u_maint.force_block[21] = 1'b1;
  push(RD, 0, 5, 1, 6, 0, 4);
  cyc(8);
  require(!crn_sched_tb.u_dram.open[21], "the read to bank 21 held by blocked");
  mark = now();
  crn_sched_tb.u_maint.push(MAINT_REFAB, 0, 0, 0, 1'b1);
  wait_precharge(21, mark, 300, pre);
  require(crn_sched_tb.u_dram.pre_at[0] == pre && crn_sched_tb.u_dram.pre_at[14] == pre,
          "one PREab closed banks 0 and 14 and covered bank 21");
  withdraw_now();
  crn_sched_tb.u_maint.force_block[21] = 1'b0;
  check_act_after(21, pre, 4);
  finish();
endtask

// -----------------------------------------------------------------------------
// rep_presb_closed_trp
// -----------------------------------------------------------------------------
// The same with a PREsb: an urgent REFsb of set 0 with bank 0 open and bank
// 4 closed, withdrawn after its PREsb, then a read to bank 4
task automatic t_rep_presb_closed_trp();
  int mark;
  int pre;
  crn_sched_tb.watchdog_limit = 6000;
  policy.page_timeout = 10'd1023;
  start(4'h1);
  open_bank(0, 1, 1);
  open_bank(1, 1, 2);
  require(crn_sched_tb.u_dram.pre_at[4] < now() - 4 * int'(TIMING_RESET.trp), "bank 4 closed long ago");
  crn_sched_tb.u_maint.force_block[4] = 1'b1;
  push(RD, 0, 1, 0, 7, 0, 3);
  cyc(8);
  require(!crn_sched_tb.u_dram.open[4], "the read to bank 4 held by blocked");
  mark = now();
  crn_sched_tb.u_maint.push(MAINT_REFSB, 0, 0, 0, 1'b1);
  wait_precharge(4, mark, 300, pre);
  require(crn_sched_tb.u_dram.pre_at[0] == pre && crn_sched_tb.u_dram.open[1],
          "one PREsb of set 0 closed bank 0, covered bank 4 and left bank 1 open");
  withdraw_now();
  crn_sched_tb.u_maint.force_block[4] = 1'b0;
  check_act_after(4, pre, 3);
  finish();
endtask

// -----------------------------------------------------------------------------
// rep_pre_closed_maint
// -----------------------------------------------------------------------------
// A maintenance handshake waits tRP from a precharge that covered its closed
// target: a VRR and a REFsb after the PREab of a stopped rank, and a VRR
// after the PREsb of a withdrawn REFsb
task automatic t_rep_pre_closed_maint();
  int mark;
  int pre;
  int hs;
  int hs_count;
  crn_sched_tb.watchdog_limit = 8000;
  policy.page_timeout = 10'd1023;
  start(4'h1);

  // VRR of bank 14 after a PREab
  open_bank(0, 1, 1);
  mark = now();
  crn_sched_tb.u_maint.stop_set = 4'h1;
  wait_precharge(14, mark, 300, pre);
  require(crn_sched_tb.u_dram.pre_at[0] == pre, "one PREab closed bank 0 and covered bank 14");
  hs_count = crn_sched_tb.u_maint.n_hs_total;
  crn_sched_tb.u_maint.push(MAINT_VRR, 0, 14, 77, 1'b1);
  wait_handshake(hs_count, 200, hs);
  check_hs_after(hs, pre, "VRR of bank 14");
  crn_sched_tb.u_maint.stop_set = 4'h0;
  while (crn_sched_tb.u_maint.win_end[14] > now() || crn_sched_tb.u_dram.open[14]) half_step(1);

  // REFsb of set 2 after a PREab
  open_bank(0, 2, 2);
  mark = now();
  crn_sched_tb.u_maint.stop_set = 4'h1;
  wait_precharge(2, mark, 300, pre);
  require(crn_sched_tb.u_dram.pre_at[0] == pre, "one PREab closed bank 0 and covered set 2");
  hs_count = crn_sched_tb.u_maint.n_hs_total;
  crn_sched_tb.u_maint.push(MAINT_REFSB, 0, 2, 0, 1'b1);
  wait_handshake(hs_count, 200, hs);
  check_hs_after(hs, pre, "REFsb of set 2");
  crn_sched_tb.u_maint.stop_set = 4'h0;
  while (crn_sched_tb.u_maint.win_end[2] > now()) half_step(1);

  // VRR of bank 4 after the PREsb of a withdrawn REFsb
  open_bank(0, 3, 3);
  mark = now();
  crn_sched_tb.u_maint.push(MAINT_REFSB, 0, 0, 0, 1'b1);
  wait_precharge(4, mark, 300, pre);
  require(crn_sched_tb.u_dram.pre_at[0] == pre, "one PREsb closed bank 0 and covered bank 4");
  withdraw_now();
  hs_count = crn_sched_tb.u_maint.n_hs_total;
  crn_sched_tb.u_maint.push(MAINT_VRR, 0, 4, 99, 1'b1);
  wait_handshake(hs_count, 200, hs);
  check_hs_after(hs, pre, "VRR of bank 4");
  finish();
endtask

// -----------------------------------------------------------------------------
// rep_ap_trtp_write, rep_ap_twr_write, rep_ap_tras_write
// -----------------------------------------------------------------------------
// Adaptive close turns a lone read into ACT and RDA, a lone write into ACT
// and WRA. With CTRL.EN 0 and both queues empty, a TIMING write well after
// the auto-precharge point raises TRTP, TWR or TRAS to 63, and an urgent
// REFab of the rank follows. The point is taken with the new value, so the
// REFab waits until max(A + TRAS, R + TRTP, W + TWR) + TRP.
task automatic t_rep_ap_write(input int which);
  timing_t t;
  int      act;
  int      column;
  int      point;
  int      expect_hs;
  int      hs_count;
  int      hs;
  crn_sched_tb.watchdog_limit = 4000;
  start(4'h1, 1'b1);
  push(which == 1 ? WR : RD, 0, 0, 0, 1, 0, 1);
  wait_label(1, 300);
  cyc(2);
  require(crn_sched_tb.u_dram.ap_closed[0], "the column command was RDA or WRA");
  act    = crn_sched_tb.u_dram.act_at[0];
  column = which == 1 ? crn_sched_tb.u_dram.wr_at[0] : crn_sched_tb.u_dram.rd_at[0];
  while (now() < column + 30) cyc(1);

  // The new value, then the point and tRP by section 5.5
  t = TIMING_RESET;
  case (which)
    0:       t.trtp = 6'd63;
    1:       t.twr = 6'd63;
    default: t.tras = 6'd63;
  endcase
  point = act + int'(t.tras);
  if (which == 1) begin
    if (column + int'(t.twr) > point) point = column + int'(t.twr);
  end else if (column + int'(t.trtp) > point) begin
    point = column + int'(t.trtp);
  end
  expect_hs = point + int'(t.trp);

  wr(A_CTRL, {30'b0, 1'b1, 1'b0});
  wr(A_TIMING0 + 12'(which == 2 ? 0 : 8), timing_word(t, which == 2 ? 0 : 2));
  crn_sched_tb.timing = t;
  crn_sched_tb.u_apb.expect_read(A_TIMING0 + 12'(which == 2 ? 0 : 8), timing_word(t, which == 2 ? 0 : 2), '1);
  require(now() + 2 < expect_hs, "the REFab request in time to show the point");

  hs_count = crn_sched_tb.u_maint.n_hs_total;
  crn_sched_tb.u_maint.push(MAINT_REFAB, 0, 0, 0, 1'b1);
  wait_handshake(hs_count, 200, hs);
  if (hs < expect_hs) begin
    fail($sformatf("REFab handshaken in cycle %0d, ACT %0d, %s %0d, expected from %0d", hs, act,
                   which == 1 ? "WRA" : "RDA", column, expect_hs));
  end
  $display("ACT %0d, %s %0d, REFab handshake %0d, expected from %0d", act, which == 1 ? "WRA" : "RDA", column,
           hs, expect_hs);
  finish();
endtask

// -----------------------------------------------------------------------------
// rep_ap_exact
// -----------------------------------------------------------------------------
// With TRP at its minimum of 2 the auto-precharge point shows in the ACT
// cycle itself. A lone write gives ACT and WRA, where W + TWR sets the point,
// and a lone read with TRTP 20 gives ACT and RDA, where R + TRTP sets it. A
// request to another row of the bank follows at once and is the only work,
// so its ACT goes out in the first cycle that sections 5.3 and 5.5 allow
// (section 6.2), max(P + TRP, A + TRC). Last, an urgent REFab shown while a
// WRA's bank closes is handshaken in P + TRP (section 7.3).
task automatic t_rep_ap_exact();
  int act;
  int column;
  int point;
  int expect_act;
  int seen;
  int hs_count;
  crn_sched_tb.watchdog_limit = 6000;
  crn_sched_tb.timing.trp  = 6'd2;
  crn_sched_tb.timing.trtp = 6'd20;
  start(4'h1, 1'b1);
  for (int which = 0; which < 2; which++) begin
    push(which == 0 ? WR : RD, 0, 0, 0, 1 + 2 * which, 0, 1 + 2 * which);
    wait_label(1 + 2 * which, 300);
    require(crn_sched_tb.u_dram.ap_closed[0], "the column command was RDA or WRA");
    act    = crn_sched_tb.u_dram.act_at[0];
    column = which == 0 ? crn_sched_tb.u_dram.wr_at[0] : crn_sched_tb.u_dram.rd_at[0];
    push(RD, 0, 0, 0, 2 + 2 * which, 0, 2 + 2 * which);

    point = act + int'(crn_sched_tb.timing.tras);
    if (which == 0) begin
      if (column + int'(crn_sched_tb.timing.twr) > point) point = column + int'(crn_sched_tb.timing.twr);
    end else if (column + int'(crn_sched_tb.timing.trtp) > point) begin
      point = column + int'(crn_sched_tb.timing.trtp);
    end
    expect_act = point + int'(crn_sched_tb.timing.trp);
    if (act + int'(crn_sched_tb.timing.trc) > expect_act) expect_act = act + int'(crn_sched_tb.timing.trc);
    require(expect_act > act + int'(crn_sched_tb.timing.trc), "the point, not tRC, sets the ACT");
    require(accepted_at(2 + 2 * which) + 2 < expect_act, "the second request queued before the point");

    wait_label(2 + 2 * which, 400);
    seen = crn_sched_tb.u_dram.act_at[0];
    if (seen != expect_act) begin
      fail($sformatf("ACT after %s in cycle %0d, ACT %0d, point %0d: seen %0d, expected %0d",
                     which == 0 ? "WRA" : "RDA", column, act, point, seen, expect_act));
    end
    $display("%s %0d, ACT %0d, point %0d, next ACT %0d, expected %0d", which == 0 ? "WRA" : "RDA", column,
             act, point, seen, expect_act);
    cyc(60);
  end

  // An urgent REFab right after a WRA is handshaken in P + TRP. The closing
  // bank takes no PREab, whose tRP would move the handshake.
  push(WR, 0, 0, 0, 5, 0, 5);
  wait_label(5, 300);
  require(crn_sched_tb.u_dram.ap_closed[0], "the write was a WRA");
  act    = crn_sched_tb.u_dram.act_at[0];
  column = crn_sched_tb.u_dram.wr_at[0];
  hs_count = crn_sched_tb.u_maint.n_hs_total;
  crn_sched_tb.u_maint.push(MAINT_REFAB, 0, 0, 0, 1'b1);
  point = act + int'(crn_sched_tb.timing.tras);
  if (column + int'(crn_sched_tb.timing.twr) > point) point = column + int'(crn_sched_tb.timing.twr);
  expect_act = point + int'(crn_sched_tb.timing.trp);
  require(now() + 4 < expect_act, "the REFab shown before the point");
  wait_handshake(hs_count, 200, seen);
  if (seen != expect_act) begin
    fail($sformatf("REFab after WRA in cycle %0d, ACT %0d, point %0d: handshaken in %0d, expected %0d", column,
                   act, point, seen, expect_act));
  end
  $display("WRA %0d, ACT %0d, point %0d, REFab handshake %0d, expected %0d", column, act, point, seen,
           expect_act);
  finish();
endtask

// -----------------------------------------------------------------------------
// rep_ap_after_act, rep_ap_after_act_twr, rep_ap_after_act_ref,
// rep_ap_after_act_ref_twr
// -----------------------------------------------------------------------------
// Adaptive close, one bank. Row 1 is closed by an RDA (a WRA in the _twr
// forms), row 2 opened by an ACT and closed by a WRA (an RDA), so the earlier
// column command sits before the last ACT. With CTRL.EN 0, TIMING2 raises
// TRTP (TWR) to 63. The point counts only the commands since the last ACT
// (section 5.5), so the raised value must not move what follows: a read to
// row 3, whose ACT is the only work and goes out in the first cycle that
// sections 5.3, 5.5 and 6.2 allow, or in the _ref forms an urgent REFab of
// the rank, handshaken in P + TRP (section 7.3).
task automatic t_rep_ap_after_act(input bit stale_write, input bit refresh);
  timing_t t;
  int      stale;
  int      act;
  int      column;
  int      last_rd;
  int      last_wr;
  int      point;
  int      access;
  int      expect_at;
  int      rule_end;
  int      limit;
  int      hs_count;
  int      seen;
  string   stale_name;
  string   column_name;
  string   event_name;
  crn_sched_tb.watchdog_limit = 6000;
  stale_name  = stale_write ? "WRA" : "RDA";
  column_name = stale_write ? "RDA" : "WRA";
  event_name  = refresh ? "REFab handshake" : "ACT of row 3";
  start(4'h1, 1'b1);

  // Row 1, closed by auto-precharge
  push(stale_write ? WR : RD, 0, 0, 0, 1, 0, 1);
  wait_label(1, 300);
  require(crn_sched_tb.u_dram.ap_closed[0], $sformatf("row 1 closed by an %s", stale_name));
  stale = stale_write ? crn_sched_tb.u_dram.wr_at[0] : crn_sched_tb.u_dram.rd_at[0];

  // Row 2 with the other direction, then the port closed
  push(stale_write ? RD : WR, 0, 0, 0, 2, 0, 2);
  limit = now() + 20;
  while (accepted_at(2) == LONG_AGO) begin
    if (now() > limit) fail("the request to row 2 was not accepted");
    cyc(1);
  end
  wr(A_CTRL, {30'b0, 1'b1, 1'b0});
  wait_label(2, 300);
  require(crn_sched_tb.u_dram.ap_closed[0], $sformatf("row 2 closed by an %s", column_name));
  act     = crn_sched_tb.u_dram.act_at[0];
  column  = stale_write ? crn_sched_tb.u_dram.rd_at[0] : crn_sched_tb.u_dram.wr_at[0];
  last_rd = crn_sched_tb.u_dram.rd_at[0];
  last_wr = crn_sched_tb.u_dram.wr_at[0];
  require(stale < act && act < column, $sformatf("the %s of row 1 before the ACT of row 2", stale_name));
  require((stale_write ? last_wr : last_rd) == stale, "no command of the first direction since that ACT");

  // Raised TRTP or TWR, the other fields unchanged
  t = crn_sched_tb.timing;
  if (stale_write) t.twr = 6'd63;
  else t.trtp = 6'd63;
  wr(A_TIMING0 + 12'd8, timing_word(t, 2));
  access = crn_sched_tb.u_apb.setup_cycle + 1 + crn_sched_tb.u_apb.last_wait_states;
  crn_sched_tb.timing = t;

  // Point by section 5.5, from the commands since the ACT of row 2
  point = act + int'(t.tras);
  if (last_rd >= act && last_rd + int'(t.trtp) > point) point = last_rd + int'(t.trtp);
  if (last_wr >= act && last_wr + int'(t.twr) > point) point = last_wr + int'(t.twr);
  expect_at = point + int'(t.trp);

  if (refresh) begin
    // Urgent REFab: tRP from the point, and two cycles from the request
    hs_count = crn_sched_tb.u_maint.n_hs_total;
    crn_sched_tb.u_maint.push(MAINT_REFAB, 0, 0, 0, 1'b1);
    wait_handshake(hs_count, 200, seen);
    rule_end = crn_sched_tb.u_maint.req_first + 2;
    if (rule_end > expect_at) expect_at = rule_end;
  end else begin
    // Read to row 3 with the port open again
    push(RD, 0, 0, 0, 3, 0, 3);
    wr(A_CTRL, {30'b0, 1'b1, 1'b1});
    limit = now() + 20;
    while (accepted_at(3) == LONG_AGO) begin
      if (now() > limit) fail("the request to row 3 was not accepted");
      cyc(1);
    end

    // Every other ACT rule of section 5.3, from the commands seen so far
    if (act + int'(t.trc) > expect_at) expect_at = act + int'(t.trc);
    for (int g = 0; g < BANK_GROUPS; g++) begin
      rule_end = crn_sched_tb.u_dram.group_act[g] + int'(g == 0 ? t.trrd_l : t.trrd_s);
      if (rule_end > expect_at) expect_at = rule_end;
    end
    rule_end = crn_sched_tb.u_dram.faw[0][0] + int'(t.tfaw);
    if (rule_end > expect_at) expect_at = rule_end;
    rule_end = crn_sched_tb.u_dram.rank_sb[0] + int'(t.trefsbrd);
    if (rule_end > expect_at) expect_at = rule_end;
    rule_end = accepted_at(3) + 2;
    if (rule_end > expect_at) expect_at = rule_end;

    wait_label(3, 400);
    seen = crn_sched_tb.u_dram.act_at[0];
  end

  // The case: the point sets the cycle, the new value governs it, and the
  // stale command counted with that value would move it
  require(expect_at == point + int'(t.trp), $sformatf("the auto-precharge point sets the %s", event_name));
  require(access + 3 <= expect_at, $sformatf("the timing write governs the %s", event_name));
  require(stale + int'(stale_write ? t.twr : t.trtp) + int'(t.trp) > expect_at,
          $sformatf("the %s of row 1 with the new value would delay the %s", stale_name, event_name));

  if (seen != expect_at) begin
    fail($sformatf({"%s in cycle %0d, expected %0d: %s of row 1 %0d, ACT of row 2 %0d, %s %0d, point %0d, ",
                    "TIMING2 write %0d"},
                   event_name, seen, expect_at, stale_name, stale, act, column_name, column, point, access));
  end
  $display("%s", $sformatf({"%s of row 1 %0d, ACT of row 2 %0d, %s %0d, TIMING2 write %0d, point %0d, ",
                            "%s %0d, expected %0d"},
                           stale_name, stale, act, column_name, column, access, point, event_name, seen,
                           expect_at));
  finish();
endtask
