=====================================
Agouti-TM Interface Specification
=====================================

.. sectnum::

Overview
========

Agouti-TM is one 100 GbE egress traffic manager instance. Packets arrive on
four 512-bit AXI4-Stream sources, are admitted whole on their first beat,
stored in a shared buffer of 8,192 cells of 256 bytes and queued per flow.
Backlogged flows wait in one of 256 tier lists (8 classes of 32 tiers). A
256-entry PIFO orders the lists by the rank of each list's head flow, and the
chosen packets leave on one 512-bit AXI4-Stream master to the MAC. Firmware
configures the block through an APB4 slave.

The block has one clock, ``i_clk`` (400 MHz), and one synchronous active-low
reset, ``i_rst_n``. The APB4 slave runs on the same clock.

The sizes are parameters of ``agt_top``, listed in the table below.

=============== ========= ========= ==============================================
Parameter       Default   Reduced   Meaning
=============== ========= ========= ==============================================
FLOWS           16384     1024      flows, ids 0 to FLOWS-1
CELLS           8192      1024      buffer cells of 256 bytes
TIERS           32        4         tiers per class; PIFO entries = 8 x TIERS
WHEEL_SLOTS     4096      4096      pacing wheel slots
SLOT_CYCLES     256       256       cycles per wheel slot
=============== ========= ========= ==============================================

Ports
=====

The ports of ``agt_top`` are listed below. Source ports are arrays indexed by
source number ``s`` (0 to 3).

=================== ===== ============ ===============================================
Port                Dir   Width        Meaning
=================== ===== ============ ===============================================
i_clk               in    1            clock
i_rst_n             in    1            synchronous reset, active low
i_src_tvalid[s]     in    1            source beat valid
o_src_tready[s]     out   1            source beat ready
i_src_tlast[s]      in    1            last beat of a packet
i_src_tdata[s]      in    512          beat data, byte 0 in bits 7:0
i_src_tkeep[s]      in    64           byte enables
i_src_tuser[s]      in    32           descriptor, valid on the first beat only
o_src_xoff[s]       out   8            per-class XOFF to source ``s``, bit ``c``
                                       for class ``c``
o_mac_tvalid        out   1            MAC beat valid
i_mac_tready        in    1            MAC beat ready
o_mac_tlast         out   1            last beat of a packet
o_mac_tdata         out   512          beat data
o_mac_tkeep         out   64           byte enables
o_mac_tuser         out   5            class [2:0], CE mark [3], abort [4]
i_mac_pause         in    8            pause status, bit ``c`` pauses class ``c``
i_apb_psel          in    1            APB4 select
i_apb_penable       in    1            APB4 enable
i_apb_pwrite        in    1            APB4 write
i_apb_paddr         in    20           APB4 byte address
i_apb_pwdata        in    32           APB4 write data
i_apb_pstrb         in    4            APB4 write strobes
i_apb_pprot         in    3            APB4 protection, ignored
o_apb_pready        out   1            APB4 ready
o_apb_prdata        out   32           APB4 read data
o_apb_pslverr       out   1            APB4 error
o_irq               out   1            interrupt, level, active high
=================== ===== ============ ===============================================

Source interface
================

Handshake
---------

Each source is an AXI4-Stream slave. A beat transfers in a cycle where
``i_src_tvalid`` and ``o_src_tready`` are both high. A packet is a run of
beats ending with ``i_src_tlast``. The first beat after reset or after a
beat with ``i_src_tlast`` is a first beat. Sources may insert idle cycles
anywhere. The block may hold ``o_src_tready`` low for any number of cycles.
It takes at most one beat per cycle over the four sources, which is the rate
of the cell buffer's write port, so ``o_src_tready`` is high for at most one
source in a cycle and follows ``i_src_tvalid`` in the same cycle. Sources
with room in their staging take turns.

Descriptor
----------

``i_src_tuser`` of the first beat carries the descriptor below. It is ignored
on other beats.

======= ======== ===============================================================
Bits    Field    Meaning
======= ======== ===============================================================
13:0    flow     flow id
16:14   class    traffic class
30:17   length   packet length in bytes, 1 to the MTU register
31      ecn      the packet is ECN-capable and may be CE-marked
======= ======== ===============================================================

A packet of ``length`` bytes has ``ceil(length/64)`` beats. Byte ``i`` of
the packet is byte ``i mod 64`` of beat ``floor(i/64)``. ``i_src_tkeep`` must
be all ones on every beat but the last, and on the last beat exactly the low
``length mod 64`` bits, or all ones when ``length mod 64`` is 0.

XOFF
----

``o_src_xoff[s][c]`` high asks source ``s`` to stop sending packets of class
``c``. A source must start no new packet of class ``c`` later than 32 beats
after XOFF is asserted; it may finish the packet it is sending. XOFF is only
asserted for lossless classes, by the admission rules of Section 5.3, and is
all ones while the block is initializing or in the fatal state.

MAC interface
=============

The MAC port is an AXI4-Stream master. A packet is sent as ``ceil(length/64)``
consecutive beats with ``o_mac_tlast`` on the last. ``o_mac_tkeep`` follows
the rule of Section 3.2. ``o_mac_tuser[3:0]`` is constant over a packet's
beats, and ``o_mac_tuser[4]`` (abort) can be set on the last beat only.
Payload signals are stable while ``o_mac_tvalid`` is high and
``i_mac_tready`` is low.

``o_mac_tvalid`` stays high from a packet's first beat to its last. A packet
is started only while the egress queue of admission charges to release
(8 entries) has room for its charge, so a full queue delays the next packet
and never cuts one that has started. The release port takes one charge per
cycle, shared in turn with flush discards and with packets dropped after
admission (errors 7 to 9), so the queue can fill only while those releases
meet a run of short packets on the MAC port. ``o_mac_tvalid`` can then be
low between two packets.

If ``o_mac_tuser[4]`` (abort) is set on the last beat, the packet's data is
incomplete and the MAC must spoil the frame. This happens only on an
uncorrectable memory error (Section 8.3).

``i_mac_pause[c]`` high stops the scheduler from choosing packets of class
``c``. It acts at packet boundaries. Work already chosen is still sent.

The scheduler decides only as far ahead as the MAC port needs. A packet is
chosen only while fewer than 20 beats of chosen packets (the lead) are still
to be sent on the MAC port, where the packet chosen in the previous decision
slot counts as one beat, because its length is counted only after the next
decision. The lead covers the time from a decision to its packet's first beat
on the MAC port, during which the port must not run dry, and it does not
depend on the MTU. One chosen packet of MTU size can still take the chosen
work to the lead plus ``ceil(MTU/64)`` beats. After the pause is asserted a
class can therefore send at most the packet in flight, plus 20 beats, plus
two packets. With 64-byte packets that is 22 frames after the one in flight,
and at an MTU of 9,216 at most 308 beats.

Packet path
===========

Ingress
-------

The four sources are merged round-robin at one beat per cycle, so packets
from different sources are stored interleaved. The first beat of each packet
is checked and admitted or dropped whole (Sections 5.2 and 5.3). A dropped
packet's beats are accepted and discarded up to TLAST.

While an admitted packet arrives, its beats are counted:

* the beat after beat ``ceil(length/64)`` with no TLAST seen marks the packet
  bad (overlength); its remaining beats up to TLAST are discarded;
* a TLAST before beat ``ceil(length/64)`` marks it bad (early last);
* a TKEEP against the rule of Section 3.2 marks it bad (keep).

A bad packet is dropped. Its cells are freed and its admission charge is
released. Sources other than the one with the error keep running.

Per-flow order is the order in which packets' last beats are merged. A
packet is queued to its flow once all its beats are in the buffer, and
packets are queued in that order.

Descriptor checks
-----------------

The checks below are made on the first beat, in this order. The first that
fails names the error, and the packet is dropped without taking any cell.

==== ================= ==============================================================
Code Error             Condition
==== ================= ==============================================================
1    flow range        flow id is at or above the FLOW_COUNT register
2    flow invalid      the flow's VALID bit is clear
3    class disabled    the descriptor's class has ENABLE clear
4    class mismatch    the descriptor's class differs from the flow's class
5    flushing          a flush of the flow is in progress
6    length            length is 0 or above the MTU register
7    overlength        more beats than the length gives, counted as they arrive
8    early last        TLAST before the last beat the length gives
9    keep              TKEEP against the rule of Section 3.2
==== ================= ==============================================================

When one beat breaks more than one of the rules of errors 7 to 9, the lowest
code names the error.

Every error drop counts in the source's ERR_DROPS counter and in the global
ERR_COUNT register of its code.

Admission
---------

A packet of ``length`` bytes needs ``cells = ceil(length/256)`` cells.
Admission is decided on the first beat for the whole packet, and the whole
packet is charged to one pool. The pool, the source, the class and the cell
count are stored with the packet, and exactly that charge is released when the
packet leaves the buffer, whether it is sent, flushed or dropped by an error.

For a packet of class ``c`` from source ``s`` the pools are tried in this
order:

1. **Reserve.** Charged to the class reserve if the class's reserve occupancy
   plus ``cells`` is at most ``MIN_CELLS[c]``.
2. **Shared.** Charged to the shared pool if the class's shared occupancy plus
   ``cells`` is at most ``free_shared >> ALPHA_SHIFT[c]``, where
   ``free_shared`` is ``SHARED_CELLS`` minus the shared cells in use.
3. **Lossy classes.** Otherwise the packet is dropped and counted in the
   class's DROPS and the source's DROPS counters.
4. **Lossless classes.** Otherwise XOFF is asserted for source ``s`` and class
   ``c``, and the packet is charged to the class headroom (``HDRM_CELLS[c]``,
   charged per source and class). If the headroom is also spent, the packet
   takes free shared-pool cells beyond the threshold. A lossless packet is
   never dropped for congestion, because the source hold below keeps a pool
   open for every first beat of an enabled lossless class that is merged.
   Cells taken beyond the threshold count in the class's shared occupancy and
   in the shared cells in use.

Once XOFF is set for source ``s`` and class ``c``, a packet of that pair
tries the headroom first, and then the reserve, the shared pool and the cells
beyond the threshold in the order above. XOFF is released when the pair's
headroom charge is zero and the class's shared occupancy is zero, or when
the headroom charge is zero and the shared occupancy plus ``XON_OFFSET[c]``
is at most ``free_shared >> ALPHA_SHIFT[c]``. The shared occupancy and
``free_shared`` are those of the previous cycle. A shared-pool charge of any
class makes the threshold test fail in the next cycle, and one of class
``c`` makes the zero test fail. After XOFF is set, a source can still
deliver its 8 staged beats, the 32 beats it may send before it reacts, and
the beat merged in the deciding cycle. Each of these 41 beats can start a packet of one cell,
and the last can start a packet of MTU size, so the headroom needed per source
and class is ``41 + ceil(MTU/256)`` cells (77 cells at an MTU of 9,216).
``HDRM_CELLS`` is the class total over the four sources, so a class that must
never reach the fallback needs four times that (308 cells). While XOFF is set
for every source of such a class, the source hold below does not stop it
either, because a source's packets in its window before the last take at
most 41 cells, so the headroom keeps room for an MTU packet after every
pending packet.

The source hold keeps a lossless first beat at the head of its source's
staging until one pool of its class is sure to have room for it. It is
decided before admission, because a first beat is admitted two cycles after
it is merged, behind up to three earlier first beats that are not yet
decided. The hold of source ``s`` follows the first beat at the head of that
source's staging. Let the beat have class ``c`` and length ``L``, and let
``n = ceil(L/256)``. If ``c`` is lossless and enabled and ``L`` is 1 to the
MTU register, the beat is merged in cycle ``m`` only while one of the values
below is at least ``n``:

* ``MIN_CELLS[c]`` minus the class's reserve occupancy,
* ``HDRM_CELLS[c]`` minus the class's headroom occupancy (HDRM_USED),
* ``SHARED_CELLS`` minus the shared cells in use (SHARED_USED),

each less the cells of every packet whose first beat was merged in cycles
``m-3`` to ``m-1`` and that may be charged to that pool. A pending packet of
class ``c`` counts against all three values, and a pending packet of another
class against the shared pool only. The occupancies are those at the start
of cycle ``m-1``, so a release applied in cycle ``m-1`` or later is not yet
seen. A pending packet counts with ``ceil(length/256)`` cells whatever its
checks find, except the packet merged in cycle ``m-3``, which is left out if
it fails a descriptor check, because that check is made in cycle ``m-1``.
The limits and the MTU register are read in cycle ``m-1``, SHARED_CELLS
in cycle ``m-2``, and LOSSLESS and ENABLE in cycle ``m``.

A first beat of a lossy class is never held for room. Neither is a first
beat of a class with ENABLE clear, nor a lossless first beat whose length is
0 or above the MTU register. These are the descriptor errors that the hold
can see before the merge. Such a beat is merged as soon as its turn comes and
dropped with error 3 or 6 (or an earlier error), so it takes no cell. The
checks on the flow (errors 1, 2, 4 and 5) are made only after the merge, so
a first beat of an enabled lossless class that fails one of them is held like
any other until a pool has room for it, and is then dropped without taking a
cell. The hold of cycle ``m`` is prepared in cycle ``m-1`` from the beats then
in the staging, so a first beat of an enabled lossless class that the source
transferred in cycle ``m-1`` is held in cycle ``m`` whatever its length and
the pools. The earliest merge of such a beat is therefore two cycles after its
transfer, one cycle later than for a lossy first beat. While a flow table
access from the registers waits for its table cycle (three cycles at most),
every first beat of every class is held.

While the first beat is held, it waits at the head of the source's staging,
the source's later beats queue behind it whatever their class, and TREADY
goes low once the 8 staging places are full. Other sources are merged
meanwhile, each under its own hold. The hold ends when the pending packets
are decided or releases open a pool. A packet whose ``n`` exceeds
``MIN_CELLS[c]``, ``HDRM_CELLS[c]`` and ``SHARED_CELLS`` alike cannot be
merged even into empty pools, and its source stays held until the firmware
raises one of these limits to ``n`` or more, lowers the MTU register below
``L`` so that the packet becomes a length error, or clears the class's
LOSSLESS or ENABLE bit. A lossless class that
receives packets of MTU size therefore needs one pool of at least
``ceil(MTU/256)`` cells (36 cells at an MTU of 9,216).

A lossy ECN-capable packet that is admitted while the class occupancy (all
pools), taken before the packet's own charge, is at or above ``ECN_CELLS[c]``
is CE-marked: ``o_mac_tuser[3]`` is set on its beats and it counts in the
class's CE_MARKS counter.

The firmware computes ``SHARED_CELLS`` as ``CELLS - sum(MIN_CELLS) -
sum(HDRM_CELLS)`` and writes it. It must keep ``sum(MIN_CELLS) +
sum(HDRM_CELLS) + SHARED_CELLS`` at or below CELLS, because admission
charges the pools and does not look at the free cells. When the pools
promise more than CELLS, a packet can be admitted while no cell is free. Its
beat that needs a new cell then waits to be written until a sent, flushed or
dropped packet frees one, and the beats of every source and class wait behind
it, so TREADY goes low once the staging places are full. No packet is
dropped or overwritten because of the wait. The packets still being received
hold at most ``4 x ceil(MTU/256)`` cells, so the wait ends once enough stored
packets have left. It lasts as long as they are held, for example by a MAC
pause of their class, and the reserve and headroom of every class are not
guaranteed meanwhile.

A write to CLASS_CFG, MIN_CELLS, HDRM_CELLS, SHARED_CELLS or MTU is refused
(PSLVERR, no change) if after it an enabled lossless class would have
MIN_CELLS[c], HDRM_CELLS[c] and SHARED_CELLS all below ``ceil(MTU/256)``
cells, because the source hold could then never merge a packet of MTU size of
that class. SHARED_CELLS is compared as it is stored. To lower such a class
below one packet in every pool, clear its LOSSLESS or ENABLE bit first.

Output
------

A packet is sent on the MAC port with its data, length and class as received,
and with the CE mark decided at admission. Back-to-back packets leave with no
idle cycle between them while the MAC is ready and work is queued, apart from
the waits for the release queue at packet starts of Section 4. A flow is
chosen at most once in 24 cycles, so packets of one flow alone leave back to
back only from 24 beats (1,473 bytes).

Scheduling
==========

Lists and ranks
---------------

Every flow has a class and a tier (FLOW_CFG). A flow with queued packets is
backlogged and sits in exactly one place: the list ``{class, tier}``, the
pacing wheel, or in transit between them. A flow is appended at the tail of its
list when it becomes head-of-line: when its first packet arrives at an empty
flow (activation), when its head packet departs and packets are left
(continuation), or when the wheel releases it. Continuations of unpaced flows
are appended to their lists in the order of their decisions. Each list is
served in FIFO order of its flows, one packet per visit. Every non-empty list
has one entry, with the rank of the list's head flow, which is held in the
PIFO or waits to enter it (Section 6.3). Each decision sends the head packet
of the head flow of the list with the earliest eligible rank.

A rank is the key ``{7 - PRIO[c], value, tie}``. Keys compare first by the
priority part (a larger PRIO is served first), then by the 32-bit value as a
serial number: ``a`` precedes ``b`` when ``a - b`` taken as a signed 32-bit
number is negative, then by ``tie``. For the tag programs (START_TAG and
FINISH_TAG) ``tie`` is the list id ``{class, tier}``, so lists with equal tags
are served in list order, the lower tier first. For the other programs ``tie``
is zero. Equal keys are served in the order they entered the PIFO, so lists
with one CONSTANT value take turns and are not served in list order.

The value comes from the class's rank program (CLASS_CFG.RANK), for the head
packet of length ``L`` of a flow in tier ``t``:

=========== ==== ==================================================================
Program     Code Value
=========== ==== ==================================================================
START_TAG   0    start tag ``S = max(F_prev, V[c])``, ``V[c]`` of the time cycle
FINISH_TAG  1    finish tag ``F = S + L x INV_WEIGHT[c][t]``
ARRIVAL     2    the cycle time at which the head packet's last beat was merged
PACING      3    the head packet's due cycle (Section 6.4)
CONSTANT    4    CONST_VALUE[c], at most 2^31 - 1 (Section 6.3)
=========== ==== ==================================================================

``F_prev`` is the flow's finish tag from its previous packet, and ``F = S + L x
INV_WEIGHT`` is stored as the new ``F_prev`` when the packet is ranked.
``max`` is taken in serial order. A start tag more than ``3 x 2^27``
(402,653,184) ahead of the ``V[c]`` seen in the ranking cycle ``r`` (Section
"Virtual time") is taken as that ``V[c] + 3 x 2^27``, so every tag is less
than 2^29 ahead of ``V[c]`` when it is ranked. While every decision of the
class sends its packet, a start tag leads ``V[c]`` by less than ``(2 x 16,383
+ 1,280) x 8,191`` (278,870,786, at the limits of MTU and INV_WEIGHT), so the
limit changes only tags that empty decisions of flushed flows (Section 7.7)
have carried further ahead. Tags are computed for every program, so a
class can change program at any time. Under ARRIVAL, PACING and CONSTANT
``S`` is ``V[c]`` itself. Packets chosen under these programs do not move
``V[c]`` (below), so each ``F_prev`` stays within one ``L x INV_WEIGHT`` of
it, and a class that changes to a tag program finds its flows' tags in the
range of Section "Virtual time".

Virtual time
------------

Each class keeps its own virtual time ``V[c]``, a 32-bit value that is zero
after reset. ``V[c]`` is the start tag of the packet of class ``c`` last sent.
It moves when a packet starts on the MAC port, that is when its first beat is
transferred, and not when the packet is chosen, because chosen packets run
ahead of the wire by up to the lead (Section 4). The packet's start tag is the
value it was chosen with for START_TAG, and that value minus ``L x
INV_WEIGHT[c][t]``, with the weight in force at the decision, for FINISH_TAG.
Only packets chosen while the class had a tag program move ``V[c]``. ``V[c]``
takes the start tag if it is later in serial order and otherwise stays, so
``V[c]`` never moves backwards. A start tag that precedes ``V[c]`` is taken as
``V[c]``. A class that sends nothing keeps its ``V``.

A decision that never reaches the wire does not move ``V[c]``. This is the
empty decision of a flushed flow (Section 7.7), which sends nothing. A packet
that ends with the abort bit has started and has moved ``V[c]``. In the fatal
state (Section 8.5) only the packet that the cell fetch had taken can still
start, and it moves ``V[c]`` like any other. After it every ``V`` stands still until
reset.

A flow is ranked when its start tag is computed, two cycles or more before it
is first offered for append to its list. The ``V[c]`` seen in cycle ``t``
is the value after every first beat transferred in cycle ``t - 2`` or
earlier, so for a first beat transferred in cycle ``s`` it is the new value
from cycle ``s + 2`` on.

The start tag takes ``V[c]`` as it was seen in the head packet's time cycle
``a``, not in the ranking cycle ``r``. The time cycle is the head packet's
due cycle as the block takes it (the PACING value, Section 6.4). For a flow
without pacing that is the cycle in which its last beat was merged (the
ARRIVAL value), except for the packets that follow a write clearing
PACE_INTERVAL, whose spacing may still use the old interval. This is the virtual time at the packet's arrival, as
weighted fair queueing defines it, and it keeps the delay of the ingress,
queue and pacing stages out of the tags. The block
keeps the ``V`` of the last 128 cycles for this, so it uses the ``V[c]`` seen
in cycle ``r`` instead when ``a`` is after ``r`` or more than 127 cycles
before it, when ``V[c]`` crossed a multiple of 2^30 between cycles ``a`` and
``r``, and in the first 128 cycles after reset. A paced flow that is released
before its due cycle (Section 6.4) therefore takes the ``V[c]`` of ``r``.
``F_prev`` does not depend on ``a``, so for a flow that continues the rule
changes the start tag only when ``F_prev`` precedes the ``V[c]`` of ``r``.

The start tag of every decision is held, in decision order, until its packet
starts or its dequeue finds the flow empty. The block holds 20 start tags,
one per beat of the lead. A decision is made only while fewer than 20 beats
of chosen packets are still to be sent, with the packet of the previous slot
counted as one beat (Section 4). Every chosen packet that has not started has
at least one beat still to be sent, and an empty decision counts with its
charged length until its dequeue ends, so at most 20 decisions wait for their
first beat. A start tag is taken in five cycles or more after its decision
and released no later than the cycle in which the lead stops counting its
decision, so the held tags never outnumber the waiting decisions and the 20
entries cannot overflow. An assertion checks this bound. Reset sets every
``V`` to zero and clears the held start tags. In the fatal state the start
tags of decisions that will not start stay held until reset.

A flow whose ``F_prev`` ``V[c]`` passes by 2^30 or more, while it is idle or
while its next packet waits in the pacing wheel, restarts at ``S = V[c]``.
The block tracks this with a lap count kept with every ``F_prev``, so the
start tag is right however long the flow stays away.

Eligibility and order of choice
-------------------------------

A list is eligible when its class is not paused (``i_mac_pause``) and not over
its maximum rate. The choice is the eligible entry with the earliest key. If
any eligible entry belongs to a class that is under its minimum rate, the
earliest such entry is chosen instead. No choice is made while the port is over
its maximum rate or while the chosen work is at the lead (Section 4).

The PIFO takes in one list per decision slot of two cycles. A list enters
when it becomes non-empty, and the list just chosen enters again with the rank
of its next flow if it has one. A list therefore waits outside the PIFO when
more than one list needs to enter in a slot.

A list begins to wait in the cycle in which the append that makes it
non-empty is taken, or in the last cycle of the slot in which it was chosen
when it has a next flow and does not enter again at once. Until it enters the
PIFO it carries an order stamp, the cycle in which it began to wait. Waiting
lists are kept in the wait order: by key, then by stamp, the earlier first. Of
two lists that began to wait in the same cycle, a list that became non-empty
goes ahead of a list that was chosen. A stamp more than 2^18 cycles old is
taken as exactly 2^18 cycles old, as that of a list that became non-empty
then, and of two lists with equal keys and equal stamps the lower list id goes
first. The wait order is therefore total. The PIFO holds no stamps.

In every slot, the list just chosen and the first of up to four waiting lists
(the four) in the wait order are compared by key, and the earlier enters. On
an equal key the waiting list enters, because the list just chosen began to
wait later. A chosen list that does not enter joins the four with the stamp of
that cycle, so it goes behind every waiting list of its key. A list that
becomes non-empty while no other list waits is compared from the first slot
that ends two cycles or more after its append.

More than four lists wait only when lists become non-empty faster than one per
slot, for example when many flows become backlogged at once after reset. A
list that becomes non-empty first passes a staging order of at most four
lists, which moves one list on in every cycle except the first cycle of a slot
with a rotation (below). The list then takes a free place of the four if no
other list waits beyond them, and otherwise goes to the back of the queue, in
which the other waiting lists are kept in first-in order. A free place of the
four takes the first list of the queue, in any cycle. In the first cycle of
every slot in which the four are full and the queue holds a list, the first
list of the queue is compared with the latest of the four in the wait order
(the rotation). The earlier of the two is one of the four afterwards, and the
other goes to the back of the queue with its stamp.

A decision passes over a waiting list ``W`` when it chooses a list that ``W``
precedes in the wait order. For this the chosen list is taken with the key and
stamp with which it entered the PIFO, or with the stamp of the cycle in which
it entered if it entered again at once, and stamps are taken as they are,
without the limit of 2^18 cycles. The clock of ``W`` starts in the later of
two slots: the slot in which ``W`` began to wait, and the last slot in which
``W`` met four waiting lists ahead of it, that is, in which ``W`` was the first
list of the queue and lost the rotation, or was the latest of the four and
went to the back of the queue in the rotation. With the clock of ``W`` started
in slot ``n``, a decision passes over ``W`` only in the cases below.

* In slot ``n`` or one of the next ``B`` slots, where ``B = LISTS - 1`` and
  ``LISTS = 8 x TIERS`` is the number of lists (255 slots at the default
  size). No list that ``W`` precedes enters the PIFO in slot ``n + B`` or
  later while ``W`` waits.
* In a slot whose decision does not choose the list that entered in the slot
  before, because that list is of a class that is not eligible then or loses
  to an under-minimum class. Keys are compared without regard to eligibility.
* When it chooses a list of the key of ``W`` that entered the PIFO while ``W``
  waited outside the four and was held there past the ``B`` slots, for example
  by decisions of earlier keys. The PIFO orders equal keys by entry and not by
  stamp, so that list stays ahead of the lists of its key that enter after it.
  Each such list passes over ``W`` at most once, because once chosen it goes
  behind ``W``.
* When the stamps of ``W`` and of a list of its key are both taken as 2^18
  cycles old, and that list began to wait after ``W`` but has the lower list
  id. This needs ``W`` to wait for more than 2^18 cycles.

``B`` follows from the moves of ``W``. A list that became non-empty in slot
``n`` has at most three lists ahead of it in the staging order, which moves in
the last cycle of every slot, so it leaves the staging order by the last cycle
of slot ``n + 3``. A list goes to the queue only while the four are full or the
queue holds a list, and a place that a list leaves for the PIFO is filled from
the queue by the end of the next slot, while that list is still in the PIFO.
While the queue holds a list, at least four other lists are therefore among
the four or in the PIFO, and at most ``LISTS - 5`` lists are ahead of ``W``
when it goes to the back of the queue. The first list of the queue is read
from a memory two cycles after the one before it is taken, and it is taken in
the first cycle of a slot at the latest, so the ``k``-th list taken from the
cycle in which ``W`` joined the queue in slot ``n'`` is taken by the first
cycle of slot ``n' + k``. ``W`` is therefore compared, or takes a free place,
by the first cycle of slot ``n + 3 + (LISTS - 5) + 1 = n + LISTS - 1``. If it
joins the four there, it is compared in the last cycle of that slot, the list
that enters precedes it, and the decision of the next slot, which can choose
that list, chooses a list that precedes ``W``, apart from the other cases
above. If ``W`` loses the rotation, its clock starts again. After going to the back of
the queue in slot ``m``, ``W`` is compared by the first cycle of slot
``m + LISTS - 4``, which is within ``B``. A chosen list that does not enter is
among the four from the next cycle. If a rotation then sends it to the back of
the queue, its clock starts again in that slot.

A list that meets four waiting lists ahead of it at each of its comparisons
is passed over within ``B`` slots after each of them, and the number of such
comparisons has no limit. Periodic bursts of lists with earlier keys, timed so
that four of them are among the four at each of its comparisons, can keep a
list from being chosen while lists of later keys are chosen. The passing over
is not bounded from the slot in which a list began to wait, because the queue
is kept in first-in order and only its first list is compared in a slot.

If lists of one key wait for more than 2^18 cycles again and again, for
example behind lists of a higher priority that are backlogged for longer than
that with one free decision between, the list with the lower id can be chosen
in every free decision and the other not at all.

While the same ``M`` lists of one key are the only backlogged lists and are
eligible, they are chosen in a fixed rotation, each once in every ``M``
decisions of that key. A chosen list that does not enter goes behind every waiting list of
its key. The rotation also holds while lists of other keys are chosen in
between, unless a list of an earlier key joins the four from the queue. That
list takes the place of the latest of the four, which goes to the back of the
queue with its stamp, and lists of its key that were ahead of it in the queue
can be chosen before it although they began to wait later. Its clock then
starts again, so it is chosen within the bound above, but it can miss more
than one turn of the rotation.

When several classes share a priority with a time-based program (ARRIVAL,
PACING or CONSTANT) and one of them is blocked, the chosen entry's value is
copied to the blocked entries of that priority ahead of it, so that they keep
their place.

A class's configuration must keep values comparable. The values of one
priority must lie in one range of fewer than 2^31 consecutive values, because
serial order is a total order only within such a range. For the time
programs the refusals below and the age limit of time values (end of this
section) keep them so. For the tag programs three rules keep them so:

* An INV_WEIGHT write with any of bits 15:13 set is refused (PSLVERR, no
  change), so ``L x INV_WEIGHT`` is below 2^27 for every packet.
* A start tag is at most ``3 x 2^27`` ahead of ``V[c]`` (Section "Lists and
  ranks"), so a tag is less than 2^29 ahead of ``V[c]`` when it is ranked.
* A list of a tag class enters the PIFO with its tag taken against the
  ``V[c]`` seen in the last cycle of the slot before the one in which it
  enters (the window). A tag more than 2^30 behind
  ``V[c]`` is taken as ``V[c] - 2^30``, and a tag 2^29 or more ahead as
  ``V[c] + 2^29 - 1``. The rule above leaves no tag 2^29 or more ahead when
  it is ranked, so a tag that reads as that far ahead is one that ``V[c]``
  has passed by more than 2^31. The value taken is the one the PIFO holds and
  the decision carries.

Every list therefore enters within ``[V_e - 2^30, V_e + 2^29)`` of the
``V_e`` it saw. While it is held, ``V[c]`` stays below ``V_e + 2^29``,
because every packet that starts meanwhile was chosen either before the list
entered, with a value below its own ``V + 2^29``, or after, with a value at
or before that of the list. Of two held lists, the one that entered later saw
a ``V`` less than 2^29 above that of the other, so their values differ by
less than ``2^29 + 2^29 + 2^30 = 2^31``. A chosen value lags ``V[c]`` by less
than ``1.5 x 2^30`` and its start tag by less than that plus 2^27, so ``V[c]``
never takes a start tag in the wrong serial order either.

The window changes a tag only when ``V[c]`` has passed it by more than 2^30
while its flow waited in its list, or its list outside the PIFO. It takes
the tag as ``V[c] - 2^30`` while ``V[c]`` has passed it by at most 2^31. A
list that ``V[c]`` passes by more than that, which needs a list passed over
again and again outside the PIFO (above), enters as ``V[c] + 2^29 - 1``, or
with its own tag beyond ``2^32 - 2^29``, and is served after the lists of its
class that entered meanwhile. The PIFO stays sorted in every case. The wait
order of the lists outside the PIFO compares their tags as ranked, without
the window. It is a total order while the tags of the waiting lists of one
priority lie within 2^31 of each other, which fails only when ``V[c]`` moves
more than ``1.5 x 2^30`` past the tag of a waiting list, in the same case.

A class is in use while it is enabled, busy or charged with cells (OCC_CELLS
not zero), so that a class whose flows still hold packets, in the pacing wheel
for example, keeps its priority to itself. A CLASS_CFG
write is refused (PSLVERR, no change) if after it two classes in use would
share a priority with different programs, or two classes in use with a tag
program (START_TAG or FINISH_TAG) would share a priority. A CLASS_CFG write
that changes PRIO or RANK of a busy class is refused too, because the entries
of its lists keep the priority they were pushed with and would be compared
under the new program. A CONST_VALUE write with bit 31 set is refused
(PSLVERR, no change), so CONSTANT values lie in 0 to 2^31 - 1, where serial
order is the unsigned order. CONST_VALUE can be changed at any time, also
while the class is busy.

A class is busy while one of its lists is not empty, or a flow of the class
is being ranked or waits to be appended to one of them. A flow is ranked in
three steps. Its class is read from the flow table in cycle ``r`` (a
same-flow hazard repeats the read once, in ``r+1``), the program and
CONST_VALUE of that class are read in the cycle after the last read of the
class, and the append is offered from the cycle after that at the
earliest. A flow in the pacing wheel or waiting for its rank has not had its
class read and is not counted. Counted in cycles, the class is busy from cycle ``r+1``, and it
stays busy until two cycles after the decision that takes the last flow of
its last non-empty list (clear from cycle ``d+3`` for a decision in cycle
``d``). CLASS_CFG.BUSY shows the state.

A write is checked against the state in the cycle in which it is executed,
and an accepted write takes effect in the next cycle. A write that changes
PRIO or RANK is therefore accepted only if every flow ranked under the old
program has been chosen, and every flow whose program is read after it is
ranked under the new one.

A class with traffic is busy most of the time, so a change of PRIO or RANK is
made as follows:

#. Clear ENABLE of the class, leaving PRIO and RANK as they are. New packets
   of the class are then dropped with error 3. This must be a write of its
   own. A write that clears ENABLE and also changes PRIO or RANK can find
   the class without cells and be accepted while a packet of the class is
   admitted in the same cycle, and that packet is then ranked under the new
   PRIO beside the classes that the write was checked against.
#. Wait until OCC_CELLS of the class and CLASS_CFG.BUSY both read zero.
#. Write CLASS_CFG with the new PRIO and RANK and ENABLE set. If the write
   ends in PSLVERR, read CLASS_CFG and repeat from step 2.

Time values (arrival and eligible times) that are more than 2^30 cycles old
are treated as 2^30 cycles old, so that ranks stay ordered however long a
class is blocked.

Pacing
------

A flow with a non-zero PACE_INTERVAL is paced. PACE_INTERVAL is given in
cycles per byte as 12.12 fixed point. Every packet queued to a flow has an
eligible time, which follows from port events alone. For the packets of one
flow, numbered ``k = 1, 2, ...`` in per-flow order, with ``L[k]`` the length
of packet ``k``:

* ``A[k]`` is the cycle in which the last beat of packet ``k`` is transferred
  on its source port (``i_src_tvalid``, ``o_src_tready`` and
  ``i_src_tlast`` high);
* ``E[k]`` is the eligible time of packet ``k`` in units of 2^-12 cycle,
  with ``E[1] = A[1] x 4096`` and
  ``E[k+1] = max(E[k] + L[k] x PACE_INTERVAL, A[k+1] x 4096)``;
* the due cycle of packet ``k`` is ``floor(E[k] / 4096)``.

Successive packets of a flow are therefore due at least their length times
the interval apart, and a flow that has been idle is due again at the arrival
of its next packet, with no credit for the idle time. Packet 1 is the first
packet queued to the flow after reset. Packets dropped at ingress take no place
in the sequence. Packets discarded by a DISCARD flush are left out too, except
that the first of them may count. A FLOW_CFG write keeps the flow's eligible
time, and if it changes PACE_INTERVAL while the flow has packets queued, the
spacing after each of those packets may use either interval. If a packet is
sent 2^30 cycles or more after its due cycle, the next packet may be due at
its own arrival. The block takes ``A[k]`` as the cycle in which the last beat
is merged, as for the ARRIVAL program, so its own eligible times can be later
than those above by the merge delay. The PACING program uses the block's
value.

Departure is the first MAC beat: the cycle in which ``o_mac_tvalid`` and
``i_mac_tready`` are high on the packet's first beat. Below saturation, that
is while the port carries less than its line rate, at least 99% of paced
packets depart within 256 cycles (640 ns) of their due cycle, before or after.
Beside lower-priority traffic of up to 1,518-byte packets that fills the
port, the same figure holds for a paced class on the PACING program, and it
is not specified for the other programs (measured by ``make top``, tests
sched_pacing_mixed and sched_pacing_overload). At any load, no paced packet
departs more than 256 cycles before its due cycle.

A paced flow that becomes head-of-line ahead of its due cycle waits in the
pacing wheel and is appended to its list early enough to cover the delay from
the decision to the MAC port, and never more than 280 cycles before its due
cycle. The wheel has 4,096 slots of 256 cycles. Flows further ahead than the
wheel's horizon (2.6 ms) are parked and re-filed as the wheel turns.

Shapers
-------

Each class has a minimum and a maximum token bucket and the port has a maximum
bucket. A bucket gains its rate (bytes per cycle, 8.12 fixed point) every cycle
up to its burst (bytes), and is charged ``length + 20`` bytes when a packet is
chosen. A maximum bucket below zero marks its class, or the port, over its
maximum rate. A minimum bucket above zero marks its class under its minimum
rate. A rate of zero disables the bucket: never over, never under.
A class, or the port, is never chosen while its maximum bucket less the
charges of all earlier choices is below zero, so a maximum bucket goes below
zero by at most one packet, and while that bucket holds less than the MTU plus
20 bytes the class, or the port, is chosen at most once in two consecutive
decision slots (four cycles). A maximum burst below the MTU plus 20 bytes
therefore keeps the class, or the port, to every other slot, and where its
packets are short enough that this is below its maximum rate it receives
less than that rate.

The rate is added in full every cycle and charges are whole bytes, so no
credit is lost to rounding. A backlogged class, or the port, held back by
nothing but its maximum bucket is chosen for exactly ``MAX_RATE`` bytes per
cycle over the long run, counting ``length + 20`` per packet, and over any
``T`` cycles for ``MAX_RATE x T`` bytes within ``MAX_BURST`` plus the MTU plus
20 bytes either way (PORT_MAX_RATE and PORT_MAX_BURST for the port).

A minimum bucket is charged for every packet of its class, also those chosen
without the preference, down to a floor of -2^20 bytes below which charges
are not applied. A class served above its minimum rate therefore carries up
to 2^20 bytes below zero before it is under its minimum again. A backlogged
class that is eligible, while the minimum rates of all classes fit within
the port, is chosen for at least ``MIN_RATE`` bytes per cycle over the long
run, and over any ``T`` cycles for at least ``MIN_RATE x T`` bytes less 2^20
bytes, ``MIN_BURST``, the MTU and 20 bytes.

Registers
=========

Access rules
------------

Registers are 32 bits at word addresses. Every access takes at least one wait
state. A write must have PSTRB all ones. Reads return zero in unused bits, and
writes to them are ignored.

An access ends with PSLVERR, and a write then changes nothing, when:

* the address is not in the map below;
* a write goes to a read-only register or PSTRB is not all ones;
* a table index is out of range (a flow at or above FLOWS, a tier at or above
  TIERS);
* a CLASS_CFG write is refused (Section 6.3) or names a program above 4;
* a CONST_VALUE write has bit 31 set (Section 6.3);
* an INV_WEIGHT write has any of bits 15:13 set (Section 6.3);
* a CLASS_CFG, MIN_CELLS, HDRM_CELLS, SHARED_CELLS or MTU write would leave a
  lossless class without a pool for a packet of MTU size (Section 5.3);
* a FLOW_CFG write names a tier at or above TIERS;
* FLUSH_CTRL is written while a flush is busy;
* an ECC_INJECT write is refused (Section 7.9).

Until STATUS.INIT_DONE is set, accesses to the flow table and flow counters
wait with PREADY low. Other registers complete at once.

Global registers
----------------

The global registers are at the addresses below.

========= ================= ==== ==========================================================
Address   Name              Type Fields
========= ================= ==== ==========================================================
0x00000   ID                RO   0x4147_5401
0x00004   STATUS            RO   [0] INIT_DONE, [1] FATAL, [2] FLUSH_BUSY, [3] FLUSH_DONE
0x00008   IRQ_STATUS        W1C  [0] ECC_CORR, [1] ECC_FATAL, [2] FLUSH_DONE, [3] AUDIT,
                                 [4] AUDIT_DONE
0x0000C   IRQ_ENABLE        RW   same bits as IRQ_STATUS, reset 0
0x00010   FLOW_COUNT        RW   [14:0] flows in use, reset FLOWS; a larger value is stored as FLOWS
0x00014   MTU               RW   [13:0] bytes, reset 9216
0x00018   SHARED_CELLS      RW   [13:0] shared pool size, reset CELLS; a larger value is stored as CELLS
0x0001C   PORT_MAX_RATE     RW   [19:0] bytes per cycle, 8.12, reset 0 (no limit)
0x00020   PORT_MAX_BURST    RW   [19:0] bytes, reset 0
0x00024   FLUSH_CTRL        WO   [13:0] flow, [16] mode (0 discard, 1 drain); a write starts a
                                 flush, and a read returns 0 without PSLVERR
0x00028   ECC_CORR_COUNT    RO   [31:0] corrected single-bit errors, saturating
0x0002C   FREE_CELLS        RO   [13:0] cells in the free list
0x00030   SHARED_USED       RO   [13:0] shared-pool cells in use
0x00034   TIME              RO   [31:0] cycle count, 0 in the first cycle in which ``i_rst_n`` is
                                 high and one more in every later cycle; a read returns the
                                 count of the cycle before its PREADY
0x00044   ERR_COUNT[e]      RO   at 0x00040 + 4e, e = 1 to 9: error drops of code e
0x00080   ECC_FATAL_COUNT   RO   [31:0] uncorrectable errors, saturating
0x00084   ECC_INJECT        RW   error injection, Section 7.9
0x00088   ECC_CORR_CAPT     W1C  first corrected error, Section 7.9
0x0008C   ECC_FATAL_CAPT    W1C  first uncorrectable error, Section 7.9
0x000A0   AUDIT_CTRL        RW   [0] CHECK, [1] IDLE, Section 7.10
0x000A4   AUDIT_STATUS      W1C  [0] DOUBLE_FREE, [1] DOUBLE_ALLOC, [2] LOST, [8] CHECK_DONE
0x000A8   AUDIT_CELL        W1C  first failing cell, Section 7.10
0x000AC   AUDIT_COUNT       RO   [15:0] double frees, [31:16] double allocations
0x000B0   AUDIT_FREE        RO   [13:0] free-list cells at the last check
0x000B4   AUDIT_OWNED       RO   [13:0] owned cells at the last check
0x000B8   AUDIT_CHARGED     RO   [16:0] charged cells at the last check
========= ================= ==== ==========================================================

Every register resets to zero unless its reset value is given. ``o_irq`` is
high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero. The interrupt bits are
set by the events below. An event in the cycle of a W1C clear of its bit
leaves the bit set.

========== =============== ===========================================================
Bit        Name            Set when
========== =============== ===========================================================
0          ECC_CORR        a corrected memory error is reported (Section 8.3)
1          ECC_FATAL       an uncorrectable memory error is reported
2          FLUSH_DONE      a flush completes (Section 7.7)
3          AUDIT           AUDIT_STATUS DOUBLE_FREE, DOUBLE_ALLOC or LOST is set
4          AUDIT_DONE      a conservation check completes (Section 8.4)
========== =============== ===========================================================

Class table
-----------

Class ``c`` has a block of registers at ``0x01000 + 0x40 x c``, listed below.
Every class is disabled after reset.

====== ============ ==== ======================================================================
Offset Name         Type Fields
====== ============ ==== ======================================================================
0x00   CLASS_CFG    RW   [0] ENABLE, [3:1] PRIO, [4] LOSSLESS, [7:5] RANK, [11:8] ALPHA_SHIFT,
                         [16] BUSY (read-only, Section 6.3)
0x04   MIN_CELLS    RW   [13:0] reserve, cells
0x08   HDRM_CELLS   RW   [13:0] headroom, cells
0x0C   ECN_CELLS    RW   [13:0] CE-mark threshold, cells, reset 0x3FFF
0x10   XON_OFFSET   RW   [13:0] cells
0x14   CONST_VALUE  RW   [31:0] value of the CONSTANT program, a write with bit 31 set
                         is refused (Section 6.3)
0x18   MIN_RATE     RW   [19:0] bytes per cycle, 8.12, 0 for none
0x1C   MIN_BURST    RW   [19:0] bytes
0x20   MAX_RATE     RW   [19:0] bytes per cycle, 8.12, 0 for no limit
0x24   MAX_BURST    RW   [19:0] bytes
0x28   OCC_CELLS    RO   [13:0] cells charged to the class, all pools
0x2C   HDRM_USED    RO   [13:0] headroom cells charged, all sources
====== ============ ==== ======================================================================

Tier table
----------

``INV_WEIGHT`` of class ``c`` and tier ``t`` is at ``0x04000 + 4 x (32c + t)``,
bits [15:0], reset 1. The finish tag of a packet grows by ``L x INV_WEIGHT``.
A write with any of bits 15:13 set is refused (PSLVERR, no change), so the
field holds 0 to 8,191 (Section 6.3).

Counters
--------

Counters are 48 bits wide, free-running and cleared only by reset. Each takes
two words: the low word at the counter's address and the high 16 bits at the
next word. Reading a low word latches the high bits of that counter, and a read
of any high word returns the latched bits, so a counter is read low word first.

The class counters of class ``c`` are at ``0x02000 + 0x40 x c`` and the
source counters of source ``s`` at ``0x03000 + 0x40 x s``, as listed below.

=========== ====== ================================================================
Block       Offset Counter
=========== ====== ================================================================
class       0x00   PKTS_IN: packets queued to a flow
class       0x08   BYTES_IN: their lengths
class       0x10   PKTS_OUT: packets sent without abort
class       0x18   BYTES_OUT: their lengths
class       0x20   DROPS: packets dropped for congestion
class       0x28   CE_MARKS: packets queued with the CE mark
class       0x30   XOFF_EVENTS: XOFF bits of the class set by the admission rules
                   (Section 5.3), all sources, not counting the all ones of
                   initialization and the fatal state
source      0x00   PKTS_IN: packets queued to a flow
source      0x08   BYTES_IN: their lengths
source      0x10   DROPS: packets dropped for congestion
source      0x18   ERR_DROPS: packets dropped for an error (codes 1 to 9)
=========== ====== ================================================================

The bytes sent by flow ``f`` (48 bits, packets sent without abort) are at
``0x80000 + 8f`` (low word) and ``0x80004 + 8f`` (high word).

Flow table
----------

Flow ``f`` has two words at ``0x40000 + 8f``, listed below.

====== ============== ==== ================================================================
Offset Name           Type Fields
====== ============== ==== ================================================================
0x0    FLOW_CFG       RW   [0] VALID, [3:1] CLASS, [8:4] TIER, [9] FLUSHING (read only)
0x4    PACE_INTERVAL  RW   [23:0] cycles per byte, 12.12, 0 for an unpaced flow
====== ============== ==== ================================================================

A write of PACE_INTERVAL is held and takes effect with the next FLOW_CFG write,
which writes VALID, CLASS, TIER and the held interval together. The held
interval is one register for all flows, zero after reset, and is kept after
the FLOW_CFG write, so every FLOW_CFG write, of any flow, takes the interval
last written to any PACE_INTERVAL. A read of PACE_INTERVAL returns the
flow's stored interval. A flow is configured by writing PACE_INTERVAL, then
FLOW_CFG. Flows are invalid after reset.

Flush
-----

A write to FLUSH_CTRL starts a flush of one flow. STATUS.FLUSH_BUSY is set
until it completes, then STATUS.FLUSH_DONE and IRQ_STATUS.FLUSH_DONE are
set. STATUS.FLUSH_DONE is cleared by the next FLUSH_CTRL write. While a flush
runs, new packets of the flow are dropped with code 5.

* **DISCARD** frees the flow's queued packets without sending them and
  releases their charges.
* **DRAIN** lets the queued packets be sent normally.

Packets already chosen by the scheduler are sent in both modes. Other flows
keep their service during a flush. The flush completes once the flow has no
queued packet, no packet is still arriving for it, and the flow has left the
scheduler, so that a flow may safely be given a new class after its flush is
done. A DISCARD flush of a flow whose class is paused completes only after
the pause ends. A flow waiting in the pacing wheel leaves the scheduler only
when the wheel releases it, up to its head packet's due cycle, so a flush of
it completes only after that release. The due cycle can come about
``L x PACE_INTERVAL / 4096`` cycles after the decision of the flow's previous
packet of ``L`` bytes (94 ms at the largest PACE_INTERVAL and ``L`` of 9,216
bytes), and FLUSH_CTRL writes are refused until the flush completes.

While a DISCARD flush runs, the flow can still be chosen. Each packet queued
when FLUSH_CTRL is written is then either sent or freed, and which of them are
sent depends on timing. The packets that are sent keep the flow's order.
A flow that is in its list when its packets are freed is still chosen once,
with an empty decision that sends nothing and does not move ``V[c]``
(Section 6.2). The flush keeps the flow's ``F_prev``, so the start tag of its
next packet follows from it as for any other packet (Section 6.1).

Table writes under traffic
--------------------------

Configuration may change while packets flow. The outcome of each case is
given below.

* **FLOW_CFG of a flow with packets queued.** Packets already admitted keep the
  class and charge stored with them. New first beats are checked against the
  new entry. The flow enters its list with the new class and tier from its next
  append on. A write that changes the class discards the flow's ``F_prev``, so
  its first start tag in the new class is ``V[c]`` of that class, and a write
  that keeps the class keeps ``F_prev``. Change a flow's class only after a
  flush of it has completed, because until then a queued packet can be
  scheduled under the new class.
* **CLASS_CFG, tier weights, shaper and pool registers.** Take effect for
  decisions made from the cycle after the write.
* **FLOW_COUNT, MTU.** Apply to first beats merged after the write.
* **Pool limits lowered under lossless traffic.** A write that lowers
  MIN_CELLS, HDRM_CELLS or SHARED_CELLS, raises MTU or sets LOSSLESS or
  ENABLE can reach a lossless first beat that was merged under the old hold.
  If no pool then fits, the packet is charged beyond the threshold although
  fewer free shared cells are left than it needs. SHARED_USED then exceeds
  SHARED_CELLS by at most four packets of MTU size until they are released,
  and no lossless packet is dropped.

Memory error registers
----------------------

ECC_INJECT arms a one-shot error injection. Its fields are listed below.

====== ========= ====== ==============================================================
Bits   Field     Access Meaning
====== ========= ====== ==============================================================
2:0    MEM       RW     memory number, from the table of Section 8.3
7      DOUBLE    RW     0 flips bit BIT only, 1 flips bits BIT and BIT2
14:8   BIT       RW     codeword bit of the first flip
22:16  BIT2      RW     codeword bit of the second flip
31     ARM       RW     written 1 arms the injection, reads 1 until it is applied
====== ========= ====== ==============================================================

A write with ARM set stores the fields and arms the injection. The flips are
applied to the codeword of the first write of memory MEM made after the
access completes and after STATUS.INIT_DONE is set. Only that one write is
changed, and only in its stored check and data bits: the value the unit
meant to write is unchanged. ARM reads 0 from the second cycle after that
write. A write with ARM clear stores the fields and disarms an armed
injection. If the memory is written in the cycle that the disarming write is
executed, the flips may still be applied.

A write with ARM set is refused (PSLVERR, nothing changes) when ARM already
reads 1, MEM is above 6, BIT is at or above the code width of the memory, or
DOUBLE is set and BIT2 is at or above the code width or equal to BIT. The
code widths are given in Section 8.3.

Bit 0 of a codeword is the overall parity. Bits 1 to W-1 are the positions of
an extended Hamming code, with the check bits at the powers of two and the
data bits, least significant first, in the other positions in ascending
order.

ECC_CORR_CAPT holds the first corrected error and ECC_FATAL_CAPT the first
uncorrectable error, with the fields below.

====== ========= ====== ==============================================================
Bits   Field     Access Meaning
====== ========= ====== ==============================================================
13:0   ADDR      RO     address of the word in its memory (Section 8.3)
22:16  SYNDROME  RO     Hamming syndrome of the word as read
26:24  MEM       RO     memory number
31     VALID     W1C    the fields hold an error; written 1 clears it
====== ========= ====== ==============================================================

While VALID is clear, the next error of the register's kind is captured and
VALID is set. The fields then hold until VALID is cleared. An error reported
in the cycle of the clear is captured. When several memories report in one
cycle, the lowest memory number is captured. The syndrome is the exclusive OR
of the positions of the flipped bits, so a single flip of bit ``p`` gives
``p`` (0 for the parity bit) and flips of bits ``p`` and ``q`` give ``p XOR
q``.

ECC_CORR_COUNT and ECC_FATAL_COUNT add one for each unit that reports an
error of their kind in a cycle. The units are agt_cellbuf (memories 0 and 1),
agt_flowq (2 and 3), agt_tiers (4) and agt_pace (5 and 6), so two memories of
one unit that report in the same cycle count once. A register read executed
two cycles or more after a report includes it in the counts, the captures
and IRQ_STATUS.

Corrected errors are counted and captured only outside the fatal state. A
corrected error reported in a cycle in which STATUS.FATAL reads 1, that is
from the cycle after the first uncorrectable report on, leaves
ECC_CORR_COUNT, ECC_CORR_CAPT and IRQ_STATUS.ECC_CORR unchanged. Corrected
errors reported before that cycle, including those in the same cycle as the
first uncorrectable report, are counted and captured as usual. A W1C clear
of ECC_CORR_CAPT.VALID in the fatal state leaves it clear until reset.
Uncorrectable errors are counted and captured in the fatal state as well, so
ECC_FATAL_CAPT keeps the first of them until its VALID is cleared.

Audit registers
---------------

The audit registers are listed below. Section 8.4 describes the checks.

================ ====== ============= ==============================================
Register         Bits   Field         Meaning
================ ====== ============= ==============================================
AUDIT_CTRL       0      CHECK         WO: written 1 starts a conservation check;
                                      reads 0
AUDIT_CTRL       1      IDLE          RW: the check also compares AUDIT_OWNED with
                                      AUDIT_CHARGED
AUDIT_STATUS     0      DOUBLE_FREE   W1C: a cell was returned to the free list
                                      while it was free
AUDIT_STATUS     1      DOUBLE_ALLOC  W1C: a cell was allocated while it was owned
AUDIT_STATUS     2      LOST          W1C: a conservation check failed
AUDIT_STATUS     8      CHECK_DONE    W1C: set when a check completes
AUDIT_CELL       12:0   CELL          RO: cell of the first double free or double
                                      allocation
AUDIT_CELL       16     ALLOC         RO: 1 for a double allocation, 0 for a double
                                      free
AUDIT_CELL       31     VALID         W1C: CELL holds a fault; written 1 clears it
AUDIT_COUNT      15:0   FREES         RO: double frees, saturating at 0xFFFF
AUDIT_COUNT      31:16  ALLOCS        RO: double allocations, saturating at 0xFFFF
AUDIT_FREE       13:0   FREE          RO: cells in the free list at the last check
AUDIT_OWNED      13:0   OWNED         RO: owned cells at the last check
AUDIT_CHARGED    16:0   CHARGED       RO: sum of OCC_CELLS at the last check
================ ====== ============= ==============================================

AUDIT_CELL follows the capture rule of ECC_CORR_CAPT. When a double free and
a double allocation are found in one cycle, the double free is captured.
AUDIT_COUNT and the three sampled counts are cleared only by reset.

Reset, initialization and errors
================================

Reset
-----

``i_rst_n`` low in a cycle resets the whole block at the next clock edge:
every queue, list, counter, table and register returns to its reset state,
and every stored packet is lost. While ``i_rst_n`` is low, ``o_src_tready``,
``o_mac_tvalid``, ``o_apb_pready`` and ``o_irq`` are low, and no transfer is
accepted. This holds from the first cycle in which ``i_rst_n`` is low, before
the clock edge that resets the registers, because each of these outputs is
gated with ``i_rst_n``.

Initialization
--------------

After reset the block clears its tables and fills its free list. The tables
are swept at the same time, one entry of each per cycle, and STATUS.INIT_DONE
is set in the cycle in which TIME reads ``max(FLOWS, CELLS, WHEEL_SLOTS) + 1``
(16,385 at the default size and 4,097 at the reduced size).
Until it is set, ``o_src_tready`` is low, ``o_src_xoff`` is all ones,
``o_mac_tvalid`` is low, register accesses complete, and flow table and flow
counter accesses wait with PREADY low.

Memory errors
-------------

The memories in the table below carry a SECDED code. The memory number is the
MEM field of ECC_INJECT and of the capture registers, and the address is their
ADDR field.

=== ============ ============ ========================== ========= =========
MEM Memory       Unit         ADDR                       Code bits Code bits
                                                         (default) (reduced)
=== ============ ============ ========================== ========= =========
0   free list    agt_cellbuf  list slot                  19        19
1   cell link    agt_cellbuf  cell                       19        19
2   flow record  agt_flowq    flow                       35        28
3   packet next  agt_flowq    head cell of the packet    19        15
                              ahead
4   tier node    agt_tiers    flow ahead in the list     71        71
5   wheel node   agt_pace     flow ahead in the list     20        15
6   wheel slot   agt_pace     slot                       36        27
=== ============ ============ ========================== ========= =========

The free-list slot of the ``k``-th cell returned to the free list after
STATUS.INIT_DONE (``k`` from 0) is ``k mod CELLS``. The other tables,
the packet data and the counters carry no code, and an upset in them is not
detected.

An error is found only when an operation reads the word and uses it. The
writes of each memory after initialization, which are the writes an injection
can land on, and the reads that report an error are listed below.

=== ========================================== ==============================================
MEM Written by                                 Reported by
=== ========================================== ==============================================
0   every cell returned to the free list from  the read into the allocation prefetch,
    a packet sent, dropped after admission or  once, after every cell returned before it
    discarded by a flush                       has been read (the prefetch holds 16 cells)
1   each cell of a packet but the last, when   the egress read when the packet is sent, or
    the packet's next cell is allocated, so    the packet-free walk when it is dropped or
    only packets above 256 bytes write links   discarded, once
2   every enqueue, dequeue (an empty pop too)  the flow's next operation, once, after which
    and flush step, to the flow's record       the corrected record is written back; an
                                               operation that resolves within four
                                               operations of the flow's previous one takes
                                               the record forwarded and overwrites the
                                               error without a report
3   an enqueue to a flow with a packet         the dequeue or DISCARD flush step that pops
    queued, at the packet ahead                the packet ahead, once; a pop that reads the
                                               link in the cycle it is written takes it from
                                               the write register, and the error stays in
                                               the word without a report until the link is
                                               written again
4   an append of a flow to a tier list that    the refill as the list advances, and the
    holds another flow, at the flow ahead, and scrubber, which reads every word within
    a scrubber write-back                      ``4 x FLOWS`` cycles and writes a corrected
                                               word back, so once or twice; an append
                                               that writes the word again before either
                                               read clears the error without a report,
                                               and an append of the word in the cycle of
                                               a scrubber read or in the cycle after it
                                               drops that scrubber read
5   a paced flow filed in a wheel slot, or     the walk that releases or re-files the list,
    parked, behind another flow                once
6   the clear of each slot as it is released,  the next filing into the slot, or its next
    every SLOT_CYCLES cycles with or without   release ``WHEEL_SLOTS x SLOT_CYCLES`` cycles
    traffic, and every filing into a slot      later (1,048,576 cycles at the default size);
                                               a filing or release that reads the slot in
                                               the cycle a filing writes it takes the slot
                                               forwarded and overwrites the error without
                                               a report
=== ========================================== ==============================================

A read returns the word as it stood before the cycle of the read, without a
write of the same word in that cycle. Memories 0, 1 and 5 are never read in
the cycle their word is written, nor is memory 4 by the refill. In memories 2,
3 and 6 a read that misses a write of its word takes the written value
forwarded from the unit's own registers, and the word read is not reported,
as the table gives. The scrubber of memory 4 does not forward. It drops a
read when an append writes the same word in the cycle of the read or in the
cycle after it, in which the word is checked. A dropped read reports nothing
and writes nothing back, and the scrubber reads the word again in its next
pass. An append of the word after the check cycle and before the write-back
cancels the write-back, and the report of the check stands. A corrected word
is not written back except in memories 2 and 4, and stays in error until it
is written again.

A corrected error changes nothing at the packet ports, because the corrected
value is used. It adds to ECC_CORR_COUNT, sets IRQ_STATUS.ECC_CORR and is
captured in ECC_CORR_CAPT if its VALID is clear.

An uncorrectable error adds to ECC_FATAL_COUNT, sets IRQ_STATUS.ECC_FATAL, is
captured in ECC_FATAL_CAPT if its VALID is clear, and enters the fatal state
(Section 8.5). Its further effects are listed below.

=============================== =================================================================
Error                           Effect
=============================== =================================================================
free-list entry                 the entry is dropped and its cell is lost until reset, so
                                FREE_CELLS stays one lower and a conservation check sets LOST
cell link, egress read          the packet on the MAC port ends with TLAST, the abort bit and
                                TKEEP all ones on a beat of the cell whose link failed; it is
                                not counted in PKTS_OUT, BYTES_OUT or the flow's bytes; the
                                cells behind that cell are lost
cell link, packet-free walk     the walk stops after freeing the cell whose link failed, and the
                                cells behind it are lost
memories 2 to 6                 the state of the flow, list or slot is undefined until reset
=============================== =================================================================

Cell audit
----------

A hardware audit keeps an owned bit for every cell. The bit is set when the
cell is allocated and cleared when the cell is written back into the free
list, two cycles after its free. The audit never stalls the packet path and
finds the faults below. Each sets its AUDIT_STATUS bit and IRQ_STATUS.AUDIT,
adds to AUDIT_COUNT and is captured in AUDIT_CELL, all within 8 cycles of the
free or allocation.

* **Double free.** A cell is written into the free list while its owned bit
  is clear. The cell still enters the list, and its bit stays clear.
* **Double allocation.** A cell is allocated while its owned bit is set. The
  cell is still handed out, and its bit stays set.

A double free puts a second copy of the cell in the free list, so it is
normally followed by a double allocation of the same cell. Both faults come
only from a design fault or an upset in the audit's own memory, and cannot be
caused from the ports.

A write of AUDIT_CTRL with CHECK set starts a conservation check. In one cycle
the check samples three counts into AUDIT_FREE (cells in the free list and
its prefetch), AUDIT_OWNED (cells whose owned bit is set) and AUDIT_CHARGED
(the sum of OCC_CELLS over the classes). It sets LOST if AUDIT_FREE plus
AUDIT_OWNED differs from CELLS, or, with IDLE set, if AUDIT_OWNED differs from
AUDIT_CHARGED. The check is made in the cycle the write is executed, so it
has completed when the write's PREADY is given, and it sets CHECK_DONE and
IRQ_STATUS.AUDIT_DONE.

The first comparison is exact at any time, under traffic, because both counts
are taken at the same two events, allocation and the write into the free
list. It finds a cell that left the free list without being allocated (an
uncorrectable free-list entry), a cell written into it twice and a cell
handed out twice. AUDIT_FREE does not include the cells freed in the two
cycles before the sample, which FREE_CELLS already counts.

The second comparison is exact only when no packet is in transit, that is when
every admitted packet is queued whole or has been released. A packet is
charged on its first beat before its cells are allocated, and egress frees
a packet's cells before it releases the charge. The block is in this state
when, for the 1,024 cycles before the check, no source has been within a
packet, ``o_mac_tvalid`` has been low and STATUS.FLUSH_BUSY has been clear.
A discard flush frees about one cell every three cycles after it completes,
so a flush of many cells needs a longer wait. Queued packets, for example
behind a pause, do not disturb the comparison. It finds cells that are owned
but belong to no packet, such as the cells behind an uncorrectable link,
whose number is AUDIT_OWNED minus AUDIT_CHARGED. Run under traffic with IDLE
set, the check can set LOST falsely.

An audit fault does not enter the fatal state. The owned bits carry no code,
so a single upset in the audit memory gives a false fault, and stopping every
flow of the port for it would turn an upset in a diagnostic memory into an
outage. The audit also sees a fault only after the cell has been handed out
or listed, when stopping the block can no longer prevent it. Firmware decides
when to reset the block, for example after the port has drained.

Fatal state
-----------

The fatal state is entered in the cycle after an uncorrectable memory error
is reported and is held until reset. STATUS.FATAL reads 1, every source is
held with TREADY low and XOFF all ones, and packets that have not started on
the MAC port are not started, except the one that the cell fetch had taken.
That packet is completed normally, once the release queue has room for its
charge (Section 4), or ends with the abort bit on an uncorrectable link. With ``i_mac_tready`` high, ``o_mac_tvalid``
stays low from 160 cycles after STATUS.FATAL is set. Packets chosen but not
sent keep their cells and charges until reset. Registers, counters and the
audit keep working. After an uncorrectable error in memories 2 to 6, reads of
state that is no longer consistent can report further corrected errors at
addresses that were never written. These are not counted or captured
(Section 7.9), so ECC_CORR_COUNT, ECC_CORR_CAPT and IRQ_STATUS.ECC_CORR keep
the values they had when the fatal state was entered.

Resources that requests share
-----------------------------

Where two requests meet on one resource, the outcome is given below. Where no
outcome is given, the order is free and either is correct.

* **Two sources with a beat ready.** The merge takes them round-robin, one
  beat per cycle.
* **A packet's last beat and a later packet of the same flow from another
  source.** The packet whose last beat is merged first is queued first.
* **A flow's arrival and its departure in the same cycle.** The arriving
  packet is queued behind the departing one. If it is the only packet left,
  the flow continues rather than reactivating.
* **A flush and a packet of the flow being chosen.** A packet already chosen is
  sent, and a DISCARD flush frees only packets not yet chosen.
* **An APB write and traffic on the same table entry.** Section 7.8.
* **Releases from egress, flush and error drops in the same cycle.** Each is
  applied exactly once. The order is free.

Performance
===========

The block is specified for the figures below.

================================================= ==================================
Figure                                            Target
================================================= ==================================
Egress rate, backlogged, 64 B to 9,216 B packets  99.9% of 100 GbE line rate,
                                                  counting 20 bytes per frame
Decisions                                         one every two cycles
Latency in an idle instance, last ingress beat    48 cycles at most
to first egress beat
Pacing, port below its line rate, or beside       99% of paced packets leave within
lower-priority traffic under the PACING program   640 ns of their eligible time
(Section 6.4)
Fairness, flows on tier weights                   99.9% of packets leave within
                                                  1.47 us of exact WFQ
================================================= ==================================

The fairness target is met by flows that stay backlogged and by flows that
go on and off for thousands of cycles. It is missed by flows that empty and
come back every few packets. In the tests named below, 35.6% to 62.5% of
1,024-byte packets and 98.9% to 100% of 64-byte packets leave within 1.47 us
of exact WFQ (``make top``, tests ``sched_fairness_<shape>_bursty``,
``sched_fairness_narrow_bursty`` and ``sched_fairness_<shape>_bursty_64``,
Agouti-TM Scheduling Verification, Section "Fairness"). These figures are
those of the traffic of the tests and depend on it, and other traffic of
this kind gives figures outside them.
