==========
agt_egress
==========

.. sectnum::

Design
======

``agt_egress`` reads chosen packets out of the cell buffer and sends them to
the MAC at one beat per cycle. A packet's first beat is read in the cycle
after the previous packet's last beat, so back-to-back packets of any length
leave with no idle cycle while the MAC is ready and descriptors are queued.
Once a packet has started, ``o_mac_tvalid`` stays high until its last beat.
The unit also keeps the beat budget that bounds decided but unsent work to
the lead that the MAC port needs.

The unit is built from three modules and a package.

===================== =======================================================
Module                Contents
===================== =======================================================
``agt_egress``        decision queue, output FIFO, MAC master, statistics,
                      release FIFO
``agt_egress_fetch``  beat reads, link reads, cell frees, abort and halt
``agt_egress_budget`` beat budget
``agt_egress_pkg``    queue depths, per-beat control, TKEEP rule
===================== =======================================================

The queues are listed below.

============== ===== =========================================================
Queue          Depth Contents
============== ===== =========================================================
decision queue 4     ``egr_desc_t`` from ``agt_flowq``
output FIFO    6     beat data, TKEEP, TLAST, TUSER, flow and length
release FIFO   8     ``adm_charge_t`` of finished packets
============== ===== =========================================================

Fetch
=====

Beat reads
----------

The fetch holds one packet: its current cell, beat and remaining beats. In
every cycle in which it issues, it registers one read (``o_rd``) that is
presented in the next cycle. A beat is issued when all of the conditions
below hold.

* The output FIFO has room for this beat and for every read in flight
  (``count + in flight < 6``, with up to three reads in flight).
* For a packet's first beat, the release FIFO has room.
* When moving to the next cell, its link is known.

The next descriptor is loaded from the decision queue in the cycle the
current packet's last beat is issued. Its first beat is issued in the
following cycle, or, if the release FIFO is full then, in the cycle after
the release port takes a charge.

Only the first beat waits for the release FIFO (Frees and releases). The
link of the next cell always arrives in time (Links). The output FIFO check
holds a read only while six beats are stored or in flight, which is more
than the MAC can take in the four cycles from an issue to the MAC port. A
packet that has started therefore leaves at the MAC's pace with no idle cycle
inside it.

Links
-----

The link of a cell that is not the packet's last is read together with the
cell's beat 0 (``o_link_rd_cell`` in the same cycle as that ``o_rd``). The result
arrives ``CB_LINK_LAT`` (2) cycles later, in the cycle in which beat 3 can
first be issued, and is used directly from ``i_link_rd_next`` or from a
register. Following links therefore never stalls the fetch.

Frees and releases
------------------

A cell is freed on ``o_free_valid`` in the same cycle as the read of its last
beat (``o_rd_valid``). When the packet's last beat is issued its charge is
pushed into the release FIFO, so ``o_rel_valid`` rises in the cycle of the
last free. The release FIFO holds eight charges.

The fetch holds one packet, so no other charge is pushed between a packet's
first beat and its last. The room that the first beat waits for is therefore
still there when the last beat pushes the charge. A full release FIFO delays
the next packet's start and never a beat inside a packet. It fills only while
the release port takes charges more slowly than packets end, and the wait
adds no cycle while it has room.

Timing
------

The table below follows one beat issued in cycle ``t``.

====== ========================================================================
Cycle  Action
====== ========================================================================
t      issue decided, fetch state advanced
t+1    ``o_rd`` (and ``o_link_rd_cell`` for beat 0, ``o_free_cell`` for a
       cell's last beat)
t+3    ``i_rd_data`` written into the output FIFO with its control
t+4    first cycle the beat can be sent on the MAC port
====== ========================================================================

MAC port
========

The output FIFO head drives the MAC master, and a beat leaves in a cycle
where ``o_mac_tvalid`` and ``i_mac_tready`` are both high. Payload is held
while ``i_mac_tready`` is low. The fields are set as follows.

=============== ==============================================================
Signal          Value
=============== ==============================================================
``o_mac_tkeep`` all ones, except on a packet's last beat, where it is the low
                ``len mod 64`` bytes (all ones when that is 0)
``o_mac_tlast`` high on a packet's last beat, or on the beat that ends an
                aborted packet
``o_mac_tuser`` ``{aborted, ce, cls}``, where ``cls`` is the class of the
                stored charge and ``aborted`` is set only on the last beat of
                an aborted packet
=============== ==============================================================

``o_stat`` (flow, class, length, aborted) is valid for one cycle, in the
cycle after each packet's last beat leaves.

``o_pkt_start`` is high for one cycle, in the cycle after each packet's first
beat leaves, for aborted packets too. A register set by every beat that is
not a packet's last marks the beats that follow a first beat. ``agt_rank``
moves the class virtual time with it. Packets leave in the order of their
descriptors, so the pulses come in the order of the dequeues that found a
packet.

While ``i_rst_n`` is low, ``o_egr_ready``, ``o_mac_tvalid`` and
``o_rel_valid`` are low.

Beat budget
===========

The budget counts the beats that have been decided but not yet sent, and it
lets the scheduler decide while the count is below the lead,
``BUDGET_LEAD`` (20) beats. The count is zero after reset and changes as
below.

================================ ============================================
Event                            Change
================================ ============================================
pop event                        ``+ ceil(len/64)``
refund                           ``- ceil(charged_len/64) + ceil(actual_len/64)``
beat sent on the MAC port        ``- 1``
================================ ============================================

A pop event counts in the flags of the cycle in which it arrives, because the
PIFO samples the flags in that cycle. Refunds and sent beats only give budget
back, so they are registered first and count from the next cycle. The flags
are listed below, with ``unsent`` the count including the pop event of the
current cycle.

================= =====================================================
Flag              Condition
================= =====================================================
``o_budget_ok``   ``unsent < BUDGET_LEAD``
``o_budget_near`` ``unsent >= BUDGET_LEAD - 1``
================= =====================================================

The pop event of a PIFO decision arrives two cycles after it, in the next
sampling cycle, so the flags include every decision but the one made in the
sampling cycle. The PIFO holds the next slot after a decision made while
``o_budget_near`` is high, so that decision is taken as one beat, its least
length. Taking it at the MTU instead would hold every second slot while fewer
than ``ceil(MTU/64)`` beats are unsent, and one decision every four cycles is
below the rate that 64-byte packets need. Every pop is therefore made with
fewer than ``BUDGET_LEAD`` beats unsent when the decision of the previous
slot is taken as one beat. The count stays below ``BUDGET_LEAD - 1`` plus two
of the largest charges (``2 x 256`` beats at ``LEN_W`` = 14), and an assertion
checks that range.

The lead must keep the MAC port busy from a sent beat that brings the count
below it to the first beat of the packet chosen then. That beat leaves
``BUDGET_LEAD - 1`` beats to send, and the path from it takes the cycles
listed below.

======================================================= ======
Step                                                    Cycles
======================================================= ======
sent beat to the count (``credit_r``)                   1
count to the PIFO's sampling cycle                      0 or 1
sampling cycle to the decision of the next slot         2
decision to the pop event of ``agt_tiers``              2
dequeue in ``agt_flowq`` to ``o_egr_valid``             5
decision queue and fetch to the first read              2
read to the MAC port                                    4
total                                                   17
======================================================= ======

The path does not depend on the packet length or on the number of lists.
``agt_tiers`` serves one list alone in every slot, and the fetch starts a
packet, of any number of cells, in the cycle after the last beat of the
packet before it is issued. With the MAC ready in every cycle the port takes
one beat per cycle, so the lead must be at least 17 beats. It is 20 beats,
which leaves three beats for a dequeue that ``agt_flowq`` takes in its next
slot or for any other cycle added to the path. The decision queue holds four
descriptors. It never limits the rate, because while it is full the fetch
already has four packets and more descriptors wait in ``agt_flowq``.

``tb_egress`` decides packets of 129 to 9,216 bytes from the flags at the
PIFO's slot timing and hands each descriptor over in the cycle the path
above gives, and the MAC carries a beat in every cycle (``make
unit-egress``).

The lead and the two charges above bound the work that a class can still
start after a pause, which the Interface Specification, Section 4, gives. A
paced packet waits behind at most the same work. The count is an 11-bit
signed value, and assertions check that it never wraps.

Errors and the fatal state
==========================

An uncorrectable link (``i_link_rd_uncorr``) can arrive only while the fetch
is still in the cell whose link was read. The next beat issued for that cell
is marked as the packet's last, with TLAST, the abort bit and TKEEP all ones.
That cell is freed with it, and no cell past it is freed. The packet's charge
is released and its ``o_stat`` carries the abort bit. The fetch then halts and
starts no other packet until reset.

When ``i_fatal`` rises, the packet being fetched is completed normally,
because its data can still be read, and no further packet is started. A
descriptor loaded in the cycle before ``i_fatal`` rose has its first read
presented at most one cycle after it, or after the release FIFO wait of Beat
reads. Packets already in the output FIFO are sent. Descriptors are still
taken into the decision queue until it is full, and they are never sent.

Neither the fatal state nor an abort cuts a packet on the MAC port. An
aborted packet ends with TLAST on its abort beat, and in the fatal state the
packet in the fetch is completed. Only a reset ends a packet before its last
beat.

Requests that meet
==================

Where two requests meet on one resource, the outcome is the one given below.

============================================== ================================
Case                                           Outcome
============================================== ================================
pop event, refund and beat sent in one cycle   all three applied together
release FIFO full at a packet's first beat     the first beat waits for room
output FIFO without room                       no read is issued
link result and its use in one cycle           the result is used directly
============================================== ================================

Combinational paths
===================

Seven pairs of an input and an output port are joined by logic with no
register between. They were found on commit df21fab, whose agt_egress RTL is
that of 034f571, by an OpenSTA search from every input port to the output
ports of the netlist of ``make synth UNIT=agt_egress``, and by a search of the
fan-out of every input port through the RTL, flattened and mapped to
single-bit gates by Yosys and cut at flops and RAM macros, at the default
size, which is also the size of its layout. The gate search takes every gate
input to reach its output, so it misses no pair, and the two searches give the
same pairs. No search was repeated after df21fab. Since then the unit's RTL
has changed in the egress lead (``BUDGET_LEAD``), 20 beats in place of 16,
which is the constant that the budget flags compare the unsent count with,
and in the release FIFO room term of the fetch (49fd1f1). The count is formed
from the same inputs, and the room term is formed from registers and feeds
only registers, so the pairs are the same. The full-size report on badb793
lists the same seven pairs.

The worst setup slack at the slow corner of the paths through each pair is
listed below, from the full-size ``make synth`` of ``agt_top``
(``unit_paths.txt``), as mapped and with high-fanout nets buffered.

================== ================= ============== ============= =======
Input              Output            As mapped (ps) Buffered (ps) Commit
================== ================= ============== ============= =======
``i_pop_ev_valid`` ``o_budget_ok``   +1,670.8       +1,670.8      badb793
``i_pop_ev_valid`` ``o_budget_near`` +1,647.2       +1,647.2      badb793
``i_pop_ev``       ``o_budget_ok``   +1,641.8       +1,641.8      badb793
``i_pop_ev``       ``o_budget_near`` +1,618.3       +1,618.3      badb793
``i_rst_n``        ``o_egr_ready``   not timed      not timed     badb793
``i_rst_n``        ``o_rel_valid``   not timed      not timed     badb793
``i_rst_n``        ``o_mac_tvalid``  not timed      not timed     badb793
================== ================= ============== ============= =======

The budget flag paths start at the pop event registers of ``agt_tiers`` and
end at the pop register of ``agt_pifo``. Paths from ``i_rst_n`` are left out
of that report, because the reset is one unbuffered net before placement
(Agouti-TM Synthesis and Timing, Section 6), so the ``i_rst_n`` rows have no
slack.

Verification
============

``tb_egress`` drives the unit with a behavioral cell buffer that holds known
random data, answers reads and link reads exactly two cycles later, and can
mark a cell's link uncorrectable. A scheduler model pops packets from the
flags it sampled in the cycle before, or at the PIFO's slot timing with the
near hold, hands over each descriptor three cycles after its pop with its
refund, and adds empty pops and refunds whose charged length
differs from the packet length. The checks are listed below.

* Every MAC beat has the expected data, TKEEP, TLAST and TUSER, and the
  payload holds while the MAC stalls.
* ``o_mac_tvalid`` is high in every cycle from a packet's first beat to its
  last.
* Beats of a cell are read in order, and only cells of packets in flight are
  read.
* Each cell is freed once, in the cycle of or after the read of its last
  beat, and never read after its free.
* Releases come in decision order with the stored charge, after the packet's
  last free.
* ``o_rel_valid`` is high exactly while the release FIFO holds a charge, as
  counted from the last frees and the releases, and that count never passes
  eight.
* ``o_stat`` comes one cycle after each last beat with its fields.
* ``o_pkt_start`` is high exactly in the cycle after each first beat,
  including the first beats of the aborted packets.
* ``o_budget_ok`` and ``o_budget_near`` equal the model's flags in every
  cycle, with pop events counted in their own cycle, and the count returns
  to zero when all work is done.
* With the scheduler at the PIFO's slot timing and the near hold, the count
  never passes ``BUDGET_LEAD - 2`` plus two of the largest charges.

The sequence covers a descriptor in the first cycle after reset;
back-to-back 64, 65, 129, 256, 1,518 and 9,216-byte packets with the MAC
always ready, where every cycle from the third to the third-last packet must
carry a beat; 65-byte packets at one decision every two cycles, which must
also leave no idle cycle; packets of one length from 129 to 9,216 bytes
decided from the flags at the PIFO's slot timing, with each descriptor on
the decision port seven cycles after its decision as ``agt_flowq`` gives it,
which must leave no idle cycle from the third packet on; the release port
held low under runs of one-beat and multi-beat packets with the MAC always
ready, where exactly eight packets must leave and the ninth, of several
beats, must not start, followed by about 330 such packets with the release
port low for 1 to 24 cycles and high for 1 to 4 in turn, where the release
FIFO must be full in at least 500 cycles and in at least 100 of them before
a packet of several beats; 300 packets of random length under random MAC and
release backpressure; a held release port that fills the release FIFO; 400
packets of up to 3,000 bytes with the budget held near the lead, with the
scheduler deciding at the PIFO's slot timing, so that the near hold acts;
reset with packets in flight; the fatal state during jumbo packets; the
fatal state while a loaded packet waits for release room, which must then
leave whole as the last packet; and
uncorrectable links in the head cell and in later cells, with and without MAC
backpressure, where the scheduler model ignores the budget so that the
packets behind the bad one are handed over. All measured sweeps run at one
beat per cycle.

The result of ``make unit-egress`` on the four seeds in
``dv/unit/egress/seeds`` is four passes, under one second each.

The unit carries the concurrent assertions below, all disabled during reset.

====================== ===================== ==================================
Assertion              Module                Property
====================== ===================== ==================================
``ap_egr_stable``      ``agt_egress``        a descriptor not taken stays valid
                                             and unchanged
``ap_read_aligned``    ``agt_egress``        read data arrives exactly with its
                                             control
``ap_out_room``        ``agt_egress``        every returning beat finds output
                                             FIFO room
``ap_rel_room``        ``agt_egress``        every charge push finds release
                                             FIFO room
``ap_mac_stable``      ``agt_egress``        MAC valid and payload hold while
                                             TREADY is low
``ap_rel_stable``      ``agt_egress``        release valid and charge hold
                                             while not ready
``ap_mac_in_packet``   ``agt_egress``        ``o_mac_tvalid`` is high from the
                                             cycle after a packet's first beat
                                             leaves up to its last beat
``ap_desc_count``      ``agt_egress``        decision queue count within its
                                             depth
``ap_rel_count``       ``agt_egress``        release FIFO count within its
                                             depth
``ap_halt_quiet``      ``agt_egress_fetch``  a halted fetch with no packet
                                             loads none and issues no read
``ap_link_expected``   ``agt_egress_fetch``  a link result comes only for the
                                             current cell, after its beat 0
``ap_link_in_time``    ``agt_egress_fetch``  the link is known when the fetch
                                             can move to the next cell
``ap_len_nonzero``     ``agt_egress_fetch``  no descriptor of length 0 is
                                             loaded
``ap_no_start_halted`` ``agt_egress_fetch``  no descriptor is loaded after a
                                             halt
``ap_left_nonzero``    ``agt_egress_fetch``  a packet being fetched has beats
                                             left
``ap_rel_kept``        ``agt_egress_fetch``  the release FIFO has room from a
                                             packet's first beat to its last
``ap_unsent_range``    ``agt_egress_budget`` unsent count from zero to below
                                             ``BUDGET_LEAD - 1`` plus two of
                                             the largest charges
``ap_no_wrap``         ``agt_egress_budget`` the unsent count never wraps
====================== ===================== ==================================
