.. ============================================================================
.. test_plan.rst : command scheduler test plan and cover points
.. ============================================================================

================================
Command scheduler test plan
================================

1. Verification
===============

``crn_sched`` is verified in simulation by self-checking tests on fixed
seeds, with assertions on. The top-level testbench (``crn_sched_tb``) drives
the scheduler through bus-functional models of the front end, the refresh
engine with its power manager, and the APB4 master, and judges every port in
every cycle with three independent models written from the *Command scheduler
interface specification*: a transaction-level reference model, a DRAM model
and the front-end model's own checks. Section numbers in this plan are those
of that specification.

Two unit testbenches cover what the top level reaches too rarely or cannot
observe. The queue-with-pick bench (``crn_sched_pick_tb``) runs the hazard,
queue and pick RTL against a cycle-level model of the rest of the block and
compares both picks in every cycle. The register header bench
(``crn_sched_regs_header_tb``) runs the register unit alone against the
register map of the specification and the software header. The system test
connects the scheduler to both builds of the Cornet-RFM engine.

Bound checker modules in ``dv/sched/sva`` hold 148 ``assert property``
statements and 4 cover points. The top-level testbench and the system test
bind all eight checkers. The queue-with-pick bench binds the queue and pick
checkers only, because the hazard checker binds into the top level. A checker
is named in this plan by the unit it is bound to, for example the issue
checker (``crn_sched_issue_sva``), and the top checker is ``crn_sched_sva``.

The make targets are listed below.

=======================  ===================================================================
Target                   Runs
=======================  ===================================================================
``make test-sched``      every line of ``dv/sched/tests/list.txt``: the top-level tests,
                         the queue-with-pick unit tests and the register header test
``make coverage-sched``  the same list, built once with line, branch and cover-point
                         coverage, then the report of section 5. A failed test fails the
                         target
``make test-sys``        every line of ``dv/sys/tests/list.txt``, the system tests of the
                         engine's base and tracker builds with the scheduler
``make mutants-sched``   the deliberate test bugs of ``dv/sched/mutants/table.tsv``, each
                         on a copy of the RTL against the test named in its row
``make model``           the two Murphi models, outside CI
=======================  ===================================================================

A line of a test list names the testbench, the test and its seed. The
scheduler's known-issues list (``dv/sched/tests/known_issues.txt``) holds no
test.

1.1 Checkers of the top-level testbench
---------------------------------------

The checkers of the top-level testbench judge the following. A failed check
ends the test at once.

========================  ======================================================================
Checker                   Judges
========================  ======================================================================
reference model           Every accepted request completed once, by its own column command
                          or drop. Column commands only to a row hit of the pick cycle, only
                          for eligible entries and in the mode given by the rules of section
                          6.7. No older ready eligible hit passed over, and no other rank
                          taken while the oldest hit waits only for tRTRS. Auto-precharge
                          chosen by the page policy. Every ACT caused by an eligible queued
                          request, no PRE held back by an eligible hit, page-timeout PREs
                          only after PAGE_TIMEOUT, and the row slot's FR-FCFS order. A VRR's
                          closing PRE in exactly cycle *h* + TRAS. Only the start PREab to
                          an unknown rank, and not before START_WAIT. ``rd_ready`` and
                          ``wr_ready`` in every cycle, drops in the cycle after the
                          handshake with their tags, every ready and valid output low in
                          reset and in the first cycle after it, the PSLVERR outcome of
                          every APB access, STATUS reads.
DRAM model                Every timing rule of section 5.3 with the register values in
                          force, the bank state rules of section 5.4, the auto-precharge
                          point of section 5.5, the engine's windows, read data against the
                          last write accepted before the read, ``rank_closed`` in every
                          cycle in both directions, no command to a rank in self-refresh or
                          inside an all-bank window, encodings of the row slot and of each
                          handshake command, the ACT monitor, and no bank on both slots in
                          one cycle. It also counts every event of the counters of section
                          13.5.
front-end model           ``pending_banks`` in every cycle, each drop for a request to a
                          disabled rank, column commands only for outstanding tags and to
                          the row of the request, requests held stable until their
                          handshake.
maintenance model         Every urgent request handshaken within T_URGENT_MAX cycles
                          (waived for START_WAIT + 64 cycles after a scheduler reset). As
                          the engine's side of the port it drives the windows on
                          ``blocked``, and as the power manager it enters self-refresh
                          only on ``rank_closed``.
end of test               Every counter against the DRAM model's count at a quiet point,
                          ERR_STATUS against the errors that the models saw, STATUS idle
                          with both queues empty, no request outstanding.
========================  ======================================================================

The reference model keeps two views of eligibility and mode where the ports
alone cannot decide them, for example in the cycle a ``blocked`` bit rises. A
decision on which the two views disagree is counted as undecided and not
flagged. Row commands close to a maintenance request are left out of the
row-order check. In the random runs of section 5 no column-order or mode
decision was undecided, at most 10 of about 10,000 row-order decisions per run
were, and 58 to 500 row commands per run were left to the maintenance checks.

1.2 Unit testbenches and system test
------------------------------------

The queue-with-pick bench holds the queues, the hazard unit and the pick. Its
model of the bank table, the issue stage and the maintenance unit is written
from the specification. In every cycle it compares the row and column picks,
each allocation (dependencies, row state, free entry), the mode and both
occupancies with the model, and checks its own bank rules. Its random tests
draw every timing value between 2 and 12 cycles, while the top level keeps
the reset values.
The counters that its tests require (``cov_*``) are testbench variables, not
cover points.

The register header bench checks the software header ``sw/crn_sched_regs.h``
against the register map as typed from the specification, then drives the
register unit through every field, bound, byte strobe, lock, error cause and
counter event, with the reset and the first cycle after it.

The system test runs the scheduler with the engine in all-bank and per-bank
modes, with rate switches, self-refresh, resets of each block and the VRR
reservation at the ceiling. The scheduler's reference, DRAM and front-end
models and every assertion of both blocks are bound. Before traffic it checks
that the programmed timing meets the pairing rule of section 7.6.

1.3 Murphi models
-----------------

The ordering model and the pipeline model (*Murphi models of the command
scheduler*, sections 1 to 7) check the order of section 3.3, the modes of
section 6.7, the maintenance handshake and the pick and issue pipeline at one
rank and two-cycle timing. Their cuts are listed in that document and in
section 15.2 of the specification. Each counterexample has a test (section
3.4).

2. Features and rules
=====================

2.1 Sections 1 to 11
--------------------

Each section of the specification is exercised by the tests and judged by
the checkers below. "Every test" means that the checker runs in every
top-level test. A test of the queue-with-pick bench is named with the prefix
"pick unit", and one of the system test with "system".

=======  ==================================  ==============================================  ==========================================
Section  Feature or rule                     Tests                                           Judged by
=======  ==================================  ==============================================  ==========================================
1.4      two slots, two commands a cycle     every test, perf_random_read                    DRAM model, ``a_slots_other_banks`` (issue
                                                                                             and top checkers)
2        outputs known while valid           every test                                      ``a_known_controls``, ``a_known_row``,
                                                                                             ``a_known_col``
3.1      request handshake, ready            full_queues, reg_write_traffic (EN cleared      reference model in every cycle, queue
                                             under traffic), every test                      checker
3.2      drops                               s6_double_drop, rand_ranks                      front-end model, reference model,
                                                                                             ``a_rd_drop_after_hs``
3.3      order between requests              meet_rd_wr_same_addr, meet_dep_issue_cycle,     reference model, DRAM model's read data,
                                             dep_chain, s1_aged_write_dep, pick unit         hazard checker, ordering model
                                             dep_chain, meet_rd_wr_same_addr and
                                             meet_dep_issue_cycle
3.4      completion once                     every test                                      reference model, front-end model
4.1-4.2  slot encodings                      every test                                      DRAM model
4.3      ACT monitor, pending banks          every test                                      DRAM model, front-end model,
                                                                                             ``a_monitor_*``
5.1-5.2  device model values                 regs_access, header unit                        APB model, header bench
5.3      timing rules                        every test, perf_hit_spread,                    DRAM model, and the bank rules of the pick
                                             perf_hit_one_group, s3_refsb_then_act,          unit
                                             reg_write_traffic (slower values), pick unit
                                             random tests (values 2 to 12),
                                             rep_pre_closed_trp, rep_presb_closed_trp,
                                             rep_pre_closed_maint
5.4      bank state rules                    every test                                      DRAM model, bank table checker
5.5      auto-precharge point                ap_after_write, s2_rda_then_refresh,            DRAM model
                                             rand_close, rep_ap_exact, rep_ap_after_act,
                                             rep_ap_after_act_twr, rep_ap_after_act_ref,
                                             rep_ap_after_act_ref_twr
5.6      timing register changes             reg_write_traffic, written while idle (section  DRAM model, APB model
                                             6), rep_ap_trtp_write, rep_ap_twr_write,
                                             rep_ap_tras_write
6.1      row state                           every test, pick unit (every allocation)        reference model, pick unit compare
6.2-6.3  readiness, eligibility              s1_aged_write_dep, s1_stopped_rank_write, pick  reference model, pick unit compare,
                                             unit s1_aged_write_dep, s1_stopped_rank_write   ordering model
                                             and rank_stop_preab
6.4      column pick, tRTRS rule             perf_hit_spread, perf_hit_one_group, random     reference model, pick checker
                                             tests, pick unit random tests
6.5      row pick priority                   random tests, pick unit rank_stop_preab and     reference model, ``a_maint_first``,
                                             rand_ranks                                      ``a_queue_order``, pick unit compare
6.6      hit cap                             meet_col_pre_bank, mode_read_starve, pick unit  reference model, ``a_hit_cap``
                                             hit_cap and c1_read_starvation
6.7      read and write modes                mode_switch, mode_read_starve,                  reference model, ``a_mode``, pick unit
                                             s1_aged_write_dep, pick unit mode_switch        compare, ordering model
                                             (every cause of each change) and
                                             c1_read_starvation
6.8      page policies, page timeout         rand_open, rand_close, perf_random_read, pick   reference model, pick unit compare
                                             unit page_timeout
6.9      masks and late kill                 pick unit masks, late_kill_seen, random tests,  DRAM model, issue checker, pick unit
                                             system mmt_commit and late_kill                 compare, pipeline model, reference
                                                                                             model (late kills seen at the ports)
7.1      maintenance encoding                s3_refsb_then_act, maint_withdraw, rand_maint   DRAM model
7.2      defer, hold, preparation            meet_act_maint_bank, maint_withdraw,            reference model (holds through
                                             rand_maint                                      eligibility), DRAM model, maintenance
                                                                                             checker
7.3      handshake compare                   meet_urgent_replace_hs, maint_withdraw          DRAM model, maintenance model,
                                                                                             ``a_ready_live_equal``
7.4      replacement, withdrawal             meet_urgent_replace_hs, maint_withdraw,         maintenance model, issue checker
                                             rand_maint
7.5      VRR                                 s4_vrr_blocked_bank, meet_act_maint_bank,       reference model, DRAM model
                                             rand_maint, system vrr_ceiling
7.6      pairing with the engine             system tests                                    system testbench, before traffic
7.7      urgent budget                       urgent_budget, every test with urgent           maintenance model (48 cycles)
                                             maintenance
8        rank stop, ``rank_closed``          rank_closed_stop, rank_closed_passed_over,      DRAM model in every cycle, ``a_closed_*``,
                                             s1_stopped_rank_write, s5_reset_rank_stopped,   the tests themselves (first cycle)
                                             rand_maint, pick unit rank_stop_preab
9        reset, unknown ranks, start PREab   reset_first_cycle, reset_mid_traffic,           reference model, DRAM model, top checker,
                                             s5_reset_after_refab, s5_reset_rank_stopped,    pick unit compare
                                             pick unit rank_unknown_start, system
                                             reset_sched
10       pipeline latencies                  latency_idle, meet_urgent_replace_hs,           the tests themselves, reference model
                                             ap_after_write, s3_refsb_then_act,              (ready), DRAM model (``rank_closed``)
                                             perf_hit_spread, perf_hit_one_group
11       wait bound                          bound_read_stream, bound_hit_cap,               the tests' wait monitor (every request)
                                             bound_write_aged, perf_write_heavy,
                                             mode_read_starve (read bound),
                                             maint_refresh_train (progress after a window)
=======  ==================================  ==============================================  ==========================================

2.2 Ordering where requests meet
--------------------------------

The outcomes M1 to M29 of section 12 are exercised as follows. Where a test
only makes the meeting likely, the row says that it is not counted.

=====  ==========================================================================================================
Case   Test and checker
=====  ==========================================================================================================
M1     meet_rd_wr_same_addr (12 pairs, order required), pick unit meet_rd_wr_same_addr, reference model
M2     meet_dep_issue_cycle (40 acceptances required), pick unit meet_dep_issue_cycle, reference model
M3     pick unit meet_dep_issue_cycle (write accepted in the read's pick cycle, required)
M4     dep_chain, pick unit dep_chain. Either order passes, so only completion and data are judged
M5     DRAM model and ``a_slots_other_banks`` in every test. No test counts a pick in which both were ready
M6     every test, cover point c_both_slots
M7     pick unit, every allocation compared with its model
M8     pick unit rand_close (counted and required)
M9     random tests only, not counted
M10    meet_act_maint_bank (30 handshakes with queued requests to a target bank required)
M11    rand_maint, meet_act_maint_bank, DRAM model's tRRD and tFAW. Not counted
M12    rand_maint, reference model's VRR closing PRE check. Not counted
M13    meet_urgent_replace_hs (two replacements in the handshake cycle required), c_stale_handshake
M14    maint_withdraw (4 withdrawals in the handshake cycle required)
M15    rand_maint (a request turned urgent required)
M16    late_kill_seen (exact cycles), c_kill, random tests, pick unit masks, system mmt_commit and late_kill
M17    s4_vrr_blocked_bank, rand_maint, c_vrr_blocked
M18    rand_maint rank stops, DRAM model. Not counted
M19    pick unit rank_stop_preab
M20    s6_double_drop, header unit (capture of the read drop)
M21    reg_write_traffic, reference model's mode rules. Not counted
M22    reg_write_traffic (EN cleared under traffic). The handshake cycle itself is not counted
M23    reg_write_traffic (refused writes under traffic), header unit (setup-phase queue counts)
M24    full_queues, reference model's ready check
M25    reset_first_cycle, reset_mid_traffic, system reset_sched. Not counted
M26    pick unit rank_unknown_start (exact cycles). The top level starts two ranks in most tests but does not
       check their order
M27    pick unit page_timeout (two timeouts ready together, required)
M28    header unit
M29    header unit
=====  ==========================================================================================================

2.3 Registers and errors
------------------------

Sections 13 and 14 are exercised as follows.

========  ==========================================  ================================================================
Section   Rule                                        Tests
========  ==========================================  ================================================================
13.1      access rules, wait state after reset        regs_access, reset_first_cycle, s5_reset_after_refab, header unit
13.2-3    map, fields, reset values, reserved bits    regs_access, header unit
13.4      W1 to W9                                    regs_access, reg_write_traffic, header unit
13.5      counters                                    end-of-test compare in every top-level test, header unit
14        errors, capture, ``irq``                    s6_double_drop, end-of-test compare, header unit (every cause,
                                                      M28, M29, reset)
========  ==========================================  ================================================================

3. Directed tests
=================

3.1 Top-level tests
-------------------

Every top-level test runs with seed 1. The purpose and the case that each
test requires are given below. A test fails when its case did not occur, in
addition to every check of section 1.1.

========================  ==========================================================================================
Test                      Purpose and required case
========================  ==========================================================================================
s1_aged_write_dep         finding S1: an aged write miss goes while the write to a read's address waits, in 4 banks
s1_stopped_rank_write     finding S1, stopped-rank form: 48 reads served while an aged write waits on a stopped rank
s2_rda_then_refresh       finding S2: REFab, RFMab and VRR right behind an auto-precharge point (4 of 6 required)
s3_refsb_then_act         finding S3: an ACT to another set held tREFSBRD after a REFsb or RFMsb (5 of 6 within
                          3 cycles of the rule)
s4_vrr_blocked_bank       finding S4: 8 VRRs handshaken while their bank is blocked, hits and misses queued
s5_reset_after_refab      finding S5: reset in the cycle after a REFab, start PREab after its window, requests and
                          an APB read in the first cycle after reset
s5_reset_rank_stopped     finding S5: reset with a rank in self-refresh, no command to it until its stop falls
s6_double_drop            finding S6: a read and a write dropped together, ERR_STATUS, ERR_CAPTURE and ``irq``
meet_rd_wr_same_addr      M1: a read and a write to one address accepted together, the write first
meet_dep_issue_cycle      M2: 40 requests accepted in the issue cycle of an older one to their address
meet_col_pre_bank         PREs issued in the first cycle that tRTP or tWR allows after a column command to their
                          bank, at HIT_CAP 2 (20 required). See section 6 for what it leaves out of M5
meet_act_maint_bank       M10: 30 maintenance handshakes to banks with queued requests, 10 of them VRRs
meet_urgent_replace_hs    M13: handshake two cycles after a request is shown, and an urgent replacement 1 to 5
                          cycles later, twice in the handshake cycle
reset_first_cycle         three resets under traffic with requests, a REFab and an APB read in the first cycle
reset_mid_traffic         three resets of 1 to 6 cycles with 5 or more requests queued, 15 discarded
full_queues               both queues full behind blocked banks, requests held off, STATUS counts
dep_chain                 60 queued entries, each pair waiting on the one before, released together
mode_switch               STATUS shows both modes, then WR_HIGH 1 gives 40 turnarounds
reg_write_traffic         30 policy writes under traffic read back, locked writes refused, EN cleared under
                          traffic, slower timing values written while idle and run under traffic
regs_access               reset values, refused and unaligned accesses, reserved bits, strobes, ranges, locks
perf_hit_spread           read and write hit streams over 8 bank groups spaced exactly tCCD_S
perf_hit_one_group        the same in one bank group, spaced exactly tCCD_L and tCCD_L_WR
perf_random_read          random reads over 32 banks in adaptive close at 85 % or more of min(1 / TCCD_S,
                          4 / TFAW) per cycle
latency_idle              ACT of a closed-bank read and RD of a hit in 1 to 3 cycles after acceptance
urgent_budget             100 urgent handshakes under traffic on two ranks, longest wait reported
ap_after_write            WR then RDA: the next ACT at most one cycle after TWR + TRP from the WR
mode_read_starve          counterexample C1: a read under a write stream at three policies, within RD_AGE_MAX +
                          2 ((WR_MIN + 2) *P* + 2)
maint_withdraw            counterexample C2: 12 requests withdrawn (after their precharge, deferred, in the
                          handshake cycle), nothing issued for them, queued requests complete
maint_refresh_train       counterexample C3: a write held through 6 back-to-back REFabs, then done within *P* + 2
                          cycles of each window end
bound_read_stream         section 11.4: reads to four rows of one bank behind a write stream that keeps WR_HIGH
                          met, at three register sets. Every wait within its bound, reads passed by other reads
                          and waits past RD_AGE_MAX required
bound_hit_cap             section 11.3: a read hit stream, writes and read misses on one bank at three register
                          sets. Every wait within its bound, lapses at the hit cap required
bound_write_aged          section 11.5: rare writes under a read stream at three register sets. Every wait within
                          its bound, 3 writes past WR_AGE_MAX and write occupancy below WR_HIGH required
perf_write_heavy          a write stream that keeps the write queue full, reads at 300 per 1,000 cycles, at two
                          register sets. Every read within its bound and compared, the read share reported
rank_closed_stop          section 8: ``rank_closed`` first high in the cycle after the stop of an idle rank, TRP
                          after the PREab of an open bank (PREab in the second cycle of the stop), two cycles
                          after a maintenance handshake, and low from the cycle after the stop falls
rank_closed_passed_over   section 8: ``rank_closed`` first high in the cycle after the stop while a queued write
                          to a closed bank of the rank is passed over by the pick of the stop's first cycle
late_kill_seen            M16 and section 10: an ACT dropped by a ``blocked`` bit high in its issue cycle alone
                          goes three cycles later, and the reference model counts each late kill
rep_pre_closed_trp        section 5.3: an ACT to a bank closed long before waits TRP from a PREab covering it
                          (rank stop, withdrawn urgent REFab)
rep_presb_closed_trp      the same after a PREsb
rep_pre_closed_maint      a VRR or REFsb handshake waits TRP from a PREab or PREsb covering its closed bank
rep_ap_trtp_write         sections 5.5 and 5.6: TRTP, TWR or TRAS raised to 63 after an RDA or WRA moves its
rep_ap_twr_write          auto-precharge point, and an urgent REFab waits until max(A + TRAS, R + TRTP,
rep_ap_tras_write         W + TWR) + TRP
rep_ap_exact              TRP 2: the ACT after a WRA (W + TWR sets the point) and after an RDA (R + TRTP sets
                          it), and an urgent REFab after a WRA, each in exactly the first cycle the point and
                          TRP allow
rep_ap_after_act          an RDA closes row 1 and an ACT and a WRA serve row 2 of the same bank, then TRTP is
rep_ap_after_act_twr      raised to 63 (in the _twr forms a WRA, then ACT and RDA, then TWR 63). The command
rep_ap_after_act_ref      before the last ACT is left out of the point, so the ACT of a read to row 3, or in the
rep_ap_after_act_ref_twr  _ref forms an urgent REFab, comes in exactly the first cycle that the point and TRP
                          allow
========================  ==========================================================================================

3.2 Queue-with-pick unit tests
------------------------------

Every unit test runs with seed 1 and drains the queues at its end. Each
compares the picks with the bench's model in every cycle.

=====================  =====================================================================================
Test                   Purpose and required case
=====================  =====================================================================================
s1_aged_write_dep      finding S1: write mode by age, then the order W_miss, R0, W_hit
s1_stopped_rank_write  finding S1: no write mode for an aged write to a stopped rank, write mode left with
                       only that write queued
c1_read_starvation     counterexample C1: a read miss issued under a stream of aged writes
full_queues            both queues full, allocation in the cycle after a column command frees a place
dep_chain              every entry but one waiting, then the chain issued in order
meet_rd_wr_same_addr   M1 with an older write queued
meet_dep_issue_cycle   M3 and M2: a write accepted in the read's pick cycle waits, one in its issue cycle
                       does not
hit_cap                a miss's PRE held back by hits, then released when the hit cap runs out
page_timeout           four banks timed out, two ready together (M27), timeouts under traffic
rank_stop_preab        one PREab closes a stopped rank, a read to it waits (M19)
rank_unknown_start     start PREabs at *f* + START_WAIT and one cycle later (M26), a stopped rank after its
                       stop, a disabled rank only for a maintenance request
mode_switch            every cause of each mode change of section 6.7 counted and required
masks                  bank, rank, column and entry masks and a late kill counted and required
reset_mid_traffic      two resets under traffic and their start PREabs
=====================  =====================================================================================

3.3 Register header and system tests
------------------------------------

The register header test (``sched_regs_header``, seed 1) is described in
section 1.2. The system tests run with seed 1 on the builds named below.

==============  ===============  ==============================================================================
Test            Builds           Purpose and required case
==============  ===============  ==============================================================================
rand_ab         base, tracker    1 ms of random traffic in all-bank mode with low RAA thresholds, rate switches
                                 and self-refresh
rand_pb         base, tracker    the same in per-bank mode at the reset thresholds
reset_engine    base, tracker    the engine alone reset with a request waiting, then in a REFab window
reset_sched     base, tracker    the scheduler reset with a request waiting, then in the cycle after a REFab
                                 (finding S5), URGENT_LATE judged against the urgent waits
sr_full_credit  base             self-refresh requested with owed refresh at DUE_LEVEL, on one and two ranks
mmt_commit      base, tracker    RAA_MMT lowered below live counts, banks blocked while work is queued
late_kill       base             forced refreshes (FORCE_LEVEL 1) under traffic, a late kill seen at the ports
                                 required
vrr_ceiling     tracker          a VRR handshaken while the reservation blocks its bank (finding S4)
==============  ===============  ==============================================================================

3.4 Findings and counterexamples
--------------------------------

Each finding of the *Command scheduler design review* and each counterexample
of the models has the tests below.

======  =====================================================================================================
Case    Tests
======  =====================================================================================================
S1      s1_aged_write_dep, s1_stopped_rank_write, pick unit s1_aged_write_dep and s1_stopped_rank_write. The
        ordering model's planted fault o_s1 reproduces the hang. The design review also names a progress
        proof, which the project does not hold (section 6)
S2      s2_rda_then_refresh, rand_close, rand_maint, DRAM model's auto-precharge point
S3      s3_refsb_then_act, rand_maint, DRAM model's tREFSBRD rule
S4      s4_vrr_blocked_bank, rand_maint (a VRR to a held bank required), system vrr_ceiling
S5      s5_reset_after_refab, s5_reset_rank_stopped, reset_first_cycle, system reset_sched
S6      s6_double_drop
C1      mode_read_starve, pick unit c1_read_starvation, ordering model
C2      maint_withdraw
C3      maint_refresh_train
======  =====================================================================================================

4. Random tests
===============

The random tests and their seeds are listed below. The top-level tests run
14,000 cycles of traffic and then drain, and every check of section 1.1
applies. Each fails when its required case did not occur. The timing registers
keep their reset values in all of them.

===========  ======  ==========================================================  =====================================
Test         Seeds   Setting                                                     Required
===========  ======  ==========================================================  =====================================
rand_steady  1, 2    ranks 0 and 1, reset policy values, open page,              500 reads and 500 writes, hits,
                     maintenance at 8 per mille (20 % urgent)                    misses, conflicts, 10 handshakes
rand_bursty  1, 2    as rand_steady with random policy values and bursts of      as rand_steady
                     900 reads and 700 writes per mille
rand_open    1, 2    four ranks, reset policy values, 3 rows per bank            as rand_steady
rand_close   1, 2    ranks 0 and 1, random policy values, adaptive close         as rand_steady, maintenance right
                                                                                 after an auto-precharge point
rand_ranks   1, 2    random RANK_EN, requests to all four ranks, random page     as rand_steady, over 10 drops when
                     policy                                                      a rank is disabled
rand_maint   1, 2    four ranks, random refresh mode per rank, maintenance at    100 handshakes, a replacement, a
                     40 per mille (40 % urgent), VRR banks held, urgent          request turned urgent, a VRR to a
                     drain, rank stops at random 500-cycle marks                 held bank, 3 stops, a self-refresh
===========  ======  ==========================================================  =====================================

Random policy values are drawn as WR_HIGH 8 to 31, WR_LOW below it, WR_MIN 1
to 16, HIT_CAP 1 to 20, WR_AGE_MAX 50 to 1,049, PAGE_TIMEOUT 8 to 207,
MAINT_DEFER 0 to 127 and RD_AGE_MAX 20 to 1,019.

The queue-with-pick bench runs rand_open, rand_close, rand_maint and
rand_ranks with seeds 1 and 2, 8,000 cycles each. They draw every timing value
between 2 and 12 cycles and the policy values with HIT_CAP at least WR_MIN + 2,
and require ACTs, PREs, column commands, write mode and a late kill, plus the
case of each kind (auto-precharge and M8, page timeout, handshake with
precharge, VRR close and dropped handshake, stopped-rank PREab and the tRTRS
rule).

5. Coverage
===========

5.1 Measurement
---------------

``make coverage-sched`` builds the three testbenches of the test list with
Verilator's line, branch and user coverage, runs every line of the list once,
each run writing its own data file, and merges the data of the passing runs.
The control file ``dv/sched/coverage/coverage.vlt`` turns line and branch
points off in the testbench, the models and the checkers, so only
``rtl/sched/*.sv`` is counted. The top-level testbench, which elaborates every
RTL file, gives the points, and the two unit testbenches add their hits. The
target fails on a failed test, on a file or a total under 90 % of lines or of
branches, on an exclusion that matches no point, and on a cover point of
section 5.2 that was not hit. ``make coverage-sched-report`` repeats the
report on the data of the last run.

A cover point is an SVA ``cover property`` in a bound checker of
``dv/sched/sva``. It is hit when its property holds in at least one cycle of
one test. The queue and pick checkers bound in the queue-with-pick bench hold
no cover point. The system test is not part of the measurement.

The figures of sections 5.2 and 5.3 come from one run of ``make
coverage-sched`` with three jobs, in which all 64 tests passed. The run took
3,007 s of processor time (2,974 s user, 32 s system), of which the
top-level testbench's coverage build is the largest part. That run was made
on the RTL before the register unit was split and before the timing changes
of the maintenance unit, the queues and the issue stage, and with coverage
builds at -Os. Coverage builds are now compiled without optimization. On the
current RTL only the 48 top-level tests of the list were run with coverage,
in 887 s of processor time. 47 passed, and rank_closed_passed_over, in its
form before its setup was corrected, failed as a listed known issue and was
left out of the merge. The other 47 gave 99.8 % of lines (895 of 897) and
99.7 % of branches (337 of 338), every file above 90 %.

5.2 Points and hits
-------------------

All four cover points of ``dv/sched/sva`` are in ``crn_sched_issue_sva.sv`` and
all were hit. The count is the number of cycles in which the property held,
summed over the runs that hit it.

=================  ============================================  ======  ==================================================
Cover point        Event                                         Hits    Runs that hit it
=================  ============================================  ======  ==================================================
c_kill             a queued ACT dropped by the late kill         68      9 random runs: rand_maint 33 and 21, rand_close 4
                                                                         (seed 1), rand_bursty 3 and 1, rand_open 2 (seed
                                                                         1), rand_ranks 1 and 2, rand_steady 1 (seed 2). No
                                                                         directed test
c_stale_handshake  a handshake command dropped because the live  14      maint_withdraw 4, meet_urgent_replace_hs 4,
                   request differs                                       rand_maint 1 and 3, meet_act_maint_bank 1,
                                                                         rand_ranks 1 (seed 1)
c_vrr_blocked      a VRR handshaken while its bank is blocked    172     rand_maint 59 and 105, s4_vrr_blocked_bank 8
c_both_slots       row and column command in one cycle           49,176  26 runs, rand_maint seed 2 the most (4,261)
=================  ============================================  ======  ==================================================

Where two counts are given for one test, they are seeds 1 and 2.

5.3 Lines and branches
----------------------

The line and branch coverage of each RTL file is given below. The package and
the interfaces hold no process and carry no point.

===============================  ==============  =============
File                             Lines           Branches
===============================  ==============  =============
``crn_sched.sv``                 53 of 53        21 of 21
``crn_sched_bank_table.sv``      129 of 129      62 of 62
``crn_sched_hazard.sv``          15 of 15        13 of 13
``crn_sched_issue.sv``           63 of 63        10 of 10
``crn_sched_maint.sv``           140 of 142      60 of 61
``crn_sched_pick.sv``            99 of 99        53 of 53
``crn_sched_queue.sv``           145 of 145      43 of 43
``crn_sched_regs.sv``            249 of 249      82 of 82
total                            893 of 895      344 of 345
                                 (99.8 %)        (99.7 %)
===============================  ==============  =============

The top-level tests alone reach the same figures. The one branch not reached
is the decode of maintenance codes 5 to 7 in ``crn_sched_maint.sv`` (target
banks of an unknown code), with its two lines. The engine never presents
these codes (specification, section 7.1), so no legal stimulus reaches it.
It is left in the count and not excluded, because the exclusion file works on
whole source lines and the same line holds the VRR branch, which is reached.

5.4 Exclusions
--------------

``dv/sched/coverage/exclusions.txt`` holds no exclusion.

6. Not covered
==============

The following were found while mapping the tests to the specification. Each
is tested by no test, tested only in part, or reached only by chance in random
traffic and not counted.

* Timing values at the top level. Every top-level test runs at the reset
  values, except reg_write_traffic with one slower set. No test runs at
  TIMING_MIN or near 63, and no test pushes the urgent budget of section 7.7
  past T_URGENT_MAX with larger values. The maintenance model fails any late
  urgent request outside the START_WAIT + 64 cycles after a scheduler reset,
  so a passing top-level test can raise URGENT_LATE only there. The
  queue-with-pick bench draws small values, but without the bank table and
  issue stage.
* Timing register changes with commands in flight (section 5.6).
  reg_write_traffic writes the new values only after the block has issued
  nothing for PAGE_TIMEOUT + 12 cycles, so the rule of cycle *i* - 2 is not
  tested.
* Maintenance to a disabled rank at the top level. The maintenance model
  targets enabled ranks only, so MAINT_RANK_OFF is never raised there and the
  start PREab of a disabled rank for a maintenance request (section 9) is run
  only in the queue-with-pick bench, against its model of the maintenance
  unit. The error bit itself is tested in the register header bench.
* Repeated tags. Section 3.4 allows them, but the front-end model fails a
  second request with an outstanding tag, so no test presents one.
* Counter wrap at 2^32 (section 13.5).
* The wait bound counts L from above (openings of the request's row in
  which HIT_CAP column commands reached the bank), because the hit count is
  not seen at the ports. The bound tests run without maintenance, so the
  hold times of section 11.1 are not measured, and with no policy write
  during a wait. Younger reads that pass a read without limit (section 11.6)
  are not driven.
* M9, M11, M12, M18, M21, M22 and M25 occur, if at all, in random traffic
  and are not counted. For M5 no test counts a pick in which a column command
  and a PRE to one bank were both ready. meet_col_pre_bank counts PREs issued
  exactly tRTP or tWR after a column command, which is a different case.
* The order of two start PREabs at the top level (M26). Only the
  queue-with-pick bench checks it.
* STATUS under traffic. Only mode_switch reads it while requests flow, on one
  rank without maintenance.
* Several latencies of section 10 are not measured, among them the handshake
  three cycles after the previous one. latency_idle accepts 1 to 3 cycles
  where section 10 states 2, and 2 was measured.
* A late kill is seen at the ports only against the reference model's pick
  (an empty row slot where a queued entry's command was surely ready). A kill
  in a cycle in which the model's pick is not decided is not counted.
* Formal proof. No scheduler property is proved. The progress proof named by
  the design review for finding S1 does not exist in the project, and S1 rests
  on the tests of section 3.4 and the ordering model.
* Maintenance codes 5 to 7. Section 7.1 states that they are never
  handshaken, and no test presents one (section 5.3).
* Cover points in the queue, hazard, pick, maintenance, bank table, register
  and top-level checkers, which hold none. ``make coverage-sched`` is not yet
  part of CI, which runs ``make test-sched``.
