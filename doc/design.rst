=====================================
Agouti-TM Microarchitecture
=====================================

.. sectnum::

Units and interconnect
======================

The instance is built from ten units, each in its own directory under
``rtl/``, connected by name in ``agt_top``. The shared widths, enums and
structs are in ``agt_pkg``. The primitives in ``rtl/prim`` (RAM wrappers,
FIFO, round-robin arbiter, find-first, SECDED encoder and decoder) are shared
by all units. No unit reaches into the memories of another.

The table below lists the units and what each one owns.

============ ===========================================================================
Unit         Owns
============ ===========================================================================
agt_ingress  source ports, staging, beat merge, write contexts, beat and TKEEP checks,
             completion queue
agt_admit    flow admission table, first-beat checks, occupancy counters, admission
             decision, CE mark, XOFF and hold, charge release
agt_cellbuf  four data banks with write skid FIFOs, free list with prefetch, cell links,
             packet-free walker
agt_flowq    flow records, packet info and packet-next memories, ``scheduled`` flags,
             flush engine
agt_pace     flow pace table, timing wheel, parking list, class and port token buckets
agt_rank     virtual time per class, start tag queues, flow tag table, rank programs,
             inverse weight table, class busy count, scrubber
agt_tiers    tier-node memory, list records, PIFO push queue
agt_pifo     sorted entry array, eligibility select, fused replace
agt_egress   decision queue, beat budget, cell fetch, cell free, MAC master, packet start
agt_csr      APB4 slave, class table, flow table front end, counters, time base,
             status and interrupt
============ ===========================================================================

Conventions
===========

Handshakes
----------

Every path between units is one of two kinds.

* **valid/ready.** A transfer happens in a cycle where both are high. Once
  valid is raised it stays high with a stable payload until the transfer.
  Ready may depend on valid only through registered state.
* **valid only.** The receiver takes the payload in every cycle where valid is
  high and must never need to refuse it. These are the refund and pop event
  buses, the packet start pulse, the weight table write, the cell link write,
  the egress cell free, the cell data and link reads, and the statistics
  events.

Time base
---------

``agt_csr`` drives ``now``, a 32-bit count of cycles since the end of reset
that wraps. Arrival times, eligible times and time-based rank values are
taken from it and compared as serial numbers (``a`` precedes ``b`` when
``a - b`` is negative as a signed 32-bit value, ``serial_lt`` in
``agt_pkg``).

Memories
--------

Every array over 4,096 bits is an ``agt_ram_1r1w`` (one read and one write
port) or an ``agt_ram_1p`` (one port). Both take a read latency of 1 or 2
cycles. A read requested in cycle ``t`` returns its word in cycle
``t + READ_LATENCY`` and holds it until the next read returns. It returns
every write requested before cycle ``t`` and no write requested in cycle
``t`` or later.

In synthesis the 1R1W arrays are tiled from ``fakeregfile_128x64`` register
files, and narrow words are packed several to a 64-bit macro word under the
write mask. The view of the macro does not define a read and a write of one
word in the same edge. The macros are therefore written on the falling edge
of ``i_clk``, from write registers loaded on the rising edge before it, and
read on the rising edge. A write lands half a cycle ahead of the next read
edge, so no read meets a write in one edge and no read address reaches a
write pin. Each macro's write clock comes from its own inverter
(``agt_clk_inv``), an x4 cell in synthesis, because the clock tree ends at
the inverter input and leaves the inverter alone to drive the macro pin. A
single mapped x1 inverter, copied once per macro by clock tree synthesis,
left slews of up to 480 ps against the 320 ps limit. At read latency 2 the write is registered once more, so that the
write of the read's own cycle lands after the read. The one-port arrays are
tiled from ``fakeram7`` SRAM macros on the rising edge only.

The write enables and read valid bits of the wrappers are reset by
``i_rst_n``, which every instance connects, and a write offered while
``i_rst_n`` is low is never stored, in the tilings and in the behavioral
models alike. The data registers and the arrays are not reset, and every user
writes a word before it reads it.

The shapes of the tilings (words per macro word, rows, columns and the rows
of each write and read group) are computed by the functions of
``agt_ram_pkg``. ``make unit-ram`` builds both wrappers as tiled for
synthesis, at the shapes of the design and both read latencies, and compares
every read with a reference array. Many of its random reads are of an
address written in the same cycle or up to three cycles before. ``make unit-ram_model`` runs the same test on the behavioral
models.

Initialization
--------------

Each unit with a memory that needs a known state runs its own sweep after
reset and raises ``o_init_done``. ``agt_csr`` ANDs the six sweep flags of
the other units and that of its own per-flow byte counters into
``init_done``. Until it is set, ``agt_ingress`` holds ``o_src_tready`` low,
``agt_admit`` drives ``o_src_xoff`` to all ones, and flow table accesses on
APB wait with PREADY low.

Fatal state
-----------

``agt_csr`` raises ``fatal`` on the first uncorrectable SECDED error reported
by any unit and holds it until reset. In the fatal state ``agt_ingress`` holds
every source with TREADY low, ``agt_admit`` drives every XOFF bit high, and
``agt_egress`` ends the packet on the MAC port (with the abort bit if its data
cannot be completed) and then starts no further packets.

Packet path
===========

Ingress to admission
--------------------

``agt_ingress`` sends one admission request per packet, on its first beat,
in merge order (``o_adm_req``). ``agt_admit`` answers each request exactly
``ADM_LAT`` cycles later with a verdict, an error code, the CE mark and the
charge record (``adm_rsp_t``). Requests may come every cycle.

``agt_admit`` also drives ``o_adm_hold[src][class]``. While a bit is set the
merge must not pick a first beat of that class from that source. Apart from
a flow table access, which holds every class, only classes with LOSSLESS and
ENABLE set are held. A request of such a class that was not held when it was
merged is admitted to a pool with room, unless it fails a descriptor check or
the configuration changed while it was in flight. The hold is what keeps a
lossless packet waiting when reserve, headroom and free shared cells are all
spent. It depends combinationally on ``o_adm_req``, because the request
merged in the cycle before must be taken off the pools before the next first
beat is let through.

The charge record (``adm_charge_t``) names the pool, source, class and number
of cells charged. It travels with the packet (packet info in ``agt_flowq``,
then the egress descriptor) and comes back to ``agt_admit`` at one release
port with three requesters (egress, flush discard, ingress error drop), each
valid/ready. A release undoes exactly the stored charge.

Ingress to cell buffer
----------------------

* **Allocation.** ``agt_cellbuf`` presents one free cell
  (``o_alloc_valid``, ``o_alloc_cell``). ``agt_ingress`` takes it with
  ``i_alloc_take`` in the same cycle. One cell can be taken every cycle.
* **Beat write.** ``i_wr`` carries cell, beat within the cell (0 to 3) and
  data, valid/ready. The cell buffer numbers accepted writes from zero after
  reset, modulo ``2^WR_SEQ_W``. ``o_wr_done_seq`` is the number of the oldest
  write not yet in the SRAM, or the next number to be given when none is
  pending. It is registered, so it can trail the SRAM by one cycle but is
  never early. Write ``s`` is in the SRAM when ``serial_lt`` of the 16-bit values
  says ``s`` precedes ``o_wr_done_seq``. ``agt_ingress`` keeps the same count
  and retires a completion-queue entry only when its last beat is in.
* **Link write.** ``i_link_wr`` (cell, next) writes the cell-link memory in the
  cycle it is valid, once for every cell of a packet after the first.
* **Packet free.** ``i_free_pkt[FREE_INGRESS]`` and ``i_free_pkt[FREE_FLUSH]``
  (head cell, number of cells) are valid/ready. The cell buffer walks the
  links itself, using link-read and free-list slots that egress leaves idle,
  and returns every cell of the packet to the free list.

Flow queue
----------

``agt_flowq`` takes one enqueue (``enq_req_t``: flow, head cell, packet info)
and one dequeue (``deq_req_t``: flow, class, charged length) per two-cycle
slot. A packet is named by its head cell, so the packet info and packet-next
memories are indexed by head cell.

For each dequeue ``agt_flowq`` sends:

* a refund (``refund_t``) with the class, the length charged at the pop and the
  length actually dequeued (0 for an empty pop), always;
* an egress descriptor (``egr_desc_t``), unless the pop is empty;
* a flow event: ``FEV_CONTINUE`` (departed length, new head length and arrival)
  when packets are left, ``FEV_IDLE`` (departed length) when the queue became
  empty. An empty pop sends no event.

For each enqueue to a flow that is empty and not scheduled it sends
``FEV_ACTIVATE`` (head length and arrival) and sets ``scheduled``.
``scheduled`` is cleared by a dequeue that leaves the queue empty and by an
empty pop.

Flow events and refunds are produced in dequeue order. A flow has at most one
event in flight between ``agt_flowq`` and ``agt_tiers`` because it is
scheduled until it is dequeued again.

Egress
------

``agt_egress`` takes descriptors into its decision queue with a valid/ready
handshake, and the dequeue path stops while the queue is full. It reads beat ``b`` of cell ``c`` with
``o_rd`` and gets the data exactly ``CB_RD_LAT`` cycles later. It reads the
link of a cell with ``o_link_rd_cell`` and gets the corrected next cell and an
uncorrectable flag exactly ``CB_LINK_LAT`` cycles later. Reads are always
accepted. It frees a cell (``o_free_cell``) in the cycle of, or after, the read
of the cell's last beat. The cell buffer does not reuse the cell until that
read has returned. After the last cell of a packet is freed it sends the
packet's charge to the release port.

Beat budget
-----------

The budget counts beats that have been decided but not yet sent. The count
grows by ``ceil(len/64)`` at every pop event (length from the list record),
falls by one for every beat sent on the MAC port, and is corrected at every
refund by ``ceil(charged_len/64) - ceil(actual_len/64)``, which is zero for a
normal dequeue and the whole charge for an empty pop. A pop event counts in
the flags of its own cycle. ``o_budget_ok`` is high while the count is below
the lead, ``BUDGET_LEAD`` (20 beats), and ``o_budget_near`` while it is at
least ``BUDGET_LEAD - 1``. The PIFO holds the slot after a pop made while the
near flag is high, so a pop whose charge has not yet reached the flags is
taken as one beat. The lead covers the path from a sent beat to the first MAC
beat of the packet chosen after it (agt_egress datasheet, Section "Beat
budget"), and not a packet of MTU size. The count passes it by at most two
packets.

Scheduling path
===============

Flow events
-----------

``agt_pace`` takes every flow event. On ``FEV_CONTINUE`` and ``FEV_IDLE`` it
updates the flow's eligible time for the departed length. On
``FEV_ACTIVATE`` and ``FEV_CONTINUE`` it either files the flow in the timing
wheel, keeping head length and arrival in the pace record, or passes it to
``agt_rank`` (``rank_req_t``: flow, length, arrival, eligible time). The wheel
releases flows to ``agt_rank`` in the same form.

``agt_rank`` looks up the flow's class and tier in its copy of the flow table,
computes the rank value by the class program and sends ``tier_app_t`` (list,
flow, value, length) to ``agt_tiers``. The list number is
``{class, tier}``.

``agt_tiers`` accepts one append every cycle and never holds an append for
long, so the activation path always drains and the pop path never waits on
it.

Pops
----

``agt_pifo`` pops at most one entry per two-cycle slot, only while
``i_pop_ready`` (from ``agt_tiers``) and ``i_budget_ok`` are high and
``i_port_over_max`` is low. ``agt_tiers`` takes the popped list's head flow,
sends a dequeue request (flow, class, length from the list record) to
``agt_flowq``, and broadcasts a pop event (list, flow, value, length) to
``agt_rank`` (start tag of the decision), ``agt_pace`` (shaper charge) and
``agt_egress`` (beat budget).

The PIFO orders entries by the key ``{7 - PRIO, value, tie}``, where ``tie``
is the list id for a class on START_TAG or FINISH_TAG and zero for the other
programs. Entries with equal keys stay in the order they were pushed. The
push contest of ``agt_tiers`` compares the same full key.

The PIFO works in two-cycle slots and marks the last cycle of each with
``o_slot_end``. A push must be valid in the first cycle of a slot to be taken
in it. ``o_pop_valid`` is a one-cycle pulse in the second cycle of the slot,
and ``agt_tiers`` takes every pop. ``i_pop_ready``, the class flags,
``i_budget_ok``, ``i_port_over_max`` and ``i_now`` are sampled in the last
cycle of a slot and apply to the next one.

Virtual time
------------

The virtual time of a class moves when a packet starts on the MAC port, not
at the pop. ``agt_rank`` turns every pop event into a start tag record and
keeps the records in decision order in two queues of 20 entries, one per
beat of the lead. The first is read by the refunds of ``agt_flowq``, one per
dequeue in dequeue order, and drops the record of an empty dequeue. The second is read by
``o_pkt_start`` of ``agt_egress``, a one-cycle pulse in the cycle after each
packet's first beat leaves, and the record read moves ``V`` of its class
forward. Packets start in the order of the dequeues that found one, so each
record is met by the start of its own packet.

Eligibility
-----------

An entry of class ``c`` is eligible when ``i_class_paused[c]`` and
``i_class_over_max[c]`` are low. ``i_class_paused`` is the MAC pause input.
The over-maximum and under-minimum flags come from the token buckets in
``agt_pace``. The buckets are charged with ``len + 20`` bytes at each pop
event and refunded at each refund by the difference between the charge and
``actual_len + 20`` (``0`` for an empty pop).

Configuration
=============

``agt_csr`` holds the class table, MTU, flow count, shared pool size and
port shaper as flops and drives them to the units. The inverse weight table
is held in ``agt_rank``, its only reader, and ``agt_csr`` writes and reads it
through a narrow port of one entry at a time.

A class is busy from the cycle after ``agt_rank`` reads the class of one of
its flows from its flow table copy until two cycles after the decision that
empties its last list. ``agt_top`` ORs the busy vector of ``agt_rank``, which
covers a flow until its append is taken, with that of ``agt_tiers``, which
covers appends offered and non-empty lists. ``agt_csr`` refuses a change of
PRIO or RANK of a busy class.

The flow table has three copies, listed below.

============= ==============================
Unit          Fields
============= ==============================
``agt_admit`` valid, class and flushing
``agt_rank``  class and tier
``agt_pace``  pace interval
============= ==============================

``agt_csr`` sends each flow table operation (``cfg_req_t``) to all three on
one bus and waits for every unit's ``o_cfg_ack``. A unit acks a write once
its memory is written and a read with its fields in ``o_cfg_rdata`` (the
other fields zero). ``CFG_FLUSH_SET`` and ``CFG_FLUSH_CLR`` set and clear the
flushing flag in ``agt_admit``, and the other units ack them at once. The bus
carries one operation at a time.

Flush
-----

A flush runs in four steps driven by ``agt_csr``:

1. ``CFG_FLUSH_SET`` to ``agt_admit``. After the ack no new first beat of the
   flow is accepted.
2. ``flush_req_t`` (flow, mode) to ``agt_flowq``.
3. ``agt_flowq`` frees queued packets (discard) or lets them drain, using only
   spare slots. It raises ``o_flush_done`` for one cycle once the flow queue is
   empty, ``scheduled`` is clear, and ``i_flush_busy`` from ``agt_ingress`` is
   low. ``agt_ingress`` drives ``o_flush_busy`` high while a write context,
   its admission pipeline or a completion-queue entry holds a packet of
   ``o_flush_query_flow``. In discard mode packets that arrive from ingress
   during the flush are freed too.
4. ``CFG_FLUSH_CLR`` to ``agt_admit``, then the done status is set.

Statistics
==========

``agt_ingress`` reports the final outcome of every packet (``in_stat_t``:
enqueued, congestion drop or error drop with its code). ``agt_egress`` reports
every packet sent (``out_stat_t``). ``agt_admit`` reports XOFF assertions and
its occupancy counters, and ``agt_cellbuf`` the free cell count. Units with
SECDED memories pulse ``o_ecc_corr`` and ``o_ecc_fatal``.
