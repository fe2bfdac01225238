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
       they stand at the start of the cycle. Counters, XOFF and hold
       updated at the end of the cycle.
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
never marked and never dropped for congestion. Shared and beyond charges both
count in the class shared cells and in the shared cells in use.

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
the class shared cells plus ``xon_offset`` are at most ``T(c)``. The
threshold test uses the counters of the previous cycle and is void in any
cycle after a shared or beyond charge, so XON is never granted on counters
that the charge has overtaken. The headroom test uses the current counters. A set in the same cycle wins over a clear.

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

``o_adm_hold`` is registered. In cycle ``h`` it reflects the counters at the
start of cycle ``h-1``. A first beat merged in cycle ``h`` is requested in
``h+1`` and decided in ``h+2``, so at most three decisions come between the
counters used for the hold and its own. Bit ``[s][c]`` is set for a lossless
class ``c`` unless one of these pools has room for ``HOLD_DEPTH`` (4)
packets of MTU size:

* class reserve: reserve cells + ``4 × ceil(MTU/256)`` <= ``min_cells``;
* class headroom: headroom cells + ``4 × ceil(MTU/256)`` <= ``hdrm_cells``;
* free shared cells >= ``4 × ceil(MTU/256)``.

Each of those pools can lose at most one MTU packet to each request ahead, so
a lossless request that was not held when merged always finds a pool. The
guarantee assumes that ingress registers its request one cycle after the
merge and that the class table, MTU and shared pool size are not lowered
while lossless traffic is buffered. All bits of ``o_adm_hold`` are also set
while a configuration access waits for a table read cycle (see Configuration
access). The
hold is the same for every source, and it is pessimistic for small packets.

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
counters to ``o_adm_hold``                           1
release accepted to counters                         2 or more
configuration operation to ack, no traffic           3
configuration operation to ack, full traffic         4 at most
reset to ``o_init_done``                             ``FLOWS`` + 1
==================================================== ===========

Verification
============

The unit testbench (``dv/unit/admit``) drives requests as ingress would, at
most one per cycle and never for a held source and class, with scripted flow
table contents, random lengths and errors, and releases from all three
requesters with random rates. Its model is written from the rules above and
checks every response, ``o_occ``, ``o_src_xoff``, ``o_xoff_ev`` and
``o_adm_hold`` in every cycle. It runs five class configurations with alpha
values 0 to 4, flush set, read and clear under traffic, a jumbo packet from
every source with lossless headroom exactly full, and jumbo traffic into the
hold. Every counter and XOFF bit must be back to zero after each phase, and
every error code, pool, CE mark, congestion drop, XOFF/XON cycle, hold and
same-cycle release must have occurred.
