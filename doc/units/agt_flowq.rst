=====================================
agt_flowq Flow Queue
=====================================

.. sectnum::

Design
======

``agt_flowq`` keeps one packet list per flow. A packet is named by its head
cell, so the packet info and packet-next memories are indexed by head cell and
need no allocator. Each flow record holds head, tail, a non-empty flag and the
``scheduled`` flag.

The unit works in two-cycle slots. A slot starts in every other cycle after
initialization and takes at most one enqueue and one dequeue. A slot with no
dequeue is a spare slot, and the flush engine may place one flush operation in
it. Every operation reads its flow record, resolves it in exactly one cycle and
writes it back two cycles later. Operations resolve one per cycle in a fixed
order (the enqueue of slot k, the dequeue or flush operation of slot k, the
enqueue of slot k+1, and so on), and each one sees the results of all earlier
operations through a four-deep forwarding window, so same-flow hazards never
stall the other flows.

The unit is split into ``agt_flowq`` (slot acceptance, output FIFOs and
credits, arrival aging), ``agt_flowq_pipe`` (memories, forwarding, record
update, pop and event stages) and ``agt_flowq_flush`` (flush engine). Local
types are in ``agt_flowq_pkg``.

Ports
=====

The ports are listed below. All handshakes follow the conventions of the
microarchitecture document.

====================== ===== ============== ======================================================
Port                   Dir   Type           Use
====================== ===== ============== ======================================================
i_clk                  in    logic          clock
i_rst_n                in    logic          synchronous active-low reset
i_now                  in    TIME_W         cycle counter, used for arrival aging
o_init_done            out   logic          record sweep finished
i_enq_valid            in    logic          enqueue valid
i_enq                  in    enq_req_t      flow, head cell, packet info
o_enq_ready            out   logic          enqueue ready
i_deq_valid            in    logic          dequeue valid
i_deq                  in    deq_req_t      flow, class, charged length
o_deq_ready            out   logic          dequeue ready
o_egr_valid            out   logic          egress descriptor valid
o_egr                  out   egr_desc_t     flow, head cell, packet info
i_egr_ready            in    logic          egress descriptor ready
o_refund_valid         out   logic          refund, valid only, one per dequeue
o_refund               out   refund_t       class, charged length, actual length, empty
o_fev_valid            out   logic          flow event valid
o_fev                  out   flow_ev_t      kind, flow, departed length, head length and arrival
i_fev_ready            in    logic          flow event ready
i_flush_valid          in    logic          flush request valid
i_flush                in    flush_req_t    flow and mode
o_flush_ready          out   logic          flush request ready
o_flush_done           out   logic          one-cycle pulse when the flush is complete
o_flush_query_flow     out   FLOW_W         flow of the running or last flush (0 after reset)
i_flush_busy           in    logic          ingress still holds a packet of the query flow
o_free_valid           out   logic          packet free valid
o_free                 out   free_pkt_t     head cell and cell count, to the cell buffer walker
i_free_ready           in    logic          packet free ready
o_rel_valid            out   logic          charge release valid
o_rel                  out   adm_charge_t   stored charge, to the admission release port
i_rel_ready            in    logic          charge release ready
o_ecc_corr             out   logic          corrected SECDED error, one pulse per error
o_ecc_fatal            out   logic          uncorrectable SECDED error, one pulse per error
i_ecc_inject           in    ecc_inject_t   armed injection from the registers (memory, flip mask)
o_injected             out   logic          one-cycle pulse when a record or link write took the flips
o_ecc_capt_rec         out   ecc_capt_t     kind, flow and syndrome of a flow record error
o_ecc_capt_next        out   ecc_capt_t     kind, cell and syndrome of a packet-next error
====================== ===== ============== ======================================================

Operation
=========

Enqueue
-------

An enqueue to a flow with packets appends the packet at the tail and writes
the link from the old tail. An enqueue to an empty flow makes the packet head
and tail. If the flow was empty and ``scheduled`` was clear, the enqueue sets
``scheduled`` and sends ``FEV_ACTIVATE`` with the packet's length and arrival
time. An enqueue to an empty flow that is still scheduled (after a discard
flush) sends nothing.

Dequeue
-------

Every dequeue produces the outputs in the table below, in dequeue order.

============================= ========== ================== ===========================================
Flow state when it resolves   Refund     Egress descriptor  Flow event
============================= ========== ================== ===========================================
two or more packets           yes        head packet        ``FEV_CONTINUE``: departed length, length
                                                            and arrival of the new head
one packet                    yes        head packet        ``FEV_IDLE``: departed length, and
                                                            ``scheduled`` is cleared
no packet (empty pop)         yes        none               none, and ``scheduled`` is cleared
============================= ========== ================== ===========================================

The refund carries the class and charged length of the request, the length of
the dequeued packet (0 for an empty pop) and the empty flag. An empty pop of a
flow that is not scheduled has the same outcome. The head and tail fields of an
empty flow are left as they were and are never used.

Arrival aging
-------------

Each ``FEV_ACTIVATE`` and ``FEV_CONTINUE`` is aged in the cycle it enters the
event FIFO. An arrival time older than 2^30 cycles before ``i_now`` is
replaced by ``i_now - 2^30``. The age is taken modulo 2^32, so a packet that
waits more than 2^32 - 2^30 cycles (about 8 s) before becoming head is reported
as recent. Egress descriptors carry the stored arrival unchanged.

Flow control
------------

Requests are taken only in the first cycle of a slot, and only when their
outputs can never be dropped. Each accepted request reserves its entries in
the output FIFOs until it reaches the push stage. The table below gives the
rule for each port.

=========== ========================================================================
Port        Ready in the first cycle of a slot when
=========== ========================================================================
enqueue     event FIFO entries free after reservations >= 2
dequeue     event FIFO entries free after reservations >= 2, and one egress
            descriptor entry free after reservations
flush       no flush running and no flush operation in the pipeline
=========== ========================================================================

An event FIFO backed up by ``i_fev_ready`` therefore stops enqueues too,
because every enqueue may produce an activation. A flush never takes a slot in
which a dequeue is accepted, so other flows keep one enqueue and one dequeue
per slot while a flush runs.

Same-flow hazards
=================

Operations on one flow take effect in resolve order, whatever their distance.
Within a slot the enqueue comes before the dequeue. The outcome of each case
is below (n is the number of packets before the slot, E the enqueue, D the
dequeue).

================================================ ==========================================================
Case                                             Outcome
================================================ ==========================================================
E and D in one slot, n = 0, not scheduled        ``FEV_ACTIVATE``, then D takes the new packet and sends
                                                 ``FEV_IDLE``
E and D in one slot, n = 0, scheduled            no activation, D takes the new packet, ``FEV_IDLE``
E and D in one slot, n = 1                       D takes the old head, the new packet becomes head,
                                                 ``FEV_CONTINUE`` with its length and arrival
E and D in one slot, n >= 2                      D takes the old head, ``FEV_CONTINUE`` with the second
                                                 packet, the new packet joins the tail
D in slot k empties the flow, E in slot k+1      ``FEV_IDLE`` then ``FEV_ACTIVATE``, in that order on o_fev
E in slot k to an idle flow, D in slot k+1       ``FEV_ACTIVATE``, then D takes the packet, ``FEV_IDLE``
D in slots k and k+1, n >= 2                     the second D takes the packet the first one made head
E in slots k and k+1, n = 0                      one activation; the second packet is linked to the first
D and discard flush pop in adjacent slots        each takes a different packet, in queue order
Flush probe after the D that cleared scheduled   the probe sees the cleared flag and may complete the flush
================================================ ==========================================================

Two outputs meet on one resource in the cases below, with the outcome given.

=========================================== ================================================================
Meeting                                     Outcome
=========================================== ================================================================
activation and dequeue event in one slot    both enter the event FIFO, in resolve order (enqueue first)
flush operation and dequeue in one slot     the dequeue is taken and the flush waits for a spare slot
free and release of one discarded packet    pushed together, drained independently, same packet order
enqueue and flush request in one cycle      order free; the flush sees the enqueue if it is taken
                                            before ``i_flush_busy`` is sampled low
=========================================== ================================================================

Memories
========

The three memories sit behind ``agt_ram_1r1w``. The flow record memory has
a read latency of two cycles and registers its read address per group of
macros. Packet info and packet next return read data in the cycle after the
read. Flow record and packet-next words carry SECDED.

=============== ====================================== =========== =======
Memory          Depth x data bits (full size)          Code bits   SECDED
=============== ====================================== =========== =======
flow record     FLOWS x (head, tail, non-empty, sched) 35          yes
                = 16384 x 28
packet info     CELLS x pkt_info_t = 8192 x 61         61          no
packet next     CELLS x 13                             19          yes
=============== ====================================== =========== =======

Cell fields are ``$clog2(CELLS)`` bits wide, so the reduced build (1,024 flows
and cells) stores 22-bit records and 10-bit links.

Port use per cycle is given below for a slot whose first cycle is ``a``. The
next slot uses the same ports two cycles later. There is no scrubber and no
configuration access to these memories. The sweep runs only before
``o_init_done`` and owns the record write port alone.

=============== ======= ========= ==========================================================
Memory          Port    Cycle     User
=============== ======= ========= ==========================================================
flow record     read    a         enqueue of the slot
flow record     read    a+1       dequeue or flush operation of the slot
flow record     write   a+4       write-back of the enqueue
flow record     write   a+5       write-back of the dequeue or flush operation
flow record     write   init      sweep, one flow per cycle for FLOWS cycles, writes zero
packet info     write   a+2       enqueue, packet info at its head cell
packet info     read    a+3       head packet of a dequeue or discard pop
packet info     read    a+4       new head of a dequeue that leaves packets
packet next     write   a+3       link from the old tail, for an enqueue that appends
packet next     read    a+3       link of the popped head, when the pop leaves packets
=============== ======= ========= ==========================================================

A record read is made two cycles before its operation resolves and misses
the write-backs of the four operations resolved just before it, which are
forwarded from the result registers. The new head of
a pop reaches the record one cycle after the pop resolves, so the enqueue that
resolves next takes it straight from the packet-next read data. A link read
and written in the same cycle (the enqueue of a slot appends to the packet the
dequeue of that slot pops) returns the written value by forwarding. Packet
info is always written at least one cycle before it is read.

Flush
=====

A flush request (flow, mode) is taken when no flush runs. From then on the
engine places one flush operation in every spare slot. In ``FLUSH_DISCARD``
mode an operation on a flow with packets pops the head, leaves ``scheduled``
unchanged and sends ``o_free`` (head cell and ``ceil(len/256)`` cells) and
``o_rel`` (stored charge). Packets enqueued while the flush runs are popped
the same way. A discard operation is only placed when the free and release
FIFOs have room for it. In ``FLUSH_DRAIN`` mode the operation only reads the
record and the packets leave through normal dequeues.

A flush operation finds the flush complete when the flow is empty,
``scheduled`` is clear, and ``i_flush_busy`` was low in the first cycle of its
slot. ``i_flush_busy`` is ignored for the first two cycles after the request
is taken, because ingress answers for ``o_flush_query_flow`` with up to two
cycles of delay. A discarded flow that is still in a tier list completes only
after its empty pop has cleared ``scheduled``. ``o_flush_done`` then pulses
once, as soon as the free and release FIFOs are empty.

Because dequeues and discard pops resolve one at a time in slot order, a
dequeue in flight when the flush starts either takes its packet before the
flush reaches it or finds it gone. A packet is never both sent and freed.

Latency
=======

Latencies are counted from the cycle in which a request is taken, with no
backpressure. The table below lists them.

============================================================= ======
Result                                                        Cycles
============================================================= ======
o_fev_valid for an activation                                 6
o_egr_valid and o_refund_valid for a dequeue                  5
o_fev_valid for a continue or idle event                      7
o_free_valid and o_rel_valid, from the start of the pop slot  5
o_flush_done, from the start of the completing spare slot     6
o_init_done, from the release of reset                        FLOWS
============================================================= ======

The sweep takes FLOWS cycles, an even number, so the slot starts in the PIFO's
phase A. A dequeue request that ``agt_tiers`` offers two cycles after a PIFO
decision in cycle ``d`` is therefore taken in ``d+3``, and its
``FEV_CONTINUE`` is valid in ``d+10``. For a flow alone in its tier list these
eight cycles are the largest part of the 24 cycles from one decision of the
flow to the next, measured by ``make top-back_to_back_one_flow_65-seed1``.
They are the wait for the slot, the cycle that places the dequeue behind the
enqueue of its slot, the flow record read of two cycles, the link read and the
packet info read that give the new head, and the event register and FIFO. The
Interface Specification requires none of them.

Errors
======

The error outcomes are below. Errors are reported only for words that an
operation uses. A record word that a forwarded result makes stale is not
reported, because its write-back replaces it.

========================================= ================================================================
Error                                     Outcome
========================================= ================================================================
single-bit error in a flow record         corrected data used, o_ecc_corr pulses one cycle after the
                                          resolve, the write-back stores the corrected record
single-bit error in a link                corrected link used, o_ecc_corr pulses two cycles after the pop
double-bit error in a record or link      o_ecc_fatal pulses, the decoded value is used, and the flow's
                                          list is undefined until reset (the block enters its fatal state)
dequeue of a flow that is not scheduled   empty pop if the flow is empty; refund only
flow or cell id out of range              not checked in hardware, simulation assertion only
========================================= ================================================================

Reset
=====

Reset clears the slot phase, the operation pipeline, the result registers,
the output FIFOs and credits and the flush engine. The packet memories hold
no state that needs clearing. After reset the record sweep writes every flow
record to empty and not scheduled, and until it finishes every ready is low
and no output is valid. The first slot starts in the cycle ``o_init_done``
rises, and a request offered in that cycle is taken.

Combinational paths
===================

An OpenSTA search from every input port on the netlist of ``make synth
UNIT=agt_flowq SYN_PARAMS="FLOWS=1024 CELLS=1024"`` and a search through the
RTL in Yosys gates, at that size and at the default size, both on commit
df21fab (whose agt_flowq RTL is that of 034f571), find no input port of
agt_flowq that reaches an output port without a register between. No search
was repeated on 75d3605. For this unit its RTL differs only in the RAM
wrappers, which gate their write enable with ``i_rst_n``. That gate ends at
the memory, so the unit still has no such path.

Verification
============

The unit testbench (``tb_flowq``, ``make unit-flowq``) starts from random
initial state with a reset of one cycle. It drives random and directed
traffic and compares every output with a transaction model written from this
specification. The model replays requests in acceptance order
(enqueue ahead of dequeue in one cycle). For a flow under a discard flush it
checks that pops follow queue order and that every packet is sent or freed
exactly once, because the spare slots the flush uses are not visible at the
ports. Flips go into stored words through ``i_ecc_inject``, or by a direct
write of the memory model, and the stored words are read back from the model.
The checks are listed below.

============================================ ========================================================
Check                                        How
============================================ ========================================================
same-flow hazards                            128 directed cases: 8 enqueue/dequeue patterns, slot
                                             distances 0 to 3, queue depths 0 to 3
rate                                         one enqueue and one dequeue taken per slot for one flow,
                                             2,048 flows, and during discard and drain flushes
random traffic                               few flows with 40 to 60 % out-of-order dequeues, and all
                                             16,384 flows, with random egress and event backpressure
events, refunds, egress                      every field against the model, aging within a window
scheduled                                    enqueue to a discarded but scheduled flow: no activation
flush                                        discard and drain under traffic, empty pop after discard,
                                             busy holding done, flush of an idle flow while ingress
                                             busy, flush at 0 to 5 cycles after an in-flight dequeue
flush done timing                            at most 10 cycles after the last condition in quiet cases
SECDED                                       single-bit flips in a record and a link corrected,
                                             double-bit flip reported as fatal
forwarded record, single flip                flip injected into the write-back of the first of two
                                             operations of a flow at resolve distances 1 to 4
                                             (8 patterns): no report, the forwarded record used,
                                             the word clean after the second write-back, no
                                             report from a later operation
forwarded record over a stale error          as above, with a single flip already in the stored
                                             word: reported once, by the first operation only
forwarded record, double flip                as above with two flips: no uncorrectable report
record at distance 5                         injected flip read from memory: one corrected report
                                             with the flow and syndrome
link read one slot after its write           one corrected report with the cell and syndrome,
                                             and the word keeps the flip
forwarded link, single flip                  flip injected into a link its pop reads in the write
                                             cycle: no report, new head from the write, the flip
                                             kept in the word until the cell is queued again and
                                             a packet is appended, no report after that
forwarded link over a stale error            single or double flip in the word the pop reads in
                                             the write cycle: not reported
forwarded link, double flip                  as for a single flip: no uncorrectable report
reset                                        reset in mid-traffic, no ready or valid during reset and
                                             sweep, request taken in the first cycle after it
============================================ ========================================================

A link left in error by a forwarded pop is read again only after its cell is
queued again and a packet is appended behind it, and that append writes the
link. A later report of that flip can therefore not be reached from the ports,
and the test checks the rewrite instead. The plusarg ``+forward_ecc`` runs
the forwarded-word cases alone.
