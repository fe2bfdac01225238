===========================================
Agouti-TM Scheduling Verification
===========================================

.. sectnum::

Reference models
================

The scheduling side of the top-level verification is one SystemVerilog
package, ``agt_sched_pkg`` (``dv/model/sched/``), of plain classes. It holds
an exact WFQ schedule, a model of the tiered discipline as the interface
specification states it (Section 6, Scheduling), the directional p-median
program that chooses tier weights, the measurements of the scheduling
targets and the top-level scenarios. Nothing in it is derived from the RTL.

Exact WFQ
---------

``agt_sched_wfq`` computes the packet-by-packet WFQ schedule of a set of
packets on one 100 GbE link. Each packet gets a start tag ``S = max(F_prev,
V(a))`` and a finish tag ``F = S + W x INV_WEIGHT`` at its arrival ``a``, where
``V`` is the GPS virtual time (Tiered-Service Fair Queueing thesis, Section
3.3). The link serves the smallest finish tag among the packets present.
Equal finish tags go to the lower list id ``{class, tier}``, the order in
which the block's rank key breaks ties, and then to the earlier arrival. A
flow's weight is ``1 / INV_WEIGHT`` of its tier.

Time is kept in ticks of 1/125 cycle, so that one byte on the wire is exactly
four ticks at 31.25 bytes per cycle and link times stay integral. The work
``W`` of a packet in the tags and in GPS is its length plus 20 bytes of
preamble and gap, which makes the fluid system serve exactly the wire's
rate. For packets of one length this gives the same order as the block's
``L x INV_WEIGHT`` tags. GPS virtual time is a double and advances at 0.25
byte per tick over the sum of the weights of the flows busy in GPS.

A departure is the end of the frame on the wire. ``rate_divisor`` slows the
link by an integer factor, which the late-activating flow scenario uses for
a class shaped to 10% of the line.

Tiered discipline
-----------------

``agt_sched_tier`` holds the class, tier and flow tables and implements the
discipline of the interface specification in two ways.

Both follow the rank key ``{7 - PRIO, value, tie}``. The tie is the list id
``{class, tier}`` for the tag programs (START_TAG and FINISH_TAG) and zero
for the others, and equal keys go in the order they entered the PIFO. Lists
of one tag class with equal tags are therefore served in list order, and
lists of one CONSTANT value take turns. ``V[c]`` is the start tag of the
last packet of a tag program to start on the wire. It never moves
backwards, and a rank computed ``V_LATENCY`` cycles or more after a first
beat sees the move. ``V_LATENCY`` is 2 cycles, the latency that the
interface specification gives (Section "Virtual time").

``ideal_order()`` gives the exact decision order when every packet is queued
before the first decision. Flows are activated in arrival order, each list
is a FIFO of flows, a continuation is appended at its decision and the list
of the earliest key is served. Having no time, it moves ``V[c]`` at each
decision rather than at the wire. The two give the same start tags while
every continuation's ``F_prev`` is at or past ``V``, and ``ideal_v_binds``
counts the ranks for which this was not so. The scenario that checks an
ideal order prints that count. Tags are kept unwrapped in 64 bits, so
ordering them is what the block's 32-bit serial compare must reproduce. The
order is exact for the block when every list holds at least two backlogged
flows of one packet length, because the block's continuation latency is then
hidden behind the other flows of the list. Flows must start with ``F_prev``
at or behind ``V``, as after reset.

With its carry argument set, ``ideal_order()`` starts from the ``V`` and
``F_prev`` that the previous call left instead of from reset, as a class does
after a program change, and ``ideal_v_of()`` and ``ideal_fprev_of()`` return
them. The packets of the call must then arrive after those of the previous
call have all left, so that ``V`` stands still while they are ranked. A flow
may then start ahead of ``V``, and ``ideal_v_binds`` still counts the
continuations that found ``V`` past their ``F_prev``.

The rule check (``arrive()``, ``pause()``, ``depart()``) replays the observed
traffic and decides, for each departure, whether the choice was legal at the
moment it was made. The exact cycle of a decision and of a list append is
not visible at the ports, so each is bounded by a window, and a choice is an
error only when it is wrong for every timing inside the windows. The
windows are set by the bounds below. The first beat of every packet is
visible, so ``V`` at any cycle is known up to the start tag ranges of the
packets sent.

============== ======= ===========================================================
Bound          Default Meaning
============== ======= ===========================================================
act_min        4       last beat accepted at the source to list append, least
act_max        256     the same, most
cont_max       64      decision to the continuation's list append, most
lead_min       8       decision to first beat at the MAC, least
lead_max       576     decision to first beat at the MAC, most
merge_max      48      last beat accepted to the block's arrival time stamp
wheel_early    280     append ahead of the due cycle, most
wheel_late     512     append after the due cycle, most
entry_max      6       list append to its PIFO entry when no list waits, most
pause_lag      16      i_mac_pause change to its effect on decisions
rate_lag       64      class configuration write to its effect on decisions
wait_span      64      decisions looked back to bound the waiting lists
stage_ahead    3       lists ahead of a new list in the staging order, most
lists          256     lists of the block (8 x TIERS), which set ``B = lists - 1``
v_latency      2       first beat at the MAC to the first rank that sees its V
v_history      128     cycles of V the block keeps, and cycles after reset in
                       which a rank takes V of its ranking cycle
reset_cycle    unset   cycle of the block's reset, the first arrival when unset
============== ======= ===========================================================

``lead_max`` covers the lead and one packet of MTU size (``20 + ceil(9216/64)
= 164`` beats, which as 64-byte frames take 441 cycles at line rate) with a
margin of 135 cycles for the path from the decision to the MAC port. ``wheel_early`` is the bound of the
interface specification (Section 6.4). A flow's append window is the
later of its arrival window and the window of its previous decision, pushed
to the wheel release window around its head packet's due cycle when it is
paced. The due cycles come from the port events by the rule of the pacing
measurement below, and the PACING program's value lies between the due
cycle and ``merge_max`` cycles after it, because the block takes the merge
cycle as the arrival. An unpaced flow is due at its arrival, so under PACING
its value is taken as under ARRIVAL. A continuation whose packet was queued
before the decision keeps its exact place among the continuations of its
list.

A decision is also no earlier than the first cycle at which the packets of
the record chosen before it leave fewer than 20 beats to be sent, the packet
just before it counted as one beat (Interface Specification, Section 4). A
packet whose first beat is later than a cycle has all its beats to send
then, and one whose last beat is later has at least one. Packets outside the
record and empty decisions only add beats, so this floor holds for a record
of some flows only. With 64-byte packets and a MAC that takes a beat every
cycle it narrows a window to about 25 cycles, and with 1,024-byte packets at
line rate to about two packet times.

Start tags are carried as ranges. A flow is taken to be ranked two cycles
before its append, so its ranking window is the append window moved two
cycles earlier. Its time cycle lies between the head packet's arrival, or
its due cycle when the flow is paced, and ``merge_max`` cycles after it.
The start tag takes ``V`` of the time cycle or of the ranking cycle by the
rule of the interface specification (Section "Virtual time"), and the range
covers every pair of cycles that the two windows allow. ``V`` of the time
cycle is admitted only for a ranking cycle at most ``v_history - 1`` cycles
after it, in the same lap of 2^30 and ``v_history`` cycles or more after
reset. ``V`` of the ranking cycle is admitted only over the ranking cycles in
which one of the fallbacks can hold, and after a lap boundary only from the
boundary on. A block that takes ``V`` of the ranking cycle where the time
cycle is required is therefore flagged where the two ranges do not overlap.

The check is weak here with the default bounds. An activation may be ranked
up to 254 cycles after its arrival and a continuation up to several hundred
cycles after its decision window opens, so most ranks admit both values of
``V``. The unit cases with narrow windows show the difference. When
``reset_cycle`` is not set, the first arrival stands for the reset, which is
the latest it can have been, so ranks in the 128 cycles after it admit ``V``
of the ranking cycle too.

The rule check reports the errors below.

============ ================================================================
Error        Raised when
============ ================================================================
unknown      the packet never arrived or has already left
flow order   the packet is not its flow's head
early        the flow cannot have been listed, for example a paced flow chosen
             far ahead of its due cycle
paused       the class was paused over the whole decision window
list order   another flow of the same list was surely appended first
priority     a list of a higher PRIO was surely listed and surely eligible
rank         every possible head of another list of the same PRIO had a
             smaller value than the chosen one
tie          under a tag program, every possible head of a lower list of the
             same PRIO had a value at most the chosen one
============ ================================================================

A list constrains a decision only when its class is enabled, has no maximum
rate and was not paused at any time in the window. A class under its
minimum rate goes ahead of every other class, and the bucket is not visible
at the ports, so the rank and priority comparisons are skipped, and the
decision is counted as not judged, when an enabled class may have had a
minimum rate at any cycle from ``rate_lag`` cycles before the decision window
to its end. The model keeps the spans in which a minimum rate may have been
in force from the cycles of the class configuration writes, which a scenario
passes with each write. A minimum rate set with no cycles holds from the
start of the record, and a clear with no cycles leaves its span open to the
end of the record, so a write without cycles can only take decisions out of
the check. Equal keys of the other programs go in PIFO entry order, which
the check follows only through the wait order below, and only for keys of
one value (CONSTANT values that no blocked class raised).

A decision passes over a waiting list ``W`` when it chooses a list that
``W`` precedes in the wait order (Interface Specification, Section 6.3). The
check raises a priority or rank error when it chooses a list while a surely
listed list of a higher PRIO, or with a surely earlier key, waits. It raises
a turn error when it chooses a list while a surely listed list of the same
key of one value waits, and the chosen list surely began to wait after it.
A list began to wait no earlier than its last decision, or than the first
append to it if it was never chosen, and no later than the later of its last
decision and the least append bound of its flows. A list emptied by its
decision begins to wait again at the first append after it. The slots
between two cycles are counted from the decision windows, and from the
decisions in between when ``W`` began to wait at its own decision, one a
slot. The error is not raised, and the pass-over is counted with its case,
when one of the cases below may hold. They are taken in the order given.

============================== ===================================================
Case                           Allowed when
============================== ===================================================
before its first compare       the decision may lie within ``entry_max`` cycles of
                               the wait of ``W``, plus one cycle for each list
                               that may have become non-empty up to
                               ``stage_ahead`` cycles before it
within B slots of its wait     more than four lists may have waited since ``W``
                               began to wait, and the decision may lie within
                               ``B`` slots of that
within B slots of four lists   more than four lists may have waited in the ``B``
ahead                          slots before the decision, and four other lists
                               that may precede ``W`` (of a higher PRIO, or with
                               a head chosen in those slots or held now whose key
                               is at or before that of ``W``) may have been
                               non-empty then
ineligible list took the push  a list of a class other than the chosen one that
                               may be paused or over its maximum rate in the
                               window, with a key that may precede that of ``W``,
                               is non-empty
list of its key entered during turn errors only: more than four lists may have
the wait                       waited, and the chosen list has not yet passed over
                               ``W`` by this case in the present wait of ``W``
stamps clamped                 turn errors only: ``W`` may have waited for more
                               than 2^18 cycles
============================== ===================================================

While at most four lists wait, no list is in the queue and no rotation is
made, so ``W`` takes a place among the four once it leaves the staging
order, and from its first compare every slot puts a list that precedes
``W`` into the PIFO. The check therefore keeps to the first case unless more
than four lists may have waited in the spans that the other cases name, and
a later decision that passes over ``W`` is an error, as before. The second
and third cases are the first bullet of the specification with its clock
started by the wait or by a lost rotation. The specification bounds how long
a list can meet four lists ahead of it only by ``B`` after each meeting, so
the third case is wide: any four lists of earlier or equal keys that were
busy in the ``B`` slots count, whether they waited or sat in the PIFO. The
fourth case is the second bullet. Eligibility is per class, and the chosen
class was eligible at the decision, so a list of that class cannot be the
ineligible list however its pauses fall in the window. The last two cases
are the third and fourth bullets.

The number of waiting lists is bounded from the port events. One list
enters in every two-cycle slot, and a slot whose pop leaves the popped list
non-empty only swaps a waiting list for it, so the count falls by one in
every other slot. Every append that may find its list empty counts as a
list that starts to wait, every pop that may leave a flow in its list counts
as a slot with a swap, and the free slots are the pops without a swap plus
the slots surely passed between the decision windows. The largest excess of
arrivals over free slots since any earlier decision, over the last
``wait_span`` decisions and carrying the bound recorded at the oldest, is
the bound, cut to the number of lists that hold a flow not yet chosen. It is
kept for every decision window and for the gap before it, and before the
first span kept any number of lists may wait.

With ``count_must_wait`` set, the check also counts the decisions at which
more than four lists must have waited. Every list that becomes non-empty,
and every list chosen that keeps a flow, needs one entry to the PIFO, and
at most one list enters in a slot. The needs surely made from one cycle to
the end of a decision window, less the slots between them, are therefore a
least number of lists waiting then. A need of a decision is taken no
earlier than the release of a paused class. ``sched3_wait_bound`` sets it.

The rule check prints with its result the decisions, those judged on rank,
those judged on the waiting rule, at which no list that may precede the
chosen one falls under one of the cases, and those at which more than four
lists may wait. It then prints the decisions not judged on the waiting rule
by the first case met, and the pass-overs allowed by error kind and case.
The figures are given in Section "Waiting lists" of the results at the top
level.

``lists`` is 256 unless a test sets it. The ``sched3`` tests of
``dv/tb/agt_tests_sched3.svh`` set it to ``8 x TIERS`` of their build. The
``sched3_prog`` tests run at the reduced size with the default, so a
pass-over is allowed there within 255 slots where the block gives 31. The
first wait of a list is seen only after its append window, which closes
``act_max`` (256) cycles after its arrival, so at the reduced size a first
wait is flagged only once it is longer than about 320 cycles. The waits of a
list that continues are seen within ``cont_max`` of its decision.

Blocked entries of a time-based program that keep their place behind a
chosen value (interface specification, Section 6.3) are given that value as
their upper bound, when their class may be paused or over its maximum rate
in the window, or a minimum rate may be in force. Only such a class can hold
an entry ahead of the chosen one, so the values of the others are left as
they are.

Start tags follow the limit of the interface specification (Section 6.1). A
start tag more than ``3 x 2^27`` past ``V`` of its ranking cycle is taken as
that ``V`` plus ``3 x 2^27``. The ideal order takes ``V`` at the decision, the
timed run ``V`` of the append, and the rule check the range of ``V`` over the
ranking window. A list of a tag class enters the PIFO with its tag taken
against ``V`` of that cycle (the window of Section 6.3). The ideal order and
the timed run apply the window at the entry. The rule check knows neither the
cycle of the entry, which lies between the append and the decision, nor
whether the list waited outside the PIFO with its tag as ranked, so the range
of a key covers both values. ``V`` takes the start tag that the decision
carries, which is the value the list entered with, less the work under
FINISH_TAG. While every decision sends its packet and no weight exceeds
8,191, the limit changes no tag, and the window changes only a tag that
``V`` has passed by more than 2^30.

``discard()`` takes the empty decision of a flow whose head packet was freed
by a DISCARD flush (Interface Specification, Section 7.7), with the cycles
between which it was made. The head was ranked when it became head-of-line,
so the flow keeps the ``F_prev`` of that rank. The decision moves no ``V``,
adds no beats to the lead and is judged like any other. Packets freed behind
the head were never ranked and are not passed to ``arrive()``.

Timed run
---------

``agt_sched_tier_run`` steps the same discipline cycle by cycle on a given
set of arrivals and a MAC that drains at 100 GbE with the credit rule of the
testbench's MAC model. A flow is appended to its list at its arrival or at
its decision, with no latency, and ranked by the key above. ``V[c]`` moves at
the packet's first beat in the run and is seen ``V_LATENCY`` cycles later,
or one cycle later when ``V_LATENCY`` is 0, because the appends of a cycle
are taken before its beat. A list enters the PIFO as soon as it becomes non-empty, so no list waits outside it
and none is passed over. It has two timings, listed below. Shapers, minimum rates and the pacing wheel are
not modelled, so it serves only classes that use none of them.

================ ===============================================================
Timing           Decisions
================ ===============================================================
no lead          one in each cycle in which the wire can take a first beat,
                 which is the discipline with nothing decided ahead
budget           one every two cycles while fewer than 20 decided beats (the
                 lead) have not left, with the decision two cycles before
                 counted as one beat, each reaching the wire no sooner than 8
                 cycles after its decision
================ ===============================================================

The fairness scenario runs both on the block's arrivals and prints their
figures against exact WFQ beside the block's. It then compares the block's
departure order with the budget run and prints the first packet where they
differ, with the PIFO contents of the model at that decision, and lists the
latest and earliest packets of the no-lead run with their tags, their
places in their lists and their exact WFQ tags. With ``+sched_debug`` it
also prints each packet that the model and WFQ send on the other side of
those two. Last, it lists the block's first three packets outside the
window in departure order, each with its WFQ tags, the same packet in the
budget run and up to 12 nearby packets that the block and WFQ send on
opposite sides of it.

Directional p-median
--------------------

``agt_sched_pmedian.choose()`` solves the directional p-median problem of
the Tiered-Service Fair Queueing thesis, Section 2.3, by dynamic
programming in ``O(n^2 p)``. Each of the ``p`` supply points is the largest
demand it serves, and the total excess of supply over demand is the least
possible. ``tier_of()`` maps a demand to the smallest supply point at or
above it, and ``inv_weight()`` turns a supply point into an inverse weight,
the highest rate getting 64. A write of ``INV_WEIGHT`` above 8,191 is refused
(Interface Specification, Section 6.3), so the demand spread must stay within
128 at that base, and a larger inverse weight is clamped at 8,191, which would
change the ratios of the tiers. The fairness tests draw rates of 1 to 100, so
no set reaches the clamp.

The largest inverse weight of the set of each fairness test is listed below,
as ``make unit-sched_model`` prints it. Each set is drawn as its test draws
it. The backlogged, on-and-off and ``_64`` tests of one shape share their set
of 256 flows, and the bursty tests draw 128. ``sched_fairness_narrow_bursty``
draws rates of 1 to 2 from the uniform shape and takes 126.

============ ==== ===== ======= ======== ========== ========== ======== =======
Tests        Seed Flows Uniform Triangle Increasing Decreasing Unimodal Bimodal
============ ==== ===== ======= ======== ========== ========== ======== =======
backlogged   1    256   2,123   784      734        2,940      337      752
bursty       1    128   2,958   784      1,708      2,455      337      484
bursty_64    2    128   1,430   2,565    1,106      3,343      422      608
============ ==== ===== ======= ======== ========== ========== ======== =======

``agt_sched_demand`` draws demand sets from the six distributions of the
thesis, Section 2.5, with a seeded xorshift generator. The shapes on
``[0, 1]`` are listed below.

=========== =============================================================
Shape       Draw
=========== =============================================================
uniform     uniform
triangle    mean of two uniforms, peak at 0.5
increasing  density rising linearly, square root of a uniform
decreasing  density falling linearly, one minus the square root
unimodal    normal, mean 0.5, sigma 0.125, redrawn outside [0, 1]
bimodal     normal at 0.25 or 0.75 with equal odds, sigma 0.08
=========== =============================================================

Measurements
------------

Each measurement prints its figure beside the requirement's target, ends
the line with ``met`` or ``MISSED`` and returns 1 when the target is met.
The four measurements are listed below.

=============================== ============================== ===========
Class                           Figure                         Target
=============================== ============================== ===========
``agt_sched_fairness``          packets whose last beat is      99.9%
                                within 588 cycles (1.47 us) of
                                their exact WFQ departure
``agt_sched_pacing``            paced packets whose first beat  99%, and
                                is within 256 cycles (640 ns)   none more
                                of their due cycle, early or    than 256
                                late                            cycles early
``agt_sched_throughput``        bytes plus 20 per frame over    99.9%
                                31.25 bytes per cycle
``agt_sched_decision_rate``     decisions per cycle             0.5
=============================== ============================== ===========

Fairness runs exact WFQ over the packets that left, with each flow at its
tier weight and equal finish tags served by list and then by arrival.
Packets that arrived while their class was held count as arriving at the
release.

Pacing computes each packet's due cycle from port events alone, as the
interface specification states it (Section 6.4). Per flow, in per-flow
order, ``E[1] = A[1] x 4096`` and ``E[k+1] = max(E[k] + L[k] x
PACE_INTERVAL, A[k+1] x 4096)``, where ``A`` is the cycle of the packet's
last beat at its source port and ``E`` is kept in units of 2^-12 cycle. The
packet is due at ``floor(E / 4096)`` and departs at its first MAC beat.
Packets that never left take no place in the sequence. The scenario prints
a third line for the same packets on an ideal wire that starts each one at
its due cycle, or when the wire is free, in order of due cycle. It shows how
much lateness the offered traffic makes by itself. Throughput counts a
frame in the cycle of its last beat and cuts the window to run from one
frame end to another, so that a jumbo frame at the edge does not bias the
figure. The decision rate counts one decision per packet at its first beat.

Use from the testbench
======================

The environment extends ``agt_sched_env`` once over its own register tasks,
source drivers and MAC model, and then runs a scenario in a few lines:

.. code-block:: systemverilog

   import agt_sched_pkg::*;

   class agt_tb_sched_env extends agt_sched_env;
     // the nine tasks and three functions below, each a call into the
     // testbench's own agents
   endclass

   agt_tb_sched_env       sched_env = new(...);
   agt_sched_fairness_test test      = new("fairness uniform", sched_env, DIST_UNIFORM, 0, seed);
   test.run();
   test.summary();
   if (!test.passed()) $error("scheduling scenario failed");

Every scenario expects a block fresh from reset (``V`` at zero, every flow
idle) and the MAC model at 100 GbE. The methods of the handle are listed
below.

====================== ========================================== ==============================================
Method                 Arguments                                  Action
====================== ========================================== ==============================================
``set_class``          cls, enable, prio, lossless, rank,         CLASS_CFG and the class shapers through
                       const_value, min_rate, max_rate,           agt_class, with the testbench's own pool
                       max_burst, output pslverr                  settings
``set_tier``           cls, tier, inv_weight                      agt_tier
``set_flow``           flow, cls, tier, pace_interval             agt_flow (PACE_INTERVAL, then FLOW_CFG)
``apb_write``          address, data, output pslverr              one APB write
``apb_read``           address, output data, output pslverr       one APB read
``send``               flow, cls, length, output id               queues one packet on a source and returns at
                                                                  once with a unique id
``set_pause``          mask                                       drives ``i_mac_pause``
``set_mac_full_rate``  full                                       MAC takes a beat every cycle (1) or drains at
                                                                  100 GbE with 20 bytes per frame (0)
``wait_cycles``        cycles                                     waits on ``i_clk``
``now``                                                           returns the current cycle
``record``             ref packets                                every packet sent since ``clear_record``,
                                                                  with its arrival, first and last beat cycles
``clear_record``                                                  starts a new record
====================== ========================================== ==============================================

In the record, ``arrival`` is the cycle in which the packet's last beat was
accepted at its source port, and ``first_beat`` and ``last_beat`` are the
cycles of its first and last beats at the MAC. Each is -1 until it happens,
and a dropped packet never leaves. The packet is matched by id, which the
scoreboard already tracks. The lossless classes that scenarios configure
must admit their preloads (at most 4,096 cells) without holding the sources
for good.

The models can also be used on their own. ``agt_sched_fairness.add_schedule()``
takes a record and a map from flow to inverse weight, and
``agt_sched_tier`` takes ``arrive()`` and ``depart()`` calls in cycle order.

Scenarios
=========

Each scenario is a class with ``run()``, ``passed()`` and ``summary()``.
Its constructor takes a name, the handle, the scenario's own arguments and
an optional seed. The own arguments are length and lists for the rate test,
profile for the throughput test (a length, or 0 for IMIX) and shape and
reactivate for the fairness test. Every scenario with traffic also replays its record through the rule check,
which must report no error. The scenarios and their checks are listed below.

========================================= ===================================================================
Scenario                                  Checks
========================================= ===================================================================
``agt_sched_rate_test``                   64 flows of 48 packets of 64 or 65 bytes, on one list or two, loaded
                                          while paused and drained by a MAC at one beat a cycle. Decision rate
                                          over the middle 80% at least 0.5 per cycle, departure order equal to
                                          the ideal tiered order.
``agt_sched_throughput_test``             2,000 flows over 32 tiers of one lossy class, 200 Gb/s offered for
                                          24,000 cycles, lengths 64, 65, 129, 256, 1,518, 9,216 or simple IMIX
                                          (64, 576 and 1,518 bytes at 7:4:1). Throughput over the last 20,000
                                          cycles at least 99.9%.
``agt_sched_fairness_test``               256 flows on 32 tiers chosen by the p-median program from one of the
                                          six distributions (rates 1 to 100), FINISH_TAG, 1,024-byte packets,
                                          loaded while paused and kept four packets deep for 40,000 cycles.
                                          With the reactivate argument set, flows go on and off for 2,000 to
                                          8,000 cycles.
                                          Fairness at least 99.9%, and the timed runs of the tiered
                                          model reported beside it. The tests whose names end
                                          in ``_64`` use 64-byte packets.
``agt_sched_late_flow_test``              The thesis's late-activating flow (Section 4.1.2). Three flows of one
                                          tier are backlogged, a fourth joins between the second and third
                                          decisions of a class shaped to 10%, 100 to 200 cycles after the
                                          second packet starts. Packets of 1,344 to 1,518 bytes, so that the
                                          decisions are 436 to 492 cycles apart. Decision order 1, 2, 3, 1, 2,
                                          4, 3 and the late flow no more than n - 2 = 2 places behind WFQ.
``agt_sched_wrap_test``                   Four flows at INV_WEIGHT 4,095 and 8,191, two per list, with packets
                                          of 7,168 to 9,216 bytes, send rounds of 90 packets, each loaded
                                          while paused and drained before the next, until V has passed 2^32
                                          (four rounds at 9,216 bytes, five at 7,168). Every round leaves in
                                          the ideal order carried from the round before. On drawn seeds the
                                          first packets of a round arrive one at a time in a drawn order. An
                                          idle flow comes back while V is 2^31 to 2^32 past its F_prev modulo
                                          2^32, at the first decision of a round with six more inside that
                                          range and 30 after it, and must restart at V with at most three
                                          packets going ahead of it.
``agt_sched_pause_test``                  Class 1 (PRIO 6) preloaded, class 0 (PRIO 2) at line rate, class 1
                                          paused for 8,000 cycles. Class 1 starts at most 20 beats plus two
                                          of its packets after the pause, class 0 fills the line during it, class 1
                                          resumes within 1,200 cycles (the decided class 0 work takes about
                                          600) and then holds the line.
``agt_sched_pacing_test``                 32 flows paced at 2 Gb/s with 64 to 1,518 bytes, RANK PACING.
                                          Pacing at least 99%, none more than 256 cycles early.
``agt_sched_pacing_mixed_test``           16 flows paced at 2 Gb/s with 64 to 1,518 bytes in class 1 (PRIO 5,
                                          RANK PACING), each offered 10% above its pace, beside 32 unpaced
                                          flows of simple IMIX in class 0 (PRIO 1), the port loaded to 80%
                                          with the frame overhead, for 40,000 cycles. Pacing of the packets
                                          due after the first 2,000 cycles at least 99%, none more than 256
                                          cycles early. With the overload argument class 0 is offered 120%
                                          of the line, the share is only reported and none may be more than
                                          256 cycles early.
``agt_sched_horizon_test``                Three flows paced at 4,094, 4,095 and 4,096 slots a packet send two
                                          packets each, one flow at a time, with the first packet's last beat
                                          placed in a slot of TIME so that the second is filed exactly 4,094,
                                          4,095 and 4,096 slots ahead. The first packet's last beat 32 to 96
                                          cycles into its slot, every packet within one slot of its due
                                          cycle, each second packet checked against its due cycle by name,
                                          and the second packets in order of due cycle.
``agt_sched_refusal_test``                Raw CLASS_CFG writes: tag programs and mixed programs sharing a
                                          PRIO, programs 5 to 7, a disabled class, a class changing its own
                                          program. PSLVERR as the specification states and no change on a
                                          refused write.
``agt_sched_tie_test``                    Four lists of one class (four tiers of one weight) with two flows
                                          each and eight packets of one length (512 to 1,518 bytes) per flow,
                                          loaded while paused, the lists made non-empty from the highest tier
                                          down, one flow at a time. Under START_TAG or FINISH_TAG every round
                                          of equal tags leaves in list order, lowest tier first. Under
                                          CONSTANT the first four departures visit the tiers from the highest
                                          down. Departure order equal to the ideal tiered order.
========================================= ===================================================================

The fairness scenario ranks by finish tag, the order WFQ serves in. With
START_TAG a flow at 1/100 of the top rate leaves up to one of its own packet
times early, far beyond 588 cycles. Note that every flow starts backlogged
at the same instant, so that its tags and the WFQ tags differ by the same
offset. A flow that joins a running class starts at ``V``, the start tag of
the last packet sent, which can lie far behind the GPS virtual time after a
low-weight packet. The reactivating figure measures that cost.

The late-flow, wraparound and tie scenarios run their hand-written stimulus
on seed 1 and draw nothing: flows 1 to 4 with 1,518-byte packets and the join
200 cycles after the second start, flows 5 to 9 in tiers 0 to 2 with
9,216-byte packets and each round sent at once, and tiers 0 to 3 with flows
20 to 27, PRIO 3, 512-byte packets and CONST_VALUE 0x12345. Every other seed
draws their flow ids, tiers, lengths and waits within the ranges above, so
that it runs its own stimulus and reaches the same situation. The horizon
scenario draws its flows, their order, the length and the place in the slot
on every seed, seed 1 included, because its placement of the first packet
replaced the earlier stimulus.

The two waits of the late-flow and wraparound scenarios for a packet to start
are bounded, and a check fails if the bound is reached. The second packet of
the late-flow scenario must start within 20,000 cycles of the release, and the
backlog decision after which the idle flow of the wraparound scenario returns
must start within 100,000 cycles of the release of its round.

The horizon filing follows from the pacing rule (Interface Specification,
Section 6.4) and the timing wheel of the agt_pace datasheet (Section 4). With
PACE_INTERVAL = slots x 2^20 / L for packets of L bytes (L of 512, 1,024,
2,048 or 4,096), the second packet is due ``L x PACE_INTERVAL / 4096 = slots x
256`` cycles after the first packet's arrival, at the same place of a slot
``slots`` slots later. The wheel files the flow by the slot of its release
cycle, 24 cycles (RELEASE_LEAD) before its due cycle, less the release
pointer, which is the slot of the current cycle in an idle wheel. The filing
is made at the first packet's decision, or at the second packet's activation
when that packet arrives after the decision. Either comes within the second
packet's beats and the idle latency (42 cycles, last ingress beat to first
egress beat) of the first packet's last beat, 106 cycles at 4,096 bytes. The
distance is therefore exactly ``slots`` when the first packet's last beat lies
24 cycles or more into its slot and the filing in the same slot. The scenario
reads TIME to find the slot boundaries, sends so that the first packet's last
beat lands 40 to 64 cycles into a slot and checks that it landed 32 to 96
cycles in, which leaves 8 cycles for the reading of TIME at the front and 50
cycles or more for the filing at the back. The flow due 4,094 slots ahead is
then filed into the last wheel slot (``pace:cp_horizon_less_2``), and the
flows due 4,095 and 4,096 slots ahead are parked (``pace:cp_horizon_less_1``
and ``pace:cp_horizon``) and re-filed at a later hand-over. The cover points
are not visible to the scenario, and ``make coverage`` reports them. The
earlier version sent the three flows at one place of a slot, where the filing
can fall one slot short when the due cycle less the lead and the filing lie in
different slots.

The horizon scenario runs for about 1.05 million cycles, and the wraparound
scenario ends in cycle 177,614 on seed 1 and 180,898 on seed 2 at the top
level (``make top-sched_wrap-seed<n>``), within its limit of 400,000. The
others run for under 100,000 cycles each.

Top-level cases
---------------

Four cases of the second review (Agouti-TM Design Review, rows R18, R19, R20
and R22) run at the top level only, from ``dv/tb/agt_sched_cases.svh``, on
the same scenario base and rule check. They are listed below.

========= =======================================================================================
Case      Stimulus and checks
========= =======================================================================================
case_1    Four flows of paused class 1 wait with a 9,216-byte packet each, and one is
          DISCARD-flushed in each of 20 rounds, with a 64-byte packet to the flushed flow in
          every other round. The flush stays busy until the pause ends, every other packet of
          the round is sent, and 64-byte traffic at 1.2 times the line then fills the line.
case_2    A flow of paused lossy class 1 is DISCARD-flushed, moved to class 3, which is paused
          in turn, and sends new packets after a delay. The flush stays busy while class 1 is
          paused, no new packet starts before class 3 is released, and no flushed packet is
          sent. Four flows, delays of none, 1 to 32, 33 to 128 and 129 to 400 cycles in a drawn
          order, one to three flushed packets of 64 to 9,216 bytes, two new ones of 64 to 1,518
          bytes, class 3 paused for 2,000 to 4,000 cycles. The first new packet of the flow
          without a delay is 64 bytes on every seed.
case_3    Virtual time never moves backwards: X's second packet waits for 1,020 to 1,024
          light packets, Y follows X at once, and W1 and W2 send at most four packets in a row
          after they join. One length of 1,400 to 1,518 bytes, drawn flows with W1, W2, R1 and
          R2 on four sources, a warm-up of 3,000 to 5,000 cycles.
case_4    Two phases. In the first H (class 2, PRIO 6) and M (class 1, PRIO 2, minimum 50 Gb/s)
          are backlogged with 64-byte packets, and M must get its minimum over 40,000 cycles
          less the allowance. In the second M's minimum is cleared, and 24 flows of H in tiers
          1 to 3 (inverse weights 64, 128 and 256) are offered 90% of the line and M 10% for
          30,000 cycles. No packet of M may start from cycle 2,000 of that phase to its end,
          and at least 10,000 decisions must be judged on rank.
========= =======================================================================================

Every case also replays its record through the rule check, which must report
no error. No decision of the first phase of ``case_4`` is judged on rank,
because M has a minimum rate throughout it. In the second phase every
decision whose window starts ``rate_lag`` cycles or more after the clearing
write is judged. That phase sends 14,648 packets of 64 bytes, about 90% of
them of H, and the phase starts once the first has drained, so the 10,000
leaves a wide margin. Eight flows a tier keep each list of H listed while its
flows wait the 17 to 19 cycles of their continuations. Tier 3 is offered
about 0.15 packets a cycle and, with tiers 1 and 2 served what they are
offered, is served about 0.08, so it stays backlogged, and a choice of M
while it holds a flow would break the priority rule.

The ranges of ``case_2`` and ``case_3`` above are drawn on every seed but 1.
Seed 1 runs their hand-written stimulus, which the Top-Level Verification
Plan lists (Section "Seeds of the directed tests").

The bursty fairness tests (``sched_fairness_<shape>_bursty``,
``sched_fairness_narrow_bursty`` and ``sched_fairness_<shape>_bursty_64``)
run from ``dv/tb/agt_sched_bursty.svh`` on the fairness scenario of the
model, because they follow each packet's fate in the testbench and a packet
dropped at ingress leaves the flow's three places free. Their traffic and
figures are given in Section "Fairness". The fairness figure must reach
99.9%, and the tier rules must hold.

Spread of finish tags
---------------------

Values of one priority are compared as serial numbers, so they must lie
within fewer than 2^31 consecutive values (Interface Specification, Section
6.3). Under FINISH_TAG the spread of one class follows from the lead and the
field limits. Below, ``W_max`` and ``W_min`` are the largest and least
INV_WEIGHT of the class and ``MTU`` is the MTU register, at most 16,383
bytes. A write of INV_WEIGHT with any of bits 15:13 set is refused, so
``W_max`` is at most 8,191.

A head is ranked at ``max(F_prev, V) + L x W``. Let ``q`` be the last
packet of flow ``X`` to start on the MAC port. ``V`` took the start tag of
``q`` then, so ``F_q`` is at most ``V + MTU x W_max``. Every packet of ``X``
decided after ``q`` adds its work to ``F_prev``. A flow is never decided in
two consecutive slots, because its continuation is ranked after its
decision and appended two cycles or more later. At each decision of ``X``
its earlier packets that have not started therefore count in full against
the lead (Interface Specification, Section 4), so together they hold at
most 19 beats (1,216 bytes), and the packet decided can be of MTU size. The
head adds one more packet. A head is thus at most

``A = (3 x MTU + 1,216) x W_max``

ahead of ``V``, and a head ranked at ``V`` (a 1-byte packet) is at least
``V + W_min``, so two heads of one class can lie ``A - W_min`` apart. The
1,216 bytes are reached only when ``q`` has ended and the packet after it
waits at the MAC port, for example while ``i_mac_tready`` is low. The
figures at ``W_max`` of 8,191 and ``W_min`` of 1 are listed below.

========= =========== ======================
MTU       A - W_min   Against 2^31
========= =========== ======================
9,216     236,425,023 1,911,058,625 below
16,383    412,539,714 1,734,943,934 below
========= =========== ======================

The head's start tag is ``A`` less its own work, ``(2 x MTU + 1,216) x
W_max``, which is 278,346,562 at 16,383 bytes and below the start tag limit
of ``3 x 2^27`` (402,653,184), so the limit leaves these tags as they are.
Heads ranked from an older ``V`` lie further below it, because the time
cycle can be up to 127 cycles before the rank, and a flow can wait behind
another flow of its list, or outside the PIFO, while ``V`` moves on. The
bound does not cover such heads, and the window of the PIFO entry
(Interface Specification, Section 6.3) keeps them comparable.

``sched_tag_spread`` (``dv/tb/agt_tests_spread.svh``) drives one class to
the limits. Writes of 0xFFFF to tier 0 and 0xC000 to tier 1 of FINISH_TAG
class 2 must end in PSLVERR and leave the tiers unchanged. The tiers then
take 8,191, 6,144 and 1 (tier 2), and the MTU is 16,383 bytes. Flow H
(tier 0) queues eight packets of MTU size while the class is paused, and in
``sched_tag_spread_two`` a second heavy flow (tier 1) queues eight more. The
class is released at the line rate, and 100 cycles after the first MAC beat
(100 to 300 on the other seeds) eight light flows of tier 2 send four 1-byte
packets each.

The test computes the start and finish tag of every packet as a range from
the port events, in the order of the first beats: a packet starts at
``max(F_prev, V)`` for a ``V`` between the one seen at its arrival and the
one seen ``lead_min`` cycles before its first beat, and ``V`` takes the
start tag at each first beat. A light packet is surely listed by
``act_max`` cycles after its arrival, or ``cont_max`` after its flow's
previous decision, plus ``entry_max``. A heavy packet is 256 beats against
the lead of 20, so once a light packet is listed at most one packet of each
heavy flow can have been chosen and not yet started. The test fails a light
packet that leaves after more heavy packets with later finish tags, started
after its listing, than there are heavy flows. Every light packet must
precede such a heavy packet, so that the check is never empty. The record
must also keep the tier rules of the rule check, and no packet may be lost.

``sched_tag_range_random`` refuses 0xFFFF, 0xC000 and 0x8000 to tiers 0 to
2 of class 2 and then sets the tiers to 8,191, 6,144, 4,096 and 1, with
three flows in each. Class 0 (START_TAG, PRIO 0) has four flows. For 40,000
cycles the sources keep four packets queued each, of MTU size or random
lengths to tiers 0 to 2, of 1 to 128 bytes to tier 3 and of up to 1,518
bytes to class 0, while the MAC stops and starts and class 2 is paused and
released at random. The record of both classes must keep the tier rules,
with ``lead_max`` taken from the slowest run of the MAC, and the port must
not stay without a beat for 30,000 cycles while eligible work waits and the
MAC runs. Neither the start tag limit nor the window changes a tag in
either test, because no flow is flushed, a start tag then leads ``V`` by at
most ``(2 x MTU + 1,216) x 8,191``, and ``V`` passes no waiting tag by 2^30.

Start tags after flushed heads
------------------------------

``sched_flush_chain`` (``dv/tb/agt_tests_flush_chain.svh``) checks the start
tag limit of the interface specification (Section 6.1) where the
specification says it acts, on tags that empty decisions of flushed flows
carry ahead of ``V`` (Sections 6.2 and 7.7). The MTU is 16,383 bytes. A lossy
tag class holds flow X in a tier at INV_WEIGHT 8,191 and eight light flows in
a higher tier at INV_WEIGHT 1, with nothing else. In each round the class is
paused, X gets one packet of MTU size, and X is DISCARD-flushed. Once
OCC_CELLS of the class reads zero the pause ends, the entry of X is popped
empty and the flush completes. No packet of the class starts, so ``V`` stays
at 0 and each round moves ``F_prev`` of X by 134,193,153, up to the limit.
The class is then paused again, X gets one more packet and each light flow a
1-byte packet, and the class is released once all are listed.

Under the limit the probe of X starts at 402,653,184 at most, so its finish
tag is at most 536,846,337, and every light packet (start tag 0, finish tag
1) must leave before it. The FINISH_TAG phase runs 16 rounds and the
START_TAG phase, on a second class, 17. Without the limit these leave X's
``F_prev`` 2^31 - 393,200 and 2^31 + 133,799,953 ahead of ``V``. X's finish
tag then precedes the light tags as a serial number, and X's start tag
either precedes them or, where the serial max takes ``V``, ties with them
and goes first by list, which is why X's tier is the lower one.

Every round checks that the flush waits for the pause and completes after
it, that the packet is freed before the release and never sent, and that no
packet of the class has started. The record is replayed into the rule check
with an empty decision for each flushed head, between the release and the
read of flush done.

Self-test
=========

``make unit-sched_model`` builds ``tb_sched_model`` from
``dv/unit/sched_model/tb.f`` and runs it on the seeds in
``dv/unit/sched_model/seeds`` (1, 7 and 42). The run prints PASS only when
every check passed, and exits with an error otherwise. Every expected value is worked by hand, found by brute force or
taken from an independent implementation. The checks are listed below.

=================== ========================================================================
Group               Checks
=================== ========================================================================
WFQ by hand         equal weights, weights 1 and 1/2, a late-activating flow
                    (``V = 10 x 31.25 / 2``), V speeding up when a flow leaves GPS, unequal
                    weights across an idle gap, an idle link, equal finish tags served by
                    list and then by arrival
WFQ against GPS     20 random sets per seed of 2 to 6 flows and 150 packets. A direct GPS
                    fluid simulation with no virtual time must finish packets in finish tag
                    order, and each WFQ departure must lie within one largest frame of its
                    GPS finish (Parekh and Gallager)
p-median            a six-point set worked by hand for p = 1, 2, 3 and 6, and 120 random
                    sets from the six shapes against exhaustive search. The largest
                    inverse weight of each top-level fairness set is printed, not checked
Demand shapes       20,000 draws of each shape against the exact mean and one or two
                    interval probabilities
Measurements        targets hit exactly and missed by one, window edges, pacing interval
                    rounding, a packet due at its arrival, a fairness figure with equal
                    finish tags broken by list
Ideal order         START_TAG, FINISH_TAG, ARRIVAL, CONSTANT and PRIO orders of three flows
                    worked by hand, with equal tags in list order and equal constants in
                    turn, an order and its start tags across 2^32 at INV_WEIGHT 8,191 and
                    4,095, and START_TAG, ARRIVAL and START_TAG again, each carried from
                    the ``V`` and ``F_prev`` of the call before
Timed run           a flow ranked between a decision and its first beat starts at the V
                    before it, and one ranked after it at the new V. Equal tags of two
                    lists in list order, equal constants in entry order
Rule check          hand sequences for each error kind and their legal twins (equal tags
                    out of list order and in it, equal constants in either order, a flow
                    ranked before a first beat taken at the V before it), a list passed
                    over by the second decision after six lists became non-empty at once
                    (allowed) and after two (an error), a list passed over while a
                    paused class of a higher PRIO holds a list (allowed), a list passed
                    over by another list of its class in the window of that class's
                    release (an error, with no case allowed), and a class of
                    a higher PRIO passed over while a minimum rate is in force (not
                    judged), within ``rate_lag`` of its clearing (not judged), after it
                    (an error) and after a clearing with no cycles (not judged), and
                    unpaced flows under PACING ranked by arrival and out of it
Start tag limit     the limit and the window at their edges with ``V`` past 2^32, and
                    empty decisions of flushed heads in a START_TAG class with ``V`` at 0.
                    X (8,191) flushed four times is taken at the limit, equal to Y
                    (6,144) whose ``F_prev`` lies exactly at it, and goes first by list,
                    Y first being a tie error. X flushed three times keeps its tag 73,725
                    inside the limit and goes first by rank, Y first being a rank error
Scenarios           every scenario run on a cycle-stepped stand-in written from the
                    specification, with the start tag limit and the window, which must
                    pass, the wraparound and fairness scenarios
                    on a stand-in that serves by arrival, the wraparound scenario on one
                    that compares tags with no lap count, the START_TAG tie scenario on
                    one that serves equal tags in entry order (with a tie error from the
                    rule check) and the CONSTANT tie scenario on one that orders equal
                    constants by list, which must all fail
=================== ========================================================================

The results below were measured on 5269feb by ``make unit-sched_model``
(Verilator 5.052). The check count is the one that each log prints on its
PASS line.

======================= ====== ======== ========
Command                 Seeds  Checks   Result
======================= ====== ======== ========
make unit-sched_model   3      186 each PASS
======================= ====== ======== ========

The wraparound scenario passes on the conforming stand-in in four rounds on
seeds 1 and 42 and five on seed 7 (7,725-byte packets), with ``V`` carried
to between 4,415,957,910 and 4,713,447,375 and the idle flow back after
decision 0 of round 3 (seeds 1 and 42) and decision 28 of round 3 (seed 7).
The stand-in that serves by arrival breaks the order of every round and the
rank rule, and the stand-in with no lap count lets 33 to 37 packets go ahead
of the returning flow, with 28 rank errors on seed 1. The hand sequence of a
list passed over by another list of its class was also run against a copy
of the rule check that does not skip the chosen class, where it was excused
as an ineligible list and the check failed. No make target runs that copy.

The hand sequences of two lists made non-empty at once and of a waiting list
of a higher PRIO raise their errors, because their decisions come after the
first compare, and the stand-in passes every scenario with the decision floor
from the lead in force. The self-test holds no hand sequence for the bound of
``B`` slots, the four lists ahead, the equal-key cases, the floor or the
count of lists that must wait. On e39b99c these were run by hand sequences
outside the repository at ``lists = 8`` (a list passed over in slot 8 after
its wait and not in slot 7, and a list of one CONSTANT key passed over once
by the case of its key and flagged after it). No make target reproduces them,
and they were not run again.

The stand-in runs print the figures of a block that follows the
specification with a short fixed latency. They are listed below for seed 1
of the same run.

======================================= ===========================================
Run on the stand-in                     Figure
======================================= ===========================================
rate, 64 B one list and 65 B two lists  0.5000 decisions per cycle
throughput, 1,518 B and IMIX            99.9972% and 99.9968%
fairness, uniform, backlogged           100% (worst 11.0 cycles late)
fairness, bimodal, on and off           93.8042% (MISSED, worst 1,180.2 late),
                                        tiered model with no lead 93.8042%
tie, START_TAG and FINISH_TAG           tiers 0, 0, 1, 1 first, none out of list order
tie, CONSTANT                           tiers 3, 2, 1, 0 first
pause                                   32 beats after the pause (52 allowed),
                                        throughput 99.9918%
pacing                                  100% (worst 90 cycles early)
late flow                               place 6, WFQ place 4
======================================= ===========================================

Seeds 2 to 61 of the self-test were run only on the tree that 1e6f562
describes, before the 20-beat lead, and not again. Every scenario that the
tree had changed passed on every one of them, and the faulty stand-ins were
caught on every one. Eight of those seeds (14, 24, 30, 31, 36, 37, 41 and 52)
failed the pause scenario on the conforming stand-in, whose class 0 reached
99.89% of the line during the pause on seed 14 against 99.9%. These seeds are
not in ``dv/unit/sched_model/seeds``.

A frame counts in the cycle of its last beat, which is rounded down, so a
throughput figure can pass 100% by a few parts in 10^5. The on-and-off
figure of the stand-in (64 flows over 20,000 cycles) is a cost of the
discipline, because the tiered model with no lead misses too. A flow that
returns restarts at ``V``, which can lie behind the GPS virtual time, and
waits behind its tier-mates in its list.

Results at the top level
========================

The scenarios run on the full-size top-level testbench through ``make top``
with ``TOP_LIST`` naming the scheduling lines of ``dv/tb/tests.list``, each on
every seed listed there. The figures below were measured on 3592976 by ``make
top`` within a whole ``.ci/run``, unless a section names a later run. Each
figure is taken from the log of seed 1, or of seed 2 where a row names it.

In that run every scheduling test passed on every seed except the ten bursty
fairness tests, which miss their target (Section "Fairness"), and the earlier
``sched_tag_spread``, which failed on rank on all three seeds. All eleven were
listed in ``dv/tb/known_fail.list``. The rule check raised no error in any
other scheduling run.

After 3592976 the RTL took the start tag limit of the interface
specification (Section 6.1), the tests that wrote INV_WEIGHT above 8,191 were
reworked, and the rule check stopped taking a list of the chosen class for
an ineligible one. The tests that these changes touch were run again on
5269feb by ``make top-<test>-seed<n> JOBS=2``, outside a ``.ci/run``. The RTL
of 5269feb has neither the refusal of INV_WEIGHT writes above 8,191 nor the
window of the PIFO entry. A test that writes such a weight expects PSLVERR
and fails on that check alone there, so its verdict depends on the refusal
and its other figures do not. The sections below give the figures of these
runs where they name 5269feb.

Waiting lists
-------------

Every scheduling run of the ``.ci/run`` of 3592976 used the waiting rule of
the rule check. The figures of the runs below are listed with the decisions
not judged on the waiting rule by the first case met: first compare, own
wait, four ahead, and other (an ineligible list, or a list of the key that
entered during the wait).

=============================== ==== ========= ====== ======= ======== ====== ===== ========== ======
Test                            Seed Decisions Judged First   Own wait Four   Other Pass-overs Result
                                                      compare          ahead        allowed
=============================== ==== ========= ====== ======= ======== ====== ===== ========== ======
sched_fairness_uniform          1    2,219     2,219  0       0        0      0     0          pass
sched_fairness_bimodal_onoff_64 1    15,451    2,361  474     4,006    8,610  0     0          pass
sched_pacing_mixed              1    2,142     2,126  5       11       0      0     0          pass
sched3_const_turns              1    1,898     50     1,741   23       74     10    0          pass
sched3_const_turns              2    1,897     52     1,709   27       94     15    0          pass
sched3_wait_bound               1    2,164     1,347  120     619      77     1     9,543      pass
sched3_wait_bound               2    2,164     1,349  116     594      104    1     9,506      pass
sched3_wait_bound_reduced       1    1,024     962    46      0        15     1     5          pass
sched3_wait_bound_reduced       2    1,024     962    46      0        15     1     5          pass
=============================== ==== ========= ====== ======= ======== ====== ===== ========== ======

Every pass-over allowed in these runs is a rank pass-over: 115, 1,518 and
7,910 on seed 1 of ``sched3_wait_bound`` before the first compare, with four
lists ahead and within the own wait. More than four lists may have waited at
1,353 decisions of ``sched_fairness_uniform``, 15,432 of
``sched_fairness_bimodal_onoff_64`` and 393 of ``sched_pacing_mixed``, where
the check before the order stamp would have allowed every pass-over. More
than four lists must have waited at 1,914 decisions of ``sched3_wait_bound``
(at most 132 at once) and 842 of ``sched3_wait_bound_reduced`` (at most 16),
and at none of ``sched3_const_turns``.

The runs below were made on 5269feb, whose rule check no longer takes a list
of the chosen class for an ineligible list. The fairness tests,
``sched2_pace_pause`` and ``sched3_wait_bound_reduced`` gave the figures of
3592976 where both runs printed them, and no run of the table allowed a
pass-over for an ineligible list. None of them meets that case, so the change
shows only in the self-test (Section "Self-test") and in the probe of Section
"Flushed heads and the start tag limit".

============================ ====== ========= ============ ============== ========== ========== ======
Test                         Seeds  Decisions Judged on    More than four Pass-overs Violations Result
                                              waiting rule may wait       allowed
============================ ====== ========= ============ ============== ========== ========== ======
sched_fairness_uniform       1      2,219     2,219        1,353          0          0          pass
sched_fairness_bimodal_onoff 1      2,179     2,179        1,101          0          0          pass
sched2_pace_pause            1      2,312     2,164        565            0          0          pass
sched2_pace_pause            2      2,285     2,121        479            0          0          pass
sched3_wait_bound_reduced    1, 2   1,024     962          1,016          5          0          pass
sched_flush_chain            1 to 3 51        51           0              0          0          pass
sched_tag_range_random       1      326       313          252            0          0          fail
sched_wrap                   1, 2   362       362          0              0          0          pass
============================ ====== ========= ============ ============== ========== ========== ======

``sched3_wait_bound_reduced`` gave the same figures on both seeds, with its 5
pass-overs allowed as rank pass-overs within ``B`` slots of four lists ahead,
and ``sched_flush_chain`` the same on all three. Every decision of these runs
was judged on rank. ``sched_tag_range_random`` fails only on the refusal of
its INV_WEIGHT writes (Section "Spread of finish tags" below). The tests were
run by ``make top-<test>-seed<n> JOBS=2``.

The table below gives, for seed 1 of each backlogged and on-and-off fairness
test, the decisions, those judged on rank and on the waiting rule, and those
at which more than four lists may have waited by this check's count. No run
raised a violation.

=============================== ========= ======== ============ ============== ==========
Test                            Decisions Judged   Judged on    More than four Violations
                                          on rank  waiting rule may wait
=============================== ========= ======== ============ ============== ==========
sched_fairness_bimodal          2,219     2,219    2,219        1,138          0
sched_fairness_bimodal_onoff    2,179     2,179    2,179        1,101          0
sched_fairness_bimodal_onoff_64 15,451    15,451   2,361        15,432         0
sched_fairness_decreasing       2,219     2,219    2,219        1,365          0
sched_fairness_decreasing_64    15,876    15,876   15,674       15,787         0
sched_fairness_decreasing_onoff 2,180     2,180    2,180        1,322          0
sched_fairness_increasing       2,219     2,219    2,219        1,305          0
sched_fairness_increasing_onoff 2,170     2,170    2,170        1,230          0
sched_fairness_triangle         2,219     2,219    2,219        1,404          0
sched_fairness_triangle_onoff   2,175     2,175    2,175        1,346          0
sched_fairness_uniform          2,219     2,219    2,219        1,353          0
sched_fairness_uniform_onoff    2,172     2,172    2,172        1,282          0
sched_fairness_unimodal         2,219     2,219    2,219        1,244          0
sched_fairness_unimodal_onoff   2,165     2,165    2,165        1,172          0
=============================== ========= ======== ============ ============== ==========

The same rule check was run by ``make BUILD=build-topdv top-<test>-seed<n>``
on an export of e39b99c with the RTL of df21fab, the last before the order
stamp, kept in ``build-topdv/oldrtl``. Those runs were not repeated, and
their figures are of that tree. The fairness and pacing runs and
``sched3_const_turns`` passed there. The four ``sched3_wait_bound`` runs
failed, as listed below.

============================== ==== ========= ====== ========== ========== =====================
Test                           Seed Decisions Judged Pass-overs Violations Packets of C passed
                                                     allowed               over by B's packets
============================== ==== ========= ====== ========== ========== =====================
sched3_wait_bound              1    2,164     1,286  7,393      1,247      1,516, 0, 0, 0
sched3_wait_bound              2    2,164     1,286  7,815      1,251      1,520, 0, 0, 0
sched3_wait_bound_reduced      1    1,024     886    38         793        46, 908, 0, 0
sched3_wait_bound_reduced      2    1,024     885    38         792        46, 908, 0, 0
============================== ==== ========= ====== ========== ========== =====================

Every violation is a rank pass-over of B more than ``B`` slots after B began
to wait (256 slots at the default size and 32 at the reduced, at the first
one flagged). On seed 1 B is passed over by lists of C in 1,116 of them and
by lists of the later classes in 131 at the default size, and in 778 and 15
at the reduced. The queue ahead of B was held, so B was chosen only after C
ran dry, as the specification of df21fab allowed. On 3592976 B is chosen
after 157 packets of C at the default size and 46 at the reduced, and each
later packet of B, which waits behind the whole queue again, after 144 and
27, within ``B`` (255 and 31 slots). ``case_4`` judged 14,628 of its 40,829
decisions on rank on both seeds.

Order of equal ranks
--------------------

The tie scenarios and the other tests whose order turns on equal ranks are
listed below with their results on the block.

==================== =========================================================== =======
Test                 Figure                                                      Result
==================== =========================================================== =======
sched_tie_start      first departures from tiers 0, 0, 1 and 1, none out of      pass
                     list order within a round of equal tags, seed 1, and from
                     tiers 2, 2, 3 and 3 of the drawn ones, seed 2
sched_tie_finish     the same as sched_tie_start, seed 1                         pass
sched_tie_constant   first departures from tiers 3, 2, 1 and 0, seed 1, and 22,  pass
                     13, 3 and 2, seed 2, the ideal order
sched_rate_64_two    departure order equal to the ideal tiered order, 0.5000     pass
                     decisions per cycle
sched_rate_65_two    the same as sched_rate_64_two                               pass
sched_wrap           every round of the backlog in the ideal order, four rounds  pass
                     carrying V to 4,491,002,880 (seed 1) and 4,455,916,920
                     (seed 2), the fifth flow back after decision 0 of round 3,
                     362 decisions all judged on rank, on 5269feb
==================== =========================================================== =======

The block serves equal tag ranks in list order and equal CONSTANT values in
the order they entered the PIFO, as the interface specification gives
(Section "Lists and ranks"). The rate scenarios raise no tie error either
way, because at one decision every two cycles a continuation's append window
spans tens of decisions, so no continuation is surely listed when the next
decision is judged. Their order is checked against the ideal tiered
order instead.

Fairness
--------

The fairness target holds for flows that stay backlogged and for flows
that go on and off for thousands of cycles, and it is missed on flows that
empty and come back every few packets. The figures below are each against
exact WFQ with equal finish tags served by list and then by arrival.

In the backlogged and on-and-off sets every flow is loaded four packets
deep while its class is held and topped up every 64 cycles, so a flow is
seldom emptied while its class is busy. The block's figures and those of the
two timed runs of the tiered model on the block's arrivals are listed below,
taken at the last beat. They are from seed 1 in the ``.ci/run`` of 3592976
(``make top``).

=============================== ========= ============== =============
Test                            Block     Model, no lead Model, budget
=============================== ========= ============== =============
sched_fairness_uniform          100%      100%           100%
sched_fairness_triangle         100%      100%           100%
sched_fairness_increasing       100%      100%           100%
sched_fairness_decreasing       100%      100%           100%
sched_fairness_unimodal         100%      100%           100%
sched_fairness_bimodal          100%      100%           100%
sched_fairness_uniform_onoff    100%      100%           100%
sched_fairness_triangle_onoff   100%      100%           100%
sched_fairness_increasing_onoff 100%      100%           100%
sched_fairness_decreasing_onoff 100%      100%           100%
sched_fairness_unimodal_onoff   100%      100%           100%
sched_fairness_bimodal_onoff    100%      100%           100%
sched_fairness_decreasing_64    100%      100%           100%
sched_fairness_bimodal_onoff_64 100%      100%           100%
=============================== ========= ============== =============

The block and both timed runs of the tiered model reach the target in every
test, with every packet inside the window. In the twelve tests with
1,024-byte packets the block's departure order equals that of the budget run
over every packet. The worst packet of the backlogged sets leaves 22.2
cycles early and 45.6 cycles late against exact WFQ, and the worst of the
on-and-off sets 456.5 cycles early (``sched_fairness_unimodal_onoff``) and
446.2 cycles late (``sched_fairness_bimodal_onoff``). In
``sched_fairness_decreasing_64`` the order first leaves the budget run's at
departure 7 of 15,876, and the worst packet leaves 7.5 cycles early and
431.4 late. In ``sched_fairness_bimodal_onoff_64`` the worst of the 15,451
packets leaves 545.0 cycles early and 468.2 late. Its order first leaves the
budget run's at departure 2443, where the budget run sends packet 2813 of
flow 218 (list 30) and the block a packet of list 16. The cause of that
difference was not traced. No list was passed over beyond its case in any
of these tests (Section "Waiting lists").

In the bursty sets 128 flows of one lossy FINISH_TAG class take 32 tiers
chosen by the p-median program, with INV_WEIGHT the rounded value of 64 x
(largest tier rate) / (tier rate). Each flow sends bursts of 1 to 24
packets, keeps at most three of them queued and not yet sent, and is topped
up every 100 cycles. Once the last packet of a burst is queued the flow
stays idle, with probability one half, for up to 30,000 cycles. New packets
stop once 1,300 packets have left, and every packet that left counts. The
``_64`` tests use 64-byte packets, 6,000 packets, top-ups every 20 cycles
and idle times up to 3,000 cycles, and ``sched_fairness_narrow_bursty``
draws every rate from 1 to 2, so that every weight is within 2:1. Departure
is the first MAC beat, against the start of the packet in exact WFQ. The
tiered discipline is run on the same arrivals without a pipeline, deciding
in the cycle the wire is free, and with the lead of the model. Only the
block's figure is checked.

The bursty figures are listed below, each from one run in the ``.ci/run``
(``make top``) on 3592976, whose RTL is that of the final commit, seed 1 for
the 1,024-byte tests and seed 2 for the 64-byte tests. Worst early and late
are the block's, in cycles against exact WFQ, and the lead of the discipline
is the specification's 20 beats. On f0ac138 the thirteen runs took about
170 s of CPU time together. The logs of 3592976 give no CPU time for the ten
runs that fail, because a failing run stops before Verilator reports it.

=================================== ======= ============= ========== ====== ======
Test                                Block   Discipline,   Discipline Worst  Worst
                                            no pipeline   with lead  early  late
=================================== ======= ============= ========== ====== ======
sched_fairness_uniform_bursty       53.17%  52.08%        54.80%     2,101  4,180
sched_fairness_triangle_bursty      43.08%  45.92%        43.20%     2,301  4,013
sched_fairness_increasing_bursty    38.09%  45.67%        38.51%     2,167  3,011
sched_fairness_decreasing_bursty    62.51%  61.06%        58.59%     4,238  2,409
sched_fairness_unimodal_bursty      43.65%  41.07%        47.12%     2,335  3,111
sched_fairness_bimodal_bursty       57.91%  53.04%        50.93%     1,767  3,746
sched_fairness_narrow_bursty        35.63%  33.95%        34.61%     2,368  3,345
sched_fairness_uniform_bursty_64    99.34%  100%          100%       1,366  327
sched_fairness_triangle_bursty_64   100%    100%          100%       587    521
sched_fairness_increasing_bursty_64 100%    100%          100%       358    368
sched_fairness_decreasing_bursty_64 98.91%  100%          99.91%     5,487  2,556
sched_fairness_unimodal_bursty_64   99.98%  100%          100%       783    354
sched_fairness_bimodal_bursty_64    99.81%  100%          100%       777    575
=================================== ======= ============= ========== ====== ======

Ten of the thirteen tests miss the target and are listed in
``dv/tb/known_fail.list``. The rule check raised no error in any of them.
At 1,024 bytes the discipline without a pipeline scores about as low as the
block, so the miss comes from the discipline and not from the pipeline. A
flow that comes back starts at ``V``, the start tag of the packet last
sent, which can lie far from the GPS virtual time, and one FIFO per tier
keeps it behind a tier-mate with a later tag.

At 64 bytes the discipline without a pipeline scores 100% and the block
differs from it by up to 1,415 cycles (uniform), 644 (triangle), 512
(increasing), 5,189 (decreasing), 1,028 (unimodal) and 716 (bimodal). Lists
become non-empty there faster than one per slot, so lists wait outside the
PIFO in all but a few decisions, and a decision may pass over a waiting list
with an earlier key within ``B`` slots (Interface Specification, Section
"Eligibility and order of choice"). In ``sched_fairness_decreasing_bursty_64``
the largest differences fall in the first 400 cycles of traffic, while the
128 flows activate at once, where the block sends packets of list 1 (1/1736)
within about 125 cycles of their arrival and up to 5,189 cycles ahead of
the discipline. In ``sched_fairness_bimodal_bursty_64`` the largest
difference is packet 84 of flow 22 in list 1, 716 cycles ahead of the
discipline. A trace of that run on the RTL before the 20-beat lead (aedc511)
found flows 22 and 85 of
list 1 backlogged for the whole run and sitting in their list in the order
22, 85, although every tag of flow 22 is 3,008 later than the matching tag
of flow 85. They leave back to back in each round, in the block and in the
discipline alike, because the list is served in FIFO order of its flows and
the key of the list is the tag of its head flow (Interface Specification,
Section "Lists and ranks"). The block sent each pair about 600 cycles
(flow 22) and 170 cycles (flow 85) ahead of the discipline. The rule check
judged every decision of these runs on rank and found no violation, but
the cause of the shift was not traced further. The trace was not repeated
on a later commit.

Pacing and corner cases
-----------------------

The other scheduling figures are listed below, from the ``.ci/run`` of
3592976.

====================== ==================================================== =========
Scenario               Figure                                               Target
====================== ==================================================== =========
sched_pacing           100% of 2,277 packets within 256 cycles of the due   99%
                       cycle, none early (worst 237 late), ideal wire 100%
                       (worst 238 late)
sched_pacing_mixed     100% of 434 packets, none early (worst 148 late),    99%
                       ideal wire 100% (worst 100 late)
sched_pacing_overload  none of 415 packets more than 256 cycles early,      none early
                       100% within 256 cycles (worst 153 late), ideal
                       wire 100% (worst 75 late)
sched_horizon          6 of 6 within 256 cycles (none early, worst 42       100%
                       late), flows filed 4,094, 4,095 and 4,096 slots
                       ahead
sched_rate_*           0.5000 decisions per cycle, 64 and 65 bytes, one     0.5
                       list and two, departure order equal to the ideal
                       tiered order
sched_pause            32 beats of the paused class after the pause, 52     pass
                       allowed (20 plus two 1,024-byte packets),
                       throughput 100.0019% over cycles 24,858 to 30,858
case_4                 class 1 (M) sent 625,044 bytes, 50.00 Gb/s, against  pass
                       a minimum of 625,000 less 18,316 allowed, seeds 1
                       and 2
case_3                 1,021 and 1,022 light packets between X's two        pass
                       packets (1,020 to 1,024 expected), longest run of
                       W1 and W2 four packets (four allowed), seeds 1 and 2
sched_late_flow        late flow sent at place 6, WFQ place 4, seeds 1      pass
                       and 2
====================== ==================================================== =========

The logs of 3592976 do not print whether Y left right after X in
``case_3``, so the row leaves it out. Y left right after X on a49dee9, and
that was not measured again.

No paced packet leaves before its due cycle in any of the four pacing runs.
In ``sched_pacing_overload`` the port is saturated by class 0, which the 99%
target does not cover. The paced packets then leave up to 153 cycles late
behind class 0 work decided ahead of them within the lead. The longest run
of W1 and W2 in ``case_3`` equals its limit of four packets.

Seeds 1 and 2 of ``case_2``, ``case_3``, ``sched_late_flow``, ``sched_wrap``
and the tie scenarios run different stimulus, because seed 2 draws what the
situation leaves free, and they differ in check count and final cycle.
``case_4`` judges 14,628 of its 40,829 decisions on rank on both seeds, and
``sched_horizon`` runs one seed and reaches ``pace:cp_horizon``.

Spread of finish tags
---------------------

The earlier ``sched_tag_spread``, with H at 0xFFFF, failed on rank on all
three seeds in the ``.ci/run`` of 3592976, because H's head lay
3,300,670,275 after the light packets, more than 2^31, so that as serial
numbers it was the earlier value. The reworked tests ran on 5269feb by
``make top-sched_tag_spread-seed<n>`` and ``make
top-sched_tag_spread_two-seed<n>``. Their figures are listed below.

==================== ==== ===== ========= ======== ============ ====== ======
Test                 Seed Delay Decisions Light    Heavy ahead  Errors Cycles
                                          packets  of a light
                                          judged   packet, most
==================== ==== ===== ========= ======== ============ ====== ======
sched_tag_spread     1    100   40        32 of 32 0 of 1       4      25,439
sched_tag_spread     2    204   40        32 of 32 0 of 1       4      25,479
sched_tag_spread     3    201   40        32 of 32 0 of 1       4      25,476
sched_tag_spread_two 1    100   48        32 of 32 1 of 2       4      31,747
sched_tag_spread_two 2    204   48        32 of 32 1 of 2       4      31,723
sched_tag_spread_two 3    201   48        32 of 32 1 of 2       4      31,720
==================== ==== ===== ========= ======== ============ ====== ======

On 5269feb, before the INV_WEIGHT refusal, both tests failed on every seed,
and only on the refused writes: that RTL accepted 0xFFFF and 0xC000 without
PSLVERR and read them back, which gives the four errors of each run. In the
``.ci/run`` on 0b607f8, with the refusal, both pass on every seed. The tiers are then written with 8,191 and
6,144 before any packet is sent, so the other checks do not depend on the
refusal. The rule check found no violation, no packet was lost and every
flow kept its order. The block sends H's first packet, then one packet of
each light flow, then H's next packet, and so on until the 32 light packets
have left, and H's last four packets after them. In
``sched_tag_spread_two`` each packet of H follows one of the second flow, and
a light packet has at most the one heavy packet ahead that the lead allows
for each heavy flow.

``sched_tag_range_random`` ran on seeds 1 to 6 by ``make
top-sched_tag_range_random-seed<n>``. Its figures are listed below, with the
longest span without a MAC beat while eligible work waited and the MAC ran.

==== ========= ============ ============== ========== ======= ======= ====== ======
Seed Decisions Judged on    More than four Violations Sent    Dropped Idle   Cycles
               waiting rule may wait                                  span
==== ========= ============ ============== ========== ======= ======= ====== ======
1    326       313          252            0          326     96      43     93,282
2    293       265          196            0          293     89      44     93,376
3    256       256          201            0          256     166     44     93,600
4    178       177          129            0          178     179     43     93,465
5    362       353          193            0          362     88      42     93,819
6    331       327          161            0          331     93      43     94,003
==== ========= ============ ============== ========== ======= ======= ====== ======

On 5269feb every seed failed on its three refused writes alone (six errors,
the missing PSLVERR and the read-back of each), for the reason above, and in
the ``.ci/run`` on 0b607f8 every seed passes. Every decision was
judged on rank, the drops were those of the admission rule, and the idle
spans stayed far below the limit of 30,000 cycles. ``V`` of class 2 ended
below 1.73 x 2^30 on every seed, so these runs do not carry ``V`` across
2^32.

Flushed heads and the start tag limit
-------------------------------------

``sched_flush_chain`` ran on seeds 1 to 3 by ``make
top-sched_flush_chain-seed<n>`` on 5269feb, whose RTL holds the start tag
limit, and passed on every seed, as it does in the ``.ci/run`` on 0b607f8.
Its figures are listed below.

==== ============ ============ ============== =========== ===========
Seed Classes      Rounds       Light packets  Rule check  Cycles
     (FINISH_TAG, (FINISH_TAG, after X's      decisions,
     START_TAG)   START_TAG)   probe          violations
==== ============ ============ ============== =========== ===========
1    1, 2         16, 17       0 and 0 of 8   51, 0       52,644
2    5, 3         16, 17       0 and 0 of 8   51, 0       52,644
3    0, 4         16, 17       0 and 0 of 8   51, 0       52,635
==== ============ ============ ============== =========== ===========

In every round the flush waited for the pause, the packet was freed before
the release and never sent, and no packet of the class started. X's probe
took 536,846,337 in the FINISH_TAG phase and 402,653,184 in the START_TAG
phase, the values under the limit, and left after all eight light packets in
both. The rule check allowed no pass-over.

On e48f1b9, whose RTL had no limit, the block sent X's probe ahead of all
eight light packets in both phases, and the rule check of that commit let
both decisions pass as displaced by an ineligible list, because the light
list's own class was paused within the decision window, which opens before
the release. The same testbench as 5269feb was therefore also built with the
``agt_rank`` files and rank cover of b4d0fd6, the RTL before the limit, and
run on seeds 1 to 3 by hand, with no make target. Each run failed its two
probe checks and raised two rank violations, one at each probe, where the
light list held tags of 1 and 0 against X's 536,846,337 and 402,653,184. The
rule check therefore no longer needs the probe checks of the test to catch
a block without the limit.

The tests below run their traffic at INV_WEIGHT 8,191 or less. All but
``sched_tag_spread_two`` were reworked from versions that wrote larger
weights, which the block must refuse. Each ran on 5269feb by ``make
top-<test>-seed<n>`` on the seeds of ``dv/tb/tests.list``.

==================== ================== ===============================================
Test                 INV_WEIGHT, before Result on 5269feb
                     and after
==================== ================== ===============================================
sched_wrap           0xFFFF and 0x7FFF, passes on seeds 1 and 2 (Section "Order of equal
                     8,191 and 4,095    ranks")
sched_tag_spread     0xFFFF, 8,191      fails on the refused writes alone, on seeds 1
                                        to 3 (Section "Spread of finish tags")
sched_tag_spread_two new, 8,191 and     fails on the refused writes alone, on seeds 1
                     6,144              to 3
sched3_prog_stalled  65,535, 8,191      passes on seeds 1 and 2, both tag phases in the
                                        ideal order with each X record one span ahead
                                        of ``V``
case_3               16,384 against 64, passes on seeds 1 and 2, 1,021 and 1,022 light
                     4,096 against 16   packets between X's two packets, runs of W1 and
                                        W2 of four packets
==================== ================== ===============================================

All five pass on their seeds in the ``.ci/run`` on 0b607f8, whose RTL
refuses the larger weights.
