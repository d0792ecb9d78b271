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
corners, WC (SS libraries) and BC (FF libraries). Every unit input has a
minimum delay of zero, so in the scheduler runs hold is repaired once more
after the clock tree is built, with the cap on hold buffers raised from 20 %
to 60 % of the instances (``syn/pnr/hold_repair.tcl``). Every run reads one
constraint file, ``syn/sched_unit.sdc``, and synthesis reads
``syn/sched_unit_synth.sdc`` after it, with the false path from ``rst_n``
that holds only before placement.

A run passes when every net is routed, the router reports no DRC violation,
the worst setup and hold slack are zero or more at both corners, and the
equivalence checker proves the routed netlist equal to its RTL. ``make
pnr-sched`` runs all of this, and ``syn/pnr/figures.py`` prints the figures.

2. Runs
=======

The whole block is 229,424 cells in ``make synth-sched`` on this revision,
far above the 40,000 cells that a run takes whole. A queue is above that size alone: at 16
entries it already takes 38,788 cells, and its age matrix and same-bank pairs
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
keeps its name (``blocked``, ``maint_valid``, ``act_row``). Every input of the
unit, on a modport or not, is driven from a wrapper input, and every output
reaches a wrapper output, so synthesis removes none of the unit's logic. The
wrappers hold no logic. They sit in ``syn/`` rather than ``rtl/sched/`` because they belong
to the layout runs and not to the block: ``rtl/sched.f`` does not list them,
so lint, the tests and the block's synthesis never read them. Each run reads
the files of ``rtl/sched.f`` and then its wrapper.

Every queue entry holds its dependency bits on all 32 reads and 32 writes,
whatever its own depth, so a queue at 16 entries keeps every kind of logic of
the full queue. Its age matrix, same-bank pairs, oldest choices and bank
summaries are built for 16 entries instead of 32. The largest power of two
that stays under 40,000 cells is 16 (38,788 cells for the read queue). The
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

==============================================  ==============  ==============
Ports                                           Delay           Runs
==============================================  ==============  ==============
``rst_n``                                       input, 10 %     all but
                                                                sched_hazard
``blocked``                                     input, 16.5 %   sched_issue
``maint_valid``, ``maint_urgent``,              input, 20 %     sched_maint,
``maint_cmd``, ``maint_rank``,                                  sched_issue
``maint_banks``, ``maint_row``
``maint_ready``, ``act_valid``, ``act_rank``,   output, 65 %    sched_issue
``act_bank``, ``act_row``
==============================================  ==============  ==============

Every run also takes the margins of the block's constraints: a setup
uncertainty of 50 ps (80 ps in synthesis, which does not build the clock
tree), a hold uncertainty of 20 ps, a BUFx2 driving every input and a load of
2 fF on every output.

The hazard unit holds no register and has no clock port. Its paths are timed
from and to a virtual clock of the same period, and its equivalence check
names no clock.

The 30 % budgets at the unit ports are not justified by a measurement.
Several unit inputs are driven in the block through logic of another unit
rather than by a register, for example the candidates of the queues, which
come from the oldest choice, into the pick, and the picks into the slot
registers of the issue unit. The worst path between registers of the whole block
in the estimate of ``make synth-sched`` runs from the pick's write-mode
register to the column-slot valid register of the issue unit (+44.6 ps),
and the worst endpoints before repair are event counters of the register
unit and the read queue's free index, reached from the read request port
(-221.0 ps). No unit run times such paths as a whole, so the unit results
do not show that the block meets 480 MHz.

4. Floorplan
============

Several units have thousands of ports and few cells: the pick has 7,504
port bits for about 900 um2 of cells. At the engine's core utilization of
45 % their die edge is too short for the pins, and the flow stops at pin
placement. Each scheduler run places a pin on every track of the edge layers,
M4 and M5 (the engine's runs use every second track), and the units whose
pins set the die size run at a lower core utilization, as listed below. The
settings are passed per run to ``syn/pnr/config.mk``.

============  ===========  ================
Run           Port bits    Core utilization
============  ===========  ================
sched_rq16    6,072        30 %
sched_wq16    6,072        30 %
sched_pick    7,504        8 %
sched_hazard  6,203        10 %
sched_regs    422          45 %
sched_maint   4,300        8 %
sched_issue   681          45 %
============  ===========  ================

5. Results
==========

The following table gives the figures of each run, as measured by ``make
pnr-sched`` on the scheduler RTL of revision 0f87b98. Cells exclude fill, tap
and decap cells, and the area is that of the cells. Slack is the worst over
all paths, ports included.

============  ======  ==========  ==========  =========  ==========  =========  ========  ==========
Run           Cells   Area (um2)  WC setup    WC hold    BC setup    BC hold    Unrouted  Router DRC
============  ======  ==========  ==========  =========  ==========  =========  ========  ==========
sched_rq16    46,625     5,667.0  -54.5 ps    +69.4 ps   +370.3 ps   +21.5 ps   0         0
sched_wq16    46,855     5,686.7  -51.8 ps    +71.1 ps   +363.7 ps   +23.7 ps   0         0
sched_pick    12,290     1,237.9  +75.6 ps    +36.9 ps   +437.2 ps   +8.1 ps    0         0
sched_hazard  13,844     1,410.6  +64.8 ps    +34.3 ps   +420.3 ps   +6.8 ps    0         0
sched_regs     3,797       494.9  +65.1 ps    +58.0 ps   +625.2 ps   +14.1 ps   0         0
sched_maint    4,712       493.2  +84.4 ps    +58.3 ps   +441.3 ps   +9.6 ps    0         0
sched_issue    3,255       325.5  +33.6 ps    +40.4 ps   +150.3 ps   +6.8 ps    0         0
============  ======  ==========  ==========  =========  ==========  =========  ========  ==========

The following table gives the cells of each run after synthesis, the result
of the equivalence check of the routed netlist with the RTL of its top, the
wall-clock time of each step and the verdict of the run against the criteria
of section 1.

============  ==========  ===========  =========  ======  ===========  ========
Run           Synthesis   Equivalence  Synthesis  Layout  Equivalence  Verdict
              cells                    time       time    time
============  ==========  ===========  =========  ======  ===========  ========
sched_rq16        38,788  proved       22 s       412 s   44 s         FAIL
sched_wq16        38,863  proved       22 s       499 s   42 s         FAIL
sched_pick         8,532  proved       2 s        74 s    5 s          pass
sched_hazard       8,151  proved       4 s        123 s   9 s          pass
sched_regs         3,024  proved       1 s        89 s    4 s          pass
sched_maint        3,002  proved       under 1 s  71 s    3 s          pass
sched_issue        1,233  proved       under 1 s  58 s    1 s          pass
============  ==========  ===========  =========  ======  ===========  ========

The steps of ``make pnr-sched`` were run as separate targets
(``pnr-layout-<run>``, ``pnr-eq-<run>`` and ``pnr-report``), two at a time
with two threads each, on eight cores that other jobs shared, and every step
time above comes from them. The times grow with the load of the machine.

Five of the seven runs meet every criterion, and the target fails on both
queues, which miss setup at WC. The smallest margin among the five is the BC
hold slack of the hazard and issue runs, +6.8 ps. Every routed netlist was
proved equal to the RTL of its top.

The worst path of each queue enters at a mask from the pick and leaves at the
column candidate, through about twenty gates of the queue: from
``cand_inelig_banks[95]`` to ``cand_col_valid`` in the
read queue (-54.5 ps) and from ``cand_block_col_banks[104]`` to
``cand_col_valid`` in the write queue (-51.8 ps). A path from a unit input to
a unit output has 40 % of the period less the setup uncertainty (783 ps).
Synthesis also estimates setup misses in both queues (-62.8 ps and
-82.0 ps). The second hold repair of section 1 finds nothing to mend in any
run but sched_issue, so the miss lies in the queue's logic at these budgets.
It has not been mended.

Most registers of the issue unit are loaded from its inputs through little
logic, and 284 endpoints missed hold before repair. Hold repair therefore
inserts 1,447 buffers beside its 1,233 cells after synthesis, and its cells
fill 85 % of its core.

Both queue runs are above 40,000 cells after layout (46,625 and 46,855 with
the port buffers and timing repair), and below it after synthesis (38,788 and
38,863), as the engine's base build is (Cornet-RFM layout on ASAP7,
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
