=======
agt_csr
=======

.. sectnum::

Design
======

``agt_csr`` is the APB4 slave of the block. It holds the class table and
global registers in flops and drives them to the other units, writes and
reads the tier weight table held in ``agt_rank``, fronts the three flow table
copies over the configuration bus, runs the flush
sequence, keeps every statistics counter, and drives the time base, the
init-done and fatal flags and the interrupt. The register map is the one of
the interface specification, Section "Registers". The unit is built from the
modules below.

====================== ==========================================================
Module                 Function
====================== ==========================================================
``agt_csr``            time base, init done, fatal flag, interconnect
``agt_csr_apb``        APB4 protocol, address decode, access sequencing, counter
                       high-word latch, PACE_INTERVAL holding register
``agt_csr_regs``       global registers, class table and its refusal check, tier
                       weight write port, IRQ_STATUS, ECC_CORR_COUNT,
                       STATUS.FLUSH_DONE
``agt_csr_errors``     ECC_INJECT, the two error captures, ECC_FATAL_COUNT,
                       audit registers and the conservation check
``agt_csr_cfg``        configuration bus master, one operation at a time
``agt_csr_flush``      four-step flush sequencer
``agt_csr_stats``      class, source and error drop counters
``agt_csr_cnt_bank``   bank of counters sharing one adder
``agt_csr_flow_bytes`` per-flow byte counters in a 1R1W RAM
``agt_csr_pkg``        register map constants and the decoded access type
====================== ==========================================================

APB access
==========

An access is captured in its first access-phase cycle, decoded in the second
and executed in the third. A register or counter access ends with PREADY in
the fourth cycle, which gives three wait states. A flow table access and a
flow counter low-word read run further steps before the response, as listed
below. PREADY is low in every cycle in which ``i_rst_n`` is low.

The table below gives the cycle of PREADY, counted from the first
access-phase cycle as cycle 1.

============================== ===========================================================
Access                         PREADY in cycle
============================== ===========================================================
global, class, tier, counters  4
flow counter high word         4 once init is done
PACE_INTERVAL write            4 once init is done
FLOW_CFG read or write,        7 + the cycles from ``o_cfg_valid`` to the last
PACE_INTERVAL read             ``i_cfg_ack``, plus any wait for the bus and for init
flow counter low word          8, plus one cycle for each cycle with an ``out_stat``
                               event while the read waits for the RAM read port,
                               plus any wait for init
any access ending in PSLVERR   4
============================== ===========================================================

Errors are decided before the wait for init, so an access that ends in
PSLVERR never waits. A write that ends in PSLVERR changes nothing, and the
read data of an error or of a write is zero.

Access errors
=============

An access ends with PSLVERR in the cases below.

==================================================== ================================
Case                                                 Regions
==================================================== ================================
address not in the map, or PADDR[1:0] not zero       all
write with PSTRB not all ones                        all
write to a read-only word                            ID, STATUS, ECC_CORR_COUNT,
                                                     FREE_CELLS, SHARED_USED, TIME,
                                                     ERR_COUNT, ECC_FATAL_COUNT,
                                                     AUDIT_COUNT, AUDIT_FREE,
                                                     AUDIT_OWNED, AUDIT_CHARGED,
                                                     OCC_CELLS, HDRM_USED,
                                                     all counters
tier at or above TIERS                               tier table
flow at or above FLOWS                               flow table, flow counters,
                                                     FLUSH_CTRL write
FLOW_CFG write with TIER at or above TIERS           flow table
CLASS_CFG write refused (Section 4.1)                class table
CONST_VALUE write with bit 31 set (Section 4.1)      class table
INV_WEIGHT write, bits 15:13 not zero (Section 4.2)  tier table
write that leaves an enabled lossless class without  CLASS_CFG, MIN_CELLS, HDRM_CELLS,
a pool for a packet of MTU size (Section 4.1)        SHARED_CELLS, MTU
FLUSH_CTRL write while STATUS.FLUSH_BUSY is set      FLUSH_CTRL
arming ECC_INJECT write refused (armed, memory       ECC_INJECT
number above 6, bit out of the code)
==================================================== ================================

A read of FLUSH_CTRL returns zero without an error. A write to FLOW_COUNT
above FLOWS stores FLOWS, and a write to SHARED_CELLS above CELLS stores
CELLS.

Tables
======

Class table
-----------

The class table is eight ``class_cfg_t`` entries in flops, driven on
``o_class_cfg`` (1,440 bits). A write takes effect on the output in the cycle
after the access is executed. The table stays in this unit, because five
units (agt_admit, agt_pace, agt_rank, agt_tiers and agt_pifo) read it and
the refusal checks below compare all eight entries on every write.

A CLASS_CFG write is refused when its program is above 4, whether the class
is enabled or not. It is also refused when the written class is in use after
the write and another class in use has the same priority and either a
different program or a tag program (START_TAG or FINISH_TAG). A class is in
use while it is enabled, busy or charged with cells. The written class counts
as enabled when the write sets ENABLE, and as busy or charged by its state in
the execute cycle. It is not compared with its own old setting. A CLASS_CFG
write that changes PRIO or RANK of a busy class is refused as well. That rule
looks at BUSY alone, so a class that holds cells but is not busy can be moved.

The state of the other units enters the check through the inputs below.

========================= ================================================ ===================
Input                     Source                                           Use
========================= ================================================ ===================
``i_class_busy[c]``       OR, in ``agt_top``, of the busy registers of     in use, and the
                          ``agt_rank`` (flows from the read of their       PRIO and RANK lock
                          class to their append) and ``agt_tiers``
                          (appends offered and non-empty lists)
``i_occ.class_cells[c]``  class occupancy register of ``agt_admit``        in use when not
                          (OCC_CELLS), all pools                           zero
========================= ================================================ ===================

Both are used in the execute cycle without a further register, so a write is
checked against the state of the cycle in which it is executed, as the
interface specification requires (Agouti-TM Interface Specification, Section
6.3). A copy of the occupancy one cycle old would change two outcomes. A write
executed in the cycle in which the last cell of a class is released would be
refused. A write executed in the cycle in which the first cell of the written
class is charged would be accepted, and it could leave a disabled class with a
packet on a priority it shares with a tag class. The zero test of each 14-bit
count runs beside the priority compare and adds one input to each in-use
term. ``make pnr-agt_csr_regs`` on 11c7eca, with the occupancy term and the
INV_WEIGHT refusal, passes with 43,929 instances, a setup slack of +25.0 ps at
WC and +516.0 ps at BC on the port path from ``i_req`` to ``o_flush_start``,
and a hold slack of +27.5 ps and +21.0 ps. CLASS_CFG bit 16 reads ``i_class_busy`` of the class and is
ignored on a write.

Only the rule among enabled classes is an invariant of the table, and
``ap_shared_prio`` checks it. Busy and occupancy come from other units and
change without a write, so ``ap_written_class_alone`` checks instead, after
every accepted CLASS_CFG write, that the written class, if in use, shares its
priority in conflict with no class that was in use in the execute cycle.

Note that a packet whose admission decision falls in the execute cycle of a
write that disables its class is charged in the next cycle, which the check
does not see. A single write that both disables a class and moves it onto a
priority held in conflict by a class in use is then accepted, as the
specification requires, and leaves that packet to be ranked on the shared
priority. The procedure of the specification, which clears ENABLE first and
changes PRIO or RANK only once OCC_CELLS and BUSY read zero, does not meet
this case, because the packet is charged before OCC_CELLS is read.

A CONST_VALUE write with bit 31 set is refused. CONSTANT values then lie in 0
to 2^31 - 1, where the serial order of ``agt_pifo`` and ``agt_tiers`` is the
unsigned order and is total, so CONSTANT classes that share a priority can be
given any accepted values and changed at any time. The check is bit 31 of
PWDATA alone, with no dependence on the class state.

A write to CLASS_CFG, MIN_CELLS, HDRM_CELLS, SHARED_CELLS or MTU is refused
when after it an enabled lossless class would have MIN_CELLS, HDRM_CELLS and
SHARED_CELLS all below ``ceil(MTU/256)`` cells. The check forms the values the
write would leave (SHARED_CELLS held at CELLS, as stored) and compares every
class, eight 14-bit compares against a 7-bit cell count in each of three
pools. The limit on SHARED_CELLS is applied in the check apart from the
write, and the two must be kept equal.

Tier weights
------------

The inverse weight table has 256 entries indexed by the list ``{class,
tier}``. It is read only by the rank stage and the virtual time of
``agt_rank``, so it is held there (``agt_rank_weights``) and reaches no other
unit. Only tiers below TIERS are stored, in flops that reset to 1, and the
entries for tiers at or above TIERS are the constant 1. ``agt_csr`` keeps no
copy. It writes the table and reads it back through the narrow port below.

=================== ===== ===== ========================================================
Port                Dir   Bits  Function
=================== ===== ===== ========================================================
o_weight_wr_valid   out   1     write in the execute cycle of an accepted tier write
o_weight_wr_list    out   8     list of the write, from the decoded access
o_weight_wr_value   out   16    new inverse weight
o_weight_rd_list    out   8     list of the access, from the captured address
i_weight_rd_value   in    16    registered table entry of ``o_weight_rd_list``
=================== ===== ===== ========================================================

A write with any of bits 15:13 set is refused with PSLVERR and leaves the
entry unchanged, so every entry holds 0 to 8,191 and ``L x INV_WEIGHT`` stays
below 2^27 (Agouti-TM Interface Specification, Section 6.3). Bits 31:16 are
ignored, as in every register. The check is the OR of those three bits of
PWDATA and is decided in ``agt_csr_regs`` beside the CONST_VALUE check.

The write strobe is decoded from the registered access of the execute cycle.
It takes the three bits directly and not through the combined refusal, whose
class and fit checks are deeper and never apply to a tier write, so the
strobe is high exactly when the tier write ends without PSLVERR. The
assertions ``ap_weight_write_kept`` and ``ap_weight_write_range`` check both
facts. ``agt_rank`` loads the entry at the end of the execute cycle,
the same edge at which the register in ``agt_csr`` was loaded when the table
sat here. A decision made in the cycle after the write uses the new weight,
as the interface specification requires (Section "Table writes under
traffic").

A read uses no extra cycle. The list is taken from the address captured in
the first access-phase cycle, and ``agt_rank`` registers the entry in the
decode cycle, so ``i_weight_rd_value`` is valid in the execute cycle, where it
is taken as the read data. A tier access has PREADY in cycle 4 as before.

Flow table
==========

The flow table copies sit in ``agt_admit`` (valid, class, flushing),
``agt_rank`` (class, tier) and ``agt_pace`` (pace interval). ``agt_csr``
reaches them over one configuration bus, described below.

* ``o_cfg_valid`` is high for one cycle per operation. ``o_cfg`` holds the
  operation from that cycle until the cycle after the last ack.
* Each copy acks once with ``i_cfg_ack`` in the valid cycle or later. Acks may
  come in any order and in different cycles. ``i_cfg_rdata`` is taken from
  each copy in its ack cycle, and a read returns the OR of the three.
* The operation is done in the cycle after the last ack. The next operation
  starts no earlier than the cycle after that, so ``o_cfg_valid`` pulses are
  at least three cycles apart.
* No operation starts before ``o_init_done``.

The operations come from two sources. A FLOW_CFG write sends ``CFG_WRITE``
with the flow, VALID, CLASS, TIER, the held pace interval and ``flushing``
zero. A FLOW_CFG or PACE_INTERVAL read sends ``CFG_READ`` and returns VALID,
CLASS, TIER and FLUSHING, or the pace interval, from the OR of the copies. A
PACE_INTERVAL write only loads the holding register, which resets to zero and
keeps its value across FLOW_CFG writes. The flush sequencer sends
``CFG_FLUSH_SET`` (``data.flushing`` one) and ``CFG_FLUSH_CLR`` (all data
zero). When both sources wait for the bus in one cycle, the flush sequencer
goes first.

Flush
=====

A FLUSH_CTRL write that is accepted clears STATUS.FLUSH_DONE, sets
STATUS.FLUSH_BUSY and runs the steps below.

1. ``CFG_FLUSH_SET`` on the configuration bus, and wait for the three acks.
2. ``o_flush_valid`` with the flow and mode until ``i_flush_ready``.
3. Wait for the ``i_flush_done`` pulse.
4. ``CFG_FLUSH_CLR`` on the configuration bus, and wait for the three acks.

In the cycle after step 4 completes, STATUS.FLUSH_BUSY clears and
STATUS.FLUSH_DONE and IRQ_STATUS.FLUSH_DONE are set. Flow table accesses
during a flush use the bus between the two flush operations and complete
normally. ``i_flush_done`` is expected only in step 3.

Statistics
==========

Class, source and error counters
--------------------------------

Every statistics input is registered once, and each counter moves at the end
of the next cycle. An APB read executed two cycles or more after an event
includes it. The events are counted as below.

=============================== ==================================================
Event                           Counters
=============================== ==================================================
``in_stat`` IN_ENQUEUED         class and source PKTS_IN, BYTES_IN (+len); class
                                CE_MARKS when ``ce`` is set
``in_stat`` IN_DROP_CONG        class and source DROPS
``in_stat`` IN_DROP_ERROR       source ERR_DROPS, ERR_COUNT[err] for err 1 to 9
``out_stat`` with aborted clear class PKTS_OUT, BYTES_OUT (+len), flow bytes
``i_xoff_ev[s][c]``             class ``c`` XOFF_EVENTS, +1 for every source
``i_ecc_corr``, ``o_fatal`` low ECC_CORR_COUNT, +1 for every unit, and
                                IRQ_STATUS.ECC_CORR
``i_ecc_fatal``                 ``o_fatal``, STATUS.FATAL, IRQ_STATUS.ECC_FATAL,
                                ECC_FATAL_COUNT, +1 for every unit
=============================== ==================================================

The 48-bit counters and ERR_COUNT (32 bits) wrap. ECC_CORR_COUNT saturates at
``0xFFFF_FFFF``. Each group of class or source counters that moves on one
event shares one adder over its eight or four entries. XOFF_EVENTS has one
adder per class because several sources can assert in one cycle.

A low-word read returns bits 31:0 and loads bits 47:32 of the same counter,
sampled in the same cycle, into one latch shared by all counters, flow
counters included. Every high-word read returns the latch.

Flow byte counters
------------------

The bytes sent by each flow are kept in a ``FLOWS`` x 48 ``agt_ram_1r1w``
with a read latency of 2. An ``out_stat`` event with ``aborted`` clear is
read in the cycle it arrives, and then passes three stages (A wait, B add,
C write). The read misses the write-backs made in its own cycle and the two
cycles after it, so stage B takes the sum of stage C, of the write made one
cycle before (stage D) or of the write made two cycles before (stage E),
newest first, when the flow matches. Back-to-back events of one flow are
therefore all counted. Events may come every cycle. A low-word APB read
travels the same stages with nothing added and no write, so it returns the
count including every event that entered stage A before it.

The table below gives the use of each RAM port per cycle.

=========== ==================================== =====================================
Port        User                                 Cycle
=========== ==================================== =====================================
write       clear sweep                          every cycle for FLOWS cycles after
                                                 reset, address 0 upwards
write       event write-back (stage C)           three cycles after the event's read
read        event                                the cycle of ``i_out_stat_valid``
read        APB low-word read                    a cycle with no event, after the
                                                 sweep
=========== ==================================== =====================================

No scrubber, flush or configuration operation uses this RAM. Events during
the sweep are not counted, and none can occur because traffic waits for init.
Both ports are held off while ``i_rst_n`` is low.

Memory errors and audit
=======================

Injection
---------

An accepted ECC_INJECT write stores the memory number and the two bit
numbers, and turns them into a 72-bit flip mask in a register, so the units
receive ``o_ecc_inject`` (armed, memory, mask) from flops. Every SECDED
memory has an ``agt_secded_inject`` between its encoder and its RAM write
port. It XORs the mask into the codeword when the injection is armed for its
memory and the port writes, and pulses its unit's bit of ``i_injected`` in
the next cycle. ARM is cleared on that pulse, and the hook itself ignores the
armed flag in the pulse cycle, so exactly one write is changed. The armed
flag is gated with ``o_init_done``, so no sweep write can be hit. The code
width of each memory, which bounds BIT and BIT2, is computed from FLOWS and
CELLS with the SECDED package, as the units compute it.

Capture
-------

Every memory has an ``ecc_capt_t`` input (kind, address, syndrome), valid in
the cycle its unit pulses ``i_ecc_corr`` or ``i_ecc_fatal``. The inputs are
registered once. A capture register that is not valid takes the lowest
numbered memory reporting its kind in that cycle. A W1C clear and a new
error in one cycle leave the new error captured.

While ``o_fatal`` is high, ``agt_csr`` masks ``i_ecc_corr`` and the corrected
kind of every ``ecc_capt_t`` before they reach the count, the capture and
IRQ_STATUS. The units behind memories 2 to 6 read undefined state after an
uncorrectable error and report corrected errors on words never written, and
the mask keeps them out of the registers. A corrected report in the cycle of
the first ``i_ecc_fatal`` pulse is still taken, because ``o_fatal`` rises one
cycle later. Uncorrectable reports are not masked.

Audit
-----

``i_audit`` is registered once. Its fault pulses set the AUDIT_STATUS bits
and IRQ_STATUS.AUDIT, count in AUDIT_COUNT (16-bit saturating halves) and
fill AUDIT_CELL, the double free first when both come in one cycle. The
charged total is the sum of the eight class occupancies, added in two
registered stages. A write of AUDIT_CTRL with CHECK set compares, in its own
execute cycle, the registered listed and owned counts with CELLS and, with
IDLE set in the same write, the owned count with the charged total. It loads
the three snapshot registers and sets CHECK_DONE, IRQ_STATUS.AUDIT_DONE and,
on a mismatch, LOST and IRQ_STATUS.AUDIT.

Time base, init and fatal state
===============================

``o_now`` is zero in the first cycle after reset and counts every cycle,
wrapping at 2^32. ``o_init_done`` is the AND of the six ``i_init_done`` inputs
and the end of the flow counter sweep, registered, so it rises at the
earliest ``FLOWS`` + 1 cycles after reset. ``o_fatal`` is set in the cycle
after any ``i_ecc_fatal`` pulse and held until reset. ``o_irq`` is
``|(IRQ_STATUS & IRQ_ENABLE)`` from flops, gated low while ``i_rst_n`` is low.

Requests that meet
==================

The outcome where two requests meet on one resource or register is given
below.

========================================================= ====================================
Case                                                      Outcome
========================================================= ====================================
flow counter event and APB read in one cycle              event takes the read port, the read
                                                          waits
APB read or event read of a flow whose write-back is      forwarded from stage C, D or E, so
pending or happens in the same cycle                      the newest sum is used
two events of one flow in consecutive cycles              both counted, by forwarding
IRQ_STATUS W1C and a new event of the same bit            bit stays set
FLUSH_CTRL write and completion of a flush                cannot meet, a write while busy
                                                          ends in PSLVERR
flush operation and APB operation both waiting for bus    flush operation first
counter event and a read of that counter in one cycle     read returns the value before the
                                                          event
CLASS_CFG, tier, shaper or pool write and traffic         new value on the outputs, or in the
                                                          weight table, from the cycle after
                                                          execution
========================================================= ====================================

Combinational paths
===================

Two pairs of an input and an output port are joined by logic with no register
between. They were found on commit df21fab, whose agt_csr RTL is that of
034f571, by an OpenSTA search from every input port to the output ports of the
netlist of ``make synth UNIT=agt_csr SYN_PARAMS="FLOWS=1024 CELLS=1024
TIERS=4"``, and by a search of the fan-out of every input port through the
RTL, flattened and mapped to single-bit gates by Yosys and cut at flops and
RAM macros, at that size and at the default size. The gate search takes every
gate input to reach its output, so it misses no pair, and the three searches
give the same pairs. No search was repeated on 75d3605. For this unit its RTL
differs in the refusal of a CONST_VALUE write with bit 31 set and in the RAM
wrappers, which gate their write enable with ``i_rst_n``. The refusal reads
the registered APB request and feeds only registers, and the write enable
gate ends at the memory. Neither adds a path between ports, so the pairs are
the same. The later INV_WEIGHT refusal also reads only the registered APB
request, and it feeds the PSLVERR register and ``o_weight_wr_valid``. It
adds no path from an input port, so the pairs stay the same, although no
search was run after it. The occupancy term of the class check joins
``i_occ.class_cells`` to the same logic that ``i_class_busy`` already
reaches, which ends at the PSLVERR register, the class table and the flush
sequencer's registers. It adds no pair either, and no search was run on it.

The worst setup slack at the slow corner of the paths through each pair is
listed below, from the full-size ``make synth`` of ``agt_top``
(``unit_paths.txt``), as mapped and with high-fanout nets buffered.

=========== ================ ============== ============= =======
Input       Output           As mapped (ps) Buffered (ps) Commit
=========== ================ ============== ============= =======
``i_rst_n`` ``o_apb_pready`` not timed      not timed     75d3605
``i_rst_n`` ``o_irq``        not timed      not timed     75d3605
=========== ================ ============== ============= =======

Paths from ``i_rst_n`` are left out of that report, because the reset is one
unbuffered net before placement (Agouti-TM Synthesis and Timing, Section 6),
so the ``i_rst_n`` rows have no slack.

Verification
============

The unit testbench ``dv/unit/csr/tb_csr.sv`` runs the unit at FLOWS 3000,
CELLS 2048 and TIERS 20, so that the flow and tier range checks fall inside
the address space. It has an APB master that checks every access for at least
one wait state, three configuration bus responders that ack after random
delays of 0 to 5 cycles and keep their own fields, a flow queue responder for
the flush port, and a register map model written from the interface
specification. Every access is compared with the model for PSLVERR and read
data, and the table outputs are compared with the model between accesses.
The weight table is an instance of ``agt_rank_weights`` on the weight port,
as in the top level, and its whole output is compared with the model.

The test runs the cases below in order.

============================== =================================================================
Case                           Checks
============================== =================================================================
reset                          PREADY and ``o_irq`` low in reset, an ID read in the first
                               cycle after reset, reset values of every register and counter
one-cycle reset                eight more copies at FLOWS 64, beside the reset and init cases,
                               from random power-up state with a single reset edge: PREADY
                               and ``o_irq`` low in that reset cycle, then no configuration,
                               flush, weight or injection output, no fatal state and the time
                               base from zero until ``o_init_done`` follows the sweep, then
                               55 reads of all copies in step (reset values of the global,
                               memory error, audit and class registers, class counters, and
                               flow counters cleared over their random contents)
init                           a flow table read waits until ``o_init_done``, which rises only
                               after every unit input and the sweep
read and write                 every writable register with random data (bits 15:13 cleared in
                               half of the tier writes), FLOW_COUNT limit, SHARED_CELLS at
                               CELLS, CELLS + 1, 0x3FFF, a random value above CELLS and one at
                               or below it, table outputs
errors                         read-only writes, map holes, unaligned addresses, bad strobes,
                               tier and flow ranges, FLOW_CFG tier range (no bus operation
                               issued), FLUSH_CTRL flow range, 300 random addresses
class rule                     tag classes on one priority, different programs on one
                               priority, programs above 4, several ARRIVAL classes on one
                               priority accepted, 300 random CLASS_CFG writes
CONST_VALUE                    0x80000000, 0xC0000000 and 0xFFFFFFFF refused with the old value
                               read back, 0x00000000 and 0x7FFFFFFF accepted and read back, on
                               every class and on an enabled busy CONSTANT class, 40 random
                               values
INV_WEIGHT                     on one list of every class, 0x2000, 0x2001, 0x4000, 0x8000,
                               0xA000, 0xFFFF and 0xFFFFE000 refused with the old value read
                               back and no weight table write, 0x1FFF, 0 and a small value
                               accepted, 0xFFFF1FFF read back as 0x1FFF and 0x10000 as 0,
                               lists of tier 0 and TIERS - 1, 60 random values
class busy                     PRIO and RANK of a busy class refused, enable, lossless and
                               alpha accepted, a disabled busy class against enabled
                               classes and tag programs, BUSY read back, changes accepted
                               once idle, 400 random CLASS_CFG writes under random busy
                               vectors
class cells                    a disabled tag class with one cell against another class
                               taking its priority with either tag program or ARRIVAL
                               (refused), accepted once the count is zero; the same for a
                               PACING class with 300 cells against ARRIVAL and CONSTANT
                               (refused) and PACING (accepted); the written class in use
                               by its own cells; PRIO and RANK of a class with 0x3FFF cells
                               but not busy accepted; each of the 14 count bits alone, for
                               another class and for the written class; the count changed
                               at the start of the execute cycle, from 1 to 0, 0 to 2, 0 to
                               1 and 4 to 0; 400 random CLASS_CFG writes under random busy
                               vectors and occupancies, one in six with the count changed
                               in the execute cycle
lossless fit                   each of CLASS_CFG, MIN_CELLS, HDRM_CELLS, SHARED_CELLS and MTU
                               refused and accepted at the 36-cell boundary of an MTU of
                               9,216 bytes, MTU 0, 1 and 16,383, disabled and lossy classes
                               unchecked, 400 random writes of limits near the boundary
flow table                     170 random FLOW_CFG and PACE_INTERVAL writes with read-back,
                               each copy's stored entry, the holding register kept across
                               FLOW_CFG writes
flush                          four flushes: bus order, STATUS.FLUSH_BUSY, a second
                               FLUSH_CTRL refused, FLUSHING read back during the flush, flow
                               table accesses during the flush, STATUS and IRQ_STATUS
                               FLUSH_DONE, ``o_irq``, W1C
counters                       random ``in_stat``, ``out_stat``, XOFF and ECC events with
                               several pulses per cycle, flow counter reads under traffic
                               bounded by the model, exact reads of every counter afterwards
latch                          270,000 maximum-length events to one class and one flow, then
                               low-word reads followed by other counters' high words
fatal                          ``o_fatal`` set and held, STATUS.FATAL, IRQ_STATUS.ECC_FATAL,
                               ECC_FATAL_COUNT, ``o_irq``; corrected reports before the fatal
                               state and in the cycle of the first uncorrectable report
                               counted and captured; 20 cycles of corrected reports after it,
                               before and after W1C clears of ECC_CORR_CAPT and
                               IRQ_STATUS.ECC_CORR, leaving the count, the capture, the status
                               and ``o_irq`` unchanged; 60 rounds of random capture inputs in
                               the fatal state, capturing uncorrectable errors only
memory errors                  an injection armed during init reaches the units only after
                               it; every memory number with BIT and BIT2 at and past the code
                               width, equal bits, memory 7 and a second arming refused; the
                               flip mask on ``o_ecc_inject``; ARM cleared by a unit's done
                               pulse or a disarming write; 200 rounds of random capture
                               inputs on all memories with reads and W1C clears; an error in
                               the cycle of a clear captured
audit                          conservation checks with an exact sum, one cell short and one
                               over, the idle comparison equal and two cells over, the
                               snapshots, fault capture with the double free first, W1C of
                               AUDIT_CELL and AUDIT_STATUS, 100 random fault pulses, both
                               counts saturated by 66,000 pulses, ``o_irq``
reset in operation             reset during a flush with stats running and a flow access
                               waiting, first-cycle access, flow counter read waits for init
                               and reads zero
============================== =================================================================

The class cases from the class rule case to the lossless fit case run with
no cells charged, so that their stated outcomes depend on ENABLE and BUSY
alone. The occupancy is random before and after them.

The register map model covers every word of the global region, so the 300
random accesses of the errors case also reach the memory error and audit
registers. The results of ``make unit-csr`` on the four seeds in
``dv/unit/csr/seeds``, measured on c64cc04, are listed below with the counts
that each log prints.

===== ====== ======= ============== ======
Seed  Checks Flushes Bus operations Result
===== ====== ======= ============== ======
1     15,657 4       589            PASS
7     15,757 4       584            PASS
42    15,604 4       583            PASS
1234  15,676 4       587            PASS
===== ====== ======= ============== ======

The class cells case was run against the agt_csr_regs of 82c068a, whose
check counts a class in use only while it is enabled or busy. It fails seed 1
on its first refused write, a FINISH_TAG class taking the priority of a
disabled START_TAG class with one cell. With the tag writes taken out of a
copy of the test, it fails on the first write of the PACING part instead.
Five more faults were planted in copies of agt_csr_regs and run on seed 1,
and each was caught, as listed below.

============================================ ========================================
Fault                                        Caught by
============================================ ========================================
occupancy taken from a register one cycle    first execute-cycle case, 1 to 0 (PSLVERR
old                                          high)
occupancy required in both the execute cycle execute-cycle case 0 to 2 (PSLVERR low)
and the cycle before
written class not counted by its own cells   ``ap_written_class_alone``
count bit 13 left out of the zero test       bit loop, bit 13 (PSLVERR low)
cells counted in the PRIO and RANK lock      written class moved while holding its
                                             own cells (PSLVERR high)
============================================ ========================================

The INV_WEIGHT case was checked against the RTL of agt_csr_regs before the
refusal. Run first, it fails every seed on the first write of 0x2000 (PSLVERR
low). In its place in the order, the random tier writes of the read and write
case fail every seed first.

Injected faults in the forwarding path, the class rule, the
high-word latch, the ack collection and the ECC pulse count were each caught
by the test or by the unit's assertions. Three faults planted in a copy of
``agt_csr_errors`` (capture priority reversed, no capture in the cycle of a
clear, equal BIT and BIT2 accepted) were each caught by the test on seed 1.
The same test run against ``agt_csr`` without the corrected-error mask fails
every seed on the first ECC_CORR_COUNT read in the fatal state. Two faults
planted in a copy of ``agt_csr_regs``, with the INV_WEIGHT case run first,
were caught on seed 1. A strobe without the refusal trips
``ap_weight_write_range``, and without the weight assertions the test
counts one table write for a refused 0x2000. PSLVERR left low on a refused
write trips ``ap_weight_write_kept``.
