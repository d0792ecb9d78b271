.. ============================================================================
.. interface.rst : command scheduler interface specification
.. ============================================================================

=========================================
Command scheduler interface specification
=========================================

1. Design
=========

``crn_sched`` is the DDR5 command scheduler of one memory channel. It takes
read and write requests from the controller's front end, holds them in a read
queue and a write queue, and sends ACT, PRE, RD and WR commands to the command
encoder in FR-FCFS order: among the requests whose next command is legal, row
hits first, then the oldest. It keeps every DDR5 timing rule per bank, bank
group, rank and data bus, and executes the refresh, RFM and VRR commands of a
refresh engine. The address map, the data path, the command encoder, the PHY
and the DRAM are outside the block.

The maintenance port, the blocked mask, the ACT monitor and the pending-bank
output match the ports of the Cornet-RFM engine (Cornet-RFM interface
specification, sections 3 and 4), so the two blocks connect by name. The
scheduler works with any refresh source that keeps those port rules.

Requests arrive decoded to rank, bank group, bank, row and column, with a tag.
The scheduler stores no data. Its column command carries the tag, and the data
path moves the write data or captures the read data of that tag at the fixed
latency after the command.

The block has one clock (``clk``, 480 MHz) and one synchronous active-low
reset (``rst_n``). APB4 runs on the same clock and reset.

1.1 Geometry
------------

The geometry is fixed by ``crn_sched_pkg``.

============================  =======  ===========================================
Name                          Value    Meaning
============================  =======  ===========================================
NUM_RANKS                     4        ranks, enabled by RANK_EN
BANK_GROUPS                   8        bank groups per rank
BANKS_PER_GROUP               4        banks per bank group
BANKS                         32       banks per rank, index = group * 4 + bank
REFRESH_SETS                  4        same-bank sets per rank
ROW_WIDTH                     18       row address bits
COL_WIDTH                     7        column address of one BL16 burst
TAG_WIDTH                     7        front-end tag bits
RQ_DEPTH                      32       read queue entries
WQ_DEPTH                      32       write queue entries
============================  =======  ===========================================

A same-bank set *s* is bank address *s* in every bank group, which is banks
*s*, *s* + 4, ... *s* + 28 of the rank. A flat bank index over all ranks is
rank * 32 + group * 4 + bank, and this is the bit order of every 128-bit
mask, as in the engine.

1.2 Constants
-------------

The following constants are part of the specification.

============================  =======  ===========================================
Name                          Value    Meaning
============================  =======  ===========================================
T_URGENT_MAX                  48       cycles within which an urgent maintenance
                                       request is handshaken (section 7.7)
START_WAIT                    1024     cycles after reset before the first command
                                       to a rank (section 9)
TIMING_MIN                    2        smallest legal timing register value
============================  =======  ===========================================

1.3 Cycle convention
--------------------

"Cycle *t*" is the clock period whose closing rising edge samples the inputs
of cycle *t*. A register written from inputs of cycle *t* shows its new value
in cycle *t* + 1. An event "in cycle *t*" is a port value of cycle *t*, for
example a handshake (valid and ready both high) or a command on a slot.

Every output is driven from a register, with three exceptions. The live
``blocked`` input reaches ``row_valid`` and ``act_valid`` through the late
kill (section 6.9). The live maintenance request reaches ``maint_ready`` and
``row_valid`` through the handshake compare (section 7.3). ``rst_n`` forces
every valid and ready output low (section 9).

1.4 Slots
---------

The DRAM clock is four times the controller clock: 1,920 MHz, tCK = 0.521 ns.
A cycle carries at most two commands. The row slot holds DRAM clocks 0 and 1
of the cycle and carries ACT, PRE, PREsb, PREab, REFab, REFsb, RFMab and
RFMsb. The column slot holds DRAM clocks 2 and 3 and carries RD, RDA, WR and
WRA. A DDR5 ACT, RD or WR takes two DRAM clocks, so the two slots fill a
cycle. A column command therefore sits two DRAM clocks after a row command of
the same cycle, and section 5.1 rounds every DRAM figure to cycles with that
offset.

2. Ports
========

The top-level ports are listed below. Every port is synchronous to ``clk``.

=================  =====  =====  =========================================================
Port               Dir    Width  Meaning
=================  =====  =====  =========================================================
clk                in     1      controller clock, 480 MHz
rst_n              in     1      synchronous reset, active low
rd_valid           in     1      read request valid
rd_ready           out    1      read queue accepts a request
rd_rank            in     2      rank of the read
rd_group           in     3      bank group of the read
rd_bank            in     2      bank address in the group
rd_row             in     18     row
rd_col             in     7      column of the BL16 burst
rd_tag             in     7      front-end tag
wr_valid           in     1      write request valid
wr_ready           out    1      write queue accepts a request
wr_rank            in     2      rank of the write
wr_group           in     3      bank group of the write
wr_bank            in     2      bank address in the group
wr_row             in     18     row
wr_col             in     7      column of the BL16 burst
wr_tag             in     7      front-end tag
rd_drop_valid      out    1      a read to a disabled rank is completed without a command
rd_drop_tag        out    7      tag of the dropped read
wr_drop_valid      out    1      a write to a disabled rank is completed without a command
wr_drop_tag        out    7      tag of the dropped write
row_valid          out    1      command on the row slot
row_cmd            out    3      row command (table 4.1)
row_rank           out    2      rank of the row command
row_group          out    3      bank group (ACT, PRE)
row_bank           out    2      bank address (ACT, PRE) or same-bank set (PREsb, REFsb, RFMsb)
row_row            out    18     row (ACT)
col_valid          out    1      command on the column slot
col_cmd            out    2      column command (table 4.2)
col_rank           out    2      rank of the column command
col_group          out    3      bank group
col_bank           out    2      bank address in the group
col_col            out    7      column
col_tag            out    7      tag of the request
maint_valid        in     1      maintenance request valid (engine ``req_valid``)
maint_ready        out    1      maintenance request accepted (engine ``req_ready``)
maint_urgent       in     1      request must be accepted within T_URGENT_MAX cycles
maint_cmd          in     3      maintenance command (table 7.1)
maint_rank         in     2      target rank
maint_banks        in     32     target banks of the rank
maint_row          in     18     victim row (VRR)
blocked            in     128    bank must not receive an ACT in this cycle
act_valid          out    1      ACT of a queued request on the row slot (engine ACT lane 0)
act_rank           out    2      rank of the ACT
act_bank           out    5      bank of the ACT (group * 4 + bank address)
act_row            out    18     row of the ACT
pending_banks      out    128    bank has at least one queued request
rank_stop          in     4      per rank, stop new work and close the banks
rank_closed        out    4      per rank, every bank closed and nothing in flight
psel               in     1      APB4 select
penable            in     1      APB4 enable
pwrite             in     1      APB4 write
paddr              in     12     APB4 byte address
pwdata             in     32     APB4 write data
pstrb              in     4      APB4 write strobes
pprot              in     3      APB4 protection (ignored)
prdata             out    32     APB4 read data
pready             out    1      APB4 ready
pslverr            out    1      APB4 error
irq                out    1      interrupt, level, OR of enabled sticky errors
=================  =====  =====  =========================================================

Outputs other than a valid, a ready, ``pending_banks``, ``rank_closed``,
``irq`` and the APB outputs carry meaning only while their valid is high.

2.1 Port timing
---------------

The block is timed at 480 MHz (2,083 ps). Each port has a budget, the share
of the period after the clock edge by which an input arrives or an output is
valid. The logic around the block must meet these budgets as integration
requirements. Every input may change right at the clock edge, so its
minimum delay is zero. The budgets are listed below.

============================================  =====  ======  ==============================================
Ports                                         Dir    Budget  Set by
============================================  =====  ======  ==============================================
``rst_n``                                     in     10 %    a flop on ``clk``, such as the output flop of
                                                             a reset synchronizer
``blocked``                                   in     16.5 %  the engine's bank guard registers
``maint_valid``, ``maint_urgent``,            in     20 %    the engine's arbiter registers, and
``maint_cmd``, ``maint_rank``,                               ``maint_valid`` also the engine's ``rst_n``
``maint_banks``, ``maint_row``
other inputs                                  in     30 %    a flop of the other block
``maint_ready``, ``act_valid``,               out    35 %    the engine's handshake and ACT lane logic
``act_rank``, ``act_bank``, ``act_row``
other outputs                                 out    70 %    a flop of the other block
============================================  =====  ======  ==============================================

Two paths cross the engine and this block in one cycle (section 1.3).
``blocked`` reaches ``act_valid`` and ``row_valid`` through the late kill,
and the maintenance request reaches ``maint_ready`` and ``row_valid``
through the handshake compare. The shares of each path are given below, and
each block is timed against its own.

================================  ==========  ===========  ==========
Path                              Engine      This block   Engine
================================  ==========  ===========  ==========
``blocked`` to ``act_*``          16.5 %      18.5 %       65 %
request to ``maint_ready``        20 %        15 %         65 %
================================  ==========  ===========  ==========

``rst_n`` gates every valid and ready output (section 9), and the engine
gates ``req_valid`` with the same reset. Both blocks therefore rely on
``rst_n`` coming from a flop on ``clk`` within 10 % of the period. A reset
that passes through further logic is not covered by either block's
constraints and must be timed at the integration.

3. Request ports
================

3.1 Handshake
-------------

A read and a write can be accepted in every cycle, one on each port. A
request is accepted in a cycle in which its valid and ready are both high. The
fields are sampled in that cycle. A request that is not accepted stays valid
with its fields unchanged until it is accepted.

``rd_ready`` and ``wr_ready`` are registers. ``rd_ready`` is high in cycle
*c* if and only if, in cycle *c*, CTRL.EN is 1, the read queue holds fewer
than RQ_DEPTH valid entries, ``rst_n`` is high, and *c* is not the first
cycle after reset. ``wr_ready`` follows the same rule with the write queue.
An entry accepted in cycle *t* is valid from cycle *t* + 1. An entry whose
column command is issued in cycle *t* is valid through cycle *t* and its place
is free from cycle *t* + 1, so ready can rise in that cycle.

Clearing CTRL.EN stops new requests only. Queued requests are served to the
end.

3.2 Drops
---------

A request to a rank whose RANK_EN bit is 0 is accepted like any other, is
never queued, and is completed with a drop. For a read accepted in cycle *t*,
``rd_drop_valid`` is high in cycle *t* + 1 with the tag in ``rd_drop_tag``.
Writes use ``wr_drop_valid`` and ``wr_drop_tag`` in the same way. A read and a
write can drop in the same cycle. Each drop raises RD_RANK_OFF or WR_RANK_OFF
(section 14). A dropped request takes part in no comparison of section 3.3,
sets no bit of ``pending_banks`` and is not counted by HIT, MISS or CONFLICT.

3.3 Order between requests
--------------------------

Two requests are to the same address when rank, bank group, bank, row and
column are all equal. A request accepted in cycle *t* is compared with every
entry that is valid in cycle *t* and with a request accepted on the other port
in the same cycle. An entry whose column command is issued in cycle *t* is
leaving and is not matched. A read and a write accepted in the same cycle
count the write as the older.

The new entry waits for the following older entries.

===========  ============================================================================
New entry    Waits for
===========  ============================================================================
read         the youngest older write to the same address
write        every older read to the same address, and the youngest older write to the
             same address
===========  ============================================================================

A wait ends in the cycle after the column command of the older entry is
issued. Reads to one address are not ordered among themselves, so a write
waits for all older reads to its address. Every wait points to an older entry,
so waits never form a cycle, and the oldest entry of the block never waits.
Writes to one address wait on each other in order, so waiting for every older
write to the address gives the same issue order as waiting for the youngest,
and the block may do either. Only the order is seen at the ports.

3.4 Completion
--------------

Every accepted request is completed exactly once: by its column command on
the column slot with its tag, or by a drop. A read returns the data of the
last write to its address that was accepted before it and not dropped. The
tags are the front end's. The scheduler neither checks nor needs them to be
unique.

4. Command slots
================

The slots have no backpressure. A command is on the DRAM bus in the cycle in
which its valid is high.

4.1 Row slot
------------

The row slot carries the following commands. Fields not listed are not
meaningful.

=====  ========  ==============================================  ===========================
Code   Command   Fields                                          Banks
=====  ========  ==============================================  ===========================
0      ACT       ``row_rank``, ``row_group``, ``row_bank``,      one bank
                 ``row_row``
1      PRE       ``row_rank``, ``row_group``, ``row_bank``       one bank
2      PREsb     ``row_rank``, set in ``row_bank``,              the 8 banks of the set
                 ``row_group`` = 0
3      PREab     ``row_rank``, ``row_group`` = 0,                all 32 banks of the rank
                 ``row_bank`` = 0
4      REFab     as PREab                                        all 32 banks of the rank
5      REFsb     as PREsb                                        the 8 banks of the set
6      RFMab     as PREab                                        all 32 banks of the rank
7      RFMsb     as PREsb                                        the 8 banks of the set
=====  ========  ==============================================  ===========================

A VRR is executed as an ACT of ``maint_row`` to the target bank in the
handshake cycle and a PRE of that bank later (section 7.5).

4.2 Column slot
---------------

The column slot carries the following commands, each with the rank, bank
group, bank, column and tag of its request.

=====  ========  ================================================================
Code   Command   Meaning
=====  ========  ================================================================
0      RD        read burst, the bank stays open
1      RDA       read burst with auto-precharge (section 5.5)
2      WR        write burst, the bank stays open
3      WRA       write burst with auto-precharge
=====  ========  ================================================================

4.3 ACT monitor and pending banks
---------------------------------

``act_valid`` is high in every cycle in which the row slot carries an ACT of
a queued request, with the rank, the bank index (group * 4 + bank address)
and the row. The ACT of a VRR is not shown, because the engine counts it
itself. The port connects to the engine's ACT lane 0. Lane 1 is tied off by
the integrator, because the row slot carries at most one ACT per cycle.

``pending_banks`` is a register. Bit *b* is high in cycle *c* + 1 if at least
one entry of either queue that is valid in cycle *c* targets flat bank *b*.
An entry accepted in cycle *t* therefore shows from cycle *t* + 2, and an
entry whose column command is issued in cycle *t* is cleared from cycle
*t* + 2. The engine uses the mask only to steer its choices.

5. DRAM timing
==============

5.1 Register values from DRAM figures
-------------------------------------

Timing registers are in controller cycles. A register value *N* means that the
second command may be sent in cycle *a* + *N* when the first was sent in cycle
*a*. A DRAM figure *T* in tCK becomes *N* by the rule of its slot pair, because
a row-slot command starts at DRAM clock 4\ *a* and a column-slot command at
DRAM clock 4\ *a* + 2.

==================  ===========================  ================================
First command       Second command               Register value
==================  ===========================  ================================
row slot            row slot                     *N* = ceil(*T* / 4)
column slot         column slot                  *N* = ceil(*T* / 4)
row slot            column slot (tRCD)           *N* = ceil((*T* - 2) / 4)
column slot         row slot (tRTP, tWR)         *N* = ceil((*T* + 2) / 4)
==================  ===========================  ================================

A figure given in ns is first rounded up to whole tCK. Every timing register
ranges from 2 to 63. A value below 2 is refused (section 13.4), because the
issue stage relies on every rule being at least two cycles (section 6.9).

5.2 Device model
----------------

The reset values are those of the device model used by the tests: DDR5 at a
1,920 MHz DRAM clock (tCK = 0.521 ns), CL 32, CWL 30, BL16. The following
table derives each one.

==========  =========================================  ========  ===============  =====
Register    DDR5 figure                                tCK       Rule             Value
==========  =========================================  ========  ===============  =====
TRCD        tRCD = 16 ns                               31        (31 - 2) / 4     8
TRP         tRP = 16 ns                                31        31 / 4           8
TRAS        tRAS = 32 ns                               62        62 / 4           16
TRC         tRC = tRAS + tRP = 48 ns                   93        93 / 4           24
TRRD_S      tRRD_S = 8 tCK                             8         8 / 4            2
TRRD_L      tRRD_L = max(8 tCK, 5 ns)                  10        10 / 4           3
TFAW        tFAW = 32 tCK                              32        32 / 4           8
TREFSBRD    tREFSBRD = 30 ns                           58        58 / 4           15
TRTP        tRTP = max(12 tCK, 7.5 ns)                 15        (15 + 2) / 4     5
TWR         CWL + BL/2 + tWR, tWR = 30 ns              30+8+58   (96 + 2) / 4     25
TCCD_S      tCCD_S = 8 tCK                             8         8 / 4            2
TCCD_L      tCCD_L = max(8 tCK, 5 ns)                  10        10 / 4           3
TCCD_L_WR   tCCD_L_WR = max(16 tCK, 10 ns)             20        20 / 4           5
TWTR_S      CWL + BL/2 + tWTR_S, tWTR_S = 2.5 ns       30+8+5    43 / 4           11
TWTR_L      CWL + BL/2 + tWTR_L, tWTR_L = 10 ns        30+8+20   58 / 4           15
TRTW        CL - CWL + BL/2 + 2 (bus turnaround)       12        12 / 4           3
TRTRS       BL/2 + 2 (rank switch)                     10        10 / 4           3
==========  =========================================  ========  ===============  =====

Every division is rounded up. A device whose figures differ is served by
writing its own values, derived by the same rules, while the block is idle
(section 13.4). A device with a longer tCCD_L_WR (for example max(32 tCK,
20 ns), 39 tCK) needs TCCD_L_WR = 10.

5.3 Timing rules
----------------

The scheduler holds the following rules, and the DRAM checker of the
testbench checks each of them. The scope names the resource that both
commands must share for the rule to apply. PRE in this table stands for PRE,
PREsb and PREab, each for the banks it covers, and ACT includes the ACT of a
VRR.

==========  =======================  ========================  =============  ==========  ======
Rule        First command            Second command            Scope          Register    Range
==========  =======================  ========================  =============  ==========  ======
tRCD        ACT                      RD, RDA, WR, WRA          bank           TRCD        2-63
tRP         PRE, or the auto-        ACT, and the handshake    bank           TRP         2-63
            precharge point          of a maintenance command
                                     on the bank
tRAS        ACT                      PRE                       bank           TRAS        2-63
tRC         ACT                      ACT                       bank           TRC         2-63
tRRD_S      ACT                      ACT in another bank       rank           TRRD_S      2-63
                                     group
tRRD_L      ACT                      ACT                       bank group     TRRD_L      2-63
tFAW        the 4th-last ACT         ACT                       rank           TFAW        2-63
tREFSBRD    REFsb, RFMsb             ACT to any bank           rank           TREFSBRD    2-63
tRTP        RD, RDA                  PRE                       bank           TRTP        2-63
tWR         WR, WRA                  PRE                       bank           TWR         2-63
tCCD_S      RD (WR)                  RD (WR) in another bank   rank           TCCD_S      2-63
                                     group
tCCD_L      RD                       RD                        bank group     TCCD_L      2-63
tCCD_L_WR   WR                       WR                        bank group     TCCD_L_WR   2-63
tWTR_S      WR, WRA                  RD in another bank group  rank           TWTR_S      2-63
tWTR_L      WR, WRA                  RD                        bank group     TWTR_L      2-63
tRTW        RD, RDA                  WR, WRA                   data bus       TRTW        2-63
tRTRS       RD, WR                   RD, WR to another rank,   data bus       TRTRS       2-63
                                     except RD followed by WR
==========  =======================  ========================  =============  ==========  ======

RD and WR in the column rules include RDA and WRA. A pair in one bank group
is held to the larger of the L and S values, and a pair in two bank groups of
one rank to the S value. tRTW applies between any two ranks as well as inside
one. tRTRS covers RD to RD, WR to WR and WR to RD when the two column commands
go to different ranks. tFAW allows at most four ACTs of a rank in any TFAW
consecutive cycles: with the last four ACTs of the rank in cycles *a*\ :sub:`1`
< *a*\ :sub:`2` < *a*\ :sub:`3` < *a*\ :sub:`4`, the next ACT of the rank is
legal from cycle *a*\ :sub:`1` + TFAW.

ACT-to-ACT rules between different ranks and PRE-to-PRE spacing do not
exist. The refresh and RFM windows (tRFC, tRFM) and the VRR window are the
engine's, enforced through ``blocked`` (section 6.9).

5.4 Bank state rules
--------------------

Besides the timing, the DRAM checker holds every bank to the following rules.

=======================  ==========================================================
Command                  Legal when
=======================  ==========================================================
ACT                      the bank is closed, and its ``blocked`` bit is low in the
                         same cycle (the ACT of a VRR is exempt)
RD, RDA, WR, WRA         the bank is open, to the row of the request
PRE                      the bank is open
PREsb, PREab             every open bank among its targets meets tRAS, tRTP and
                         tWR. A closed target bank is left as it is
REFab, REFsb, RFMab      every target bank is closed and tRP has passed
RFMsb, VRR handshake     as REFab
any command to rank *r*  never in a cycle *c* when ``rank_closed[r]`` is high in
                         *c* or *c* - 1 (section 8)
=======================  ==========================================================

A REF or RFM leaves its banks closed. A VRR leaves its bank open to
``maint_row`` until its PRE.

5.5 Auto-precharge
------------------

An RDA or WRA closes its bank at the auto-precharge point *P*, the first
cycle at or after the column command in which a PRE to the bank would be legal:

    *P* = max(*A* + TRAS, *R* + TRTP, *W* + TWR)

where *A* is the cycle of the bank's ACT, *R* the cycle of its last RD or RDA
and *W* the cycle of its last WR or WRA since that ACT (a term without its
command is left out). The DRAM holds the internal precharge until tRAS is met,
and the write recovery of an earlier WR counts for an RDA as well. The
bank counts as closed for the scheduler's entries from the cycle after the
RDA or WRA, takes no PRE, and is ready for an ACT from *P* + TRP (and
*A* + TRC). The maintenance handshake and ``rank_closed`` use the same point.

5.6 Timing register changes
---------------------------

Timing registers can be written only while CTRL.EN is 0 and both queues are
empty (section 13.4). Open banks, maintenance commands and running windows can
still be in flight. A rule between a command issued in cycle *a* and a second
command issued in cycle *i* is held with the register value of cycle *i* - 2,
the value that the pick of the second command used (section 6.2), and the
auto-precharge point is taken with the values of that cycle as well. A write
whose access phase is cycle *w* therefore governs every command issued from
cycle *w* + 3 on, including its distance to commands issued before the write.

6. Scheduling
=============

6.1 Row state
-------------

Every entry keeps the state of its bank relative to its own row: hit (the bank
is open to this row), miss (open to another row) or closed. The state is taken
from the bank table when the entry is written, with both commands issued in
the same cycle applied (an ACT, a PRE or a maintenance command on the row
slot, and a column command with auto-precharge on the column slot). It then
follows every issued command: an ACT to the bank sets hit or miss by row
compare, and a PRE, PREsb, PREab, RDA, WRA, REF or RFM covering the bank sets
closed. A bank of a rank whose state is unknown after reset (section 9)
counts as open to no row, so its entries are misses.

An entry's next command is its column command if it hits, PRE if it misses,
and ACT if its bank is closed.

6.2 Readiness
-------------

The pick of cycle *p* loads the slot registers, and their commands are on the
slots in cycle *p* + 1. A command is ready in the pick of cycle *p* when it
would be legal in cycle *p* + 1 under sections 5.3 to 5.5, counting every
command issued up to cycle *p* - 1. The commands in the slot registers in
cycle *p* (issued in *p*) are covered by the masks of section 6.9. In
addition:

* An ACT of a queued request is ready only if its ``blocked`` bit was low in
  cycle *p* - 1 (the registered copy).
* A PRE for a miss is ready only while no eligible entry of the current mode's
  queue hits the bank's open row, or once the bank's hit cap has run out
  (section 6.6).
* No command of a queued entry is ready for a bank that is held for
  maintenance (section 7.2), nor for a rank that is stopped (section 8) or
  unknown (section 9). The commands of sections 7 to 9 are ready under their
  own rules.

6.3 Eligibility
---------------

An entry is eligible when it waits on no older entry (section 3.3), its rank
is enabled, not stopped and not unknown, its bank is not held for maintenance,
and, if it hits, its bank's hit cap has not run out. Only eligible entries
take part in the pick, in the hold-back of a PRE for a miss, in the hit cap
and in the mode rules. An entry that is not eligible waits and keeps its age.

6.4 Column slot pick
--------------------

The column slot takes the oldest ready eligible hit of the current mode's
queue: reads in read mode, writes in write mode. Age is the order of
acceptance, with the write older for a read and a write accepted together.

One further rule keeps a stream of hits to another rank from holding the
data bus. Let *H* be the oldest eligible hit of the current mode's queue. If
every rule of *H*'s column command is met except tRTRS, no column command to
another rank is picked, so *H* goes in the first cycle that tRTRS allows.

With PAGE_POLICY = 1 (adaptive close) the column command is RDA or WRA when,
in the pick cycle, no other valid entry of either queue hits the same bank.
A request accepted in the pick cycle is not seen. With PAGE_POLICY = 0 it is
RD or WR.

6.5 Row slot pick
-----------------

The row slot takes one command per cycle, from the first source in the
following order that has one ready and not masked:

1. the closing PRE of a VRR, in the first cycle its tRAS allows (section 7.5);
2. the maintenance handshake command, then the precharge that prepares the
   maintenance command's banks (section 7.2);
3. the start PREab of an unknown rank (section 9), then the PREab of a
   stopped rank (section 8), lowest rank first;
4. the ACT or PRE of the oldest ready eligible entry of the current mode's
   queue, then of the other queue;
5. a page-timeout PRE (section 6.8), lowest flat bank first.

Sources 1 to 3 offer one command per cycle between them, the first in this
order that is ready. When that command is masked, the row slot goes to source
4 or 5 in that cycle, and a later command of sources 1 to 3 waits for the next
cycle. Every source obeys the masks of section 6.9. The row slot never takes a bank
that the column slot takes in the same pick, so the two slots never carry
commands to one bank in one cycle. Where the two meet, the column command is
taken and the row command waits.

6.6 Hit cap
-----------

Each bank has a hit count, cleared by every ACT to the bank. A column command
to the bank issued in cycle *t* adds one if, in cycle *t*, an eligible entry
of either queue is a miss on the bank. When the count reaches HIT_CAP the cap
has run out: the bank's hits are not eligible, and a PRE for a miss on the
bank is ready whatever hits remain, until the bank is closed. A HIT_CAP
lowered below a bank's count takes effect from the next cycle.

6.7 Read and write modes
------------------------

The scheduler starts in read mode. The mode of the pick of cycle *t* + 1 is
decided in cycle *t* from the state and policy values of cycle *t*.

=============  ===========================================================================
Change         Condition in cycle *t*
=============  ===========================================================================
read to write  The write queue has an eligible entry, and either the read queue has no
               eligible entry, or the read count is at least 1 and one of the following
               holds: write occupancy >= WR_HIGH, or the oldest eligible write was
               accepted WR_AGE_MAX or more cycles before *t*.
write to read  The read queue has an eligible entry, and either the write queue has no
               eligible entry, or the drain count is at least WR_MIN and one of the
               following holds: write occupancy <= WR_LOW, or the oldest eligible read
               was accepted RD_AGE_MAX or more cycles before *t*.
=============  ===========================================================================

Occupancy is the number of valid entries in cycle *t*. The drain count is the
number of WR and WRA commands issued from the first write-mode cycle up to
cycle *t* - 1, and the read count is the number of RD and RDA commands issued
from the first read-mode cycle up to cycle *t* - 1. A mode whose queue has no
eligible entry therefore ends at once if the other queue has one. A mode never
changes to a queue without an eligible entry.

Read mode gives way to a full or aged write queue only after it has issued a
read, and a drain that has issued WR_MIN writes ends once a read has waited
RD_AGE_MAX cycles, whatever the write occupancy. Without these two conditions
a read that misses can lose its row to a write in every write-mode period and
never issue (section 15.4). Both limits bound the wait of section 11.

The mode only chooses the queue of the column slot and the first queue of the
row slot. The turnaround cost is paid through tWTR and tRTW. STATUS shows the
mode of the current cycle.

6.8 Page policies
-----------------

CTRL.PAGE_POLICY selects open page (0) or adaptive close (1).

In open page a row stays open until a miss closes it, until maintenance or a
rank stop precharges it, or until it times out. A bank times out in cycle *c*
when it has been open for at least PAGE_TIMEOUT cycles since the later of its
ACT and its last column command, and no valid entry of either queue hits it.
Its PRE then takes the row slot at the lowest priority (section 6.5).

In adaptive close a column command carries auto-precharge when no other entry
hits its bank (section 6.4), so most rows close without a row-slot PRE. No
page timeout applies in adaptive close.

6.9 Issue stage, masks and late kill
------------------------------------

In the issue cycle *p* + 1 the issue stage applies two checks to the row-slot
register, and the commands that remain are issued.

* Late kill. An ACT of a queued request whose live ``blocked`` bit is high is
  dropped: ``row_valid`` and ``act_valid`` are low, the entry stays and is
  picked again later. The ACT of a VRR is never dropped for ``blocked``.
* Handshake compare. A maintenance handshake command is dropped unless the
  live request equals it (section 7.3).

Every state change of the block comes from the issued commands of the cycle,
so a dropped command leaves no trace in the bank state, the entries or the
counters. The column slot is never dropped.

The pick of cycle *p* cannot see the commands in the slot registers, which
are issued in cycle *p*. It therefore masks:

* the entries whose commands are in the slot registers;
* every command to a bank covered by a command in either slot register;
* every ACT to the rank of an ACT, REFsb or RFMsb in the row-slot register;
* every column command while the column-slot register holds one.

These masks are complete because every timing rule is at least two cycles. A
mask also applies when its command is dropped in cycle *p*, which costs one
cycle. A checker that does not see dropped commands therefore skips the order
check of a pick made in a cycle in which a ``blocked`` bit rose or the
maintenance request changed.

7. Maintenance
==============

7.1 Target banks and encoding
-----------------------------

The engine presents one command at a time. The codes and target banks are
the engine's.

=====  ========  ==================================================  ==========================
Code   Command   Target banks                                        Row slot
=====  ========  ==================================================  ==========================
0      REFab     all 32 banks of ``maint_rank``                      REFab
1      REFsb     the 8 banks of the set, set = index of the lowest   REFsb, set in ``row_bank``
                 set bit of ``maint_banks`` mod 4
2      RFMab     all 32 banks of ``maint_rank``                      RFMab
3      RFMsb     as REFsb                                            RFMsb, set in ``row_bank``
4      VRR       the bank of the lowest set bit of ``maint_banks``   ACT of ``maint_row``,
                                                                     then PRE
=====  ========  ==================================================  ==========================

Codes 5 to 7 are never handshaken. The engine never presents them.

7.2 Defer and preparation
-------------------------

A request is first seen in cycle *m*, the first cycle in which ``maint_valid``
is high with its command, rank, banks and row. The pick reads a registered
copy of the request, so the request is first seen by the pick of cycle
*m* + 1. The pick of the cycle after a handshake ignores the registered copy,
which still holds the request just handshaken.

A non-urgent request is served from the first pick cycle *p* >= *m* + 1 in
which no target bank has a valid entry of the current mode's queue, or in
which *p* >= *m* + 1 + MAINT_DEFER. An urgent request is served from the
first pick that sees it urgent. A request being served stays served until its
handshake, its replacement or its withdrawal.

From the pick in which service starts through the pick of the cycle after the
handshake, the target banks are held: no ACT or column command of a queued
entry is picked for them, and their entries are not eligible. While the
request is served, its open target banks are precharged by one command as
soon as every open target bank meets tRAS, tRTP and tWR: PREab for REFab and
RFMab, PREsb for REFsb and RFMsb, PRE for a VRR. An ACT picked in the cycle
before service starts is in the row-slot register in the first served pick,
whose masks cover its bank, so the precharge waits for that bank's tRAS and
one precharge always suffices.

7.3 Handshake
-------------

The handshake command is picked when every target bank is closed with tRP
passed, and for a VRR also every ACT rule of its bank (tRC, tRRD_S, tRRD_L,
tFAW, tREFSBRD) except ``blocked``. A ``blocked`` bit never delays or drops a
maintenance command.

The handshake cycle is the cycle in which the command is on the row slot. In
that cycle ``maint_ready`` is high and the command is issued only if the live
request equals the one the command was picked for: ``maint_valid`` is high and
``maint_cmd``, ``maint_rank``, ``maint_banks`` and ``maint_row`` are equal.
``maint_urgent`` is not compared. Otherwise ``maint_ready`` and ``row_valid``
are low and the command is not issued. ``maint_ready`` is low in every cycle
without a handshake.

7.4 Replacement and withdrawal
------------------------------

The engine may replace a waiting non-urgent request by an urgent one, or turn
a waiting request urgent with its payload unchanged. A request that turns
urgent is served at once and keeps its preparation. A replacement is a new
request, first seen in the cycle it appears: the holds and the service of the
old request end, a handshake command for it in the row-slot register is
dropped in its issue cycle, and service of the new request follows the rules
of section 7.2. A precharge already picked for the old request is still
issued. If the replacement appears in the cycle in which the old request's
handshake command is on the slot, that command is dropped and the earliest
handshake of the new request is two cycles later.

A request that disappears without a handshake, as at a reset of the engine
alone, is withdrawn in the same way, and nothing is issued for it.

7.5 VRR
-------

The handshake cycle *h* of a VRR carries the ACT of ``maint_row`` to its
bank. The bank stays held. Its PRE goes exactly in cycle *h* + TRAS, at the
highest row-slot priority, and the bank is released after the pick of cycle
*h* + TRAS + 1. The PRE is the scheduler's own command and is issued even if
the engine is reset in between. The VRR's ACT counts in tRC, tRRD and tFAW of
later ACTs like any ACT, is counted by the ACT counter, and is not shown on
the ACT monitor.

7.6 Pairing with the engine
---------------------------

With the engine's windows (Cornet-RFM interface specification, section 4.1),
its TVRR register must meet

    TRAS + TRP <= TVRR  and  TRC <= TVRR

so that a VRR's bank is closed and precharged when the engine's window ends.
At the device model's values TRAS + TRP = 24 and TRC = 24, so TVRR must be at
least 24, one more than the engine's reset value of 23. The tests program
TVRR = 24. A smaller TVRR breaks no DRAM rule, because the scheduler holds
every rule itself, but a maintenance request presented when the window ends
can then wait longer than section 7.7 allows.

The engine also checks that two ACTs to one bank are at least TRK_ACT_SPACING
(8) cycles apart, so TRC must be 8 or more when the scheduler is paired with
the engine. The reset value is 24.

7.7 Urgent budget
-----------------

An urgent request first shown urgent in cycle *m* is handshaken no later than
cycle *m* + T_URGENT_MAX - 1. The worst case at the device model's values is
given below: a WR to a target bank picked in cycle *m*, before the request is
seen, and a VRR's closing PRE taking the row slot once.

===========================================================  =========  ============
Step                                                         Cycles     Cycle
===========================================================  =========  ============
request shown urgent                                                    *m*
WR to a target bank on the slot                              1          *m* + 1
write recovery until the preparing precharge (TWR)           25         *m* + 26
row slot taken once by a VRR's closing PRE                   1          *m* + 27
precharge to handshake (TRP)                                 8          *m* + 35
VRR only: tFAW of the rank (TFAW)                            8          *m* + 43
===========================================================  =========  ============

In general the handshake comes by cycle *m* + 2 + *R* + TFAW, with *R* =
max(max(TRAS, TRTP, TWR) + TRP, TRC, TREFSBRD), where TRC and TREFSBRD apply
to a VRR only. The budget is met when 3 + *R* + TFAW <= T_URGENT_MAX, which is
44 <= 48 at the reset values. Larger timing values, a rank that
is unknown after reset (section 9) or stopped and unknown, can make the wait
longer, and URGENT_LATE is then raised (section 14).

8. Rank stop
============

``rank_stop`` is registered on entry, so the pick of cycle *c* uses the value
of cycle *c* - 1. While it is high for rank *r*, no ACT or column command of a
queued entry goes to *r*, its entries are not eligible, and its open banks are
closed by one PREab once every open bank meets tRAS, tRTP and tWR. Queued
requests for *r* wait. Maintenance requests for *r* are still served, because
the engine settles owed refresh before self-refresh.

``rank_closed[r]`` is a register. It is high in cycle *c* if and only if all
of the following hold:

* ``rank_stop[r]`` was high in cycle *c* - 1;
* every bank of *r* is closed in cycle *c* and tRP has passed since its last
  precharge or auto-precharge point;
* neither slot register holds a command to *r* in cycle *c*;
* no maintenance request for *r* was shown in cycle *c* - 1;
* *r* is not unknown (section 9).

So while ``rank_closed[r]`` is high, no command to *r* is on either slot in
that cycle or the next, and it falls at least one cycle before any command to
*r*. A power manager enters self-refresh only while ``rank_closed`` and the
engine's ``sr_ack`` are high. ``rank_closed`` gives no notice for leaving
power-down. ``rank_closed`` does not cover the engine's refresh windows. The
power manager lowers ``rank_stop`` only once the rank can take commands
again.

9. Reset
========

While ``rst_n`` is low, and in the first cycle after it, ``rd_ready``,
``wr_ready``, ``maint_ready``, ``row_valid``, ``col_valid``, ``act_valid``,
``rd_drop_valid`` and ``wr_drop_valid`` are low. These outputs are gated by
``rst_n``, so no request is accepted, no command is issued and no handshake
happens in any cycle in which ``rst_n`` is low. ``pready`` and ``irq`` are low
while ``rst_n`` is low, and ``pready`` is also low in the first cycle after
reset, so an APB access in that cycle gets one wait state. Every register
returns to its reset value, both queues are empty, ``pending_banks`` and
``rank_closed`` are 0, and the mode is read.

After reset the state of the DRAM is unknown: a row can be open and a refresh
or RFM window can be running. Every rank is therefore unknown. Its banks
count as open to no row, its entries are not eligible, and no command goes to
it except one PREab. Let *f* be the first cycle after reset. The PREab of
rank *r* is picked when all of the following hold, and is on the slot no
earlier than cycle *f* + START_WAIT:

* START_WAIT cycles have passed (START_WAIT is at least the engine's longest
  programmable window, 1,023 cycles, and longer than any tRAS or write
  recovery);
* ``rank_stop[r]`` is low;
* RANK_EN bit *r* is 1, or a maintenance request targets *r*.

From the PREab the rank is known with every bank closed, and normal ACTs
follow tRP later. A reset of the scheduler alone, with the engine and the DRAM
running, therefore breaks no rule of a command sent before it. Its other
effects are these:

* Requests queued at the reset are discarded, without a column command or a
  drop. The front end must be reset with the scheduler.
* A maintenance request waiting at the reset, or shown after it, is served
  only after the start PREab of its rank. The engine can report URGENT_LATE
  for it, and the scheduler raises its own URGENT_LATE.
* A VRR handshaken before the reset loses its closing PRE. Its row stays open
  until the start PREab, far below the DRAM's longest open time.
* A rank in self-refresh keeps ``rank_stop`` high and gets no command, the
  PREab included, until ``rank_stop`` falls.

10. Pipeline latencies
======================

The latencies below hold when nothing else delays the command: no rule of
section 5 is pending, no mask applies and no higher row-slot priority
competes. A request is accepted in cycle *t*.

=================================================================  ===============================
Event                                                              Cycle
=================================================================  ===============================
entry visible to the pick                                          *t* + 1
RD or WR of a hit, bank open and ready, on the column slot         *t* + 2
ACT of a request to a closed bank on the row slot                  *t* + 2
PRE of a miss on the row slot                                      *t* + 2
column command after its ACT in cycle *a*                          *a* + TRCD
ACT after the PRE of a miss in cycle *a*                           *a* + TRP
drop valid with the tag                                            *t* + 1
``pending_banks`` bit set                                          *t* + 2
ready of a full queue after a column command in cycle *c*          *c* + 1
maintenance request shown in *m*, banks closed, tRP passed         handshake in *m* + 2
next request shown in *h* + 1 after a handshake in *h*             handshake in *h* + 3
VRR handshaken in *h*                                              PRE in *h* + TRAS
``blocked`` bit high in cycle *b*                                  an ACT to the bank on the
                                                                   slot in *b* is dropped
``blocked`` bit low from cycle *b*, high in *b* - 1                ACT to the bank in *b* + 2
``rank_stop`` rising in cycle *s*                                  no new ACT or column command
                                                                   to the rank from *s* + 2,
                                                                   ``rank_closed`` from *s* + 1
``rank_stop`` falling in cycle *s*                                 ``rank_closed`` low from
                                                                   *s* + 1, commands from *s* + 2
CTRL write setting EN, access phase in *w*                         ready from *w* + 1
first cycle after reset *f*                                        ready low in *f*, high from
                                                                   *f* + 1 if EN is 1
start PREab after reset                                            *f* + START_WAIT
policy register write, access phase in *w*                         in force in *w* + 1, mode
                                                                   for the pick of *w* + 2
timing register write, access phase in *w*                         governs commands from *w* + 3
error raised in cycle *e*                                          ERR_STATUS in *e* + 1,
                                                                   ``irq`` in *e* + 2
counted event in cycle *e*                                         counter in *e* + 1
=================================================================  ===============================

The engine requires the handshake cycle to be the row-slot cycle of the
command, which the table meets. Since CTRL.EN resets to 0, a port is ready
after reset only once software sets EN.

11. Wait bound
==============

11.1 Assumptions
----------------

The scheduler cannot bound what other blocks do, so the bound counts only
free cycles: cycles in which no bank that a queued entry needs is blocked or
held for maintenance, no rank of a queued entry is stopped or unknown, and the
row slot is not taken by a maintenance command, its precharge, a VRR's PRE or
a rank's PREab. Every other cycle adds to the wait one for one, and each
maintenance command served adds its hold time (at most T_URGENT_MAX cycles
for an urgent one, MAINT_DEFER plus that for a non-urgent one) and the
engine's window through ``blocked``.

Let *A*\ :sub:`w` be the number of writes and *A*\ :sub:`r` the number of
reads accepted during the wait.

11.2 Progress
-------------

In any *P* consecutive free cycles of one mode whose queue has an eligible
entry, that queue issues a column command, where

    *P* = max(TRAS, TRTP, TWR) + max(TRP, TRC - TRAS) + TRRD_L + max(TFAW, TREFSBRD) + TRCD + 1

Let *E* be the oldest eligible entry of the queue. If no column command of
the queue issues, every hit on *E*'s bank either issues or stops holding back
*E*'s PRE within the longest column rule (15 cycles at the reset values), so
*E*'s PRE is ready after its bank's tRAS, tRTP and tWR. *E* is the oldest
eligible entry, so no younger entry of its queue takes the row slot while
*E*'s command is ready. Its ACT follows after tRP and tRC, delayed by at most
TRRD_L and one tFAW or tREFSBRD window, and its column command follows after
tRCD. The column rules from commands before the interval have expired by then.
The final cycle covers one mask. At the reset values *P* = 25 + 8 + 3 + 15 + 8
+ 1 = 60 cycles.

11.3 Mode periods
-----------------

The bounds below follow a waiting request *X* through the alternating read
and write mode periods of section 6.7. They hold while HIT_CAP >= WR_MIN + 2,
which the reset values meet (16 >= 10), and while no policy register is
written during the wait.

*X* can stop being eligible for a while when it hits a bank whose hit cap runs
out (section 6.6). A PRE for a miss on that bank is then ready whatever hits
remain, so the bank is closed and *X* is eligible again within *P* free
cycles. Let *L* be the number of times this happens during the wait. It
happens at most once per opening of *X*'s row, and for an opening that starts
during the wait only after HIT_CAP column commands to that row.

Once *X* is a read that is eligible and was accepted RD_AGE_MAX or more cycles
ago, mode periods are limited as follows:

* A write-mode period ends once its drain count reaches WR_MIN, because *X*
  meets the read-age condition. It issues at most WR_MIN + 1 writes (one
  more can be picked while the decision takes effect) and lasts at most
  (WR_MIN + 1) *P* + 1 free cycles, *P* of them for a lapse of *X*.
* A read-mode period ends for WR_HIGH or write age only after a read has
  issued. It lasts at most *P* + 1 free cycles unless *X* issues in it. A
  period that ends without *X* has issued another read, or has found *X*
  not eligible (one of the *L* lapses).

Once *X* is a write that is eligible and was accepted WR_AGE_MAX or more
cycles ago, a read-mode period lasts at most 2 *P* + 2 free cycles (a read
within *P*, a lapse of *X* within *P*), and a write-mode period ends only after
WR_MIN writes unless *X* lapses.

11.4 Read bound
---------------

Let *T*\ :sub:`r` be the time from the acceptance of a read *X* until it is
eligible and RD_AGE_MAX cycles old: RD_AGE_MAX, or the wait for the write it
waits on (section 3.3, bound of section 11.5) if that is longer. Let *N* be the
number of other reads issued after that point and before *X*. Every
read-mode period but the last issues one of them or is a lapse. Together with
the write-mode period before it, each read-mode period makes a round of at
most (WR_MIN + 2) *P* + 2 free cycles, so

    *W*\ :sub:`r` <= *T*\ :sub:`r` + (*N* + *L* + 1) ((WR_MIN + 2) *P* + 2)

* *N* <= (RQ_DEPTH - 1) + *A*\ :sub:`r`. A younger read passes *X* only while
  *X* is not a ready hit.
* *L* <= *N* + 1. One write-mode period issues at most WR_MIN + 1 < HIT_CAP
  column commands, so the cap of one opening of *X*'s row runs out only if
  that opening spans a read-mode period that issued another read.
* With no request accepted after *X*, at most RQ_DEPTH + WQ_DEPTH - 1 other
  column commands exist, so *L* <= 1 + floor((RQ_DEPTH + WQ_DEPTH - 1) /
  HIT_CAP).

Writes accepted during the wait do not enter the bound. At the reset values
one round costs 10 * 60 + 2 = 602 cycles. With no request accepted after *X*
(*N* <= 31, *L* <= 4), *W*\ :sub:`r` <= 512 + 36 * 602 = 22,184 cycles
(46.2 us). With any number of writes and no read accepted after *X* (*N* <= 31,
*L* <= 32), *W*\ :sub:`r` <= 512 + 64 * 602 = 39,040 cycles (81.3 us).

11.5 Write bound
----------------

Let *T*\ :sub:`w` be the time from the acceptance of a write *X* until it is
eligible and WR_AGE_MAX cycles old, *K* the number of writes issued after
that point and before *X*, and *D* = floor(*K* / WR_MIN) the number of
write-mode periods that end before *X* issues. Writes issue at one per *P*
free cycles of write mode, and every read-mode period lasts at most 2 *P* + 2,
so

    *W*\ :sub:`w` <= *T*\ :sub:`w` + *P* (*K* + 1) + (*D* + *L* + 1) (2 *P* + 2)

with *K* <= (WQ_DEPTH - 1) + *A*\ :sub:`w`. Reads accepted during the wait do
not enter this bound, because a read-mode period ends after its first read.
With no request accepted after *X* (*K* <= 31, *D* <= 3, *L* <= 4) this is
1,024 + 60 * 32 + 8 * 122 = 3,920 cycles (8.2 us) at the reset values.

11.6 What the bound does not cover
----------------------------------

* Younger reads that pass a read *X* enter through *A*\ :sub:`r`, which no
  rule of the scheduler limits. A front end that presents a new read to
  another open row in every read-mode period, while writes keep WR_HIGH met,
  can delay *X* by one round per such read. Likewise *A*\ :sub:`w` for a
  write.
* With HIT_CAP <= WR_MIN + 1 the read bound does not hold. A stream of writes
  to the row of a read *X* and to another row of its bank can run the cap out
  with the write picked in the last write-mode cycle, so *X* is not eligible
  when read mode starts and read mode ends without a read, in every round.
* Cycles outside the scheduler's control (section 11.1) are added as they
  occur and are not bounded here.
* The bounds are derived by reasoning over these rules and are loose. They
  are measured at three register sets without maintenance by the wait-bound
  tests of *Command scheduler test plan*, section 3.1. The ordering model of
  section 15 checks the wait only at a much smaller size, with both age limits
  at one step.

12. Ordering where requests meet
================================

The outcome is fixed wherever two events meet on one address or resource, or
the order is stated to be free. Events are in one cycle unless stated.

====  ==================================================  ==============================================================
#     Events                                              Outcome
====  ==================================================  ==============================================================
M1    A read and a write to one address accepted          The write is the older. The read waits for it and returns
      together                                            its data.
M2    A request accepted in the cycle in which an older   The leaving entry is not matched and the new request does
      entry to its address has its column command         not wait. A read gets the data of a write issued in that
      issued                                              cycle, because its own column command comes later.
M3    A request accepted while an older entry to its      The new entry waits for it, and the wait ends when that
      address is in the column-slot register              command is issued in the next cycle.
M4    Two reads to one address                            Not ordered. Either may go first.
M5    A column command and a PRE for one bank             Never in one cycle. The pick takes the column command, the
                                                          PRE waits, and the masks keep the PRE out of the next cycle.
M6    A column command and a row command of other banks   Both are issued, one on each slot.
M7    A request accepted in the cycle in which a row      The new entry's row state takes that command into account
      command or an auto-precharge reaches its bank       (section 6.1).
M8    A request accepted in the pick cycle of a column    The request is not seen, the command carries auto-precharge,
      command to its bank (adaptive close)                and the new entry is closed.
M9    A page-timeout PRE in the slot register and a new   The PRE is issued and the new entry is closed.
      hit to that row
M10   A queued ACT and a maintenance command on one       They never share the row slot, and the maintenance command
      bank                                                comes first (section 6.5). An ACT picked before the hold
                                                          began is issued, unless killed by ``blocked``, and the bank
                                                          is then precharged for the maintenance command.
M11   A queued ACT and a VRR's ACT to one rank            The VRR's handshake takes the row slot. The queued ACT waits
                                                          for tRRD and tFAW from it.
M12   A VRR's closing PRE and a maintenance handshake     The PRE goes and the handshake waits a cycle.
M13   An urgent replacement in the handshake cycle        The row-slot command is dropped and ``maint_ready`` is low.
                                                          The new request is served from the next pick and handshaken
                                                          one cycle later at the earliest.
M14   A request withdrawn while its handshake command     The command is dropped and nothing is issued for it.
      is in the row-slot register
M15   A request that turns urgent while deferred          Served from the next pick, with its preparation kept.
M16   A ``blocked`` bit rising in the issue cycle of a    The ACT is dropped and the entry stays. It can be issued
      queued ACT                                          again from the second cycle after the bit falls.
M17   A ``blocked`` bit rising in the handshake cycle     The VRR is issued. ``blocked`` never drops a maintenance
      of a VRR                                            command.
M18   ``rank_stop`` rising with a command to the rank     The command is issued. Commands to the rank can be on the
      in a slot register                                  slots in the cycle the input rises and in the next, and
                                                          ``rank_closed`` stays low while one is in a slot register.
M19   A request to a rank in the cycle ``rank_stop``      The request is queued and waits until ``rank_stop`` falls.
      rises
M20   A read and a write dropped together                 Both drop outputs are high in the next cycle, both error
                                                          bits are set, and ERR_CAPTURE takes the read.
M21   A policy write in the cycle of a mode decision      The decision of that cycle uses the old value. The new value
                                                          decides from the next cycle, and a mark that the occupancy
                                                          already passes acts then.
M22   A register write in the cycle of a request          The request is handled with the values in force in its
                                                          cycle. A CTRL write clearing EN in the cycle of a handshake
                                                          leaves that request accepted.
M23   A timing, RANK_EN or PAGE_POLICY write whose        The write is refused, because its lock is decided in the
      setup phase finds a queued entry                    setup phase.
M24   A column command that frees the last place of a     The place is free from the next cycle, and ready rises then.
      full queue
M25   Reset in the cycle of a handshake                   No handshake happens in a cycle in which ``rst_n`` is low. A
                                                          request accepted in the last cycle before reset is
                                                          discarded with the queues. A maintenance command issued then
                                                          stands, and the engine counts it.
M26   Two ranks whose start PREab is ready together       The lower rank goes first.
M27   Two page-timeout PREs ready together                The lower flat bank goes first.
M28   ERR_STATUS cleared in the cycle of the same error   The bit stays set and takes the new capture.
M29   Two errors raised together                          Both bits are set, and ERR_CAPTURE takes the lower bit.
====  ==================================================  ==============================================================

13. Registers
=============

13.1 Access rules
-----------------

The APB4 slave inserts no wait states except in the first cycle after reset.
Read data is taken in the setup phase, and so is the outcome of a transfer
(refusal and read data). A write takes effect at the end of the access phase.
Byte lanes without a strobe keep their old value, and range checks apply to
the merged word. ``pprot`` is ignored. A transfer is refused with PSLVERR and
changes nothing when:

* the address is not in the map or not word aligned (a refused read returns
  0);
* the register is read-only;
* the register is locked (section 13.4);
* a merged field is outside its legal range.

``prdata`` is zero outside a read access phase and after PSLVERR. Reserved
bits read as zero and ignore writes.

13.2 Register map
-----------------

The map is given below. Offsets are byte addresses.

===============  ==============  ====  ==========================================
Offset           Name            Type  Content
===============  ==============  ====  ==========================================
0x000            ID              RO    block identifier
0x004            BUILD           RO    queue depths, ranks and version
0x008            CTRL            RW    port enable and page policy
0x00C            RANK_EN         RW    populated ranks
0x010            STATUS          RO    idle, mode, ranks closed, occupancy
0x014            ERR_STATUS      W1C   sticky errors
0x018            ERR_CAPTURE     RO    first error since all clear
0x01C            IRQ_EN          RW    interrupt enable per error
0x040            TIMING0         RW    TRCD, TRP, TRAS, TRC
0x044            TIMING1         RW    TRRD_S, TRRD_L, TFAW, TREFSBRD
0x048            TIMING2         RW    TRTP, TWR, TCCD_S, TCCD_L
0x04C            TIMING3         RW    TCCD_L_WR, TWTR_S, TWTR_L, TRTW
0x050            TIMING4         RW    TRTRS
0x060            POLICY0         RW    WR_HIGH, WR_LOW, WR_MIN, HIT_CAP
0x064            POLICY1         RW    WR_AGE_MAX, PAGE_TIMEOUT
0x068            POLICY2         RW    MAINT_DEFER, RD_AGE_MAX
0x080            RD_COUNT        RO    RD and RDA issued
0x084            WR_COUNT        RO    WR and WRA issued
0x088            ACT_COUNT       RO    ACT issued
0x08C            PRE_COUNT       RO    PRE, PREsb and PREab issued
0x090            HIT_COUNT       RO    requests that hit at acceptance
0x094            MISS_COUNT      RO    requests to a closed bank
0x098            CONFLICT_COUNT  RO    requests to a bank open to another row
0x09C            TURN_COUNT      RO    read-write turnarounds
0x0A0            REFAB_COUNT     RO    REFab handshakes
0x0A4            REFSB_COUNT     RO    REFsb handshakes
0x0A8            RFMAB_COUNT     RO    RFMab handshakes
0x0AC            RFMSB_COUNT     RO    RFMsb handshakes
0x0B0            VRR_COUNT       RO    VRR handshakes
===============  ==============  ====  ==========================================

13.3 Fields
-----------

The fields of every register are listed below. Bits not listed are reserved.
Access L means read-write while unlocked (section 13.4).

===========  =======  =============  ==========  ======  =========================================
Register     Bits     Field          Reset       Access  Legal range and meaning
===========  =======  =============  ==========  ======  =========================================
ID           31:0     ID             0x43524E53  RO      constant
BUILD        7:0      RQ_DEPTH       32          RO      read queue entries
BUILD        15:8     WQ_DEPTH       32          RO      write queue entries
BUILD        19:16    NUM_RANKS      4           RO      ranks
BUILD        31:24    VERSION        0x10        RO      version 1.0
CTRL         0        EN             0           RW      1 opens the request ports
CTRL         1        PAGE_POLICY    0           L       0 open page, 1 adaptive close
RANK_EN      3:0      EN             0xF         L       per rank, populated
STATUS       0        IDLE           1           RO      both queues and slot registers empty,
                                                         no maintenance request in progress
STATUS       1        WRITE_MODE     0           RO      1 in write mode
STATUS       7:4      RANK_CLOSED    0           RO      ``rank_closed``
STATUS       13:8     RQ_COUNT       0           RO      valid read entries, 0 to 32
STATUS       21:16    WQ_COUNT       0           RO      valid write entries, 0 to 32
ERR_STATUS   3:0      ERR            0           W1C     sticky errors (section 14)
ERR_CAPTURE  31       VALID          0           RO      a capture is held
ERR_CAPTURE  1:0      CAUSE          0           RO      ERR_STATUS bit number
ERR_CAPTURE  5:4      RANK           0           RO      rank of the request
ERR_CAPTURE  14:8     TAG            0           RO      tag (RD_RANK_OFF, WR_RANK_OFF), else 0
IRQ_EN       3:0      EN             0           RW      per ERR_STATUS bit
TIMING0      5:0      TRCD           8           L       2 to 63
TIMING0      13:8     TRP            8           L       2 to 63
TIMING0      21:16    TRAS           16          L       2 to 63
TIMING0      29:24    TRC            24          L       2 to 63
TIMING1      5:0      TRRD_S         2           L       2 to 63
TIMING1      13:8     TRRD_L         3           L       2 to 63
TIMING1      21:16    TFAW           8           L       2 to 63
TIMING1      29:24    TREFSBRD       15          L       2 to 63
TIMING2      5:0      TRTP           5           L       2 to 63
TIMING2      13:8     TWR            25          L       2 to 63
TIMING2      21:16    TCCD_S         2           L       2 to 63
TIMING2      29:24    TCCD_L         3           L       2 to 63
TIMING3      5:0      TCCD_L_WR      5           L       2 to 63
TIMING3      13:8     TWTR_S         11          L       2 to 63
TIMING3      21:16    TWTR_L         15          L       2 to 63
TIMING3      29:24    TRTW           3           L       2 to 63
TIMING4      5:0      TRTRS          3           L       2 to 63
POLICY0      5:0      WR_HIGH        24          RW      1 to 32
POLICY0      13:8     WR_LOW         8           RW      0 to 31, below WR_HIGH
POLICY0      21:16    WR_MIN         8           RW      1 to 32
POLICY0      29:24    HIT_CAP        16          RW      1 to 63
POLICY1      15:0     WR_AGE_MAX     1024        RW      1 to 65,535 cycles
POLICY1      25:16    PAGE_TIMEOUT   64          RW      1 to 1,023 cycles
POLICY2      7:0      MAINT_DEFER    64          RW      0 to 255 cycles
POLICY2      31:16    RD_AGE_MAX     512         RW      1 to 65,535 cycles
counters     31:0     COUNT          0           RO      wraps at 2^32 (section 13.5)
===========  =======  =============  ==========  ======  =========================================

ID reads 0x43524E53 and BUILD reads 0x10042020. STATUS is read in the setup
phase with the values of that cycle. A maintenance request is in progress
while ``maint_valid`` was high in the previous cycle or a VRR's closing PRE is
still to be issued.

13.4 Locked and out-of-range writes
-----------------------------------

Every outcome is decided in the setup phase, from the state of that cycle.
The register is unlocked while CTRL.EN is 0 and both queues are empty.

====  =====================================================  ===============================================
#     Write                                                  Outcome
====  =====================================================  ===============================================
W1    TIMING0 to TIMING4 or RANK_EN while locked             refused with PSLVERR, nothing changes
W2    TIMING0 to TIMING4 with a merged field below 2         refused with PSLVERR, nothing changes
W3    CTRL that changes PAGE_POLICY while locked             the whole write is refused with PSLVERR, EN
                                                             included
W4    CTRL that changes PAGE_POLICY and sets EN, unlocked    accepted, both change
W5    CTRL that leaves PAGE_POLICY unchanged                 always accepted
W6    POLICY0 with WR_HIGH of 0 or above 32, WR_MIN of 0     refused with PSLVERR, nothing changes
      or above 32, HIT_CAP of 0, or WR_LOW >= WR_HIGH
W7    POLICY1 with WR_AGE_MAX of 0 or PAGE_TIMEOUT of 0,     refused with PSLVERR, nothing changes
      or POLICY2 with RD_AGE_MAX of 0
W8    a legal policy write                                   in force from the next cycle. A mark that the
                                                             occupancy already passes acts then under the
                                                             rules of section 6.7, a HIT_CAP below a bank's
                                                             count caps it, a lowered MAINT_DEFER,
                                                             WR_AGE_MAX or RD_AGE_MAX serves a request
                                                             already past it, and a lowered PAGE_TIMEOUT
                                                             times out the banks past it
W9    any write to ID, BUILD, STATUS, ERR_CAPTURE or a       refused with PSLVERR
      counter
====  =====================================================  ===============================================

WR_LOW is checked against WR_HIGH of the merged word, so both can change in
one write. MAINT_DEFER has no illegal value, so a POLICY2 write is refused
only for its merged RD_AGE_MAX. RANK_EN may be written with any
value while unlocked, 0 included.

13.5 Counters
-------------

Counters are 32-bit, reset to 0, wrap at 2^32 and ignore nothing but dropped
commands: a command dropped by the late kill or the handshake compare is not
counted. An event in cycle *e* shows in the counter from cycle *e* + 1.

==============  ======================================================================
Counter         Adds one for
==============  ======================================================================
RD_COUNT        every RD or RDA issued
WR_COUNT        every WR or WRA issued
ACT_COUNT       every ACT issued on the row slot, the ACT of a VRR included
PRE_COUNT       every PRE, PREsb or PREab issued, one each whatever the banks: the
                PRE of a miss, a page timeout, a VRR, a maintenance preparation, a
                rank stop and the start PREab. Auto-precharge is not counted
HIT_COUNT       every request queued whose bank is open to its row at acceptance
MISS_COUNT      every request queued whose bank is closed at acceptance
CONFLICT_COUNT  every request queued whose bank is open to another row, or whose rank
                is unknown, at acceptance
TURN_COUNT      every column command whose direction (read or write) differs from that
                of the previous column command since reset. The first is not counted
REFAB_COUNT     every REFab handshake, and likewise REFSB, RFMAB and RFMSB
VRR_COUNT       every VRR handshake
==============  ======================================================================

HIT, MISS and CONFLICT classify each request at acceptance from the bank
state with the commands of the same cycle applied (section 6.1). Their sum
equals the number of requests queued. A read and a write accepted in one
cycle each add one.

14. Errors and interrupt
========================

Errors are sticky bits in ERR_STATUS. An error raised in cycle *e* shows in
ERR_STATUS from cycle *e* + 1 and on ``irq`` from cycle *e* + 2 when enabled.
ERR_CAPTURE holds the first error raised while ERR_STATUS was all clear. If
several errors are raised in that cycle, the lowest bit is captured. The
capture is cleared in the cycle after a write that leaves ERR_STATUS all
clear, unless an error is raised in that cycle, which sets its bit and takes
the capture. ``irq`` is a register that is high while any bit of ERR_STATUS
AND IRQ_EN is set.

====  ==============  ========================================================================
Bit   Name            Raised when
====  ==============  ========================================================================
0     RD_RANK_OFF     a read to a rank whose RANK_EN bit is 0 is accepted, in its handshake
                      cycle (the read is dropped)
1     WR_RANK_OFF     the same for a write
2     URGENT_LATE     a maintenance request has been shown urgent in T_URGENT_MAX cycles
                      without a handshake, in the last of them. Once per request
3     MAINT_RANK_OFF  a maintenance request for a rank whose RANK_EN bit is 0 is first seen.
                      Once per request, and the request is still served
====  ==============  ========================================================================

A request for URGENT_LATE and MAINT_RANK_OFF is counted as one from its first
cycle until its handshake, replacement or withdrawal. For both, ERR_CAPTURE
holds the rank and a tag of 0.

15. Model-checking results
==========================

The ordering rules and the issue pipeline were model-checked in Murphi before
the queue, pick and issue logic was written. The models, their runs and their
planted faults are described in *Murphi models of the command scheduler*. The
make target ``model`` runs them. It is not part of CI.

15.1 Models and sizes
---------------------

The two models are listed below. Both have one rank and every timing value at
two cycles.

=================  ==========================================================  ===============================
Model              Contents and checks                                         Size
=================  ==========================================================  ===============================
ordering model     Messages between the front end, the scheduler, the DRAM     one bank, rows 0 and 1, one
                   and the maintenance source, untimed: the order of           column; one read entry, two
                   section 3.3, the modes of section 6.7, the hit cap and      write entries; one read and one
                   the maintenance handshake of section 7. It checks that      write per step; one data bit
                   every accepted request sits in exactly one entry, that a    per address; HIT_CAP 1, WR_HIGH
                   read returns the last write accepted before it, that no     2, WR_LOW 0, WR_MIN 1,
                   column command passes an older conflicting request to its   WR_AGE_MAX and RD_AGE_MAX 1,
                   address, the DRAM's bank rules, the maintenance source's    MAINT_DEFER 2
                   handshake rules, and that one watched request completes
                   within 16 scheduler steps without maintenance pending. It
                   also checks for deadlock.
pipeline model     The pick and issue pipeline of sections 6.1 to 6.9, cycle   two bank groups of one bank;
                   by cycle: bank table with timers, both queues with their    bank 0 rows 0 and 1, bank 1 row
                   row state, the slot registers, the masks, the registered    0; two read entries, one write
                   and live ``blocked`` bit and the late kill. It checks       entry; one request per cycle
                   ownership, data and order as above, tRCD, tRAS, tRP, tRC,
                   tRRD and tCCD, ACT to a blocked bank, that the bank table
                   equals the DRAM and every entry's row state equals the
                   bank table. It also checks for deadlock.
=================  ==========================================================  ===============================

15.2 What the models leave out
------------------------------

At two entries per queue, two rows per bank and two requests per cycle
neither model ended within five minutes, so both were cut. The cuts and the
parts never modelled are listed below.

* The ordering model has one read entry, so two queued reads, a write that
  waits on several reads, and younger reads passing an older one (section
  11.6) are not in it. The pipeline model keeps two reads.
* The pipeline model has one write entry (no write after write), takes one
  request per cycle (no read and write accepted together), has one row on
  bank 1, no maintenance, and keeps only the eligibility exits of the mode
  rules. It has no bounded-wait check, because a liveness check did not
  finish.
* Data is one bit per address, so two writes to one address reordered to the
  same final value are seen only by the order check.
* The VRR of the ordering model always targets row 0. Rank stop is not driven
  in it, and the stopped-rank form of design-review finding S1 is left to a
  directed test.
* Adaptive close, page timeout, tFAW, tREFSBRD, the turnaround and write
  recovery timings, more than one rank, RANK_EN, reset and the registers are
  not modelled. The VRR's exemption from ``blocked`` and the late kill is not
  checked.
* Both age limits are one step, so the wait bound of section 11 at real
  register values is not checked by the models.
* While a request is watched for its wait, the ordering model's maintenance
  source presents at most two new requests.

15.3 Results
------------

The last run of the make target ``model``, each checker on two threads, gave
the results below. Times are wall-clock times of the checker on a shared
machine.

===============  ==========  ============  ==========  ===================================
Model            States      Rules fired   Time        Verdict
===============  ==========  ============  ==========  ===================================
ordering model   3,583,547   41,026,191    4 min 39 s  no error found
pipeline model   823,408     23,055,424    3 min 30 s  no error found
===============  ==========  ============  ==========  ===================================

The ordering model runs with the mode rules of section 6.7 and with the
maintenance source limited as described under C3. The pipeline model runs
with deadlock detection and without a wait check. Its deadlock detection fires
when the whole pipeline stops (both ``blocked`` bits held high), but not when
only one bank stops while the other keeps changing state, so a partial stall
is not covered by it.

15.4 Counterexamples
--------------------

The ordering model found one fault in the rules, C1, with the modes as they
stood before RD_AGE_MAX.

C1. A read starves under sustained writes. Write mode could be entered by
write age or WR_HIGH in any cycle, and the hold-back of a PRE for a miss
protects only hits of the current mode's queue. A read that misses therefore
lost its row each time it was opened. One bank, read R to row 0, writes to
row 1 arriving every cycle, every write at WR_AGE_MAX:

=====  ===========  ===========================================================
Step   Mode         Event
=====  ===========  ===========================================================
1      write        Bank open to row 1. A write hit issues. R misses, so the
                    hit cap runs out and the other write hits are not
                    eligible. The write queue has no eligible entry, so read
                    mode follows.
2      read         PRE of row 1 for R. The hit count clears.
3      read         ACT of row 0 for R.
4      write        A write has waited WR_AGE_MAX, so write mode. R's hit does
                    not hold back the PRE of the write miss, and row 0 is
                    closed.
5      write        ACT of row 1 for the oldest write, and step 1 repeats. R
                    never issues.
=====  ===========  ===========================================================

Because WR_LOW is not reached, WR_MIN alone did not end the drain either. The
fix is the mode rules of section 6.7 and the register field RD_AGE_MAX
(section 13.3): read mode gives way to WR_HIGH or write age only after it has
issued a read, and a drain ends once WR_MIN writes are issued and the oldest
eligible read has waited RD_AGE_MAX cycles. A copy of the ordering model with
the old rules, kept among the planted faults of the model document, fails the
wait check with write arrivals and no maintenance in its trace (1,856,350
states, 2 min 9 s). The steps above were worked by hand from the rules and
have the shape of that trace. With the fixed rules the ordering model passes
(section 15.3), and the copy with the old rules still fails. The directed test
``mode_read_starve`` covers the case at the top level.

A second report, C2, came from the model and not from the rules: an urgent
request withdrawn before its handshake in every step kept a read waiting. The
model's wait count now pauses while a request is served. A withdrawal happens
only at a reset of the engine (section 7.4).

C3 was a gap in the model's environment. The maintenance source presented an
urgent REF again as soon as the last one was handshaken. Each REF closed the
bank, the watched write's ACT reopened it, and the next REF closed it before
the WR. The engine's refresh credit does not allow an unbounded run of
refreshes, so the source is now limited to two new requests while a request
is watched, back to back if it likes. Longer bursts, up to the engine's
postponement limit plus its RFMs, are not checked. A maintenance precharge
that closes a row opened for the waiting request can cost that request up to
*P* more cycles per maintenance command, which section 11 counts only through
the command's hold time.

15.5 Decisions
--------------

Where the plan was silent, the models' writer decided as follows. Each
decision is now stated by this specification.

====  ==========================================================================  ===========
#     Decision                                                                    Section
====  ==========================================================================  ===========
1     A request is accepted only into an entry that was free at the start of      3.1
      the cycle, because ready is a register. A freed entry is reused from the
      next cycle.
2     The column command of the arrival's cycle is applied before the hazard      3.3, M2
      compare, so the leaving entry is not matched. A read that arrives while a
      write to its address issues takes that write's data.
3     A mode changes only when the new mode's queue has an eligible entry.        6.7
4     Read mode ends for WR_HIGH or write age only after it has issued a read,    6.7, 13.3
      and a drain also ends once WR_MIN writes are issued and the oldest
      eligible read has waited RD_AGE_MAX (the fix of C1).
5     The hit count of a bank rises with each column command to it while a miss   6.6
      on the bank waits, and the cap holds until the bank closes. The model
      counts with any valid miss and clears the count at the close. The
      specification counts with an eligible miss and clears at the next ACT.
6     A non-urgent request is served when no entry of the current mode's queue    7.2, 7.4
      targets its banks, or MAINT_DEFER cycles after it was first seen. A
      request that turns urgent keeps its service, and a request that
      disappears ends it.
7     From a VRR's handshake until its closing PRE has issued, the VRR's bank     7.5
      is held, so a stream of hits cannot delay the PRE beyond TVRR.
8     The handshake compare covers command, rank, banks and row, not urgency.     7.3
9     The PREab of a stopped rank ranks below the maintenance commands and        6.5
      above the row commands of queued entries.
10    A new entry takes its row state from the bank table with the commands of    6.1
      its cycle applied.
11    A dropped ACT keeps its masks for one more cycle, because the masks come    6.9
      from the slot registers alone.
====  ==========================================================================  ===========

