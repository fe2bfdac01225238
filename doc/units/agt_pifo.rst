========
agt_pifo
========

.. sectnum::

Design
======

``agt_pifo`` keeps one entry for every list that holds a PIFO entry, sorted
earliest key first in a register array of ``ENTRIES`` entries (256 at full
size, 32 at the reduced size, 8 for formal). An entry is a ``pifo_entry_t``,
``{prio_inv, value, list}``, and the class of an entry is ``list[7:5]``. The
full key of an entry is ``{prio_inv, value, tie}`` (``pifo_key_t``), where
``tie`` is the entry's ``list`` when its class is on a tag program (START_TAG
or FINISH_TAG) and zero otherwise. Keys compare by ``prio_inv`` first,
smaller first, then by ``value`` as a 32-bit serial number (``serial_lt``),
so values may wrap, and then by ``tie``, smaller first. Among equal full keys
the entry pushed first stays ahead, so equal tags leave in list order and
equal values of the other programs in the order they entered. A push of a
class on a tag program has its value taken against the virtual time ``V`` of
its class before it is placed (Section 6), so that the tags of one priority
stay within one range of fewer than 2^31 values.

The unit works in two-cycle slots and makes one fused replace in every slot:
an optional pop and an optional push. Phase A is the first cycle after reset
and every second cycle after it, and phase B is the last cycle of the slot
(``o_slot_end`` high). The unit is built from ``agt_pifo`` (slot control,
second-level select, replace decision) and one ``agt_pifo_group`` per group
of entries (compare, age check, first-level select, raise, clamp and shift of
its own entries).

Pipeline
========

The array is written only at the end of phase B, so both cycles of a slot see
the same array. The table below gives the work of each phase.

======= =====================================================================
Phase   Action
======= =====================================================================
A       Tag window and age check of the push key, age check of every entry,
        per-entry eligibility from the class flags, first-level find-first
        in every group of ``G`` entries for the first eligible entry and the
        first eligible entry of an under-minimum class, second-level
        find-first over the groups, the candidate entry, and the pop position
        as one-hot and thermometer codes. All results are registered, and
        every group registers its own copy of the push key.
B       Full-key compare of the push key against every entry, compare result
        of the candidate, bypass decision, raise, age clamp and shift.
        ``o_pop_valid``, ``o_pop`` and ``o_push_ready`` are driven, and the
        array is written at the end of the cycle.
======= =====================================================================

The group size is ``G = 2^ceil(log2(ENTRIES)/2)``, which gives 16 groups of 16
at full size, 4 groups of 8 at 32 entries and 2 groups of 4 at 8 entries.
``ENTRIES`` must be a power of two of at least 4.

The selection over the array does not depend on the push key, so both levels
of it are made in phase A, and phase B starts from registered pop positions.
The push key is compared in phase B, because the tag window makes it late in
phase A. The push arrives with the input delay of the port, and the window
adds a class select, a 32-bit subtract, a decode of three bits and a mux.
Each group keeps its own copy of the key, so that the key drives the compares
of its own entries only. The longest phase A paths are the tag window of the
push key into these copies, and the two-level find-first followed by the
256-way candidate mux and the priority compare that marks the entries to
raise. The longest phase B path is the 32-bit serial subtract of the push key
against an entry, beside which the value equality and the 8-bit tie compare
settle earlier, followed by the 256-input AND-OR that gives the compare
result of the candidate, the bypass decision and the 4-way shift mux of each
entry, with the fanout of the decision to every entry. Each group shifts its own entries
and takes the neighbour entries at its ends from the groups beside it. The
first entry of the array never shifts down, and the head group is marked by
its ``HEAD`` parameter rather than a port, so that synthesis removes that
shift mux. Given as a port, the constant left the mux in the netlist with a
constant select, which the layout resizer does not buffer.

At 256 entries ``make synth UNIT=agt_pifo`` gives a worst setup slack at WC
of +458.7 ps as mapped and +526.4 ps with high-fanout nets buffered, with
262,325 cells. The worst path as mapped runs from ``class_tag_r`` through the
phase B compare, the bypass decision and the shift to ``valid_r``.
``make pnr-agt_pifo`` at ``ENTRIES=32`` on 43d8603 passes with 112,628
instances, a setup slack of +173.5 ps at WC and +1,006.1 ps at BC, and a hold
slack of +56.8 ps and +40.0 ps, on the path from ``class_tag_r`` to
``o_pop``. ``make gate UNIT=agt_pifo`` passes on its netlist, with 9 control
bits known for 256 cycles after reset.

Interface
=========

The ports between ``agt_tiers`` and ``agt_pifo`` are listed below.

=============== ===== ============================================================
Port            Dir   Timing
=============== ===== ============================================================
i_push_valid    in    Valid/ready. A push is considered in a slot only if it is
i_push                valid in phase A. It must stay valid and stable until
o_push_ready    out   ``o_push_ready``, which is high only in phase B.
o_pop_valid     out   Valid only, one cycle in phase B. The receiver must take it.
o_pop                 ``o_pop`` carries the popped entry with its clamped value.
i_pop_ready     in    Sampled in phase B. High allows a pop in the next slot.
o_slot_end      out   High in phase B.
=============== ===== ============================================================

``i_class_paused``, ``i_class_over_max``, ``i_class_under_min``,
``i_port_over_max``, ``i_class_max_short``, ``i_class_max_near``,
``i_port_max_short``, ``i_port_max_near``, ``i_budget_ok``,
``i_budget_near``, the program of
each class in ``i_class_cfg``, ``i_now`` and ``i_vtime`` are also sampled in
phase B and apply to the next slot. An entry of class ``c`` is eligible when
``i_class_paused[c]``, ``i_class_over_max[c]`` and ``i_class_max_short[c]``
are low, and ``i_class_max_near[c]`` is low or the pop of the sampling cycle
was not of class ``c``. A class uses time values when its program is
``RANK_ARRIVAL`` or ``RANK_PACING``, and breaks ties by list when it is
``RANK_START_TAG`` or ``RANK_FINISH_TAG``.

The short and near flags from ``agt_pace`` include the charge of every pop
but the one made in the cycle they are sampled. That pop is covered by the
hold: a class within one packet of its maximum (near) is not eligible in the
slot after its pop, and the port near flag with a pop in the sampling cycle
stops the pop of the next slot. A maximum bucket then goes below zero by at
most one packet, and a class, or the port, with at least ``MTU + 20`` bytes is
never held.

Replace rules
=============

A pop is allowed in a slot when ``i_pop_ready`` and ``i_budget_ok`` were high,
``i_port_over_max`` and ``i_port_max_short`` were low, and
``i_port_max_near`` and ``i_budget_near`` were low or there was no pop in
the sampling cycle. ``i_budget_near`` marks a beat budget one beat short of
the lead, so the hold takes the pop of the sampling cycle as one beat. It
works as the port near flag does. The selection applied to a sequence of keys
takes the first eligible entry of an under-minimum class if there is one, and
otherwise the first eligible entry.

1. The push key is placed behind every entry whose full key is at or ahead of
   it.
   The selection is applied to the array and the push key together. If it
   picks the push key, the slot pops the push key (bypass) and the array
   stays as it is.
2. Otherwise, if the selection picks an array entry ``p``, that entry is
   popped. Every entry ahead of ``p`` with the priority of ``p`` whose class
   is not on a tag program is raised to the value of ``p``. The push key, if
   any, is then inserted by key, except that a push key of the priority of
   ``p`` whose class is not on a tag program and that would land ahead of
   ``p`` takes the value of ``p`` and its place.
3. Otherwise the push key, if any, is inserted by key, unless the array is
   full, in which case ``o_push_ready`` stays low and the push waits.

The raise keeps the array sorted because the raised entries form the tail of
the run of their priority ahead of ``p``, and their ``tie`` is zero, as is
that of ``p``, since classes in use that share a priority share a program. It
only changes values when classes that share a priority use time values or
CONSTANT and one of them is blocked, or when a class under its minimum is
served ahead of an eligible class of its priority. Entries of a tag program
are never raised. A raised entry keeps its own list as ``tie``, so it could
land behind an entry that follows ``p`` with the same value and a lower list.
A tag program has its priority to itself when the class table rules are met,
so entries ahead of ``p`` of its priority are of its own class and as
eligible as ``p``. Without the raise, a push key that lands ahead of ``p``
is simply inserted ahead of it. A bypass does not raise.

Age clamp
=========

In every slot, the value of every entry of a class that uses time values and
lies at or before ``T = now - 2^30`` (``now`` as sampled for the slot) is
written as ``T``. A push key of such a class is clamped the same way before it
is placed, and the compare counts the clamped entries of its priority as tied
with it. Clamping raises a prefix of the run of each priority to one value,
so the array stays sorted, and it costs no slot.

Tag window
==========

``i_vtime`` carries the virtual time ``V[c]`` of every class from
``agt_rank``. The unit samples it in phase B with the other slot inputs and
registers, for every class, ``V``, ``V + 2^29 - 1`` and ``V - 2^30``. The
push of a slot is taken against the ``V`` of its class sampled in the cycle
before the phase A of that slot, so a push taken with ``o_push_ready`` in
cycle ``t`` used ``i_vtime`` of cycle ``t - 2``. A push that waits for a full
array is taken again in every slot against the ``V`` of that slot.

A push whose class is on a tag program in the slot has its value ``T`` taken
as the table below gives, with ``d = T - V`` as a 32-bit unsigned number.
Values of the other programs are not changed.

============================================ ====================
``d``                                        Value taken
============================================ ====================
below 2^29 (``T`` less than 2^29 ahead)      ``T``
2^29 to 2^31 - 1                             ``V + 2^29 - 1``
2^31 to 2^32 - 2^30 - 1                      ``V - 2^30``
2^32 - 2^30 and above (``T`` at most 2^30    ``T``
behind)
============================================ ====================

The value taken is compared with the entries, held in the array, and
carried by ``o_pop`` when the push is popped, also by bypass. Only the top
three bits of ``d`` select the row, so the push path gains a subtract, a
decode of three bits and a mux. Entries already in the array keep their
values when ``V`` moves on. The Interface Specification, Section 6.3, shows
that with this window the tags of one priority stay within fewer than 2^31
values, given that ``V[c]`` never passes the ``V`` that a held list of the
class entered with by 2^29 or more, and that no two classes in use with a
tag program share a priority.

State and collisions
====================

The unit has no memory. The table below lists its registers.

================== ================ =============================================
Register           Reset            Written
================== ================ =============================================
entry_r            none             end of every phase B
valid_r, count_r   empty            end of every phase B
phase_r            phase A          every cycle
slot inputs        0 (no pop, no    end of every phase B
                   eligible class)
vtime_r and the    none             end of every phase B
window edges
group results      0                end of every phase A
group push key     none             end of every phase A
selection          found bits 0     end of every phase A
================== ================ =============================================

The sampled ``V`` and the group copies of the push key are not reset. No
class is on a tag program in the first slot after reset, and every compare
result is gated by the valid bit of its entry.

A push of a list that is already in the array is a protocol error of the
sender and is caught by the one-entry-per-list assertion. Pops, pushes, raises
and clamps of one slot all act on the same write, so no two requests meet on
an entry.

Latency
=======

A push that is valid in phase A is in the array, or popped, at the end of
phase B of the same slot. With eligible entries and the pop allowed, exactly
one pop is made every two cycles, including the case where one list is pushed
back in every slot.

Assertions
==========

The array is sorted, valid entries form a prefix, ``count_r`` matches the
valid entries, every list appears at most once, a pop is of an eligible
class, a near class is not popped in the slot after its pop, pops and push
transfers happen only in phase B, the push stays stable until taken, a bypass never
comes with an array pop or insert, every entry ahead of a popped entry is
valid, and every push of a tag class that is taken lies from ``V - 2^30`` to
``V + 2^29 - 1`` of the sampled ``V`` of its class (``ap_push_window``).
Each group checks that its pop position is one-hot, that the positions
ahead of it form a prefix, and that its compare results form a prefix in
phase B of a slot with a push.

Combinational paths
===================

An OpenSTA search from every input port on the netlist of ``make synth
UNIT=agt_pifo SYN_PARAMS="ENTRIES=32"`` and a search through the RTL in Yosys
gates, at that size and at the default size, both on commit df21fab (whose
agt_pifo RTL is that of 034f571), find no input port of agt_pifo that reaches
an output port without a register between. No search was repeated on 75d3605.
For this unit its RTL differs only in the reset of the group stage registers,
which adds paths from ``i_rst_n`` to those registers alone, so the unit still
has no such path. No search was run on the RTL with the tag window either.
Its new input ``i_vtime`` ends in the slot registers, and the window on
``i_push`` ends in the group copies of the push key and in ``push_r``.

Verification
============

``dv/unit/pifo`` runs two instances side by side, at 256 and at 8 entries,
each against a sorted-list model written from the rules above. Every slot
checks the pop and the push handshake, and the whole array is compared with
the model after every slot. The stimulus covers random pushes, pops and
re-pushes across every fill level, full and empty arrays, ties, values across
the wrap of the 32-bit space, a paused class at the head, slots with nothing
eligible, the bypass with one list pushed back in every slot, an
under-minimum class against a high-priority list pushed back in every slot,
the push, pop and raise in one slot (array X(class 1, 100, over maximum),
Y(class 2, 300) at one priority with arrival values, push Z(200) in the slot
that pops Y, result [X(300), Z(300)]), equal keys (four lists of a
FINISH_TAG class pushed with one tag in the order of tiers 7, 3, 0, 5 leave
as 0, 3, 5, 7, a list pushed back with an equal tag goes ahead of a higher
list, and three lists of one CONSTANT value pushed back in every slot leave
in turn, 5, 1, 3, 5, 1, 3), random traffic with tags within three values, at
one priority shared by four START_TAG classes and another shared by four
FINISH_TAG classes, the decision rate, the charge hold (a
near class re-pushed every slot is never popped in two slots running while
another class fills the slots between, and a near port pops at most every
other slot, as does a near budget), random short and near flags in the
model, and the age clamp after a jump of the time base.

``i_vtime`` is driven forward only. It follows the tags of its class as they
are popped, moves to the tags of a new class table over idle slots, and is
random in every phase A, where it is not sampled. The model takes every tag
against the ``V`` of the slot as Section 6 gives it. The tag window is
checked by three more cases. The first pushes one list at each edge of the
window (``d`` of 2^29 - 1, 2^29, 2^31 - 1, 2^31, 2^32 - 2^30 - 1 and
2^32 - 2^30) into the array, checks the value held and the pop order, pushes
them again by bypass and checks the value popped, and checks that a class
is taken against its own ``V`` and that a CONSTANT value is not changed. The
second pushes two lists of a FINISH_TAG class at ``V + 100`` and
``V + 2^29 - 1000``, moves ``V`` on by 2^28, and pushes a list 2^31 - 2^26
behind it. As pushed, the three tags span more than 2^31, and the unit
without the window fails ``ap_le_prefix`` on every seed. With it, the lagging
list is held at ``V - 2^30``, keeps that value while ``V`` moves on by a
further 2^28 - 2^16, and leaves first. The third runs random traffic with one
tag class per priority and tags from 2^31 behind ``V`` to 2^31 - 1 ahead of
it, while ``V`` moves on by up to 2^27 a slot and never reaches 2^29 past the
``V`` that a held list of its class entered with. Every seed takes tags on
both sides of the window, 77 and 165 of them at 256 entries on seed 1, and
fails if either side is never taken. Both instances start
from random power-up state with a single reset cycle. Sixteen further 8-entry
units, idle and each in phase A or B at random when the reset cycle comes,
must show no pop, no push ready and a zero count from the state the reset
edge leaves through the 64 cycles after it.
The results are below.

======================================== ============ ========
Run                                      Seeds        Result
======================================== ============ ========
``tb_pifo``, 256 and 8 entries           1, 7, 42,    pass
                                         1234
======================================== ============ ========

A copy of the unit with the tie left out of every key (``key_of`` returning
a zero tie) fails every seed, first in the random traffic.

The proofs at 8 entries are described in Agouti-TM Formal Verification,
section 2 (PIFO at 8 entries).
