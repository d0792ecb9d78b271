.. ============================================================================
.. layout.rst : command scheduler place and route on ASAP7
.. ============================================================================

=================================
Command scheduler layout on ASAP7
=================================

1. Flow
=======

The command scheduler is laid out unit by unit with the flow of the engine
(Cornet-RFM layout on ASAP7, section 1). Each run synthesizes one top, takes
the netlist through the stock OpenROAD-flow-scripts flow on ASAP7 from
floorplan to GDS with the settings in ``syn/pnr/config.mk``, and proves the
routed netlist equal to the RTL of the same top with the equivalence checker.
The clock is 480 MHz (2,083 ps). Timing is repaired and reported at two
corners, WC (SS libraries) and BC (FF libraries). Every run reads one
constraint file, ``syn/sched_unit.sdc``, and synthesis reads
``syn/sched_unit_synth.sdc`` after it, with the false path from ``rst_n``
that holds only before placement.

A run passes when every net is routed, the router reports no DRC violation,
the worst setup and hold slack are zero or more at both corners, and the
equivalence checker proves the routed netlist equal to its RTL. ``make
pnr-sched`` runs all of this, and ``syn/pnr/figures.py`` prints the figures.

2. Runs
=======

The whole block is 227,494 cells in ``make synth-sched`` on that revision
(223,913 on the current RTL), far above the
40,000 cells that a run takes whole. A queue is above that size alone: at 16
entries it already takes 38,062 cells, and its age matrix and same-bank pairs
grow with the square of the depth. The five smaller units are laid out one by
one, and both queues at a reduced depth. The table below lists the runs.

============  ==========================  ==================================================
Run           Top                         Contents
============  ==========================  ==================================================
sched_rq16    ``crn_sched_queue_flat``    read queue, DEPTH = 16, WRITE = 0
sched_wq16    ``crn_sched_queue_flat``    write queue, DEPTH = 16, WRITE = 1
sched_pick    ``crn_sched_pick_flat``     FR-FCFS pick of both slots with its masks
sched_hazard  ``crn_sched_hazard_flat``   address order and row state of new requests
sched_regs    ``crn_sched_regs_flat``     APB4 registers, status, counters and errors
sched_maint   ``crn_sched_maint_flat``    maintenance holds and row-slot candidate
sched_issue   ``crn_sched_issue_flat``    slot registers, late kill, handshake, ACT monitor
============  ==========================  ==================================================

The units connect through SystemVerilog interfaces, which the flow does not
take as ports. Each run's top is therefore a layout wrapper in
``syn/pnr/sched/`` that instantiates one unit and its interfaces and connects
every modport signal to a flat port named after the interface and the signal
(``cfg_timing``, ``rq_col_valid``). A port that is also a port of the block
keeps its name (``blocked``, ``maint_valid``, ``act_row``). The wrappers hold
no logic. They sit in ``syn/`` rather than ``rtl/sched/`` because they belong
to the layout runs and not to the block: ``rtl/sched.f`` does not list them,
so lint, the tests and the block's synthesis never read them. Each run reads
the files of ``rtl/sched.f`` and then its wrapper.

Every queue entry holds its dependency bits on all 32 reads and 32 writes,
whatever its own depth, so a queue at 16 entries keeps every kind of logic of
the full queue. Its age matrix, same-bank pairs, oldest choices and bank
summaries are built for 16 entries instead of 32. The largest power of two
that stays under 40,000 cells is 16 (38,062 cells for the read queue). The
paths of a queue grow with its depth: the oldest choice is a 16-input AND per
entry instead of a 32-input one, and the bank summaries OR 16 entries per
bank. The 16-entry runs therefore say nothing about the timing of the 32-entry
queues, which ``make synth-sched`` times only as part of the whole block.

The bank table is not laid out. Its size follows the geometry of
``crn_sched_pkg`` (4 ranks of 32 banks, each with its timers), and the module
has no parameter, so a reduced size would need a change of the RTL. It was
not synthesized alone, so its own cell count has not been measured here. The logic of ``crn_sched``
itself (input registers, request ready, drops, pending banks, rank closed and
idle status) is not laid out either, and neither is the whole block.

3. Constraints at the unit ports
================================

A port of a unit is an internal net of the block. ``syn/sched_unit.sdc`` gives
every unit input a maximum delay of 30 % of the period (625 ps) and every
unit output a maximum output delay of 30 %, as at the block's ports, and a
minimum delay of zero on both. A path from a unit input straight to a unit
output therefore has 40 % of the period. Ports that are also ports of the
block keep the delays of ``syn/sched.sdc``, which are listed below.

==============================================  ============  ============
Ports                                           Delay         Runs
==============================================  ============  ============
``blocked``                                     input, 10 %   sched_issue
``maint_valid``, ``maint_urgent``,              input, 15 %   sched_maint,
``maint_cmd``, ``maint_rank``,                                sched_issue
``maint_banks``, ``maint_row``
``maint_ready``, ``act_valid``, ``act_rank``,   output, 70 %  sched_issue
``act_bank``, ``act_row``
==============================================  ============  ============

The hazard unit holds no register and has no clock port. Its paths are timed
from and to a virtual clock of the same period, and its equivalence check
names no clock.

The 30 % budgets at the unit ports are not justified by a measurement.
Several unit inputs are driven in the block through logic of another unit
rather than by a register, for example the candidates of the queues, which
come from the oldest choice, into the pick, and the picks into the slot
registers of the issue unit. The worst path of the whole block in ``make
synth-sched`` runs from the maintenance unit through the held banks, the
queue's entry eligibility and its oldest row choice into the row-slot
register, across three units. No unit run times such a path as a whole, so
the unit results do not show that the block meets 480 MHz.

4. Floorplan
============

Several units have thousands of ports and few cells: the pick has 7,376
port bits for about 900 um2 of cells. At the engine's core utilization of
45 % their die edge is too short for the pins, and the flow stops at pin
placement. Each scheduler run places a pin on every track of the edge layers,
M4 and M5 (the engine's runs use every second track), and the units whose
pins set the die size run at a lower core utilization, as listed below. The
settings are passed per run to ``syn/pnr/config.mk``.

============  ===========  ================
Run           Port bits    Core utilization
============  ===========  ================
sched_rq16    5,944        30 %
sched_wq16    5,944        30 %
sched_pick    7,376        8 %
sched_hazard  6,203        10 %
sched_regs    422          45 %
sched_maint   4,170        8 %
sched_issue   553          45 %
============  ===========  ================

5. Results
==========

The following table gives the figures of each run, as measured by ``make
pnr-sched`` on the scheduler RTL of revision 4238d6c. Cells exclude fill, tap
and decap cells, and the area is that of the cells. Slack is the worst over
all paths, ports included.

============  ======  ==========  ==========  =========  ==========  =========  ========  ==========
Run           Cells   Area (um2)  WC setup    WC hold    BC setup    BC hold    Unrouted  Router DRC
============  ======  ==========  ==========  =========  ==========  =========  ========  ==========
sched_rq16    45,711     5,564.1  +9.8 ps     +89.9 ps   +422.9 ps   +40.7 ps   0         0
sched_wq16    45,676     5,572.8  +40.1 ps    +71.2 ps   +441.0 ps   +34.0 ps   0         0
sched_pick    11,460     1,173.4  +93.1 ps    +43.1 ps   +472.9 ps   +16.5 ps   0         0
sched_hazard  14,129     1,423.2  +106.0 ps   +18.2 ps   +472.9 ps   +9.5 ps    0         0
sched_regs     3,729       488.2  +107.6 ps   +54.9 ps   +697.8 ps   +17.5 ps   0         0
sched_maint    3,687       391.6  +145.4 ps   +47.3 ps   +504.6 ps   +14.1 ps   0         0
sched_issue    2,146       249.9  -77.1 ps    +37.9 ps   -37.3 ps    +11.2 ps   0         0
============  ======  ==========  ==========  =========  ==========  =========  ========  ==========

The following table gives the cells of each run after synthesis, the result
of the equivalence check of the routed netlist with the RTL of its top, the
wall-clock time of each step and the verdict of the run against the criteria
of section 1.

============  ==========  ===========  =========  ======  ===========  ========
Run           Synthesis   Equivalence  Synthesis  Layout  Equivalence  Verdict
              cells                    time       time    time
============  ==========  ===========  =========  ======  ===========  ========
sched_rq16        38,062  proved       81 s       931 s   185 s        pass
sched_wq16        37,853  proved       95 s       775 s   177 s        pass
sched_pick         8,100  proved       12 s       381 s   25 s         pass
sched_hazard       8,149  proved       11 s       434 s   79 s         pass
sched_regs         3,041  proved       8 s        286 s   14 s         pass
sched_maint        2,387  proved       7 s        321 s   7 s          pass
sched_issue        1,230  proved       2 s        261 s   3 s          FAIL
============  ==========  ===========  =========  ======  ===========  ========

One run of ``make -j3 pnr-sched``, with three threads for each step, took
27 min 30 s of wall-clock time and 1,562 s of processor time (user and
system) on six cores that other jobs shared, and every step time above comes
from it. The times grow with the load of the machine. An earlier run of the
same steps, one target at a time, gave the same figures.

Six of the seven runs meet every criterion, and the target fails on the
seventh. The smallest margin among the six is the WC setup slack of the read
queue at 16 entries, +9.8 ps. Every routed netlist was proved equal to the
RTL of its top.

The sched_issue run fails setup at both corners. Its worst path runs from
``rst_n`` through the gate of section 9 of the interface specification to
``act_valid``, and ``maint_ready`` is gated by ``rst_n`` in the same way.
``syn/sched.sdc`` gives ``rst_n`` the input delay of every other block input,
30 % of the period, and these two outputs an output delay of 70 %, so the
path has no time at all: it fails by the delay of the two port buffers and
the two gates between them. The unit constraints keep the block's delays on these
ports, so the whole block would fail in the same way. The fix lies in the
block's constraints or in the reset gate of these outputs, and it has not
been made. Synthesis does not time this path, because
``syn/sched_unit_synth.sdc`` and ``syn/sched_synth.sdc`` make ``rst_n`` a
false path before placement.

The constraint has since been corrected: ``syn/sched.sdc`` and
``syn/sched_unit.sdc`` give ``rst_n`` the 10 % input delay of ``blocked``,
because it leaves the reset synchronizer's flop. The sched_issue run was
repeated once with that constraint, on the RTL in which the late kill's
bank copy is loaded from the pick's queued source. It gave 777 cells after
synthesis and 1,497 after layout (171.1 um2), WC setup +51.9 ps and hold
+36.7 ps, BC setup +184.2 ps and hold +9.8 ps, no unrouted net and no router
DRC violation. Its equivalence check ended undecided (exit 2), with the 128
registers of the late kill's bank copy left without a partner in the routed
netlist, so the run still fails. The cause has not been found. The other six
runs were not repeated.

Both queue runs are above 40,000 cells after layout (45,711 and 45,676 with
the port buffers and timing repair), and below it after synthesis (38,062 and
37,853), as the engine's base build is (Cornet-RFM layout on ASAP7,
section 3).

6. Limits
=========

The unit runs stand for the whole block only as far as sections 2 and 3 say.
The bank table, the logic of ``crn_sched`` itself and the queues at 32
entries are not laid out, no path that crosses a unit boundary is timed as a
whole, and the wires between the units and the congestion of the whole block
are not covered. The 30 % budgets at the unit ports are not measured. The
figures were taken on one revision of the RTL, and units that change after it
need new runs.
