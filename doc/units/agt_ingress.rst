===========
agt_ingress
===========

.. sectnum::

Design
======

``agt_ingress`` takes beats from four 512-bit AXI4-Stream sources, merges them
into one stream of at most one beat per cycle, writes accepted packets into
the cell buffer and hands completed packets to ``agt_flowq`` in the order of
their last beats at the merge. It is built from the five modules below.

===================== ============================================================
Module                Contents
===================== ============================================================
``agt_ingress``       merge, admission request, merged beat queue
``agt_ingress_stage`` source write arbiter, staging control stores, staging RAM
``agt_ingress_pend``  requests waiting for their verdict and write
``agt_ingress_wr``    per-source write contexts, beat checks, cell and link writes
``agt_ingress_cq``    completion queue, enqueue, error-drop free and release
===================== ============================================================

Beat path
=========

Each source has 8 beats (two cells) of staging. A staged beat is split in
two. Its control part (TLAST, the TKEEP code below and the descriptor) sits in
a per-source store of 8 flop entries used as a FIFO, and its 512 data bits
sit in one staging RAM shared by the four sources. The control store is read
at its head and at the entry behind it. The RAM has one write port, so the staging takes
at most one beat per cycle over all sources, which is the rate of the merge.
A write arbiter picks one source per cycle round-robin among those with
``i_src_tvalid`` high and room in their control store, while ``i_init_done``
is high and ``i_fatal`` is low, and ``o_src_tready`` is high for that source
only. ``o_src_tready`` therefore depends on ``i_src_tvalid`` in the same
cycle, which AXI4-Stream allows.

TKEEP is reduced to an 8-bit code on the way in: all ones, a run of ones
from byte 0, and the length of that run modulo 64. The code decides every
keep check below exactly as the 64-bit TKEEP would.

The staging RAM (``agt_ram_1r1w``, 64 x 512 bits) gives each source 16 data
slots, used in turn. A beat keeps its slot from its write until the cell
buffer takes it, or until the write stage discards it. A source can have at
most 15 beats in that span (8 staged, 6 in the merged beat queue and one in
the write output register), so a slot is never written while its previous
beat still needs it. An assertion checks this.

The merge picks one source per cycle round-robin among those whose control
store holds a beat, while the merged beat queue (6 entries) has room. A source
whose next beat is a first beat of class ``c`` is skipped while
``i_adm_hold[s][c]`` is set. The merged beat is stamped with ``i_now``.

``agt_admit`` sets the hold of a source from the beat at the head of its
staging, so the unit passes it the fields below in every cycle. They are
taken from the control store as it stands at the start of the cycle, whether
or not the head is a first beat, because ``agt_admit`` prepares the hold of
the next cycle for whichever of the two beats is then at the head. A beat
that is not a first beat carries whatever TUSER held at its transfer.

======================= ===== ============ ==========================================
Port                    Dir   Width        Meaning
======================= ===== ============ ==========================================
``o_stage_valid``       out   4            a beat is at the head of the staging
``o_stage_cls``         out   4 × 3        class field of the head beat
``o_stage_len``         out   4 × 14       length field of the head beat
``o_stage_next_valid``  out   4            a beat is behind the head
``o_stage_next_cls``    out   4 × 3        class field of the beat behind the head
``o_stage_next_len``    out   4 × 14       length field of the beat behind the head
``o_stage_pop``         out   4            the merge takes the head this cycle
======================= ===== ============ ==========================================

On a first beat the merge registers an admission request, so
``o_adm_req_valid`` rises in the next cycle, and it adds an entry (with the
flow) to the pending table. The response, which arrives ``ADM_LAT`` cycles
after the request, is stored in that entry.

The merged beat queue holds the control part of each beat with its source
and slot, not its data. The write stage takes the head of the queue with the
context of its source. A first beat waits until its verdict is stored. The
write stage handles one beat per cycle and stalls on a missing verdict, no
free cell offered, a full write output register or a full completion queue.
A beat that is discarded also waits while the write output register holds a
beat of its own source, so that it never passes that write and the slots of
a source are freed in order. Discarded beats of other sources go ahead.

Write contexts
==============

Each source has one context with the fields below.

================= =============================================================
Field             Meaning
================= =============================================================
state             ``CTX_IDLE``, ``CTX_WRITE`` (admitted, no error yet) or
                  ``CTX_DISCARD`` (skipping to TLAST)
current cell      cell being filled
head              first cell of the packet
offset            beat within the current cell for the next beat
beats             beats written so far
expected beats    ``ceil(len/64)``
cells             cells allocated so far
flow, len, CE     from the descriptor and the response
charge            charge record from the response
================= =============================================================

For a beat ``k`` (counting from 1) of an admitted packet the rules below are
applied in order.

======================================= =====================================
Condition                               Outcome
======================================= =====================================
``k > ceil(len/64)``                    bad, ``ERR_OVERLENGTH``
TLAST and ``k < ceil(len/64)``          bad, ``ERR_EARLY_LAST``
TKEEP not all ones for
``k < ceil(len/64)``, or not exactly
the low ``len mod 64`` bytes (all ones
when zero) for ``k = ceil(len/64)``     bad, ``ERR_KEEP``
otherwise                               written
======================================= =====================================

A written beat that starts a cell (the first beat and every fourth after it)
takes the offered cell with ``o_alloc_take``. For every cell after the first,
``o_cb_link_wr`` writes the link from the previous cell in the next cycle. The
beat goes to ``o_cb_wr`` as (cell, offset, data). A written beat with TLAST
and ``k = ceil(len/64)`` completes a good packet.

A beat that makes a packet bad is not written and takes no cell. The packet
is completed as an error drop with the cells taken so far, which are at most
``ceil(len/256)``, and the context discards beats up to TLAST. A packet whose
verdict is a drop takes no cell and is discarded to TLAST. Other sources keep
running in both cases.

Cell writes and completion
==========================

``o_cb_wr`` comes from a one-entry output register that holds its payload
until ``i_cb_wr_ready``. The cell and offset are flops. The data is the
output of the staging RAM, read in the cycle the beat enters the register and
read again in every cycle that the register waits for ``i_cb_wr_ready``, so
that the data stays valid without a copy in flops. Writes leave in the order they are made, and the
unit numbers them from zero after reset, modulo ``2^16``, exactly as the cell
buffer numbers accepted writes.

The completion queue (8 entries) receives one entry per packet at the beat
that decides its outcome: the first beat for an admission drop, the error
beat for an error drop and the last beat for a good packet. Its head is
retired as listed below.

================ ==============================================================
Entry            Retired when
================ ==============================================================
good             its last write precedes ``i_cb_wr_done_seq`` in serial order,
                 then on the ``o_enq`` handshake
error drop       every write made before the error beat is in the SRAM, then
                 after the ``o_free`` handshake (skipped with no cells) and the
                 ``o_rel`` handshake, in either order
admission drop   at once
================ ==============================================================

Because the queue retires in order and good entries are made in merge order,
packets of one flow are enqueued in the order of their last beats at the
merge, whatever the order in which their beats reach the SRAM. ``o_enq``
carries the flow, the head cell, the length, the CE mark, the charge and the
arrival time (``i_now`` when the last beat was merged).

One ``o_stat`` event is sent for each packet in the cycle after its entry is
retired, with the outcome (``IN_ENQUEUED``, ``IN_DROP_CONG`` or
``IN_DROP_ERROR`` with its code), CE, source, class and length.

Flush query
===========

``o_flush_busy`` is high in cycle ``t+1`` when, in cycle ``t``, a packet of
``i_flush_query_flow`` sits in the pending table (merged, not yet written), in
a context in ``CTX_WRITE`` or in a good completion-queue entry. A packet moves
between these places without a gap, so a packet merged before the flush is
never missed. Beats still staged are not counted, because their admission
sees the flushing flag.

Resources and shared points
===========================

The staging data is held in one RAM of 64 x 512 bits, which synthesis maps
to eight ``fakeregfile_128x64`` macros. The rest of the storage is in flops:
four staging control stores (8 × 41 bits each), the merged beat queue (6 × 80
bits), the pending table (6 entries) and the completion queue (8 entries).
The points where two requests meet are listed below.

======================================== ======================================
Resource                                 Outcome
======================================== ======================================
staging RAM write, several sources with  round-robin, one beat per cycle
a beat offered
merge, several sources with a beat       round-robin, one beat per cycle
cell allocation                          one cell per cycle for the write stage
write output register, stalled by the    the write stage stops, error and drop
cell buffer                              beats of other packets wait behind it
completion queue head                    in order, one retire per cycle
``o_free`` and ``o_rel`` of one packet   independent handshakes, either order
======================================== ======================================

Latencies
=========

The latencies of the unit with no backpressure are listed below.

================================================================== ========
Path                                                               Cycles
================================================================== ========
source beat accepted to merge                                      1
enabled lossless first beat accepted to merge (``agt_admit`` hold) 2
source beat accepted to ``o_stage_*``                              1
merge to ``o_adm_req_valid``                                       1
merge of a first beat to its write, verdict in time                4
merge of a non-first beat to its write                             1
write stage to ``o_cb_wr_valid``                                   1
last write done (``i_cb_wr_done_seq``) to ``o_enq_valid``          0
retire to ``o_stat_valid``                                         1
state to ``o_flush_busy``                                          1
================================================================== ========

Combinational paths
===================

Nine pairs of an input and an output port are joined by logic with no register
between. They were found on commit df21fab, whose agt_ingress RTL is that of
034f571, by an OpenSTA search from every input port to the output ports of the
netlist of ``make synth UNIT=agt_ingress SYN_PARAMS="FLOWS=1024 CELLS=1024"``,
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

==================== ================ ============== ============= =======
Input                Output           As mapped (ps) Buffered (ps) Commit
==================== ================ ============== ============= =======
``i_src_tvalid``     ``o_src_tready`` +542.0         +542.0        75d3605
``i_init_done``      ``o_src_tready`` +1,121.0       +1,121.0      75d3605
``i_fatal``          ``o_src_tready`` +1,109.7       +1,109.7      75d3605
``i_adm_hold``       ``o_stage_pop``  +1,064.7       +1,064.7      75d3605
``i_alloc_valid``    ``o_alloc_take`` +1,525.5       +1,535.4      75d3605
``i_cb_wr_ready``    ``o_alloc_take`` +1,412.7       +1,422.6      75d3605
``i_cb_wr_done_seq`` ``o_enq_valid``  +1,620.4       +1,621.8      75d3605
``i_cb_wr_done_seq`` ``o_free_valid`` +1,841.6       +1,841.6      75d3605
``i_cb_wr_done_seq`` ``o_rel_valid``  +1,758.1       +1,758.1      75d3605
==================== ================ ============== ============= =======

The path from ``i_src_tvalid`` to ``o_src_tready`` is the worst path between
units of that run. It runs from port to port of ``agt_top``, through the gate
that holds ``o_src_tready`` low in reset, and is timed against the 750 ps
input and output delays. The worst path of ``i_adm_hold`` to ``o_stage_pop``
starts at the admission request register of this unit and passes through
``agt_admit`` (``i_adm_req`` to ``o_adm_hold``) first.

Verification
============

The unit testbench (``dv/unit/ingress``) starts from random initial state
with a reset of one cycle. It runs four sources with random gaps,
an admission model with scripted verdicts and random hold bits, a cell buffer
model with random write backpressure and banks that finish writes in their
own time, and a flow queue and egress model that frees cells after each
enqueue. It checks the admission requests against the packets sent, the data
of every enqueued packet in its cells, the last-beat order of every flow and
of all enqueues, the free and release of each error drop, the cell count of
each packet (dropped packets take none), one statistics event per packet,
``o_flush_busy``, and TREADY low before init done and in the fatal state. One
phase sends one flow from two sources with one bank 24 cycles slower than the
others. A staging model fed by the source handshakes checks in every cycle
the staged beat ports against the head and the next beat of each source, that
at most one pop is made and only from a staging that holds a beat, that a
popped first beat was not held and is requested in the next cycle, and that
no request is made otherwise. It must have seen pops with a beat behind the
head and cycles with a staging full.
