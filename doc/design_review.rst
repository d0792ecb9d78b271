.. ============================================================================
.. design_review.rst : design review findings and their fixes
.. ============================================================================

=========================
Cornet-RFM design review
=========================

1. Method
=========

The plan was reviewed twice before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
only faults they could show with a failing case. Every fix below is part of
the specification (interface specification, sections as named). The last
column names the test or run that covers the case. The state of each test is
given in the README's results and known-issues list.

2. First review
===============

The first review covered ordinary operation, limits and mode changes, and
budgets.

====  =============================================================  ========  =================================================================  ===========================================
#     Failing case                                                   Severity  Fix                                                                Covered by
====  =============================================================  ========  =================================================================  ===========================================
1     Tracker build with the class-1 RFM withheld. An ACT takes a    high      A VRR is eligible only while the bank's count, with VRRs in        dr1_vrr_ceiling, accounting unit test,
      bank to RAA_MMT - 1 and starts a mitigation. Urgent VRRs each            flight, is below RAA_MMT. VRR activations never appear on the      ceiling assertion
      add one and push the count past the ceiling.                             ACT lanes (section 5.4).
2     Ready held high, a forced REFab and a class-2 RFMsb on one     high      Eligibility is built from registered terms. The banks of the       dr2_back_to_back, window and duplicate
      rank. The pick for the next cycle cannot see this cycle's                request in the output register and of the last handshake count     assertions
      handshake, so the RFMsb lands in the new tRFC window or the              as windowed, and a granted source is masked until its issue
      stale REFab is issued twice.                                             event has been accounted (section 6.5).
3     Per-bank mode, a withheld round released at once. Four REFsb   high      In per-bank mode a REFsb or RFMsb is eligible only while no other  dr3_pb_backlog, per_bank_reads
      go out within a few cycles and all 32 banks sit in windows.              set of the rank is in a refresh or RFM window. RFMab is refused
                                                                               in per-bank mode (section 3.3).
4     A pull-in or class-1 RFM waits at the port for a rank that     high      From a self-refresh request or a disable, the rank's other         dr4_sr_withheld
      starts self-refresh entry. Settling has nothing to force and             sources are ignored and its waiting request turns urgent. The
      acknowledges, and the command later reaches a rank in                    acknowledge waits until the port holds nothing for the rank and
      self-refresh.                                                            its windows have closed (section 7.3).
5     The power manager aborts entry inside the synchronizer         high      Phase and balance are kept across self-refresh, and a rank         dr5_sr_abort
      window. An exit that zeroes the phase loses a slot each                  re-enters only after 4 slots have been issued since its last
      time, and repeated aborts starve refresh.                                exit (section 7.3).
6     Engine-only reset just after a REFab. The mask drops while     high      Reset and disabled ranks block every bank. An enabled rank stays   dr6_reset_mid_ref, reset_traffic
      the DRAM is in tRFC, RAA counts restart at zero, and the                 blocked for the longest window, then starts with every count at
      balance restarts at zero.                                                RAA_MMT and the balance at FORCE_LEVEL (section 7.2).
7     Uniform random traffic fills the table, the minimum reaches    high      Mitigation is periodic: the highest entry every TRK_PERIOD ACTs,   vrr_overhead, hot_rows
      the threshold, and every later ACT triggers victim                       set to the minimum, with rotating ties and normalization instead
      refreshes, far beyond 1 % busy time.                                     of a clear. The VRR budget is 2R per TRK_PERIOD ACTs.
8     Four ranks per-bank at 2x need one REFsb per 117 cycles. A     high      T_URGENT_MAX is 48 cycles, RFM and VRR stay non-urgent until       dr8_four_rank_2x
      scheduler that takes 128 cycles per urgent request falls                 overdue, and a class-3 refresh reserves its banks. Section 6.6
      behind.                                                                  gives the budget.
9     At TREFI = 3,744 a 64 ms window holds 8,205 refreshes, not     medium    The 64 ms test programs 3,750.0 cycles (64 ms / 8,192). 3,744      window_64ms_ab, window_64ms_pb,
      8,192.                                                                   remains the reset value and serves the busy-time targets.          busy_fraction_1x, busy_fraction_2x
10    Back-to-back ACTs to one bank make the tracker's forwarding    medium    Same-bank spacing of TRK_ACT_SPACING is a port rule, checked and   synthesis of the tracker build,
      loop about twice the clock period.                                       reported as ACT_SPACING. Only the RAM bypass remains.              dr10_spacing_error
11    Per-bank mode with PULLIN_MAX = 1. An idle rank pulls in a     medium    A per-bank pull-in is allowed only while the balance minus the     dr11_idle_sr_pb
      round and one set, and settling must then finish the round               sets left in the round stays within the limit (section 6.3).
      past the pull-in limit.
12    A commit lowers RAA_MMT below a live count and an equality     medium    Block and urgent RFM apply at or above the ceiling, and nothing    dr12_ceiling_commit
      test never fires.                                                        raises a count already at or above it (section 5.3).
====  =============================================================  ========  =================================================================  ===========================================

3. Second review
================

The second review read the plan and the requirements only. Each case was
settled in the specification before the affected unit was written.

====  =============================================================  ========  =================================================================  ===========================================
#     Failing case                                                   Severity  Fix                                                                Covered by
====  =============================================================  ========  =================================================================  ===========================================
R1    All-bank mode, a class-1 RFMab waits and is withheld. The      high      An urgent candidate may overlap the waiting non-urgent request.    rv1_forced_replaces_rfm
      rank becomes forced, but its REFab overlaps the waiting                  It loads only if that request is not handshaken in the same
      request's banks and is never eligible. The drain stops ACTs,             cycle, and is otherwise dropped and chosen again (section 6.5).
      so the RFMab never turns urgent, and the deadline is missed.
R2    An aggressor kept just below the other entries is never        high      The bound adds the growth of the table minimum since the row's     tracker unit test adversarial, hot_rows
      mitigated, and its activations grow with the table minimum.              last mitigation. The tracker section derives it and sets the
      The stated bound of about TRK_PERIOD * 3.38 is false.                    test threshold from it.
R3    Engine-only reset while a rank is in self-refresh. After the   high      A disabled rank acknowledges ``sr_req`` at once, and a rank        rv3_reset_in_sr
      enable the rank reads ``sr_req`` as a new entry and sends                enabled while its acknowledge is high starts in SELF_REFRESH and
      refreshes to a DRAM in self-refresh.                                     leaves it through OPENING when ``sr_req`` falls (section 7.2).
R4    Pull-in to -16 slots, then postponement up to FORCE_LEVEL.     high      A set's age (slots earned since its last refresh) also forces      rv4_pullin_then_postpone
      The gap between refreshes reaches 7 intervals while the                  the rank at FORCE_LEVEL + 4, so no gap passes 4 * (POSTPONE_MAX
      balance stays inside both limits.                                        + 1) slots (section 6.2).
R5    VRR activations hammer the next rows out, and the tracker      high      The row of every issued VRR enters the tracker as an activation,   hot_rows (VRR activations counted)
      ignores them.                                                            and the device model counts VRR activations.
R6    A VRR waits at the port while an ACT takes its bank to the     high      A VRR in the output register reserves one count. The bank is       dr1_vrr_ceiling, accounting unit test
      ceiling, and its later handshake passes the ceiling.                     blocked at count + 1 >= RAA_MMT (section 5.4).
====  =============================================================  ========  =================================================================  ===========================================

4. Later findings
=================

The following cases were found after the RTL was written, by the accounting
proof (L1), by reasoning over section 11.8 (L2), by the tracker-build tests
(L3) and by the reset test on the tracker build (L4). The fix of L1 rests
on the register access rules of the interface specification (section 8.1).

====  =============================================================  ========  =================================================================  ===========================================
#     Failing case                                                   Severity  Fix                                                                Covered by
====  =============================================================  ========  =================================================================  ===========================================
L1    A VRR is eligible under a high RAA_MMT. A commit that loads    high      VRR eligibility also requires the count terms to be below the      raise task of the accounting proof,
      in the cycle of the check or the next one installs a lower               shadow set's RAA_MMT. A load in those cycles installs that value,  account_shadow_vrr, accounting SVA
      RAA_MMT at or below the count, and the VRR is counted at the             and none can follow until the VRR is counted (section 5.4).
      ceiling.
L2    A bank is held with its mitigation deferred, and a commit      medium    A deferred mitigation parks the period at 1,023, so it is made     trk_period, tracker unit test mode_commit
      raises TRK_PERIOD. The deferred mitigation then waits for the            by the first activation after the pending one whatever
      new, longer period.                                                      TRK_PERIOD is (section 11.2).
L3    A commit clears TRK_EN in cycle L. The arbiter's second stage  medium    The second stage drops a stored VRR pick of a rank whose TRK_EN    trk_en_off, arbiter SVA
      loads a VRR picked from the candidate of cycle L in L + 1,               fell in this cycle (section 11.8, case 6).
      after the tracker has dropped it.
L4    Per-bank mode, the engine alone is reset in mid-round. It      high      The first refresh after every conservative start is a REFab in     pb_engine_reset, tracker reset_traffic
      starts an empty round while the DRAM's round still holds the             either mode, class 3 and draining all 32 banks, and no REFsb of    2, cov_rfm_rates 1, sequencer proof
      sets refreshed before the reset, and repeats one of them.                the rank is presented before its handshake. It ends whatever       and unit bench, sequencer SVA
                                                                               round the DRAM holds (sections 6.7 and 7.2).
====  =============================================================  ========  =================================================================  ===========================================

5. Review of the revision 1.0 changes
=====================================

Four changes of revision 1.0 alter the architecture: the start refresh after
a conservative start and the DRAM round rule (interface specification sections
6.7 and 7.2), the per-bank due level (sections 6.3 and 6.4), the registered VRR
eligibility (section 5.4) and the tracker gap (sections 11.2 and 11.7). A
reviewer who had not seen the RTL or the testbench received the requirements
and the changed sections, and worked cases through them while the RTL was
written. No RTL was merged before the findings were settled, and each fix
below is part of the specification.

====  =============================================================  ========  =================================================================  ===========================================
#     Failing case                                                   Severity  Fix                                                                Covered by
====  =============================================================  ========  =================================================================  ===========================================
S1    PULLIN_MAX = 1, per-bank mode, a commit to all-bank mode       high      No refresh or RFM command chosen from the old set is loaded into   mode_commit_cycle, arbiter SVA
      pending. A class-0 REFsb is loaded in the load cycle and                 the output register in the rank's load cycle or the next           a_no_old_set_command
      handshaken after it. Self-refresh entry then settles the                 (sections 8.1 and 10). A VRR still may be (section 11.8).
      open round with a REFab and takes the balance to -5, past
      the pull-in limit.
S2    All-bank mode, owed = 4, a commit to per-bank mode. A          medium    As S1. A command of the old mode is never presented after the      mode_commit_cycle
      class-1 REFab loaded in the load cycle reaches a per-bank                load, so a REFab reaches a per-bank rank only as the start
      rank and blocks all 32 banks. With RFM_ALL_BANK set an                   refresh (section 3.3).
      RFMab gets there the same way.
S3    Per-bank mode, FORCE_LEVEL 12, PULLIN_MAX 2. An idle rank      medium    A REFsb is also due once an open set's age reaches FORCE_LEVEL,    sequencer proof a_due_oldest, refresh
      pulls in to owed = -8, then every bank stays pending.                    and takes the oldest open set, as long as the rest of the round    unit bench, rank checker set choice
      Nothing is due below owed 8, by when the oldest age is 16,               stays within the pull-in limit (sections 6.3 and 6.4).
      so the whole round goes out forced and drains 8 banks at a
      time without a request having been withheld.
S4    Section 5.1 says the pending mask only steers the per-bank     low       Both sentences corrected.                                          none needed
      choice, and section 6.7 that the two rounds differ only from
      a conservative start.
T1    Tracker build, vrr_ok checked a cycle ahead with three of      high      In the tracker build a bank also needs RFM from the lower of the   accounting unit bench (RFM below
      headroom. RAA_IMT = 63, RAA_MMT = 65, REF_DEC = 0. A held                two RAA_MMTs less 3, the count from which vrr_ok is low with       RAA_IMT), accounting SVA
      bank at count 62 has neither vrr_ok (62 + 3 is not below 65)             nothing in flight (section 5.3). With RFM_DEC and REF_DEC both 0
      nor an RFM request (62 is below RAA_IMT), so it stays                    a bank can still stay at its count, as before.
      blocked.
T2    Section 5.4 counted three cycles of ACT room where its own     low       Corrected to four cycles, and the release at RAA_MMT - 4.          none needed
      timing gives four, and section 11.8 released a held-back
      VRR at the first decrement.
G1    T = 16, R = 1, TRK_GAP = 255, one row hammered while the       medium    The spread limit of the tracker design note (section 6) and of     tracker unit bench mode_commit and
      other entries stay empty. At its 78th activation the spread              the unit bench is Ge + Te * H15 with Ge the larger of TRK_GAP      adversarial_gap, hot_rows_gap_max
      exceeds the table model's limit of Te * (H15 + 1) and a                  and Te, and the device model takes the largest TRK_GAP since the
      correct design fails the check. No test loads TRK_GAP in the             table's last reset. The unit test mode_commit loads TRK_GAP in
      cycles that decide a period end.                                         cycles u + 2 and u + 3.
G2    The adversarial pattern of the tracker design note is          medium    The pattern is stated and tested at TRK_GAP = 0 and again at the   tracker unit tests adversarial and
      described as mitigated every period, and its figure was                  reset value.                                                       adversarial_gap
      measured with the old rule. At TRK_GAP = 4 its period ends
      are skipped.
====  =============================================================  ========  =================================================================  ===========================================

The review also recomputed, and found to hold, the bound of section 11.7 with
the gap, the headroom of the registered eligibility, the start refresh against
PULLIN_MAX = 1 and FORCE_LEVEL = 1, the age and balance limits under the
per-bank due level, and the urgent budget of section 6.6 for a forced round at
2x.
