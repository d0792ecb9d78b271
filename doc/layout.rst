.. ============================================================================
.. layout.rst : place and route of both builds on ASAP7
.. ============================================================================

==========================
Cornet-RFM layout on ASAP7
==========================

1. Flow
=======

Each layout run takes the synthesized netlist of one top through the stock
OpenROAD-flow-scripts flow on ASAP7, from floorplan to GDS, with the settings
in ``syn/pnr/config.mk`` and the constraints in ``syn/crn.sdc``. The clock is
480 MHz (2,083 ps). Every port has a maximum delay of 30 % of the period and a
minimum delay of zero, except the ports whose budgets are given in section
2.1 of the interface specification (``rst_n``, ``blocked``, the request
port, ``req_ready`` and the ACT lanes). The clock has a setup uncertainty of
50 ps, for the jitter of the clock source and the on-chip variation that the
flow does not derate, and a hold uncertainty of 20 ps, for the variation of
the skew. Every input is driven by a BUFx2 and every output drives 2 fF, a
BUFx2 input with about 10 um of wire. Timing is repaired and reported at two
corners, WC (SS libraries) and BC (FF libraries). The register-file macros
of the tracker enter through ADDITIONAL_LEFS and ADDITIONAL_LIBS with a
placement halo of 2 um.

Synthesis reads ``syn/crn_synth.sdc`` after ``syn/crn.sdc``. It holds a false
path from ``rst_n``, because the reset is not buffered before placement and
its fan-out would otherwise decide the slack of the whole block, and a setup
uncertainty of 80 ps, which adds 30 ps for the skew of the clock tree that
synthesis does not build. Layout reads ``syn/crn.sdc`` alone, so the reset is
timed there once the flow has buffered it.

A run passes when every net is routed, the router reports no DRC violation,
and the worst setup and hold slack are zero or more at both corners. The
routed netlist is then proved equal to the RTL of the same top by the
equivalence checker. ``make pnr`` runs all of this, and the figures come from
``syn/pnr/figures.py``, which reads the figures that
``syn/pnr/final_figures.tcl`` writes at the end of the flow and the router's
DRC report.

2. Runs
=======

The base build (about 39,000 cells) is laid out whole. The tracker build
(about 120,000 cells) is above the 40,000 cells that a whole run takes, so
its tracker is laid out unit by unit. The table below lists the runs.

==========  ===================  =========================================================
Run         Top                  Contents
==========  ===================  =========================================================
base        ``crn_rfm_engine``   base build (TRACKER_EN = 0), whole
trk_pipe    ``crn_trk_pipe``     table pipeline of one rank with its register-file macros
vrr_gen     ``crn_vrr_gen``      victim-row generator of one rank
==========  ===================  =========================================================

The tracker build is the base build plus four copies of the table pipeline
and four of the victim-row generator, one of each per rank, and a few
registers that feed them the ACT lanes and the issued VRR. The copies differ
only in their rank number, which selects the lane ACTs they take, so one copy
of each unit stands for all four. The rest of the tracker build is the logic
of the base run, which is laid out whole.

A path that crosses from the base logic into a tracker unit is timed at the
unit's ports, where the constraints give the outside logic 30 % of the period
(625 ps). The table below gives what drives each input of the two units in the
tracker build, from the RTL.

==================================  =========  ================================================
Input                               Unit       Driven in the tracker build by
==================================  =========  ================================================
``trk_en``, ``trk_period``,         both       active configuration register, directly
``blast_radius``, ``row_max``
``lane_valid``, ``lane_rank``,      trk_pipe   lane registers of the tracker, directly
``lane_bank``, ``lane_row``
``vrr_row``                         trk_pipe   issue event register of the arbiter, directly
``vrr_ok``                          vrr_gen    eligibility register of the accounting unit,
                                               directly
``cand_held``                       vrr_gen    source flags of the arbiter's output register,
                                               directly
``mit_bank``, ``mit_row``,          vrr_gen    stage registers of the table pipeline, directly
``hold_bank``
``vrr_valid``                       both       issue event registers of the arbiter (valid,
                                               command, rank) through a compare
``vrr_bank``                        both       issue event bank mask of the arbiter through a
                                               32-to-5 encoder
``active``                          vrr_gen    rank state register of the credit timer through
                                               a compare
``mit_valid``, ``hold_set``         vrr_gen    write enable of the table pipeline, its stage
                                               registers through its cancel logic
``vrr_room``                        vrr_gen    queue count register of the table pipeline
                                               through a compare
``pending``                         trk_pipe   victim generator, the OR of each bank's victims
                                               left after the issued VRR
==================================  =========  ================================================

``vrr_ok`` leaves the accounting unit from a register since the eligibility
check moved one cycle ahead (section 5.4 of the interface specification), so
the worst path of the full tracker build no longer crosses it. The last six
rows are not driven directly by a register. Their arrival at the unit pin in
the synthesis of the full build has not been measured. Synthesis flattens the
tracker, so no net of its netlist marks a unit pin, and keeping a unit whole
in a trial on a small design did not let its pins be named in a timing
report. Their 625 ps input delay in the unit runs is therefore not justified
by a measurement. Every such crossing is a path of the full tracker build,
which ``make synth-tracker`` times whole at the slow corner, and that is the
only figure for them.

The figures of both builds synthesized whole at the slow corner are given
below, as measured by ``make synth-base`` and ``make synth-tracker``. The
ideal-clock slack times the netlist as written, before any repair, and the
estimate is synthesis's estimate of the layout after repair.

=======  =======  ==============  ==========  ===================================================
Build    Cells    Ideal clock     Estimate    Worst path, ideal clock
=======  =======  ==============  ==========  ===================================================
base     38,904   -43.1 ps        +7.8 ps     tREFI field of the active configuration to the
                                              owed-credit register of a credit timer
tracker  118,026  -35.0 ps        +0.3 ps     refresh event register of the accounting unit
                                              through two adder chains to a blocked register of
                                              the bank guard
=======  =======  ==============  ==========  ===================================================

Both builds meet the clock with the estimate after repair and miss it before
repair. A second run of the base build on the same RTL gave the same figures,
so the ideal-clock figure does not vary between runs of one netlist. It
leaves large fan-out nets unbuffered, and it moves by tens of picoseconds
between runs of slightly different RTL.

The worst path of the base build is real logic depth. The credit timer's
accumulator wrap (accumulator plus step minus tREFI) is a 24-stage
ripple-carry chain of about 1,300 ps, each stage with a fan-out of one. The
three nets behind it, with fan-outs of 11, 31 and 15, add about 450 ps before
buffering, which repair recovers. The worst path of the tracker build lies
outside the tracker and is of the same kind: two ripple-carry chains in
series, with one net of fan-out 29 at their head.

The VRR generator takes the issued VRR's bank mask one-hot from the issue
event, gated by rank and command, so the bank encode and decode are off the
path from the arbiter to the candidate row. That path is still the worst
path of the tracker build's estimate after repair, with a margin of 0.3 ps.
No path through the VRR generator is among the 20 worst endpoints before
repair.

Two further effects of a full layout are not covered by the unit runs: wires
between the units, which are longer in one large floorplan, and the routing
congestion of the full tracker build.

3. Results
==========

The following table gives the figures of each run, as measured by
``make pnr``. Cells exclude fill, tap
and decap cells, and the area is that of the cells and macros. Slack is the
worst over all paths, ports included.

==========  ======  ==========  ===========  ==========  ===========  ==========  ========  ==========
Run         Cells   Area (um2)  WC setup     WC hold     BC setup     BC hold     Unrouted  Router DRC
==========  ======  ==========  ===========  ==========  ===========  ==========  ========  ==========
base        43,346  5,542.3     +366.8 ps    +65.7 ps    +632.4 ps    +29.2 ps    0         0
trk_pipe    12,625  2,917.3     +327.6 ps    +45.8 ps    +592.4 ps    +19.3 ps    0         0
vrr_gen     6,329   800.2       +139.4 ps    +71.5 ps    +589.1 ps    +23.6 ps    0         0
==========  ======  ==========  ===========  ==========  ===========  ==========  ========  ==========

Every row was measured on the release revision by one run of ``make pnr``,
which took 272 seconds on six cores for the three layouts and their
equivalence proofs.

Each routed netlist was proved equal to the RTL of its top. The table pipeline
holds 13 register-file macros, which are compared at their pins.

The netlist checks run on the synthesized netlist of the base build. They are
listed below and run by ``make netlist-checks``.

===============  ================================================================  ======
Target           Check                                                             Result
===============  ================================================================  ======
``gate-test``    ``deadline_ab_short`` (seed 1), the first 50,000-cycle step of    passed
                 ``deadline_ab``, in the top-level testbench without the bound
                 assertions
``gate-xstart``  every register starts at X, reset is held for four cycles with    passed
                 the inputs idle, and ``req_valid``, ``blocked``, ``sr_ack``,
                 ``pready``, ``pslverr`` and ``irq`` are known in each of the 64
                 cycles that follow
===============  ================================================================  ======

4. Limits
=========

The unit runs of the tracker stand for the full tracker build only as far as
section 2 says. The XOR2 and XNOR2 cells (drive strengths xp5, x1 and x2) and
the SN output of HAxp5 differ in their timing groups between the corners. At
the WC corner (SS libraries) each input has two conditional groups to the
output, one positive-unate and one negative-unate. The BC corner (FF
libraries) has the same two and in addition one unconditional non-unate group
per input. So the BC corner has one group more per input, and every arc from
an input to the output of these cells has a table at both corners: no arc is
left untimed at either corner by the difference. The register-file macro has
one Liberty model, which is used at both corners. The gate-level checks run
without timing (no specify blocks) on the platform's typical-corner cell
models.
