=====================================
Agouti-TM Top-Level Verification Plan
=====================================

.. sectnum::

Testbench
=========

The top-level testbench drives one ``agt_top`` instance from its ports only.
It is written from the Agouti-TM Interface Specification and never looks
inside the design. It is built from plain SystemVerilog classes and runs in
Verilator with assertions on, random initial state
(``--x-initial unique``, ``+verilator+rand+reset+2``) and a fixed seed per
run.

The clock is 400 MHz (2.5 ns). Every testbench process samples the ports at
the rising edge and drives them with non-blocking assignments, so the design
sees new values from the next edge on. Time is counted in cycles by
``agt_sys_if``.

The components are listed below.

=================== ================================== ===============================================
Component           File                               Role
=================== ================================== ===============================================
``tb_top``          ``dv/tb/tb_top.sv``                clock, DUT, interfaces, watchdog, assertions
interfaces          ``dv/tb/agt_tb_if.sv``             system, source, MAC and APB interfaces
``agt_src_driver``  ``dv/tb/agt_src_driver.svh``       AXI4-Stream source with XOFF and faults
``agt_mac_model``   ``dv/tb/agt_mac_model.svh``        100 GbE sink, protocol and pause checks
``agt_apb_agent``   ``dv/tb/agt_apb_agent.svh``        APB4 master
``agt_regs``        ``dv/tb/agt_apb_agent.svh``        register tasks of the firmware interface
``agt_scoreboard``  ``dv/tb/agt_scoreboard.svh``       matching, order, rule checks, counters
``agt_env``         ``dv/tb/agt_env.svh``              construction, reset, drain, end-of-test checks
tests               ``dv/tb/agt_tests.svh``            one class per test
flush and ECC tests ``dv/tb/agt_tests_ras.svh``        flush mid-dequeue, memory errors, audit
pool tests          ``dv/tb/agt_tests_pools.svh``      lossless classes with pools under four MTU
                                                       packets, pools that promise more than CELLS
XON tests           ``dv/tb/agt_tests_xon.svh``        XON of a lossless class under shared-pool
                                                       charges
hold tests          ``dv/tb/agt_tests_hold.svh``       lossless classes with every pool under one
                                                       MTU packet
class table writes  ``dv/tb/agt_tests_classchg.svh``   CLASS_CFG writes under traffic
scheduling changes  ``dv/tb/agt_tests_sched2.svh``     tier weights, shaper rates and a pause of
                                                       paced flows changed under load
equal keys          ``dv/tb/agt_tests_sched3.svh``     twelve lists of one CONSTANT key served in
                                                       turns, keys made equal by a write, and an
                                                       earlier key behind a queue of later keys
program changes     ``dv/tb/agt_tests_prog.svh``       rank program of a class changed under load
release port load   ``dv/tb/agt_tests_macgap.svh``     short MAC frames while flush discards and
                                                       error drops return their charges
cell window         ``dv/tb/agt_window.svh``           random traffic that keeps the charged cells
                                                       within a window
register map test   ``dv/tb/agt_tests_regs.svh``       the register map through the C header
header lookups      ``dv/tb/agt_regs_dpi.c``           offsets, shifts, masks and constants of
                                                       ``sw/agt_regs.h``, imported through DPI-C
reference model     ``dv/model/agt_model_pkg.sv``      packet record, register mirror, admission
=================== ================================== ===============================================

The default build uses the default parameters. The reduced build sets
``FLOWS=1024``, ``CELLS=1024`` and ``TIERS=4`` on ``tb_top`` with ``-G``, and
runs the tests that depend on the table sizes.

Stimulus
========

Sources
-------

Each source driver holds a queue of packets and sends them as the
specification's descriptor and beat rules require. The descriptor is placed on
TUSER of the first beat, and the other beats carry random TUSER. Disabled
bytes of the last beat and every idle cycle carry random data. Idle cycles are
inserted between packets to reach a set load (``load_pct``) and between beats
of a packet (``beat_gap_pct``). TVALID is never withdrawn before its
handshake.

A packet of class ``c`` is started only while ``o_src_xoff[s][c]`` is low. In
lazy mode a packet may still be started up to 32 cycles after XOFF rose,
which is never later than the 32 beats that the specification allows. A
packet whose class is held waits while packets of other classes go ahead,
which keeps the order of every flow.

The payload of beat ``b`` of a packet is a hash of the packet's uid and ``b``,
and bytes 0 to 3 of the first beat carry the uid. Lengths are drawn from the
profiles below.

=========== ===========================================================================
Profile     Lengths
=========== ===========================================================================
fixed       64, 65, 129, 256, 1,518 or 9,216 bytes
mixed       30% 64, 10% 65, 10% 1 to 63, 15% 66 to 600, 15% 601 to 1,518,
            7% 1,518, 8% 1,519 to MTU, 5% MTU
small       1 to 200
any         1 to MTU
=========== ===========================================================================

Faults are injected per packet: a descriptor with an out-of-range or invalid
flow, a disabled or mismatched class, a flow being flushed, a length of 0 or
above the MTU (codes 1 to 6), a missing TLAST followed by extra beats (7),
TLAST before the last beat (8) and a wrong TKEEP on a chosen beat (9), with
a bit flipped, the enables inverted or none set. The
first beat after a missing TLAST carries a valid descriptor, as the next
packet's first beat would, and must not start a packet.

Cell window
-----------

A test that allows no drop bounds the cells in the block with a cell window
(``agt_window``). It draws packets as ``random_traffic`` does, but hands a
packet to its source only when the source is about to start it, and only
while the cells of the packets handed out and not yet sent, its own
included, fit the window of its class and the total window. A packet counts
until 32 cycles after its last MAC beat. The admission charge of a packet is
taken after its first beat and released when it leaves the buffer, before
its last MAC beat, so the window bounds the cells charged to every pool at
every admission. The sources keep their load and gaps, and the window
delays a packet only while the block holds that many cells.

Two windows follow from the admission rule of Section 5.3 of the Interface
Specification. A class window of at most ``MIN_CELLS[c]`` keeps every packet
of class ``c`` within its reserve. With ``ALPHA_SHIFT`` 0 a total window
``W`` of at most ``(MIN_CELLS[c] + SHARED_CELLS) / 2`` admits every packet of
a lossy class ``c`` to its reserve or the shared pool. A drop of a packet of
``n`` cells needs ``reserve_occ + n > MIN_CELLS[c]`` and ``shared_occ + n >
SHARED_CELLS - SHARED_USED``. The occupancies on the left add up to at most
twice the ``W - n`` cells charged before the packet, which would need ``2W >=
MIN_CELLS[c] + SHARED_CELLS + 2``. The cells that lossless classes take in the
headroom or beyond the threshold are charged, so they count in the window.

MAC
---

The MAC model drains at exactly 100 GbE. A credit counter in quarter bytes
gains 125 per cycle (31.25 bytes) up to a cap of 128 bytes, and is charged
the enabled bytes of every beat plus 20 bytes at TLAST. ``i_mac_tready`` is
high while the credit is positive, and an optional random backpressure lowers
it further. ``i_mac_pause`` is driven by the test. A test can hold ``i_mac_tready``
low for as long as it needs, for example in the middle of a chosen frame.

The model checks that ``o_mac_tuser[3:0]`` is constant over a frame and that
the abort bit is set only on a beat with TLAST, and passes the abort bit of
the last beat to the scoreboard.

APB and register tasks
----------------------

The APB agent runs one transfer at a time with a setup and an access phase
and waits for PREADY with a time-out. Every transfer must take at least one
wait state. The register tasks are listed below. Each checks PSLVERR against
the register mirror and updates the mirror only when the write is accepted.

=============================================================== ==============================================
Task                                                            Registers
=============================================================== ==============================================
``agt_class(inst, cls, prio, lossless, rank, min_cells,``       MIN_CELLS, HDRM_CELLS, ECN_CELLS, XON_OFFSET,
``hdrm_cells, alpha_shift, ecn_cells, max_gbps, min_gbps,``     CONST_VALUE, MIN_RATE, MIN_BURST, MAX_RATE,
``xon_offset, const_value, enable, max_burst, min_burst)``      MAX_BURST, CLASS_CFG, then SHARED_CELLS
``agt_tier(inst, cls, tier, inv_weight)``                       INV_WEIGHT
``agt_flow(inst, flow, cls, tier, pace_mbps, valid)``           PACE_INTERVAL, then FLOW_CFG
``agt_flush(inst, flow, mode)``                                 FLUSH_CTRL, then STATUS until FLUSH_DONE
``agt_stats(inst, cls)``                                        the seven class counters, low word first
``ecc_inject(mem, bit1, bit2)``                                 ECC_INJECT with ARM set, DOUBLE when ``bit2``
                                                                is given
``ecc_capture_read(fatal)``, ``ecc_capture_clear(fatal)``       ECC_CORR_CAPT or ECC_FATAL_CAPT
``audit_check(idle)``                                           AUDIT_CTRL with CHECK set, then AUDIT_STATUS,
                                                                AUDIT_FREE, AUDIT_OWNED, AUDIT_CHARGED,
                                                                AUDIT_CELL and AUDIT_COUNT
=============================================================== ==============================================

``inst`` must be 1, because the testbench holds one instance. Rates are
converted in the tasks: a pace in Mb/s becomes
``round(400e6 x 4096 / (mbps x 1e6 / 8))`` cycles per byte in 12.12 format,
and a rate in Gb/s becomes ``round(gbps x 1e9 / 8 / 400e6 x 4096)`` bytes per
cycle in 8.12 format. ``agt_class`` writes ``SHARED_CELLS`` as ``CELLS`` less
every class's reserve and headroom, as the firmware does.

Reference model and scoreboard
==============================

Packet matching
---------------

Every packet is recorded when its first and last beats are accepted at the
source port. Its descriptor is checked against the register mirror in the
order of the specification, and a packet that fails a check, or carries a
beat fault, is expected to be dropped with that error code. Every other packet
is expected at the MAC, queued to its flow in the order of its last beat.

An egress frame is named by the uid in its first four bytes. A frame shorter
than four bytes is matched by length, class and data against the pending short
packets. The length, class and every enabled byte are compared with the
record.

Exact checks and rule checks
----------------------------

Some outcomes depend on cycle timing that the ports do not show. For those the
scoreboard checks the rule of the specification instead of a prediction. The
checks are listed below.

================================== ======== ===============================================================
Check                              Kind     Condition
================================== ======== ===============================================================
data, length, class                exact    every byte under TKEEP equals the record
no duplicate, no unknown packet    exact    every frame names a pending packet of the current reset epoch
error drops                        exact    each faulty packet is absent and counted under its code
per-flow order, one source         exact    packets of one flow and source leave in their order
per-flow order, several sources    rule     packets from different sources whose last beats were accepted
                                            within ``order_window`` cycles (64, or 2 in ``two_source``)
                                            may leave in either order, because their merge order is not
                                            visible. A packet staged behind a lossless first beat of its
                                            own source (within 12 beats) may be passed without limit,
                                            because that source can be held at the merge
lossless                           exact    a missing lossless packet is an error
congestion drop                    rule     allowed only if the class's cells charged at that time could
                                            exceed both its reserve and its dynamic threshold (see below)
CE mark set                        rule     the packet is ECN-capable and lossy, and its class occupancy
                                            bound reaches ECN_CELLS
CE mark clear                      exact    checked only in tests that run the admission model
admission, pools, XOFF             exact    in ``admission`` and the first part of ``headroom``, where
                                            the class is paused and packets arrive one at a time
XOFF only on lossless classes      exact    every cycle after initialization
pause bound                        rule     after a pause rises, the frames of the class that start later,
                                            less the two largest, are at most the lead of 20 beats
DISCARD flush, paused class        exact    no packet queued before the flush is sent
DISCARD flush, running class       rule     any queued packet may be sent or discarded, in order
DISCARD flush, MAC held            exact    the frame on the MAC port is sent whole, the packets sent are
                                            a head of the flow's queue, and their beats after that frame,
                                            less the two largest packets, are within the lead
no-drop premise                    rule     in ``flush`` and the flush and memory error tests, no lossy
                                            packet's class bound reaches the drop condition below
aborted frame                      rule     allowed only after an uncorrectable cell link was armed, once
                                            per injection. It names a pending packet of more than one cell,
                                            ends within the packet's last-but-one cell with TKEEP all ones,
                                            carries the packet's data on every beat but the last and its
                                            class, and keeps the flow's order. It counts in PKTS_IN but not
                                            in PKTS_OUT, BYTES_OUT or the flow's bytes
================================== ======== ===============================================================

The congestion bound for a dropped packet ``p`` of class ``c`` with ``n``
cells is formed from every admitted packet whose first beat was accepted no
later than ``admit_slack`` (1,024) cycles after ``p``'s last beat and whose
release, taken as its last egress beat, came after ``p``'s first beat. With
``U_c`` the cells of such packets in class ``c`` and ``U`` those of all
classes, the drop is allowed when
``max(0, MIN_CELLS + 1 - n) + max(0, (max(0, SHARED_CELLS - U) >> ALPHA_SHIFT) + 1 - n) <= U_c``.
This condition is necessary for the specification's drop rule, so a drop that
fails it is a design fault. For a packet that may have been held behind a
lossless first beat, the horizon is the end of the test.

A test without drops must offer a load that the rule cannot drop. Where the
no-drop premise is checked, the same bound is formed for every lossy packet
that took cells, and the condition above must fail for each of them. A packet
for which it holds is reported as a stimulus error, because the admission rule
would then allow its drop. The smallest margin per class (the cells needed
less ``U_c``) is logged.

The other way to meet the premise is the cell window described under
Stimulus, which bounds the charged cells by construction, so that the
admission rule admits every packet whatever the timing. ``many_flows`` and
``class_cfg_traffic`` use it and do not run the premise check, whose bound
counts the packets of ``admit_slack`` cycles ahead and is looser than the
window.

Admission model
---------------

``agt_model_admit`` follows Section 5.3 of the Interface Specification:
reserve, then the shared pool under ``free_shared >> ALPHA_SHIFT``, then a
drop for a lossy class, or XOFF and the headroom for a lossless one, then free
shared cells beyond the threshold. A packet of a lossless source and class in
XOFF tries the headroom first and then the same order. HDRM_CELLS is taken as the headroom of the
class as a whole, with the charge kept per source for XON. Cells taken beyond
the threshold count in the class's shared occupancy and in SHARED_USED. Releases return
exactly the stored charge. The model is used where packets are admitted and
released in a known order.

``xon_due(s, c)`` gives the XON rule of the same section: no headroom charge
of the pair, and either no shared cell of the class or its shared cells plus
XON_OFFSET at most the threshold. Two optional arguments name the shared-pool
charges of the cycle before. A charge of any class voids the threshold term,
and one of class ``c`` the zero term.

The model also gives the source hold. A lossless first beat of ``n =
ceil(L/256)`` cells is held while none of MIN_CELLS less the reserve
occupancy, HDRM_CELLS less HDRM_USED and SHARED_CELLS less SHARED_USED,
each less the cells of the pending packets that may take that pool, is at
least ``n``. A lossy beat, a beat of a class with ENABLE clear and a beat
whose length is 0 or above the MTU register are never held. A packet whose
``n`` exceeds all three limits is held even with the pools empty, until a
limit is raised, the MTU register is lowered below its length or LOSSLESS or
ENABLE of its class is cleared.

End-of-test checks
==================

Every test ends by draining the block. The environment waits until the
sources are idle and every expected packet has left, or until the ports have
been quiet for 20,000 cycles, and then checks the items below against the
model's counts.

* ``FREE_CELLS`` equals ``CELLS``, ``SHARED_USED`` is zero, and every class's
  ``OCC_CELLS`` and ``HDRM_USED`` are zero.
* ``STATUS.FATAL`` is clear and every XOFF bit is low.
* Each class's PKTS_IN, BYTES_IN, PKTS_OUT, BYTES_OUT and DROPS match. CE_MARKS
  lies between the marks seen at the MAC and that figure plus the discarded
  ECN-capable packets. XOFF_EVENTS equals the model's count, or the rises seen
  at the ports where the model does not run.
* Each source's PKTS_IN, BYTES_IN, DROPS and ERR_DROPS match.
* ``ERR_COUNT[1]`` to ``ERR_COUNT[9]`` match.
* The bytes sent by every flow used in the test match.
* A conservation check of the cell audit with AUDIT_CTRL.IDLE set, started
  once the ports have been quiet for 1,100 cycles, completes with no fault:
  AUDIT_STATUS shows only CHECK_DONE, AUDIT_FREE equals ``CELLS``,
  AUDIT_OWNED and AUDIT_CHARGED are zero, AUDIT_COUNT is zero, AUDIT_CELL is
  not valid and IRQ_STATUS shows AUDIT_DONE but not AUDIT. Cell conservation
  is therefore checked at the end of every test. The check's AUDIT_DONE is
  cleared afterwards.

A run passes only if it makes at least one check, finds no error, trips no
assertion and ends before its cycle limit. It then prints ``PASS`` and exits
with status 0. Any error prints ``FAIL`` and exits with a non-zero status.

Port assertions
---------------

``tb_top`` carries the concurrent assertions below.

=================== ===============================================================
Assertion           Property
=================== ===============================================================
a_reset_outputs     from the second cycle of a reset, source TREADY, MAC TVALID,
                    PREADY and ``o_irq`` are low
a_mac_hold          MAC TVALID and payload are held while TREADY is low
a_mac_in_packet     MAC TVALID is high in the cycle after a beat that is not a
                    packet's last is taken
a_mac_known         MAC TVALID is never unknown out of reset
a_src_ready_known   source TREADY is never unknown out of reset
a_apb_known         PREADY is never unknown during a transfer
=================== ===============================================================

The reset tests add a check of their own in every cycle with ``i_rst_n`` low.
No source beat (TVALID and TREADY), MAC beat (TVALID and TREADY) or APB access
phase (PSEL, PENABLE and PREADY) may complete. To give the check something to
refuse, the test raises TVALID on every source, ``i_mac_tready`` and an APB
read in its access phase in each cycle of the reset. The source driver and
MAC model idle their ports in reset at the clock edge, so these requests are
placed 0.5 ns after each edge. ``reset`` checks from the second cycle of each
reset, as ``a_reset_outputs`` does, and ``reset_first_cycle`` checks the
first cycle as well, since the specification makes no exception for it.

Tests
=====

The tests are listed below with their build and what they check. The seeds
and cycle limits are in ``dv/tb/tests.list``. A test marked for both builds
runs at the reduced size under the name ``<test>_reduced``.

====================== ======== ===================================================================
Test                   Build    Checks
====================== ======== ===================================================================
smoke                  default  reset values, one packet at a time for lengths 1 to 9,216
latency                default  last ingress beat to first egress beat on an idle instance,
                                against the 48-cycle target
random                 both     a configuration drawn from the seed: 3 to 8 classes on distinct
                                priorities with random programs, reserves, alpha, ECN thresholds
                                and up to two lossless classes, 8 to 120 flows, random tiers and
                                weights, four sources at 15 to 60% load with gaps and lazy XOFF,
                                up to 50% MAC backpressure with long stalls, drops and CE marks by
                                rule, PKTS_OUT read under traffic
many_flows             both     2,000 flows (1,000 at the reduced size) over eight classes and
                                eight tiers, four rank programs, up to 80% load under the cell
                                window that the threshold always admits, no loss allowed
two_source             default  one flow alternating between two sources back to back under
                                backpressure, order kept
reset                  default  three resets at random points of the traffic. The second and third
                                start with a source and the MAC port in mid-frame and raise a
                                request on every port in every reset cycle, and from the second
                                cycle of each reset no transfer may complete. The third comes
                                during a flush and is followed by an ID read and a source beat
                                in the first cycle after reset, no beat accepted before
                                INIT_DONE, XOFF all ones during initialization, flush status
                                cleared, traffic again, then a flow table read and a flow
                                counter read in the first cycle after further resets, each
                                waiting for INIT_DONE
reset_first_cycle      default  four resets of 1 to 6 cycles in mid-frame with a request on every
                                port in every reset cycle, and no transfer in any of them, the
                                first cycle included, then traffic and the end-of-test checks
reset_one_cycle        default  power-up with random state and ``i_rst_n`` low at the first rising
                                edge only, with the RTL assertions on, then traffic and the
                                end-of-test checks. A second one-cycle reset comes at a random
                                point of further traffic with a source and the MAC port in
                                mid-frame, followed by traffic and the checks again. Every port
                                requests a transfer in both reset cycles. No assertion may fire,
                                no transfer may complete, ``o_src_tready``, ``o_mac_tvalid``,
                                ``o_apb_pready`` and ``o_irq`` must be low in each reset cycle, and
                                INIT_DONE must be set when TIME reads ``max(FLOWS, CELLS,
                                WHEEL_SLOTS) + 1`` after each reset
regs                   default  every register of the map addressed through ``sw/agt_regs.h``
                                (offsets, shifts and masks compared with the map first): reset
                                values and unused bits, refused writes to read-only registers and
                                counter words, all ones and both checkerboards on every read-write
                                register, FLOW_COUNT stored as FLOWS above it, refused CLASS_CFG
                                programs and priority clashes, refused CONST_VALUE writes with bit
                                31 set, refused INV_WEIGHT writes with any of bits 15:13 set,
                                refused ECC_INJECT arming and rearming, PACE_INTERVAL held
                                until the next FLOW_CFG write, partial strobes, unmapped addresses,
                                the W1C bits of IRQ_STATUS and AUDIT_STATUS, ``o_irq`` against
                                IRQ_ENABLE, AUDIT_CTRL.CHECK reading 0, FLUSH_CTRL and
                                FLOW_CFG.FLUSHING, FLUSH_CTRL refused while busy, counters after
                                traffic. The flow table and flow counters are sampled every 97th
                                flow and the last. MTU takes 0x3F00 for all ones, CONST_VALUE takes
                                each refused pattern again with bit 31 clear, INV_WEIGHT each with
                                bits 15:13 clear, and SHARED_CELLS is kept below CELLS
regs_mtu_max           default  MTU written at its field maximum (16,383 bytes, 64 cells) and
                                read back, then a lossy packet of that length sent
regs_shared_max        default  SHARED_CELLS written above CELLS (all ones, CELLS + 1 and
                                0x2AAA), each after a value below CELLS, and read back as CELLS
                                through the ``sw/agt_regs.h`` fields on an idle block, then CELLS
                                again and random traffic of two classes
errors                 default  codes 1 to 9 on every source among running traffic, code 5 with
                                a busy flush, ERR_COUNT and ERR_DROPS, no cell leaked
flow_range             reduced  flow ids against the default and a reduced FLOW_COUNT, a
                                FLOW_COUNT write above FLOWS, table indices out of range
headroom               default  headroom filled exactly with the class paused, then a jumbo
                                packet from another source, pools and XOFF against the model,
                                then a source held while no shared cell is free
lossless               default  two lossless classes and a lossy one under congestion with 50%
                                backpressure and lazy XOFF, no lossless drop
lossless_all           both     every class lossless with small reserves and headroom, 60%
                                backpressure with long stalls, sources held often, no drop
flush                  default  DRAIN and DISCARD in mid-traffic, DISCARD and DRAIN with the class
                                paused and code 5 for new packets, FLUSH_DONE interrupt, six more
                                flushes of random flows and modes under traffic, each round
                                drained before the next, no drop and the no-drop premise
admission              default  reserve, threshold, drops and CE marks predicted exactly for two
                                paused classes, registers against the model
apb                    default  reset values, read-only and unmapped addresses, partial strobes,
                                unused bits, refused CLASS_CFG writes, INV_WEIGHT writes of 0x2000,
                                0x4000, 0x8000, 0xFFFF and 0x1E000 refused with the tier unchanged
                                and 0xFFFF1FFF taken as 8,191, TIME, FLUSH_CTRL while busy
pause                  default  random pauses of four classes under load, two of them sharing a
                                priority with the ARRIVAL program, pause bound
shaper                 default  class maximum rates of 30 and 20 Gb/s and a port maximum of
                                60 Gb/s under overload, measured within 1%
pace                   default  two paced flows at 2,000 and 500 Mb/s, no departure earlier than
                                the pacing interval less one wheel slot, mean gap within 2%
reconfig               default  tier changes under traffic, VALID cleared with packets queued,
                                a class change after a DRAIN flush
throughput_*           default  egress rate with 2,000 flows and 200 Gb/s offered, for 64, 65,
                                129, 256, 1,518 and 9,216 bytes and the mixed profile, against
                                the 99.9% target
flush_on_mac           default  DRAIN and DISCARD of a flow while its 9,216-byte head packet is
                                held on the MAC port after 40 beats, then eight rounds that flush
                                at a random point of a jumbo head packet with the MAC running
                                under 20% backpressure and other flows on two sources. The frame
                                on the port is sent whole, DRAIN sends every packet, DISCARD sends
                                a head of the queue within the pause bound, FLUSH_DONE and its
                                interrupt, the pools back to idle after each flush
pause_budget           default  the MAC held 2 to 8 beats before the end of a head packet of 2,048
                                bytes or more while 64-byte, 9,216-byte and mid-size packets of
                                the flow wait, a round for each, so the chosen work reaches the
                                lead, then the class paused and the MAC released. The packets
                                sent after the pause, less the two largest, fit in the lead, and
                                the rest is sent after it
flush_in_fetch         default  DISCARD, DRAIN and DISCARD of a flow whose head packet of 1,280
                                bytes or more was chosen behind a long packet of a higher class
                                held on the MAC 2 to 8 beats before its end, with five more
                                packets of the flow queued. The chosen head packet is sent,
                                DISCARD frees the other five
ecc_regs               both     reset values of the error and audit registers, refused arming
                                writes for every memory at the build's code widths, a refused
                                rearm, a disarmed injection that flips nothing, an idle audit
                                with AUDIT_DONE, ``o_irq`` and the W1C of CHECK_DONE, audits
                                under traffic with backpressure
ecc_corr_<m>           both     a single-bit error in memory ``m`` (0 to 6) on a known word, then
                                a second one under traffic, and for memory 4 a third on a node
                                that the refill reads. Data and order of every packet,
                                ECC_CORR_COUNT, ECC_CORR_CAPT with the flipped bit as syndrome
                                and an address the trigger allows, IRQ_STATUS.ECC_CORR, ``o_irq``.
                                The reduced size runs memories 2, 3, 5 and 6
ecc_fatal_<m>          both     a double-bit error in memory ``m`` (0, 2 to 6): STATUS.FATAL,
                                sources held with XOFF all ones, MAC quiet, ECC_FATAL_COUNT,
                                ECC_FATAL_CAPT kept for ``4 x FLOWS`` cycles, no corrected error
                                counted, captured or signalled, the conservation check, then
                                reset, registers back to zero and traffic again. The reduced
                                size runs memories 2, 3, 5 and 6
ecc_link_abort         default  a double-bit error in a cell link in the middle of a 9,216-byte
                                packet: the frame aborted in the failing cell, the cells behind
                                it kept out of the free list and found by the audit, the fatal
                                state, reset and traffic again
ecc_after_fatal        default  a corrected flow record error captured before the fatal state,
                                then a corrected and an uncorrectable wheel slot error read a
                                wheel turn into it: the corrected count, capture and interrupt
                                bit unchanged, a W1C of the corrected capture kept until reset,
                                and the first uncorrectable capture kept
pools_*                default  a lossless class whose reserve, headroom and shared pool each hold
                                fewer than four MTU packets, or one of them exactly four, at MTUs
                                of 9,216 and 1,518 bytes, with two more cases at 9,216 bytes
                                (only the reserve at one MTU packet, a large headroom) and two
                                whose XON_OFFSET puts XON at the exact margin or at zero shared
                                occupancy: admission step by step against the model with the
                                class paused, the hold on each packet's own cells, the resume and
                                the cycle of every XON, then random traffic from reset with no
                                lossless loss and no stall
xon_under_charges      default  lossless class 2 with shared cells in use and XOFF set, drained at
                                50 Gb/s while 64-byte lossy packets are charged to the shared pool
                                in every cycle: XOFF of every pair in every cycle against the XON
                                rule, held until class 2 holds no shared cell, charges in 100% of
                                the cycles from the threshold test to zero, every class 2 packet
                                sent intact. ``xon_under_charges_gap`` leaves one cycle in 128
                                without a charge and needs XON at the first such cycle that the
                                rule allows
pools_over_promise     reduced  reserves, headroom and SHARED_CELLS that promise more than seven
                                times CELLS. With every class paused and full load on four
                                sources, every source held with no cell free, FREE_CELLS, the
                                audit and each OCC_CELLS against the scoreboard, nothing sent.
                                Then every source moving again within a bound, traffic under
                                backpressure with the lossy classes paused once, a bounded
                                drain and every packet sent
hold_no_shared         default  lossless class 2 with a reserve and a headroom of 16 cells and a
                                shared pool of 200, the MAC stopped. Lossy packets leave 1 to 35
                                shared cells free, then sources 0 to 2 send 30 class 2 packets
                                each, every one longer than the free cells of each pool. All
                                three held with TREADY low and nothing of class 2 admitted, again
                                once a lossy class takes the last shared cell, a further lossy
                                packet dropped, and every class 2 packet sent once the MAC runs
hold_tiny_pools_short  default  lossless class 2 with a reserve of 20, a headroom of 24 and a
                                shared pool of 30 cells, each under the 36 cells of a 9,216-byte
                                packet. MTU is lowered to 7,680 bytes (30 cells) before the pools
                                are written, so that no write is refused. Then 1,200 packets of 1
                                to 1,518 bytes (80% class 2, the rest lossy) on all four sources
                                at 70% load, lazy XOFF on two and 30% MAC backpressure. Every
                                packet sent, none dropped, no source without a beat for 20,000
                                cycles while it has packets
hold_tiny_pools_mtu    default  the same pools at an MTU of 9,216 bytes. Writes of CLASS_CFG
                                (ENABLE and LOSSLESS), MIN_CELLS, HDRM_CELLS, SHARED_CELLS
                                (lowering) and MTU (raising) that leave class 2 enabled and
                                lossless with no pool of ceil(MTU/256) cells end in PSLVERR and
                                read back unchanged. The same writes are accepted once another
                                pool holds the packet or ENABLE is clear, and each register is
                                read back. Then MTU packets of class 2 with a lossy one behind
                                each, on all four sources, through the 36-cell shared pool. In
                                the first round class 2 is paused at the MAC, BUSY reads 1, and
                                a CLASS_CFG write with a new PRIO is refused, then accepted once
                                BUSY reads 0. Every packet sent, none dropped
hold_disabled_lossless default  class 0 enabled lossless with a reserve of 36 cells beside lossy
                                class 1, then class 0 disabled with LOSSLESS left set and its
                                reserve and SHARED_CELLS written 0 and 20, every write accepted.
                                Source 0 sends a 9,216-byte packet of class 0 and four 100-byte
                                packets of class 1. The class 0 packet is taken whole and dropped
                                with error 3, and ERR_COUNT[3] and the source's ERR_DROPS read 1
                                once the class 1 packets are sent. FREE_CELLS, SHARED_USED and the
                                class 0 OCC_CELLS and HDRM_USED read idle while it arrives, XOFF of
                                class 0 stays low, and the class 1 packets are sent within 400
                                cycles. Their 152 source beats at one per cycle, the 48-cycle
                                latency target and four frames at line rate come to about 220
                                cycles. At the end ERR_COUNT[1] to [9] add up to 1, and the source
                                counts 4 packets in and no drop
xon_empty_pool         default  lossless class 0 paused, one-cell packets from source 0 until its
                                XOFF rises, which must be on the packet the pool rules give, and
                                one more. OCC_CELLS, HDRM_USED and SHARED_USED then read the
                                charges of the pool rules, and XOFF must stay high while the class
                                is paused. The pause is then lifted, every packet is sent, XOFF
                                must fall within 150 cycles of the last MAC beat of the class and
                                not while more than the lead and three packets of class 0 (32
                                beats) are unsent, the three pool registers read 0, and eight more
                                packets of class 0 must leave within 2,000 cycles. XOFF_EVENTS of
                                class 0 reads 1. Three settings run from reset: a reserve of 40
                                cells with SHARED_CELLS 0 and XON_OFFSET 1, SHARED_CELLS 136 and
                                ALPHA_SHIFT 3 with XON_OFFSET 60, and the same pool with XON_OFFSET
                                17, which equals the threshold of the empty shared pool. The
                                headroom is 100 cells
class_cfg_traffic      default  CLASS_CFG of every class written at random cycles under traffic on
                                five classes with tag and time-based programs, with new PRIO,
                                RANK and ALPHA_SHIFT, clashes of priority, programs above 4,
                                pauses and the firmware sequence for a new PRIO. PSLVERR against
                                the outcome the ports predict and against the read-back, BUSY,
                                no loss under the cell window, the PIFO order assertion
sched2_weight_change   default  three flows and a fourth, B, backlogged in one FINISH_TAG list with
                                1,024 to 1,518-byte packets. B is moved by FLOW_CFG to a tier of
                                its own with four times the weight, and that tier's INV_WEIGHT is
                                then rewritten to half the weight of the others, both while B's
                                packets wait. Each flow's share of the packets in each phase
                                against its weight, within its share of 588 cycles of the line and
                                one packet per flow at each end of the window. Three packets of
                                the others between two of B in the list, and exactly six once
                                the tags computed before the rewrite have left. No loss, in order
sched2_shaper_change   default  a class at its maximum rate above a class without a shaper above a
                                class at its minimum rate, all backlogged with 64 to 1,518 bytes
                                under an MTU of 1,518, so that the maximum bucket of 4,096 bytes
                                leaves the hold of Section 6.5 of the specification.
                                MAX_RATE and MIN_RATE are each rewritten up and down under the
                                backlog. Wire bytes of both shaped classes in the window after each
                                write and in the measured one against the rate, within the burst,
                                the frames a bucket may go below zero and the decided work at each
                                end of the window. The line full in every measured window, no loss
sched2_pace_pause      default  eight flows paced at 2 Gb/s in a PACING class beside unpaced IMIX
                                at 55% of the line, the paced class paused for 4,000 to 10,000
                                cycles and released under load. At most the lead and two packets
                                of the paused class after the pause, none from 512 cycles after it
                                to the release, a resume within 1,200 cycles, pacing before the
                                pause and from 3,000 cycles after the release against the 99%
                                target, no paced packet more than 256 cycles early, the tier rules
                                of the scheduling model, no loss
sched3_const_turns     reduced  three CONSTANT classes of one priority and one CONST_VALUE, twelve
                                lists of three flows, the twelve made non-empty in one burst of
                                64-byte packets, once with the classes paused and once running,
                                then kept backlogged with 512 to 1,518 bytes. Strict turns over
                                24,000 cycles from the release, or under traffic from the top-up
                                after which the sources have taken every packet sent (within
                                20,000 cycles of the burst): at most 11 departures of the other
                                lists before, between and after the services of each list, counts
                                within one of each other, at least 20 services per list. Every list
                                served within 2,000 cycles of the burst under traffic, the tier
                                rules of the scheduling model, no loss, in order
sched3_const_write     reduced  the same twelve lists with class A on a CONST_VALUE that precedes
                                that of the other two. Only A's four lists served, in turns, for
                                8,000 cycles, then A's CONST_VALUE written with the others' value
                                under backlog. At most 32 packets of A after the write before the
                                first of the others, then strict turns over all twelve lists as in
                                ``sched3_const_turns``, no loss, in order
sched3_wait_bound      both     every class on CONSTANT at one priority: B (value 7) with one list,
                                C (8) with three lists of 16 flows, D (10) and five later classes
                                (12 to 16) with a list in every tier, all 64-byte packets and a MAC
                                that takes a beat every cycle. C is loaded while paused and
                                released, the later classes and then D become non-empty in one
                                burst, and B behind them. The tier rules of the scheduling model
                                with the bound of ``LISTS - 1`` slots on passing over a waiting
                                list, at least one decision at which more than four lists must
                                have waited, C still sending 1,000 cycles past the bound after B
                                arrives, no loss, in order. ``sched3_wait_bound_reduced`` runs it
                                at the reduced size
sched3_prog_round      reduced  class 3 runs START_TAG, then FINISH_TAG, ARRIVAL, CONSTANT and
                                PACING in turn with START_TAG again after each, between a shaped
                                class above and a backlogged class below. Each phase loads four
                                lists behind a pause. Writes of another program with ENABLE set
                                and clear end in PSLVERR while the backlog waits, CLASS_CFG reads
                                back unchanged with BUSY set. The firmware sequence then changes
                                the program, a packet sent while ENABLE is clear is dropped with
                                error 3, and the next load follows the accepted write at once. The
                                departure order of every tag and CONSTANT phase equals the ideal
                                tiered order from the V and F_prev that the earlier phases left,
                                the tier rules of the scheduling model hold over the whole record
                                with each program from its write on, no loss, in order
sched3_prog_finish     reduced  the same steps with FINISH_TAG and START_TAG in turn over lists of
                                inverse weights 16 to 256, so that each change finds records both
                                ahead of V and behind it
sched3_prog_stalled    default  class 3 under ARRIVAL, later CONSTANT, shaped to 10 to 15 Gb/s with
                                3 to 7 packets of 8,192 to 9,216 bytes in each of four flows of
                                inverse weight 8,191, so that V stands still while the backlog
                                leaves slowly. Writes of the next program are refused under the
                                backlog with ENABLE set and clear, ENABLE is cleared under it, and
                                the change to START_TAG, later FINISH_TAG, is made once the class
                                is idle. The four flows and two fresh ones then leave in the ideal
                                order, which holds each record one span ahead of V, the tier rules
                                hold, no loss, in order
sched3_prog_race       reduced  a write of START_TAG to the idle ARRIVAL class in 14 rounds, from
                                80 cycles before a packet of flow P to 600 cycles after it. A write
                                done before P's last beat is accepted. After an accepted write P
                                is ranked under START_TAG and the round leaves in the ideal order,
                                P's packet behind the lower tags of flows Q1 and Q2. After a
                                refused one P's packet leaves first, as under ARRIVAL. Both
                                outcomes and an acceptance during P's arrival are reached, the
                                class goes back to ARRIVAL while idle, the tier rules hold, no loss
sched_tag_spread       default  FINISH_TAG class 2 at an MTU of 16,383 bytes. Writes of 0xFFFF and
                                0xC000 to two tiers end in PSLVERR and leave them unchanged, and the
                                tiers then take 8,191, 6,144 and 1. Flow H at 8,191 queues eight
                                packets of MTU size behind a pause and is released at the line
                                rate, and eight flows at 1 send four 1-byte packets each 100 to
                                300 cycles after the first MAC beat. Tag ranges from the port
                                events, each light packet behind no more heavy packets of later
                                finish tags, started after its listing, than there are heavy flows,
                                the tier rules of the scheduling model, no loss, in order.
                                ``sched_tag_spread_two`` adds a second heavy flow at 6,144
sched_tag_range_random default  INV_WEIGHT writes of 0xFFFF, 0xC000 and 0x8000 refused, then tiers
                                of 8,191, 6,144, 4,096 and 1 with three flows each in FINISH_TAG
                                class 2 beside four flows of START_TAG class 0, both lossy. Sources
                                kept four packets deep with MTU, random, 1 to 128-byte and up to
                                1,518-byte packets for 40,000 cycles while the MAC stops and starts
                                and class 2 is paused at random. The tier rules of the scheduling
                                model over both classes, no span of 30,000 cycles without a MAC
                                beat while eligible work waits and the MAC runs, every drop against
                                the admission rule, no loss of an admitted packet
sched_flush_chain      default  a flow at INV_WEIGHT 8,191 DISCARD-flushed with one packet of 16,383
                                bytes in each of 16 rounds of an idle FINISH_TAG class and 17 of
                                an idle START_TAG class, then probed with one more packet beside
                                eight 1-byte packets of light flows at weight 1. Each flush waits
                                for the pause and frees its packet, no packet of the class starts
                                before the probe, every light packet leaves before the probe under
                                the start tag limit, and the tier rules of the scheduling model
                                hold with an empty decision for each flushed head
const_share_*          default  class 0 on START_TAG at PRIO 0 and CONSTANT classes at PRIO 2 with
                                CONST_VALUE 0, 0x60000000 and 0xC0000000 (``const_share_3``), 0 and
                                0x80000000 (``const_share_2``) or 0 and 0x7FFFFFFF
                                (``const_share_max``). The writes with bit 31 set end in PSLVERR
                                and read back unchanged, once over the 0 of reset and once over a
                                value with bits 30:0 inverted, after which the class is set to 0
                                again. Random traffic on eight flows a class for 15,000 cycles with
                                random pauses, each class within its reserve. Then every class
                                paused and given one more packet on each flow, each class with a
                                backlog, every class released with the MAC ready in every cycle,
                                and every queued packet sent within 48 cycles plus its beats and
                                two cycles per packet. Tier rules of the scheduling model, no loss,
                                in order
back_to_back_<length>  default  one class with 32 flows on two lists, up to 2,000 packets of 65,
                                257, 512, 1,024, 1,518 or 9,216 bytes (at most 4,000 cells)
                                queued behind a pause, released with ``i_mac_tready`` high in every
                                cycle. ``o_mac_tvalid`` high in every cycle from the first beat to
                                the last, no loss. ``back_to_back_one_flow_<length>`` queues the same
                                packets on a single flow
mac_gap                both     sent packets, flush discards and drops of errors 7 to 9 at the
                                release port together. Each of three rounds queues 2,400 packets
                                of class 0 (400 at the reduced size) on 64 flows of one list (32)
                                behind a pause, and one flow of class 1 with 1,200 one-cell packets
                                (160) behind a pause of its own. Class 0 is released with
                                ``i_mac_tready`` high in every cycle, a DISCARD flush of the class 1
                                flow starts while class 1 stays paused, and the four sources send
                                packets of class 2 with errors 7 to 9 until the backlog is gone.
                                Round 0 mixes one to four beats at random, 70% of one beat. Round
                                1 alternates one turn of the flows in three and four beats with
                                one turn in one beat. Round 2 repeats a frame of 20 to 32 beats,
                                20 one-beat packets and one of two to four beats, so that one-beat
                                frames chosen behind the long frame leave back to back.
                                ``o_mac_tvalid`` high in every cycle from a frame's first beat to
                                its last, no loss, in order. The error drops (ERR_COUNT[7] to
                                ERR_COUNT[9]) and flush discards (OCC_CELLS of class 1) between two
                                reads within each run must reach one for every two packets sent,
                                and at least 20 bursts (5 at the reduced size) of 16 or more
                                one-beat frames in consecutive cycles must occur, the length in
                                which sent packets gain the 8 entries of the egress release queue
                                against one other source
====================== ======== ===================================================================

The cover points of the tests are listed below. Each is reached by the named
test, which checks it with an exact check or a rule check.

======================================================== =================================
Cover point                                              Test
======================================================== =================================
every length class: 1, 63, 64, 65, 256, 257, MTU         smoke, random
packet interleave of four sources                        random, many_flows
one flow over several sources                            random, two_source
backpressure with a frame in flight                      random, two_source
congestion drop of a lossy class                         random, admission
CE mark                                                  random, admission
XOFF rise and XON, lazy source                           random, lossless
headroom exactly full, jumbo from another source         headroom
lossless packet beyond the threshold                     headroom
lossless source held with no free shared cell            hold_no_shared
lossless pools under four MTU packets, held and resumed  pools_*
XON at shared cells plus XON_OFFSET equal to threshold   pools_xon_margin_jumbo
XON by zero shared occupancy alone                       pools_xon_zero_1518
XON held by a shared-pool charge in every cycle          xon_under_charges
XON in the first cycle after one without a charge        xon_under_charges_gap
pools over CELLS, every source waiting for a free cell   pools_over_promise
lossless pools each under one MTU packet                 hold_tiny_pools_short
pool or MTU write refused for a lossless class           hold_tiny_pools_mtu
new PRIO refused while the class is busy                 hold_tiny_pools_mtu, class_cfg_traffic
CLASS_CFG write under traffic, any cycle                 class_cfg_traffic
priority clash with a class in use, under traffic        class_cfg_traffic
rank program changed in every direction under load       sched3_prog_round, sched3_prog_finish
program write refused under a long backlog, V standing   sched3_prog_stalled
program write against the ranking of a flow              sched3_prog_race
more than four lists waiting, an earlier key behind them sched3_wait_bound
every error code 1 to 9 on every source                  errors
reset in mid-frame on source and MAC ports               reset, reset_first_cycle
transfer requested on every port in every reset cycle    reset, reset_first_cycle
access and beat in the first cycle after reset           reset
flow table access waiting for INIT_DONE                  reset
reset while a flush is busy                              reset_in_flush
flush DRAIN and DISCARD, running and paused              flush
flush with the head packet on the MAC port               flush_on_mac
flush with the head packet chosen but not yet sent       flush_in_fetch
new packet of a flushing flow                            errors, flush
FLUSH_CTRL while busy                                    apb
refused CLASS_CFG                                        apb, regs
refused INV_WEIGHT with any of bits 15:13 set            apb, regs, sched_tag_spread,
                                                         sched_tag_range_random
one-byte packets against MTU packets at INV_WEIGHT 8,191 sched_tag_spread, sched_tag_spread_two
FINISH_TAG and START_TAG classes under MAC stops         sched_tag_range_random
start tag limit after chains of flushed heads            sched_flush_chain
every register through the C header                      regs
flow id at FLOW_COUNT and at FLOWS                       flow_range
MTU change between packets                               errors
pause of the class at the PIFO head                      pause
pause with the chosen work at the lead                   pause_budget
blocked class sharing a priority with a time program     pause
reset during a flush                                     reset_in_flush
FLOW_CFG write with packets queued                       reconfig
class and port maximum rate                              shaper
paced flow                                               pace
single-bit error in each SECDED memory                   ecc_corr_<m>
double-bit error in each SECDED memory, fatal state      ecc_fatal_<m>, ecc_link_abort
frame aborted on an uncorrectable cell link              ecc_link_abort
errors reported in the fatal state                       ecc_fatal_<m>, ecc_after_fatal
code widths of the reduced size                          ecc_regs, ecc_corr_<m>, ecc_fatal_<m>
conservation check under traffic and idle                ecc_regs, ecc_fatal_<m>, ecc_link_abort
======================================================== =================================

Corner cases of the requirements
--------------------------------

Each corner case named in the requirements is driven by one top-level test,
listed below with what it checks.

====================== ================= ==========================================================
Corner case            Test              Stimulus and checks
====================== ================= ==========================================================
late-activating flow   sched_late_flow   Flows 1 to 3 wait in one tier of class 0, shaped to 10% of
                                         the line, with six packets of 1,344 to 1,518 bytes each.
                                         Flow 4 sends once, 100 to 200 cycles after the second
                                         packet has started on the wire. The first seven decisions
                                         must go to flows 1, 2, 3, 1, 2, 4 and 3, flow 4 must leave
                                         within two places of its place in exact WFQ on a link of
                                         10% of the line, and the record must keep the tier rules
                                         of the scheduling model.
tag wraparound         sched_wrap        Four flows on tier weights 4,095 and 8,191 send rounds of
                                         90 packets of 7,168 to 9,216 bytes, each round loaded
                                         behind a pause and drained before the next, until V has
                                         passed 2^32 (four or five rounds). A fifth flow sends once
                                         at the start and again when V lies between 2^31 and 2^32
                                         past its F_prev, with 30 or more decisions of its round
                                         still to come. Every round must leave in the ideal order
                                         from the V and F_prev of the round before, at most three
                                         packets may start ahead of the fifth flow once it has
                                         arrived, and the tier rules must hold.
flows that empty and   sched_fairness\_  128 flows of one lossy FINISH_TAG class on 32 p-median
come back              <shape>_bursty,   tiers send bursts of 1 to 24 packets of 1,024 bytes, at
                       sched_fairness\_  most three queued, and go idle for up to 30,000 cycles
                       narrow_bursty,    after half the bursts, until 1,300 packets have left. The
                       sched_fairness\_  ``_64`` tests send 64-byte packets, idle for up to 3,000
                       <shape>_bursty_64 cycles, until 6,000 have left. At least 99.9% of packets
                                         must start within 588 cycles of their start in exact WFQ,
                                         and the tier rules must hold. Ten of the thirteen tests
                                         miss the target (Agouti-TM Scheduling Verification,
                                         Section "Fairness") and are known failures.
pause of the class at  sched_pause       Class 1 (PRIO 6) holds 480 packets of 1,024 bytes and
the PIFO head                            class 0 (PRIO 2) is offered the line rate. Class 1 is
                                         paused for 8,000 cycles. Its beats started during the
                                         pause must be at most the lead of 20 beats plus two of
                                         its largest packets (52 beats), class 0 must fill the
                                         line during the pause, class 1 must resume within 1,200
                                         cycles of the release and no class 0 packet may start
                                         while class 1 is backlogged after it.
flush mid-dequeue      flush_on_mac,     A DRAIN and a DISCARD flush while the flow's head packet
                       flush_in_fetch    is on the MAC port, held there and running, and while the
                                         head packet is chosen but not yet on the port. The chosen
                                         packets must be sent whole and in order, a DISCARD with
                                         the MAC held must send a head of the queue within the pause
                                         bound and free the rest, a DRAIN must send every packet,
                                         STATUS.FLUSH_DONE, IRQ_STATUS.FLUSH_DONE and ``o_irq`` must
                                         be set, and FREE_CELLS, SHARED_USED and every OCC_CELLS and
                                         HDRM_USED must return to their idle values after each
                                         flush. The counters are checked at the end.
jumbo with headroom    headroom          Lossless class 2 is paused and takes 9,216-byte packets
exactly full                             from source 0 until the model's headroom is exactly full.
                                         A 9,216-byte packet then comes from source 1. OCC_CELLS,
                                         HDRM_USED, SHARED_USED and XOFF must match the admission
                                         model before and after it, and nothing may be dropped.
                                         With SHARED_CELLS then cut so that no shared cell is free,
                                         a further jumbo packet from source 2 must be held at its
                                         first beat and sent once the class is released.
====================== ================= ==========================================================

In ``flush_on_mac`` and ``flush_in_fetch`` the MAC holds ``i_mac_tready`` low
for 600 cycles before the flush and 1,000 cycles after it, so the chosen work
is fixed when the flush arrives and no decision can follow it. In
``flush_in_fetch`` the held packet has 2 to 8 beats left, which is below the
lead of Section 4 of the Interface Specification (20 beats). One more
decision is therefore made, and because the head packet has 20 beats or more
it spends the lead. The test expects that decision to be the flow's head
packet and to see it sent.

The ``sched3_prog`` tests change the program of class 3 only when the
Interface Specification lets the write through (Section "Eligibility and order
of choice") and check the refusal otherwise. A change keeps ``V`` and every
``F_prev``, so each order check starts the ideal tiered order from the values
that the phases before it left (``ideal_order()`` with its carry argument).
Under ARRIVAL, PACING and CONSTANT the start tag is ``V`` itself, so the order
after a change back to a tag program does not depend on how many packets left
in between. The ideal order is exact here because every list of class 3 holds
two flows with equal records, its packets have 20 beats or more and classes 1
and 5 keep the wire busy, so a continuation is listed again before the next
decision. ARRIVAL and PACING phases are left to the rule check, because the
block ranks by the merge cycle, which the ports show only to within 48 cycles.
The rule check is replayed with each accepted program from the cycle of its
write. A cleared maximum rate of class 3 is replayed ``lead_max`` plus
``rate_lag`` cycles after its write, because the model keeps no cycles for a
maximum rate.

An accepted CLASS_CFG write takes effect in the next cycle, and a flow whose
program is read after it is ranked under the new one. Every load of
``sched3_prog_round`` and ``sched3_prog_finish`` therefore follows the
accepted write at once and is checked from its first packet, with no time to
settle. ``sched3_prog_race`` checks the same bound at its edge, where the
write meets the ranking of P's packet.

Seeds of the directed tests
---------------------------

The directed tests below were written to create one situation each. Seed 1
runs the hand-written stimulus of each test, with the flows, lengths and
delays that it had before any of it was drawn, and draws nothing. Every other
seed draws what the situation leaves free, so seed 2 of ``dv/tb/tests.list``
runs stimulus of its own. Each test keeps its checks on every seed. The
ranges were chosen from the specification so that every seed reaches the
situation. The drawn seeds ran at the top level in the ``.ci/run`` of
3592976 (Section "Results") and passed, except those of the earlier
``sched_tag_spread``, which failed on rank as seed 1 did. The drawn seeds of
``sched_wrap``, ``sched_flush_chain``, ``sched_tag_spread`` and
``sched_tag_spread_two`` ran again in the ``.ci/run`` on 0b607f8 and passed.
``sched_tie_finish`` shares the tie scenario and runs only seed 1, so it runs
the hand-written stimulus.

The stimulus of seed 1 is listed below.

==================== =============================================================================
Test                 Seed 1
==================== =============================================================================
case_2               flows 300 to 303, delays of 0, 16, 64 and 256 cycles in that order, two
                     flushed packets of 1,500 bytes, new packets of 64 and 1,500 bytes, class 3
                     paused for 3,000 cycles
case_3               X, Y, U1, U2, R1, R2, W1 and W2 as flows 500 to 507, 1,500-byte packets, a
                     warm-up of 4,000 cycles
flush_in_fetch       flow 400 in tier 2 on source 0, flow 401 in tier 0 on source 2 with a
                     9,216-byte packet held 4 beats before its end, a queue of 9,216 down to
                     8,896 bytes in steps of 64
pause_budget         flow 700 in tier 0 on source 0, a 9,216-byte head held 4 beats before its
                     end, rounds of 64, 9,216 and 1,518 bytes in that order with backlogs of 300,
                     20 and 60, waits of 600 cycles before the pause and 200 after it
sched_late_flow      flows 1 to 4, 1,518-byte packets, the join 200 cycles after the second start
sched_wrap           flows 5 and 8 in tier 1, 6 and 9 in tier 0 and 7 in tier 2, 9,216-byte
                     packets, each round sent at once
sched_tie_start,     tiers 0 to 3, flows 20 to 27, PRIO 3, 512-byte packets, CONST_VALUE
sched_tie_constant   0x12345, the two flows of a list sent together and 64 cycles between lists
sched2_weight_change flows 40 to 42 and 43 (B), tiers 0 and 1, 1,024-byte packets
sched2_shaper_change flows 300 to 331, maximum rates 30, 50 and 20 Gb/s, minimum rates 20, 10 and
                     30 Gb/s
sched2_pace_pause    paced flows 700 to 707, unpaced flows 800 to 815, a pause of 8,000 cycles
sched3_const_turns   classes 0 to 2 at PRIO 4, CONST_VALUE 0x5A5A, flows 100 to 135 (list ``k``
                     holds flows ``100 + 3k`` to ``102 + 3k``), the lists made non-empty from
                     list 11 down to list 0
sched3_const_write   classes 0 (A), 1 and 2 at PRIO 4, CONST_VALUE 0x1000 for A and 0x2000 for the
                     others, flows 100 to 135 as in ``sched3_const_turns``
sched3_wait_bound    class ``k`` with CONST_VALUE 7, 8, 10, 12, 13, 14, 15 and 16 for ``k`` = 0 to 7
                     at PRIO 4, B flow 90 in tier 0, C flows 100 to 147 in tiers 0 to 2, the
                     other flows from 200 up in class and tier order, the burst from class 3 to
                     class 7 and class 2 (D) last, each in tier order
sched3_prog_round    FINISH_TAG, ARRIVAL, CONSTANT and PACING in that order, flows 40 to 47 in
                     pairs in tiers 0 to 3 (inverse weights 64, 128, 256 and 64), lengths of
                     1,344, 1,536, 2,048 and 1,280 bytes by list, 2 + (3 x phase + 2 x list)
                     mod 5 packets a flow
sched3_prog_finish   the flows, tiers, lengths and counts of sched3_prog_round, inverse weights
                     16, 64, 256 and 64
sched3_prog_stalled  X flows 60 to 63 in tiers 0 and 1 with 3, 5, 4 and 6 packets of 9,216
                     bytes, Y flows 64 and 65 in tier 2 with 4,096 bytes, 10 Gb/s
sched3_prog_race     P flow 103 in tier 1 (inverse weight 160), Q flows 40 and 41 in tier 0
                     (64), writes started 80 cycles before P's packet, 600 after it, and from 30
                     before to 102 after in steps of 12
sched_flush_chain    the FINISH_TAG phase on class 1 (PRIO 3) with X as flow 800 and the light
                     flows 801 to 808, the START_TAG phase on class 2 (PRIO 5) with flows 900
                     to 908, X in tier 0 and the light flows in tier 1
sched_tag_spread     H as flow 700, the light flows 710 to 717, the light packets 100 cycles
                     after the first MAC beat
sched_tag_spread_two as sched_tag_spread, with flow 701 as the second heavy flow
==================== =============================================================================

The ranges that the other seeds draw from are listed below.

==================== ================================================ ==========================================
Test                 Drawn from the seed                              Situation that every seed must reach
==================== ================================================ ==========================================
case_2               the four flows and so their sources, the four    a DISCARD flush of a flow in a paused
                     delays from the flush to the new packets (none,  class busy until the pause ends, then the
                     1 to 32, 33 to 128 and 129 to 400 cycles) and    flow in a new, paused class with packets
                     their order, one to three flushed packets of 64  that must wait for its release
                     to 9,216 bytes, the new packets' lengths (64 to
                     1,518 bytes, but 64 bytes for the first packet
                     of the flow without a delay), the pause of
                     class 3 (2,000 to 4,000 cycles)
case_3               the eight flows, with R1, R2, W1 and W2 on four  X's second packet behind 1,020 to 1,024
                     different sources, U1 and U2 on those of W1      light packets, Y right after it, W1 and
                     and W2, X and Y on any, one length of 1,400 to   W2 sharing the line with R1 and R2
                     1,518 bytes, the warm-up (3,000 to 5,000
                     cycles)
flush_in_fetch       the two flows, their tiers and sources, the      the flow's head packet chosen and waiting
                     beats left on the held MAC (2 to 8), the held    in the egress fetch with the lead spent
                     packet (2,048 to 9,216 bytes), the head packet   when the flush comes
                     (1,280 to 9,216) and the five behind it (64 to
                     9,216)
pause_budget         the flow, its tier, the order of the three       the chosen work at the lead when the
                     rounds, per round the source, the head packet    pause rises, with one-beat, jumbo and
                     (2,048 to 9,216 bytes), the beats left on the    mid-size packets
                     held MAC (2 to 8), the backlog and the waits
                     before and after the pause, and the mid-size
                     length (65 to 4,096 bytes)
sched_late_flow      the four flows, one length of 1,344 to 1,518     flow 4 joining the list between the second
                     bytes, the join 100 to 200 cycles after the      and third decisions of the shaped class
                     second start
sched_wrap           the five flows, the three tiers, the order in    V carried across 2^32 and the fifth flow
                     which the four backlog flows first arrive in     back while V is 2^31 to 2^32 past its
                     each round, one length of 7,168 to 9,216 bytes   F_prev
sched_tie_start,     the four tiers, the eight flows, PRIO, one       four lists of equal ranks made non-empty
sched_tie_constant   length of 512 to 1,518 bytes, CONST_VALUE, the   from the highest tier down, each flow
                     gaps between the first packets (64 to 256        listed before the next arrives
                     cycles)
sched2_weight_change the four flows on four sources, the two tiers,   B alone in its list with packets queued
                     one length of 1,024 to 1,518 bytes               at each rewrite
sched2_shaper_change the flows, each maximum rate (10 to 50 Gb/s)     each rate rewritten while all three
                     and minimum rate (10 to 30 Gb/s) in steps of 10, classes are backlogged
                     each different from the one before
sched2_pace_pause    the first flow of each group, the pause (4,000   a backlog of the paced class due during
                     to 10,000 cycles)                                the pause
sched3_const_turns   the three classes, PRIO, CONST_VALUE, the 36     twelve lists of one key made non-empty
                     flows (4 to FLOWS - 1) and the order in which    by 12 one-beat packets sent back to back,
                     the lists are made non-empty                     paused and running
sched3_const_write   the three classes, PRIO, the value of the        class A ahead of the others on value,
                     others (1 to 2^31 - 1), A's value below it, the  then all twelve lists on one key
                     36 flows
sched3_wait_bound    the class of each value, PRIO, a base added to   a queue beyond the four ahead of B while
                     every value (0 to 2^31 - 17, so every value      C is chosen in every slot
                     stays below 2^31), the flows (4 to FLOWS - 1),
                     the tiers of B and C, the order within each
                     class of the burst
sched3_prog_round    the order of the other programs, the flows, the  every change made after a backlog behind
                     tier of each list, inverse weights (16 to 256),  a pause, a fourth list with no record
                     per phase the length of each list (1,280 to      from the second phase
                     2,048 bytes) and its count (2 to 6)
sched3_prog_finish   as sched3_prog_round                             as sched3_prog_round
sched3_prog_stalled  the six flows, the three tiers, the X length     X packets leaving at the shaped rate
                     (8,192 to 9,216 bytes), the Y length (2,048 to   with five or more queued at the
                     4,096 bytes), the packets per X flow (3 to 7),   refusals, and X records one span ahead
                     the rate (10 to 15 Gb/s)                         of V at each tag phase
sched3_prog_race     P on source 3, Q1 and Q2, the two tiers, Q's     writes before P's packet, during its
                     inverse weight (16 to 128) and P's (more than    arrival and long after it
                     two and less than five times it), one shift of 0
                     to 11 cycles for the offsets from 30 to 102
sched_flush_chain    the two classes, their PRIOs, the 18 flows (100  X's F_prev carried to the start tag limit
                     to 4,000) and the two tiers, X in the lower      by flushed heads in an idle class, in
                                                                      both phases
sched_tag_spread     the delay of the light packets (100 to 300       light packets listed while a heavy packet
                     cycles)                                          of a later finish tag waits
sched_tag_spread_two as sched_tag_spread                              as sched_tag_spread
==================== ================================================ ==========================================

The sources follow from the flow ids in the scheduling tests (flow modulo 4).
In ``case_3`` W1 and W2 are kept off the sources of R1 and R2, because their
128 packets would otherwise queue ahead of the top-ups of R1 and R2 and empty
list R. U1 and U2 share the sources of W1 and W2, as on seed 1. The lengths of
``case_3`` keep 22 beats or more per packet, so the lead holds one decided
packet, as it did at 1,500 bytes, on which the limit of four for the run of W1
and W2 rests. On the drawn seeds of ``sched_wrap`` and the tie tests each
first packet has arrived before the next is sent, so a list holds its flows in
arrival order, which the ideal order assumes, whatever sources the flows use.
Seed 1 sends as the hand-written tests did.

In ``case_2`` the first new packet of the flow without a delay is 64 bytes on
every seed. Its one beat is merged right after flush done, so it activates
the flow at once (Interface Specification, Sections 6.1 and 7.7). A drawn
length of up to 1,518 bytes would be merged up to 24 cycles later, inside the
range of the delay of 1 to 32 cycles, so the case without a delay would be
lost on most seeds.

Memory errors
-------------

Each memory error test arms ECC_INJECT on an idle block and then makes its
memory write once, so that the flips land on a known word. The triggers are
listed below.

=== ============ ================================================ =====================
MEM Memory       Trigger                                          Expected capture ADDR
=== ============ ================================================ =====================
0   free list    the next cell returned, then traffic of          cells returned since
                 ``CELLS`` + 512 cells until the slot is read     INIT_DONE, mod CELLS
1   cell link    a 2,000-byte packet                              below CELLS
2   flow record  a packet of flow 600 with class 0 paused         600
3   packet next  two packets of flow 600 with class 0 paused      below CELLS
4   tier node    flows 600 and 601 of one tier activated in turn  600
                 with class 0 paused
5   wheel node   eight flows paced at 100 Mb/s send two 64-byte   610 to 617
                 packets each, so some are filed behind another
6   wheel slot   the next slot cleared, read again one turn       below 4,096
                 later (1,048,576 cycles)
=== ============ ================================================ =====================

A single-bit test injects twice, and the tier-node test three times. The
first injection is armed on the quiet block as above and reported under
traffic on 16 flows (300 packets, or ``CELLS`` + 512 cells for the free
list, and for the wheel slot traffic that includes the paced flows again when
the slot is read a turn later). The test
checks the data and order of every packet, ECC_CORR_COUNT (1, or 1 or 2 for
the tier node, which the scrubber may also read), ECC_CORR_CAPT with the
syndrome equal to the flipped bit, IRQ_STATUS.ECC_CORR and ``o_irq``, and the
W1C clear of both. The second injection, in memories 1 to 5, is armed while
400 packets flow, so its word belongs to whichever flow or packet writes
first. The count must rise by one (one or two for the tier node) and the
capture address must be one of the flows in use for the flow record and tier
node, and one of the paced flows for the wheel node. A flow record read
within four operations of its write, and a packet link read in the cycle it
is written, take the written value forwarded and report nothing, which the
specification allows. A tier node can be written again by the next append
behind its flow before the refill or the scrubber reads it, and the new
codeword replaces the flipped one, which the specification also allows.
A missing second report in memories 2, 3 and 4 is therefore only logged. The
wait is 100,000 cycles, past the scrubber bound of ``4 x FLOWS`` cycles
(65,536 at the default size), so a tier node still in error has been read by
then. The test then checks that the count has not moved, that neither capture
is valid, that no ECC interrupt is pending and that the block is not in the
fatal state.

The first tier node is read only by the scrubber, because flow 601 is held
in the list record. The third injection of the tier-node test lands on a node
that the refill reads. The refill does not write a corrected node back, so
the node of the second injection can still be reported by the scrubber. The
test therefore first waits ``4 x FLOWS`` cycles and clears ECC_CORR_CAPT and
IRQ_STATUS.ECC_CORR. Flows 600 to 603 of the trigger tier are appended in
turn with class 0 paused, and the injection is armed before the fourth
append, which writes the node of flow 602. The list record holds flows 600 to
602, so the refill reads that node when flow 600 is popped. The count must
rise by one or two, because the refill does not write the corrected node back
and the scrubber can read it again, and the capture address must be 602. The
test then ends as every test does.

In the ``.ci/run`` of 3592976 (``make top``) the second injection was not
reported within the 100,000 cycles on seed 1 of ``ecc_corr_3_reduced`` and
on seeds 1 and 2 of ``ecc_corr_4``, and each was logged as the specification
allows. The third tier-node injection was reported by the refill on both
seeds of ``ecc_corr_4``, with ECC_CORR_COUNT read as 2 at 2,130 cycles after
the injection was armed, and its capture address passed the check against
602. The logs do not name the write that replaced the flipped word of the
second injection, and it was not traced.

After a double-bit error the MAC is always ready, and the test checks that
STATUS.FATAL is set, that every source holds TREADY low and XOFF all ones for
3,000 cycles and accepts no packet, that ``o_mac_tvalid`` stays low from 160
cycles after FATAL was seen, IRQ_STATUS.ECC_FATAL and ``o_irq``,
ECC_FATAL_COUNT, ECC_FATAL_CAPT with the syndrome equal to the exclusive OR of
the two positions, that no frame is aborted, and PKTS_OUT, BYTES_OUT and the
flow bytes of the frames sent. The only flipped word holds two flips, so no
corrected error can be reported before the fatal state, and the corrected
errors reported in it must not count (Section 7.9 of the Interface
Specification). ECC_CORR_COUNT must therefore read zero, ECC_CORR_CAPT must
not be valid and IRQ_STATUS.ECC_CORR must be clear, both after the 3,000
cycles and after a further ``4 x FLOWS + 2,000`` cycles, which cover a whole
scrubber pass. ECC_FATAL_CAPT must read the same at both times, and
ECC_FATAL_COUNT must not fall. A conservation check without IDLE must find
AUDIT_FREE plus AUDIT_OWNED equal to ``CELLS``, less one for the free list,
whose failing entry is lost, and set LOST exactly then. The block is then
reset, every error and audit register must read zero, FREE_CELLS must be
``CELLS``, and traffic runs to a normal end.

In ``ecc_link_abort`` a 9,216-byte packet arrives alone, and the double-bit
injection is armed 40 cycles after its first beat, so that it lands on a link
in the middle of the packet. The frame must end with TLAST and the abort bit,
and the beat it ends on names the failing cell ``j``. The ``35 - j`` cells
behind it are lost: FREE_CELLS must read ``CELLS - 35 + j``, a check without
IDLE must find no fault, and a check with IDLE after 1,100 quiet cycles must
find AUDIT_OWNED equal to ``35 - j``, AUDIT_CHARGED zero and LOST set.
The fatal state is checked as above, with exactly one uncorrectable error.

In ``ecc_after_fatal`` a single-bit error is written into the flow record of
flow 600 with class 0 paused and reported when the class is released, so
ECC_CORR_COUNT reads 1, ECC_CORR_CAPT names memory 2, flow 600 and the flipped
bit, and IRQ_STATUS.ECC_CORR is set. A single-bit and then a double-bit
injection into memory 6 land on two slots as they are cleared. No paced flow
files into them, so they are read only at their next release, 1,048,576
cycles later. A double-bit error in the link of a 2,000-byte packet then
enters the fatal state within a few hundred cycles. In the fatal state the
corrected registers must still read as before it, and after a W1C of
ECC_CORR_CAPT the capture must stay clear. A wheel turn and 20,000 cycles
after the slots were written, ECC_CORR_COUNT must still read 1,
ECC_CORR_CAPT must be clear, IRQ_STATUS.ECC_CORR must still be set,
ECC_FATAL_CAPT must still name the cell link, and ECC_FATAL_COUNT is
logged. A count of 2 shows that the slot with two flips was reported in the
fatal state, and 1 that the wheel did not report it, which the
specification does not decide. The block is then reset and runs traffic.

Lossless classes with small pools
---------------------------------

The ``pools_*`` tests configure lossless class 2 with the pools below, in
cells, and lossy class 0 with a reserve of every other cell, so that
``SHARED_CELLS`` comes out at the value given and class 0 never uses the
shared pool. Four MTU packets are 144 cells at an MTU of 9,216 bytes and 24
cells at 1,518 bytes.

====================== ===== ======= ======== ====== ===== ==========
Test                   MTU   Reserve Headroom Shared Alpha XON_OFFSET
====================== ===== ======= ======== ====== ===== ==========
pools_small_jumbo      9,216 100     100      100    0     8
pools_boundary_jumbo   9,216 144     100      100    0     8
pools_small_1518       1,518 16      16       20     0     2
pools_boundary_1518    1,518 16      24       20     1     2
pools_one_mtu_jumbo    9,216 36      35       35     0     2
pools_headroom_jumbo   9,216 100     400      100    0     8
pools_xon_margin_jumbo 9,216 100     100      100    0     28
pools_xon_zero_1518    1,518 16      16       20     0     24
====================== ===== ======= ======== ====== ===== ==========

In ``pools_one_mtu_jumbo`` only the reserve has room for one MTU packet, so
the second MTU packet is held while 35 headroom cells are free. The
1,024-byte packet sent ahead of it in the same step needs 4 cells and is
charged to the shared pool, which leaves 31 shared cells free. In
``pools_headroom_jumbo`` the headroom is larger than the cells that the four
sources can charge to it before each has XOFF, so the model holds no packet
and the test expects no hold. It checks the same steps, the XON of every
source after the release and the second phase.

The last two cases reach the two terms of the XON rule. In
``pools_xon_margin_jumbo`` the shared pool holds two MTU packets of class 2
when the hold is reached. One of them is charged beyond the threshold from
source 1, whose XOFF is then set with no headroom charge. Once either is
sent, 36 shared cells plus the XON_OFFSET of 28 equal the threshold of 64, so
the XON of source 1 falls due at the exact margin, as does that of every
source whose headroom packet leaves while 36 shared cells are in use. In
``pools_xon_zero_1518`` the XON_OFFSET of 24 is above the 20 cells of the
empty shared pool, so XOFF can fall only once class 2 holds no shared cell.

In the first phase class 2 is paused at the MAC, so none of its charges are
released, and MTU packets of class 2 are sent one step at a time from the
sources in turn, each from a source whose XOFF is clear. Where the model
says the MTU packet would set XOFF or be held, the step sends a shorter
packet (the MTU at 1,518 bytes, 1,024 bytes at 9,216) and the MTU packet back
to back, so the second starts fewer than 32 beats after XOFF can rise. The
source hold of Section 5.3 of the Interface Specification keeps a lossless
first beat in the staging while none of the reserve, the headroom and the
shared pool has room for the packet's own cells, so at 9,216 bytes the
shorter packet can pass where the MTU packet behind it is held. The test
takes the hold from ``held()`` of ``agt_model_admit`` with the packet's
length. Each step is decided before the next first beat is merged, so no
packet is pending when the hold is taken. A packet that is not held is
charged as ``agt_model_admit`` gives, which follows the same section, and
the steps go on until the hold stops one. A packet the model admits must be taken within
2,000 cycles. Taken means that its ninth beat is accepted, which needs its
first beat to have left the 8-beat staging. After each step OCC_CELLS and
HDRM_USED of class 2, SHARED_USED and the XOFF bit of every source must
match the model. A held packet is not admitted, so it changes no pool and
no XOFF bit. XON is due when the source's headroom charge is zero and the
class's shared cells are zero or, with XON_OFFSET added, at most the
threshold, as Section 5.3 of the Interface Specification gives it. Nothing is
released while the class is paused, so every XOFF bit must equal the model's
value exactly.

The held packet must not be taken for 3,000 cycles, its source must show
TVALID high and TREADY low for 200 cycles, the registers must still match the
model, and six 1,518-byte packets of class 0 from the next source must be
sent while it waits. The pause is then lifted. The model returns each
charge at the packet's last MAC beat, and the hold ends in the model when a
pool has room for the held packet's cells again. The packet must be taken no
earlier than 32 cycles before that, which covers the beats that egress holds after
it has read a packet's last cell, and no later than 150 cycles after it. A
packet queued behind it on the same source is then held in turn if no pool
has room when it is merged.

The model applies the XON rule in every cycle of the release, once after the
charges returned in that cycle and again after the admission of a held
packet. The block merges a held packet two cycles or more after the release
that makes room for it and charges it two cycles after the merge, so the
rule holds in the block in between. An XOFF bit may fall from 32 cycles
before a cycle in which the rule holds in the model to 16 cycles after it,
and it must fall within 16 cycles of the first cycle of a run in which the
rule holds without a break. Any other fall is an error, and so is an XOFF
bit still set at the end of that bound. The rule takes the occupancy of the
previous cycle, but the cycle of a release is not seen at the ports, so the
bound counts from the last MAC beat. By then the packet's charge is in the
release queue of 8 entries (Interface Specification, Section 4), which
applies one charge per cycle while nothing else is released, and the rest of
the bound covers the previous-cycle occupancy, the XOFF register and the
sampling. A 1,518-byte packet takes 49 cycles at line rate, so an XON one
packet late falls outside the bound. ``pools_xon_margin_jumbo`` must see at
least one XON at a margin of exactly XON_OFFSET and ``pools_xon_zero_1518``
at least one by the zero term alone, or the test fails its stimulus check.
The XOFF rises seen at the ports must equal the model's count, and the test
then ends as every test does.

Where the block holds a packet that the model admits, the test reports the
step, the pool the specification gives and the pool occupancy, then raises
the reserve of class 2 by four MTU packets so that the test can drain, and
skips the resume and XON checks. In the second phase the block is reset and
configured again, and 800 packets of the mixed profile go to both classes
from every source at 70% load, with lazy XOFF on sources 0 and 2 and 30% MAC
backpressure. No packet may be lost, and a stretch of 40,000 cycles in
which class 2 has packets waiting and sends none is an error, after which
the reserve is raised as above. This phase checks no hold against the
model, because releases under backpressure are not timed exactly.

XON under shared-pool charges
-----------------------------

Section 5.3 of the Interface Specification takes the occupancies of the
previous cycle for the XON rule, and a shared-pool charge of any class makes
the threshold test fail in the next cycle. While other classes charge the
shared pool in every cycle, a lossless class with shared cells in use
therefore keeps XOFF until it holds no shared cell. ``xon_under_charges`` and
``xon_under_charges_gap`` drive that load on the default build. Their classes
are listed below. SHARED_CELLS keeps its reset value of 8,192 cells and the
MTU is 9,216 bytes (36 cells).

===== ======== ====== ==== ======= ======== ===== ========== ============
Class Kind     Source PRIO Reserve Headroom Alpha XON_OFFSET Maximum rate
===== ======== ====== ==== ======= ======== ===== ========== ============
2     lossless 0      6    0       0        5     8 to 16    50 Gb/s
0     lossy    1      0    0       0        0     0          none
1     lossy    2      1    0       0        0     0          none
3     lossy    3      2    0       0        0     0          none
===== ======== ====== ==== ======= ======== ===== ========== ============

The tests run in the four phases below.

#. **XOFF.** Class 2 and the lossy classes are paused at the MAC. Source 0
   sends 9,216-byte packets of class 2 one at a time, each charged in the
   model before the next is queued. Six packets take 216 shared cells, and
   the seventh, at 252 cells against a threshold of 249, sets XOFF and is
   charged beyond the threshold. OCC_CELLS and HDRM_USED of class 2 and
   SHARED_USED must then read 252, 0 and 252, as the model gives.
#. **Charges.** Sources 1, 2 and 3 send 64-byte packets of classes 0, 1 and
   3 in turn, one queued in every cycle, so that one first beat is
   transferred in every cycle. The flow queues take one packet per two-cycle
   slot (agt_flowq Flow Queue, Section "Design"), so a stream of good 64-byte
   packets is charged in every other cycle at most. The packets of every
   other cycle are therefore good, and the others carry a TKEEP error on
   their only beat, so they are charged to the shared pool at admission and
   then dropped with error 9. The good packets stay in the buffer, because
   the lossy classes remain paused. ``xon_under_charges_gap`` queues no
   packet in one cycle of every 128.
#. **Drain.** Between 0 and 127 cycles after the first lossy packet, class 2
   is released at its maximum rate of 50 Gb/s with a MAX_BURST of 16,384
   bytes. Its shared cells fall below the threshold less XON_OFFSET at the
   first release and stay above zero until the seventh. The record ends 200
   cycles after both the XOFF fall of source 0 and the last release of
   class 2.
#. **End.** Every class is released and the end-of-test checks follow. The
   seven packets of class 2 must be sent with their data and without a CE
   mark, no lossless packet may be missing, and the XOFF rises of class 2 at
   the ports and in the model must both be 1.

The admission model is updated in every cycle from the ports. A lossy first
beat is charged three cycles after its transfer, because it is merged one
cycle after the transfer at the earliest and admitted two cycles after the
merge. An error drop is released two cycles after its charge, and a class 2
charge is returned at the packet's last MAC beat. In every cycle the test
records the XOFF bit of all 32 pairs, the two terms of the rule for source 0
and class 2 (``xon_due`` with the other term voided), and whether the cycle
had a shared-pool charge. The rule of cycle ``k`` takes the terms and charges
of cycle ``k - 1``. The charge cycles are taken as exact, which holds while
no lossy beat waits for TREADY. The release of a class 2 charge is allowed
from 160 cycles before the model's, while egress still holds beats of the
packet, to 8 cycles after it, through the release queue. A term may hold in
cycle ``i`` when it holds in the model in some cycle from ``i - 8`` to
``i + 160``, and holds for certain when it holds in all of them. The record
is judged by the checks below.

=============================== =================================================================
Check                           Condition
=============================== =================================================================
pairs the model never sets      XOFF clear in every cycle of the record
XOFF rise, source 0 class 2     one rise, from 2 cycles before to 8 cycles after the model's charge
                                that sets it
XOFF fall, source 0 class 2     one fall, in a cycle from 2 cycles before to 16 cycles after a
                                cycle in which the rule may hold
XON due, source 0 class 2       the fall no later than 16 cycles after the first cycle in which
                                the rule holds for certain
=============================== =================================================================

A block that ignored the voiding would drop XOFF once the threshold test
passed. In ``xon_under_charges`` that is at least 1,000 cycles before the
last release of class 2, and so before any cycle in which the rule may hold.
In ``xon_under_charges_gap`` such a fall passes when it comes 2 cycles before
to 16 cycles after a cycle without a charge, which about one threshold
crossing in seven does.

Three stimulus checks keep the tests from passing without the load. The
threshold test alone must pass and class 2 must reach zero shared cells
within the record, at least 1,000 cycles apart. From the first cycle in which
the threshold test passes to the first with no shared cell of class 2, a
shared-pool charge must be found in every cycle in ``xon_under_charges`` and
in at least 99% of the cycles in ``xon_under_charges_gap`` (127 in 128 give
99.22%). The cycles in which a lossy source waits with TVALID high and TREADY
low are counted and logged, because such a wait would move the merge, and so
the charge, of the beats behind it.

Pools over CELLS
----------------

``pools_over_promise`` programs pools that together promise more than CELLS,
the firmware error that Section 5.3 of the Interface Specification names.
Admission then charges packets for which no cell is free. The specification
requires such a packet to wait for a cell, every source to wait behind it
once its staging is full, and no packet to be dropped or overwritten. The
test runs at the reduced size, where 1,024 cells fill in a few thousand
cycles. Its classes are listed below, with a range where the value is drawn
from the seed.

===== ======== ====== ========== ============= ====== ==========
Class Kind     PRIO   Reserve    Headroom      Alpha  XON_OFFSET
===== ======== ====== ========== ============= ====== ==========
0, 1  lossy    0 to 3 3 x CELLS  0             0 to 3 0
2, 3  lossless 4 to 7 8 to 128   4 x (41 + 36) 0 to 2 4 to 16
===== ======== ====== ========== ============= ====== ==========

SHARED_CELLS is drawn from CELLS / 2 to CELLS, and each class has a rank
program drawn from START_TAG, FINISH_TAG, ARRIVAL and CONSTANT on a
priority of its own. SHARED_CELLS, MIN_CELLS and HDRM_CELLS are read back
over APB, each must equal the value written, and the values read must add up
to more than CELLS. A lossy reserve of three times CELLS cannot fill,
because the charged cells exceed the owned cells only by the unwritten part
of the packets in flight. No packet is therefore dropped at admission, and
every missing packet is a loss. The headroom of 308 cells is the one that
Section 5.3 gives for four sources at an MTU of 9,216 bytes, so a lossless
packet is never held for pool room. Each source sends 512 packets of the
mixed profile, about half of them lossy, at full load with up to 5% beat
gaps, on two flows per class of its own. Lazy XOFF is drawn per source. A
flow takes one source only, because a wait keeps a packet's last beat in the
staging far longer than the order window of the scoreboard, and the merge
order of two sources would then not be known.

The bound used below is twice the time a full buffer takes to leave at line
rate, counting 9 cycles for a cell of a 256-byte packet (276 bytes on the
line). It is ``18 x CELLS + 2,000`` cycles, 20,432 at the reduced size. The
test runs in the four phases below.

#. **Full buffer.** Classes 0 to 3 are paused at the MAC before any packet
   is sent. Once no source has taken a beat for 1,000 cycles, every source
   must have a packet to show, and every source with one must show TVALID
   high and TREADY low for 2,000 cycles. A source without a packet fails the
   first check only, because its TVALID is low by the driver's choice.
   FREE_CELLS must
   read 0. A conservation check without IDLE must find no fault, AUDIT_FREE
   0, AUDIT_OWNED equal to CELLS and AUDIT_CHARGED equal to the sum of
   OCC_CELLS and at least AUDIT_OWNED. OCC_CELLS of each class must lie
   between the cells of its packets whose first beat has left the 8 staging
   places of its source (8 more beats of that source taken) and the cells of
   every packet of the class that has started and not left. HDRM_USED must
   not exceed HDRM_CELLS, nor SHARED_USED SHARED_CELLS. After 4,000 more
   cycles FREE_CELLS must still read 0, and no source beat and no frame may
   have been seen since the wait began. A source beat taken 8 x CELLS +
   20,000 cycles into the pause is an error, and the checks of the full
   buffer are then skipped.
#. **Resume.** The pause is lifted, and every source must take a beat within
   the bound.
#. **Traffic.** The other packets run under 0 to 30% MAC backpressure.
   Between 4 and 12 x CELLS cycles after the resume, the lossy classes are
   paused for 24 x CELLS cycles, so that their packets can take every cell
   that frees and the lossless classes then wait behind them. The longest
   stretch without a source beat in that pause is logged. Outside that pause
   a source with a packet to send must take a beat within twice the bound,
   or the test stops.
#. **Drain.** Once every packet has been taken by its source, the
   backpressure is removed, and within the bound every packet must leave and
   FREE_CELLS must read CELLS. The end-of-test checks follow, and every
   packet must have been sent.

A lost packet is reported by the drain bound, by the scoreboard at the end
as a missing packet in a test without drops (or a missing lossless packet),
by the class and source counters (PKTS_IN, PKTS_OUT, BYTES_OUT or DROPS), by
the bytes of its flow and by the final check that every packet was sent. A
duplicated packet is reported by the scoreboard when a frame names a packet
already sent, and by PKTS_OUT. A corrupted packet fails the data, length and
class comparison, and a reordered one the per-flow order check, which is
exact with one source per flow. A cell or charge left behind is reported by
FREE_CELLS, OCC_CELLS and the conservation check at the end. A hang is
reported by the resume bound, the progress bound, the drain bound and the
cycle limit of the run.

Class table writes under traffic
--------------------------------

``class_cfg_traffic`` writes CLASS_CFG at random cycles, 10 to 200 cycles
apart, while 6,000 packets of the mixed profile flow. Classes 0 to 4 carry
traffic on 14, 9, 6, 4 and 3 flows, so that the lighter classes are often
idle between packets. Class 5 is enabled without traffic, and classes 6 and
7 start disabled without traffic. Priorities and programs are drawn from the
seed within the sharing rules, and every flow is unpaced. Each class with
traffic has a reserve of ``CELLS / 8`` cells and a class window of the same
size, so no packet may be dropped. The sources run at 8 to 16% load each,
with up to 25% MAC backpressure.

A write keeps ENABLE and LOSSLESS of a class with traffic, because a cleared
ENABLE drops packets with error 3 at a merge cycle that the ports do not
show. Its PRIO and RANK are kept, moved onto the priority of another enabled
class with another program, set to a program above 4, moved to a priority
that no class in use holds, or drawn at random. ALPHA_SHIFT is drawn from 0
to 15. A write to a class without traffic also draws ENABLE and LOSSLESS.
Of the steps, 60% are such writes, and the others are the steps below (30%
arrival, 8% pause, 2% firmware sequence).

* **Arrival.** The classes with traffic are watched until the last beat of
  a packet is accepted while no other packet of its class is in the block.
  Within 60 cycles that class takes a random priority and program that keep
  the sharing rules with every class that is or may be in use, and half of
  the accepted writes are followed by another within 30 cycles. These writes
  meet the flow while it is ranked and appended to its list.
* **Pause.** A class with traffic is paused for 1,500 to 4,000 cycles and
  written one to three times before the pause is lifted.
* **Firmware sequence.** A class is taken out of the traffic, and once its
  last packet is accepted at its source, ENABLE is cleared. OCC_CELLS and
  BUSY are polled, with random writes to every class in between, until both
  read zero. The class then takes a priority and program that no class in
  use clashes with, with ENABLE set, and its traffic resumes.

The outcome of each write is predicted from what the ports show. A class is
known to be idle when it has had no traffic since reset, or since OCC_CELLS
and BUSY read zero with its traffic stopped. A class is known to be busy
when it is paused and holds a packet whose first beat came 1,000 cycles or
more after the pause and whose last beat was accepted 200 cycles or more
before. The pause acts at packet boundaries, and the margin covers the
packet in flight, the lead and two packets (Section 4 of the Interface
Specification), so that packet cannot have been chosen and its flow is in a
list. A class is in use when it is enabled, is not in use when it is known
to be idle and disabled, and may be in use otherwise. The predictions are
listed below. The pool rule for lossless classes (Section 5.3 of the
Interface Specification) is not reached, because SHARED_CELLS always holds
an MTU packet.

========= ========================================================================
Outcome   Write
========= ========================================================================
refused   a program above 4
refused   a priority shared against the rules with a class in use, where the
          written class is enabled or known to be busy
refused   a new PRIO or RANK of a class known to be busy
either    the same, where the other class may be in use or the written class may
          be busy
accepted  every other write
========= ========================================================================

Every write is followed by a read of CLASS_CFG, which must show the written
fields when the write was accepted and the old ones when it ended in
PSLVERR. Unused bits must read zero, BUSY must read 1 on a class known to be
busy and 0 on a class known to be idle. Once the traffic has drained, 64
more writes are made with every outcome predicted. The run must see writes
of both outcomes where busy decides, a refusal of a known busy class and an
accepted PRIO or RANK change of a class with traffic. The scoreboard checks
data, order and loss as in every test, and the PIFO order assertion of the
design runs throughout.

Equal keys over many lists
--------------------------

Lists of one key take turns (Interface Specification, Section 6.1), and the
rule check of the scheduling model does not follow that order (Agouti-TM
Scheduling Verification, Section 1.2). The tie tests keep to four lists, and
in the fairness runs, whose tag programs give no two lists one key, more
than four lists may wait at almost every decision and the rule check flags
no list that is passed over. The ``sched3_*`` tests check the turns of more
than four lists of one key directly. Both run at the reduced size, where
three classes of four tiers give twelve lists. The three classes share one
priority and the CONSTANT program, every list holds three flows, and every
flow is topped up to four packets every 64 cycles. The packets are 512 to
1,518 bytes long, except for the 64-byte packets of the bursts. Each class
has a reserve of 300 cells, which holds the 288 cells that its twelve flows
can queue, so no packet is dropped.

The bound that both tests check follows from Section 6 of the Interface
Specification. Lists of one key are served in the order in which they
entered the PIFO (Section 6.1). A chosen list that still holds a flow enters
again in the slot of its decision unless another list waits, and a list
waits only when more than one list needs to enter in a slot (Section 6.3).
Once every list is in the PIFO and every chosen list still holds a flow, the
chosen list therefore goes behind the other ``K - 1`` lists of its key, and
the lists are served in strict turns. In a window of departures, at most
``K - 1`` packets of the other lists of the key may leave before the first
service of a list, between two of its services and after its last, and the
service counts of the lists differ by one at most. ``K`` is 12, or 4 for
class A alone in the first part of ``sched3_const_write``. Every list must
also be served at least 20 times in each window, which fails a window that
is too short or a block that stops.

The bound rests on one premise that the specification does not state. A
served flow must be listed again before its list has served its two other
flows, which takes ``2K`` decisions, at least 8. Once the lead is full, a
decision of 512 bytes or more takes 17 cycles or more, so that is over 100
cycles, against the 64 cycles that the rule check allows for a continuation
(``cont_max``). A list that ran dry would enter again behind the others and
show as a gap above the bound.

``sched3_const_turns`` makes the twelve lists non-empty at once, twice. The
first packet of the first flow of every list is 64 bytes, and the twelve are
sent back to back, so they are merged one a cycle. They were meant to make the
lists non-empty faster than the PIFO takes lists in, so that more than four
wait (Section 6.3). In the ``.ci/run`` of 3592976 the rule check found no
decision on seed 1 or 2 at which more than four lists must have waited, so the
test does not show that it reaches the queue beyond the four. The first burst
comes with the three classes paused, so every list has entered when the pause
ends, and the turns are checked from the release over 24,000 cycles. The
second comes on the drained block with the classes running, so decisions are
made while lists wait. The specification gives no order among waiting lists of
one key, and no bound on how long a list beyond the first four waits when its
key is not earlier. The waiting lists still drain. While no list runs dry, a
list starts to wait only when another enters in its place, and one enters in
every slot without a decision. At 512 bytes or more, once the 64-byte packets
have left, at most one slot in eight carries a decision, so every list has
entered within a few tens of cycles. The test requires every list to be served
within 2,000 cycles of the burst. The sources take the 132 packets of the fill
over about 4,500 cycles, and until then a list whose packets still wait at a
source can run dry and enter again behind the others, so the turns are checked
over the 24,000 cycles from the top-up after which every packet sent has been
accepted. The tier rules of the scheduling model are checked over the whole
record.

``sched3_const_write`` reaches one key by a write. Class A has a CONST_VALUE
that precedes the value of the other two classes in serial order, and the
twelve lists are loaded while the classes are paused. For the 8,000 cycles
after the release no packet of the other classes may leave, and the four
lists of A must take turns. CONST_VALUE of A is then written with the value
of the others while every list is backlogged, and the traffic runs for
24,000 cycles more. A flow is ranked with the CONST_VALUE read when it is
ranked (Section 6.3), so after the write each flow of A holds at most one
rank of the old value, 12 in all. At most 20 decisions wait for their first
beat at any time (Section 6.2). At most 32 packets of A may therefore start
after the write before the first packet of the other classes. The lists of
the other classes entered the PIFO at the load, and the lists of A enter
again behind them as their old ranks run out, so from that first packet all
twelve lists hold one key and the turns are checked with ``K`` = 12. A
block that gave the waiting entries of A the new value at once would also
pass, so the test does not show which of the two the block does.

Running
=======

``make top`` builds both testbench binaries under ``$(BUILD)/top`` and runs
every test of ``dv/tb/tests.list`` on its seeds, in parallel. Each run writes
``$(BUILD)/results/top-<test>.seed<n>.log``, and each test writes
``$(BUILD)/results/top-<test>.count`` with its passed and failed runs. A
failing test that is listed in ``dv/tb/known_fail.list`` with its failing
check and reason is reported but does not fail the target, provided that each
failed run reached its summary with no assertion fired and that every ERROR
line of the run ends with the word that the list gives for the check. A
failure of any other check is unexpected. A single run is started as
``$(BUILD)/top/full/sim +verilator+rand+reset+2 +verilator+seed+<n> +seed=<n> +test=<name>``.

Results
=======

The results below were measured on 3592976 in a whole ``.ci/run``, which ended
with status 0 after 29 minutes on eight cores. After 3592976 the RTL did not
change, and of the testbenches only the watchdog limit of the agt_csr unit
testbench changed. The unit testbenches run through ``make unit`` and the
top-level tests through ``make top``. In the same run the 22 formal jobs
passed, 30 of the 33 mutant rows (30 drawn and 3 chosen) were killed and the
other three (M22, M25 and M26) were proved equivalent, all 119 cover points
were reached, and the coverage came to 99.9% of lines, 99.9% of blocks and
99.5% of branches. Seventeen tests failed, each only on the check that
``dv/tb/known_fail.list`` gives for it, and are known failures. They are the
ten bursty fairness tests on their target (Agouti-TM Scheduling Verification,
Section "Fairness"), the four back-to-back tests on one flow at 65 to 1,024
bytes on their idle cycles, the earlier ``sched_tag_spread`` on rank
(Agouti-TM Scheduling Verification, Section "Results at the top level"),
and ``mac_gap`` and ``mac_gap_reduced`` on their release load. Every other
run passed.

Every unit testbench passed on every seed, 49 runs of 15 testbenches. The
figures that each log prints on its last lines are listed below, per seed in
the order of the seeds column. A testbench whose log prints no check count is
marked so. ``unit-tiers32`` is ``unit-tiers`` built with 32 tiers.

================ ============== ====== ========================================================
Testbench        Seeds          Passed Printed per seed
================ ============== ====== ========================================================
unit-admit       1, 7, 42       3 of 3 no check count, 30,604 / 32,455 / 30,867 cycles
unit-audit       1, 7, 42, 1234 4 of 4 120,326 report checks on every seed, 8,291 / 8,208 /
                                       8,095 / 8,269 double frees and 6,870 / 6,909 / 6,796 /
                                       6,908 double allocations checked
unit-cellbuf     1, 7, 42, 1234 4 of 4 no check count, 100,580 / 100,615 / 100,524 / 100,523
                                       writes, the walker phases done on every seed
unit-csr         1, 7, 42, 1234 4 of 4 13,375 / 13,378 / 13,411 / 13,364 checks
unit-egress      1, 7, 42, 1234 4 of 4 no check count, 1,844 / 1,856 / 1,864 / 1,818 packets
unit-flowq       1, 7, 42, 1234 4 of 4 693,260 / 691,699 / 692,029 / 694,610 model checks and
                                       207,935 / 207,404 / 208,303 / 208,817 testbench checks
unit-ingress     1, 5, 23       3 of 3 no check count, 26,694 / 24,958 / 25,623 cycles
unit-pace        1, 7, 42       3 of 3 10,230 / 9,248 / 10,149 checks
unit-pifo        1, 7, 42, 1234 4 of 4 no check count, 5,647 / 5,553 / 5,582 / 5,616 pops of
                                       the 256-entry build
unit-ram         1, 7           2 of 2 no check count, 16 arrays per seed, 9,845 to 15,091
                                       reads per array, 0 errors, and on each seed six
                                       latency-2 arrays that lose writes requested in the
                                       cycle before a reset, reported as a known issue
unit-ram_model   1, 7           2 of 2 no check count, 16 arrays per seed, 9,919 to 15,136
                                       reads per array, 0 errors
unit-rank        1, 7, 42, 1234 4 of 4 7,639 / 7,535 / 7,893 / 8,088 checks
unit-sched_model 1, 7, 42       3 of 3 175 checks on every seed
unit-tiers       1, 7, 42, 1234 4 of 4 no check count, 11,399 / 11,500 / 11,346 / 11,426
                                       decisions judged with 0 errors, and the known issue of
                                       the starve run on every seed (agt_tiers datasheet)
unit-tiers32     1              1 of 1 no check count, 39,877 decisions judged with 0
                                       errors
================ ============== ====== ========================================================

The scheduling change tests passed on both of their seeds. In
``sched2_weight_change`` every gap between two packets of B held 3 packets of
A in the phase with one list, and 6 after the weight of B was rewritten.
``sched2_shaper_change`` kept both class rates within their allowed bytes
after each write, and the port ran at 99.9972% to 100.0046% of the line. In
``sched2_pace_pause`` no beat of the paused class started after the pause,
the class resumed 18 and 22 cycles after the release (1,200 allowed), pacing
was 100% before the pause and after the release, and no paced packet left
more than 256 cycles early.

The equal-key tests passed on both seeds as well. In ``sched3_const_turns``
and ``sched3_const_write`` no list waited more than 11 departures among the
twelve, and in ``sched3_const_write`` 13 and 12 packets of A started after
the write before the first packet of the other classes, against the 32
allowed. In the eight runs of ``sched3_prog_round``, ``sched3_prog_finish``,
``sched3_prog_stalled`` and ``sched3_prog_race``, each of the 41 phases
checked was sent in the ideal order of its program. ``sched3_prog_race``
accepted the write in 8 and 7 of its 14 rounds, 4 of them on each seed with
the write after the first beat of P.

The top-level suite ran 255 runs of 157 tests in the ``.ci/run`` on
0b607f8. The runs are listed below
with the check count of the SUMMARY line of each log. The reduced build is
the one with ``FLOWS=1024``, ``CELLS=1024`` and ``TIERS=4``. The 18 runs
that did not pass are the known failures named above. A bursty fairness,
back-to-back or ``mac_gap`` run ends with one error, its missed fairness
target, its idle MAC cycles or its release load.

=================================== ======= ================= ====== =========================================================
Test                                Build   Seeds             Passed Checks per seed
=================================== ======= ================= ====== =========================================================
admission                           default 1                 1 of 1 19,743
apb                                 default 1                 1 of 1 6,702
back_to_back_1024                   default 1                 1 of 1 57,374
back_to_back_1518                   default 1                 1 of 1 56,324
back_to_back_257                    default 1                 1 of 1 42,374
back_to_back_512                    default 1                 1 of 1 60,374
back_to_back_65                     default 1                 1 of 1 24,374
back_to_back_9216                   default 1                 1 of 1 54,659
back_to_back_one_flow_1024          default 1                 0 of 1 57,033
back_to_back_one_flow_1518          default 1                 1 of 1 55,983
back_to_back_one_flow_257           default 1                 0 of 1 42,033
back_to_back_one_flow_512           default 1                 0 of 1 60,033
back_to_back_one_flow_65            default 1                 0 of 1 24,033
back_to_back_one_flow_9216          default 1                 1 of 1 54,318
case_1                              default 1, 2              2 of 2 182,866 / 183,026
case_2                              default 1, 2              2 of 2 6,750 / 6,659
case_3                              default 1, 2              2 of 2 179,247 / 173,064
case_4                              default 1, 2              2 of 2 387,752 / 386,588
class_cfg_traffic                   default 1, 2, 3           3 of 3 657,025 / 644,756 / 677,175
const_share_2                       default 1, 2              2 of 2 44,133 / 38,687
const_share_3                       default 1, 2              2 of 2 42,886 / 38,940
const_share_max                     default 1, 2              2 of 2 39,038 / 40,554
ecc_after_fatal                     default 1                 1 of 1 59,980
ecc_corr_0                          default 1, 2              2 of 2 219,117 / 209,808
ecc_corr_1                          default 1, 2              2 of 2 136,917 / 112,122
ecc_corr_2                          default 1, 2              2 of 2 136,788 / 111,875
ecc_corr_2_reduced                  reduced 1, 2              2 of 2 132,734 / 107,739
ecc_corr_3                          default 1, 2              2 of 2 136,910 / 112,115
ecc_corr_3_reduced                  reduced 1, 2              2 of 2 132,887 / 107,663
ecc_corr_4                          default 1, 2              2 of 2 136,998 / 112,462
ecc_corr_5                          default 1, 2              2 of 2 137,476 / 112,531
ecc_corr_5_reduced                  reduced 1, 2              2 of 2 132,626 / 107,897
ecc_corr_6                          default 1                 1 of 1 125,878
ecc_corr_6_reduced                  reduced 1                 1 of 1 121,956
ecc_fatal_0                         default 1, 2              2 of 2 155,226 / 146,992
ecc_fatal_2                         default 1, 2              2 of 2 56,360 / 45,489
ecc_fatal_2_reduced                 reduced 1, 2              2 of 2 48,090 / 37,179
ecc_fatal_3                         default 1, 2              2 of 2 56,360 / 45,489
ecc_fatal_3_reduced                 reduced 1, 2              2 of 2 48,090 / 37,179
ecc_fatal_4                         default 1, 2              2 of 2 79,515 / 67,726
ecc_fatal_5                         default 1, 2              2 of 2 58,721 / 47,900
ecc_fatal_5_reduced                 reduced 1, 2              2 of 2 51,114 / 39,625
ecc_fatal_6                         default 1                 1 of 1 89,722
ecc_fatal_6_reduced                 reduced 1                 1 of 1 82,327
ecc_link_abort                      default 1, 2              2 of 2 60,046 / 50,198
ecc_regs                            default 1, 2              2 of 2 180,063 / 144,271
ecc_regs_reduced                    reduced 1, 2              2 of 2 175,983 / 139,893
errors                              default 1, 2              2 of 2 226,727 / 181,435
flow_range                          reduced 1                 1 of 1 2,113
flush                               default 1, 2              2 of 2 446,405 / 418,724
flush_in_fetch                      default 1, 2              2 of 2 29,961 / 22,681
flush_on_mac                        default 1, 2              2 of 2 88,451 / 77,054
headroom                            default 1                 1 of 1 10,545
hold_disabled_lossless              default 1, 2              2 of 2 6,216 / 6,216
hold_no_shared                      default 1, 2              2 of 2 70,334 / 70,271
hold_tiny_pools_mtu                 default 1                 1 of 1 18,314
hold_tiny_pools_short               default 1, 2              2 of 2 67,782 / 67,926
latency                             default 1                 1 of 1 6,906
lossless                            default 1, 2              2 of 2 264,804 / 236,043
lossless_all                        default 1                 1 of 1 437,208
lossless_all_reduced                reduced 2, 3              2 of 2 385,352 / 385,491
mac_gap                             default 1, 2              0 of 2 72,775 / 72,715
mac_gap_reduced                     reduced 1, 2              0 of 2 13,647 / 13,512
many_flows                          default 1                 1 of 1 429,739
many_flows_reduced                  reduced 2                 1 of 1 419,144
pace                                default 1                 1 of 1 9,130
pause                               default 1, 2              2 of 2 282,371 / 240,997
pause_budget                        default 1, 2              2 of 2 45,137 / 35,855
pools_boundary_1518                 default 1, 2              2 of 2 53,290 / 54,097
pools_boundary_jumbo                default 1, 2              2 of 2 103,194 / 108,569
pools_headroom_jumbo                default 1, 2              2 of 2 100,915 / 106,374
pools_one_mtu_jumbo                 default 1, 2              2 of 2 97,661 / 103,088
pools_over_promise                  reduced 1, 2              2 of 2 244,322 / 195,125
pools_small_1518                    default 1, 2              2 of 2 52,909 / 53,754
pools_small_jumbo                   default 1, 2              2 of 2 101,692 / 107,087
pools_xon_margin_jumbo              default 1, 2              2 of 2 101,707 / 107,114
pools_xon_zero_1518                 default 1, 2              2 of 2 52,912 / 53,741
random                              default 1, 2, 3, 4, 5, 6  6 of 6 296,204 / 310,952 / 258,865 / 256,618 / 269,220 / 274,093
random_reduced                      reduced 5, 6, 7, 8, 9, 10 6 of 6 226,203 / 206,585 / 177,970 / 196,901 / 173,781 / 214,601
reconfig                            default 1, 2              2 of 2 215,076 / 174,057
regs                                default 1                 1 of 1 32,102
regs_mtu_max                        default 1                 1 of 1 8,393
regs_shared_max                     default 1                 1 of 1 30,211
reset                               default 1, 2              2 of 2 244,010 / 247,047
reset_first_cycle                   default 1, 2              2 of 2 70,296 / 65,557
reset_in_flush                      default 1, 2              2 of 2 14,683 / 13,382
reset_one_cycle                     default 1, 2, 3, 4        4 of 4 87,377 / 68,580 / 80,899 / 81,907
sched2_pace_pause                   default 1, 2              2 of 2 86,470 / 88,196
sched2_shaper_change                default 1, 2              2 of 2 359,484 / 359,063
sched2_weight_change                default 1, 2              2 of 2 147,770 / 148,235
sched3_const_turns                  reduced 1, 2              2 of 2 162,818 / 161,832
sched3_const_write                  reduced 1, 2              2 of 2 97,466 / 97,267
sched3_prog_finish                  reduced 1, 2              2 of 2 58,454 / 70,137
sched3_prog_race                    reduced 1, 2              2 of 2 91,934 / 95,294
sched3_prog_round                   reduced 1, 2              2 of 2 125,122 / 152,334
sched3_prog_stalled                 default 1, 2              2 of 2 109,243 / 117,350
sched3_wait_bound                   default 1, 2              2 of 2 21,868 / 21,868
sched3_wait_bound_reduced           reduced 1, 2              2 of 2 9,084 / 9,084
sched_fairness_bimodal              default 1                 1 of 1 199,145
sched_fairness_bimodal_bursty       default 1                 0 of 1 150,151
sched_fairness_bimodal_bursty_64    default 2                 0 of 1 66,862
sched_fairness_bimodal_onoff        default 1                 1 of 1 195,713
sched_fairness_bimodal_onoff_64     default 1                 1 of 1 153,576
sched_fairness_decreasing           default 1                 1 of 1 199,145
sched_fairness_decreasing_64        default 1                 1 of 1 157,560
sched_fairness_decreasing_bursty    default 1                 0 of 1 149,809
sched_fairness_decreasing_bursty_64 default 2                 0 of 1 66,704
sched_fairness_decreasing_onoff     default 1                 1 of 1 195,798
sched_fairness_increasing           default 1                 1 of 1 199,145
sched_fairness_increasing_bursty    default 1                 0 of 1 150,066
sched_fairness_increasing_bursty_64 default 2                 1 of 1 66,784
sched_fairness_increasing_onoff     default 1                 1 of 1 194,940
sched_fairness_narrow_bursty        default 1                 0 of 1 150,752
sched_fairness_triangle             default 1                 1 of 1 199,145
sched_fairness_triangle_bursty      default 1                 0 of 1 149,465
sched_fairness_triangle_bursty_64   default 2                 1 of 1 66,794
sched_fairness_triangle_onoff       default 1                 1 of 1 195,369
sched_fairness_uniform              default 1                 1 of 1 199,145
sched_fairness_uniform_bursty       default 1                 0 of 1 149,637
sched_fairness_uniform_bursty_64    default 2                 0 of 1 67,012
sched_fairness_uniform_onoff        default 1                 1 of 1 195,112
sched_fairness_unimodal             default 1                 1 of 1 199,145
sched_fairness_unimodal_bursty      default 1                 0 of 1 150,580
sched_fairness_unimodal_bursty_64   default 2                 1 of 1 66,750
sched_fairness_unimodal_onoff       default 1                 1 of 1 194,511
sched_flush_chain                   default 1, 2, 3           3 of 3 9,605 / 9,605 / 9,605
sched_horizon                       default 1                 1 of 1 6,527
sched_late_flow                     default 1, 2              2 of 2 8,309 / 8,176
sched_pacing                        default 1                 1 of 1 152,612
sched_pacing_mixed                  default 1                 1 of 1 90,496
sched_pacing_overload               default 1                 1 of 1 138,271
sched_pause                         default 1                 1 of 1 100,939
sched_rate_64_one                   default 1                 1 of 1 25,122
sched_rate_64_two                   default 1                 1 of 1 25,122
sched_rate_65_one                   default 1                 1 of 1 34,338
sched_rate_65_two                   default 1                 1 of 1 34,338
sched_refusal                       default 1                 1 of 1 6,094
sched_tag_range_random              default 1, 2, 3, 4, 5, 6  6 of 6 128,690 / 126,014 / 96,646 / 88,535 / 121,940 / 109,907
sched_tag_spread                    default 1, 2, 3           3 of 3 16,800 / 16,800 / 16,800
sched_tag_spread_two                default 1, 2, 3           3 of 3 27,284 / 27,284 / 27,284
sched_tie_constant                  default 1, 2              2 of 2 9,010 / 9,458
sched_tie_finish                    default 1                 1 of 1 9,010
sched_tie_start                     default 1, 2              2 of 2 9,010 / 9,458
sched_wrap                          default 1, 2              2 of 2 273,242 / 271,216
shaper                              default 1                 1 of 1 566,861
smoke                               default 1                 1 of 1 7,302
throughput_129                      default 1                 1 of 1 402,442
throughput_1518                     default 1                 1 of 1 306,606
throughput_256                      default 1                 1 of 1 340,537
throughput_64                       default 1                 1 of 1 403,781
throughput_65                       default 1                 1 of 1 523,475
throughput_9216                     default 1                 1 of 1 286,320
throughput_mixed                    default 1                 1 of 1 314,619
two_source                          default 1, 2              2 of 2 41,558 / 39,786
xon_empty_pool                      default 1, 2              2 of 2 19,269 / 19,239
xon_under_charges                   default 1, 2              2 of 2 20,755 / 20,779
xon_under_charges_gap               default 1, 2              2 of 2 20,755 / 20,779
=================================== ======= ================= ====== =========================================================

Some counts repeat where they should not be expected to. ``ecc_fatal_2``
and ``ecc_fatal_3`` give the same counts on both seeds and both builds, and
end in different cycles. The six backlogged ``sched_fairness`` tests give
199,113 checks, end in cycle 118,024 and report the same worst early and late
departure (22.2 and 45.6 cycles) although their weights differ. Both seeds of
``hold_disabled_lossless`` give 6,216 checks and end in cycle 18,568, and
both seeds of ``sched3_wait_bound`` give 21,868 checks. ``xon_under_charges``
and ``xon_under_charges_gap`` give the same counts and end in the same cycles
on each seed (20,755 checks in cycle 35,339 on seed 1, 20,779 in cycle
35,413 on seed 2), although the gap test queues fewer lossy packets. These
repeats were found in the logs and their cause was not looked into.

Seeds 1 and 2 of ``case_2``, ``case_3``, ``flush_in_fetch``,
``pause_budget``, ``sched_late_flow``, ``sched_wrap``, ``sched_tie_start``
and ``sched_tie_constant`` differ in count and final cycle, because seed 2
draws its own stimulus (Section "Seeds of the directed tests").
``sched_horizon`` reaches ``pace:cp_horizon`` with flows filed 4,094, 4,095
and 4,096 slots ahead, and ``case_4`` judges 14,628 of its 40,829 decisions
on rank on both seeds.

``mac_gap`` and ``mac_gap_reduced`` saw no idle cycle inside a frame in any
round and fail only on their release load. One-beat frames left at most 6
back to back (5 on seed 2 of ``mac_gap_reduced``), so no burst of 16 came,
against the 20 and 5 bursts required. The competing releases met their
bound, with 10,797 and 10,663 for 7,014 and 7,016 packets sent, and 1,535
and 1,500 for 1,030 and 1,034 at the reduced size.

The performance figures measured by the tests in the same run are listed
below.

======================================================= ============= ================
Figure                                                  Target        Measured
======================================================= ============= ================
idle latency, last ingress beat to first egress beat    48 cycles     41 to 42 cycles
egress rate, 64 B                                       99.9%         100.000%
egress rate, 65 B                                       99.9%         100.000%
egress rate, 129 B                                      99.9%         99.999%
egress rate, 256 B                                      99.9%         99.998%
egress rate, 1,518 B                                    99.9%         100.002%
egress rate, 9,216 B                                    99.9%         100.000%
egress rate, mixed profile                              99.9%         100.005%
initialization after reset, default size                about 16,400  16,391 cycles
======================================================= ============= ================

The egress rate is the wire bytes (length plus 20) of the frames that ended
inside a window of about 40,000 cycles, divided by the line rate over the
window. A figure slightly above 100% comes from the MAC credit of up to 128
bytes held at the start of the window.

Runs after the INV_WEIGHT limit
-------------------------------

After 3592976 the RTL took the three tag range rules (Interface
Specification, Section 6.3), the tests that wrote INV_WEIGHT above 8,191 were
reworked to expect the refusal and run their traffic at accepted weights,
and the scheduling rule check stopped taking a list of the chosen class for
an ineligible one. The run table of Section "Results" is of the ``.ci/run``
on 0b607f8, with all of these changes, and ``unit-sched_model`` passed on
seeds 1, 7 and 42 in the same run. ``sched_wrap`` runs four rounds of its
backlog and ends within the limit of 400,000 cycles of its row in
``dv/tb/tests.list``. The fairness, ``case_3`` and ``sched3_prog_stalled``
runs give one check more per ``agt_tier`` call than on 3592976, the check
that the inverse weight fits the 16-bit field, and their figures are
otherwise those of the scheduling verification.

Figures of the directed tests
-----------------------------

The figures that the flush, pause and memory error tests print are listed
below, from the same run on the seeds of ``dv/tb/tests.list``.

=================== ===== ======= ==================================================
Test                Runs  Passed  Observed
=================== ===== ======= ==================================================
flush               2     2       no drop, smallest class 0 margin to a congestion
                                  drop 5,993 and 5,987 cells
pause               2     2       at most 0 beats of any class after a pause, less
                                  the two largest packets
pause_budget        2     2       sent after the pause on seed 1: 12 beats of
                                  64-byte packets, 144 of 9,216-byte and 24 of
                                  1,518-byte packets, one packet each for the two
                                  long sizes
flush_on_mac        2     2       with the MAC held, DISCARD sent 1 of 8 packets,
                                  the one on the port, and 0 beats after it
flush_in_fetch      2     2       the chosen head packet started 1 or 2 cycles
                                  after the held frame ended, and DISCARD sent 1
                                  of 6 queued packets
ecc_corr_0          2     2       reported 78,654 and 77,138 cycles after arming
ecc_corr_4          2     2       first injection reported 20,546 and 24,558
                                  cycles after arming, second not reported within
                                  100,000 cycles, third reported by the refill
                                  2,130 cycles after arming
ecc_corr_6          1     1       reported 1,049,058 cycles after arming
ecc_fatal_4         2     2       ECC_FATAL_COUNT 1, then 3 after 67,536 cycles
ecc_link_abort      2     2       frame ended on beat 44 of 144, in cell 10 of 36,
                                  25 cells behind it
ecc_after_fatal     1     1       ECC_FATAL_COUNT 2 a wheel turn into the fatal
                                  state, so the slot with two flips was reported
                                  in it
ecc_*_reduced       16    16      code widths 28, 15, 15 and 27 for memories 2, 3,
                                  5 and 6
=================== ===== ======= ==================================================

The pool tests print the step at which the model holds a packet, with the
pool occupancies of the model at that step, and the cycle at which the block
took the held packet. Both seeds give the same steps. The figures are listed
below.

====================== ===== ======= ==================================================
Test                   Runs  Passed  Observed
====================== ===== ======= ==================================================
pools_small_jumbo      2     2       the 1,024-byte packet of step 7 charged, the MTU
                                     packet behind it held at reserve 88 of 100,
                                     headroom 72 of 100 and shared 72 of 100
pools_small_1518       2     2       the second packet of step 6 held at reserve 12 of
                                     16, headroom 12 of 16 and shared 18 of 20
pools_boundary_jumbo   2     2       the MTU packet of step 9 held with the reserve at
                                     144 of 144
pools_boundary_1518    2     2       held at step 7 with the headroom at 24 of 24
pools_one_mtu_jumbo    2     2       the 1,024-byte packet of step 2 charged to the
                                     shared pool, the MTU packet behind it held at
                                     headroom 0 of 35 and shared 4 of 35
pools_headroom_jumbo   2     2       every source with XOFF after step 7, no hold
pools_xon_margin_jumbo 2     2       the MTU packet of step 7 held at reserve 88 of
                                     100, headroom 72 of 100 and shared 72 of 100,
                                     and three XONs at the margin in the release
pools_xon_zero_1518    2     2       the second packet of step 6 held at reserve 12 of
                                     16, headroom 12 of 16 and shared 18 of 20, and
                                     two XONs by the zero term in the release
hold_no_shared         2     2       lossless sources held at 180 of 200 shared
                                     cells, and again once lossy packets took the
                                     pool to 200 of 200
====================== ===== ======= ==================================================

The XON tests ran in the same run, and their figures are listed below. The
cycles are counted from the first cycle in which the
threshold test alone passes in the model, and the charges over the cycles
from there to the first cycle with no shared cell of class 2 (2,506 cycles in
each run).

===================== ==== ========== ============== ============= ==================== ====== ======
Test                  Seed XON_OFFSET Shared charges XOFF fell     XOFF fell, against   Checks Result
                                                     after         the rule
===================== ==== ========== ============== ============= ==================== ====== ======
xon_under_charges     1    12         100%           2,499 cycles  7 cycles before zero 20,755 pass
                                                                   shared cells
xon_under_charges     2    16         100%           2,499 cycles  7 cycles before zero 20,779 pass
                                                                   shared cells
xon_under_charges_gap 1    12         99.24%         77 cycles     1 cycle after the    20,755 pass
                                                                   first cycle allowed
xon_under_charges_gap 2    16         99.20%         34 cycles     1 cycle after the    20,779 pass
                                                                   first cycle allowed
===================== ==== ========== ============== ============= ==================== ====== ======

No lossy beat waited for TREADY in any of the four runs. In each run the
seven class 2 packets were sent, the XOFF of no other pair was set, and 1,539
to 1,569 lossy packets were dropped with error 9.

Every held packet of the pool tests was taken 6 or 7 cycles before the model
found it room. The random phase saw 20 to 79 XOFF rises of class 2 per run,
and 62 and 57 in ``pools_one_mtu_jumbo``. ``hold_tiny_pools_short`` saw 134
and 142 XOFF rises of class 2 at the ports.

``regs_shared_max`` passed on 3592976, and its log does not print the values
read back. In the run recorded by 245b8d0, before the 20-beat lead, it read
back 8,192 after each of its three writes above CELLS, and CELLS - 1,
CELLS / 3 and 1 after the writes before them. These were not measured again.

The writes of each ``class_cfg_traffic`` run are listed below. The PIFO order
assertion of the design did not fire in any of them.

===== ======= ========= ========= ========= ========= ========== ========
Seed  Writes  Refused   Accepted  Either,   Either,   Arrival    Cycles
              predicted predicted refused   accepted  writes
===== ======= ========= ========= ========= ========= ========== ========
1     825     214       297       175       139       216        315,532
2     526     136       239       107       44        40         274,223
3     698     186       244       174       94        145        294,969
===== ======= ========= ========= ========= ========= ========== ========

An accepted write where busy decides is a new PRIO or RANK taken by a class
with traffic. The refusals of a class known to be busy numbered 63, 12 and
47. A run took 49.6 to 52.1 s of wall time. ``many_flows_reduced`` seed 2 peaked
at 210 of its 268 window cells and ``many_flows`` seed 1 at 202 of 3,684, so
the window never delayed a packet. The reduced build gives every class a
reserve of 16 cells, so SHARED_CELLS is 520 and the window 268 cells, and the
default build keeps reserves of 64 cells, with a window of 3,684 cells.

After a double-bit error in the flow record, packet next or wheel node
memory, the units can go on to report corrected errors at addresses that the
test never wrote. The Interface Specification leaves the state behind those
memories undefined until reset, and the registers ignore these reports, so
the tests expect ECC_CORR_COUNT at zero.

In ``pools_over_promise`` seeds 1 and 2 gave 244,322 and 195,125 checks,
ending in cycles 136,181 and 116,455. The full buffer held 1,057 and 1,067
charged cells, 33 and 43 of them beyond CELLS, every source took a beat 23
to 26 cycles after the pause was lifted, and the block drained in 7,731 and
7,557 cycles after the last source beat.

The following are not covered by these tests. A double free and a double
allocation cannot be caused from the ports, so AUDIT_CELL, AUDIT_COUNT and
IRQ_STATUS.AUDIT are seen only at zero, or set by a conservation check. The
capture address of the cell link, packet next and wheel slot memories is
checked only against its range, because cell and slot numbers are not visible
at the ports. Errors in two memories in one cycle, and an error in the cycle
of a W1C clear, are not driven. The high-word latch of the 48-bit counters is exercised only with
values below 2^32. The scheduling order, fairness against exact WFQ and
pacing accuracy are measured by the scheduling models, and the ``pace`` and
``shaper`` tests check only the rate rules of Sections 6.4 and 6.5 of the
Interface Specification.
