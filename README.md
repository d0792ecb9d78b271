<!-- ======================================================================== -->
<!-- README.md : Cornet-RFM block overview, build and measured results       -->
<!-- ======================================================================== -->

# Cornet-RFM

Cornet-RFM is a DDR5 refresh and row-hammer management engine for one server
memory channel. It tracks up to 4 ranks of 32 banks, issues all-bank (REFab) and
same-bank (REFsb) refresh at the 1x and 2x temperature rates with postponement
and pull-in, keeps a rolling activation (RAA) count per bank that issues RFM,
and, in the tracker build, follows hot rows and issues victim-row refresh (VRR).
It hands commands to the command scheduler over one valid/ready port and drives
a per-bank blocked mask back to it. Registers sit on APB4.

The engine's RTL in this revision is release 1.0 with repairs. Section 7
gives its release status, its checks and the targets it misses. Beside it stands the
first companion block, the DDR5 command scheduler `crn_sched` (section 9),
usable alone or with the engine.

The interface, registers and every ordering rule are specified in
`doc/interface.rst`. The hot-row tracker and its activation bound are described
in `doc/tracker.rst`, the design review in `doc/design_review.rst`, the test
plan with its cover points in `doc/test_plan.rst`, and the layout runs in
`doc/layout.rst`.

## 1. Block diagram

```
  APB4 ---> crn_regs ------------- per-rank active configuration ------------+
               ^  status, errors, counters                                   |
               |                                                             v
 rate_2x ---> crn_credit_timer x4 --- balance, ages, state ---> crn_refresh_seq
 sr_req  ---> crn_sync ---^   |                                     |  refresh
                              | sr_ack                              v  candidates
 ACT lanes -+-> crn_act_account (128 RAA) --- RFM candidates ---> crn_cmd_arbiter ---> req port
            |         | ceiling                                     ^        |
            +-> crn_hot_row_tracker (tracker build) -- VRR ---------+        | issue event
            |         | hold                                                 v
            +-----------------------------------------------------> crn_bank_guard ---> blocked
 pending_banks --> sequencer, arbiter          drain, rank state ---^
```

## 2. Features

The following features are built and run under the tests in `dv/tests/list.txt`
and `dv/tests/long.txt`.

- Per-rank refresh credit in slots (a quarter of a round) from a 16.8
  fixed-point interval accumulator, 1x and 2x rates switched at any cycle
  without losing credit, a signed balance with postponement and pull-in limits,
  a per-set age that bounds the gap between refreshes after a pull-in, forcing
  at FORCE_LEVEL, forcing by age within the pull-in limit and at any balance
  once an age reaches 4 * POSTPONE_MAX, and a sticky late-refresh error. A
  commit load holds the replaced TREFI in force for that set's widest window
  and the urgent budget, so a lower TREFI takes effect once the refreshes
  that the old windows hold back have had their time, and a commit adds at
  most one slot.
- All-bank refresh (REFab) and same-bank refresh (REFsb) rounds, each set exactly
  once per round, with set choice by the scheduler's pending mask, forced drain,
  and the per-bank pull-in rule. In per-bank mode a due REFsb is postponed until
  a set has nothing pending, up to a due level of FORCE_LEVEL - 4 slots, and a
  set whose age reaches FORCE_LEVEL is taken first.
- A start REFab after every conservative start, in either refresh mode, so that
  a reset of the engine alone never repeats a set within the DRAM's round
  (sections 6.7 and 7.2 of the interface specification), and no refresh or RFM
  chosen under the old configuration is issued after a commit loads.
- 128 saturating RAA counters, decremented by refresh and RFM, RFMsb or RFMab
  requests at RAA_IMT, a ceiling block at RAA_MMT from the cycle after the ACT.
  In the tracker build the VRR eligibility is a register formed a cycle ahead,
  and a bank also requests RFM from three below the lower RAA_MMT.
- A deadline arbiter with four classes, urgent replacement of a waiting request,
  class-3 bank reservation, no RFM for a rank that refresh forces, and one
  command per cycle, and a guard that holds
  every timed window exact to the cycle.
- Self-refresh entry with settling, abort and exit, rank enable with a
  conservative start, and a reset of the engine alone.
- Tracker build: a 16-entry space-saving table per bank with periodic
  mitigation of the top entry when it leads the table minimum by TRK_GAP, VRR with blast radius 1 to 4, the VRR reservation at the ceiling,
  VRR activations entered into the table, and defined outcomes for pending,
  held and queued mitigations across self-refresh, disable, TRK_EN and commits
  (section 11.8 of the interface specification).
- APB4 registers with a shadow set loaded at round boundaries, range checks,
  a refresh rule that refuses TREFI and window sets in which refresh cannot
  keep up at 2x (section 8.3 of the interface specification), sticky errors
  with first-offender capture, interrupt and per-rank command
  counters. The C header is `sw/crn_regs.h`.

## 3. Builds and targets

The test command is `make ci`. CI runs the same steps through `.ci/run`, which
installs the Debian packages it needs, checks that the tools are on the PATH,
and runs the steps in two lanes. One lane runs `coverage`, then `lint` and
`elab`. The other runs the command scheduler's tests (`test-sched`) and the
system test of the engine with the scheduler (`test-sys`). Then `formal` and
`mutants` run side by side. It ends with one line `N passed, N failed` that
adds up the closing lines of every step. The two 64 ms tests (`make
test-long`) are release checks and run outside CI (section 7). Every step sizes its
parallel jobs from `nproc`. The base build is
`rtl/base.f` and the tracker build is `rtl/tracker.f` with `TRACKER_EN=1`. The
register-file macro model for simulation is `dv/models/fakeregfile_32x46.sv`;
synthesis maps the RAM wrapper onto the ASAP7 macro instead.

The make targets are listed below.

| Target | What it runs |
|---|---|
| `make ci` | `coverage`, `lint`, `elab`, `test-sched`, `test-sys`, `formal` and `mutants`: the command that CI runs |
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on both builds and on the scheduler, waivers with reasons in `rtl/lint_waivers.vlt` and `rtl/sched/lint_waivers.vlt` |
| `make elab` | synthesis elaboration check on both builds and on the scheduler: no latch, combinational loop, undriven or multiply driven net |
| `make test` | every test in `dv/tests/list.txt` in Verilator with assertions on, from random initial state, then `make test-sched` |
| `make coverage` | the same list, built once with line, branch and cover-point coverage, then the report against 90 % and the cover points of `doc/test_plan.rst` |
| `make coverage-report` | the coverage report alone, on the data of an earlier `make coverage` |
| `make test-sim` | the test list in the team simulator |
| `make test-long` | the two 64 ms tests in the team simulator (release check, outside CI) |
| `make formal` | SymbiYosys proofs in `formal/` and `formal/sched/` (see `formal/README.rst`), then their concurrent SVA in the simulator |
| `make mutants` | the 30 deliberate test bugs of `dv/mutants/table.tsv` and the scheduler's 30 of `dv/sched/mutants/table.tsv`, each on a copy (see the README beside each table) |
| `make synth` | synthesis of both builds and of the scheduler on ASAP7, slow corner, 480 MHz |
| `make pnr` | layout of the base build and of the tracker units on ASAP7 at the WC and BC corners, the figure report and the equivalence proof of each routed netlist (outside CI) |
| `make netlist-checks` | a top-level test and the start from X of the synthesized base netlist (outside CI) |

The team tools, their versions and which tool runs each step are listed in
`tools/README.rst`.

## 4. Device model

The testbench's scheduler and DRAM models use the values below. The windows
and thresholds are the reset values of the registers (section 8.3 of the
interface specification) unless a test programs its own, and tRC is the bank
closing time of the scheduler model (`T_RC` in `dv/tb/crn_tb_pkg.sv`).

| Value | Cycles or count | Note |
|---|---|---|
| tRFC all-bank (TRFC_AB) | 168 | 350 ns at 480 MHz |
| tRFC same-bank (TRFC_SB) | 63 | |
| tRFM all-bank (TRFM_AB) | 168 | |
| tRFM same-bank (TRFM_SB) | 63 | |
| tVRR (TVRR) | 23 | |
| tRC | 22 | also the ACT spacing of the hammer tests |
| RAA_IMT | 64 | lower in the accounting tests and dr1_vrr_ceiling (24) |
| RAA_MMT | 192 | 16 to 48 in the accounting tests, 48 in dr1_vrr_ceiling |
| REF_DEC | 64 | |
| RFM_DEC | 64 | |
| TRK_PERIOD | 64 | |
| BLAST_RADIUS | 2 | |
| TRK_GAP | 2 | 0 in dr10_spacing_error, 255 in hot_rows_gap_max |

The tracker tests have no fixed row-hammer threshold. The device model checks
every aggressor and victim pair against the bound *B* of section 11.7 of the
interface specification, rounded up, with *N* the activations of the bank
counted by the model over the run. At TRK_PERIOD 64 and BLAST_RADIUS 2, *B* =
436 + *N* / 16 for any TRK_GAP up to 68 (the reset value 2 included) and *B* =
810 + *N* / 16 at TRK_GAP 255 (hot_rows_gap_max). After a commit that changes
TRK_PERIOD, BLAST_RADIUS or TRK_GAP, *B* takes the largest values in force
since the table's last reset. Each tracker test also checks that its hot rows
pass the same threshold when VRRs are ignored, so the check can fail.

The tracker's protection range follows from the same bound. The term *N* / 16
is the growth of the table minimum, a property of the specified 16-entry table
rather than of this implementation, and it is removed only by the normal
refresh of the victim. At the device model's fastest legal traffic (one ACT
to a bank every 22 cycles) a 64 ms refresh window holds *N* = 1,396,363, so
*B* = 87,709, and a 32 ms window at 2x gives *B* = 44,073. The tracker
therefore protects devices whose row-hammer threshold per aggressor and victim
is at least that figure for the traffic they see. Section 4.9 of
`doc/tracker.rst` gives the derivation and the pattern that reaches it.

## 5. Measured results

The figures below were measured on this revision. Each row names the make
target and test that produced it. Targets are the requirement figures. In CI
the test list runs once, inside `make coverage`, and the test figures below
come from the 6-core run of `.ci/run` on a clean clone of this revision
(section 7); `make test` runs the same list without coverage. The 64 ms
figures come from `make test-long` and the synthesis figures from `make
synth`, each run in a working copy of this revision (section 7).

| Figure | Target | Measured | Target and test |
|---|---|---|---|
| REFab per rank in 30,720,000 cycles at TREFI 3,750.0 | exactly 8,192 | 8,192 on each of 4 ranks | `make test-long`, window_64ms_ab |
| per-bank rounds per rank in the same span | exactly 8,192 | 8,192 (32,768 REFsb) on each rank | `make test-long`, window_64ms_pb |
| refresh-busy time, saturated all-bank, 1x, TREFI 3,744 | 4.49 % +/- 0.05 | 4.4864 % to 4.4880 % per rank (seeds 1 and 2) | `make coverage`, busy_fraction_1x |
| refresh-busy time, saturated all-bank, 2x | 8.97 % +/- 0.05 | 8.9742 % to 8.9744 % per rank | `make coverage`, busy_fraction_2x |
| ACT requests blocked by refresh, per-bank mode, random reads at 1x | at most 2 % | 1.455 % of 153,408 | `make coverage`, per_bank_reads |
| ACT requests blocked by refresh, per-bank mode, random reads at 2x | at most 2 % | 2.987 % of 153,772 and 2.929 % of 154,176 (seeds 1 and 2), missed | `make coverage`, per_bank_reads_2x |
| cycles with every bank of an active per-bank rank blocked | none | none | `make coverage`, per_bank_reads, per_bank_reads_2x, dr3_pb_backlog |
| RAA count, one bank, every bank of a rank, and all ranks hammered at one ACT per 22 cycles | never above RAA_MMT | never above RAA_MMT (192) | `make coverage`, rfm_hammer, rfm_hammer_rank, rfm_hammer_all |
| refresh-busy time, saturated all-bank, 1x, tracker build with hot rows | 4.49 % +/- 0.05 | 4.4865 % to 4.4878 % per rank, 2,604 VRRs in the run | `make coverage`, busy_fraction_1x (tracker) |
| ACT requests blocked by refresh, per-bank mode, random reads at 1x, tracker build with hot rows | at most 2 % | 1.162 % of 239,115 and 1.152 % of 240,105 (seeds 1 and 2) | `make coverage`, per_bank_reads (tracker) |
| ACT requests blocked by refresh, per-bank mode, random reads at 2x, tracker build with hot rows | at most 2 % | 2.334 % of 235,949, missed | `make coverage`, per_bank_reads_2x (tracker) |
| cycles with every bank of an active per-bank rank blocked, tracker build, tracker blocks included | none | none | `make coverage`, per_bank_reads (tracker) |
| RAA count, all ranks hammered, tracker build with hot rows | never above RAA_MMT | never above RAA_MMT (192) | `make coverage`, rfm_hammer_all (tracker) |
| highest RAA count, R = 4 with RFM withheld (tracker build) | at most RAA_MMT (48) | 48 (seeds 1 and 2) | `make coverage`, dr1_vrr_ceiling |
| rows over the device threshold, 16 aggressors per bank with decoys, TRK_GAP 2 | none | none (largest count 639 and 638, 4,203 and 4,242 with VRRs ignored) | `make coverage`, hot_rows |
| rows over the device threshold, the same at TRK_GAP 255 | none | none (largest count 833 and 797) | `make coverage`, hot_rows_gap_max |
| VRR bank-busy time, uniform random traffic, 0.7 ACT per cycle | under 1 % | 0.0000 % and 0.0007 % mean, 0.046 % worst bank (seeds 1 and 2) | `make coverage`, vrr_overhead |
| VRR bank-busy time, uniform random traffic, 1.89 ACT per cycle (the scheduler model's highest rate) | under 1 % | 0.0007 % and 0.0014 % mean, 0.046 % worst bank (seeds 1 and 2) | `make coverage`, vrr_overhead_max |
| line and branch coverage of the RTL, base build | 90 % each | 100.0 % lines (896 of 896), 100.0 % branches (352 of 352) | `make coverage` |
| line and branch coverage of the RTL, tracker build | 90 % each | 100.0 % lines (1,188 of 1,188), 99.8 % branches (437 of 438) | `make coverage` |
| cover points of `doc/test_plan.rst` | every point hit | 79 of 79 hit, 2 more listed unreachable with their reason | `make coverage` |
| mutants killed, proved equivalent or waived | every row, at most 2 waived | 30 of 30: 26 killed, 3 proved equivalent, 1 waived (m30) | `make mutants` |
| proofs | every task passes | 57 of 57 SymbiYosys tasks, and 17 of 17 simulator runs of their SVA | `make formal` |
| setup slack at 480 MHz, ASAP7 slow corner, base build, estimate after repair | >= 0 | -41.8 ps (missed), 40,025 cells, 5,821 registers | `make synth` |
| setup slack at 480 MHz, ASAP7 slow corner, tracker build, estimate after repair | >= 0 | -58.7 ps (missed), 119,815 cells, 19,185 registers | `make synth` |
| setup slack at 480 MHz, ASAP7 slow corner, base build, ideal clocks before repair | >= 0 | +2.5 ps | `make synth` |
| setup slack at 480 MHz, ASAP7 slow corner, tracker build, ideal clocks before repair | >= 0 | -4.1 ps (missed) | `make synth` |

Synthesis reports two figures: its estimate with layout wires after its
repair step, and the ideal-clock slack of the netlist before repair. Both
builds miss 480 MHz in the estimate, and the tracker build misses it before
repair too, under the constraints of section 2.1 of the interface
specification (clock uncertainty, port drive and load, and the budgets of the
paths that cross the engine and the scheduler). The estimate's worst paths
end at `req_valid`, through its gate with `rst_n`, and at `blocked`, whose
budgets are 20 % and 16.5 % of the period. Before repair the base build's
worst path runs from the refresh event register through two adder chains to
the bank guard, and the tracker build's from a table pipeline's register-file
read through its maximum-count tree (`doc/layout.rst` section 2). The base build and both tracker units have
positive setup and hold slack at both corners after layout (section 6).

## 6. Layout and netlist checks

`make pnr` lays out the base build whole. The tracker build (about 120,000
cells) is above the 40,000 cells of a whole run, so its tracker is laid out
unit by unit: the table pipeline of one rank with its 13 register-file macros,
and the victim generator of one rank. The four copies of each differ only in
their rank number, and the rest of the tracker build is the base logic.
`doc/layout.rst` gives the reasons and where this stops holding. Every run
uses `syn/pnr/config.mk` and `syn/crn.sdc`, 480 MHz, with separate minimum and
maximum delays on every port, a clock uncertainty of 50 ps for setup and 20 ps
for hold, a driving cell on every input and a load on every output.

The figures of the runs are listed below. Slack is the worst over all paths.

| Run | Cells | Area (um2) | WC setup | WC hold | BC setup | BC hold | Unrouted nets | Router DRC |
|---|---|---|---|---|---|---|---|---|
| base | 45,826 | 5,823.2 | +0.6 ps | +55.0 ps | +113.1 ps | +14.2 ps | 0 | 0 |
| trk_pipe | 13,637 | 3,011.8 | +64.9 ps | +41.6 ps | +450.1 ps | +7.3 ps | 0 | 0 |
| vrr_gen | 6,461 | 816.7 | +116.9 ps | +63.9 ps | +518.2 ps | +19.2 ps | 0 | 0 |

The pass criteria are every net routed, no router DRC violation and no
negative setup or hold slack at either corner. Every run meets them, with the
smallest margins +0.6 ps of WC setup (base, at `blocked`) and +7.3 ps of BC
hold (trk_pipe). The base run's clock tree spends up to 10 % of the period on
useful skew, which gives the registers that drive `blocked` an earlier clock
(`doc/layout.rst` section 1). One run of `make pnr` on this revision produced
every figure above, with the equivalence proofs, in about three minutes, the
three layouts side by side.

| Check | Target | Result |
|---|---|---|
| equivalence of each routed netlist with its RTL | proved | proved for base, trk_pipe and vrr_gen (`make pnr`) |
| `deadline_ab_short` on the synthesized base netlist | passes | passed (`make netlist-checks`, gate-test) |
| start from X of the synthesized base netlist: `req_valid`, `blocked`, `sr_ack`, `pready`, `pslverr`, `irq` known after reset | known | every output known in each of the 64 cycles after reset (`make netlist-checks`, gate-xstart) |

## 7. Release status

The engine in this revision meets the release conditions below and misses
two of its targets, which section 8 lists.

A release needs every feature, no known data corruption or hang, and the
release checks run on the release revision. Every feature of section 2 is
built in both builds, and no known issue of section 8 corrupts data or
hangs. `make synth` on both builds, `make pnr` with its equivalence proofs,
`make netlist-checks` and `make test-long` ran in a working copy of this
revision, with the results of sections 5 and 6. Synthesis, layout and the
netlist checks ran before the credit timer's balance clamp was rewritten to
assign its result, a change of form that `make pnr`'s equivalence check,
run again on the routed base netlist against the final RTL, proved equal.

The release checks are `make synth`, `make pnr`, `make netlist-checks` and
`make test-long`. The two 64 ms tests run outside CI because a CI run on a
2-core machine is close to its 100-minute limit with them. In this
revision's run the two took 631 s of processor time together (295.4 s and
335.1 s), and each counted exactly 8,192 refreshes (or rounds) on every rank
in its window (section 5).

The two missed targets are the 2 % limit on ACT requests blocked by refresh
at 2x in per-bank mode, and 480 MHz in synthesis, in the estimate after
repair in both builds and with ideal clocks before repair in the tracker
build (the base build and the tracker units meet it after layout). The aim
of a CI run of 75 minutes on a 2-core machine was met in the previous
revision's one 2-core run (52 min 53 s), with the 64 ms tests outside CI. This
revision's 2-core run had not ended when the revision was landed, so its time
is not known. The scheduler is not released; its state is in section 9.

The table gives the runs of `.ci/run` on a clean clone with an empty HOME,
each restricted to its cores with `taskset`. Processor time is user and system
time. In every run the four known issues of `dv/tests/known_issues.txt` failed
for their listed reasons. The runs of the engine before the scheduler
(267 passed) ran the 64 ms tests.

| Revision | Cores | Wall time | Processor time | Result |
|---|---|---|---|---|
| release 1.0 | 8 | 29 min 46 s | 13,255 s | 267 passed, 0 failed |
| release 1.0 | 2 | 107 min 36 s | 12,322 s | 267 passed, 0 failed |
| engine revision before the scheduler | 6 | 34 min 30 s | 10,351 s | 267 passed, 0 failed |
| engine revision before the scheduler | 2 | 75 min 19 s | 8,590 s | 267 passed, 0 failed |
| scheduler's first landing | 6 | 33 min 26 s | 9,690 s | 370 passed, 0 failed |
| scheduler's first landing, with other jobs on the other six cores | 2 | 105 min 7 s | 12,107 s | 370 passed, 0 failed |
| scheduler's timing repair, beside the 2-core run below | 6 | 42 min 27 s | 12,164 s | 393 passed, 0 failed |
| scheduler's timing repair, beside the 6-core run above for its first 43 minutes | 2 | 96 min 19 s | 11,354 s | 393 passed, 0 failed |
| scheduler's testbench repairs, beside the 2-core run below | 6 | 22 min 50 s | 6,798 s | 416 passed, 0 failed |
| scheduler's testbench repairs, beside the 6-core run above for its first 23 minutes | 2 | 55 min 55 s | 6,582 s | 416 passed, 0 failed |
| refresh rule and age forcing repairs, beside the 2-core run below | 6 | 21 min 30 s | 6,528 s | 444 passed, 0 failed |
| refresh rule and age forcing repairs, beside the 6-core run above for its first 21 minutes | 2 | 52 min 53 s | 6,275 s | 444 passed, 0 failed |
| this revision, beside a 2-core run that had not ended at landing | 6 | 29 min 47 s | 8,471 s | 457 passed, 0 failed |

The two runs of each of the three revisions before this one ran at the same
time on one 8-core machine, on cores 2 to 7 and on cores 0 and 1, so each
slowed the other while both ran, and so did this revision's runs. Its 2-core
run started six minutes after the 6-core run, and it had passed its coverage step, the longest one,
after 42 minutes, while its proofs and mutants were still to run when this
revision was landed. This revision adds about 1,900 s of processor time to
the 6-core run, about 320 s of it in the new credit tests and about 520 s in
the credit timer's bounded-balance proof.

## 8. Known issues

Each line gives the issue and its reason. Tests that fail for a listed reason
stay in `dv/tests/list.txt` and are named in `dv/tests/known_issues.txt`, each
with the failure text that it expects. Any other failure of such a run is
counted as a failure.

- `per_bank_reads_2x` fails the 2 % limit on ACT requests blocked by refresh:
  2.987 % and 2.929 % (base, seeds 1 and 2) and 2.334 % (tracker, seed 1). No
  cycle has every bank of a rank blocked. At 2x each bank is inside a REFsb
  window for 63 of every 1,872 cycles (3.37 %). The pending mask steers a
  REFsb away from queued requests, but random arrivals during the window
  cannot be foreseen, and they alone come to about 2.8 % of ACT requests at 2x
  (1.4 % at 1x) whatever set is chosen. Postponing a due REFsb until a set has
  nothing pending (section 6.4 of the interface specification) did not move
  the figure. The test reports a missed figure only after every other check
  of the run has passed (the end-of-run register, credit and tracker checks
  included), so its known-issue entry, which expects the figure's message,
  excuses nothing else.
- Neither build meets 480 MHz in the estimate of `make synth`: -41.8 ps
  (base) and -58.7 ps (tracker) after repair, against positive setup and hold
  slack at both corners after layout (section 6). With ideal clocks before
  repair the base build has +2.5 ps and the tracker build misses by 4.1 ps.
  The estimate's worst paths are the request port and `blocked`, each a
  register and one or two gates to a port budgeted at 20 % and 16.5 % of the
  period (section 2.1 of the interface specification), timed in synthesis
  with 80 ps of setup uncertainty. Before repair the base build's worst path
  runs from the accounting unit's refresh event register, a net of fan-out
  64, through two adder chains to the guard's blocked register, and the
  tracker build's from a table pipeline's register-file read into its
  maximum-count tree, a path that the table pipeline synthesized alone meets
  with +59.3 ps. In the tracker build's estimate two paths between registers
  also miss, by 4.5 ps (the accounting unit's refresh event register to one
  of its threshold flags) and 0.2 ps (the arbiter's issue event bank mask to
  a threshold flag). `doc/layout.rst` section 2 gives the paths.
- Six inputs of the tracker units are not driven straight from a register in
  the full build, and their arrival at the unit pins was not measured, so the
  625 ps input delay of the unit layout runs is not justified by a
  measurement for them (`doc/layout.rst` section 2). The full build is timed
  whole in `make synth-tracker` only.
- The tracker's activation bound contains the growth of the table minimum,
  *N* / 16, which follows from the specified 16-entry table. At the fastest
  legal traffic it is about 87,000 over a 64 ms window, so the tracker
  protects only devices whose threshold is above the figures of section 4.
  Up to 16 rows of one bank activated in turn stay within TRK_GAP of the
  table minimum and are not mitigated at all, and only this term covers them.
- At the reset TRK_GAP (2) uniform random traffic makes almost no
  mitigations, so `vrr_overhead` and `vrr_overhead_max` pass with a wide
  margin and say little about the cost of a VRR. With TRK_GAP = 0 the
  arithmetic of the test gives about 2.2 % at the highest rate, which was not
  run.
- `refresh_pullin_zero` (refresh unit testbench) fails. It drives the credit
  timer directly with PULLIN_MAX = 0, which the register unit refuses, and
  the timer pulls rank 0 in to a balance of -1, below the zero pull-in limit,
  where `a_owed_bounded` stops the run.
- The register unit's refresh rule (section 8.3 of the interface
  specification) rests on an argument and on runs at its edges, not on a
  proof that the balance stays bounded under it. The runs in the test list
  are per-bank: `rep_rule_edge_pb` (four ranks at 2x at the rule's least
  TREFI, RFM always waiting, urgent requests taken in their 48th cycle;
  balance at most 12 and ages at most 16 against limits of 16 and 20) and
  `rep_pb_rfm_hold` and `rep_pb_rfm_hold_875` (the least TREFI with RFMsb
  windows of 1,023 and 875 cycles and every set needing RFM; balance at most
  10, ages at most 13). The all-bank edge was run once at 300,000 cycles
  (balance at most 14, ages at most 18) on an earlier revision, and that run
  is not in the test list. Across commits the balance rests on the same
  argument, through the hold of section 6.1, and on three runs:
  `rep_trefi_round_trip` and `rep_trefi_round_trip_pb` (one rank at 2x
  committing in turn a set with TREFI 0xFFFFFF and a window of 1,023 cycles
  and a set at the rule's least TREFI, each load of the second inside a
  window of the first) and `credit_commit_storm` (four ranks for 300,000
  cycles, about 30 random legal commits of both modes per seed, made after
  refresh handshakes and inside long windows). They reach a balance of at
  most 12 and ages of at most 17. The storm's commits keep CREDIT at its
  reset values, so none lowers POSTPONE_MAX, and no balance in it passed
  FORCE_LEVEL, so the slot that the end of a hold adds never met a forced
  rank there.
- The bounded-balance proofs of the credit timer (`formal/README.rst`) drive
  the timer from a responsive environment that forces by age with no pull-in
  term, as the rule stood before the previous revision, so they do not cover
  the present forcing rule; the sequencer's SVA `a_forced_floor` and the
  simulations check it. Their environment commits TREFI and windows, but no
  window holds refresh back in it and its urgent budget is not scaled to its
  reduced TREFI, so they do not show that a hold pays the refreshes that the
  replaced set's windows hold back. The free proof of the credit timer checks
  the hold, the TREFI in force and the restart exactly, but it reaches no
  hold's end within its cover depth of 40 cycles, so the restart is covered
  in simulation only (`c_hold_surplus`).
- While refresh forces a rank, the arbiter holds back every RFM of that rank,
  class 2 included (section 6.5 of the interface specification). An ACT
  that reaches RAA_MMT in that time stays blocked by the ceiling until the
  forced refresh or a later RFM lowers the count, so no row goes
  unprotected, but those ACTs wait longer.
- The rank checker leaves out of its blocked-mask check the cycle after a
  commit load of a per-bank rank, in which the mask still shows the old set's
  drain (section 4.3 of the interface specification).
- The testbench's reference model raises URGENT_LATE in every cycle after an
  urgent request's 48th waiting cycle, where section 9 of the interface
  specification raises it once per request. A test that clears ERR_STATUS
  while the same request still waits would fail wrongly; no test in the list
  does.
- The testbench's cycle watchdog cannot end a loop inside one time step;
  only the runner's processor-time limit ends such a run. `crn_tb.fail`
  ends the simulation at the next scheduling point, so a caller that goes on
  after it runs until it next waits.
- The two 64 ms tests run in the team simulator only (`make test-long`).
  Measured side by side on the testbench of release 1.0, a plain Verilator
  build ran them about five times slower than the simulator (176 s against
  35.5 s of processor time per million cycles), so one would take it over an
  hour.
- The tracker keeps one ACT per rank per cycle: of two ACTs to one rank in one
  cycle (a protocol error) lane 1 is not entered into the table.
- In the tracker build the top-level tests of the base build run with TRK_EN
  set at the reset TRK_PERIOD, BLAST_RADIUS and TRK_GAP and three hot banks
  per rank (`+TRK_OFF` turns this off). Under VRR overload the tracker can
  hold every bank that refresh leaves free (section 11.3 of the interface
  specification), so the rank checker counts cycles with every bank of a rank
  blocked with the tracker's help, and only `per_bank_reads` treats them as a
  failure.
- In Verilator `$assertoff` turns off every assertion whatever its scope
  argument. `dr10_spacing_error` therefore turns off only the lane-rule checks
  that its injected ACTs break, through the enables of the tracker's port
  checker and of the injected rank's table-pipeline checker. That cut is
  coarser than one assertion: it also covers the other lane's spacing check,
  the one-ACT-per-rank check and one queue check of that rank.
- The arbiter's proof and unit testbench hold the commit request low, so the
  rule that no refresh or RFM of the old set is loaded after a commit load is
  checked by the arbiter's SVA and `mode_commit_cycle` only. The victim
  generator's proof takes the one-hot issued mask and the encoded bank as
  agreeing; the tracker SVA `a_vrr_banks` checks that in simulation.
- No test raises `shadow_moved` at the tracker top. The rule that hides a VRR
  candidate in a cycle whose shadow RAA_MMT has changed is checked by the
  accounting testbench (the flag) and a tracker assertion (the hiding).
- Mutant row m30 (reset value of a tracker pipeline register that is read
  only with a valid bit cleared by the same reset) is waived: its equivalence
  proof did not finish. The other 29 rows are killed by their tests or proved
  equivalent (`dv/mutants/README.rst`).
- The bounded-balance proof of the credit timer runs at a reduced TREFI
  (16.0 to 17.0 cycles, per-bank task at 32.0), and the period-end proof of
  the table pipeline at counts below 16; at full scale they did not finish.
  The proofs and their reductions are listed in `formal/README.rst`.
- Coverage exclusions, each with its reason, are in
  `dv/coverage/exclusions.txt`. The balance clamp at -128 in the credit timer
  is excluded, because the engine presents no refresh far below the pull-in
  floor whatever the scheduler does. The clamps at 127 of the balance and of
  the ages are reached only by a scheduler that breaks the urgent rule
  (section 6.2 of the interface specification), and `credit_clamp_urgent_late`
  covers them. In Verilator 5.052 a branch of a function that ends in a
  `return` counted no hits in a small test module, so the balance clamp
  assigns the function's result instead.
- The gate-level checks run without timing on typical-corner cell models, one
  test and one seed, without the bound assertions.
- CI did not fit a 2-core machine in 75 minutes on the revisions before this
  one. On the engine revision before the scheduler `.ci/run` took 75 min 19 s
  on two cores (section 7), 19 s over that aim, against 107 min 36 s for
  release 1.0. In that run the 64 ms
  tests ended after 45 minutes and the coverage step after 61, and the proofs
  and mutants, side by side, took the last 14 minutes. The 64 ms tests are
  release checks now, and the scheduler's steps have joined CI. The previous
  revision's one 2-core run took 52 min 53 s (section 7). This revision's
  2-core run had not ended when it was landed, so whether it still meets the
  75-minute aim is not known, and how much runs scatter has not been
  measured. The seven engine unit testbenches are still
  built at the default -Os.

## 9. Command scheduler

`crn_sched` is the first companion block: a bank-group-aware FR-FCFS DDR5
command scheduler for one channel, usable alone or with the engine. It holds
32 reads and 32 writes, and each 480 MHz cycle it sends at most one row
command (ACT, PRE, PREsb, PREab, REFab, REFsb, RFMab, RFMsb) and one column
command (RD, RDA, WR, WRA) with every DDR5 timing rule kept per bank, bank
group, rank and data bus. Its maintenance port, blocked mask, ACT monitor and
pending banks connect to the engine's ports by name. The interface and
registers are specified in `doc/sched/interface.rst`, the design review in
`doc/sched/design_review.rst`, and the Murphi models of its ordering rules and
pipeline in `model/README.rst`. The C header is `sw/crn_sched_regs.h`.

### 9.1 Block diagram

```
 rd/wr req --> crn_sched_hazard --> crn_sched_queue (reads)  --+
                   ^                crn_sched_queue (writes) --+--> crn_sched_pick --> crn_sched_issue --> row slot
                   |                                           |        ^     ^            |    |  |       col slot
 crn_sched_bank_table -- readiness, open rows -----------------+        |     |            |    |  +-----> ACT monitor
        ^                                                               |     |  late kill |    |
 maint req --> crn_sched_maint -- holds, maintenance row command -------+     +-- blocked  |    +--------> maint_ready
        ^                                                                                  |
        +------------------------------ issue broadcast (every unit) <---------------------+
 APB4 <--> crn_sched_regs (timing and policy registers, status, access checks)
              +-- crn_sched_events (errors, capture, interrupt, counters)
```

### 9.2 Features

- Read and write queues of 32 flop entries with an age matrix, per-entry row
  state (hit, miss, closed) from the issue broadcast, and read-after-write,
  write-after-read and write-after-write dependencies, a read and a write of
  one cycle counting the write as older.
- FR-FCFS picks for the column slot (oldest ready hit of the current mode's
  queue) and the row slot (VRR closing PRE, maintenance, start and stop
  PREab, the oldest ready ACT or PRE of either queue, page timeout), a hit cap
  per bank, the hold-back of a PRE while a hit waits, and in-flight masks for
  the commands in the slot registers.
- Read and write modes with WR_HIGH, WR_LOW, WR_MIN, WR_AGE_MAX and the read
  age limit RD_AGE_MAX, on eligible entries only.
- Every timing rule of section 5 of the specification: tRCD, tRP, tRAS, tRC,
  tRRD_S/L, tFAW, tREFSBRD, tRTP, write recovery, tCCD_S/L/L_WR, tWTR_S/L,
  tRTW and the data-bus rank switch, the auto-precharge point included.
- Open page with page timeout, or adaptive close with RDA and WRA.
- Refresh, RFM and VRR from the engine's port: defer by MAINT_DEFER,
  preparing precharge, the handshake decided from the live request with
  replacement by an urgent request, the VRR's ACT exempt from `blocked` and
  its PRE at tRAS, and the late kill of a queued ACT by a live blocked bit.
- Rank stop with `rank_closed`, reset with START_WAIT before the first PREab
  of each rank, drops of requests to disabled ranks on both ports.
- APB4 registers with locks and range checks, status, 13 event counters,
  sticky errors with capture and an interrupt.

### 9.3 Device model

The scheduler's tests use the reset values of the timing and policy
registers, derived in section 5.2 of the specification from DDR5 figures at a
1,920 MHz DRAM clock (CL 32, CWL 30, BL16). Values are in 480 MHz cycles.

| Register | Value | Register | Value | Register | Value |
|---|---|---|---|---|---|
| TRCD | 8 | TFAW | 8 | TCCD_L_WR | 5 |
| TRP | 8 | TREFSBRD | 15 | TWTR_S | 11 |
| TRAS | 16 | TRTP | 5 | TWTR_L | 15 |
| TRC | 24 | TWR | 25 | TRTW | 3 |
| TRRD_S | 2 | TCCD_S | 2 | TRTRS | 3 |
| TRRD_L | 3 | TCCD_L | 3 | | |

The policy reset values are WR_HIGH 24, WR_LOW 8, WR_MIN 8, HIT_CAP 16,
WR_AGE_MAX 1,024, RD_AGE_MAX 512, PAGE_TIMEOUT 64 and MAINT_DEFER 64. The
maintenance model of the tests and the system test use the engine's reset
windows with TVRR 24, so that TRAS + TRP and TRC fit TVRR (section 7.5 of the
specification). Some tests program their own policy values.

### 9.4 Targets

The scheduler's make targets are listed below. `make lint` and `make elab`
cover it beside the engine.

| Target | What it runs |
|---|---|
| `make test-sched` | every test in `dv/sched/tests/list.txt`: the top-level testbench `dv/sched/tb/`, the queue-with-pick unit testbench and the register header test, in Verilator with assertions on, from random initial state |
| `make test-sys` | the system test of the engine (both builds) with the scheduler, `dv/sys/tests/list.txt` |
| `make mutants-sched` | the scheduler's 30 deliberate test bugs of `dv/sched/mutants/table.tsv`, each on a copy |
| `make formal-sched` | the proofs of `formal/sched/` (queues with the hazard unit at DEPTH 4, bank table at full size) and their concurrent checkers in the simulator; part of `make formal` |
| `make coverage-sched` | the scheduler's test list built with line, branch and cover-point coverage, and the report on `rtl/sched/` against 90 % and the cover points of `doc/sched/test_plan.rst` (outside CI, section 9.6) |
| `make model` | the two Murphi models (outside CI) |
| `make synth-sched` | synthesis of `crn_sched` on ASAP7, slow corner, 480 MHz (outside CI) |
| `make pnr-sched` | layout of the scheduler's units one by one (`doc/sched/layout.rst`, outside CI) |

### 9.5 Measured results

Each figure names the make target and test that measured it.

| Figure | Target | Measured | Target and test |
|---|---|---|---|
| row-hit stream over bank groups, reads and writes | one column command every tCCD_S (2) after the first | largest spacing 2 cycles for reads and for writes, 96 commands each | `make test-sched`, perf_hit_spread |
| row-hit stream in one bank group | every tCCD_L (3), tCCD_L_WR (5) for writes | largest spacing 3 cycles (reads), 5 cycles (writes) | `make test-sched`, perf_hit_one_group |
| random reads over the 32 banks of one rank, adaptive close | at least 85 % of the tighter of data bus and tFAW (0.5 a cycle) | 0.500 RD a cycle, 100.0 % | `make test-sched`, perf_random_read |
| idle latency from the request handshake | RD of a hit and ACT of a closed bank within 3 cycles | 2 cycles each | `make test-sched`, latency_idle |
| urgent maintenance handshake under traffic | within 48 cycles | longest wait 36 cycles over 196 urgent handshakes | `make test-sched`, urgent_budget |
| wait of every request from its handshake to its column command, against the bound of section 11 of the specification computed per request, at the device model and two other register sets with HIT_CAP >= WR_MIN + 2, no maintenance | every wait within its bound | every wait within its bound; highest share of the bound 0.743 for a read (1,362 of 1,832 cycles) and 0.915 for a write (2,047 of 2,238); longest read wait 4,326 cycles (bound 29,736), longest write wait 4,116 (bound 6,982) | `make test-sched`, bound_read_stream, bound_hit_cap, bound_write_aged |
| reads and writes issued under a write stream that keeps the write queue full, reads offered at 0.3 a cycle, 10,000 cycles | a figure, no target (every read within its bound, data compared) | device model: 612 reads and 2,738 writes, read share 18.3 %; WR_MIN 2, HIT_CAP 4, WR_HIGH 8: 989 and 1,295, 43.3 % | `make test-sched`, perf_write_heavy |
| first cycle of `rank_closed` after `rank_stop` | the cycle of section 8 of the specification | exact for an idle rank, an open bank (TRP after its PREab), a maintenance request and a queued entry passed over by the pick | `make test-sched`, rank_closed_stop, rank_closed_passed_over |
| late kill, `blocked` high in the ACT's issue cycle alone | ACT dropped, then issued three cycles later | 4 of 4 ACTs dropped and issued three cycles later, each counted by the reference model | `make test-sched`, late_kill_seen |
| late kill with the engine, forced refreshes at FORCE_LEVEL 1 under traffic, 60,000 cycles | at least one seen at the ports | 12 late kills, no empty row slot without a cause | `make test-sys`, late_kill (base build) |
| scheduler test list | every test passes | 82 passed, 0 failed | `make test-sched` |
| system test list, both engine builds | every test passes | 13 passed, 0 failed | `make test-sys` |
| scheduler mutants killed, proved equivalent or waived | every row, at most 2 waived | 30 of 30: 27 killed, 1 proved equivalent, 2 waived (m24, m27) | `make mutants-sched` |
| Murphi models | no error, each under 5 minutes | both pass: ordering 3,583,547 states in 4 min 39 s, pipeline 823,408 states in 3 min 30 s | `make model` |
| line and branch coverage of `rtl/sched/` | 90 % each, every file | 99.8 % of lines (897 of 899), 99.7 % of branches (338 of 339), every file above 90 %, the whole list (82 tests) | `make coverage-sched` (outside CI) |
| proofs of the queues (DEPTH 4, with the hazard unit) and the bank table (full size) | every property proved | 21 queue and 12 bank-table properties proved by k-induction, and their concurrent forms pass 15 runs in the simulator (`formal/README.rst`, section 7) | `make formal-sched` |
| setup slack at 480 MHz, ASAP7 slow corner, estimate after repair | >= 0 | -60.3 ps (missed), 229,424 cells, 21,940 registers | `make synth-sched` |
| setup slack at 480 MHz, ASAP7 slow corner, ideal clocks before repair | >= 0 | -221.0 ps (missed) | `make synth-sched` |

Synthesis reports its estimate with layout wires after repair and the
ideal-clock slack before repair. Three paths were fixed in the RTL on the way
to these figures. Each queue first formed its per-bank summaries in a loop
over its 32 entries that wrote a 128-bit vector by variable index, a serial
chain of about 300 gates (-20,085 ps); they are now formed per bank from a
decode of each entry. The late kill now reads a one-hot register of the
queued ACT's bank, an AND-OR with the live mask, instead of a 128-way select.
The adaptive-close decision is made per entry and travels with the column
pick.

Three more paths were taken apart without a change of behaviour. The
maintenance unit compares its target banks with the next summaries of both
queues a cycle ahead and keeps the targets flat over all ranks, so a rank
select and a 32-bit test of the current mode's queued banks no longer stand
between its registers and the held banks. Each queue registers the new
entry's row state and dependencies apart from the summaries of the entries it
keeps and merges them after the flops, which keeps the request ports' address
compare off the summary registers. The late kill's
bank register is loaded from the queued row source ahead of the row-slot mux
and qualified by the ACT flag in the issue cycle. Under the constraints of
section 2.1 of the specification (clock uncertainty, port drive and load, the
shares of the paths that cross the engine and the scheduler) the estimate's
worst path runs from `maint_banks` to `maint_ready` within the scheduler's
15 % share, and the worst paths before repair from the read request port
into the register unit's event counters and the read queue's free index.

The units are laid out one by one with `make pnr-sched`, both queues at 16
entries through their DEPTH parameter (`doc/sched/layout.rst`). The runs
below were made on this revision's RTL and constraints, and the bank table
and the top's own logic are not laid out. Each layout wrapper drives every
input of its unit from a port and brings every output to one. Slack is the
worst over all paths.

| Run | Cells | WC setup | WC hold | BC setup | BC hold | Unrouted nets | Router DRC | Equivalence |
|---|---|---|---|---|---|---|---|---|
| read queue, 16 entries | 46,625 | -54.5 ps (missed) | +69.4 ps | +370.3 ps | +21.5 ps | 0 | 0 | proved |
| write queue, 16 entries | 46,855 | -51.8 ps (missed) | +71.1 ps | +363.7 ps | +23.7 ps | 0 | 0 | proved |
| pick | 12,290 | +75.6 ps | +36.9 ps | +437.2 ps | +8.1 ps | 0 | 0 | proved |
| hazard | 13,844 | +64.8 ps | +34.3 ps | +420.3 ps | +6.8 ps | 0 | 0 | proved |
| registers | 3,797 | +65.1 ps | +58.0 ps | +625.2 ps | +14.1 ps | 0 | 0 | proved |
| maintenance | 4,712 | +84.4 ps | +58.3 ps | +441.3 ps | +9.6 ps | 0 | 0 | proved |
| issue | 3,255 | +33.6 ps | +40.4 ps | +150.3 ps | +6.8 ps | 0 | 0 | proved |

Both queues miss setup at WC on a path from a mask of the pick through the
queue to its column candidate (`cand_inelig_banks[95]` and
`cand_block_col_banks[104]` to `cand_col_valid`), which has 40 % of the
period between unit ports. The issue unit, whose inputs all have a minimum
delay of zero, needs a second hold repair after the clock tree with a higher
buffer cap (`syn/pnr/hold_repair.tcl`), and then meets hold at both corners.

The system test connects the engine and the scheduler by name, with the
scheduler's DRAM model, front end and reference model and the engine's rank
checker and reference model, and every assertion of both blocks bound. The
engine's figures measured through the real scheduler are reported below; they
are not new targets. Each 1 ms run is 480,000 cycles of random reads and writes
with about 20 random rate switches and random self-refresh entries.

| Figure | Base build | Tracker build | Target and test |
|---|---|---|---|
| refresh deadline missed, error bit raised or checker failure, all-bank and per-bank | none | none | `make test-sys`, rand_ab, rand_pb |
| ACT requests blocked by refresh, per-bank mode | 1.965 % | 1.556 % | `make test-sys`, rand_pb |
| ACT requests blocked by refresh, all-bank mode | 1.08 % | 1.26 % | `make test-sys`, rand_ab |
| VRR busy time, per-bank / all-bank mode | | 0.485 % / 0.472 % of bank-cycles | `make test-sys`, rand_pb, rand_ab |
| longest urgent wait at the maintenance port, largest over the 1 ms runs | 35 cycles (limit 48) | | `make test-sys`, rand_ab, rand_pb |

An ACT request counts as blocked by refresh when its bank was blocked for a
refresh cause at any time while the bank was closed with work queued for it.
The directed cases are the VRR reservation at the ceiling with the VRR's bank
blocked (vrr_ceiling), a reset of the engine alone and of the scheduler alone
in mid-traffic with an access in the first cycle after each (reset_engine,
reset_sched), self-refresh entry with credit owed (sr_full_credit), an
RAA_MMT commit that lowers the ceiling under queued traffic (mmt_commit) and
forced refreshes whose drain kills an ACT in flight (late_kill).

### 9.6 Known issues

Each line gives the issue and its reason.

- 480 MHz is missed in `make synth-sched`: -60.3 ps in the estimate after
  repair and -221.0 ps with ideal clocks before repair. The estimate's worst
  path runs from the maintenance request port to `maint_ready` within the
  scheduler's 15 % share of the request path (section 2.1 of the
  specification), timed with 80 ps of setup uncertainty, and `blocked` to
  `act_valid` misses by 4.7 ps within its 18.5 %. Before repair the worst
  endpoints are the register unit's event counters and the read queue's free
  index and count, reached from the read request port (`rd_bank`,
  `rd_rank`). The ideal-clock figure moves between runs of slightly
  different RTL by up to a few hundred picoseconds, because it times large
  fan-out nets without buffers.
- Layout is run unit by unit (section 9.5) and not for the whole block. The
  bank table and the top's own logic are not laid out, because the bank
  table's size follows the package geometry and has no parameter. The queues
  run at 16 entries, whose paths are shorter than those of 32. The budgets at
  the unit ports (30 % of the period on each side) are not measured, and no
  run times a path that crosses units. Both queues at 16 entries miss setup
  at WC by up to 54.5 ps on a path from the pick's masks to the column
  candidate (section 9.5). The other five units meet every criterion.
- Under a full write queue read mode gives way to WR_HIGH after one read
  (section 6.7 of the specification, the fix of the read starvation that the
  ordering model found), so in the random tests with a steady write stream the
  block serves 700 to 960 reads against 2,400 to 3,700 writes in 14,000
  cycles. The rule is as specified. perf_write_heavy reports its cost to read
  bandwidth under a full write queue (section 9.5) as a figure, without a
  target.
- The wait bounds (section 11 of the specification) hold only for
  HIT_CAP >= WR_MIN + 2, which the registers do not enforce, and younger reads
  can delay a read without limit. The bound tests run at three register sets
  that meet the condition, without maintenance, and count the hit-cap lapses
  L from above, because the hit count is not seen at the ports. A register
  set below the condition and an unlimited stream of younger reads are not
  tested.
- The Murphi models are cut to one read entry (ordering) and one write entry
  (pipeline), and their cuts are listed in `model/README.rst`. The pipeline
  model's deadlock detection fires when the whole pipeline stops but not on
  a stall of one bank, and it has no bounded-wait check. The ordering model
  takes about 4 min 40 s of its 5 min 30 s limit on a loaded machine.
- Scheduler coverage is not part of CI. `make coverage-sched` runs the whole
  list with coverage and reports it; on a clean export of this revision it
  took 764 s of processor time for its builds and 82 runs (section 9.5). The
  one branch not reached is the target decode of the maintenance codes 5 to
  7, which section 7.1 of the specification says the engine never presents.
- Mutant m04 of `dv/sched/mutants/table.tsv` (the tWR term of the bank
  table's auto-precharge point compared with > instead of >=) reaches no
  port of the scheduler. It is killed by `rep_ap_exact` only through the
  bank table checker's `a_rank_pre_point`, an assertion on the bank table's
  PREab readiness (`dv/sched/mutants/README.rst`, section 5).
- The proofs (`formal/README.rst`, section 7) cover the queues at DEPTH 4 and
  the bank rules tRCD, tRP (with the auto-precharge point), tRAS, tRTP, tWR,
  tRC and tFAW of one bank at a time. Progress within the bound of section 11.2 of the specification is
  not proven, a queue proof at DEPTH 8 did not finish in 5 minutes, and the
  row state, the pick's masks, tRRD, tREFSBRD, the column rules and the rank
  switch have no proof. A closing bank's PRE readiness that leaves out the
  RD term (planted fault b16 of `formal/README.rst`, section 7) is caught
  only by the proof, and so is a tRC limit one cycle short, because at the
  reset values tRC equals tRAS + tRP and no test gives tRC the last word.
- CI on two cores took 52 min 53 s in one run of this revision, 55 min 55 s
  and 96 min 19 s in one run of each of the two revisions before (section
  7), each with the machine's other cores busy for part of it. The
  difference between the last two of those was not explained, and
  run-to-run scatter has not been measured. The largest
  parts of the scheduler's share are the system test's two builds and its
  1 ms runs, the scheduler mutants and the top-level testbench's build. The
  bank-table property checker is bound in every bank table, the system
  test's included.
- The system test runs one seed per test.
