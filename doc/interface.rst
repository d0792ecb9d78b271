.. ============================================================================
.. interface.rst : Cornet-RFM interface specification
.. ============================================================================

==================================
Cornet-RFM interface specification
==================================

1. Design
=========

Cornet-RFM decides when refresh, refresh-management (RFM) and victim-row
refresh (VRR) commands are sent to the ranks of one DDR5 channel, and which
banks the command scheduler must leave alone while they run. It watches every
ACT the scheduler issues, keeps a rolling activation (RAA) count per bank,
optionally tracks hot rows, and hands commands to the scheduler over one
valid/ready port. The scheduler, command encoder, PHY, power manager and DRAM
are outside the block.

The block has one clock (``clk``, 480 MHz) and one synchronous active-low
reset (``rst_n``). APB4 runs on the same clock and reset. ``sr_req`` comes
from the power manager on ``clk`` and passes a two-flop synchronizer (the two
cycles of section 7.3).

Two builds are made from the top module ``crn_rfm_engine`` through the
parameter ``TRACKER_EN``. The base build (0) has refresh and RFM accounting.
The tracker build (1) adds the hot-row tracker and VRR.

The figures follow from the arithmetic of the reference article "DRAM refresh:
temperature dependence of tREFI, per-bank refresh and the background of DDR5
RFM" (sections 1 to 4). At 480 MHz a tREFI of 7.8 us is 3,744 cycles, 3.9 us
is 1,872 cycles, and a tRFC of 350 ns is 168 cycles.

1.1 Geometry
------------

The geometry is fixed by ``crn_pkg``.

============================  =======  ===========================================
Name                          Value    Meaning
============================  =======  ===========================================
NUM_RANKS                     4        ranks tracked
BANK_GROUPS                   8        bank groups per rank
BANKS_PER_GROUP               4        banks per bank group
BANKS                         32       banks per rank, index = group * 4 + bank
REFRESH_SETS                  4        same-bank sets per rank
ROW_WIDTH                     18       row address bits
TRACKER_ENTRIES               16       hot-row entries per bank (tracker build)
ACT_LANES                     2        ACT monitor lanes
============================  =======  ===========================================

A bank set is the DDR5 same-bank set: bank address *s* in every bank group,
which is banks *s*, *s* + 4, ... *s* + 28 of the rank. A flat bank index over
all ranks is rank * 32 + bank, and this is the bit order of every 128-bit
mask.

1.2 Constants
-------------

The following constants are part of the specification.

============================  =======  ===========================================
Name                          Value    Meaning
============================  =======  ===========================================
T_URGENT_MAX                  48       cycles within which an urgent request
                                       must be accepted
TRK_ACT_SPACING               8        minimum cycles between two ACTs to one bank
FRAC_BITS                     8        fractional bits of TREFI
SLOTS_PER_ROUND               4        credit slots in one refresh round
============================  =======  ===========================================

1.3 Cycle convention
--------------------

"Cycle *t*" is the clock period whose closing rising edge samples the inputs
of cycle *t*. A register written from inputs of cycle *t* shows its new value
in cycle *t* + 1. Every output is driven from a register. ``req_valid``,
``pready`` and ``irq`` are in addition gated by ``rst_n``.

2. Ports
========

The top-level ports are listed below. Every port is synchronous to ``clk``.

=================  =====  =====  =========================================================
Port               Dir    Width  Meaning
=================  =====  =====  =========================================================
clk                in     1      controller clock, 480 MHz
rst_n              in     1      synchronous reset, active low
act_valid          in     2      ACT on lane *l*
act_rank           in     2x2    rank of the ACT on lane *l*
act_bank           in     2x5    bank of the ACT on lane *l* (group * 4 + bank address)
act_row            in     2x18   row of the ACT on lane *l*
pending_banks      in     128    bank has work queued in the scheduler
req_valid          out    1      command request valid
req_ready          in     1      scheduler accepts the request
req_urgent         out    1      request must be accepted within T_URGENT_MAX cycles
req_cmd            out    3      command type (table 3)
req_rank           out    2      target rank
req_banks          out    32     target banks of the rank
req_row            out    18     victim row (VRR only, zero otherwise)
blocked            out    128    bank must not receive an ACT in this cycle
rate_2x            in     4      per rank, 1 = 2x refresh rate (MR4 poll)
sr_req             in     4      per rank, self-refresh request
sr_ack             out    4      per rank, self-refresh acknowledge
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
``req_ready``, ``act_valid``, ``act_rank``,   in     35 %    the command scheduler's issue stage
``act_bank``, ``act_row``
other inputs                                  in     30 %    a flop of the other block
``blocked``                                   out    16.5 %  the command scheduler's late kill
``req_valid``, ``req_urgent``, ``req_cmd``,   out    20 %    the command scheduler's handshake compare
``req_rank``, ``req_banks``, ``req_row``
other outputs                                 out    70 %    a flop of the other block
============================================  =====  ======  ==============================================

Two paths cross this block and the command scheduler in one cycle.
``blocked`` reaches ACT lane 0 through the scheduler's late kill, and the
request reaches ``req_ready`` through its handshake compare. The shares of
each path are given below, and each block is timed against its own.

==================================  ===========  =========  ===========
Path                                This block   Scheduler  This block
==================================  ===========  =========  ===========
``blocked`` to ``act_*``            16.5 %       18.5 %     65 %
request to ``req_ready``            20 %         15 %       65 %
==================================  ===========  =========  ===========

``req_valid`` is gated by ``rst_n``, so the 20 % budget of the request port
also holds from ``rst_n``. The scheduler gates its own handshake outputs with
the same reset. Both blocks therefore rely on ``rst_n`` coming from a flop
on ``clk`` within 10 % of the period. A reset that passes through further
logic is not covered by either block's constraints and must be timed at the
integration.

3. Command request port
=======================

3.1 Commands
------------

The following command types are sent on ``req_cmd``.

======  ========  ==============================  ======================  ==========
Code    Command   Target banks (``req_banks``)    Window                  RAA effect
======  ========  ==============================  ======================  ==========
0       REFab     all 32 banks                    TRFC_AB                 - REF_DEC
1       REFsb     the 8 banks of one set          TRFC_SB                 - REF_DEC
2       RFMab     all 32 banks                    TRFM_AB                 - RFM_DEC
3       RFMsb     the 8 banks of one set          TRFM_SB                 - RFM_DEC
4       VRR       one bank                        TVRR                    + 1
======  ========  ==============================  ======================  ==========

The handshake cycle (``req_valid`` and ``req_ready`` both high) is the cycle in
which the scheduler puts the command on the DRAM bus. The scheduler must have
closed the target banks before it asserts ``req_ready``. A VRR is executed by
the scheduler as an activation and precharge of ``req_row`` in the target bank.
These activations never appear on the ACT lanes.

3.2 Handshake rules
-------------------

Once ``req_valid`` is high it stays high until the handshake. The payload
(``req_cmd``, ``req_rank``, ``req_banks``, ``req_row``) is stable while the
request waits, with two exceptions:

* A waiting request with ``req_urgent`` low may be replaced by an urgent
  request. The replaced command is not issued and stays pending inside the
  engine.
* A waiting request may turn urgent with its payload unchanged.

``req_urgent`` never falls while a request waits. The scheduler must accept an
urgent request no later than the T_URGENT_MAX-th cycle in which it is shown
urgent. It may withhold a non-urgent request for as long as it likes. A request
that is still waiting after T_URGENT_MAX urgent cycles raises URGENT_LATE
(section 9) and stays valid.

The engine can present a new request in the cycle after a handshake, so the
port carries one command per cycle with ``req_ready`` held high.
``req_valid`` is low whenever ``rst_n`` is low, so no handshake completes in
a cycle with ``rst_n`` low, and it is still low in the first cycle after
reset (section 7.4).

3.3 What the engine guarantees at the port
------------------------------------------

In every cycle in which ``req_valid`` is high:

* No target bank is inside the window of a command handshaken earlier
  (section 4.1).
* The rank is in the ACTIVE or SETTLING state (section 7).
* For a rank in per-bank refresh mode, a REFsb or RFMsb is never presented
  while another set of the same rank is inside a REFsb, REFab, RFMsb or RFMab
  window, and an RFMab is never presented. A REFab is presented in per-bank
  mode only as the start refresh of a conservative start (section 7.2).
* From a conservative start of a rank until its start refresh is handshaken,
  no REFsb of the rank is presented.
* Within one rank at most one refresh command is outstanding: a refresh
  candidate is not presented again before its issue has been accounted.

A command is issued at most once. The engine never presents a request whose
deadline class it has not earned (section 6), so a request is urgent only when
the scheduler has withheld the work it belongs to.

4. Blocked mask
===============

``blocked`` is a registered 128-bit mask. The scheduler must not issue an ACT
to a bank whose bit is high in that cycle. A bit is high for any of the
following causes.

========================  ===================================================================
Cause                     Bank blocked
========================  ===================================================================
Timed window              from the cycle after the handshake through the end of the window
Ceiling                   RAA count (plus a reserved VRR) at or above RAA_MMT
Tracker hold              bank with a mitigation still pending when its next period ends
Forced drain              banks of a forced refresh until its handshake
Rank state                every bank of a rank that is not ACTIVE (section 7)
Reset                     every bank from the edge sampling ``rst_n`` low until reset ends
========================  ===================================================================

4.1 Timed windows
-----------------

For a command handshaken in cycle *t* with window *W*, the target banks are
blocked in cycles *t* + 1 through *t* + *W* - 1, and an ACT to them is legal
again in cycle *t* + *W*. Cycle *t* itself is covered by the scheduler's rule
that the target banks are closed. *W* is taken from the rank's active
configuration in the handshake cycle, so a later register write does not
change a window that is already open. A new window on a bank replaces the
remaining part of an older one only if it ends later.

4.2 Ceiling
-----------

A bank whose RAA count reaches RAA_MMT through an ACT in cycle *t* is blocked
from cycle *t* + 1. Section 5 gives the count. A bank stays blocked while its
count is at or above RAA_MMT, so a commit that lowers RAA_MMT below a live
count blocks that bank from the second cycle in which the active set shows the
new value. In the first such cycle the mask still follows the old value.

4.3 Forced drain
----------------

When a rank is forced (section 6.3), the banks of its forced refresh are
blocked from the cycle after the refresh becomes forced until the window of
its handshake takes over. In all-bank mode these are all 32 banks of the rank,
in per-bank mode the 8 banks of the chosen set. After a refresh handshake in
cycle *h* the rank's next refresh candidate is shown from *h* + 2, so a rank
that stays forced drains its next set from *h* + 3. The start refresh of a
conservative start (section 7.2) is a REFab in either mode and drains all 32
banks. Outside that start, and once every window opened in all-bank mode has
ended, a rank in per-bank mode has at most one set draining and at most one
other set in a window, so at least 16 of its banks stay usable whatever the
refresh state. From a conservative start until the window of the start
refresh ends, every bank of the rank can be blocked, as it was in OPENING.
The mask shows a drain from the cycle after the one in which it is formed, so
after a commit load in cycle *L* it shows in cycle *L* + 1 the drain of the
old set, all 32 banks of a rank forced in all-bank mode.

5. ACT monitor and activation accounting
========================================

5.1 ACT lane rules
------------------

Each lane carries at most one ACT per cycle. A legal schedule obeys these
rules:

* At most one ACT per rank per cycle. DDR5 tRRD_S is 8 nCK, which is at least
  one controller cycle at every speed up to DDR5-7680.
* Two ACTs to one bank are at least TRK_ACT_SPACING cycles apart. DDR5 tRC is
  about 22 cycles, so legal traffic always meets this.
* No ACT to a bank that is blocked in that cycle.
* No ACT to a rank that is DISABLED or in SELF_REFRESH.

An ACT that breaks a rule is still counted exactly. Each rule is checked on its
own, so one ACT can raise several errors (section 9). For two ACTs to one rank
in one cycle the error is charged to lane 1. For two ACTs to one bank in one
cycle the spacing error is charged to lane 1 as well. ``pending_banks`` and the
lanes are sampled every cycle; ``pending_banks`` is registered on entry and
only steers the pull-in, the per-bank set choice and the per-bank
postponement (sections 6.3 and 6.4).

5.2 RAA counters
----------------

Every bank has one RAA counter of 10 bits that saturates at 1,023 and never
goes below zero. Let *A(t)* be the number of ACTs to the bank on both lanes in
cycle *t*, *V(t)* one if a VRR to the bank was handshaken in cycle *t* - 1,
and *D(t)* the decrement of a REF or RFM covering the bank handshaken in cycle
*t* - 1 (REF_DEC or RFM_DEC of the rank's active set). Then

    count(t + 1) = min(1023, max(0, count(t) - D(t)) + A(t) + V(t))

so a decrement applies before the increments of the same cycle. The count of
cycle *t* + 1 decides the ceiling block in cycle *t* + 1 (section 4.2).

While a rank is DISABLED or OPENING every count of the rank is held at the
rank's RAA_MMT. A rank therefore starts with every bank at the ceiling, and
its first commands are a forced refresh and RFMs. Counts are kept across
self-refresh.

5.3 RFM requests
----------------

A bank whose count is at or above RAA_IMT needs RFM. The rank's RFM candidate
is an RFMsb for a set that contains such a bank, or, when RFM_ALL_BANK is set
(legal only in all-bank refresh mode), an RFMab. One command lowers every bank
it covers, so it clears several requests at once. The candidate is class 1 if
no covered bank is at or above RAA_MMT and class 2 otherwise. A set with a bank
at the ceiling is chosen before a set without one.

In the tracker build a bank also needs RFM while its count is at or above
max(0, *M* - 3), where *M* is the lower of the RAA_MMT of the active set and
that of the shadow set. This is the count from which
``vrr_ok`` is low with no VRR of the bank in flight (section 5.4), so a held
bank whose VRR waits for ``vrr_ok`` always has an RFM request. The candidate
of cycle *t* compares the counts of cycle *t* with RAA_IMT of cycle *t* - 1 in
the base build, and with the lower of RAA_IMT and this value, both of cycle
*t* - 2, in the tracker build. For its class and the choice of a set with a
bank at the ceiling it compares them with RAA_MMT of cycle *t* - 1. A count
falls only by a
decrement, so with RFM_DEC = 0 such a bank waits for a refresh, and with
REF_DEC = 0 as well it stays at its count and blocked.

Nothing raises a count that is at or above both the RAA_MMT in force in this
cycle and the one in force in the previous cycle, except an ACT that breaks the
lane rules. The previous cycle
matters only after a commit that lowers RAA_MMT, because the block from the new
value reaches the mask one cycle after the load. This is the invariant that the ceiling assertion
checks.

5.4 VRR reservation (tracker build)
-----------------------------------

While a VRR to a bank is in the output register, one count of that bank is
reserved: the bank is blocked if count + 1 is at or above RAA_MMT. The
reservation is released when the VRR is counted or replaced.

``vrr_ok`` of a bank is a register. It is high in cycle *t* + 1 if and only
if, in cycle *t*, the rank is neither DISABLED nor OPENING and

    count + *P* + 3 < min(RAA_MMT of the active set, RAA_MMT of the shadow set)

where *P* is the number of VRRs to the bank handshaken in cycle *t* - 1 (not
yet counted) plus the reservation. A VRR candidate of the bank is eligible only
while ``vrr_ok`` is high. In addition, no VRR candidate of any rank is shown
in a cycle whose shadow RAA_MMT differs from the one of the previous cycle.

The check is made one cycle before the candidate is shown, so it covers what
that cycle can add to count + *P*: one legal ACT (TRK_ACT_SPACING) and one VRR
to the bank loaded into the output register. A VRR handshaken in cycle *t* was
already counted as the reservation. In the cycle in which the candidate is
shown, count + *P* + 1 is therefore below both RAA_MMTs of that cycle (the
active one can only change to the shadow one of the check, and the shadow one
is unchanged, as given below). The VRR reaches the output register two cycles
later and the mask one cycle after that. The remaining one leaves room for a
legal ACT before that, which TRK_ACT_SPACING limits to one ACT over the four
cycles from the check to the cycle before the reservation reaches the mask. So a waiting VRR can never push a count past the
ceiling.

The shadow value is needed because a commit can load in the cycle in which the
candidate is shown or in the next one, before the VRR reaches the output
register. Such a load installs the shadow set of the cycle in which the
candidate is shown, because a register write completes at most every other
cycle and a shadow write is refused while a commit is pending. That shadow set
is the one of the check, because no candidate is shown in a cycle whose shadow
RAA_MMT has just changed. Without that rule a shadow write completing in cycle
*t* and a commit write completing two cycles later, which loads in its own
cycle, would install a lower RAA_MMT than the check used. Once the VRR is in
the output register the rank cannot load again until the VRR has been counted
(section 8.1), so the RAA_MMT in force when the VRR is counted is never below
the one that made it eligible.

6. Refresh credit and deadline classes
======================================

6.1 Slots and the interval accumulator
--------------------------------------

Refresh credit is counted in slots. A slot is one set refresh, a quarter of a
round. A REFsb consumes one slot and a REFab four, in either mode.

Each rank has a phase accumulator in units of 1x cycles with 8 fractional
bits. In every cycle in which the rank is ACTIVE or SETTLING it adds 4.0 at 1x
or 8.0 at 2x. When the sum reaches the TREFI in force (below), that TREFI is
subtracted and one slot is earned. Because TREFI is at least 128.0, at most one
slot is earned per cycle.
The rate applied in cycle *t* is ``rate_2x`` sampled in cycle *t* - 1 (the
input is registered on entry). The elapsed fraction of the interval is kept
across a rate change, so a switch at any cycle neither loses nor gains credit
and the long-run average is exact. The accumulator starts at zero when a rank
leaves OPENING and is kept across self-refresh.

The TREFI that the accumulator is compared with is the TREFI in force. A
commit load in cycle *L* (section 8.1) starts a hold that lasts from cycle
*L* + 1 through cycle *L* + *H*, where *H* = *W* + 384, *W* is the widest
window of the set that the load replaced (the largest of its TRFC_AB, TRFC_SB,
TRFM_AB, TRFM_SB and TVRR) and 384 cycles are the urgent budget of section
8.3. A load during a hold ends it at the later of its own end and *L* + *H*.
During a hold the TREFI in force is the larger of the active TREFI and the
largest TREFI that a load has replaced since the hold began; outside a hold it
is the active TREFI. A rank that is DISABLED or OPENING has no hold. A window
opened under a replaced set ends within *W* cycles of the load, so a refresh
that it holds back, with its urgent budget, is paid at a rate that the
replaced set's refresh rule allows. A commit that raises TREFI thus takes
effect from cycle *L* + 1, and one that lowers it at the end of the hold.

If the accumulator is at or above the TREFI in force in a cycle in which the
rank is ACTIVE or SETTLING, which only a hold that ends above a lower TREFI
leaves, the rank earns one slot in that cycle and the accumulator restarts
from zero. The elapsed fraction of the replaced interval was below one slot,
so no credit is lost, and a hold gains the rank at most one slot.

6.2 Balance and limits
----------------------

The signed balance ``owed`` is slots earned minus slots issued. Positive means
postponed, negative means pulled in. A slot earned in cycle *t* and the slots
of a refresh handshaken in cycle *t* - 1 both apply at the end of cycle *t*.

The hard limits are ``owed`` <= 4 * POSTPONE_MAX and ``owed`` >= -4 *
PULLIN_MAX. The age of a set is the number of slots earned since the last
refresh that covered it (a REFab covers every set). Precisely, if a refresh
covering the set is handshaken in cycle *t* - 1, age(*t* + 1) = earn(*t*);
otherwise age(*t* + 1) = age(*t*) + earn(*t*). The gap limit is age <= 4 *
(POSTPONE_MAX + 1). The gap limit bounds the time between two refreshes of a
set, including after a pull-in, to POSTPONE_MAX + 1 refresh intervals at the
rates in force.

PULLIN_MAX is at least 1 because a forced REFab or a settling round can take
``owed`` from 1 down to -3.

If ``owed`` passes its upper limit or an age passes the gap limit, counting
goes on (credit is never lost) and LATE_REFRESH is raised for the rank. It is
raised in the first cycle in which the balance or an age of that cycle is above
the limit of the rank's active set in that cycle, and it shows in ERR_STATUS
from the next cycle (section 9). It is raised again only after the rank has
been within its limits. With a scheduler that keeps the port rules and a legal
configuration (the refresh rule of section 8.3) this happens only after a
commit that lowers POSTPONE_MAX below the balance or an age of a rank, or after
the slot that the end of a hold can add (section 6.1). Counting stops only at
the bounds of its registers: the balance stays within -128 to 127, the range of
RANK_STATUS.OWED, and each age at or below 127. A scheduler that keeps the port
rules never brings a rank to 127 under the refresh rule (section 8.3). One that
breaks the urgent rule (URGENT_LATE, section 9) for long enough can: the
balance and the ages then stay at 127, and a slot earned there is lost.

A commit that lowers POSTPONE_MAX loads into the rank in a cycle *L* under
the rules of section 8.1, for example while the output register holds a
waiting request of another rank. The limits and the refresh candidate's class
of the new set apply from cycle *L* + 1. Because FORCE_LEVEL is at most
4 * POSTPONE_MAX - 4, a balance above the new limit is also above the new
FORCE_LEVEL, and an age above the new gap limit is above 4 * POSTPONE_MAX. The
rank's refresh candidate is therefore class 3
from cycle *L* + 1, and it is loaded into the output register from cycle *L* +
2 on (section 8.1). It is a REFab in all-bank mode, and in per-bank mode the
REFsb of the set with the largest age, because the round is empty at the load.
LATE_REFRESH is raised in cycle *L* + 1, shows in ERR_STATUS from cycle *L* + 2
and on ``irq`` from cycle *L* + 3 when enabled. The forced refresh replaces a
waiting class 0 or class 1 request of any rank (section 6.5) and stays forced
while a class-3 condition of section 6.3 holds. A commit that lowers
POSTPONE_MAX without passing the balance or an age raises no error. A commit
that lowers PULLIN_MAX below a pulled-in balance raises no error either, and
the rank pulls in no further until the balance is back within the new limit.
The balance passes below -4 * PULLIN_MAX only through a refresh forced by an
age of 4 * POSTPONE_MAX or more (section 6.3), because there the gap limit
takes precedence, and in per-bank mode through the settling refreshes that
complete the round such a REFsb began (section 7.3). This raises no error.

The DRAM's balance and ages keep growing through a reset of the engine alone.
Before the reset a set's age can be FORCE_LEVEL + 4 slots and the balance
FORCE_LEVEL, each plus the urgent wait of a forced refresh, and the
conservative start after OPENING (section 7.2) restarts from these values.
The outage from the reset to the end of OPENING, plus the urgent wait of a
refresh forced before it and of one forced after it, must therefore stay
within 4 * (POSTPONE_MAX + 1) - (FORCE_LEVEL + 4) slots, which equals the
balance's margin of 4 * POSTPONE_MAX - FORCE_LEVEL. This is the integrator's
limit. At the reset values the margin is 4 slots and the two urgent waits
(384 cycles each, section 8.3) take 768 cycles, so the outage may last 2,808
cycles at 1x and 1,104 at 2x, less if a forced refresh was waiting at the
reset.
A longer outage can pass the DRAM's postponement and gap limits without an
error.

6.3 Deadline classes
--------------------

Each rank's refresh candidate has one of four classes. The table gives the
all-bank (AB) and per-bank (PB) conditions.

=====  ===========  =======================================================================  ============
Class  Name         Condition                                                                req_urgent
=====  ===========  =======================================================================  ============
3      forced       ``owed`` >= FORCE_LEVEL, or any age >= FORCE_LEVEL + 4 and ``owed`` -    1
                    *n* >= -4 * PULLIN_MAX, or any age >= 4 * POSTPONE_MAX, or SETTLING
                    with work left (section 7.3), or the start refresh of a conservative
                    start not yet handshaken (section 7.2)
1      due          AB: ``owed`` >= 4. PB: ``owed`` >= DUE_LEVEL, or ``owed`` >= 1 and a      0
                    set not yet refreshed this round has no bank pending, or any age >=
                    FORCE_LEVEL and ``owed`` - *n* >= -4 * PULLIN_MAX (*n* as below)
0      pull-in      AB: no bank of the rank pending and ``owed`` - 4 >= -4 * PULLIN_MAX.      0
                    PB: the chosen set has no bank pending and ``owed`` - *n* >= -4 *
                    PULLIN_MAX
=====  ===========  =======================================================================  ============

In the table *n* is 4 in all-bank mode and, in per-bank mode, the number of
sets not yet refreshed this round. A set whose age reaches FORCE_LEVEL + 4
forces the rank only where the refreshes left in the round keep the balance
within the pull-in limit, as a due or pull-in refresh does, and otherwise
from the age 4 * POSTPONE_MAX, four slots before the gap limit, whatever the
balance (section 6.2).

The per-bank due level is DUE_LEVEL = max(1, FORCE_LEVEL - 4). Below it a
rank with postponed credit waits for a set with nothing pending, and only as
credit runs out does it refresh a set with pending banks (section 6.4). A set
whose age reaches FORCE_LEVEL, four slots below the age at which the rank is
forced, makes the rank due whatever the pending banks, and at any balance that
leaves the rest of the round within the pull-in limit. A scheduler that
accepts class-1 requests therefore meets a refresh forced by age only where
the pull-in limit holds the due REFsb back. The pending terms of the
table are taken as section 6.4 states.

Class 2 belongs to RFM for a bank at the ceiling and to VRR of a held bank.
FORCE_LEVEL is at most 4 * POSTPONE_MAX - 4, so a forced refresh always has at
least one full round interval (4 slots) before a hard limit. A candidate is
forced while its condition holds. A commit or an aborted settle can end that
before a handshake, and a waiting request that has turned urgent stays urgent.

6.4 Per-bank round
------------------

In per-bank mode each round refreshes every set exactly once, in any order.
The round ends when all four sets are done, and this is the rank's round
boundary. A REFab completes a round at once. The engine's round (shown in
RANK_STATUS.ROUND_DONE) is updated by every REFsb and REFab handshake of the
rank in either mode, is emptied while the rank is DISABLED or OPENING, and is
otherwise kept, also across self-refresh and commits. ROUND_DONE shows a
handshake of cycle *h* from cycle *h* + 2, as OWED does.

A set is pending when any of its 8 banks is high in ``pending_banks``. The set
choice and the pending terms of section 6.3 in cycle *t* use
``pending_banks`` of cycle *t* - 2. Among the sets not yet done, a class 0 or
class 1 candidate takes the set with the fewest pending banks, with a rotating
tie break, so a set with no pending bank is taken whenever one is left. Below
DUE_LEVEL the class-1 candidate exists only while such a set is left, so a due
REFsb is postponed while every open set has work pending. At or above
DUE_LEVEL it goes to the open set with the fewest pending banks. A class-1
candidate of a rank with an age at or above FORCE_LEVEL takes the open set
with the largest age instead, as a forced one does, and does not drain it.

A forced rank takes the not-yet-done set with the largest age (rotating tie
break), keeps that choice until it is issued, and drains it (section 4.3). A
set kept in this way stays the choice of a class-1 candidate of the rank until
it is issued. The
set with the largest age is always one not yet done in the current round,
because every done set was refreshed after every set that is still open.

From a conservative start until its start refresh is handshaken, the rank's
candidate is that REFab (section 7.2) whatever the refresh mode.

6.5 Arbitration
---------------

Candidates come from three sources per rank: refresh, RFM and VRR. A
candidate is eligible only if none of its banks is inside a timed window, in
the output register, or handshaken in the previous cycle, and only if its rank
is ACTIVE. A refresh candidate is also eligible in SETTLING while ``owed`` > 0
or the round is not empty (section 7.3), so no refresh is loaded for a rank
that is settled in that cycle. An RFM candidate is not eligible in a cycle
in which its rank meets a class-3 condition of section 6.3, whether or not
the refresh candidate is shown. A candidate eligible in cycle *t* can be
loaded into the output register at the end of cycle *t* + 1 and presented
from *t* + 2. The balance and ages show a handshake of cycle *h* from *h* +
2, so a rank forced before a refresh handshake stays so through *h* + 1, and
no RFM of the rank is selected before its next refresh candidate is shown. A
forced refresh therefore waits only for the windows of RFMs that were eligible
before the rank was forced, and in per-bank mode for at most one. The engine
presents the eligible
candidate of the highest class. Within a class, refresh goes to the rank with
the largest ``owed`` and other sources take turns. The order within a class is
otherwise free and is not checked by the testbench.

* A class-3 candidate reserves its banks: no other command to any of them is
  selected until it has been issued.
* A class-2 or class-3 candidate replaces a waiting request of class 0 or 1,
  even when the two share banks. If the waiting request is handshaken in the
  cycle in which the replacement would load, the replacement is dropped and
  chosen again from the new state.
* A waiting request turns urgent when its source presents the same command at
  class 2 or 3, or when its rank starts SETTLING.

6.6 Urgent budget
-----------------

The worst urgent demand fits one acceptance per T_URGENT_MAX cycles. At 2x in
per-bank mode with TREFI = 3,744, each rank earns one slot per 468 cycles, so
four forced ranks need one REFsb per 117 cycles. The scheduler accepts an
urgent request within 48 cycles, so at least two urgent commands are served in
that time. A class-2 RFM exists only for a bank at the ceiling, which is
blocked and gains no further ACTs until it is served, and RFMsb covers 8 banks,
so class-2 demand is bounded by the number of sets (16) per ceiling episode.
Class 3 is served ahead of class 2, and the 4-slot margin below the hard limit
(1,872 cycles at 2x) covers 16 class-2 commands and 4 class-3 commands at 48
cycles each (960 cycles) with room to spare.

6.7 DRAM round
--------------

The DRAM keeps, per rank, the sets refreshed by REFsb since its round began.
The rank checker of the testbench holds every handshake to the following
rules, and the engine never breaks them.

=========================================================  ======================================================
Event at the DRAM                                          Effect on the DRAM's round
=========================================================  ======================================================
REFsb to a set not in the round                            the set is added, and the round ends (empty) when all
                                                           four sets are in it
REFsb to a set already in the round                        error
REFab                                                      every set is refreshed and the round ends, whatever
                                                           it holds
RFMab, RFMsb, VRR                                          no effect
Mode commit, self-refresh entry and exit, reset of the     the round is kept
engine alone
=========================================================  ======================================================

The engine's round (section 6.4) equals the DRAM's in every cycle, except from
a reset of the engine or the rank's enable until its start refresh is
handshaken. Both follow the
same handshakes by the same rules, and a REFsb is presented only for a set not
in the engine's round. The rules are met in the following cases as well.

* At a conservative start the engine's round is empty and the DRAM's is
  unknown. No REFsb is presented until the start REFab, which ends the DRAM's
  round, so both are empty after it (section 7.2). This covers a reset of the
  engine alone.
* A rank is settled only with its round empty (section 7.3), so the DRAM enters
  self-refresh with an empty round and both rounds are empty at the exit. A
  rank that entered SELF_REFRESH from DISABLED leaves it through OPENING and
  makes a conservative start.
* A commit loads only at a round boundary, and no refresh or RFM command of
  the rank formed under the old set is loaded into the output register after
  the load (section 8.1). A mode change therefore meets an empty round in the
  engine and in the DRAM, and every refresh command is of the mode in which it
  is issued.

7. Rank life cycle
==================

7.1 States
----------

Each rank is in one of the following states, shown in RANK_STATUS.STATE.

======  ============  =================================================================================
Code    State         Behaviour
======  ============  =================================================================================
0       DISABLED      no credit (balance, ages and accumulator cleared, OWED reads 0), no commands,
                      all banks blocked, ``sr_ack`` follows the synchronized ``sr_req``
1       OPENING       all banks blocked for *L* cycles, *L* the longest of the rank's five windows
2       ACTIVE        normal operation
3       SETTLING      all banks blocked, forced refresh until settled (section 7.3)
4       SELF_REFRESH  ``sr_ack`` high, no credit, no commands, all banks blocked
======  ============  =================================================================================

7.2 Enable and conservative start
---------------------------------

After reset every rank is DISABLED. A DISABLED rank loads the shadow
configuration in every cycle, so an enable uses the set last written. Setting a
RANK_EN bit moves the rank to OPENING, or to SELF_REFRESH if its ``sr_ack`` is
high at that moment (the DRAM is already in self-refresh after an engine-only
reset). OPENING lasts exactly *L* cycles and then the rank is ACTIVE with the
conservative start: ``owed`` = FORCE_LEVEL, every age = FORCE_LEVEL + 4, the
accumulator at zero, the round empty, and every RAA count at RAA_MMT. A reset
of the engine alone, with the scheduler and DRAM running, loses no protection
while the outage stays within the integrator's limit of section 6.2.

At a conservative start the DRAM's round (section 6.7) is unknown, so the
rank's first refresh, the start refresh, is a REFab in either refresh mode. It
is class 3 from the start until its handshake, whatever the balance and a
commit in between, and it drains all 32 banks of the rank (section 4.3). It
consumes 4 slots like every REFab and ends whatever round the DRAM holds, and
the engine's round is empty after it. Until it is handshaken no REFsb of the
rank is presented. Every rank leaving OPENING makes a conservative start,
including a rank that entered SELF_REFRESH from DISABLED.

Clearing a RANK_EN bit of an ACTIVE rank starts SETTLING, after which the rank
is DISABLED. Setting the bit again while the rank settles returns it to ACTIVE
with its balance. Clearing it in OPENING disables the rank at once. Clearing
it in SELF_REFRESH takes effect when ``sr_req`` falls, and the value of the
bit at that time decides. A RANK_EN write with access phase *w*
changes the rank's state from cycle *w* + 2.

7.3 Self-refresh
----------------

The power manager raises ``sr_req``. The engine sees it two cycles later
through the synchronizer. An ACTIVE rank starts SETTLING when it sees
``sr_req`` high, provided it has issued at least 4 slots of refresh (counted,
like the balance, from the second cycle after each handshake) since it last
left SELF_REFRESH or OPENING. Until then the request waits and the rank
stays ACTIVE.

In SETTLING the rank's RFM and VRR candidates are ignored, a request of the
rank waiting at the port turns urgent, and the refresh candidate is class 3
while ``owed`` > 0 or the round is not empty. The rank is
settled when ``owed`` <= 0, the round is empty, no request of the rank is in
the output register or was handshaken in the previous cycle, and no window of
the rank is open. Then the rank enters SELF_REFRESH and ``sr_ack`` rises in
the next cycle. A SETTLING rank with ``owed`` <= 0 and an empty round has no
refresh candidate, and FORCED reads 0, whatever its ages. If ``sr_req`` is seen low before that, the entry is aborted
and the rank returns to ACTIVE with its balance as it stands. A forced refresh
in progress when ``sr_req`` rises continues as part of settling.

When ``sr_req`` is seen low in SELF_REFRESH, ``sr_ack`` falls in the next
cycle and the rank is ACTIVE with its phase, balance and ages kept, or OPENING
if it entered self-refresh from DISABLED.

7.4 Reset
---------

From the first clock edge that samples ``rst_n`` low until reset ends,
``sr_ack`` is low and every ``blocked`` bit is high. ``req_valid``,
``pready`` and ``irq`` are low whenever ``rst_n`` is low. In the first cycle after reset ``pready`` is
still low, so an APB access in that cycle gets one wait state. Every register
returns to its reset value and every rank to DISABLED. RAM contents are not
reset; the tracker marks every table empty instead. The block has one clock
domain, so there is no partial reset.

8. Registers
============

8.1 Access rules
----------------

The APB4 slave has no wait states except in the first cycle after reset. Read
data is sampled in the setup phase. Writes take effect at the end of the
access phase. Byte lanes without a strobe keep their old value, and range
checks apply to the merged word. ``pprot`` is ignored. A write is refused with
PSLVERR and changes nothing when:

* the address is not in the map or not word aligned (also for reads),
* the register is read-only,
* it is a shadow register and any rank has a commit pending,
* the merged value is outside a field's legal range.

Shadow registers (type S) are written into the shadow set. Writing 1 to
CTRL.COMMIT asks every rank that is not DISABLED to load the shadow set into
its active copy. A rank loads in the first cycle in which it is in
SELF_REFRESH, or its round is empty, no request of the rank is in the output
register and none was handshaken in the previous cycle. A commit request and a
round boundary in the same cycle load at that boundary. The new set governs
windows from the next handshake, the refresh candidate's class from the cycle
after the load and the RFM candidate's class from the second cycle after it.
No REF or RFM command of the rank is loaded into the output register
in the load cycle or in the cycle after it, because the arbiter's pick in
those cycles was formed under the old set. A VRR may still be loaded (section
11.8). The engine may hold back the rank's REF and RFM commands in the same
way in a cycle in which a commit is requested or pending and the rank meets
the load condition but the load does not happen. A DISABLED rank follows
the shadow set in every cycle. Types RW and W1C act at once.

8.2 Register map
----------------

The map is given below. Offsets are byte addresses, *r* is the rank (0 to 3).

===============  ==============  ====  ==========================================
Offset           Name            Type  Content
===============  ==============  ====  ==========================================
0x000            CTRL            RW    commit request and commit status
0x004            RANK_EN         RW    rank enables
0x008            IRQ_EN          RW    interrupt enable per error
0x00C            ERR_STATUS      W1C   sticky errors
0x010            TREFI           S     refresh interval at 1x
0x014            TRFC            S     refresh windows
0x018            TRFM            S     RFM windows
0x01C            TVRR            S     VRR window
0x020            CREDIT          S     postponement and pull-in limits
0x024            MODE            S     refresh and RFM modes, tracker enable
0x028            RAA_TH          S     RAA thresholds
0x02C            RAA_DEC         S     RAA decrements
0x030            TRK_CFG         S     tracker period, blast radius and gap
0x034            ROW_MAX         S     highest row address
0x040 + 4 * e    ERR_CAPTURE_e   RO    first offender of error *e* (0 to 5)
0x0F8            BUILD           RO    build options
0x0FC            ID              RO    block identifier
0x100 + 32 * r   RANK_STATUS_r   RO    rank state, balance and round
0x104 + 32 * r   REF_COUNT_r     RO    REFab and REFsb issued
0x108 + 32 * r   RFM_COUNT_r     RO    RFMab and RFMsb issued
0x10C + 32 * r   VRR_COUNT_r     RO    VRR issued
===============  ==============  ====  ==========================================

8.3 Fields
----------

The fields of every register are listed below. Bits not listed read as zero
and ignore writes.

==============  =======  ==============  ============  =====================================================
Register        Bits     Field           Reset         Legal range and meaning
==============  =======  ==============  ============  =====================================================
CTRL            0        COMMIT          0             write 1 to request a commit, reads 0
CTRL            7:4      COMMIT_PENDING  0             read only, per rank
RANK_EN         3:0      EN              0             per rank
IRQ_EN          5:0      EN              0             per error bit of ERR_STATUS
ERR_STATUS      5:0      ERR             0             sticky, write 1 to clear (section 9)
TREFI           23:0     TREFI           0x0EA000      16.8 fixed point cycles at 1x, refresh rule below
TRFC            9:0      TRFC_AB         168           window of REFab, >= 2
TRFC            25:16    TRFC_SB         63            window of REFsb, >= 2
TRFM            9:0      TRFM_AB         168           window of RFMab, >= 2
TRFM            25:16    TRFM_SB         63            window of RFMsb, >= 2
TVRR            9:0      TVRR            23            window of VRR, >= 2
CREDIT          2:0      POSTPONE_MAX    4             rounds, 2 to 4
CREDIT          6:4      PULLIN_MAX      4             rounds, 1 to 4
CREDIT          12:8     FORCE_LEVEL     12            slots, 1 to 4 * POSTPONE_MAX - 4
MODE            0        REF_PER_BANK    0             0 all-bank (REFab), 1 per-bank (REFsb)
MODE            1        RFM_ALL_BANK    0             1 RFMab, 0 RFMsb. 1 is illegal with REF_PER_BANK = 1
MODE            2        TRK_EN          0             tracker on. 1 is illegal in the base build
RAA_TH          9:0      RAA_IMT         64            management threshold, >= 1
RAA_TH          25:16    RAA_MMT         192           ceiling, > RAA_IMT
RAA_DEC         9:0      REF_DEC         64            decrement of REFab and REFsb
RAA_DEC         25:16    RFM_DEC         64            decrement of RFMab and RFMsb
TRK_CFG         9:0      TRK_PERIOD      64            activations per period, >= 16
TRK_CFG         18:16    BLAST_RADIUS    2             victim rows each side, 1 to 4
TRK_CFG         31:24    TRK_GAP         2             lead needed to mitigate, 0 to 255 (section 11.2)
ROW_MAX         17:0     ROW_MAX         0x3FFFF       highest row address, >= 1
ERR_CAPTURE_e   17:0     ROW             0             row of the offending ACT
ERR_CAPTURE_e   22:18    BANK            0             bank of the offending ACT
ERR_CAPTURE_e   24:23    RANK            0             rank of the offender
ERR_CAPTURE_e   25       LANE            0             lane of the offending ACT
BUILD           0        TRACKER         build         1 in the tracker build
ID              31:0     ID              0x43524E31    constant
RANK_STATUS_r   7:0      OWED            0             balance in slots, two's complement
RANK_STATUS_r   11:8     ROUND_DONE      0             sets refreshed in the current round
RANK_STATUS_r   14:12    STATE           0             rank state (section 7.1)
RANK_STATUS_r   15       FORCED          0             refresh candidate is class 3
RANK_STATUS_r   16       COMMIT_PENDING  0             commit requested, not yet loaded
REF_COUNT_r     31:0     COUNT           0             wraps at 2^32
RFM_COUNT_r     31:0     COUNT           0             wraps at 2^32
VRR_COUNT_r     31:0     COUNT           0             wraps at 2^32
==============  =======  ==============  ============  =====================================================

A shadow set must also meet the refresh rule, so that refresh keeps up at 2x,
where four slots take TREFI / 2 cycles. With TREFI taken as an integer in units
of 1/256 cycle and *W* the largest of TRFC_AB, TRFM_AB, TRFM_SB and TVRR, a set
is legal only if

    TREFI >= 512 * (*W* + 384)

and, with REF_PER_BANK = 1, also

    TREFI >= 512 * (4 * TRFC_SB + 1536)

The 384 cycles are the urgent budget of section 6.6 for one refresh command,
one acceptance of T_URGENT_MAX cycles for a class-3 and for a class-2 command of
each of the four ranks. A forced refresh, after the windows that can hold it
back (section 6.5), thus fits in four slots, and four REFsb windows fit in
their four slots, each with that budget. With the reset windows TREFI must be
at least 0x045000 (1,104.0) in all-bank mode and 0x0DF800 (3,576.0) in per-bank mode, and the
reset set meets the rule. A write to TREFI, TRFC, TRFM, TVRR or MODE is refused
with PSLVERR and changes nothing if the shadow set with its merged value would
break the rule (section 8.1). To lower TREFI, software writes the windows first,
and to raise a window or set REF_PER_BANK it writes TREFI first. Under the rule
the balance stays far inside the range of RANK_STATUS.OWED, also across
commits: the hold of section 6.1 pays every refresh that windows of a replaced
set hold back at the rate of that set, and each load adds at most one slot
early.

The outcome of a transfer (refusal and read data) is decided in its setup
phase. A commit write counts in its own cycle, so a rank already at its
boundary loads at once and never shows COMMIT_PENDING. A rank that becomes
DISABLED drops its pending bit. REF_COUNT, RFM_COUNT and VRR_COUNT show a
handshake of cycle *h* from cycle *h* + 2. ``prdata`` is zero outside a read
access phase, after PSLVERR and from the first clock edge that samples
``rst_n`` low (section 7.4).

For LATE_REFRESH and URGENT_LATE only the RANK field is captured (the
lowest-numbered rank when several ranks raise LATE_REFRESH together), and for
URGENT_LATE the command code is placed in ROW bits 2:0. A write of CTRL with
COMMIT = 1 while a commit is pending is accepted and has no further effect.

9. Errors and interrupt
=======================

Errors are sticky bits in ERR_STATUS. The ACT lanes are registered on entry
for the checks, so an ACT in cycle *t* that breaks a rule raises its error in
cycle *t* + 1, the ERR_STATUS bit shows from cycle *t* + 2 and ``irq`` from
cycle *t* + 3. An error is captured into its
ERR_CAPTURE register when it is raised while its status bit is clear, so the
capture holds the first offender since the last clear. If both lanes raise the
same error in one cycle, lane 0 is captured. A status bit that is cleared and
raised in the same cycle stays set and takes the new capture. ``irq`` is a
register that is high while any bit of ERR_STATUS AND IRQ_EN is set, one cycle
after the status changes.

====  ==============  ===================================================================
Bit   Name            Raised when
====  ==============  ===================================================================
0     ACT_BLOCKED     an ACT hits a bank that ``blocked`` shows high in that cycle
1     ACT_SAME_RANK   two ACTs to one rank in one cycle (charged to lane 1)
2     ACT_SPACING     an ACT to a bank fewer than TRK_ACT_SPACING cycles after the previous
3     ACT_RANK_OFF    an ACT to a rank that is DISABLED or in SELF_REFRESH
4     LATE_REFRESH    a rank's balance or a set's age passes its hard limit (section 6.2)
5     URGENT_LATE     in the cycle after the T_URGENT_MAX-th urgent cycle of a request without
                      handshake, once per request
====  ==============  ===================================================================

10. Ordering where events meet
==============================

The outcome is fixed wherever two events meet on one resource.

=====================================================  ==============================================================
Events in one cycle                                    Outcome
=====================================================  ==============================================================
ACT and decrement on one RAA counter                   decrement first, floored at zero, then the ACT
Slot earned and refresh accounted                      both apply
Rate change and forced refresh                         the new rate is used for the cycle's increment, and the refresh
                                                       is issued as forced
Commit request and round boundary                      the set loads at that boundary
Commit load and a REF or RFM pick of the rank          the pick is not loaded in the load cycle or the next one
Shadow write and a pending commit                      the write is refused with PSLVERR
VRR eligibility and a commit load                      eligibility takes the lower of the active and shadow RAA_MMT
``sr_req`` rise and forced refresh                     the refresh continues as part of settling
``sr_req`` fall before ``sr_ack``                      entry aborted, rank ACTIVE, balance kept
Urgent replacement and handshake of the waiting        the waiting request is issued, the replacement is dropped
request                                                and chosen again
Two windows on one bank                                the bank stays blocked until the later end
ERR_STATUS clear and the same error                    the bit stays set
Mitigation and count normalization (tracker)           both apply in one write
=====================================================  ==============================================================

11. Hot-row tracker (tracker build)
===================================

The tracker build keeps, for every bank of every rank, a table of 16 hot-row
entries. At the end of each period of activations it refreshes the victims of
the row that leads the table, provided that row leads the table minimum by at
least a programmed gap. The configuration fields are TRK_EN, TRK_PERIOD (*T*),
BLAST_RADIUS (*R*), TRK_GAP (*G*) and ROW_MAX of the rank's active set
(section 8.3). While TRK_EN is 0 the rank's tables are empty, no activation is
entered, and the rank has no VRR candidate and no hold.

11.1 Table
----------

Each bank's table holds the following state.

====================  =======  ===================================================
Field                 Width    Meaning
====================  =======  ===================================================
entry *i*.row         18       row of entry *i* (0 to 15)
entry *i*.count       16       count of entry *i*, 0 means the entry is empty
period                10       activations entered since the period last ended,
                               1,023 while a mitigation is deferred (step 3)
tie                   4        entry at which the tie order starts
====================  =======  ===================================================

Every table is empty after reset, while TRK_EN is 0, and in the cycle in which
TRK_EN returns to 1: every count, the period and the tie pointer are zero.

11.2 Update
-----------

Let *m* be the lowest count of a bank's table before an update (0 while any
entry is empty). An activation of row *x* entered into the table (section
11.3) changes it in this order:

1. If a non-empty entry holds *x*, its count rises by one. Otherwise the entry
   with the lowest count (the lowest-numbered one among equals) takes row *x*
   and count *m* + 1.
2. The period rises by one. If it reaches *T* and the bank has no pending
   mitigation (section 11.5), the period ends. The entry with the highest count
   after step 1 is selected, equal counts going to the first entry in the
   order tie, tie + 1, ..., tie + 15 (modulo 16). If its count is *m* + *G* or
   more, the bank is mitigated: the selected row becomes the pending aggressor
   of the bank, its count is set to *m*, the tie pointer moves to the entry
   after it, and the period returns to zero. Otherwise the period is skipped:
   it returns to zero, the counts keep their values of step 1, the tie
   pointer is unchanged and no mitigation is made.
3. If the period reaches *T* while a mitigation is still pending, the bank is
   held (section 11.6), whatever the counts, and the period is set to 1,023.
   The first activation entered after the pending mitigation has been issued
   then ends the period, whatever *T* is by then, and step 2 decides it like
   any other period end, so a deferred mitigation is skipped as well if the
   selected count is below *m* + *G*.
4. If every count is 32,768 or more, 32,768 is subtracted from every count.

The gap is measured from *m*, the count that a mitigation gives the selected
entry, so a bank is mitigated only if the mitigation lowers the selected count
by at least *G*. *G* = 0 mitigates at the end of every period, and so does *G*
= 1, because the updated entry alone reaches *m* + 1. Steps 2 and 4 apply
together when they meet in one update, and the test of step 2 uses the counts
before step 4. A period that a commit has shortened below the current value
ends at the next activation.

11.3 Activations entered
------------------------

Two kinds of activation are entered, one per cycle and rank:

* A lane ACT of cycle *u* to the rank is entered in cycle *u* + 1. If two lanes
  carry an ACT to one rank in one cycle (a lane-rule error), the lower lane is
  entered and the other is not.
* A VRR of the rank handshaken in cycle *t* joins the rank's VRR queue in
  cycle *t* + 1 and is entered from cycle *t* + 2 at the earliest, because the
  scheduler executes it as an activation of ``req_row`` (section 3.1). The
  queue head is entered in a cycle *c* when no lane ACT of the rank was seen in
  cycle *c* - 1, no VRR of the rank is in flight, and no activation of the
  head's bank was entered in cycles *c* - 4 to *c* - 1.

An activation entered in cycle *c* is written in cycle *c* + 4 and is in flight
in cycles *c* + 1 to *c* + 4. A VRR activation in flight is cancelled when a
lane ACT to its bank is entered while it is in flight. It stays at the head of
the queue and is entered again later. Two lane ACTs to one bank closer than
TRK_ACT_SPACING (a lane-rule error) can lose one of the two updates.

The queue holds four VRRs. The rank's VRR candidate is offered only while the
queue holds two or fewer, and at most one VRR of a rank is between candidate
and queue, so the queue never overflows. A rank that sees a lane ACT in
every cycle delays its queue. Its VRRs then wait and its banks end up held,
and once fewer than TRK_ACT_SPACING banks of the rank remain unheld the lanes
leave a free cycle, so the queue always drains.

11.4 Timing
-----------

The cycle of each effect is given below for a lane ACT in cycle *u*. The same
offsets apply from the cycle of entry *c* = *u* + 1 for a VRR activation.

======================================  =======================================
Effect                                  Cycle
======================================  =======================================
activation entered                      *u* + 1
mitigation, skip or hold decided        *u* + 4, from the pending state after
                                        the VRR handshaken in *u* + 3
table written, ``hold_next`` raised     *u* + 5
bank blocked by the hold                *u* + 6
first VRR candidate of a mitigation     *u* + 7 at the earliest
======================================  =======================================

11.5 Victim refresh
-------------------

A mitigation of aggressor row *x* makes the bank's mitigation pending with the
victims *x* - 1, *x* + 1, *x* - 2, *x* + 2, ... up to distance *R*, in that
order, leaving out any row outside 0 to ROW_MAX. A bank has at most one
pending mitigation. Each VRR of the bank handshaken in cycle *t* takes the
first victim left in cycle *t* + 1, and the mitigation stops being pending in
the cycle in which the last one is taken.

The rank's VRR candidate is the first victim left of one pending bank, with
``cmd`` = VRR, ``banks`` one-hot and ``row`` the victim row. Held banks are
chosen before other banks, and among them banks rotate from the bank after the
one of the last VRR taken. The bank of a VRR taken in a cycle is not chosen in
that cycle. A chosen candidate stays until it is issued, until its
bank loses ``vrr_ok`` while the arbiter does not hold it, or until a held bank
appears while the candidate is not for a held bank. So while the arbiter holds
the candidate it changes only to a class-2 candidate, which replaces the
waiting class-1 request (section 6.5). The candidate is class 2 when its bank
is held and class 1 otherwise, and it is shown only while

* TRK_EN is 1 and the rank is ACTIVE,
* ``vrr_ok`` of its bank is high and the shadow RAA_MMT is the one of the
  previous cycle (section 5.4),
* the rank's VRR queue holds two or fewer VRRs.

11.6 Hold
---------

A bank is held from the write of an update whose period reaches *T* while the
bank's mitigation is still pending (step 3 of section 11.2) until the last
victim of that mitigation is taken (section 11.5). ``hold_next`` is the
next-state value: it is high from the cycle of the write to the cycle before
the last victim is taken, and the guard blocks the bank one cycle later. If the
last victim is taken in the cycle of the write the bank is not held.
Because a held bank gets no lane ACTs, the aggressor gains at most one period
beyond its mitigation. TRK_GAP does not enter the hold: a period that ends
while a mitigation is pending always holds the bank.

11.7 Bound and device threshold
-------------------------------

For a row *x* and a victim *v* within *R* of it, the number of activations of
*x* (lane ACTs and VRRs) since the last refresh of *v* never exceeds

    *B* = (*G*\ :sub:`e` + *T*\ :sub:`e` *H*\ :sub:`15`) + (*T* + 2\ *R* + 6) + *G*\ :sub:`e` + *N* / 16

where *T*\ :sub:`e` = *T* + 2\ *R*, *G*\ :sub:`e` is the larger of *G* and
*T*\ :sub:`e`, *H*\ :sub:`15` = 3.318 is the 15th harmonic number, and *N* is
the number of activations of the bank since the later of the table's last
reset and the last normal refresh of *v*. The last term is the growth of the
table minimum. It is not bounded by the table and is removed only by the
normal refresh of the victim. A gap up to *T*\ :sub:`e` leaves *B* as it is
without the gap. At the reset values (*T* = 64, *R* = 2, *G* = 2, so *G*\
:sub:`e` = *T*\ :sub:`e` = 68) *B* = 436 + *N* / 16. The derivation is in
the tracker design note. A device model checks every row pair against *B*, rounded up, with *N*
counted by the model for the bank over the test's run. Over a full 64 ms
window, at one activation per bank every tRC of about 22 cycles, *N* / 16 is
about 87,000, so the tracker does not protect a device whose threshold is
below that against the pattern of the tracker design note.

After a commit that changes *T*, *R* or *G*, *B* is taken with the largest
*T*, the largest *R* and the largest *G* in force since the table's last
reset. A row pair that a raised
*R* or ROW_MAX makes a victim pair is counted from the first cycle in which
the new set is active, and a pair that a lowered *R* or ROW_MAX removes is no
longer checked. A table emptied by TRK_EN (section 11.8) counts as reset.

11.8 Rank state and configuration changes
-----------------------------------------

The tracker state of a rank (tables, pending mitigations, holds, the candidate
register and the VRR queue) is cleared only by reset and by TRK_EN. The rank
state gates only whether the candidate is shown, so every mitigation made
before the rank leaves ACTIVE is completed after it returns. A commit changes
what the tracker decides after the load and never changes a mitigation that
has already been made. A commit that loads in cycle *L* changes the active
set from cycle *L* + 1. A DISABLED rank follows the shadow set (section 8.1),
and each change of its active set has the outcome of a commit.

The outcome of each event is given in the following table. "Kept" means that
the state goes on exactly as in ACTIVE and is served from where it stands once
the rank is ACTIVE again.

=====================  ==============  ===============  ================  =============  ==========================================
Event                  Pending         Hold             VRR candidate     VRR queue      Why the victims are safe
                       mitigation
=====================  ==============  ===============  ================  =============  ==========================================
ACTIVE to SETTLING     kept            kept, the bank   not shown, a VRR  kept, drains   No ACT reaches the rank until it is ACTIVE
(self-refresh entry                    is also blocked  waiting at the    into the       again (section 5.1), so the exposure of a
or RANK_EN cleared)                    by the rank      port turns        table          pending victim does not grow. After the
                                       state            urgent and is                    return the mitigation completes under the
                                                        issued (7.3)                     hold of section 11.6.
SETTLING to ACTIVE     kept            kept             shown again       kept           As above. Nothing was dropped.
(entry aborted)
SELF_REFRESH, then     kept            kept             not shown         kept, drains   No ACT in self-refresh. The device's own
ACTIVE                                                                                   refresh in self-refresh is not counted on,
                                                                                         because a short stay refreshes few rows.
DISABLED and OPENING,  kept while      kept             not shown, and    kept, drains   No ACT reaches a DISABLED or OPENING rank.
then ACTIVE            TRK_EN stays 1                   after the                        The conservative start (section 7.2)
(RANK_EN cleared and                                    conservative                     relies on RFM, which is the device's own
set)                                                    start held back                  mitigation and is not trusted in this
                                                        by ``vrr_ok``                    build, so the mitigation is not dropped.
                                                        until the count
                                                        is RAA_MMT - 4
                                                        or lower (5.4)
TRK_EN cleared         dropped         dropped, the     not shown from    emptied, in    The user has declared the device's own
                       in *L* + 1      bank is no       *L* + 1           flight         mitigation sufficient. RFM accounting
                                       longer blocked                     activations    goes on.
                                       by the hold                        dropped, the
                                       from *L* + 2                       tables empty
TRK_EN set again       none            none             none              empty          The tables start empty, and the bound of
                                                                                         section 11.7 counts from *L* + 1.
Commit changing *T*    kept            kept             unchanged         unchanged      A shortened period ends at the next
                                                                                         activation, and a deferred mitigation is
                                                                                         made by the first activation after the
                                                                                         pending one whatever *T* is (11.2).
Commit changing *G*    kept            kept             unchanged         unchanged      The gap decides only whether a period end
                                                                                         mitigates. A pending mitigation and a hold
                                                                                         do not depend on it, and the bound of
                                                                                         section 11.7 takes the largest *G*.
Commit changing *R*    kept with the   kept             unchanged, its    unchanged      The victims of a mitigation are fixed when
or ROW_MAX             victims fixed                    row stays                        it is made. A row that only the new values
                       when it was                                                       make a victim is covered by the next
                       made                                                              mitigation of its aggressor, and a smaller
                                                                                         set is the user's statement of the device.
=====================  ==============  ===============  ================  =============  ==========================================

The following cycle cases follow from these rules and from sections 11.3 to
11.6. A lane ACT is in cycle *u*, a handshake in cycle *t* and a commit load
in cycle *L*.

1. A VRR handshaken in cycle *t* when the rank is SETTLING from cycle *t* + 1
   (``sr_req`` seen in cycle *t*) takes its victim and joins the queue in
   cycle *t* + 1, as in ACTIVE. The rank cannot settle before cycle *t* + 2
   (section 7.3), and the VRR activation is entered while the rank is
   SETTLING or SELF_REFRESH.
2. A VRR loaded into the output register in the last ACTIVE cycle is shown in
   the first SETTLING cycle, turns urgent and is counted like any other VRR
   at its handshake.
3. A VRR activation entered while the rank is not ACTIVE can end a period. It
   then makes a mitigation or a hold as in ACTIVE, which is served after the
   return.
4. Whether an activation ends the period is decided with *T* of cycle *u* + 2,
   whether that period end mitigates or is skipped (step 2 of section 11.2)
   with *G* of cycle *u* + 3, and the victims of the mitigation it makes use
   *R* and ROW_MAX of cycle *u* + 5, the cycle of the write. So a commit that
   loads in cycle *u* + 2 gives the decision of cycle *u* + 4 the new *G*, and
   one that loads in cycle *u* + 3, the cycle before the decision, or later
   leaves it the old *G*. A commit that loads in cycle *u* + 4, the cycle of
   the decision, gives that mitigation the new *R* and ROW_MAX, and a commit
   that loads in cycle *u* + 5 or later leaves it the old ones.
5. A mitigation that is part-issued when a commit lowers *R* or ROW_MAX still
   issues every victim it was made with, including rows above the new
   ROW_MAX. One made with a smaller *R* is not widened.
6. A commit loads only when no request of the rank is in the output register
   or was handshaken in the previous cycle (section 8.1), so no VRR event of
   the rank meets the change of TRK_EN in cycle *L* + 1. A VRR of the rank
   loaded into the output register in cycle *L* is still issued (section 3.2)
   and is ignored by the tracker when TRK_EN has been cleared. No VRR of the
   rank is loaded from cycle *L* + 1 on, not even one chosen from the
   candidate of cycle *L*, so that VRR is the only one presented after the
   commit.
7. A held bank whose TRK_EN is cleared in cycle *L* + 1 is unblocked from cycle
   *L* + 2 unless another cause of section 4 blocks it.
8. When TRK_EN is set in cycle *L* + 1, a lane ACT of cycle *L* is entered into
   the empty table.
