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
corners, WC (SS libraries) and BC (FF libraries). In the base run the clock
tree may spend up to 10 % of the period on useful skew (``PNR_USEFUL_SKEW``
in ``tools/flow.mk``): the registers that drive ``blocked`` get a clock about
80 ps earlier than the latest registers, which their input paths, with more
than 250 ps of slack, can give, and hold is repaired again after the tree.
The register-file macros of the tracker enter through ADDITIONAL_LEFS and
ADDITIONAL_LIBS with a placement halo of 2 um.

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

=======  =======  =========  ==============  ==========  ===================================================
Build    Cells    Registers  Ideal clock     Estimate    Worst path, ideal clock
=======  =======  =========  ==============  ==========  ===================================================
base     40,025   5,821      +2.5 ps         -41.8 ps    refresh event register of the accounting unit
                                                         through two adder chains to a blocked register of
                                                         the bank guard
tracker  119,815  19,185     -4.1 ps         -58.7 ps    register-file read of a table pipeline through its
                                                         maximum-count tree to the stage-2 register
=======  =======  =========  ==============  ==========  ===================================================

Both builds miss the clock in the estimate after repair, and the tracker
build also misses it before repair. The ideal-clock figure leaves large
fan-out nets unbuffered, and it moves by tens of picoseconds between runs of
slightly different RTL.

The worst path of the base build before repair is real logic depth, and it
meets the clock by 2.5 ps. The refresh event register drives a net of fan-out
64, about 210 ps before buffering, ahead of two ripple-carry chains of eight
stages each in series.
The worst paths of the estimate end at output ports whose budgets are those
of section 2.1 of the interface specification. In the base build the output
register of the arbiter reaches ``req_valid`` through the gate with
``rst_n`` (one NOR2) and misses the request port's budget of 20 % by
41.8 ps, and a blocked register reaches ``blocked`` through an inverter and
misses its budget of 16.5 % by 36.2 ps. The same ports meet their budgets
after layout (section 3), where the worst setup path of the base run ends at
``blocked`` with +0.6 ps. The worst path between registers in the estimate
has +27.0 ps, from the refresh event register of the accounting unit to a
blocked register of the bank guard.

The worst path of the tracker build's estimate is the same ``req_valid``
path, with -58.7 ps, followed by ``blocked`` (-49.4 ps). Its worst paths
between registers miss by 4.5 ps, from the refresh event register of the
accounting unit to one of its threshold flags, and by 0.2 ps, from the issue
event bank mask of the arbiter to a management-threshold flag. The worst path
before repair lies in a table pipeline, from a register-file read through the
maximum-count tree into the stage-2 register. The table pipeline synthesized alone (run trk_pipe of ``make
pnr``) has +59.3 ps before repair. The cause of the difference has not been
looked into.

The VRR generator takes the issued VRR's bank mask one-hot from the issue
event, gated by rank and command, so the bank encode and decode are off the
path from the arbiter to the candidate row. No path through the VRR
generator is among the 20 worst endpoints before repair or among the paths
that the estimate lists.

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
base        45,826  5,823.2     +0.6 ps      +55.0 ps     +113.1 ps    +14.2 ps    0         0
trk_pipe    13,637  3,011.8     +64.9 ps     +41.6 ps    +450.1 ps    +7.3 ps     0         0
vrr_gen     6,461   816.7       +116.9 ps    +63.9 ps    +518.2 ps    +19.2 ps    0         0
==========  ======  ==========  ===========  ==========  ===========  ==========  ========  ==========

Every row was measured on this revision by one run of ``make pnr``.
The worst paths of each run are listed below.

==========  ==========================================  ==============================================
Run         Worst setup path (WC)                       Worst hold path (BC)
==========  ==========================================  ==============================================
base        blocked register of the bank guard to       first to second flop of the self-refresh
            ``blocked``, through an inverter and the    request synchronizer
            output buffer
trk_pipe    ``lane_rank`` to ``mit_valid``              stage-2 to stage-3 register of the table word
vrr_gen     ``vrr_banks`` to the candidate row          ``vrr_room`` to ``cand_valid``
            register
==========  ==========================================  ==============================================

The worst setup path between registers in the base run has +257.9 ps at WC,
from the issue event bank mask of the arbiter to a blocked register of the
bank guard. The clock skew report's pair has 214.9 ps of latency at a balance
register of a credit timer and 134.3 ps at a blocked register, 80.6 ps of
skew planned by the tree.

Each routed netlist was proved equal to the RTL of its top. The table pipeline
holds 13 register-file macros, which are compared at their pins. The table
below gives the wall-clock time of each step in the same run, with the three
layouts run side by side at three threads each on an eight-core machine that
other jobs shared. The whole target took about three minutes.

==========  ==========  ======  ===========
Run         Synthesis   Layout  Equivalence
==========  ==========  ======  ===========
base        8 s         125 s   18 s
trk_pipe    2 s         56 s    3 s
vrr_gen     1 s         49 s    3 s
==========  ==========  ======  ===========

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
