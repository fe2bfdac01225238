=========
agt_admit
=========

.. sectnum::

Design
======

``agt_admit`` decides every packet on its first beat, in one decision per
cycle, and keeps the buffer occupancy that those decisions rest on. A request
from ``agt_ingress`` reads the flow admission table in its first cycle, is
checked and decided in its second, and is answered in its third, so the
response arrives exactly ``ADM_LAT`` (2) cycles after the request. The unit is
built from ``agt_admit`` (table, configuration access, checks, response) and
``agt_admit_acct`` (counters, pool choice, XOFF, hold and the release port).

A packet is charged whole, in cells (``ceil(len/256)``), to one pool. The
charge record (pool, source, class, cells) goes back to ingress in the
response and is returned at the release port when the packet leaves the
buffer.

Pipeline
========

The table below gives what each stage does for a request that is valid on
``i_adm_req_valid`` in cycle ``t``.

====== ======================================================================
Cycle  Action
====== ======================================================================
t      Table read at ``flow mod FLOWS``. Request registered.
t+1    First-beat checks on the table entry. Pool choice on the counters as
       they stand at the start of the cycle. Counters, XOFF and the pool
       room of the hold updated at the end of the cycle.
t+2    ``o_adm_rsp_valid`` and ``o_adm_rsp``.
====== ======================================================================

First-beat checks
=================

The checks are made in the order below, and the first that fails gives
``ADM_DROP_ERROR`` with its code. A packet dropped for an error is charged
nothing, and its response carries zero cells and no CE mark.

==== ===================================================== ======================
Step Condition                                             Code
==== ===================================================== ======================
1    ``flow >= i_flow_count`` or ``flow >= FLOWS``         ``ERR_FLOW_RANGE``
2    table entry not valid                                 ``ERR_FLOW_INVALID``
3    ``i_class_cfg[cls].enable`` low                       ``ERR_CLASS_DISABLED``
4    descriptor class differs from the table class         ``ERR_CLASS_MISMATCH``
5    table entry flushing                                  ``ERR_FLUSHING``
6    ``len == 0`` or ``len > i_mtu``                       ``ERR_LENGTH``
==== ===================================================== ======================

Pool choice
===========

Let ``n`` be the packet's cells, ``c`` its class and ``s`` its source. The
dynamic threshold of a class is ``T(c) = max(0, i_shared_cells - shared in
use) >> alpha_shift(c)``. The pools are tried in the orders below, and a pool
fits when its occupancy plus ``n`` is at most its limit.

=================================== =========================================
Pool                                Fits when
=================================== =========================================
``POOL_RESERVE``                    class reserve cells + n <= ``min_cells``
``POOL_SHARED``                     class shared cells + n <= T(c)
``POOL_HEADROOM``                   class headroom cells + n <= ``hdrm_cells``
``POOL_BEYOND``                     n <= free shared cells
=================================== =========================================

A lossy class tries reserve, then shared. If neither fits, the packet gets
``ADM_DROP_CONGESTION``. An admitted lossy packet with the ECN bit set is
CE-marked when the class occupancy over all pools, before this packet, is at
or above ``ecn_cells``.

A lossless class tries reserve, shared, headroom and beyond, in that order.
While XOFF is set for ``(s, c)`` it tries headroom first. A lossless packet is
never marked and never dropped for congestion. The hold leaves a fitting pool
for every lossless request, so beyond fits unless a limit was lowered, the
MTU raised, or the class's ``lossless`` or ``enable`` bit changed, while the
request was in flight. The packet is then charged to
``POOL_BEYOND`` all the same, and the free shared count goes below zero until
the charge is released. Shared and beyond charges both count in the class
shared cells and in the shared cells in use.

The headroom limit ``hdrm_cells`` is the class total over all four sources.
The charge is also kept per source and class, and only that per-source figure
gates XON.

Counters and release port
=========================

The counters are listed below. All are reset to zero and updated at the end
of every cycle by the decision of that cycle plus the release applied in that
cycle, so a decision never sees a release of its own cycle and both changes
are kept.

======================= ======= =============================================
Counter                 Count   Reported
======================= ======= =============================================
reserve cells           8       no
shared cells            8       no
headroom cells          8       ``o_occ.hdrm_cells``
headroom cells          4 × 8   no (per source and class)
class cells             8       ``o_occ.class_cells`` (all pools)
shared cells in use     1       ``o_occ.shared_cells``
free shared cells       1       no (``i_shared_cells`` minus in use)
======================= ======= =============================================

The free shared count follows changes of ``i_shared_cells`` one cycle late.

Each requester (``REL_EGRESS``, ``REL_FLUSH``, ``REL_INGRESS``) feeds a
two-entry queue, and ``o_rel_ready[r]`` is high while its queue has room. One
release is applied per cycle, taken round-robin over the queues that hold
one, starting after the requester served last. A release accepted in cycle
``t`` is applied in cycle ``t+1`` at the earliest. It subtracts the stored
cells from the counters of its pool, class and source.

XOFF and XON
============

XOFF for ``(s, c)`` is set at the end of the decision cycle of a lossless
packet from ``s`` of class ``c`` that fits neither reserve nor the dynamic
threshold, and it is kept set by every further lossless decision of that
source and class while it is set. ``o_xoff_ev[s][c]`` pulses in the cycle
after XOFF goes from low to high.

XOFF is cleared when the source's headroom charge for the class is zero and
either the class shared cells are zero or the class shared cells plus
``xon_offset`` are at most ``T(c)``. Both shared tests use the counters of
the previous cycle. The threshold test is void in any cycle after a shared or
beyond charge of any class, and the zero test in any cycle after one of the
class itself, so XON is never granted on counters that the charge has
overtaken. The zero test releases a class whose ``xon_offset`` is above
``T(c)`` of an empty pool. The headroom test uses the current counters. A set
in the same cycle wins over a clear.

``o_src_xoff`` is the XOFF state ORed with all ones while ``i_init_done`` is
low or ``i_fatal`` is high.

Headroom sizing
===============

After the decision that sets XOFF, a source can still deliver its staged
beats (8), the beats it sends before it honors XOFF (32), and the first beat
merged in the decision cycle. With the first beat of the packet that crossed
the threshold, 42 beats can start packets that are charged to headroom. All
of them except the last fit inside the window and take at most one cell per
beat, and the last may run to the MTU. The headroom needed per source and
class is therefore

``H = 41 + ceil(MTU / 256)`` cells,

which is 77 cells for a 9,216-byte MTU and 49 cells for 2,048 bytes. A
lossless class whose headroom must never run out needs ``hdrm_cells >= 4 × H``
(308 cells at 9,216 bytes). With less, the overflow goes to ``POOL_BEYOND``
and then to the hold.

Hold
====

The hold of source ``s`` follows the first beat at the head of its staging
in ``agt_ingress``. The unit receives the class and length of the beat at
the head of each source's staging and of the beat behind it, and the merge
pop of each source, on the ports below.

======================= ===== ============ ==========================================
Port                    Dir   Width        Meaning
======================= ===== ============ ==========================================
``i_stage_valid``       in    4            a beat is at the head of the staging
``i_stage_cls``         in    4 × 3        class field of the head beat
``i_stage_len``         in    4 × 14       length field of the head beat
``i_stage_next_valid``  in    4            a beat is behind the head
``i_stage_next_cls``    in    4 × 3        class field of the beat behind the head
``i_stage_next_len``    in    4 × 14       length field of the beat behind the head
``i_stage_pop``         in    4            the head leaves the staging this cycle
``o_adm_hold``          out   4 × 8        bit ``[s][c]``: a first beat of class ``c``
                                           at the head of source ``s`` must wait
======================= ===== ============ ==========================================

A first beat merged in cycle ``m`` is requested in ``m+1`` and decided in
``m+2``, behind the decisions of cycles ``m-1``, ``m`` and ``m+1``. The hold
for cycle ``m`` must therefore leave a pool for the packet after those three
requests, whose pools are not known in advance. In cycle ``m-1`` the room of
each pool is worked out for both staged beats of every source, and the pop of
that cycle keeps the one that is at the head in cycle ``m``. For a staged beat
of class ``c`` and ``n = ceil(len/256)`` cells, the rooms registered at the
end of cycle ``m-1`` are listed below.

=============== ==============================================================
Room            Value written in cycle ``m-1``
=============== ==============================================================
reserve         ``min_cells`` - reserve cells - P(c) - n, class ``c``
headroom        ``hdrm_cells`` - headroom cells - P(c) - n, class ``c``
free            free shared cells - P(all) - n
=============== ==============================================================

P(c) is the sum of the cells of the error-free decision of cycle ``m-1`` and
of the request valid in cycle ``m-1``, each counted if it is of class ``c``.
P(all) counts both whatever their class. Each room is stored as a negative
flag, a flag for 64 cells or more, and the low six bits. With it are stored
the class of the beat, whether the beat was in the staging in cycle ``m-1``
(known), and whether its length is 0 or above ``i_mtu`` of cycle ``m-1``
(exempt).

In cycle ``m`` the request then valid on ``i_adm_req`` (merged in ``m-1``) is
compared as a length against the registered rooms. A room of ``r`` cells keeps
a request of ``L`` bytes when ``L <= 256 × r``. The reserve and headroom rooms
count the request only when its class equals the stored class, and the free
room counts any request. ``o_adm_hold[s][c]`` is set for a class ``c`` with
``lossless`` and ``enable`` both set in cycle ``m``, unless the staged beat is
known and either exempt or kept by one of the three rooms. A beat that reached
the staging in cycle ``m-1`` is not known, so a first beat of an enabled
lossless class is held in the cycle after its transfer. ``agt_ingress`` reads
only the bit of the head beat's class. The other bits of a source carry the
same test. Bits of lossy and disabled classes are clear. All bits of
``o_adm_hold`` are also set while a configuration access waits for a table
read cycle (see Configuration access).

A pending request is taken off every pool it could be charged to, so at most
one pool loses its cells in fact. A pending request counts with
``ceil(len/256)`` cells even when it fails its checks in cycle ``m`` or
``m+1``, and up to 64 cells for a length above ``i_mtu``. Releases applied
from cycle ``m-1`` on are not counted. A beat of a disabled class and an
exempt beat are never held for room, because check 3 or check 6 (or an
earlier check) drops them and they take no cell. Checks 1, 2, 4 and 5 need
the flow id or the table entry, which the hold does not see, so a beat that
fails only one of them is held like any other. A beat whose cells exceed
``min_cells``, ``hdrm_cells`` and ``i_shared_cells`` of its class alike is
held with every pool empty, and its source stays held until one of these
limits is raised to its cells, ``i_mtu`` is lowered under its length or the
class's ``lossless`` or ``enable`` bit is cleared.

The path from ``i_adm_req_valid`` and ``i_adm_req`` to ``o_adm_hold`` is
combinational: per source one class compare, three 6-bit compares on the
high length bits with a zero test of the low eight, and an OR. No cell count
is formed on it. Every path from the staged beat ports and ``i_stage_pop``
ends in a register. The decision valid, which comes late from the checks,
selects between two copies of each room, one with the decision taken off and
one without, so that it passes only two multiplexers before the register.

The guarantee assumes that ``agt_ingress`` requests a first beat in the cycle
after its merge, never merges a first beat whose bit is set and presents its
staging and pops as above, and that no limit is lowered, the MTU raised, or
a class's ``lossless`` or ``enable`` bit changed while lossless requests are
in flight. After such a change a lossless request
can find no pool and is charged to ``POOL_BEYOND`` (Pool choice). The
assertion ``ap_lossless_room`` checks that every lossless decision finds a
pool unless such a change came within the four cycles before it.

Flow admission table
====================

The table holds ``{valid, flushing, class}`` for each of ``FLOWS`` flows in a
1R1W RAM wrapper (5 bits wide). Its port use is given below.

======= ====================== ==========================================
Port    User                   Cycle
======= ====================== ==========================================
read    request                cycle of ``i_adm_req_valid``
read    configuration          first cycle without a request while the
                               access waits
write   initialization sweep   one entry per cycle after reset
write   configuration          cycle after its read
======= ====================== ==========================================

A request read and a configuration write of one flow in the same cycle return
the old entry. A configuration operation is read, modified and written, and
``o_cfg_ack`` pulses in the cycle after the write, so every request made in
or after the ack cycle sees the new entry. After a ``CFG_FLUSH_SET`` ack, any
first beat merged from that cycle on is refused with ``ERR_FLUSHING``. A
request issued before the ack may still be accepted, and ``agt_ingress``
reports it through ``o_flush_busy``.

After reset the sweep writes zero to every entry, one per cycle, and
``o_init_done`` is set after the last write (``FLOWS`` cycles). Configuration
operations wait for the sweep.

Configuration access
====================

An operation is taken when ``i_cfg_valid`` is high and the unit is idle. The
unit raises the hold on every source and class, takes the table read port in
the first cycle without a request (at most two cycles after the operation is
taken, because of the hold), modifies and writes the entry in the next cycle and pulses
``o_cfg_ack`` one cycle after that. ``i_cfg_valid`` must then go low for at
least one cycle before the next operation is taken. The operations are
listed below.

================= ============================================================
Operation         Effect
================= ============================================================
``CFG_WRITE``     writes valid and class, keeps flushing
``CFG_READ``      returns valid, flushing and class in ``o_cfg_rdata``, other
                  fields zero, held until the next read
``CFG_FLUSH_SET`` sets flushing
``CFG_FLUSH_CLR`` clears flushing
================= ============================================================

Latencies
=========

The latencies of the unit are listed below.

==================================================== ===========
Path                                                 Cycles
==================================================== ===========
request to response                                  2
decision to counters, ``o_occ`` and ``o_src_xoff``   1
decision to ``o_xoff_ev``                            1
counters and decision to ``o_adm_hold``              1
staged beats and pop to ``o_adm_hold``               1
request to ``o_adm_hold``                            0
release accepted to counters                         2 or more
configuration operation to ack, no traffic           3
configuration operation to ack, full traffic         4 at most
reset to ``o_init_done``                             ``FLOWS`` + 1
==================================================== ===========

Combinational paths
===================

Five pairs of an input and an output port are joined by logic with no register
between. They were found on commit df21fab, whose agt_admit RTL is that of
034f571, by an OpenSTA search from every input port to the output ports of the
netlist of ``make synth UNIT=agt_admit SYN_PARAMS="FLOWS=1024 CELLS=1024"``,
and by a search of the fan-out of every input port through the RTL, flattened
and mapped to single-bit gates by Yosys and cut at flops and RAM macros, at
that size and at the default size. The gate search takes every gate input to
reach its output, so it misses no pair, and the three searches give the same
pairs. The gate search at the reduced size, repeated on the RTL of 75d3605,
gives the same five pairs.

The worst setup slack at the slow corner of the paths through each pair is
listed below, from the full-size ``make synth`` of ``agt_top``
(``unit_paths.txt``), as mapped and with high-fanout nets buffered.

=================== ============== ============== ============= =======
Input               Output         As mapped (ps) Buffered (ps) Commit
=================== ============== ============== ============= =======
``i_adm_req_valid`` ``o_adm_hold`` +1,362.0       +1,362.0      75d3605
``i_adm_req``       ``o_adm_hold`` +1,064.7       +1,064.7      75d3605
``i_class_cfg``     ``o_adm_hold`` +1,600.3       +1,600.3      75d3605
``i_init_done``     ``o_src_xoff`` +1,520.3       +1,520.3      75d3605
``i_fatal``         ``o_src_xoff`` +1,503.1       +1,503.1      75d3605
=================== ============== ============== ============= =======

The worst path of ``i_adm_req`` to ``o_adm_hold`` starts at the admission
request register of ``agt_ingress``, returns through ``agt_ingress``
(``i_adm_hold`` to ``o_stage_pop``) and ends at a room register of this unit.

Verification
============

The unit testbench (``dv/unit/admit``) starts from random initial state with
a reset of one cycle. It keeps the staging of each source as
ingress would: first beats are transferred into a source's staging, at most
one per cycle, merged round-robin from the heads whose hold is clear, and
requested in the next cycle. It drives the staged beat ports and the pop from
that staging, with scripted flow table contents, random lengths and errors,
and releases from all three requesters with random rates. Its model is written
from the rules of the specification and checks every response, ``o_occ``,
``o_src_xoff``, ``o_xoff_ev`` and, in every cycle, the hold bit of each staged
head and of every lossy or disabled class. It fails any lossless request that
finds no pool with room. It runs five class configurations with alpha values 0
to 4, flush set, read and clear under traffic, a jumbo packet from every
source with lossless headroom exactly full, and jumbo traffic into the hold.

Two directed phases come first. One fills the reserve of a lossless class
with no shared pool and an ``xon_offset`` of 1 until XOFF is set and the
headroom holds 2 cells, and XOFF must be released once the class has
drained. With a 10-cell shared pool and an offset of 4, the headroom and
then the shared cells are released one at a time, and XOFF must stay set at
4 shared cells and be released at 3, where the shared cells plus the offset
equal ``T(c)``. The other phase disables a lossless class with pools under
one MTU packet. An MTU packet of that class and four lossy packets behind it
on the same source must be merged within 40 cycles with one
``ERR_CLASS_DISABLED`` drop, and an MTU packet held for room must be merged
and dropped within 8 cycles of the class being disabled. The random phases
draw ``xon_offset`` up to 30 cells and the small-pool phase up to 40,
whatever the threshold.

The small-pool phase runs a lossless class at an MTU of 9,216 bytes (36 cells)
with the pool sizes below, first alone with packets no longer than the
largest pool, which must be admitted (10 or more in 300 cycles), and then
beside lossy classes that take the free shared pool.

===================== ================================ ======================
Reserve, headroom,    Case                             MTU packet on source 0
shared (cells)
===================== ================================ ======================
100, 100, 100         each under four MTU packets      not tested
143, 0, 0 (and the    one pool, one cell under four    not tested
two rotations)        MTU packets
144, 144, 144         four MTU packets each            not tested
36, 0, 0 (and the     one pool of exactly one MTU      not tested
two rotations)        packet
35, 35, 35            every pool one cell short        held, then admitted
8, 8, 8               every pool of 8 cells            held, then dropped
3, 0, 0 (and the      one pool of 3 cells              held, then admitted
two rotations)                                         or dropped in turn
===================== ================================ ======================

Where every pool is under one MTU packet, an MTU packet staged on source 0
with the pools empty must stay held for 200 cycles while the other sources
keep being admitted. Then either the reserve is raised to 36 cells and the
packet must be admitted, or the MTU is lowered to 9,215 bytes and the packet
must be merged and dropped with ``ERR_LENGTH``.

Three directed phases follow the small-pool phase. With a reserve of 40 cells
of which 30 are taken, an MTU packet on source 0 must stay held while a 2-cell
packet on source 1 is merged. With a reserve of 8 cells, a packet of 8 cells
with an invalid flow, and then one of 2,100 bytes against an MTU of 2,048, is
merged ahead of a 1-cell packet, which must be merged exactly three cycles
later. When the 8-cell packet is valid instead, the 1-cell packet must be
merged exactly two cycles after the release of the first is applied. A last
phase lowers the reserve, headroom and shared pool under lossless jumbo
traffic in a cycle with two requests in flight, and expects those requests to
be charged beyond the threshold and none to be dropped. Every counter and XOFF
bit must be back to zero after each phase and case, and every error code,
pool, CE mark, congestion drop, XOFF/XON cycle, hold, hold of a newly staged
beat, exempt beat, unheld beat of a disabled lossless class, XON at the
threshold, pop with a beat behind the head, short packet passed beside a held
MTU packet, charge after a lowered limit and same-cycle release must have
occurred.

Three faults were put by hand into copies of ``agt_admit_acct``: the request
of the cycle left out of the room test, the known flag ignored, and the
exempt flag ignored. The model flags the hold on all three seeds for each.
