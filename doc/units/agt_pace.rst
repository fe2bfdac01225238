=====================================
agt_pace
=====================================

.. sectnum::

Function
========

``agt_pace`` takes every flow event from ``agt_flowq``, keeps each flow's
eligible time and sends flows on to ``agt_rank`` either at once or from a
timing wheel when their eligible time comes. It also holds the class and port
token buckets that mark classes over their maximum or under their minimum
rate.

Each flow has a time record that holds the earliest time of its next head.
On ``FEV_ACTIVATE`` and ``FEV_CONTINUE`` the new head of length ``head_len``
and arrival time ``head_arrival`` is given::

   eligible = max(record, head_arrival)
   record   = eligible + head_len x PACE_INTERVAL

with ``PACE_INTERVAL`` in cycles per byte as 12.12 fixed point. The record is
kept with its 12 fraction bits, and ``max`` takes the record when its whole
cycle is not before the arrival. An invalid record counts as far in the past.
``FEV_IDLE`` changes nothing, because the departed head has already left the
earliest time of its successor in the record. The eligible time therefore
follows the port-level rule of the specification, with the arrival taken at
the merge. Nothing depends on the cycle in which the event is handled.

The flow goes to rank with its head length, arrival time and eligible time
when its interval is zero or the eligible time is not in the future.
Otherwise its head length, arrival time and eligible time are written to the
head record and the flow is filed in the wheel.

Parameters and ports
====================

The parameters are listed below.

============ ======= ======================================================
Parameter    Default Meaning
============ ======= ======================================================
FLOWS        16384   flow count
WHEEL_SLOTS  4096    wheel slots
SLOT_CYCLES  256     cycles per slot
RELEASE_LEAD 24      cycles from the release cycle to the eligible time
HOLD_DEPTH   16      entries of the release hold
SCRUB_W      17      scrubber period is 2^SCRUB_W cycles
============ ======= ======================================================

The ports are those of the unit contract, used as below.

=================== ===== ===================================================
Port                Dir   Use
=================== ===== ===================================================
i_fev_*             in    flow events, valid/ready, 4-entry input queue
o_req_*             out   rank requests, valid/ready, registered output
i_pop_ev_*          in    shaper charge, valid only
i_refund_*          in    shaper refund, valid only
o_class_over_max    out   class maximum bucket below zero
o_class_under_min   out   class minimum bucket above zero
o_port_over_max     out   port maximum bucket below zero
o_class_max_short   out   class maximum bucket, less the charges not yet
                          applied, below zero
o_class_max_near    out   the same below MTU + 20 bytes
o_port_max_short    out   port maximum bucket, less the charges not yet
                          applied, below zero
o_port_max_near     out   the same below MTU + 20 bytes
i_class_cfg         in    bucket rates and bursts of each class
i_port_cfg          in    port maximum rate and burst
i_mtu               in    MTU register, for the near flags (registered)
i_now               in    cycle counter, for eligible times and the wheel
i_cfg_*, o_cfg_*    in    pace table operations, as in ``agt_rank``
o_ecc_corr          out   one-cycle pulse per corrected wheel memory read
o_ecc_fatal         out   one-cycle pulse per uncorrectable wheel memory read
i_ecc_inject        in    armed injection from the registers
o_injected          out   one-cycle pulse when a wheel write took the flips
o_ecc_capt_slot     out   kind, slot and syndrome of a wheel slot error
o_ecc_capt_node     out   kind, flow and syndrome of a wheel node error
o_init_done         out   set once all sweeps are finished
=================== ===== ===================================================

``o_fev_ready`` is low until ``o_init_done`` is set.

Event pipeline
==============

An event accepted from the input queue in cycle ``t`` reads the pace table
and the time record in ``t``. The lookup stage (``t+1``) takes the later of
the record and the arrival as the eligible time and multiplies
``head_len x PACE_INTERVAL`` (14 x 24 bits). The update stage (``t+2``) adds
them and writes the time record for ACTIVATE and CONTINUE events. The route
stage (``t+3``) compares the eligible time with ``now`` and pushes the flow
into the direct queue or the filing queue (6 entries each).
An event is accepted only when both queues have room for every event in
flight, so the pipeline never stops. An unpaced flow reaches ``o_req_valid``
six cycles after its event is pushed when all queues are empty.

Timing wheel
============

The wheel has WHEEL_SLOTS slots of SLOT_CYCLES cycles. Each slot holds a
linked list of flows (head, tail, valid), linked through the wheel node
memory. The release pointer is the absolute number of the slot being
released (32 bits of time less the slot bits). It moves to the next slot once
the current slot's list is empty and ``now`` has reached the next slot, so a
backlog carries over into the following slots in time order.

A flow is released at its release cycle, ``eligible - RELEASE_LEAD``. The
lead is kept no longer than the shortest delay from a release to the first
MAC beat of an idle block, so a paced packet reaches the wire at its eligible
time plus a few cycles plus the wait behind work already decided, and not
before. A release never comes more than a slot before its release
cycle, even when the hold is full, so a paced packet never leaves more than a
slot before its eligible time.

Filing
------

One filing operation is issued per cycle, from the filing queue or the
re-filing queue. The distance is the slot of the release cycle less the
release pointer. The borrow of ``- RELEASE_LEAD`` from the slot number is
taken on the pointer side (the pointer plus one is kept in a register), so
the distance is one subtraction.

=============================== ===========================================
Distance                        Outcome
=============================== ===========================================
0 or negative                   sent to rank at once, or to the hold when
                                the release cycle is later in the current
                                slot
1 to WHEEL_SLOTS - 2            appended to the slot's list
WHEEL_SLOTS - 1 or more         appended to the parking list
=============================== ===========================================

Because the distance is counted from the release pointer, a flow can never
land in the slot being released, also while the wheel lags.

Release
-------

When the pointer moves, the slot's list is read into the release walker and
the slot is cleared in the same read-modify-write. The walker reads one flow
every two cycles (node and head record read, then the request). A flow whose
release cycle lies later in the current slot goes to the hold; any other
flow goes to the release queue. The first flow of a slot reaches
``o_req_valid`` five cycles after ``now`` enters the slot when the wheel is
idle.

Hold
----

The hold (``agt_pace_hold``) keeps up to HOLD_DEPTH flows with the low
SLOT_CYCLES bits of their release cycle and the parity of their slot. An
entry becomes due, and stays due, once ``now`` reaches its cycle or its slot
ends. The lowest due entry is written to the release queue in a cycle the
walker leaves free. A flow that finds the hold full, or a passing flow that
meets a walker write to the hold in the same cycle, goes on at once.

Parking
-------

The parking list is handed to the park walker each time the pointer enters
slot 0 or slot WHEEL_SLOTS / 2, and a new list is started. The walker reads
each parked flow (one every two cycles, in the cycles the release walker
leaves free) and queues it for re-filing, where it is filed, parked again or
sent to rank. Handing over every half revolution, rather than once per
revolution, keeps a flow parked at distance WHEEL_SLOTS - 1 from passing its
slot before it is re-filed.

Shapers
=======

Each class has a minimum and a maximum bucket and the port has a maximum
bucket. A level is signed, in bytes with 12 fraction bits. Every cycle a
level becomes ``min(level + rate, burst) + delta``, where ``delta`` is the
net of the refund and the charge of that bucket's class (all classes for the
port bucket). A pop charges ``len + 20`` bytes. A refund returns
``charged_len + 20`` for an empty pop and ``charged_len - actual_len``
otherwise, which may be negative. Charges stop at a floor of -2^20 bytes. A
bucket whose rate is zero is held at zero and drives no flag.

The capture stage forms the net change of every bucket in the cycle of the
pop or refund and registers it. The buckets apply it in the next cycle, so a
pop or refund in cycle ``t`` shows in the over and under flags of cycle
``t+2``.

Projected flags
---------------

The PIFO decides every two cycles and samples the flags in its decision
cycle, and the pop event of a decision arrives two cycles after it. The
maximum buckets therefore also drive projected flags, formed from the level
plus the captured net change less the pop event of the current cycle. The
flags are listed below.

========= ==================================================================
Flag      Set when
========= ==================================================================
``short`` the projection is below zero
``near``  the projection is below ``MTU + 20`` bytes, where one more packet
          could take it below zero
========= ==================================================================

The projection covers every decision but the one the PIFO makes in the same
cycle. The PIFO holds a near class (or, for the port, every class) for one
slot after its pop to cover that one, so a maximum bucket goes below zero by
at most one packet. This is the flag timing the PIFO expects, so the
thresholds carry no extra margin.

Everything in the projection except the pop of the current cycle comes from
registers (``level_r``, the captured net change and the near offset). Each
bucket adds the level and the captured net change and forms two bases, the
sum less 20 bytes for ``short`` and less ``MTU + 40`` bytes for ``near``. A flag is set when its base is below -20,
or when the pop is of that bucket and the base is below its length. The pop
event therefore reaches the flags through its class decode and a 14-bit
compare only, which is split into two 7-bit halves behind kept nets so that
synthesis cannot map it as one long chain. The near offset is registered from
``i_mtu``, so a new MTU reaches the near flags one cycle late. The sign is
taken from the whole bytes of the level, because the fraction bits are at
least zero, so the adds are 23 bits wide.

The flags are not registered as a whole. A registered flag would also miss
the pop event of the sampling cycle, which the PIFO hold does not cover. The
short threshold would then have to rise to ``MTU + 20`` bytes and the near
threshold to twice that, and a class whose burst is below ``MTU + 20`` bytes
could never be chosen.

Scrubber
========

The scrubber visits one flow's time record per visit, in idle read slots of
the event pipeline, and rewrites as invalid a valid record that lies 2^30
cycles or more before ``now`` (the scrubber is given ``now - 2^30``). A
younger record still spaces the flow's next head, so it is kept. When no
visit has happened for ``2^SCRUB_W / FLOWS - 1`` cycles the next read slot is
reserved for it, so every record is visited at least once per 2^SCRUB_W
cycles. A record is therefore never read more than ``2^30 + 2^SCRUB_W``
cycles after its time, well inside the 2^31 range of the serial compare, and
a flow idle that long starts again at the arrival of its next head.

Memories
========

Every memory is an ``agt_ram_1r1w`` wrapper. The wheel memories carry SECDED.

============== ======================== ===============================================
Memory         Depth x width            Content
============== ======================== ===============================================
pace table     FLOWS x 24               pace interval
time record    FLOWS x 45               eligible time, fraction, valid
head record    FLOWS x 78               head length, arrival, eligible time
hold           HOLD_DEPTH x 102 (flops) request, release cycle bits, slot parity
wheel node     FLOWS x 20               next flow (14 bits with SECDED)
wheel slot     WHEEL_SLOTS x 36         head, tail, valid (29 bits with SECDED)
============== ======================== ===============================================

Port use per cycle
------------------

The port users are listed below, with the priority where more than one can
ask in the same cycle.

============== ====== =========================================== ==========================
Memory         Port   Users, by priority                          Cycle
============== ====== =========================================== ==========================
pace table     read   hazard re-read, configuration, event,       accept cycle
                      scrubber (shared address with time record)
pace table     write  sweep, configuration write                  FLOWS cycles, cfg access
time record    read   as pace table                               accept cycle
time record    write  sweep, event update, scrubber mark          update stage, free cycle
head record    read   release walker, park walker                 walker issue cycle
head record    write  route stage of a waiting flow               route stage
wheel node     read   release walker, park walker                 walker issue cycle
wheel node     write  filing link or parking link                 slot stage
wheel slot     read   slot load, then filing                      issue stage
wheel slot     write  sweep, slot clear on load, filing append    slot stage
============== ====== =========================================== ==========================

The two walkers never read in the same cycle, because each waits a cycle for
its data and the release walker has priority.

Collisions
----------

The outcome of each meeting on one address or resource is listed below.

============================================ ===========================================
Case                                         Outcome
============================================ ===========================================
time record read and write in one cycle      the write is forwarded to the lookup
event one cycle after one of the same flow   lookup stalls one cycle, then forwarded
IDLE then ACTIVATE of one flow               the activation sees the record of the
                                             departed head
scrubber mark and event write, one flow      the event write wins
slot read and write of one slot in a cycle   the write is forwarded to the slot stage
filing and slot load of the next slot        in issue order, so the load sees the filing
parking and hand-over in the same cycle      the hand-over waits one cycle
configuration write and event, one flow      events read before the write use the old
                                             interval, later ones the new
pace interval changed                        the stored eligible time is kept
several queues ready for ``o_req``           round robin among release, due-at-filing
                                             and direct queues
walker and hold both ready to write the      the walker writes, the hold waits a cycle
release queue
walker and a passing flow both bound for     the walker's flow is held, the passing
the hold                                     flow goes on at once
flush operations                             acked in the next cycle, nothing changes
============================================ ===========================================

Initialization and errors
=========================

After reset the pace table and time records are cleared (FLOWS cycles) and
every wheel slot is written empty with its check bits (WHEEL_SLOTS cycles).
The release pointer starts at the current slot. ``o_init_done`` is set when
all sweeps are done.

A single-bit error in a slot or node read is corrected and pulses
``o_ecc_corr`` one cycle after the read data is used. A double-bit error
pulses ``o_ecc_fatal``, and the unit goes on with the uncorrected data while
the block enters its fatal state. Node words read past the end of a list are
not checked, because they were never written.

Synthesis
=========

``make synth UNIT=agt_pace`` at the default parameters gives the figures
below, before placement and with the unit constraints (750 ps of input and
output delay). They were measured on commit c3b8998, after the write clock
inverter of the register-file macros, and the RTL of the unit has not changed
since.

=============================== ==========================================
Figure                          Value
=============================== ==========================================
standard cells                  91,503
macros                          448
setup WNS, WC, as mapped        +257.2 ps
setup WNS, WC, buffered         +398.4 ps
=============================== ==========================================

The worst path as mapped runs from ``i_pop_ev`` to ``o_class_max_near``, one
of the short and near flags that the pop event reaches in its own cycle. The
BC setup and the hold figures of this run are not given here.

Combinational paths
===================

Fifteen pairs of an input and an output port are joined by logic with no
register between. They were found on commit df21fab, whose agt_pace RTL is
that of 034f571, by an OpenSTA search from every input port to the output
ports of the netlist of ``make synth UNIT=agt_pace SYN_PARAMS="FLOWS=1024"``,
and by a search of the fan-out of every input port through the RTL, flattened
and mapped to single-bit gates by Yosys and cut at flops and RAM macros, at
that size and at the default size. The gate search takes every gate input to
reach its output, so it misses no pair, and the three searches give the same
pairs. No search was repeated on 75d3605. For this unit its RTL differs only
in the RAM wrappers, which gate their write enable with ``i_rst_n``. That gate
ends at the memory, so it adds no path between ports and the pairs are the
same.

The worst setup slack at the slow corner of the paths through each pair is
listed below, from the full-size ``make synth`` of ``agt_top``
(``unit_paths.txt``), as mapped and with high-fanout nets buffered.

================== ===================== ============== ============= =======
Input              Output                As mapped (ps) Buffered (ps) Commit
================== ===================== ============== ============= =======
``i_pop_ev_valid`` ``o_class_max_short`` +1,783.9       +1,784.1      75d3605
``i_pop_ev_valid`` ``o_class_max_near``  +1,836.3       +1,836.4      75d3605
``i_pop_ev_valid`` ``o_port_max_short``  +1,877.4       +1,877.4      75d3605
``i_pop_ev_valid`` ``o_port_max_near``   +1,876.9       +1,877.0      75d3605
``i_pop_ev``       ``o_class_max_short`` +1,708.5       +1,736.9      75d3605
``i_pop_ev``       ``o_class_max_near``  +1,733.2       +1,733.3      75d3605
``i_pop_ev``       ``o_port_max_short``  +1,770.6       +1,770.6      75d3605
``i_pop_ev``       ``o_port_max_near``   +1,799.9       +1,799.9      75d3605
``i_class_cfg``    ``o_class_over_max``  +1,936.7       +1,936.7      75d3605
``i_class_cfg``    ``o_class_under_min`` +1,943.6       +1,943.6      75d3605
``i_class_cfg``    ``o_class_max_short`` +1,858.0       +1,858.1      75d3605
``i_class_cfg``    ``o_class_max_near``  +1,884.7       +1,884.8      75d3605
``i_port_cfg``     ``o_port_over_max``   +1,993.3       +1,993.3      75d3605
``i_port_cfg``     ``o_port_max_short``  +1,906.9       +1,906.9      75d3605
``i_port_cfg``     ``o_port_max_near``   +1,902.1       +1,902.1      75d3605
================== ===================== ============== ============= =======

The pop event paths start at the pop event registers of ``agt_tiers``, the
configuration paths at the table registers of ``agt_csr``, and all of them end
at eligibility and pop registers of ``agt_pifo``. Synthesis merges the list
bits of the pop event register with the refill index register of
``agt_tiers``, which holds the same bits, so the worst path of ``i_pop_ev`` to
``o_class_max_short`` starts at ``refill_idx_r`` in ``unit_paths.txt``.

Verification
============

``tb_pace`` runs at FLOWS = 64, SLOT_CYCLES = 16, WHEEL_SLOTS = 4096,
RELEASE_LEAD = 5 and HOLD_DEPTH = 4 on three seeds, with ``now`` starting at
0xFFFF0000 so that time wraps. Its model keeps each flow's record exactly, in
1/4096 cycle, and gives the exact eligible time of every request. A second
instance with slots of 2^20 cycles runs on a time base that steps 2^17 cycles
a clock, so that records age past 2^30 cycles.

================================ ========================================================
Test                             Checks
================================ ========================================================
random traffic                   40 flows, unpaced and paced (up to 5 cycles per byte),
                                 mixed lengths, arrivals up to 6,000 cycles back,
                                 continuations, idles and reactivations; eligible time,
                                 length and arrival of every request, with heads due
                                 both at the record and at their arrival; no paced
                                 release before its release cycle unless the wheel sent
                                 it on with the hold full, and never a slot early;
                                 lateness from the release cycle at most 24 cycles plus
                                 2 per release in between; unpaced flows through in 16
                                 cycles
backpressure                     the same with random ``i_req_ready``, values only
filing decisions                 every pass, filing and parking decision recomputed from
                                 the slot of the release cycle and the pointer
horizon                          flows at 4,094, 4,095, 4,096 and 10,000 slots from the
                                 pointer: filed, parked, parked, parked three times or
                                 more; all released on time
horizon with lag                 48 flows due at the end of one slot delay the pointer
                                 by about four slots and overflow the hold; flows at
                                 4,091 to 4,096 slots from ``now`` are parked or filed
                                 by their distance from the pointer and released on time
back-to-back events              two heads of one paced flow pushed 0 to 3 cycles apart:
                                 the second is due at the record the first wrote, through
                                 the lookup stall and the write forward
long idle                        a record 6,000 cycles ahead is marked stale once it is
                                 2^30 cycles old and the flow is due at its next
                                 arrival; no record of the main instance is ever marked
token buckets                    6,000 cycles of random pops and refunds (empty pops and
                                 negative refunds included) checked every cycle against
                                 a bucket model: class maximum, class minimum, port
                                 maximum, zero rates; short and near flags of every
                                 class and the port against the model level with the
                                 pending charges, including cycles where a pop shows
                                 in the short flag before the over flag
configuration                    read-back of every write, flush ack in one cycle
================================ ========================================================

The result of ``make unit-pace`` on the seeds in ``dv/unit/pace/seeds`` is
three passes. The SECDED paths and the parking walk at full size are not
exercised by this testbench.
