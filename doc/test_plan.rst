.. ============================================================================
.. test_plan.rst : Cornet-RFM test plan and cover points
.. ============================================================================

===========================
Cornet-RFM test plan
===========================

1. Verification
===============

The block is verified in simulation by self-checking tests on fixed seeds. The
top-level testbench drives the engine of each build through bus-functional
models of the APB4 master, the command scheduler and the DRAM ranks, and checks
it against a transaction-level reference model written from the interface
specification. A rank checker flags a refresh gap, a lost or duplicated credit
and any command that enters a blocked window. It also fails an RFM request
that first appears at the port in cycle *t* when the model's class-3
condition held for its rank in cycle *t* - 2 (interface specification,
section 6.5). The arbiter, guard, refresh
sequencer, activation accounting, tracker, tracker table pipeline and
register header have unit testbenches of their own. Bound checker modules hold the concurrent assertions
(``dv/sva``) and the cover points of this plan (``dv/cover``).

Every test in ``dv/tests/list.txt`` runs in CI. A line of the list names the
build (base, tracker or a unit testbench), the test and its seed. The 64 ms
window tests are in ``dv/tests/long.txt`` and run outside the coverage run.

1.1 Refresh directed tests
--------------------------

The following top-level tests aim at refresh cases of the interface
specification that random traffic reaches too rarely. Each runs on the base
build with seeds 1 and 2 and on the tracker build with seed 1. The reference
model and the rank checker run in every one of them, so each also checks the
balance and gap limits, the windows and the DRAM round (interface
specification, section 6.7).

======================  ==================================================  ====================================================
Test                    Stimulus                                            Checked
======================  ==================================================  ====================================================
per_bank_reads_2x       the traffic of per_bank_reads, in per-bank mode     at most 2 % of ACT requests find their bank blocked
                        at 2x on every rank for the whole run               by refresh, and no cycle has every bank of an
                                                                            ACTIVE per-bank rank blocked
pb_engine_reset         per-bank mode, random traffic and withholding       one wait state and the ID read for an APB access in
                        bursts, a reset of the engine alone after 0, 1, 2   the first cycle after reset, ACT_BLOCKED and
                        and 3 sets of a rank's DRAM round, an APB read and  ACT_RANK_OFF with their capture for the ACT, the
                        a lane-0 ACT in the first cycle after each reset    DRAM round kept over the reset, the start REFab of
                                                                            every rank before any REFsb, no set twice in a
                                                                            DRAM round, OWED and REF_COUNT against the model
mode_commit_cycle       two idle ranks, a commit to the other refresh       the commit pending during the longer wait, the load
                        mode while a refresh of the old mode waits at the   two or more cycles after its handshake, no REF or
                        port, handshaken in the commit write's cycle, in    RFM loaded in the load cycle or the next, no command
                        the cycle after, or after a longer wait, in both    of the old mode after the load, the first refresh
                        directions                                          of the new mode, no bank blocked outside a window,
                                                                            the engine's and the DRAM's rounds equal
postpone_max_commit     a commit to POSTPONE_MAX 2 and FORCE_LEVEL 4 while  LATE_REFRESH on ``irq`` in the third cycle after
                        one rank's balance is 9 and the other rank's        the load and not in the second, its capture, an
                        request waits at the port, in all-bank and in       urgent REFab or REFsb of the rank in place of the
                        per-bank mode                                       waiting request, the balance back under the limit
======================  ==================================================  ====================================================

1.2 Repair tests
----------------

The following tests hold cases in which an earlier revision broke a rule of
the interface specification or stopped on a checker with legal input. Each
runs on the base build with seed 1, and those marked (T) also on the tracker
build. The unit tests ``refresh_age_floor`` (refresh sequencer, forcing by age
below the pull-in floor in both modes) and ``arbiter_rfm_forced`` (arbiter,
no RFM loaded for a forced rank) hold the same rules at the units' ports.

========================  ================================================  ==================================================
Test                      Stimulus                                          Checked
========================  ================================================  ==================================================
rep_settle_load_sr (T)    all-bank, a pulled-in rank whose ``sr_req`` is    no request of the rank from the cycle ``sr_ack``
                          seen -2 to +2 cycles around a pull-in slot        rises until it is ACTIVE again (3.3, 7.3)
rep_settle_load_pb        the same in per-bank mode at 2x                   no REFsb with ``sr_ack`` high, and the engine's
                                                                            round equal to the DRAM's (6.7)
rep_settle_load_disable   RANK_EN cleared around a pull-in slot             no request to a DISABLED rank (3.3, 7.2)
(T)
rep_commit_force_level    a commit lowering FORCE_LEVEL to 2 at balance 3   drained in *L* + 2, forced REFab shown in *L* + 3
                                                                            (4.3, 6.2, 8.1)
rep_commit_pullin_class   a commit lowering PULLIN_MAX to 1 at balance -4   no pull-in candidate or request after the load
(T)                       as a pull-in becomes allowed                      (6.3, 8.1)
rep_pullin_zero (T)       CREDIT writes with PULLIN_MAX 0                   PSLVERR and CREDIT unchanged (8.3)
rep_credit_rule (T)       writes on both sides of every edge of the         PSLVERR exactly where the refresh rule is broken,
                          refresh rule                                      with a read-back after each (8.3)
rep_req_reset_gate (T)    ``rst_n`` falls while a request waits and         ``req_valid`` low in every cycle with ``rst_n``
                          ``req_ready`` is high                             low (3.2)
rep_commit_trefi_low      a commit lowering TREFI below two ranks'          the old TREFI in force through *L* + *H*, one slot
                          accumulators                                      and the restart in *L* + *H* + 1, OWED against the
                                                                            model on both sides of it, no slot lost (6.1)
rep_commit_mode_forced    a commit to all-bank mode loading while a         the load taken, the forced refresh a REFab (6.7,
                          per-bank rank is forced                           8.1)
rep_commit_pullin_low     a commit lowering PULLIN_MAX while the balance    no error, the balance never falls below where it
                          is at -16                                         was while it is below the new limit (6.2, 8.1)
rep_pb_rfm_hold (T)       four per-bank ranks at 2x, TRFC_SB 2, TRFM_SB     balance within 16 and every age within 20, no
                          1,023, TREFI 3,088.0 (the rule's least), RAA_IMT  LATE_REFRESH, OWED and REF_COUNT against the
                          1, 0.3 ACTs a cycle, no bank pending, req_ready   model, no RFM of a forced rank, TREFI one step
                          high                                              lower refused (6.2, 6.5, 8.3)
rep_pb_rfm_hold_875 (T)   the same with TRFM_SB 875                         the same
rep_rule_edge_pb (T)      four per-bank ranks at 2x, reset windows, TREFI   the same, with forced REFsbs, class-2 RFMsbs and
                          3,576.0, an RFM always waiting, class-2 RFMs      48-cycle urgent waits seen (6.6, 8.3)
                          from RAA_MMT 24, urgent requests taken in their
                          48th urgent cycle
rep_age_floor_hold (T)    a per-bank rank ends a round at -2 with ages 5,   no request while owed - 4 < -4, a forced REFab
                          4, 3, 0 and loads PULLIN_MAX 1, FORCE_LEVEL 1     within 8 cycles of balance 0, no error (6.2, 6.3)
                          and all-bank mode
rep_age_floor_gap (T)     an all-bank rank at -16 with ages 0 loads         a REFab below the floor only at an age of 8, the
                          POSTPONE_MAX 2, PULLIN_MAX 1, FORCE_LEVEL 1       balance below -4 with no error, every age within
                                                                            12 (6.2, 6.3)
credit_trefi_drop (T)     four all-bank ranks with accumulators near TREFI  the near slot earned at the old TREFI, one slot in
                          0xFFFFFF load TREFI 0x030400, urgent requests     *L* + *H* + 1 on every rank, OWED against the
                          taken in their 48th cycle                         model on both sides of it, balance and ages within
                                                                            their limits, no error, no slot lost (6.1, 6.2)
credit_trefi_drop_pb (T)  the same in per-bank mode, to 0x0C1000            the same, with no slot at the end of the hold (the
                                                                            accumulator is below 0x0C1000 there), each forced
                                                                            REFsb on the open set of the largest age (6.1,
                                                                            6.4)
credit_trefi_drop_mode    per-bank ages 2, 3, 0, 1, to all-bank mode at     the hold ending at the second load's end with
(T)                       0x030400, back to per-bank mode at 0x0C1000       0xFFFFFF in force, one slot then, OWED on both
                          inside the hold of the first load                 sides of it, each forced REFsb on the open set of
                                                                            the largest age, no error (6.1, 6.4)
rep_trefi_round_trip (T)  one all-bank rank at 2x, every bank pending, set  no slot earned early, OWED against the model
                          R (TREFI 0xFFFFFF, TRFC_AB 1,023) from the        inside each hold and on both sides of its end,
                          start, set D (windows of 2 and 8, TREFI 784.0)    balance and ages within their limits, no slot
                          committed three times, each inside the window of  lost, no error (6.1, 6.2, 8.3)
                          a REFab under R, first with the due REFab taken
                          at the commit and the accumulator 56 cycles
                          short of its slot, then right after a forced
                          REFab, R committed back 100 cycles after each
                          load, urgent requests taken in their 48th cycle
rep_trefi_round_trip_pb   one per-bank rank at 2x, every bank pending, set  one slot with a restart at the end of each hold,
(T)                       R (TREFI 0xFFFFFF, TRFC_SB 1,023) and set D       OWED against the model on both sides of it,
                          (TREFI 3,088.0) committed in turn six times, D    balance and ages within their limits, no slot
                          inside the window of the REFsb that ends a        lost, no error (6.1, 6.2, 8.3)
                          round, that REFsb taken with ready high
credit_commit_storm (T)   four ranks for 300,000 cycles, random legal sets  OWED against the model, no slot lost, each balance
                          of both modes committed after refresh handshakes  at most 4 * POSTPONE_MAX + 8 and each age at most
                          and inside long windows, light traffic, random    4 * POSTPONE_MAX + 12, a hard limit passed only
                          rates, pending masks and self-refresh, urgent     after the slot of a hold's end (6.1, 6.2)
                          requests taken late, seeds 1 and 2
credit_clamp_urgent_late  four all-bank ranks at 2x, windows of 2 cycles,   URGENT_LATE and LATE_REFRESH with their captures,
(T)                       TREFI 772.0 (the rule's least), every bank        balance and ages at 127 in the cycles that the
                          pending, no request taken, the urgent ones        accumulator gives, OWED 0x7F over APB while slots
                          included, until every rank has lost 8 slots at    are lost, slots lost only at 127, the ranks back
                          127, then requests taken again                    within their limits, OWED against the model
                                                                            (6.2, 9)
========================  ================================================  ==================================================

2. Coverage
===========

2.1 Measurement
---------------

``make coverage`` builds each testbench with line and user coverage, runs the
test list once and reports. The same runs give the pass or fail of every test,
so the coverage run can stand in for ``make test``. ``make coverage-report``
reports again on the data of an earlier run.

The figures are counted per shipped build over the files of its RTL list
(``rtl/base.f`` or ``rtl/tracker.f``), never over the testbench. The counted
points are those that the build's top-level testbench elaborates. A point
counts as hit when a top-level test of that build or a unit test executes it.
Points are merged by source location, so the four instances of a per-rank unit
share one set of points.

The two figures are defined as follows.

============  ====================================================================
Figure        Counted item
============  ====================================================================
Lines         a source line of a statement block, hit when its block runs
Branches      an arm of an ``if``, ``case`` or ``?:``, including an implied
              ``else``, hit when the arm is taken
============  ====================================================================

The target is 90 % of lines and 90 % of branches for each build, and every
cover point of section 3 hit. The target fails when a figure is under 90 %, a
cover point is not hit, a data file is missing or a line of a data file cannot
be read. Each exclusion is a line of ``dv/coverage/exclusions.txt`` with its
reason, and the report applies it.

2.2 Cover points
----------------

Each cover point is an SVA ``cover property`` in a checker module bound to the
unit it observes. A point is hit when its property holds in at least one cycle
of one test in the list. The test named in the tables below hit the point in
the coverage run of section 5, as read from that test's own data file. Other
tests can hit it too. A test of the tracker unit bench is named with the
prefix "tracker unit", and one of the table pipeline bench with "pipe unit".

3. Cover points
===============

3.1 Corner cases of the requirements
------------------------------------

The corner cases named by the requirements are covered by the following points.

================================  ==================================================================  ========================
Cover point                       Event                                                               Test
================================  ==================================================================  ========================
c_rate_switch_forced              rate change applied in the cycle whose slot makes the rank forced   rate_switch_forced
c_sr_full_credit                  ``sr_req`` seen by an ACTIVE rank with ``owed`` at FORCE_LEVEL      sr_full_credit
c_trk_overflow_decoy              a new row takes an entry of a full table                            hot_rows
c_reg_write_inflight              shadow register written while a refresh window is open              reg_write_inflight
c_commit_in_window                commit loads into a rank whose refresh window is open               reg_write_inflight
c_reset_under_traffic             first reset cycle with ACTs on the lanes and a rank ACTIVE          reset_traffic
================================  ==================================================================  ========================

3.2 Design review cases
-----------------------

Each row of both tables of the design review has a point that is hit in the
cycle in which its failing case occurs.

================================  ==================================================================  ========================
Cover point                       Event                                                               Test
================================  ==================================================================  ========================
c_dr1_vrr_withheld                pending mitigation of a bank whose ``vrr_ok`` is low                dr1_vrr_ceiling
c_dr2_refab_then_rfm              forced REFab handshaken with ready high, class-2 RFM of the rank    dr2_back_to_back
c_dr3_pb_set_window               REFsb free of windows held back by another set's window             dr3_pb_backlog
c_dr4_settle_promote              non-urgent request waiting as its rank starts SETTLING              dr4_sr_withheld
c_dr5_reentry_wait                ``sr_req`` high on an ACTIVE rank before 4 slots since its exit     dr5_sr_abort
c_dr6_reset_in_window             first reset cycle with a window open                                dr6_reset_mid_ref
c_dr7_full_table_mitigation       periodic mitigation of a full table                                 vrr_overhead
c_dr8_four_forced_pb              all four ranks forced at once in per-bank mode                      dr8_four_rank_2x
c_dr9_trefi_3750                  slot earned at TREFI = 3,750.0                                      cov_trefi_3750
c_dr10_spacing                    ACT closer than TRK_ACT_SPACING to the previous one of its bank     act_errors
c_dr11_pb_pullin_refused          per-bank pull-in refused by the sets left in the round              dr11_idle_sr_pb
c_dr12_above_ceiling              count of an ACTIVE rank above RAA_MMT after a commit                dr12_ceiling_commit
c_rv1_refab_replaces_rfmab        waiting class-1 RFMab replaced by a forced REFab                    rv1_forced_replaces_rfm
c_rv2_just_below                  mitigation while the activated entry is one count below the top     hot_rows
c_rv3_enable_in_sr                DISABLED rank enabled while its ``sr_ack`` is high                  rv3_reset_in_sr
c_rv4_age_forced                  rank forced by a set's age with ``owed`` below FORCE_LEVEL          rv4_pullin_then_postpone
c_rv5_vrr_entered                 VRR activation written into the table                               hot_rows
c_rv6_reservation_blocks          the reserved count alone takes a waiting VRR's bank to RAA_MMT      dr1_vrr_ceiling
================================  ==================================================================  ========================

Row L4 of the later findings and the per-bank postponement of the interface
specification (section 6.4) have the following points.

================================  ==================================================================  ========================
Cover point                       Event                                                               Test
================================  ==================================================================  ========================
c_l4_start_refab_pb               start REFab of a per-bank rank counted after a conservative start   per_bank_reads
c_pb_due_postponed                due REFsb held back below DUE_LEVEL, every open set pending         per_bank_reads
================================  ==================================================================  ========================

The hold of a commit load (interface specification, section 6.1) has the
following points.

================================  ==================================================================  ========================
Cover point                       Event                                                               Test
================================  ==================================================================  ========================
c_hold_lengthened                 load during a hold that moves the hold's end later                  credit_commit_storm
c_hold_raised                     load during a hold that raises TREFI                                credit_commit_storm
c_hold_surplus                    accumulator left above a lower TREFI earns once and restarts        rep_trefi_round_trip_pb
================================  ==================================================================  ========================

3.3 Rank states
---------------

Every transition of the rank life cycle (interface specification, section 7)
has a point.

================================  ==================================================================  ========================
Cover point                       Event                                                               Test
================================  ==================================================================  ========================
c_rank_disabled_opening           RANK_EN set with ``sr_ack`` low                                     deadline_ab
c_rank_disabled_self_refresh      RANK_EN set with ``sr_ack`` high                                    rv3_reset_in_sr
c_rank_opening_disabled           RANK_EN cleared in OPENING                                          cov_rank_life
c_rank_opening_active             OPENING ends                                                        deadline_ab
c_rank_active_settling_sr         ``sr_req`` seen, re-entry allowed                                   sr_full_credit
c_rank_active_settling_disable    RANK_EN cleared in ACTIVE                                           dr4_sr_withheld
c_rank_settling_active            entry aborted                                                       dr5_sr_abort
c_rank_settling_self_refresh      settled with the rank enabled                                       sr_full_credit
c_rank_settling_disabled          settled after a disable                                             dr4_sr_withheld
c_rank_self_refresh_active        exit to ACTIVE                                                      sr_full_credit
c_rank_self_refresh_opening       exit of a rank that entered from DISABLED                           rv3_reset_in_sr
c_rank_self_refresh_disabled      exit with RANK_EN cleared                                           cov_rank_life
================================  ==================================================================  ========================

3.4 Commands by rate and refresh mode
-------------------------------------

Each command type is covered at its handshake at each rate of its rank and in
each refresh mode of that rank. REFab is the refresh command of all-bank mode
and REFsb that of per-bank mode, so each is covered in its own mode only.
Section 4 gives the reason for the two RFMab points that must never be hit and
for the refresh commands left out of the other mode.

================================  ==================================================================  ========================
Cover point                       Event                                                               Test
================================  ==================================================================  ========================
c_issue_refab_1x_ab               REFab at 1x, all-bank mode                                          deadline_ab
c_issue_refab_2x_ab               REFab at 2x, all-bank mode                                          busy_fraction_2x
c_issue_refsb_1x_pb               REFsb at 1x, per-bank mode                                          per_bank_reads
c_issue_refsb_2x_pb               REFsb at 2x, per-bank mode                                          dr8_four_rank_2x
c_issue_rfmab_1x_ab               RFMab at 1x, all-bank mode                                          rfm_hammer_all
c_issue_rfmab_2x_ab               RFMab at 2x, all-bank mode                                          cov_rfm_rates
c_issue_rfmab_1x_pb               RFMab at 1x, per-bank mode                                          none, section 4
c_issue_rfmab_2x_pb               RFMab at 2x, per-bank mode                                          none, section 4
c_issue_rfmsb_1x_ab               RFMsb at 1x, all-bank mode                                          rfm_hammer
c_issue_rfmsb_2x_ab               RFMsb at 2x, all-bank mode                                          cov_rfm_rates
c_issue_rfmsb_1x_pb               RFMsb at 1x, per-bank mode                                          rfm_hammer
c_issue_rfmsb_2x_pb               RFMsb at 2x, per-bank mode                                          cov_rfm_rates
c_issue_vrr_1x_ab                 VRR at 1x, all-bank mode                                            hot_rows
c_issue_vrr_2x_ab                 VRR at 2x, all-bank mode                                            cov_vrr_rates
c_issue_vrr_1x_pb                 VRR at 1x, per-bank mode                                            cov_vrr_rates
c_issue_vrr_2x_pb                 VRR at 2x, per-bank mode                                            cov_vrr_rates
================================  ==================================================================  ========================

3.5 Arbiter and errors
----------------------

The three ways in which the arbiter's output register changes, the URGENT_LATE
timer and every error bit have points.

================================  ==================================================================  ========================
Cover point                       Event                                                               Test
================================  ==================================================================  ========================
c_arb_new_load                    empty or handshaken register loads a new pick                       deadline_ab
c_arb_urgent_replace              waiting class 0 or 1 request replaced by a class 2 or 3 pick        rv1_forced_replaces_rfm
c_arb_promote                     waiting request turns urgent in place                               dr4_sr_withheld
c_arb_replace_meets_hs            replacement meets the handshake of the waiting request              counters
c_urgent_late                     T_URGENT_MAX urgent cycles without handshake                        urgent_late
c_err_act_blocked                 ACT_BLOCKED raised                                                  act_errors
c_err_act_same_rank               ACT_SAME_RANK raised                                                act_errors
c_err_act_spacing                 ACT_SPACING raised                                                  act_errors
c_err_act_rank_off                ACT_RANK_OFF raised                                                 reset_traffic
c_err_late_refresh                LATE_REFRESH raised                                                 cov_late_refresh
c_err_urgent_late                 URGENT_LATE raised                                                  urgent_late
================================  ==================================================================  ========================

3.6 Accounting, tracker and registers
-------------------------------------

The accounting, tracker and commit cases below complete the plan.

================================  ==================================================================  ========================
Cover point                       Event                                                               Test
================================  ==================================================================  ========================
c_raa_reach_ceiling               an ACT takes a count of an ACTIVE rank to RAA_MMT                   rfm_hammer
c_vrr_reservation                 VRR waiting in the output register                                  dr1_vrr_ceiling
c_victim_clip_row0                mitigation of a row below the blast radius                          hot_rows
c_victim_clip_row_max             mitigation of a row within the blast radius of ROW_MAX              hot_rows
c_trk_normalize                   every count of a table at 32,768 or more                            pipe unit normalize
c_trk_tie_rotation                tie at the top resolved by the pointer past the lowest entry        hot_rows
c_trk_gap_skip                    period end skipped, the top count below *m* + TRK_GAP               pipe unit gap
c_trk_gap_exact                   mitigation with the top count at exactly *m* + TRK_GAP, gap not 0   pipe unit gap
c_trk_gap_deferred_skip           deferred period end, after a hold, skipped by the gap               tracker unit hold
c_vrr_queue_full                  VRR queue at three, candidates withheld                             vrr_overhead
c_vrr_cancel                      VRR update cancelled by a lane ACT to its bank                      tracker unit random
c_vrr_retry                       cancelled VRR update entered again                                  tracker unit random
c_commit_boundary_waiting         pending commit loads at a round boundary while a command waits      reg_write_inflight
================================  ==================================================================  ========================

3.7 Tracker cases of the top-level tests
----------------------------------------

The following tracker cases of sections 11.3 and 11.8 of the interface
specification are counted by the reference model, not by a cover point. Each
test fails if its case did not occur in the run, and the model compares every
VRR row, its order per bank and every hold with the engine throughout, so a
case that the engine handles wrongly shows as a wrong VRR row or hold later.
The tests run in the tracker build. In the two queue tests the scheduler
model withholds every request that is not urgent, so a VRR waits at the port
when the event is started, and accepts again in the cycle before the rank
starts SETTLING in two events of three. They require a VRR handshaken into
the queue while the rank is SETTLING and its activation entered while the
rank is not ACTIVE. The handshake in the first SETTLING cycle (case 1 of
section 11.8) is counted and reported but not required, because the
scheduler model's bank closing time decides whether it falls in that cycle.

=========================  ==================================================================  =======================================
Test                       Case                                                                Counted by the model
=========================  ==================================================================  =======================================
trk_vrr_cancel             a VRR activation in flight cancelled by a lane ACT to its bank,     cancellations, entries of a cancelled
                           entered again and written (TVRR of 2 cycles, hot banks)             head, writes of a retried head
trk_vrr_sr_queue           a VRR handshaken into the queue as the rank starts SETTLING for     VRRs joining the queue in the first
                           self-refresh (case 1) or while it settles, entered while the rank   SETTLING cycle and while SETTLING, VRR
                           is not ACTIVE, the bank's victims served after the return           activations entered while not ACTIVE
trk_vrr_disable_queue      the same at a cleared RANK_EN, served after the rank is enabled     the same, for a cleared RANK_EN
                           again
trk_row_max                commits moving ROW_MAX across a hot aggressor, loaded in the        commits that change a mitigation's
                           decision cycle and in the write cycle of its mitigation (case 4),   victims in each cycle, commits with a
                           and with a part-issued mitigation (case 5)                          part-issued mitigation keeping a row
                                                                                               outside the new set, VRRs issued
                                                                                               outside the set in force
=========================  ==================================================================  =======================================

The hot-row and overhead tests run in two settings each, listed below.

=========================  ==================================================================
Test                       Setting
=========================  ==================================================================
hot_rows                   TRK_GAP at its reset value
hot_rows_gap_max           TRK_GAP 255, the device model's bound taken with *G*\ :sub:`e` = 255
vrr_overhead               uniform random rows at 0.7 ACT per cycle over 4 ranks
vrr_overhead_max           every bank in demand, so that the scheduler model issues all that
                           its limits allow: two lanes, one ACT per rank per cycle and one
                           per bank per tRC (22 cycles), that is 2 ACTs per cycle at most
=========================  ==================================================================

4. Points that no legal stimulus reaches
========================================

The following points are built and expected never to be hit. The coverage
report fails if one of them is hit, and lists each with the reason given in
``dv/coverage/exclusions.txt``.

================================  ===========================================================================
Cover point                       Reason
================================  ===========================================================================
c_issue_rfmab_1x_pb               RFMab is never presented in per-bank mode (interface specification,
c_issue_rfmab_2x_pb               section 3.3), and MODE refuses RFM_ALL_BANK with REF_PER_BANK
================================  ===========================================================================

REFab in per-bank mode and REFsb in all-bank mode are not cover points of
section 3.4. Apart from the start REFab of a conservative start, which has its
own point (section 3.2), the sequencer presents only the refresh command of
the rank's mode, and a mode commit loads only at a round boundary with no
request of the rank at the port.
No REF or RFM command of a rank is loaded in its commit's load cycle or the
next (interface specification, section 8.1), so no refresh of the old mode
follows a mode commit. The rank checker fails any other REFab of a per-bank
rank and any REFsb of an all-bank rank, and mode_commit_cycle aims at the
cycles around the load.

5. Results
==========

The figures below were measured by ``make coverage`` in ``.ci/run`` on a
clean clone of the present revision, with the exclusions of
``dv/coverage/exclusions.txt``. In that run 185 tests passed, none failed,
and the four tests of the known-issues list failed for their listed reasons.

=========================  ======  ================================  =================
Figure                     Target  Measured                          Make target
=========================  ======  ================================  =================
Base build, lines          90 %    100.0 % (896 of 896)              ``make coverage``
Base build, branches       90 %    100.0 % (352 of 352)              ``make coverage``
Tracker build, lines       90 %    100.0 % (1,188 of 1,188)          ``make coverage``
Tracker build, branches    90 %    99.8 % (437 of 438)               ``make coverage``
Cover points               all     79 of 79 hit, 2 unreachable       ``make coverage``
=========================  ======  ================================  =================

Every cover point is hit, c_trk_normalize by the table pipeline bench's
normalize test. The tracker build misses the else arm of the tracker-build
RFM threshold select in the accounting unit, which the base build takes.

The exclusions are the zero-length OPENING arm, the saturation of the balance
at -128 in the credit timer, and the RAM wrapper in the tracker build, whose
macro branch holds no process. The saturation at 127 of the balance and of
each age is reached by credit_clamp_urgent_late.
