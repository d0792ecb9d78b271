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
minimum delay of zero. Timing is repaired and reported at two corners, WC (SS
libraries) and BC (FF libraries). The register-file macros of the tracker
enter through ADDITIONAL_LEFS and ADDITIONAL_LIBS with a placement halo of
2 um.

Synthesis reads ``syn/crn_synth.sdc`` after ``syn/crn.sdc``. It holds one
exception, a false path from ``rst_n``, because the reset is not buffered
before placement and its fan-out would otherwise decide the slack of the
whole block. Layout reads ``syn/crn.sdc`` alone, so the reset is timed there
once the flow has buffered it.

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
(625 ps). Most of these inputs come straight from registers: the ACT lanes,
and the issued command of the arbiter through a decode of its rank and bank.
The exception is ``vrr_ok``, which the accounting unit forms from a bank's
count, the pending VRRs and RAA_MMT with an add and a compare. Its arrival in
the full design has not been measured, and the worst path of the full tracker
build in ``make synth`` is exactly this crossing, from RAA_MMT through
``vrr_ok`` to the candidate row of the VRR generator. For that path the unit
run is not a bound, and the synthesis estimate of the full build is the only
figure.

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
base        43,015  5,482.5     +355.0 ps    +65.5 ps    +605.8 ps    +26.7 ps    0         0
trk_pipe    13,224  2,951.2     +180.6 ps    +57.8 ps    +528.3 ps    +25.2 ps    0         0
vrr_gen     5,552   728.0       +57.1 ps     +59.4 ps    +460.9 ps    +15.9 ps    0         0
==========  ======  ==========  ===========  ==========  ===========  ==========  ========  ==========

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
section 2 says. The FF libraries of the BC corner lack one timing group of
the XOR and XNOR cells that the SS libraries have, so these arcs are left
untimed at BC. The register-file macro has one Liberty model, which is used
at both corners. The gate-level checks run without timing (no specify
blocks) on the platform's typical-corner cell models.
