=====================================
agt_rank
=====================================

.. sectnum::

Function
========

``agt_rank`` turns each rank request from ``agt_pace`` into a tier-list
append for ``agt_tiers``. It looks up the flow's class and tier in its own
copy of the flow table, computes the start and finish tags of the head packet
and picks the rank value by the class program. The tag equations are those
of weighted fair queueing (Tiered-Service Fair Queueing thesis, Section 3.3,
equations 3.8 and 3.9), with the virtual time taken as the start tag of the
packet last sent in the class, as it stood in the head packet's time cycle::

   S = max(F_prev, V[c])            (serial order, START_TAG and FINISH_TAG)
   S = V[c]                         (ARRIVAL, PACING and CONSTANT)
   F = S + L x INV_WEIGHT[c][t]

Under START_TAG and FINISH_TAG a start tag more than ``START_LEAD`` ahead
of ``V[c]`` as it stands in the lookup cycle is taken as ``V[c] +
START_LEAD`` (Section 5.1). ``F`` is stored as the flow's new ``F_prev`` at
every append, whatever the class program. The value sent is chosen as
follows.

=========== =====================================
Program     Value
=========== =====================================
START_TAG   ``S``
FINISH_TAG  ``F``
ARRIVAL     request arrival time
PACING      request eligible time
CONSTANT    ``CONST_VALUE`` of the class
=========== =====================================

The unit accepts one request per cycle and keeps requests in order.

Parameters and ports
====================

The parameters are listed below.

========= ======= ==========================================================
Parameter Default Meaning
========= ======= ==========================================================
FLOWS     16384   flow table and tag record depth
TIERS     32      tiers per class, stored weights per class
SCRUB_W   17      scrubber period is 2^SCRUB_W cycles
========= ======= ==========================================================

The ports are those of the unit contract. Their use is summarized below.

============== ===== ====================================================
Port           Dir   Use
============== ===== ====================================================
i_req_*        in    rank requests, valid/ready
o_app_*        out   tier-list appends, valid/ready
i_pop_ev_*     in    pops, valid only, give the start tag of each decision
i_refund_valid in    one dequeue result per pop, in pop order
i_refund_empty in    the dequeue found the flow empty
i_pkt_start    in    a packet's first beat left, in the previous cycle
o_vtime        out   ``V`` of every class (8 x 32 bits), to ``agt_pifo``
i_class_cfg    in    ``prog`` and ``const_value`` per class
i_weight_wr_*  in    write of one inverse weight, from ``agt_csr``
i_weight_rd_*  in    list of a register read of the weight table
o_weight_rd_*  out   that list's weight, registered, one cycle later
i_cfg_*        in    flow table operations, ``i_cfg_valid`` is one cycle
o_cfg_ack      out   one-cycle pulse when an operation is done
o_cfg_rdata    out   ``cls`` and ``tier`` after a read, other fields 0
o_init_done    out   set once the table sweep is finished
o_class_busy   out   classes with a flow being ranked, one bit per class
i_now          in    time base, addresses the virtual time history
============== ===== ====================================================

The inverse weight table (``agt_rank_weights``) is held in the unit, because
the rank stage and the virtual time are its only readers. Both read the 256
entries ``{class, tier}`` directly. Only TIERS weights per class are stored,
in flops that reset to 1, and the others are the constant 1. A write from
``agt_csr`` is loaded at the end of its cycle and used by every decision from
the next cycle on. A pop event arrives two cycles after its decision, so the
old values of the writes of the last two cycles are kept and given to the
virtual time for a pop of their list. The register read path is described in the ``agt_csr``
datasheet (Section "Tier weights").

``o_req_ready`` depends only on registered state. It is low during the
initialization sweep, in the cycle after a same-flow hazard, in a cycle
reserved for a configuration access or a forced scrubber visit, in the cycle
in which a configuration write stores the flow schedule, and when the output
queue (4 entries) could not take every request in flight.

Pipeline and latency
====================

A request accepted in cycle ``t`` reads the flow memories and the virtual time
history in cycle ``t``. In cycle ``t+1`` the lookup stage takes ``V`` of the
time cycle, compares ``F_prev`` with it and with ``V + START_LEAD`` of the
lookup cycle, and multiplies ``L x INV_WEIGHT`` (14 x 16 bits). In cycle
``t+2`` the tag stage reads the program and ``const_value`` of the flow's
class, selects the start tag, adds the finish tag, writes the tag record and
pushes the append into the output queue. The append is
valid at ``o_app_valid`` in cycle ``t+3`` when the queue is empty.

A pop event in cycle ``p`` yields its start tag in three steps: capture and
weight lookup, the span multiply and the subtraction (FINISH_TAG only). The
tag enters the decided queue at the end of cycle ``p+3``. A packet start
signalled in cycle ``s`` moves ``V`` at the end of that cycle, so ``V`` seen
in cycle ``s+1`` and later is the new value. ``o_vtime`` is driven from the
``V`` registers and changes in cycle ``s+1``.

The latencies of configuration operations, from the cycle where
``i_cfg_valid`` is high, are below, without waits for the read slot.

================ ================================================
Operation        Ack
================ ================================================
CFG_FLUSH_SET    cycle +1
CFG_FLUSH_CLR    cycle +1
CFG_READ         cycle +4
CFG_WRITE        cycle +4, or later when the class changes
================ ================================================

A CFG_WRITE reads the flow in its access cycle and writes the new class and
tier into the flow schedule in the next cycle. Requests wait in both cycles,
so a request is read either before the access, with the old class and tier,
or after the schedule write, with the new ones. When the class changes, the
tag record is cleared in the cycle after the schedule write. The records of
the earlier requests are written by then, and a request read in the clear
cycle takes the cleared record by forwarding.

Virtual time
============

Each class ``c`` keeps ``V[c]`` (32 bits) and a 16-bit lap count, the number
of times ``V[c]`` has crossed a multiple of 2^30. Both are zero after reset.
``V[c]`` is the start tag of the packet of the class that last started on the
MAC port.

Every pop yields a start tag record of its class, a flag that the class had a
tag program at the pop, and the start tag. For a START_TAG class the tag is
the popped value, and for a FINISH_TAG class it is the popped value minus
``L x INV_WEIGHT[list]``, with the weight in force at the decision. The
record passes through two queues in order, both ``agt_fifo`` of
``START_DEPTH`` (20) entries, as below.

============= ============================= ====================================
Queue         Written                       Read
============= ============================= ====================================
decided       every pop, three cycles later every ``i_refund_valid``
sent          a refund that is not empty,   every ``i_pkt_start``
              with the decided queue head
============= ============================= ====================================

``agt_flowq`` answers every dequeue with one refund, in dequeue order, so the
decided queue pairs each refund with its own pop. An empty dequeue drops its
record there. Packets start in the order of the dequeues that found one, so
each record of the sent queue is met by exactly the start of its own packet.
``agt_egress`` reports the start of every packet, aborted ones included. No
record of an empty decision can block a later start, because it never
reaches the sent queue. The refund of a pop arrives five cycles or more after
its pop event through ``agt_flowq``, and the unit needs four. A packet start
follows its refund by several cycles through the egress decision queue and
fetch, and the unit needs one.

At a packet start the head record of the sent queue is taken. If its flag is
set, ``V[c]`` takes the tag when the tag follows it in serial order, so ``V``
never moves backwards and a start tag that precedes ``V`` is taken as ``V``.
Records of other programs leave ``V`` unchanged. The lap count grows by the
number of 2^30 boundaries crossed (two top bits of the difference), so its
two low bits always equal bits 31 and 30 of ``V``.

Both queues are cleared by reset. In the fatal state the records of decisions
whose packets never start stay queued until reset. The interface
specification, Section "Virtual time", shows that at most 20 decisions wait
for their first beat. Assertions check that the two queues together hold no
more, that neither is written full, and that every refund and every packet
start finds a record.

Virtual time history
--------------------

The start tag takes ``V[c]`` as it was seen in the head packet's time cycle
``a``, not in the lookup cycle ``r``, as the interface specification,
Section "Virtual time", requires. ``agt_rank_vhist`` keeps ``V`` of all eight
classes for the last 128 cycles in a memory of 128 words of 256 bits. In
every cycle out of reset the word at ``i_now[6:0]`` is written with ``V`` as
a lookup in that cycle sees it. The write enable is the reset net rather than
a constant, so that no constant crosses the port of the RAM wrapper, which
synthesis keeps as a module (Agouti-TM Design Review, row R34).

The request's eligible time is taken as the time cycle. ``agt_pace`` sets it
to the arrival time for a flow without pacing and to the due cycle for a
paced flow. The memory is read at the low seven bits of the eligible time in
the accept cycle, and read again in the cycle of a same-flow stall, so the
word always comes from the cycle before the lookup. A read does not return a
write of its own cycle, so the memory gives the cycles up to ``r - 2``.
Cycle ``r - 1`` is rebuilt from the current ``V`` and the old value of the
class that moved at the end of that cycle, which is registered for this.

The age ``r - a`` is computed modulo 2^32 at the accept as
``i_now - eligible + 1`` and grows by one in a stall. Each class is given
the value below, and the lookup stage picks the class of the flow.

==================================================== =========================
Condition                                            ``V`` used
==================================================== =========================
age 0, or ``a`` after ``r``, or age 128 or more      ``V`` of ``r``
fewer than 128 cycles since reset                    ``V`` of ``r``
lap count of the class moved in the last age cycles  ``V`` of ``r``
otherwise, age 1                                     ``V`` of ``r - 1``, rebuilt
otherwise, age 2 to 127                              memory word
==================================================== =========================

A count per class of the cycles since its lap count last moved, which stops
at 127, decides the lap condition. The lap counts of ``a`` and ``r`` are
equal exactly when the age is at most this count. A fill count of the cycles
since reset, which stops at 128, decides the reset condition, so the memory
needs neither reset nor initialization. An age of 127 that grows in a stall
wraps to 0 in the 7-bit age register, which selects ``V`` of ``r`` as an age
of 128 requires.

The value taken from the history is in the lap of ``V`` and not after
``V``, and assertions check both. The lap count of ``V`` therefore serves for
the compare with ``F_prev`` and as the lap count of the start tag.

The eligible time equals the arrival time for a flow without pacing. After
PACE_INTERVAL is cleared it can stay ahead of the arrivals for a while, and
the interface specification then takes the due cycle as the time cycle too.

Tag records
===========

The tag record of a flow holds ``F_prev``, the lap count of ``F_prev``
itself (the lap count ``V`` will have when it reaches ``F_prev``) and a valid
bit. The lookup stage takes ``d = lap(V) - lap(F_prev)`` as a signed 16-bit
number and decides:

============================= =====================================
Condition                     Start tag
============================= =====================================
record invalid                ``V``
``d >= 2``                    ``V`` (``V`` has passed ``F_prev``)
``d < 0``                     ``F_prev`` (``F_prev`` is laps ahead)
``d`` is 0 or 1               serial maximum of ``F_prev`` and ``V``
============================= =====================================

The tag stage keeps this choice only for a tag program, read with the class
program in that stage, and takes ``V`` for the others.

The serial compare is exact for ``d`` of 0 or 1 because the two values are
then less than 2^31 apart. The lap count of ``F`` is the lap count of ``S``
plus the boundaries crossed by the add.

Start tag limit
---------------

``START_LEAD`` (``agt_rank_pkg``) is ``3 x 2^27`` (402,653,184). Where the
table above gives ``F_prev`` and the class has a tag program, the start tag
is ``V + START_LEAD`` instead when ``F_prev`` is more than ``START_LEAD``
ahead of ``V``. Here ``V`` is the value of the lookup cycle, not the history
value of the time cycle, which never leads it. The lookup stage decides as
below, with ``d`` as above.

================ ===========================================================
Condition        ``F_prev`` capped
================ ===========================================================
``d <= -2``      always, ``F_prev`` is more than 2^30 ahead
``d`` is -1 or 0 when ``V + START_LEAD`` precedes ``F_prev`` in serial order
``d >= 1``       never, the start tag is ``V``
================ ===========================================================

For ``d`` of -1 or 0 ``F_prev`` lies less than 2^31 ahead of ``V`` and less
than 2^30 behind it, so the serial compare is exact. For ``d`` of -2 or less
the serial compare can alias, and the lap counts decide alone.

``V + START_LEAD`` and its lap count are formed for every class while the
memories are read, and the class read from the flow schedule selects one.
The lookup stage registers the decision as one bit together with that value
and lap count, beside the serial compare with ``V`` of the time cycle. The
tag stage selects ``V + START_LEAD`` or ``F_prev`` by that bit before the
program select, so it gains one multiplexer ahead of the finish tag adder.

The finish tag is formed from the capped start tag and stored as ``F_prev``
with its own lap count, so the next request of the flow continues from it.
A flow ranked again and again while no packet of its class starts therefore
stays within ``START_LEAD + L x INV_WEIGHT`` of ``V``. An assertion checks
in the tag stage that every start tag is at most ``START_LEAD`` ahead of
``V`` of its class in that cycle in serial order, and at most one lap ahead
of it by the lap counts.

Value range
-----------

``L x INV_WEIGHT`` is below 2^30 for any 16-bit weight and below 2^27 for
the weights of at most 8,191 that the register block accepts. When the pops
of a class are taken in key order, as the PIFO does, and a flow has one value
queued at a time, every value held for class ``c`` lies in the range below,
with ``V`` the class virtual time at any moment the value is held.

=========== ======================================= =========================
Program     Range                                   INV_WEIGHT at most 8,191
=========== ======================================= =========================
START_TAG   ``[V - 2^31, V + START_LEAD]``          the same
FINISH_TAG  ``[V - 2^31, V + START_LEAD + 2^30)``   ``[V - 2^31, V + 2^29)``
=========== ======================================= =========================

The upper bounds hold for every value, also without pops in key order,
because a start tag is at most ``START_LEAD`` ahead of ``V`` of its lookup
and ``V`` never moves back.

The lower bound is reached by a flow appended behind a flow with a larger
start tag in the same tier list. A start tag of at least ``V`` of its lookup
would keep it at ``V - 2^30``. A start tag from the history is at least
``V`` of its time cycle, which is in the lap of ``V`` of the lookup and so
less than 2^30 behind it, and the bound moves down by that distance. In
ordinary traffic the distance is the movement of ``V`` in at most 127
cycles. The START_TAG range therefore spans more than 2^31 like the
FINISH_TAG range, and two values more than 2^31 apart would be misordered by
a serial compare. A stored ``F_prev`` lies in ``[V - 2^31, V + START_LEAD +
2^30)`` while the flow is queued and below ``V + 2^30`` once its last packet
was sent. For classes with another program ``V`` stands still and the start
tag is ``V``, so every record of the class stays below ``V + 2^30``. A class that changes
to a tag program therefore starts its flows within the ranges above
(Agouti-TM Design Review, row R32).

Scrubber
--------

The scrubber walks the flows in order and reads the tag record and the class
of one flow per visit. A valid record with ``d >= 2`` is rewritten invalid.
Visits use idle read slots. When no visit has happened for
``2^SCRUB_W / FLOWS - 1`` cycles (7 at the default size) the next read slot
is reserved for it, so every flow is visited at least once per 2^SCRUB_W
cycles. The lap count can advance by at most ``L x INV_WEIGHT`` per pop, so
with pops limited by bytes sent it advances by far less than 2^15 laps in one
scrubber period, and ``d`` never aliases.

Memories
========

The three memories are ``agt_ram_1r1w`` wrappers, read with one address per
cycle. At the default size the history maps to four 128 x 64 register files.

============== ============== =====================================
Memory         Depth x width  Content
============== ============== =====================================
flow schedule  FLOWS x 8      class, tier
tag record     FLOWS x 49     ``F_prev``, lap count, valid
``V`` history  128 x 256      ``V`` of every class, one word a cycle
============== ============== =====================================

Port use per cycle
------------------

The read ports of the flow schedule and the tag record share the address.
One requester owns them per cycle, in the priority order below. The history
is read in the accept cycle and in the cycle of a same-flow stall, which
never meet, and written in every cycle at ``i_now[6:0]``.

======== ================================ ================================
Priority Requester                        Cycle
======== ================================ ================================
1        hazard re-read of the lookup     cycle after a same-flow stall
2        configuration access             first cycle of a read or write
3        rank request                     accept cycle
4        scrubber                         idle or reserved slot
======== ================================ ================================

The write ports are used as below. The flow schedule write port has only the
sweep and the configuration write, which never meet.

========== =============================== ======== =========================
Memory     Writer                          Priority Cycle
========== =============================== ======== =========================
schedule   initialization sweep            1        FLOWS cycles after reset
schedule   configuration write             2        cycle after the read
tag        initialization sweep            1        FLOWS cycles after reset
tag        append                          2        tag stage
tag        configuration clear             3        next free cycle
tag        scrubber stale mark             4        next free cycle
========== =============================== ======== =========================

Collisions
----------

The outcome of each meeting on one address or resource is listed below.

============================================ ========================================
Case                                         Outcome
============================================ ========================================
read and write of one flow in one cycle      the write is forwarded to the lookup
request one cycle after one of the same flow lookup stalls one cycle, then forwarded
scrubber mark and append of the same flow    append wins, the mark is dropped
configuration write and request, one flow    no request is read in the access and
                                             write cycles, earlier ones use the old
                                             class and tier, later ones the new
CFG_WRITE that changes the class             tag record cleared, next start is ``V``
CFG_WRITE that keeps the class               tag record kept
packet start and request of one class        request sees ``V`` of its time cycle,
                                             or of its lookup (Section 4.1)
history write and read of one word           the read returns the old word, which
                                             only an age of 1 would need, and that
                                             age is rebuilt
pop, refund and packet start in one cycle    all three applied, in their queues
flush operations                             acked, nothing changes
============================================ ========================================

Class busy
==========

``o_class_busy`` (``agt_rank_busy``) has one bit per class and is ORed in
``agt_top`` with the busy vector of ``agt_tiers`` for the class table. Bit
``c`` is a register set in cycle ``x+1`` when, in cycle ``x``, the lookup
stage holds a flow whose class read from the flow schedule is ``c``, the tag
stage holds a flow of class ``c``, or the output queue holds an append of
class ``c``. A per-class count of the appends in the output queue gives the
last term. The table below gives the cycles of the bit for a request
accepted in cycle ``t`` without a stall, whose append is taken in cycle
``a``.

================================ =========================================
Cycle                            ``o_class_busy[c]``
================================ =========================================
``t+1``, class read              low, unless another flow counts
``t+2``, program read            high
``t+3`` to ``a+1``               high, from the tag stage and the queue
================================ =========================================

``agt_tiers`` counts the append from ``a+1``, so the OR has no gap. A write
of CLASS_CFG checked in cycle ``w`` takes effect in ``w+1``. A flow whose
program is read in ``w`` or earlier is counted in ``w``, and a flow whose
program is read later uses the new program. A flow that has not been
accepted, or is in the pacing wheel, is not counted.

Initialization and errors
=========================

After reset the unit writes both memories, clearing every flow to class 0,
tier 0 and an invalid tag record, in FLOWS cycles. ``o_init_done`` is then
set, and requests and configuration accesses are taken. The history is not
cleared, because the fill count keeps it unused for 128 cycles after reset.
The memories carry no ECC. Flow ids must be below FLOWS, which ``agt_admit`` ensures, and an
assertion checks it.

Combinational paths
===================

An OpenSTA search from every input port on the netlist of ``make synth
UNIT=agt_rank SYN_PARAMS="FLOWS=1024 TIERS=4"`` and a search through the RTL
in Yosys gates, at that size and at the default size, both on commit df21fab
(whose agt_rank RTL is that of 034f571), find no input port of agt_rank that
reaches an output port without a register between. No search was repeated on
75d3605. For this unit its RTL differs only in the RAM wrappers, which gate
their write enable with ``i_rst_n``, and in the depth of the two start tag
FIFOs, which follows the egress lead from 16 to 20 entries. The write enable
gate ends at the memory, and the FIFOs take their inputs into registers and
drive their outputs from registers, so the unit still has no such path.
``o_vtime`` is driven from the ``V`` registers of ``agt_rank_vtime``, and the
start tag limit adds logic between registers only, so neither adds such a
path. No search was made on that RTL.

Verification
============

``tb_rank`` runs at FLOWS = 64 and SCRUB_W = 10 on four seeds. Its model
keeps ``V`` and every tag as exact 64-bit numbers, caps start tags at ``V`` of
the lookup cycle plus ``START_LEAD``, and checks every append against them.
It also compares ``V``, the lap count and ``o_vtime`` of every class with the
model in every cycle, so ``V`` may change only in the cycle after a packet
start, and at the end it requires the number of start tags the unit capped to
equal the model's. Outside the start tag tests each pop is answered by its refund four
cycles later and by its packet start one cycle after that.

The model records ``V`` of every cycle since reset and computes each start
tag in its lookup cycle by the rule of the interface specification, Section
"Virtual time". The lookup cycle is the cycle after the accept, or the one
after that when the request ahead was of the same flow, and the testbench
checks in every cycle that the unit looks up exactly then. The program and
``CONST_VALUE`` are taken in the cycle after the lookup, as the tag stage
reads them, and the start tag, finish tag and value are redone when they
changed in between. ``i_now`` starts between 100,000 and 150,000 cycles below
2^32, so it wraps during the run.

==================================== ====================================================
Test                                 Checks
==================================== ====================================================
random traffic                       250 rounds, all five programs, weights up to 65,535,
                                     lengths to 16,383, output backpressure, pops in key
                                     order per class, values wrapping past 2^32.
                                     Requests arrived up to 160 cycles before, one in
                                     five is due up to 200 cycles after its arrival and
                                     one in five has random times, so that some start
                                     tags take an older ``V``. The weights let ``F_prev``
                                     run ahead of ``V``, so some start tags are capped
virtual time never backwards         tiers of weight 32,768 and 64, 1,500-byte packets:
                                     activation in the light tier starts at 49,152,000
same-flow hazard                     back-to-back and one-apart requests of one flow
reactivation                         ``V`` past ``F_prev`` by 2^31 + 2^29, where a plain
                                     serial compare would pick ``F_prev``
scrubber                             after one period every record with ``d >= 2`` is
                                     invalid and every other record matches the model;
                                     then ``V`` runs 2^15 laps on and the flow restarts
                                     at ``V``
throughput                           48 distinct requests within the scrubber bound
configuration                        read-back of every write, flush ack in one cycle
class change under requests          a write moves a flow between classes 0 and 7 while
                                     its record is ahead of ``V`` of the new class, in
                                     the next lap. One request of the flow is first
                                     offered 3 cycles before the write to 6 cycles after
                                     it, or requests run back to back from 3 to 0 cycles
                                     before it, so one is offered in the schedule write
                                     cycle. The first start tag in the new class must be
                                     its ``V``, and the stored record must match the
                                     model
weight at the decision               pop events one, two and three cycles after a
                                     weight write take the old, old and new weight
start tag queues                     20,000 cycles of pops, refunds and packet starts at
                                     random, each in order, with refunds four cycles
                                     and starts one cycle after at the earliest; one
                                     refund in five empty; start tags behind and ahead
                                     of ``V``; a class switched between START_TAG and
                                     ARRIVAL and weights changed while records wait;
                                     both queues filled to ``START_DEPTH`` records together
time cycle history                   ``V`` moves in nearly every cycle. Fresh flows of a
                                     START_TAG class have time cycles 0, 1, 2, 64, 127,
                                     128 and 129 cycles before the lookup and 1 and 24
                                     cycles after it. A same-flow stall makes the age 1,
                                     2, 127 and 128. A lap crossing falls in the time
                                     cycle, one cycle after it and 40 cycles after it. A
                                     continuing flow has ``F_prev`` between ``V`` of its
                                     time cycle and of its lookup. A FINISH_TAG class is
                                     run at ages 1 and 90. Each case is repeated until
                                     the specified start tag differs from the one a
                                     faulty unit would take
reset with records queued            queues empty after reset, and the first start
                                     takes the tag of the first pop after it
history after reset                  ``V`` moving from the first cycle after reset,
                                     requests with time cycles three cycles back, looked
                                     up 127 cycles after reset (``V`` of the lookup) and
                                     128 cycles after it (``V`` of the time cycle)
class busy                           in every cycle, equal to the classes of the
                                     requests taken two or more cycles before and not
                                     yet appended, and of the append taken in the cycle
                                     before
program change                       a flow of an ARRIVAL class ranked three times at
                                     ``L x INV_WEIGHT`` near 2^30 while ``V`` stands
                                     still, then the class changed to START_TAG: the
                                     flow's start tag and that of a fresh flow lie in
                                     ``[V - 2^31, V + 2^30)``, and the fresh flow's is
                                     not after the first flow's in serial order
start tag limit                      a flow ranked eight times at ``L x INV_WEIGHT`` =
                                     9,000 x 8,191 while no packet starts: start tags
                                     ``V + k x 73,719,000`` up to the sixth, then
                                     ``V + START_LEAD``, and the record with its lap
                                     count. ``V`` then moves by 100,000,000, and a
                                     request whose time cycle is before the move starts
                                     at the capped ``F_prev``, which ``V`` of the time
                                     cycle would cap again. Run on a START_TAG class
                                     with the cap in the lap after ``V`` and with
                                     ``F_prev`` in the lap after the cap, and on a
                                     FINISH_TAG class. A record forced three laps ahead
                                     of ``V``, which traffic cannot leave and which the
                                     serial compare alone reads as behind
                                     ``V + START_LEAD``, is capped as well
program change at the tag stage      a class table change seen first by the tag stage
                                     of a request, from START_TAG to ARRIVAL, ARRIVAL to
                                     START_TAG, FINISH_TAG to CONSTANT and PACING to
                                     FINISH_TAG, with the flow's record ahead of ``V``.
                                     The class is idle in the lookup cycle, and the flow
                                     is ranked under the new program, start tag and
                                     record included. Two more changes are made one
                                     cycle earlier and are seen by the lookup
time program across a wrap           decisions taken under START_TAG start after the
                                     class changed to ARRIVAL, so ``V`` crosses a lap
                                     boundary and a multiple of 2^32 while two flows
                                     are ranked back to back with same-flow stalls.
                                     Every record must follow the ``V`` of its lookup,
                                     a record one lap ahead of ``V`` must stay valid
                                     for a scrubber period, and after a change back to
                                     START_TAG the flow starts at ``F_prev`` in
                                     ``[V, V + 2^30)``, not before a fresh flow at ``V``
scrubber under full load             every record three laps stale, then requests in
                                     every cycle: every flow is visited within
                                     2^SCRUB_W cycles and stale records are marked
output held                          the tier lists take nothing for 300 cycles while
                                     requests and a FLOW_CFG write wait: the write is
                                     acked during the hold and every append comes out
                                     in order after it
first requests after the sweep       the first and last flows hold valid class-7
                                     records before a reset and are requested in the
                                     first ready cycles: both are ranked in class 0,
                                     tier 0, from ``V``
==================================== ====================================================

The synthesis results below were measured on commit ca965b8, with the
virtual time history. The slack is the worst setup slack at the WC corner,
as mapped and with the nets of 16 or more loads buffered. No endpoint fails.

============================ ====================== ====== ====== ========= =========
Make target                  Parameters             Cells  Macros As mapped Buffered
============================ ====================== ====== ====== ========= =========
``make synth UNIT=agt_rank`` defaults               77,061 148    +469.1 ps +469.1 ps
``make synth UNIT=agt_rank`` ``FLOWS=1024 TIERS=4`` 38,211 13     +719.6 ps +719.6 ps
============================ ====================== ====== ====== ========= =========

In both runs the worst path runs from the flow schedule memory read data to
``tag_span_r``. ``make gate UNIT=agt_rank`` on the reduced netlist passes,
with 28 control bits known for 2,048 cycles after reset and the
initialization done at cycle 1,023. Before the history, on c3b8998, the
default size gave 73,952 cells and 144 macros, with a slack of +529.6 ps as
mapped and of +597.6 ps buffered, from the tag memory read data to
``tag_span_r``.

After ca965b8 the unit changed in four ways that synthesis reads: the
request hold of 6c2c215, the start tag selection of 175da96, the history
write enable of 6294e7c and the start tag queues of 20 entries of 4dbb0b7.
The figures above therefore predate the final RTL. Agouti-TM Synthesis and
Timing, Section 7, gives the unit run on 6c2c215. The full-size ``agt_top``
run on 75d3605 given there is the only run that includes all four. The
full-size run on 1d4fabb and the synthesis steps of layout attempts 2 and 3
below include the first three, and layout attempt 4 includes all four.

``make synth UNIT=agt_rank SYN_PARAMS="FLOWS=1024 TIERS=4"`` on 02d0ef5,
with the start tag limit, gives 41,523 cells and 13 macros and a worst setup
slack at the WC corner of +732.1 ps, as mapped and buffered, from the flow
schedule memory read data to ``tag_span_r``. Both finish tags are formed
before the program select of the tag stage, so the program bits of
``i_class_cfg`` only pick the result.

The unit has been laid out five times at ``FLOWS=1024 TIERS=4`` by
``make pnr-agt_rank``, and attempts 3, 4 and 5 pass. Attempt 5, on 02d0ef5,
is of the final RTL, with the start tag limit and ``o_vtime`` (Agouti-TM
Synthesis and Timing, Section 7.1). The table below gives the figures after routing, with
the slack at the WC and BC corners.

========= ======== ========== ================== ============== =============== ======
Attempt   Commit   Instances  Setup WC / BC      Hold WC / BC   Slew violations Result
========= ======== ========== ================== ============== =============== ======
1         73de44b  105,483    +186.4 / +1,018.8  +12.8 / +9.1   353             fail
2         1d4fabb  105,078    +184.9 / +1,020.5  +23.7 / +19.3  43              fail
3         df21fab  105,080    +202.3 / +1,026.0  +20.0 / +18.2  0               pass
4         75d3605  109,323    +132.2 / +991.8    +13.8 / +19.0  0               pass
5         02d0ef5  113,596    +295.3 / +988.7    +27.0 / +25.5  0               pass
========= ======== ========== ================== ============== =============== ======

Attempt 1 failed on slew inside the history RAM tiling. The history tied
the write enable of its wrapper to a constant through a port that synthesis
keeps, and the constant reached the hold muxes of the wrapper's write
registers on unbuffered nets, with slews up to 1,890 ps against 320 ps.
Since 6294e7c the history RAM is written under the reset net (Agouti-TM
Design Review, row R34). Attempt 2 has no violation in the history and fails on
43 slews of up to 342.7 ps, all on one inverter net that drives 38 OA211
gates and five placement buffers. That net is the inverted low tier bit of
the flow schedule RAM read data, the select of the inverse weight
multiplexer, which the layout resizer buffered within the limit on
placement and global route wires and which detailed routing put 7% over it.
Attempt 3 has the same RTL, with the resizer buffering agt_rank nets to 80%
of the slew limit (``SLEW_MARGIN`` in ``syn/config.mk``), and passes.
Attempt 4 adds the start tag queues of 20 entries with the settings of
attempt 3, and passes. Attempt 5 adds the start tag limit and passes, with
detailed routing from 10,188 violations to 0 in five iterations, in 46
minutes on 6 threads with a router peak of 14.8 GB. ``make gate UNIT=agt_rank`` and the smoke and
``random_reduced`` (seed 5) runs of ``make gate-top UNIT=agt_rank`` pass on
the netlists of attempts 2, 3, 4 and 5.
