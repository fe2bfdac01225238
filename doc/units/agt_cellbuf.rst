===========
agt_cellbuf
===========

.. sectnum::

Design
======

``agt_cellbuf`` holds packet data in ``CELLS`` cells of 256 bytes (8,192 at
full size, 1,024 at the reduced size), hands out free cells, and keeps the
link from each cell of a packet to the next. It sustains one beat write and
one beat read every cycle, one allocation and one free every cycle, and one
link write and one link read every cycle.

The unit is built from seven modules.

======================== ====================================================
Module                   Contents
======================== ====================================================
``agt_cellbuf``          unit boundary, ECC status, conservation assertion
``agt_cellbuf_data``     bank select, read data pipeline, write numbering
``agt_cellbuf_bank``     one single-port data bank with its write skid FIFO
``agt_cellbuf_freelist`` initialization sweep, free list, allocation prefetch
``agt_cellbuf_links``    cell-link memory, read arbitration, SECDED decode
``agt_cellbuf_walker``   packet free by link walk
``agt_cellbuf_audit``    owned bit per cell, double free and double
                         allocation checks, conservation counts
======================== ====================================================

Cell data
=========

Striping
--------

A cell has four beats of 64 bytes. Beat ``b`` of cell ``c`` is held in bank
``(b + c) mod 4`` at address ``c``, so consecutive single-beat packets in
consecutive cells use every bank. Each bank is one ``agt_ram_1p`` of
``CELLS`` x 512 bits and makes one access per cycle.

Reads
-----

A read presented on ``i_rd`` in cycle ``t`` goes to its bank in the same
cycle. The bank RAM (read latency 2) registers the access per group of
macros and reads the macros in ``t+1``. In ``t+2`` the bank output passes
the bank select to ``o_rd_valid`` and ``o_rd_data`` (``CB_RD_LAT``) without a
further register, so ``o_rd_data`` is a path from the macro outputs. Reads
always win their bank, so read data returns in order with this fixed
latency.

Writes
------

Each bank has a skid FIFO of four entries. In every cycle a bank chooses its
access in the order below.

1. A read of the bank.
2. Otherwise the oldest skid entry is written.
3. Otherwise a new write to the bank is written directly.

A new write that is not written directly enters the skid FIFO of its bank.
A write is never written directly while its skid FIFO holds an entry, so the
writes of one bank reach the SRAM in the order they were accepted.
``o_wr_ready`` is high while every skid FIFO has room for one more entry and
the initialization sweep is done. It depends on registered state only. A
write to a bank that is read every cycle therefore stalls the write port once
that bank's skid FIFO is full, and nothing is lost.

Write numbering
---------------

Accepted writes are numbered from zero after reset, modulo ``2^WR_SEQ_W``.
``o_wr_done_seq`` is the number of the oldest write held in a skid FIFO, or
the next number to be given when every skid FIFO is empty. It is registered,
so it describes the skid FIFOs as they stood at the start of the previous
cycle. A write that reaches its bank in cycle ``t`` is therefore reported in
the SRAM from cycle ``t+2``, one cycle after a read could first return it. The
value never runs ahead of the SRAM. The oldest entry is found as the largest
age ``next - seq`` over the four FIFO heads, which needs no serial compare.

Free list
=========

Initialization
--------------

After reset the sweep writes cell ids 0 to ``CELLS - 1`` into the free-list
memory, one per cycle, and ``o_init_done`` is set in the cycle after the
last write. ``o_free_count`` is then ``CELLS``. Until then ``o_wr_ready``,
``o_alloc_valid`` and ``o_free_pkt_ready`` are low, and no read, link read or
cell free may be presented.

Allocation
----------

The free list is a FIFO of cell ids in an ``agt_ram_1r1w`` of ``CELLS`` x 19
bits (13 data bits and SECDED). The head is read ahead into a 16-entry flop
prefetch FIFO. A read is made in every cycle in which the list is not empty
and the prefetch has room for it and for the read already in flight, so the
prefetch refills at one cell per cycle. ``o_alloc_valid`` and
``o_alloc_cell`` show the prefetch head, and ``i_alloc_take`` in the same
cycle takes it. Cells are allocated in the order in which they entered the
list.

Frees
-----

A cell freed on ``i_free_valid`` in cycle ``t`` is written into the list in
``t+2``, after the read of its last beat (presented in ``t`` or earlier) has
returned its data. It can be read from the list in ``t+3`` and allocated in
``t+5`` at the earliest. Egress frees are always accepted. The walker's frees
use the write cycles that the delayed egress frees leave idle.

Free count
----------

``o_free_count`` counts cells from their free to their allocation. A cell is
counted from the cycle after ``i_free_valid`` (or after its walker free, or
its sweep write) until the cycle after it is taken, so the two-cycle free
delay and the prefetch are included. It equals ``CELLS`` when every cell is
free.

Cell links
==========

The cell-link memory is an ``agt_ram_1r1w`` of ``CELLS`` x 19 bits holding
the next cell of each cell with SECDED. ``i_link_wr`` writes it in the cycle
it is valid. A link read presented on ``i_link_rd_valid`` in cycle ``t`` is
decoded in ``t+1`` and is valid on ``o_link_rd_valid`` in ``t+2``
(``CB_LINK_LAT``), with the corrected next cell and the uncorrectable flag.
Egress link reads are always accepted. The walker reads in cycles without an
egress link read.

Packet free walker
==================

``i_free_pkt[FREE_INGRESS]`` and ``i_free_pkt[FREE_FLUSH]`` carry a head cell
and a cell count (at least one). The walker takes one packet at a time. Its
two ports are ready in alternate idle cycles, so ready never depends on
valid and each port waits at most one cycle while the walker is idle.

For each cell the walker reads the cell's link (unless it is the packet's
last cell) and frees the cell in the same cycle as that read or later. It
moves to the next cell in the cycle the link result arrives, so a cell takes
three cycles when the ports are free. Every link of the packet must be
written no later than the cycle in which the request is accepted.

Ownership audit
===============

The audit watches every allocation (``o_alloc_valid`` with ``i_alloc_take``)
and every write into the free list after the sweep, which is where an egress
free lands two cycles after ``i_free_valid`` and a walker free lands in the
cycle it is accepted. At most one of each occurs per cycle. The owned bit of
a cell is held as two parity bits, one toggled by allocations and one by list
writes, and the cell is owned while they differ. Each parity bank therefore
has a single writer, and each bank is kept in two copies so that the cell of
the allocation and the cell of the list write can both be read in one cycle.
The four copies are ``agt_ram_1r1w`` arrays of ``CELLS/64`` words of 64
bits (128 words at full size), swept to zero in the first ``CELLS/64``
cycles after reset.

An event is registered in the cycle after it occurs, reads its two words in
that cycle, and is decided in the next, when the toggled word is written
back. A read misses the write made in its own cycle, so that write is
forwarded from a register. The list write of a cycle is decided before the
allocation of the same cycle. A list write of a cell that is not owned is a
double free, and an allocation of an owned cell is a double allocation. In
either case the bit is left as it was, and the fault is reported in
``o_audit`` three cycles after the event, with the cell.

``o_audit`` also carries two counts that describe the same cycle: the owned
cells, and the cells held in the free list memory, its read in flight and the
prefetch (``o_list_cells`` of the free list), delayed to match. Their sum is
``CELLS`` at every cycle after the sweep unless a fault has occurred or a
list entry has been dropped for an uncorrectable error. ``agt_csr`` compares
them when firmware starts a conservation check.

Memories and port use
=====================

The table below lists every memory of the unit and who uses each port. A
port makes at most one access per cycle, and the users are listed in
priority order. The unit has no scrubber, no configuration access and no
flush access of its own. Flushes reach it only through the walker.

=================== ========= ================================================
Memory              Port      Users per cycle
=================== ========= ================================================
data bank 0 to 3    single    egress beat read, then oldest skid write, then
                              new beat write
free list           write     initialization sweep (only until
                              ``o_init_done``), then delayed egress free, then
                              walker free
free list           read      prefetch refill
cell link           write     ``i_link_wr``
cell link           read      egress link read, then walker
audit parity banks  write     initialization sweep (only for the first
(alloc, 2 copies)             ``CELLS/64`` cycles), then the allocation toggle,
                              two cycles after the allocation
audit parity banks  write     initialization sweep, then the list write
(free, 2 copies)              toggle, two cycles after the list write
audit copies        read      one copy of each bank at the allocated cell, the
                              other at the listed cell, one cycle after the
                              event
=================== ========= ================================================

Requests that meet
==================

Where two requests meet on one address or resource, the outcome is the one
given below.

============================================ ===================================
Case                                         Outcome
============================================ ===================================
beat read and beat write on one bank         the read is made; the write waits
                                             in the skid FIFO and is written on
                                             the next cycle the bank is free
two writes to one cell beat                  written in acceptance order
beat read of a beat whose write is pending   returns the old data; a reader must
                                             wait for ``o_wr_done_seq``
egress free and walker free in one cycle     the egress free is taken; the
                                             walker holds its cell
egress link read and walker link read        the egress read is made; the
                                             walker retries next cycle
link write and link read of one cell         the read returns the old link
packet requests on both walker ports         the port whose turn it is is taken
list read and list write of one entry        cannot occur; the read pointer
                                             trails the write pointer
============================================ ===================================

Latencies
=========

The latencies below are in cycles from the cycle a request is presented.

========================================= ============
Path                                      Cycles
========================================= ============
beat read to ``o_rd_data``                2
link read to ``o_link_rd_next``           2
bank write to ``o_wr_done_seq``           2
egress free to list write                 2
list write to ``o_alloc_valid``, empty    3
prefetch
reset release to ``o_init_done``          ``CELLS`` + 1
allocation or list write to ``o_audit``   3
========================================= ============

Errors
======

The free-list and link memories carry SECDED. The outcomes are given below.
Both status outputs are one-cycle pulses.

=============================== ===============================================
Error                           Outcome
=============================== ===============================================
single-bit, free-list entry     corrected cell allocated, ``o_ecc_corr`` pulse
                                in the cycle after the list read
double-bit, free-list entry     entry dropped and the cell lost,
                                ``o_free_count`` decremented, ``o_ecc_fatal``
                                pulse
single-bit, egress link read    corrected next cell, ``o_ecc_corr`` with
                                ``o_link_rd_valid``
double-bit, egress link read    ``o_link_rd_uncorr`` and ``o_ecc_fatal`` with
                                ``o_link_rd_valid``
single-bit, walker link read    corrected and followed, ``o_ecc_corr``
double-bit, walker link read    the walk stops after freeing the cell whose link
                                failed; the cells behind it are lost;
                                ``o_ecc_fatal``
=============================== ===============================================

A corrected word is not written back. It stays in error until the entry is
written again.

Each pulse is accompanied by ``o_ecc_capt_list`` or ``o_ecc_capt_link`` in the
same cycle, holding the kind, the address (list slot or cell) and the Hamming
syndrome of the word read. ``i_ecc_inject`` selects at most one of the two
memories. Its flips are XORed into the codeword of the next write of that
memory after the sweep, and ``o_injected`` pulses in the cycle after
that write. A second write in the cycle of the pulse is left clean.

Combinational paths
===================

An OpenSTA search from every input port on the netlist of ``make synth
UNIT=agt_cellbuf SYN_PARAMS="CELLS=1024"`` and a search through the RTL in
Yosys gates, at that size and at the default size, both on commit df21fab
(whose agt_cellbuf RTL is that of 034f571), find no input port of agt_cellbuf
that reaches an output port without a register between. No search was
repeated on 75d3605. For this unit its RTL differs only in an assertion of
``agt_cellbuf_data``, which synthesis leaves out, and in the RAM wrappers,
which gate their write enable with ``i_rst_n``. That gate ends at the memory,
so the unit still has no such path.

Verification
============

``tb_cellbuf`` runs the full size (8,192 cells) against a model written from
this section: per-bank write queues with read priority, the free list as a
FIFO with the two-cycle free delay, the link table, and the walker's expected
free order. It checks the items below on every cycle.

* Read data equals the last write of the beat, exactly two cycles after the
  read, and reads are made only of beats whose write the model has completed.
* ``o_wr_ready`` equals the model's "every skid FIFO has room", and
  ``o_wr_done_seq`` equals the model's oldest pending write one cycle earlier.
* Every allocated cell is the model's list head, is not owned, and was last
  read more than two cycles before.
* ``o_free_count`` equals the model count after the sweep.
* Link results carry the model's next cell, flags and ECC pulses, and the
  link capture carries the cell and the syndrome of the flipped bits.
* The walker frees exactly the packet's cells in link order.
* The audit reports no fault, and its listed and owned counts add up to
  ``CELLS`` less the dropped entries. In quiet cycles they equal the model's
  free list length and owned cells.

The sequence starts from random initial state with a reset of one cycle. It
covers a one-cycle reset in mid-traffic, an access in the first cycle after
the sweep, reads of all four bank phases against writes of all four phases
(no write stall allowed), a skid FIFO held full by reads of one bank,
allocation and free every cycle with no allocation gap, a run of 2,000
allocations, walker packets of up to 40 cells among egress frees and link
reads, a nearly empty list with cells freed in the cycle of their last read,
single-bit and double-bit link errors made in the memory model, a single-bit
free-list error, a walker stopped by a double-bit link, twelve single and
double flips through ``i_ecc_inject`` on link writes (each applied exactly
once, the next write clean), a free-list injection left armed across a link
write, a single flip of a free-list entry captured with its slot, a final
drain in which every cell is returned and then allocated once, and a
double flip of a free-list entry whose cell is dropped, leaving
``o_free_count`` and the audit sum at ``CELLS - 1``.

Six directed cases follow: a reset halfway through the sweep, which must
start it over for its full length; a beat read and a new write of that beat
in one cycle, read again one and three cycles later (old, old, new); a link
read and a link write of one cell in one cycle (old, then new); more than
65,536 writes, with bank 0 writes from before the wrap of the 16-bit write
number waiting beside a bank 1 write from after it, so that
``o_wr_done_seq`` is checked across the wrap; walker packets of 64 and 127
cells on both ports in one cycle; and a walker held 16 cycles by egress link
reads with the free list empty, whose freed head cell comes straight back and
is relinked, so that the walker must free the cell named by the link it read
before the free.

``tb_audit`` drives ``agt_cellbuf_audit`` alone at 1,024 cells against a
model of the owned bits. Events hit four words most of the time, so the
forwarding paths and a list write and an allocation of one cell in one cycle
are exercised. It runs 40,000 cycles of fault-free traffic with the ownership
assertions on, then 60,000 cycles with double frees and double allocations
driven at up to 30% of events with the assertions off (``$assertoff``),
a one-cycle reset in mid-traffic and 20,000 clean cycles again. It starts
from random initial state with a reset of one cycle. Every report is
checked three cycles after its events: both fault flags and cells, the owned
count and the delayed list count. The sweep must take ``CELLS/64`` cycles.

The results of ``make unit-cellbuf`` and ``make unit-audit`` on the four
seeds of each are four passes each. In ``tb_audit`` each seed checks about
120,000 reports, with about 8,000 double frees and 7,000 double allocations.
Three faults planted in a copy of the audit (no forwarding of the free bank,
allocation decided before the list write, list count not delayed) were each
caught in ``tb_audit`` on seed 1, the first by the audit's own ownership
assertion and the other two by the report checks.

Two faults planted in copies of the RTL outside the repository were caught
by the new cases on all four seeds and passed every earlier phase: a walker
that frees a cell without waiting for its link read (walker freed 191 cells,
expected 193), and an oldest-write search that ignores the wrap (done number
2, model 65,512). The testbench runs only at 8,192 cells: a copy at 1,024
cells stalled in its nearly empty list phase, whose reads at 90% keep the
traffic from draining, which is a limit of the sequence, not of the unit.
