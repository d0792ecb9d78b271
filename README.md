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

The interface, registers and every ordering rule are specified in
`doc/interface.rst`. The hot-row tracker and its activation bound are described
in `doc/tracker.rst`, the design review in `doc/design_review.rst`, and the
test plan with its cover points in `doc/test_plan.rst`.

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
  at FORCE_LEVEL and a sticky late-refresh error.
- All-bank refresh (REFab) and same-bank refresh (REFsb) rounds, each set exactly
  once per round, with set choice by the scheduler's pending mask, forced drain,
  and the per-bank pull-in rule.
- 128 saturating RAA counters, decremented by refresh and RFM, RFMsb or RFMab
  requests at RAA_IMT, a ceiling block at RAA_MMT from the cycle after the ACT.
- A deadline arbiter with four classes, urgent replacement of a waiting request,
  class-3 bank reservation and one command per cycle, and a guard that holds
  every timed window exact to the cycle.
- Self-refresh entry with settling, abort and exit, rank enable with a
  conservative start, and a reset of the engine alone that loses no protection.
- Tracker build: a 16-entry space-saving table per bank with periodic
  mitigation, VRR with blast radius 1 to 4, the VRR reservation at the ceiling,
  and VRR activations entered into the table.
- APB4 registers with a shadow set loaded at round boundaries, range checks,
  sticky errors with first-offender capture, interrupt and per-rank command
  counters. The C header is `sw/crn_regs.h`.

## 3. Builds and targets

The test command is `make ci`, which runs `lint`, `elab`, `test`, `test-long`
and `formal` and ends with a line `N passed, N failed`. CI runs the same
targets through `.ci/run`, which installs the Debian packages it needs,
checks that the tools are on the PATH, and starts `test-long` beside the other
steps because it depends on none of them. Every step sizes its parallel jobs
from `nproc`. The base build is `rtl/base.f` and the tracker build is
`rtl/tracker.f` with `TRACKER_EN=1`. The register-file macro model for
simulation is `dv/models/fakeregfile_32x46.sv`; synthesis maps the RAM wrapper
onto the ASAP7 macro instead.

The make targets are listed below.

| Target | What it runs |
|---|---|
| `make ci` | `lint`, `elab`, `test`, `test-long` and `formal`: the command that CI runs |
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on both builds, waivers with reasons in `rtl/lint_waivers.vlt` |
| `make elab` | synthesis elaboration check on both builds: no latch, combinational loop, undriven or multiply driven net |
| `make test` | every test in `dv/tests/list.txt` in Verilator with assertions on, from random initial state |
| `make test-sim` | the same list in the team simulator |
| `make synth` | synthesis of both builds on ASAP7, slow corner, 480 MHz |
| `make test-long` | the two 64 ms tests in the team simulator |
| `make formal` | SymbiYosys proofs in `formal/`, then their concurrent SVA in the simulator |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv`, each on a copy (not in CI yet) |
| `make coverage` | the test list once, built with line and cover-point coverage, then the report of `doc/test_plan.rst` section 2 (not in CI yet) |
| `make coverage-report` | the coverage report alone, on the data of an earlier `make coverage` (or of `COVERAGE=1 make test` with `COV_OUT=build/tests/verilator`) |

The team tools and their versions are listed in `tools/README.rst`.

## 4. Measured results

The figures below were measured on this revision. Each row names the make
target and test that produced it. Targets are the requirement figures.

| Figure | Target | Measured | Target and test |
|---|---|---|---|
| REFab per rank in 30,720,000 cycles at TREFI 3,750.0 | exactly 8,192 | 8,192 on each of 4 ranks | `make test-long`, window_64ms_ab |
| per-bank rounds per rank in the same span | exactly 8,192 | 8,192 (32,768 REFsb) on each rank | `make test-long`, window_64ms_pb |
| refresh-busy time, saturated all-bank, 1x, TREFI 3,744 | 4.49 % +/- 0.05 | 4.485 % to 4.488 % per rank | `make test`, busy_fraction_1x |
| refresh-busy time, saturated all-bank, 2x | 8.97 % +/- 0.05 | 8.974 % per rank | `make test`, busy_fraction_2x |
| ACT requests blocked by refresh, per-bank mode, random reads at 1x | at most 2 % | 1.46 % of 153,577 | `make test`, per_bank_reads |
| cycles with every bank of an active per-bank rank blocked | none | none | `make test`, per_bank_reads, dr3_pb_backlog |
| RAA count, one bank, every bank of a rank, and all ranks hammered at one ACT per 22 cycles | never above RAA_MMT | never above RAA_MMT | `make test`, rfm_hammer |
| refresh-busy time, saturated all-bank, 1x, tracker build with hot rows | 4.49 % +/- 0.05 | 4.487 % to 4.488 % per rank, 30,917 VRRs in the run | `make test`, busy_fraction_1x (tracker) |
| ACT requests blocked by refresh, per-bank mode, random reads at 1x, tracker build with hot rows | at most 2 % | 1.14 % of 237,603 | `make test`, per_bank_reads (tracker) |
| cycles with every bank of an active per-bank rank blocked, tracker build, tracker blocks included | none | none | `make test`, per_bank_reads (tracker) |
| RAA count, all ranks hammered, tracker build with hot rows | never above RAA_MMT | never above RAA_MMT (192) | `make test`, rfm_hammer_all (tracker) |
| highest RAA count, R = 4 with RFM withheld (tracker build) | at most RAA_MMT (48) | 48 | `make test`, dr1_vrr_ceiling |
| rows over the device threshold, 16 aggressors per bank with decoys | none | none | `make test`, hot_rows |
| VRR bank-busy time, uniform random traffic, 0.7 ACT per cycle | under 1 % | 0.85 % mean, 0.92 % worst bank | `make test`, vrr_overhead |
| line and branch coverage of the RTL, base build | 90 % each | 100.0 % lines (782 of 782), 100.0 % branches (306 of 306) | `make coverage` |
| line and branch coverage of the RTL, tracker build | 90 % each | 99.5 % lines (1,034 of 1,039), 99.5 % branches (381 of 383) | `make coverage` |
| cover points of `doc/test_plan.rst` | every point hit | 70 of 71 hit, 2 listed unreachable | `make coverage` |
| setup slack at 480 MHz, base build, ASAP7 slow corner | >= 0 | +9.4 ps (estimate with layout wires), 38,613 cells | `make synth` |
| setup slack at 480 MHz, tracker build | >= 0 | +43.2 ps (estimate with layout wires), 116,344 cells | `make synth` |

Synthesis reports a second, ideal-clock figure before its repair step
(-136 ps base, -247 ps tracker). The positive figures above are after repair,
with estimated wires. Place and route has not been run, so neither figure is a
signed-off timing result.

## 5. Known issues

Each line gives the issue and its reason. Tests that fail for a listed reason
stay in `dv/tests/list.txt` and are named in `dv/tests/known_issues.txt`.

- `reset_traffic` seed 2 of the tracker build fails: after an engine-only
  reset in per-bank mode the engine starts with an empty round (interface
  specification, section 7.2), while the DRAM's round still holds the sets
  refreshed before the reset, and the rank checker sees set 1 of rank 0
  refreshed twice in one round (cycle 161,226). The specification does not
  say how an engine reset meets a partial round. The test passed before only
  because of where its resets fell; the register sweep after each reset moved
  the later commands.
- `refresh_pullin_zero` (refresh unit testbench) fails by design of the
  specification change: it drives PULLIN_MAX = 0, which the register unit now
  refuses, because settling from a balance of 1 ends at -3.
- The 2 % limit on ACT requests blocked by refresh is met at 1x only. At 2x the
  REFsb windows alone cover 3.4 % of each bank's time, and a run with random
  rates measured 2.19 %.
- The VRR overhead target has no stated traffic level. At the reset values
  the VRR busy time is about 1.53 times the ACT rate per bank per cycle, so
  the 1 % line is crossed at about one ACT per 153 cycles per bank.
- The tracker's activation bound contains the growth of the table minimum
  (bank ACTs / 16) since a row's last mitigation, as derived in
  `doc/tracker.rst`. Over a full 64 ms window at the maximum ACT rate that term
  is about 87,000, so the tracker protects only devices whose threshold is
  above it. The tests set the threshold from the bound for their own length.
- The two 64 ms tests run in the team simulator only (`make test-long`, about
  14 minutes each). The Verilator build of the full testbench runs at about
  6,900 cycles per second of CPU time (`make test`, busy_fraction_1x), so one
  64 ms test of 30,720,000 cycles would take it about 75 minutes.
- In Verilator the ACT-lane logic and the accounting and guard logic behind
  it are evaluated at both clock edges. Test sequences write settings of the
  scheduler model (ready mode, injected ACTs), so Verilator evaluates that
  logic whenever a process resumes, including the clock process at the
  falling edge. These functions took about a quarter of the run time in a
  profile of busy_fraction_1x, so one evaluation per cycle would save about
  an eighth.
- The tracker keeps one ACT per rank per cycle: of two ACTs to one rank in one
  cycle (a protocol error) lane 1 is not entered into the table.
- In the tracker build the top-level tests of the base build run with TRK_EN
  set at the reset TRK_PERIOD and BLAST_RADIUS and three hot banks per rank
  (`+TRK_OFF` turns this off). Under VRR overload the tracker can hold every
  bank that refresh leaves free (section 11.3 of the interface
  specification), so the rank checker counts cycles with every bank of a rank
  blocked with the tracker's help and only `per_bank_reads` fails on them.
- Mutants (`make mutants`, deliberate test bugs on copies): of the 30 rows of
  `dv/mutants/table.tsv`, 24 were killed by their unit tests and 6 survived:
  m09 (`crn_vrr_gen` held-candidate switch) and five reset-value faults (m17,
  m26 in the credit timer, m21, m29 in the refresh sequencer, m30 in the tracker
  pipeline). None has a new test or an equivalence proof yet, so the target is
  not in CI.
- The bounded-balance proof of the credit timer runs at a reduced TREFI
  (16.0 to 17.0 cycles); at full scale it did not finish. Per-bank mode,
  self-refresh and the URGENT_LATE timer are not in the proofs.
- The cover point c_trk_normalize (every count of a table at 32,768 or more)
  needs about 16 x 2^15 table updates of one bank. The table pipeline bench's
  normalize test (`dv/unit/crn_trk_pipe_tb.sv`) makes them in 4,238,520
  cycles and is in the CI list. Run alone with `COVERAGE=1 dv/run_tests.sh
  verilator` it passed in 18 s, and `make coverage-report` on that run counts
  the point hit. The full `make coverage` run has not been repeated since, so
  the cover-point figure above is still that of the run without this test. The
  tracker unit bench's normalize test, which reaches normalization in the
  full tracker, stays in the long list and has not been run.
- dr10_spacing_error turns two tracker assertions off with `$assertoff` over
  its error window. In Verilator no cover point of the block was counted over
  that window, so the other assertions are probably off there too.
- Exclusions from the coverage figures, each with its reason, are in
  `dv/coverage/exclusions.txt`. The balance saturation at 127 in the credit
  timer is reachable by a scheduler that breaks the urgent rule for over 100
  slots, and the specification gives no value for it.
- Not run yet: place and route (`make pnr`),
  equivalence of a routed netlist, a gate-level test and the start from X of
  the synthesized netlist. The per-landing CI took 33 minutes on a loaded
  machine, above its ten-minute aim, mainly because of the 64 ms tests.
