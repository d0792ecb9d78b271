.. ============================================================================
.. tracker.rst : hot-row tracker design note
.. ============================================================================

==============================
Hot-row tracker design note
==============================

1. Design
=========

The tracker build adds ``crn_hot_row_tracker``, which counts activations per
row in a 16-entry table per bank. At the end of each period it sends
victim-row refreshes (VRR) for the row that leads a bank's table, if that row
leads the table minimum by TRK_GAP or more. Its rules at the ports are
given in section 11 of the interface specification. This note gives the
structure, the timing budget, the memory mapping and the derivation of the
activation bound.

The unit has one table pipeline per rank (``crn_trk_pipe``) and one victim
generator per rank (``crn_vrr_gen``). The ACT lanes are registered on entry.
Each pipeline takes one activation per cycle, a lane ACT or, in a cycle
without one, the head of a four-entry queue of issued VRRs.

2. Pipeline
===========

2.1 Stages
----------

The stages of one rank are listed below, for an activation entered in cycle
*c*.

=====  =======  ================================================================
Stage  Cycle    Work
=====  =======  ================================================================
0      *c*      lane select or queue head, RAM read address, fresh bit
1      *c* + 1  RAM data, row compare, count increments, two levels of the
                minimum and maximum trees
2      *c* + 2  last two tree levels, minimum plus gap, updated entry and its
                new count
3      *c* + 3  new maximum, gap test, mitigation, skip or hold,
                normalization, write word
4      *c* + 4  RAM write, mitigation and hold to the victim generator
=====  =======  ================================================================

The maximum tree works on the counts read. The update raises exactly one
entry by one, so stage 3 finds the new maximum with one comparison between
the old maximum and the updated entry. The tie order enters the trees as a
4-bit key (the entry's distance from the tie pointer, inverted) below the
count. Each minimum node carries the count and the count plus one, so the
miss count needs no adder after the tree. Normalization needs no tree either,
because the minimum is 32,768 or more exactly when every count has its top
bit set, and then clearing the top bits subtracts 32,768.

The gap test of step 2 compares the count of the new maximum with *m* + *G*.
Stage 2 adds *G* to each of the four minimum nodes it receives, in parallel
with the first of its two minimum levels, and the nodes carry the 17-bit sum
to the top as they carry the count plus one. Stage 3 compares the old
maximum and the updated count each with *m* + *G*, in parallel with the
comparison that finds the new maximum, and takes the OR, because the new
maximum is the larger of the two. The mitigate signal so arrives with the
selected entry index, and the path into the count select is not lengthened.

2.2 Hazards
-----------

A lane ACT is written four cycles after it is entered and the next lane ACT to
the same bank is entered at least TRK_ACT_SPACING = 8 cycles later, so lane
updates need neither forwarding nor the RAM bypass. A read and a write of one
word never meet in one cycle: a VRR activation waits until no activation of
its bank is in flight, and a lane ACT to the bank of a VRR activation in
flight cancels that activation, which is retried. The RAM wrapper therefore
has no bypass, which saves a 558-bit register per rank.

2.3 Timing budget
-----------------

The budget per stage at the slow corner (period 2.083 ns) is estimated below
from a 16-bit compare of about 0.55 ns and a 2:1 multiplexer of about 0.1 ns.
These are estimates. No synthesis timing report of the unit exists yet.

=====  ====================================================  ==========
Stage  Longest path                                          Estimate
=====  ====================================================  ==========
1      RAM clock-to-data 0.22 ns, fresh gate, tie distance,  1.8 ns
       two levels of 20-bit compare and select
2      two levels of 16-bit compare and select, entry        1.5 ns
       select (the 17-bit gap add runs beside the first
       level)
3      20-bit compare or 17-bit gap compare, entry decode,   1.3 ns
       count select, 16-input AND, top-bit clear
=====  ====================================================  ==========

3. Memory
=========

Each rank's table is 32 words of 558 bits (16 entries of 18-bit row and
16-bit count, a 10-bit period and a 4-bit tie pointer), 17,856 bits, behind
``crn_ram_1r1w``. The wrapper keeps arrays of up to 4,096 bits in flops and
maps larger arrays of up to 32 words onto 32x46 one-read one-write register
files placed side by side. A table takes 13 macros (598 bits, the last 40
bits unused), and the unit takes 52. The RAM contents are never reset. A
fresh bit per bank, set by reset and while TRK_EN is 0, makes the pipeline
read the word as zero until the bank's first write.

The simulation model of the macro (``crn_fakeregfile_model.sv``) has the
macro's name and pins, so that synthesis maps the wrapper onto the macro. It
must stay out of the synthesis file list. It writes with the bit mask, reads
into a register when read is enabled and returns unknown data otherwise.

4. Activation bound
===================

4.1 Notation
------------

Take one bank with *k* = 16 entries, period *T* and gap *G*. A round is the
run of activations entered between two period ends, each of which mitigates
or skips. A round holds at most *T*\ :sub:`e` = *T* + 2\ *R* activations: *T*
end the period, and if a mitigation is still pending the bank is held, so
only the at most 2\ *R* VRR activations of that mitigation are entered before
the deferred period end. Let *G*\ :sub:`e` be the larger of *G* and *T*\
:sub:`e`. Let *m*\ (*t*) be the table minimum, and define the virtual count
of row *x* as its count if the table holds it and *m*\ (*t*) otherwise.

4.2 Minimum and virtual count
-----------------------------

The minimum never falls. A hit or a miss never lowers it, a mitigation sets an
entry to the minimum read before the update, and normalization shifts every
count and the minimum together, so the argument below works on counts without
normalization. A skip changes no count beyond step 1. Let row *x* be mitigated at time *t*\ :sub:`0`, so its count
becomes *m*\ (*t*\ :sub:`0`). From then on every activation of *x* raises its
virtual count by at least one: a hit adds one, an evicted row was at the
minimum and re-enters at the minimum plus one, and the minimum does not fall.
Hence, for *A*\ :sub:`x` the activations of *x* since *t*\ :sub:`0`,

    *A*\ :sub:`x` <= (virtual count of *x* - *m*\ (*t*)) + (*m*\ (*t*) - *m*\ (*t*\ :sub:`0`)).

The first term is the spread of *x* above the minimum, the second the growth
of the minimum.

4.3 Spread term
---------------

Relative to the minimum, the table is the following game on *k* cups, of
which the lowest is always empty: in every round at most *T*\ :sub:`e` units
are added (an activation adds one to the entry it updates, and a miss adds
one to the entry at the minimum), any rise of the minimum lowers every cup
alike, and at the end of the round the fullest cup is emptied if it holds *G*
or more. The gap is measured from *m*, which is at most the minimum after
step 1, so a skipped round ends with every cup below *G*. Let *S*\ :sub:`j` be
the sum of the *j* fullest cups after a round. The claim is that after every
round

    *S*\ :sub:`j` <= *j* (*G*\ :sub:`e` + *T*\ :sub:`e` (1/(*j*\ +1) + ... + 1/15)).

It holds for the empty table. A skipped round ends with *S*\ :sub:`j` < *j*
*G*, which satisfies it. In a mitigated round the fullest cup holds at least
the mean of the *j* + 1 fullest, so

    *S*\ :sub:`j` (next) <= (*S*\ :sub:`j+1` + *T*\ :sub:`e`) *j* / (*j* + 1),

and the claim for *j* + 1 gives it for *j*. At *j* = 15, *S*\ :sub:`16` =
*S*\ :sub:`15` because the lowest cup is empty, and (15 *G*\ :sub:`e` + *T*\
:sub:`e`) 15/16 <= 15 *G*\ :sub:`e` because *T*\ :sub:`e` <= *G*\ :sub:`e`.
So after a round no entry exceeds the minimum by more than *G*\ :sub:`e` +
*T*\ :sub:`e` (*H*\ :sub:`15` - 1), and within a round by more than *G*\
:sub:`e` + *T*\ :sub:`e` *H*\ :sub:`15`, with *H*\ :sub:`15` = 3.318. Without
the gap, or with *G* up to *T*\ :sub:`e`, this is *T*\ :sub:`e` (*H*\
:sub:`15` + 1). A larger gap adds only its excess over *T*\ :sub:`e`,
because a skip needs a table flatter than *G*.

4.4 Growth of the minimum
-------------------------

Every count is at least the minimum, so 16 *m* is at most the sum of the
counts. The sum grows by at most one per activation and exceeds 16 *m* by
at most 15 *G*\ :sub:`e` + *T*\ :sub:`e` <= 16 *G*\ :sub:`e` (section 4.3),
so over *N* activations of the bank the minimum grows by at most *N* / 16 +
*G*\ :sub:`e`.

4.5 Bound at the device
-----------------------

A victim is refreshed by the VRRs of its aggressor's mitigation, which follow
the mitigation by the service time. During that time the aggressor gains at
most one more period, because the bank is then held, plus its 2\ *R* VRR
activations, plus six activations that the device has seen and the table not
yet (one lane ACT in the pipeline and up to five VRRs in the queue or in
flight). The hold does not depend on the gap, so this term is the same with
and without it. Adding the three terms gives the bound of section 11.7 of the
interface specification:

    *B* = (*G*\ :sub:`e` + *T*\ :sub:`e` *H*\ :sub:`15`) + (*T* + 2\ *R* + 6) + *G*\ :sub:`e` + *N* / 16

with *N* the activations of the bank since the later of the table's last
reset and the victim's last normal refresh. The terms at the reset values
(*T* = 64, *R* = 2, *G* = 2, *T*\ :sub:`e` = *G*\ :sub:`e` = 68) are listed
below. Every gap up to 18, the smallest *T*\ :sub:`e`, leaves *B* unchanged
at every legal *T* and *R*.

=========================  ===============================  ===========
Term                       Formula                          Value
=========================  ===============================  ===========
spread                     *G*\ :sub:`e` + *T*\ :sub:`e`     294
                           *H*\ :sub:`15`
service                    *T* + 2\ *R* + 6                 74
minimum offset             *G*\ :sub:`e`                    68
minimum growth             *N* / 16                         *N* / 16
=========================  ===============================  ===========

4.6 The minimum-growth term
---------------------------

The growth term cannot be dropped. Take *T* = 64 and 16 rows with equal
counts. In every period row *A* gets three ACTs, 14 rows get four and one row,
chosen in turn, gets five. The row with five is mitigated each period, and
*A*, always lowest, is never selected, while its count rises with the minimum.
The ``adversarial`` unit test runs this pattern with TRK_GAP 0. With VRR
activations entered into the table the pattern is disturbed but not
defeated: in a 200,000-cycle run (seed 3) *A* was mitigated once and gained
867 activations since a victim refresh, twice the 436 of the first three
terms and below the full bound of 1,667. At the reset gap of 2
(``adversarial_gap``, same run length and seed) 2 of 2,456 period ends were
skipped, *A* was never mitigated and gained 868, against a bound of 1,669.

The tracker keeps the rule of the architecture. Two changes within the same
table were considered and not taken. Mitigating entries in turn, besides the
maximum, does not bound *A*: a row at the minimum can be evicted and re-enter
in the slot just mitigated, so it can stay clear of the turn. Resetting a
mitigated entry to zero instead of the minimum lowers the minimum, and an
evicted row then re-enters below its true count, which breaks section 4.2.
Only the normal refresh of the victim bounds the growth term. Over a 64 ms
window at one activation per bank every tRC (about 22 cycles, 1.4 million
activations) the term is about 87,000, so the tracker protects only devices
whose threshold is above that, or traffic that does not keep a row just below
the table's leaders. More entries per bank reduce the term in proportion.

4.7 Mitigation gap
------------------

Under uniform random traffic over many rows nearly every activation misses,
so every count stays at *m* or *m* + 1 and the top entry leads *m* by one.
Without the gap each bank would still be mitigated every period, and the VRR
bank-busy time would grow with the ACT rate alone, at about 1.53 times the
ACTs per bank per cycle at the reset values. The updated entry alone reaches
*m* + 1, so *G* = 1 mitigates exactly as *G* = 0. *G* = 2 needs a hit in the
table, which random traffic over 2\ :sup:`18` rows makes about once in 16,000
activations, and is the reset value. Every larger gap skips more periods in
which a row does lead. The table below gives the period ends of the tracker
unit bench's tests, mitigated and skipped, at four gaps set with its
``+GAP=`` option (seed 1, 20,000 cycles each).

===========  ===========  ===========  ===========  =============
Test         *G* = 0      *G* = 2      *G* = 4      *G* = 8
===========  ===========  ===========  ===========  =============
random       952 / 0      906 / 96     393 / 493    78 / 730
hold         303 / 0      274 / 65     233 / 510    140 / 1,809
adversarial  241 / 0      241 / 0      213 / 30     139 / 109
decoy        394 / 0      0 / 386      0 / 386      0 / 386
===========  ===========  ===========  ===========  =============

The decoy test sends 16 rows in turn and a new decoy row with every other
activation. Its tables stay within one count of *m*, as under uniform
traffic, so every gap of 2 or more skips every period. The table cannot tell
that pattern from uniform traffic, and its aggressors are then covered only
by the bound of section 4.5, in which the growth term *N* / 16 dominates. A
gap up to 18, the smallest *T*\ :sub:`e`, leaves *B* unchanged.

The gap is measured from *m*, the lowest count before step 1, not from the
lowest count after it. *m* is the count that the mitigation gives the
selected entry and is already carried to stage 3. The minimum after step 1
is *m* + 1 when the updated entry was the only one at *m*, which would need
an equality flag through the minimum trees of stages 1 and 2, the longest
paths of the pipeline. The two differ by at most one, and the derivation of
section 4.3 holds for either.

A period end with a mitigation pending holds the bank whatever the gap, so
the service term of section 4.5 stays one period. A skip selects nothing,
so the tie pointer stays and the rotation among equal counts continues at the
next mitigation. The gap of a decision is taken in stage 2, one cycle after
*T*, because that is where *m* + *G* is formed.

4.8 Device threshold in the tests
---------------------------------

The unit testbench checks every activation against *B* rounded up, with *N*
the activations of the bank counted by its device model since the start of
the run or the last tracker reset. The device model counts lane ACTs and VRRs
exactly, and a VRR refreshes its own row. Normal refresh is not modelled in
the unit test, so *N* runs over the whole test. A top-level test uses the same
formula with *N* the largest activation count of any bank in its run. For
example, a 200,000-cycle run that keeps one bank at the spacing limit has *N*
of at most 25,000 lane ACTs plus their VRRs, and a threshold of about 2,100.

4.9 Protection range
--------------------

The bound of section 4.5 sets the range of devices that the tracker protects.
For an aggressor *x* and a victim *v* within *R* of it, the activations of *x*
since the last refresh of *v* never exceed

    *B* = (*G*\ :sub:`e` + *T*\ :sub:`e` *H*\ :sub:`15`) + (*T* + 2\ *R* + 6) + *G*\ :sub:`e` + *N* / 16

which is 436 + *N* / 16 at the reset values (*T* = 64, *R* = 2, *G* = 2). The
first three terms are fixed by the configuration. The last grows with *N*,
the activations of the bank since the later of the table's last reset and the
last normal refresh of *v*, so it is largest just before that refresh. It
follows from the 16 entries of the table and cannot be removed by any choice
of *T*, *R* or *G*.

The worked figures below take the device model's fastest legal traffic, one
ACT to the bank every tRC of 22 cycles at 480 MHz, for a whole refresh window.
VRRs also count in *N*, but each one occupies the bank for TVRR and displaces
a lane ACT, so the lane rate alone is the larger figure.

=============================  ==============  ===============  ============
Refresh window                 Cycles          *N* (ACTs)       *B*
=============================  ==============  ===============  ============
64 ms (1x)                     30,720,000      1,396,363        87,709
32 ms (2x, above 85 C)         15,360,000      698,181          44,073
=============================  ==============  ===============  ============

A device is protected when no victim row fails below *B* activations of one
neighbour within its refresh window, that is, a device whose row-hammer
threshold per aggressor and victim is at least about 88,000 at 1x and 44,000
at 2x under the fastest traffic. A device with a lower threshold is not
protected against the flat pattern of sections 4.6 and 4.7, in which up to 16
aggressors of one bank keep within *G* of the table minimum and are never
mitigated. Slower traffic lowers *N* in proportion. The range is a property
of the specified table size, not of this implementation, and a larger table
per bank would be needed to protect devices with lower thresholds.

5. Rank state and configuration changes
=======================================

5.1 Rank state
--------------

The table pipeline and the victim generator run on TRK_EN alone. The rank
state enters only at the candidate output, so the outcomes of section 11.8
of the interface specification need no logic of their own for SETTLING,
SELF_REFRESH, DISABLED and OPENING. A pending mitigation, a hold and the VRR
queue are carried through these states and are served once the rank is
ACTIVE again.

Dropping the pending victims at self-refresh entry was considered and not
taken. The device refreshes every row during self-refresh only if it stays
there for a whole refresh window, and a power manager may leave after a few
microseconds. Issuing the pending victims before ``sr_ack`` was not taken
either, because it would lengthen SETTLING by up to 2\ *R* VRRs per bank, each
subject to ``vrr_ok``, while the victims gain nothing by it: no ACT reaches the
rank between the start of SETTLING and the return to ACTIVE, so the
activations counted against a pending victim do not grow. After the return
the hold of section 11.6 applies unchanged, and the terms of section 4.5 are
counted in activations, not in time.

A disabled rank keeps its tables for the same reason. Clearing them would let
a row that had nearly reached the head of its table start again from the
minimum, so the activations of that row between two refreshes of its victim
could approach twice the bound. The conservative start of a re-enabled rank
puts every RAA count at RAA_MMT and sends RFM first, and RFM relies on the
device's own mitigation, which is what this build does not trust. The
conservative start holds a pending VRR back through ``vrr_ok`` until the count
of its bank is at most RAA_MMT - 4 (section 5.4 of the interface
specification), which is the order the accounting needs anyway.

5.2 TRK_EN
----------

TRK_EN is the only control that drops tracker state. Its clear resets the
queue pointers, the pipeline valid bits, the fresh bits, the victim masks,
the holds and the candidate register in the first cycle in which the active
set shows 0, and ``hold_next`` falls in that cycle. Clearing TRK_EN is the
user's statement that the device's own mitigation is enough, and RFM
accounting goes on. A commit loads only with the rank's output register empty
and no handshake in the previous cycle, so no VRR event meets the change. A
VRR that the arbiter loads in the cycle of the load is still issued under the
port rules, and the tracker ignores its event. The arbiter's second stage works
on candidates registered a cycle earlier, so it drops a VRR pick of a rank
whose TRK_EN falls in that cycle, and no VRR of the rank loads after the
commit.

5.3 Commits
-----------

A mitigation stores its victims as a mask of slots computed from *R* and
ROW_MAX in the cycle of the write, so a later commit cannot change it.
Widening a pending mitigation to a raised *R* was not taken: it would need the
row comparisons of the victim mask once per bank instead of once per rank,
and a row that only the new radius makes a victim is covered by the next
mitigation of its aggressor, which the bound of section 4.5 already allows
for (the activations of the aggressor since the load are at most those since
its previous mitigation). The period end is decided in stage 1 with *T* of
that cycle, the gap test takes *G* in stage 2, and *R* and ROW_MAX are read
in stage 4. Carrying *G*, *R* and ROW_MAX along the pipeline would cost up to
29 flops per stage and rank and give no protection, so the specification
states the three cycles instead.

A deferred mitigation sets the period to its largest value, 1,023, rather
than to *T*. With the old value a commit that raised *T* while a bank was held
postponed the deferred mitigation by the difference, so step 3 of section
11.2 held only for a constant *T*. The 11-bit compare of stage 1 then ends the
period at the first activation whatever *T* is. The bound of section 4.5 is
taken with the largest *T*, *R* and *G* in force since the table's last
reset, because a round holds at most *T* + 2\ *R* activations of the period in
which it started, and a skip leaves every entry within the *G* of its own
decision.

6. Verification
===============

The unit testbench ``dv/unit/crn_tracker_tb.sv`` drives the tracker alone. Its
table model is written from section 11 of the interface specification and
predicts every VRR row, its order per bank, its class and every ``hold_next``
bit in every cycle, including the cycle-exact entry, cancellation and retry of
VRR activations. A scheduler model takes candidates, withholds them at random
and keeps the urgent bound, and a device model checks the bound of section
4.5. The table model also checks that its spread stays within *G*\ :sub:`e` +
*T*\ :sub:`e` *H*\ :sub:`15` (section 4.3). The tests are listed below. They run
at the reset TRK_GAP unless the table says otherwise, and the option
``+GAP=`` sets one gap for every rank.

===============  ===============================================================
Test             Traffic
===============  ===============================================================
spacing          two banks per rank hammered at the spacing limit, TVRR of 2
                 cycles so that VRR activations are cancelled and retried
random           random rows, ranks and banks, random period, radius, gap and
                 ROW_MAX, rows at 0 and ROW_MAX
decoy            16 aggressors per bank mixed with unique decoy rows
ties             16 rows in turn, so that counts tie and the tie pointer
                 rotates, TRK_GAP 0
adversarial      the pattern of section 4.6, TRK_GAP 0
adversarial_gap  the same pattern at the reset TRK_GAP
hold             a scheduler that withholds class-1 VRRs, period 16, radius 4
reset            reset in mid-traffic, an ACT in the first cycle after it
trk_off          TRK_EN cleared and set again on one rank, another rank in
                 self-refresh for a while
vrr_ok           ``vrr_ok`` dropped for random banks and times
mode_sr          random ranks through SETTLING and SELF_REFRESH, entered in the
                 cycle after a VRR handshake, in the first cycle a VRR is shown
                 or with work pending, and aborted entries
mode_disable     random ranks disabled and re-enabled, with the configuration
                 changed while DISABLED and ``vrr_ok`` low after the start
mode_trk_en      TRK_EN cleared at a load with a held bank, with a VRR loaded in
                 the load cycle or with queued VRRs, and set again
mode_commit      TRK_PERIOD, BLAST_RADIUS, TRK_GAP and ROW_MAX changed in the
                 decision or write cycle of a mitigation, in stage 1 of an
                 activation, and the period raised while a bank is held.
                 TRK_GAP loaded in the cycle a period end takes it and in the
                 cycle after, with a value that turns the decision
===============  ===============================================================

The four ``mode_`` tests drive the port as the arbiter does: a waiting VRR
stays valid and turns urgent when its rank starts SETTLING, and TRK_EN
changes only at a cycle that meets the load condition. Each test counts the
cases it was written for and fails if one of them never occurred. Their
device model takes the bound with the largest *T*, *R* and *G* since the
table was emptied, counts a pair added by a raised *R* or ROW_MAX from the
change, and does not check a rank while its TRK_EN is 0.

Normalization (step 4 of section 11.2) needs about 16 x 2\ :sup:`15`
updates of one bank, which the full tracker bench makes too slowly for the
coverage run. The testbench ``dv/unit/crn_trk_pipe_tb.sv`` therefore drives
the table pipeline of one rank alone, with its RAM and the assertion and cover
modules bound to it. Two banks take a lane ACT every TRK_ACT_SPACING cycles,
mostly in turn over 16 rows with one decoy in 32, while other banks and other
ranks' ACTs fill the free cycles on both lanes. Its own table model, written
from section 11.2, predicts the bank, row and write cycle of every mitigation.
The normalize test runs with TRK_GAP 0 and *T* = 1,000 until the model has
normalized both banks, then with *T* = 16 for 40,000 cycles, and fails if a
bank was not normalized or made no mitigation afterwards. The update that
normalizes empties every entry that was at exactly 32,768, so the entries
that rows take afterwards, and through the tie pointer the rows mitigated,
can differ from those of a table that was not normalized. The gap test runs
200,000 cycles at *T* = 16 with two rows of each hot bank taking a third of
its ACTs, and sets TRK_GAP at random cycles to 0, to 255 or to a value from 1
to 6. Its model takes each decision with the TRK_GAP of the cycle two after
entry, and the test fails unless at least 100 periods were mitigated, 100
skipped and 10 decided differently by the gap of the cycle before or after. ``pending`` stays low and no VRR is
issued, so holds and VRR updates are left to the tracker bench.

The assertions are in ``dv/sva/crn_hot_row_tracker_sva.sv`` (lane rules, the
candidate, the hold, and the victims left per bank counted from the
mitigation alone) and ``dv/sva/crn_trk_pipe_sva.sv`` (single hit, no
count wrap, no read and write of one word in a cycle, the VRR queue, the
parked period of a deferred mitigation, nothing written while TRK_EN is 0). The
lane-rule assertions are switched off with ``+crn_act_errors`` in tests that
break those rules on purpose.
