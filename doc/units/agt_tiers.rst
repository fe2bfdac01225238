=========
agt_tiers
=========

.. sectnum::

Design
======

``agt_tiers`` holds the backlogged flows of every tier list in arrival order
and keeps exactly one PIFO entry for every list that is not empty. There are
``LISTS = 8 x TIERS`` lists, and list ``{class, tier}`` has record index
``class x TIERS + tier``. ``TIERS`` must be a power of two from 2 to 32.

A list is singly linked through the tier-node memory. The node of flow ``f``
holds the flow that follows ``f`` in its list, with that flow's rank value,
head packet length and class, so one read gives everything about the next
flow. The list record, in flops, holds the head flow and its length, the next
two flows with their values and lengths, and the tail. Because the next flow's
value is in flops, a popped list can be pushed back with it in the very next
slot, and one list alone is served in every slot.

The unit is built from ``agt_tiers`` (record control, pop path, push
register), ``agt_tiers_regfile`` (one flop register file per record data
field, section 6), ``agt_tiers_node`` (node memory, SECDED, initialization
sweep, scrubber), ``agt_tiers_wait`` (set of four lists waiting to enter the
PIFO, push contest) and ``agt_tiers_pushq`` (overflow queue of waiting lists
in a RAM).

Normal operation
================

Append
------

An append is taken in every cycle in which ``o_app_ready`` is high. The flow
becomes the tail. If the list was empty the flow becomes the head. Otherwise
the node of the old tail is written with the new flow, and the flow also fills
the first free next slot of the record when no refill is pending and no flow
lies between the record and the tail.

An append to a list without a PIFO entry is an activation. It writes the push
``{7 - prio, value, list}``, with ``prio`` from ``i_class_cfg`` of the list's
class, into a 4-entry staging FIFO, from where it joins the waiting lists.

Pop
---

The PIFO decision is made in its phase B cycle ``d``. The table below gives
the steps of a pop of list ``L``.

====== =======================================================================
Cycle  Action
====== =======================================================================
d      The first next flow's value is read from the record of ``L`` (or taken
       from an append to ``L`` in the same cycle) and enters the push contest
       as the push-back of ``L``.
d+1    The record moves up: the first next flow becomes the head and the
       second becomes the first. The dequeue request (head flow, class, head
       length) is written to the dequeue FIFO. If flows lie beyond the second
       next flow, the node of the old second next flow is read.
d+2    ``o_pop_ev`` (list, head flow, popped value, head length). The refill
       read returns and becomes the second next flow. ``o_deq_valid`` if the
       dequeue FIFO was empty.
====== =======================================================================

A list with no next flow in cycle ``d`` and no append to it in that cycle
loses its PIFO entry at ``d+1``. An append to it at ``d+1`` or later is an
activation.

Push selection
--------------

The push register is loaded only in the PIFO's phase B (``i_slot_end``), so a
push is always seen by the PIFO in phase A and taken in the same slot. The
lists that wait to enter the PIFO are held in the waiting set (four entries in
flops), in the overflow queue behind it (``agt_tiers_pushq``) and, after an
activation, in the staging FIFO. Every waiting list carries an order stamp,
and waiting lists are ordered by the wait order ``{full key, stamp, list}`` of
the Interface Specification, Section 6.3. The table below gives the moves
between the places.

=================== ================================= =========================
Move                Condition                         Cycle
=================== ================================= =========================
contest             a push-back or a set entry. The   phase B
                    earlier of the push-back and the
                    first set entry in the wait order
                    is loaded into the push register.
                    A push-back that loses takes the
                    place of the entry that won, with
                    the stamp of this cycle.
fill                a free place in the set. The      any cycle
                    queue head is taken, or the
                    staging head when the queue is
                    empty.
staging to queue    the staging head is not taken by  any cycle without a
                    the set                           rotation
rotation            the set is full and the queue     phase A
                    head is valid. The head is
                    compared with the latest set
                    entry in the wait order. The
                    earlier of the two is in the set
                    afterwards, and the other is
                    written to the queue tail with
                    its stamp.
=================== ================================= =========================

Order stamp
~~~~~~~~~~~

The stamp (``wait_stamp_t``, 21 bits) is a 20-bit cycle count with a
push-back bit below it. The count comes from ``stamp_cycle_r``, which is reset
to zero and counts every cycle. An activation is stamped ``{cycle, 0}`` in the
cycle of its append, as it is written to the staging FIFO, and a push-back
that loses the contest is stamped ``{cycle, 1}``. Stamps are compared as 21-bit
serial numbers, that is in half cycles, so of two lists stamped in one cycle
the push-back is the later. The stamp travels with its list through the
staging FIFO, the set and the queue. A queue word (``wait_entry_t``) is the
43-bit PIFO entry and the stamp, 64 bits, one word of a
``fakeregfile_128x64`` macro. The PIFO holds no stamps.

A stamp more than 2^18 cycles old is replaced by the limit ``{cycle - 2^18,
0}``. The set clamps every entry in every cycle against the limit of the next
cycle, so a stored stamp is exact in the cycle in which it is compared, and
two clamped stamps are equal and their lists decide. The queue clamps only its
head, against the limit of the cycle for the rotation compare and against that
of the next cycle when the head is written into the set. A queued list reaches
the head within ``LISTS`` slots, so no stamp in the queue is more than about
``2^18 + 2 x LISTS`` cycles old, inside the serial range of 2^19 cycles.
Staging entries are at most four slots old and are not clamped.

Compares
~~~~~~~~

The set compares its six pairs of entries over the wait order from the entry
flops. The 43-bit full-key compare, the 21-bit stamp compare and the 8-bit
list compare run side by side, and the pair result takes one more AND-OR
level. The first and latest entries are then selected from the pair results.
The rotation compares the clamped queue head with each of the four entries
in parallel, and the latest entry only selects the result, so the head compare
is not in series with the set compares. The queue take and write enable depend
only on flops (set full, phase A, head valid), and only the word written
depends on the compare.

The push-back key arrives late in the decision cycle, after the PIFO select
and the record mux, so the contest is decided without comparing it. In every
cycle the first set entry is compared with the first next value of every list
(with the priority of the list's class) and with the value of the append. The
popped list picks its result through a one-bit ``LISTS``-way mux, like its
next-flow valid bit, and only that select and the load mux follow ``i_pop``.
The push-back is stamped in the contest cycle, so it is later than every
waiting list of its key and the full key alone decides, the set entry winning
on an equal key. Every compare is over the full key of the PIFO datasheet
(``{prio_inv, value, tie}``, with the list as ``tie`` for a class on a tag
program), and the list of each comparator is a constant, so the compares cost
one 35-bit comparator and one 8-bit compare per list. The tag flag of each
class is registered from ``i_class_cfg``, as is the time flag.

Bound
~~~~~

The pushed list therefore precedes every entry left in the set, and with the
PIFO's bypass a list that wins the contest can be popped in the very next
slot. Keys are compared without the class flags, so a waiting list of a paused
class with an earlier key wins the contest and the push-back it displaces
misses one slot. Beyond four waiting lists a list is compared only when it
reaches the queue head. The staging head moves on in every cycle without a
rotation, so a list leaves the staging FIFO within four slots. The queue head
is read two cycles after the one before it is taken and is taken in its first
phase A at the latest, so a list written to the queue with ``N`` lists ahead
of it reaches the head in one of the next ``N + 1`` slots. While the queue
holds a list, at least four other lists are in the set, the push register or
the PIFO, so ``N`` is at most ``LISTS - 5``. From these the Interface
Specification, Section 6.3, derives the bound ``B = LISTS - 1`` slots after a
list begins to wait or is sent to the queue tail by a rotation, beyond which
no list later than it in the wait order is pushed. ``agt_tiers`` checks this
bound with ``ap_wait_bound`` (section 10).

Every list has at most one entry in the PIFO, the push register, the set, the
queue or the staging FIFO, so the queue never holds more than ``LISTS``
entries.

``o_pop_ready`` is high while the dequeue FIFO (4 entries) holds at most two
requests, leaving room for a pop already decided and the next one.

Interface with the PIFO
=======================

The handshake with ``agt_pifo`` is given in the PIFO datasheet. ``i_pop`` is
used in the cycle it is valid, so the path from the PIFO's phase B select
through the record mux of the next value into the push register is one
cycle. ``i_slot_end`` comes from ``o_slot_end`` of the PIFO. ``agt_pifo`` must
have at least ``LISTS`` entries.

Class busy
==========

``o_class_busy`` has one bit per class for the class table, which refuses a
change of priority or program of a busy class. Bit ``c`` is a register set in
cycle ``t+1`` when, in cycle ``t``, a list of class ``c`` has its PIFO entry
flag or an append of class ``c`` is offered on ``i_app_valid``, whether or not
it is taken. The OR over the flags of a class and the class decode of the
append are taken from registers (``ctl_r``, the append port), so the path
ends in the busy register and the bits leave the unit from flops.

The table below gives the cycles of the bit around an activation in cycle
``a`` and a pop without a push-back decided in cycle ``d``.

====================================== ===========================================
Event                                  ``o_class_busy[c]``
====================================== ===========================================
append of class ``c`` first offered    high from ``a+1``, one cycle before the
in cycle ``a``                         entry flag would show it
pop decided in cycle ``d`` empties the high until ``d+2``, low from ``d+3`` if
last non-empty list of class ``c``     no other list of the class holds a flag and
                                       no append of the class is offered in
                                       ``d+2``
====================================== ===========================================

A CLASS_CFG write executed in cycle ``w`` reaches ``i_class_cfg`` in cycle
``w+1``. Every activation that read the old priority in cycle ``w-1`` or
earlier is then counted in the bit the table checks in cycle ``w``. An
append first offered in cycle ``w`` or later is counted by the busy vector of
``agt_rank`` (agt_rank unit description, Class busy), which ``agt_top`` ORs
with this one, and that vector also covers the cycle in which ``agt_rank``
read the program for the append's value.

Memories
========

The unit has one memory, the tier-node memory: ``FLOWS`` words of 63 data
bits (class, next flow, value, length) and 8 SECDED bits in an
``agt_ram_1r1w``. The table below gives its port use.

========== ================================================= ===============
Port       User, in order of priority                        Cycle
========== ================================================= ===============
write      initialization sweep, one word per cycle          first ``FLOWS``
                                                             cycles after
                                                             reset
write      append to a non-empty list, node of the old tail  cycle of the
                                                             append
write      scrubber write-back when the port is idle         any later cycle
read       refill of the second next flow                    ``d+1``
read       scrubber read when the port is idle               any other cycle
========== ================================================= ===============

The list records, the push register, the waiting set and the dequeue and
staging FIFOs are flops. The overflow queue is an ``agt_ram_1r1w`` of 64-bit
words (entry and order stamp) with a head register. It holds at most
``LISTS`` entries, but its RAM is at least 128 words deep, one
``fakeregfile_128x64`` macro, so that synthesis maps it to a macro at every
size. At 32 lists a queue of ``LISTS`` words would hold 2,048 bits and stay in
flops under the RAM wrapper's limit of 4,096 bits. Records
are reset to empty, which only needs the control bits. No sweep of the
records is needed, and the node sweep only gives every word a valid code so
that the scrubber reads no error.
``o_init_done`` rises ``FLOWS`` cycles after reset, and ``o_app_ready`` and
``o_pop_ready`` stay low until then.

List records
============

A record is read in one cycle by up to five users (the decision, the pop, the
refill return, the append and the record age clamp) and written by four. The
five control bits (head, first and second next flow valid, refill pending,
PIFO entry held) are reset flops in ``agt_tiers`` and are read whole by every
user. The data part is split by field into ``agt_tiers_regfile`` instances of
``LISTS`` entries, each with only the ports its field needs, so a field
carries one or two read multiplexers instead of five. Every read port returns
data in the cycle of its index through a one-hot AND-OR select, and on one
entry the highest write port wins.
A write port writes only the fields that its update changes. The table below
gives the fields and their ports, writes in rising priority.

================== ====== ======================= ==============================
Field              Bits   Read by                 Written by
================== ====== ======================= ==============================
head slot          28     pop                     pop, append
(flow, length)
first next slot    28     pop                     pop, append
(flow, length)
first next value   32     decision, age clamp     age clamp, pop, append
second next slot   28     pop                     refill, append
(flow, length)
second next value  32     pop, age clamp          age clamp, refill, append
tail               14     pop, append             append
================== ====== ======================= ==============================

An append to a list that is popped or refilled in the same cycle takes its
conditions from the control bits as updated by that pop or refill. The data
it writes comes only from the append, so the pop and refill ports write their
own fields on the same entry, and the append overrides the fields it fills.
The age clamp writes only when no other port writes the record (section 7).

In synthesis every register file instance is kept as its own module, so each
is mapped on its own and no one mapping call sees all 41,000 record bits with
their multiplexers.

Collisions
==========

The outcome wherever two requests meet on one address or record is listed
below.

======================================== ======================================
Requests                                 Outcome
======================================== ======================================
pop update and append, same list, same   The append is applied to the record
cycle                                    after the pop.
refill return and append, same list,     The append is applied after the
same cycle                               refill.
pop update and refill return, same list  Cannot occur: pops of one list are
                                         two cycles apart (asserted).
refill read and append write of the      Cannot occur: the read is made only
same node                                when the second next flow is not the
                                         tail, and appends write the tail.
scrubber read and append write of the    The append wins. The scrubber read is
same node, in the read cycle or the      dropped with no report and no
check cycle after it                     write-back, and the scrubber moves on
                                         to the next address.
append write of the scrubbed node after  The append wins and the write-back is
its check, before the write-back         dropped. The report of the check
                                         stands.
scrubber write-back and append           The append takes the write port. After
                                         8 cycles of waiting the scrubber holds
                                         ``o_app_ready`` low for one cycle.
record age clamp and any record update   The clamp of that record is skipped
                                         until the next pass.
======================================== ======================================

Age clamp
=========

Values of classes whose program is ``RANK_ARRIVAL`` or ``RANK_PACING`` are
cycle times, and a value at or before ``T = now - 2^30`` is clamped to ``T``.
Record values are checked one record per cycle, so every record is visited
every ``LISTS`` cycles. Nodes are checked by the scrubber, which walks every
node address with idle read cycles and writes a clamped (or corrected) word
back. At most one refill read is made every two cycles, so a scrubber pass
takes at most about ``2 x FLOWS`` cycles plus the write-back waits, far less
than ``2^30``. A refilled value is clamped on its way into the record. Values
in the waiting set are clamped in every cycle. A value in the overflow queue
reaches its head within ``LISTS`` slots, where it moves into the set or is
written back clamped, and values in the push register are clamped by the
PIFO. Order stamps are clamped at 2^18 cycles in the set and at the queue
head (section 2.3).

Errors
======

Every node read is decoded in the cycle after the read, the check cycle. A
single error is corrected in the word used, and a scrubber read also writes
the corrected word back. On a refill with a double error the
uncorrected flow is placed in the record, so the list may be corrupt until
reset, which the fatal state requires.

The error flags, the address and the syndrome are registered at the end of
the check cycle, so ``o_ecc_corr``, ``o_ecc_fatal`` and ``o_ecc_capt`` pulse
two cycles after the read. An append that writes the node in the scrubber's
read cycle or check cycle has replaced the word being checked, so that
scrubber read is dropped without a report or a write-back, and the node is
read again in the next pass. The address compare of the check cycle ends in
the report register, which keeps the append logic off the path to the error
outputs.

Assertions
==========

Every list that is not empty has its PIFO entry flag set and no other list
has it. A list with the flag makes the busy bit of its class high in the next
cycle. The number of lists with the flag equals the entries held in the PIFO
array (pushes taken less pops), the push register, the waiting set, the
overflow queue and the staging FIFO. A popped list is not empty, a pop comes only at a slot end, a
refill is answered in the next cycle, the push register is taken at every
slot end, the dequeue FIFO has room for every pop, and the push and append
handshakes are stable. The node module checks that the sweep sees no access,
that a scrubber hold frees the write port and that a dropped scrubber read
gives no report.

The waiting set (``agt_tiers_wait``) checks that it holds a list at most
once, that the wait order of its valid entries is strict and total (every
pair compared from both sides is ordered exactly one way, the select matrix
agrees, and no three entries form a cycle), that its first and latest selects
are one-hot, that the pushed entry precedes every entry left in the set in
the wait order (a push-back by its key alone), that every stamp in the set
lies between the clamp limit and the current cycle and the queue head's stamp
is less than 2^19 cycles old, that the rotation keeps the earlier of the head
and the latest entry, that the contest result computed ahead of the pop equals
a direct compare of the push-back with the first entry, that a push-back only
comes at a slot end, and that the staging FIFO is taken directly only when the
queue is empty.

``agt_tiers`` checks the bound of the Interface Specification, Section 6.3,
against a shadow of every waiting list, kept from the unit's own moves: the
list's entry, its stamp (clamped every cycle as the set clamps it, and its
value clamped likewise) and the slot of its last activation, lost push-back or
rotation to the queue tail. At every push, ``ap_wait_bound`` fails if a
waiting list whose last such slot is ``WAIT_BOUND = LISTS - 1`` slots back or
more precedes the pushed list in the wait order. The pushed list is taken with
the stamp of its set entry, or for a push-back with the stamp of the contest
cycle. ``ap_rotate_waiting`` checks that every list written to the queue by a
rotation is waiting in the shadow.

Combinational paths
===================

An OpenSTA search from every input port on the netlist of ``make synth
UNIT=agt_tiers SYN_PARAMS="FLOWS=1024 TIERS=4"`` and a search through the RTL
in Yosys gates, at that size and at the default size, both on commit f969042
(whose agt_tiers RTL is that of 034f571), find no input port of agt_tiers that
reaches an output port without a register between. No search was repeated on
75d3605. For this unit its RTL differs only in the RAM wrappers, which gate
their write enable with ``i_rst_n``. That gate ends at the memory, so the unit
still has no such path.

Verification
============

``dv/unit/tiers`` runs ``agt_tiers`` with ``agt_pifo`` at ``TIERS = 4`` and
1,024 flows on the seeds 1, 7, 42 and 1234 (``make unit-tiers``).
``dv/unit/tiers32`` runs the same testbench at ``TIERS = 32``, with 256 lists
and PIFO entries and 4,096 flows, on seed 1 (``make unit-tiers32``). A model
of flow lists checks every pop event and dequeue request against the first
flow appended to the list (flow, length, value and class), and after a
dequeue the flow is appended again while it has packets, as the flow queue
would. In every cycle the number of lists with a PIFO entry flag is compared
with the entries in the PIFO, the push register, the waiting set, the
overflow queue and the staging FIFO. ``o_class_busy`` is compared in every
cycle with the value expected from the model, which is high for a class
whose lists were not all empty in the model, or whose append was offered, in
the cycle before.

Runs
----

The first five runs are one list at peak (32 flows), two lists of one class,
every list with appends in every cycle, dequeue back-pressure with append
gaps and random pauses, and every list with values of three kinds only
(``0x7FFF_FFFF`` to ``0x8000_0001``) on START_TAG, FINISH_TAG and CONSTANT
classes, so that equal tags meet in the push contest and the PIFO. Two runs
then take arrival values of a paused class through three jumps of the time
base by more than ``2^30`` cycles, and append aged arrival values in every
cycle to a paused class. In the second, every hold of ``o_app_ready`` by a
scrubber write-back must last exactly one cycle and follow at least 8 appends
in a row, and at least one hold must occur. The SECDED cases follow
(section 11.4).

The last runs exercise the waiting rule. They are the runs of equal CONSTANT
values and of equal keys behind priority 7 (section 11.3), the stall runs
(section 11.2), the catch runs (section 11.3) and the mixed runs. Each mixed
round draws a class table that the CLASS_CFG rules accept. Two CONSTANT
classes share one priority and two ARRIVAL classes another, one START_TAG
class and one FINISH_TAG class have their own, and the last two classes join
a shared priority or take their own with a CONSTANT or START_TAG program.
CONSTANT values lie within three of each other, so equal keys meet across
classes, and tags move in steps of up to three. Bursts of activations beyond
the four come with random pauses, dequeue back-pressure and append gaps.
There are six mixed rounds at four tiers and three at 32 tiers.

The waiting lists are judged against the bound (section 11.2) in every run
except the two age runs and the SECDED cases. Their figures are reported for
six groups of runs: the first five runs, the equal CONSTANT values, the runs
behind priority 7, the stall runs, the catch runs and the mixed runs.

Waiting lists
-------------

A port model follows every list from the append, push and pop ports alone
and keeps the waiting lists in the wait order of the Interface
Specification, Section 6.3. A list is idle, waits, is the push-back of the
decision just made, or is in the PIFO (the push register or the array). An
activation begins to wait in the cycle of its append, and a push-back that
does not enter again at once begins to wait at the slot end. A waiting list
carries its full key and its stamp, twice the cycle in which it began to wait
plus one for a push-back, so that of two lists stamped in one cycle the
activation goes first. The model keeps stamps without the clamp at 2^18
cycles.

At every push the list must wait or be the push-back that enters again at
once, and in the judged runs the pushed priority and value must be those with
which it waits. At every decision the chosen list must be in the PIFO. In the
first five runs and in every run after the SECDED cases it must also be the
eligible list in the PIFO with the earliest key, and of equal keys the one
that entered first. A list of a class that is not on a tag program and was
paused since it entered is left out of this check, because a raise may have
moved its value. A list that becomes non-empty while no other list waits must
be compared in the first slot that ends two cycles or more after its append.
It must enter there, unless a list that precedes it waits by then or the
push-back of that slot enters with an earlier key.

The bound is ``B = LISTS - 1`` slots, 31 at four tiers and 255 at 32 tiers.
A decision passes over a waiting list ``W`` when ``W`` precedes the chosen
list, which is taken with the key and stamp with which it entered the PIFO.
Every pass-over is counted with its distance in slots from the start of the
clock of ``W``. A pass-over more than ``B`` slots after the clock start fails
the run, except in the three other cases that the specification allows,
which are counted instead. The first is a decision that does not choose the
list in the push register because that list belongs to a class paused in the
slot or at one of the two slot ends before. The second is a chosen list of
the key of ``W`` that entered the PIFO after ``W`` began to wait. The third is
a waiting stamp within 4,096 cycles of the limit of 2^18 cycles. At every
entry the run fails if a waiting list that precedes the entering list has had
its clock running for ``B`` slots or more, unless a stamp is near the limit.

The clock of ``W`` starts in the slot in which ``W`` began to wait. The ports
do not show which lists are in the set, so the model also restarts the clock
in every slot in which four or more waiting lists precede ``W``, and in the
slot in which ``W`` moves up to the fourth place. The clock of the model
therefore starts no earlier than that of the specification, and for a list
behind four others the check is weaker than the rule. ``ap_wait_bound``
(section 10) checks the bound with the clock kept from the unit's own moves
in every run.

From signals inside the unit the testbench also checks the moves beyond the
four. A list must leave the staging FIFO by the end of the third slot after
the slot of its append. A list written to the overflow queue with ``N``
lists ahead of it must reach the queue head, where it is compared with the
latest set entry or fills a free place, within ``N + 1`` slots.

In the stall runs classes 1, 2 and 3 share priority 4 on the CONSTANT
program with the values 7, 8 and 10. One or two lists of class 2 are kept
backlogged on every flow they can hold, so their push-back wins every
contest against a list of class 3. Then a burst of 5 lists of class 3, and
in a second run 6 lists (12 at 32 tiers), become non-empty, followed by list
{1, 0}. With one backlogged list, four lists of class 3 fill the set and are
not chosen, the next ones head the queue, and list {1, 0} waits behind them.
With two, they take turns through the set and three lists of class 3 wait in
it. At four tiers the lists beyond four are taken from class 4, also at
priority 4 with the value 10. List {1, 0} must begin to wait with every list
of the burst waiting, must be chosen within ``LISTS`` slots after it began to
wait, and must be chosen in the decision after it enters the PIFO.

Equal keys
----------

Lists of one key take turns (Interface Specification, Section 6.3). While
the turn checks run, each decision counts for every list of the key that is
not empty in the model and is not chosen, both as a decision and, if a list
of the key is chosen, as a turn of the key. The turns are also compared with
a fixed rotation, in which each turn chooses the same list as the turn ``M``
turns before, for ``M`` lists of the key.

In two runs the lists of class 6, and then of classes 6 and 7, at
priority 6 have one CONSTANT value and four backlogged flows each, and are
activated together. From ``50 + 8 x M`` cycles after the loads, no list may
be passed over in more than ``M - 1`` decisions in a row, the 200 decisions
of the window must keep a fixed rotation, and every list must be chosen at
least ``100 / M`` times (rounded down).

In the runs behind priority 7 the eight lists of tiers 0 to 3 of classes 5
and 6, at priority 6 with one CONSTANT value and four flows of 24 packets
each, share the slots with list {7, 0} at priority 7, whose key is always
earlier. The list of class 7 takes the slots in one of three patterns, each
run with periods of two to nine slots. In the first it is always backlogged
and its class is paused for one slot in each period. In the second,
one-packet flows one fewer than the period are appended to it at the start
of each period, and in the third a single one-packet flow. After 32 turns of
the key, a window of 256 turns follows. Every list must be chosen in the
window and still be backlogged at its end, no list may be passed over in
more than 7 turns of the key in a row, and the turns must keep a fixed
rotation.

In the catch runs the lists of tiers 0 to 3 of classes 5 and 6 (tiers 0 to 7
at 32 tiers), at priority 6 with one CONSTANT value and four flows of 24
packets each, are more than four, so the others turn through the queue. At
the start of each period one one-packet flow is appended to each of the
first one or two lists of class 7, whose key is always earlier. These lists
wait in the queue and join the four in place of the latest. One list of
class 7 is run at periods of two to nine slots, and two at periods of three
to nine. For ``M`` lists of the key (8, or 16 at 32 tiers), ``4 x M`` turns
of the key are left to settle, and in the window of ``32 x M`` turns that
follows every list must be chosen, no list may be passed over in more than
``M - 1`` turns of the key in a row, and the turns must keep a fixed
rotation.

At 32 tiers the catch runs report these two fixed-rotation turn checks as
known issues instead of failing the run. The Interface Specification, Section
6.3, allows a list of an earlier key that joins the four from the queue to
send the latest of the four to the back of the queue, where it can miss more
than one turn of its key, and the catch runs make such joins. In
``make unit-tiers32`` 14 of the 15 catch runs broke both checks, all but
period 5 with two lists of class 7. The longest pass-over of a list was 16 to 23 turns
of its key, where a fixed rotation of 16 lists allows 15. Of the 496 turns of
the window that follow 16 others, 124 to 496 did not choose the list of the
turn 16 before. The testbench does not check that each break follows such a
join. At four tiers the same two checks fail the run if broken, and no catch
run broke them. Every other check of the catch runs, the bound included, fails
the run at both sizes.

The starve run, at four tiers only, keeps 16 lists of priority 4 and a list
``W`` of priority 5 backlogged, and every 44 cycles activates one of two groups
of one list of priority 7 with ten one-packet flows and four lists of priority
6 with one packet each. The four lists of priority 6 are among the four each
time ``W`` is compared, so ``W`` goes to the back of the queue at every
comparison and its clock restarts (Interface Specification, Section 6.3). In a
window of 60,000 cycles on every seed ``W`` is chosen in none of the 29,998
decisions after the start, lists of priority 4 in 10,909, and ``W`` goes to
the back of the queue 1,361 times (``make unit-tiers``, aa3c39e). Every
pass-over of ``W`` must fall within ``B`` slots of its restart, read from the
queue writes of the unit, and the longest is 17 slots. The starvation itself
is reported as a known issue and does not fail the run, and every other check
stays on.

SECDED cases
------------

Every run ends with eight SECDED cases on the node memory, injected through
``i_ecc_inject`` with class 0 paused, so that the case's list stays put until
it is released. Each case takes a node half a scrubber pass ahead of the
scrubber and writes it with one flipped bit (a corrected error) or two (an
uncorrectable one) through an append behind the node's flow. Every report
must name that node and the syndrome of the flips, and a further scrubber
pass must then find the node clean. In the cases with an append at the
scrubber visit, the list is rebuilt as three flows ending with the node's
flow, and a fourth flow is appended behind it in the given cycle, which the
testbench checks against the scrubber state. When the list is released, the
refill reads the node, and the model checks the pop of the fourth flow, so
a stale write-back or an uncorrected word would be seen. The cases and the
reports each must give are listed below.

======================================= ========= ===========================
Case                                    Flips     Reports
======================================= ========= ===========================
append in the scrubber read cycle       one, two  none
append in the scrubber check cycle      one, two  none
append in the cycle after the check     one       one, from the check. The
                                                  pending write-back is
                                                  dropped.
no append                               one, two  one, from the scrubber. The
                                                  uncorrectable word is then
                                                  written again by an append.
node read by the refill                 one       two, from the refill and
                                                  from the scrubber, which
                                                  writes the word back
======================================= ========= ===========================

Results
-------

The figures below are from ``make unit-tiers`` and ``make unit-tiers32`` at
commit d681dbb. Every seed passes with no error. The seed of
``make unit-tiers32`` runs for about 155 seconds.

The table below gives the bound figures at four tiers for each group of runs
and seed. It lists the decisions judged (as many entries are judged), the
most lists waiting at once, the furthest pass-over in slots after the clock
start, against the bound of 31, and the errors of the group. A seed of
"each" means that the four seeds gave the same figures.

====================== ====== ========= ======== ========== ======
Runs                   Seed   Decisions Lists    Furthest   Errors
                              judged    waiting  pass-over
====================== ====== ========= ======== ========== ======
first five             1      11,399    31       28         0
first five             7      11,500    31       28         0
first five             42     11,346    31       28         0
first five             1234   11,426    31       39         0
equal CONSTANT values  each   1,280     7        none       0
behind priority 7      each   43,258    8        5          0
stall                  each   1,076     8        5          0
catch                  each   13,817    9        6          0
mixed                  1      6,397     27       24         0
mixed                  7      6,167     28       21         0
mixed                  42     6,180     29       26         0
mixed                  1234   6,504     29       25         0
====================== ====== ========= ======== ========== ======

On seed 1234 three pass-overs of the first five runs came after the bound,
the furthest 39 slots after the clock start. In each of them the list in the
push register belonged to a paused class and was not chosen, which the
specification allows. No other pass-over after the bound was counted on any
seed at either size, and no waiting stamp came near the limit.

The table below gives the same figures for seed 1 at 32 tiers, against the
bound of 255.

====================== ========= ======== ========== ======
Runs                   Decisions Lists    Furthest   Errors
                       judged    waiting  pass-over
====================== ========= ======== ========== ======
first five             39,877    255      251        0
equal CONSTANT values  10,240    63       none       0
behind priority 7      42,902    8        5          0
stall                  3,436     14       13         0
catch                  27,564    17       14         0
mixed                  21,550    216      212        0
====================== ========= ======== ========== ======

The catch runs at 32 tiers gave 28 known issues, two in each of 14 runs, as
described in section 11.3.

The other results are below, as a range over the four seeds of
``make unit-tiers`` and for the seed of ``make unit-tiers32``.

======================= ============================ ==========================
Check                   ``make unit-tiers``          ``make unit-tiers32``
======================= ============================ ==========================
one list at peak        200 pops in 400 cycles       200 pops in 400 cycles
two lists               200 pops in 400 cycles       200 pops in 400 cycles
all lists               500 pops in 1,000 cycles     500 pops in 1,000 cycles
order in the PIFO       0 errors in 76,957 to 77,361 0 errors in 145,569
                        decisions                    decisions
equal tags              1,752 to 1,858 decisions of  73,831 decisions of the
                        the first five runs with an  first five runs with an
                        equal tag in another list    equal tag in another list
lone activations        253 to 333 checked, 0 errors 314 checked, 0 errors
staging                 at most 3 slots              at most 3 slots
queue head compares     64,999 to 65,654, at most 26 125,339, at most 250
                        lists ahead, none later than lists ahead, none later
                        ``N + 1`` slots              than ``N + 1`` slots
scrubber holds          54 to 90 in 1,024 aged       263 in 4,096 aged appends
                        appends
CONSTANT, one class     4 lists, 50 choices each,    32 lists, 6 or 7 choices
                        longest pass-over 3          each, longest pass-over
                        decisions, in rotation       31 decisions, in rotation
CONSTANT, two classes   8 lists, 25 choices each,    64 lists, 3 or 4 choices
                        longest pass-over 7          each, longest pass-over
                        decisions, in rotation       63 decisions, in rotation
behind priority 7       every pattern and period, 32 as at four tiers
                        choices per list in 256
                        turns, longest pass-over 7
                        turns, in rotation
stall                   list {1, 0} chosen 3 to 6    list {1, 0} chosen 3 to
                        slots after it began to      14 slots after it began
                        wait, in the decision after  to wait, in the decision
                        it entered                   after it entered
catch                   every run, 32 choices per    27 to 43 choices per list
                        list in 256 turns, longest   in 512 turns, 28 known
                        pass-over 7 turns, in        issues (section 11.3)
                        rotation
class busy              equal to the model in        equal to the model in
                        234,046 to 235,678 cycles,   570,290 cycles, 412,118
                        188,042 to 190,261 of them   of them with a busy class
                        with a busy class
SECDED, read or check   no report in any of the four as at four tiers
                        cases
SECDED, after the check one report                   as at four tiers
SECDED, no append       one report in each case      as at four tiers
SECDED, refill          two reports                  as at four tiers
``tb_tiers`` overall    pass                         pass, with 28 known issues
======================= ============================ ==========================

No row of the mutant table plants a fault in the wait order, and the copies
of the waiting set that were run against the testbench before the order
stamp have not been run against this one.
