===================================
Agouti-TM Formal Verification
===================================

.. sectnum::

Method
======

Two units are checked with SymbiYosys at small sizes: ``agt_pifo`` at 8
entries and the cell buffer free list (``agt_cellbuf_freelist``) at 16 cells.
Each unit is instantiated in a formal wrapper that holds the environment
assumptions, the auxiliary state, the properties and the cover statements.
The wrapper reads the unit's registers by hierarchical reference, so the RTL
carries nothing for the proofs.

Yosys takes only immediate assertions, so every property is written twice in
the same wrapper: as an immediate assertion under ``FORMAL`` and as a
concurrent SVA property otherwise. The concurrent form is run in Verilator by
a random testbench that drives the wrapper within the same assumptions, which
Verilator checks as assertions. Formal traces start in reset, and every
property is checked in every cycle with reset released.

Three kinds of task are run. A ``prove`` task is k-induction. Its base case
checks every property on every trace from reset to depth k, and its
induction step shows that k cycles in which every property holds, from any
state, are always followed by a cycle in which they hold too, so the result
holds at every depth. A ``bmc`` task checks every property on every trace
from reset up to its depth. A ``cover`` task finds a trace from reset to each
cover statement. Properties marked as lemmas in the tables below are the
strengthening that the induction step needs, and they are checked like the
others in every task, except that the PIFO proof gives each group of
properties its own task (Section 2.3).

The files are listed below.

=================================================== =========================================
File                                                Contents
=================================================== =========================================
``dv/formal/pifo/agt_pifo_fv.sv``                   PIFO wrapper, properties in both forms
``dv/formal/pifo/agt_pifo.sby``                     PIFO tasks ``prove_*``, ``bmc``, ``cover``,
                                                    ``class_change``, ``class_free``
``dv/formal/freelist/agt_cellbuf_freelist_fv.sv``   free list wrapper, properties in both forms
``dv/formal/freelist/agt_cellbuf_freelist.sby``     free list tasks ``prove``, ``refill``,
                                                    ``bmc``, ``cover``
``dv/formal/sim/tb_pifo_fv.sv``                     random PIFO run of the concurrent form
``dv/formal/sim/tb_cellbuf_freelist_fv.sv``         random free list run of the concurrent form
``dv/formal/sim/pifo.f``, ``freelist.f``            file lists of the two runs
``dv/formal/run.sh``                                parallel runner and summary
=================================================== =========================================


PIFO at 8 entries
=================

Environment
-----------

Eight lists exist, one per entry: classes 0 to 3 with tiers 0 and 1 (list
``{class, tier}`` with ``list[7]`` and ``list[4:1]`` zero). The wrapper keeps
a held bit per list, set when a push is taken and cleared by the pop of that
list. A class is busy in a cycle if one of its lists is held or its push is
valid. Values are full 32-bit values, ``i_now`` starts anywhere, and the
clamp of aged time values is active. The assumptions below hold whenever
reset is released.

================== ================================================ ===========================================
Assumption         Rule                                             Source
================== ================================================ ===========================================
am_push_stable     A push stays valid with a stable payload until   Agouti-TM Microarchitecture, Handshakes
                   ``o_push_ready``.
am_push_legal      The pushed list is one of the eight and is not   agt_pifo unit description, State and
                   held.                                            collisions
am_push_legal      ``prio_inv`` is the inverted priority of the     Agouti-TM Interface Specification, Lists
                   list's class.                                    and ranks
am_push_legal      A time value (ARRIVAL or PACING) is at most 256  Agouti-TM Interface Specification, Pacing
                   cycles ahead of ``i_now`` and less than
                   2^31 - 256 behind it. In the first two slots
                   after reset it is at most 8 cycles behind,
                   because ``i_now`` counts from the end of reset.
am_push_legal      A CONSTANT value keeps the values of its         Agouti-TM Interface Specification,
                   priority in the array and the push within one    Eligibility and order of choice
                   window of less than 2^31 (the push is not both
                   before the first and after the last entry of
                   its priority).
am_vtime_reach     The ``i_vtime`` of a class sampled for the next  Agouti-TM Interface Specification,
                   slot lies from ``3 x 2^29`` below to less than   Eligibility and order of choice
                   ``2^29`` above every held tag of the class and
                   the tag of the push. It may also move backwards.
am_class_rule      Classes that are enabled or busy and share a     Agouti-TM Interface Specification,
                   priority share a program, and a class on a tag   Eligibility and order of choice
                   program has its priority to itself.
am_class_steady    The priority and program of a class change only  Agouti-TM Interface Specification,
                   between two cycles in which it is not busy.      Eligibility and order of choice
am_time_base       ``i_now`` advances by one every cycle.           Agouti-TM Microarchitecture, Time base
================== ================================================ ===========================================

The class table is an input. Every field of every class may change in any
cycle within the two class rules, including the enable bit, the priority and
the program of a class that is not busy. The pause, maximum, minimum, short
and near flags, the port and budget inputs and ``i_pop_ready`` are free in
every cycle. The window rule is checked against the array, which matches the
real contract, in which values stay comparable for as long as they are held.
Program codes 5 to 7 are allowed, which makes the proof more general than the
class table rule. Tag values are kept near ``V`` by am_vtime_reach, the bound
that Section 6.3 derives for held tags, rather than by the window on the push,
so a unit without the window fails these proofs only through the group
register lemmas, and a probe with the window taken out of both the unit and
the wrapper passed the bmc task.
Keys are full keys ``{prio_inv, value, tie}``, where ``tie`` is the list of
an entry whose class has a tag program (START_TAG or FINISH_TAG) in the class
table, and zero otherwise.

Properties
----------

The wrapper samples the class flags and the pop enable in phase B and the push
in phase A, as the unit description gives them, and checks the unit against
these copies. The sampled eligibility and pop enable include the charge hold
given in the agt_pifo unit description, Interface, including the budget
near flag. The reference selection clamps the array and the push key with
``now - 2^30``, places the push key behind every entry at or ahead of it, and
takes the first eligible entry of an under-minimum class, or else the first
eligible entry. The properties are listed below by group.

========================== ====== ==================================================================
Property                   Group  Statement
========================== ====== ==================================================================
ap_sorted                  order  Every valid entry is at or behind every entry ahead of it by full
                                  key: lower ``prio_inv`` first, within a priority ``b - a`` below
                                  2^31 for ``a`` ahead of ``b``, and on equal values the ``tie`` of
                                  ``a`` at or below that of ``b``. This holds for all pairs, not only
                                  neighbours, so each priority lies in one window and the serial
                                  order is consistent.
ap_prefix                  shape  Valid entries form a prefix and ``o_count`` counts them.
ap_one_entry_per_list      shape  No list appears twice among the valid entries.
ap_no_loss                 shape  The lists in the array are exactly the held lists, and every entry
                                  is one of the eight lists. A push sampled in phase A is of a list
                                  that is not held (ap_group_regs), so no list is both in the array
                                  and pushed.
ap_pop_once                output A pop is of a held list or of the push taken in that cycle
                                  (bypass), so every taken push is popped exactly once.
ap_pop_eligible            output A pop comes in phase B of a slot whose pop enable was set and is
                                  of a class that was eligible for that slot.
ap_pop_first               output The popped entry, with its clamped value, equals the reference
                                  selection.
ap_pop_progress            output If pops are enabled for the slot and an eligible entry or an
                                  eligible push is present, a pop is made in that slot.
ap_push_taken              output A push valid in phase A is taken in phase B of the same slot.
ap_push_phase              output ``o_push_ready`` is high only in phase B for a push that was
                                  valid in phase A.
ap_slot                    pipe   ``o_slot_end`` is high in every second cycle from reset.
ap_entry_prio              shape  Every entry carries the priority of its class (lemma).
ap_held_count              shape  The number of held lists equals ``o_count`` (lemma). With
                                  ap_no_loss and ap_prefix it excludes a list held twice without a
                                  compare of entries.
ap_entry_recent            order  Every time value in the array is at most 256 cycles ahead of
                                  ``i_now``. From the third slot on it is at most 2^30 + 3 cycles
                                  behind in phase A and 2^30 + 4 in phase B, and in the first two
                                  slots at most 9 and 10 (lemma). This is the relation to
                                  ``i_now`` that the clamp relies on.
ap_slot_inputs             pipe   The unit's slot registers equal the wrapper's copies (lemma).
ap_slot_table              pipe   In phase A the sampled time and tag flags are those of the last
                                  cycle, and for every busy class they equal the class table
                                  (lemma).
ap_first_slots             pipe   The array is empty and the count zero in the first slot, the
                                  array holds at most one entry in the second, and the time base
                                  runs from the second cycle after reset (lemma).
ap_threshold               pipe   The sampled clamp threshold is ``now - 2^30`` of the last phase
                                  B (lemma).
ap_group_regs              pipe   In phase B the selection registers (candidate, its clamp flag,
                                  eligible and under-minimum found), the group compare, clamp, pop
                                  position and raise registers (the candidate's priority and no tag
                                  program) and the push register equal
                                  what phase A derives from the unchanged array and the push
                                  sampled in phase A, and that push was legal when sampled,
                                  including its window against the array (lemma).
ap_le_prefix               le     In phase B with a push, the compare results against the push key
                                  form a prefix (lemma).
ap_source_sorted           source In phase B the raised and clamped entries are sorted as in
                                  ap_sorted (lemma).
ap_source_recent           source In phase B every raised and clamped time value meets the bound of
                                  ap_entry_recent for the next cycle (lemma).
ap_push_placed             place  In phase B the push key as written (clamped, or with the popped
                                  value when it takes its place) is at or behind every raised and
                                  clamped entry whose compare result is set, and at or ahead of
                                  every other (lemma).
ap_push_recent             place  In phase B a time-valued push key as written meets the bound of
                                  ap_entry_recent for the next cycle (lemma).
ap_next_sorted             next   In phase B the array written at the end of the cycle is sorted
                                  as in ap_sorted (lemma).
ap_next_recent             next   In phase B the array written at the end of the cycle meets the
                                  bound of ap_entry_recent for the next cycle (lemma).
========================== ====== ==================================================================

The cover statements below show that the properties are not vacuous. The
cover task assumes every group in the same cycle, so each cover is also
reached with every lemma that the proofs assume. Each was reached from reset
at the step given.

================ ======================================================= =====
Cover            Scenario                                                Step
================ ======================================================= =====
cp_push          push inserted without a pop                             2
cp_pop           array entry popped                                      4
cp_bypass        push popped in its own slot                             4
cp_replace       pop and insert in one slot                              4
cp_subst         push takes the popped entry's value and place           4
cp_paused_head   pop while the head entry is not eligible                4
cp_wrap          two entries of one priority across the 2^32 wrap        5
cp_raise         entries ahead of the popped one raised to its value     6
cp_tag_tie       pop with an entry of a tag program and the same rank    6
                 left behind
cp_under_min     under-minimum entry popped ahead of the first eligible  6
cp_clamp         array entry clamped to the age threshold                8
cp_full          all eight entries valid                                 17
================ ======================================================= =====

Proof structure
---------------

Every ``prove`` task is 1-induction with smtbmc and bitwuzla. The induction
step over all properties at once was stopped after 4 minutes without an
answer with yices and with bitwuzla, and the step over the shape and order
groups together after 9 minutes with yices. The properties are therefore
split into the groups of Section 2.2, and each group is proved by its own
task. A task asserts its own group and assumes groups proved by other tasks,
either in the same cycle or one cycle late, which means that the group held
in the previous cycle or reset was asserted then. The tasks are listed below.

====================== ============================= ===================== ==============
Task                   Asserts                       Assumes, same cycle   Assumes, late
====================== ============================= ===================== ==============
``prove_pipe``         pipe                          none                  none
``prove_shape``        shape                         pipe                  order, le
``prove_order``        order                         pipe                  shape, next
``prove_le``           le                            pipe, shape, order    none
``prove_source``       source                        pipe, shape, order,   none
                                                     le
``prove_place``        place                         pipe, shape, order,   none
                                                     le
``prove_next_hold``    next, slot without pop or     pipe, shape, order,   none
                       insert                        le, source, place
``prove_next_push``    next, insert without pop      as above              none
``prove_next_pop``     next, pop without insert      as above              none
``prove_next_replace`` next, pop and insert behind   as above              none
                       the popped entry
``prove_next_ahead``   next, pop and insert ahead    as above              none
                       of it, other priority
``prove_next_subst``   next, push takes the popped   as above              none
                       entry's place
``prove_output``       output                        pipe, shape, order,   none
                                                     le
====================== ============================= ===================== ==============

The split is sound because no group rests on another group's claim for the
same cycle in a circle. Within one cycle the groups depend on each other in
the order pipe, shape, order, le, source, place, next, output, and every
dependence against that order is one cycle late. By induction over the cycles
of any trace from reset, with the groups taken in that order within a cycle,
every group holds in every cycle. The six ``next`` tasks together cover every
replace of phase B, because the case (``next_case`` in the wrapper) is a
function of the pop and push decisions with a value for every combination.
The late assumptions are the registers ``*_prior_r`` of the wrapper.

The ``order`` group takes the next array from the ``next`` group, and the
``next`` group takes the sorted raised and clamped entries and the place of
the push key from the ``source`` and ``place`` groups, so that only these two
tasks reason about the clamp arithmetic. No value width is reduced. With
``abc pdr`` in place of smtbmc, ``prove_pipe`` and ``prove_order`` did not
finish in 4 minutes, so every task uses smtbmc.

Class table changes
-------------------

The unit keeps the priority of every entry as pushed, and clamps an entry
and breaks its ties by the program its class has now, so a change of
priority or program of a class with waiting entries can mix values of two
programs in one priority. The
class table therefore refuses a CLASS_CFG write that changes PRIO or RANK of a
busy class, and it applies the sharing rule to classes that are enabled or
busy. am_class_steady and am_class_rule are these two rules.

The class table sees the tier lists one cycle late, but the rule still holds
at the PIFO. A write accepted in cycle ``w`` takes effect in ``w+1`` and
needs the busy bit low in ``w``. The agt_tiers part of the bit is low only if
no list of the class held its PIFO entry flag and no append of the class was
offered in ``w-1``. A list enters the PIFO at least two cycles after its flag
is set, and its flag stays set until the cycle after the pop decision, so the
class holds no entry and no push in cycles ``w`` and ``w+1``, which is what
am_class_steady asks. The agt_rank part covers a flow from the cycle in which
agt_rank reads its program until the cycle after its append is taken, so no
value computed under the old program reaches the tier lists after the write.
That part lies outside the wrapper. It is checked by the assertions of
``agt_rank_busy`` and by the busy check of the agt_rank unit testbench.

Two bounded tasks check this with the class table free within the rules,
program codes 0 to 4 and tag programs on separate priorities. They differ
only in when a class is held still, as the table below gives.
``class_change`` runs in ``make formal`` at depth 10. ``class_free`` is
run by hand (``sby -f dv/formal/pifo/agt_pifo.sby class_free``) and is
expected to fail.

================ ================================================ ====================
Task             Class held still                                 Result
================ ================================================ ====================
``class_change`` while busy in the cycle or the one before, as    pass to depth 10
                 the class table refuses (``FV_CLASS_RULE``),
                 shape group asserted with ap_sorted
``class_free``   only while its push is valid (``FV_CLASS_FREE``) fails at step 5
================ ================================================ ====================

``class_change`` took 458 seconds (188 seconds of process time) with smtbmc
bitwuzla in the ``make formal`` run of Section 4, most of it in the last
step. Depth 12 had taken 1,034 seconds before the key gained its tie, which
is too long for ``make formal``, so the task stops at depth 10, five steps
past the failure of ``class_free``. ``class_free`` shows what the refusal
prevents. Its trace is below.

====== ==================================================================
Step   Event
====== ==================================================================
1, 2   Class 3 (priority 2, CONSTANT) pushes A (class 3, tier 1, value
       ``0xC000_0002``).
3, 4   Class 1 (priority 2, CONSTANT) pushes B (class 1, tier 0, the same
       value), placed behind A, the equal key that entered first. In step
       4 class 3 is moved to priority 3 with START_TAG, a write that the
       class table refuses.
5      A now breaks ties by its list (``0x61``) and B by zero, so the
       array holds A ahead of B with equal values at priority 2, out of
       order.
====== ==================================================================

Free list at 16 cells
=====================

Environment
-----------

``agt_cellbuf_freelist`` is checked with ``CELLS = 16`` and the 16-entry
prefetch of the full design, so the prefetch can hold every cell. With every
cell fitting in the prefetch its room limit never holds back a list read, so
the ``refill`` task repeats the proof with 8 cells and a 4-entry prefetch.
The list memory is the behavioral model of ``agt_ram_1r1w``, and the
error injection input is tied off, so no injection is ever armed.

The wrapper keeps an ownership map with one place code per cell. A cell is
either in one of 35 free places, owned by the environment, or not yet
written by the sweep. The free places are the 16 list words, the list read
in flight, the 16 prefetch entries and the 2 stages of the free delay line.
The map follows the moves of the unit from its pointers and handshakes
alone, as listed below. It never reads the stored cells, which are checked
against it.

=============================== ======================================================
Event                           Move of the cell
=============================== ======================================================
sweep write                     from not yet written to the list word at the write
                                pointer
egress free                     from owned to delay stage 0, then to delay stage 1
delay stage 1 written           from delay stage 1 to the list word at the write
                                pointer
walker free taken               from owned to the list word at the write pointer
list read                       from the list word at the read pointer to the read
                                in flight
read return                     from the read in flight to the prefetch entry at its
                                write pointer
allocation                      from the prefetch entry at its read pointer to owned
=============================== ======================================================

The wrapper also counts the cycles since each cell's last egress free,
saturating at 7. The assumptions below hold whenever reset is released.

================== ================================================ ===========================================
Assumption         Rule                                             Source
================== ================================================ ===========================================
am_take_valid      ``i_alloc_take`` only with ``o_alloc_valid``.    Agouti-TM Microarchitecture, Ingress to
                                                                    cell buffer
am_free_owned      An egress free names an owned cell below 16 that agt_cellbuf unit description, Frees
                   is not the walker's pending cell.
am_walk_owned      A walker free names an owned cell below 16.      agt_cellbuf unit description, Packet free
                                                                    walker
am_walk_stable     A walker free stays valid and stable until       Agouti-TM Microarchitecture, Handshakes
                   ``o_walk_ready``.
================== ================================================ ===========================================

Properties
----------

A free place is used when it holds a cell: a list word between the read
pointer and the read pointer plus the list count, the read in flight while
it is pending, a prefetch entry between its pointers, and a valid delay
stage. The first three properties below make up the ownership statement. By
ap_cells_placed each cell is owned or in the used place its map entry names,
and by ap_places_mapped no other used place holds it, so after the sweep
every cell is in exactly one place.

================= =================================================================
Property          Statement
================= =================================================================
ap_cells_placed   Every cell whose map entry names a free place is in that place,
                  and the place is used. Any other cell is owned or not yet
                  written.
ap_places_mapped  Every used place holds a cell below 16 whose map entry names
                  this place. A used list word and the read in flight hold the
                  SECDED code word of that cell, so the stored check bits equal the
                  encoding of their data.
ap_sweep_mapped   During the sweep the cells not yet written are exactly those at
                  and above the sweep counter, and after it there are none.
ap_conserved      After the sweep, ``o_free_count`` plus the owned cells is 16.
ap_alloc_fresh    ``o_alloc_cell`` is below 16 and not owned whenever
                  ``o_alloc_valid`` is high.
ap_reuse_gap      A cell is allocated no earlier than 5 cycles after its egress
                  free, the figure the unit description gives.
ap_sweep          During the sweep, list address ``i`` and prefetch entry ``i``
                  hold cell ``i``, nothing is owned, nothing is in the delay line,
                  and ``o_free_count`` equals the cells written.
ap_sweep_done     In the first cycle of ``o_init_done`` every cell is in a used
                  place and ``o_free_count`` is 16.
ap_no_ecc         ``o_ecc_corr`` and ``o_ecc_fatal`` stay low, so every list word
                  decodes to the cell written.
ap_pointers       The list write pointer is the read pointer plus the list count,
                  and the count is at most 16. The same holds for the prefetch
                  pointers and count. The prefetch count plus the read in flight
                  is at most 16, and ``o_free_count`` is the list count plus the
                  read in flight, the prefetch count and the valid delay stages
                  (lemma).
ap_freed_behind   A cell freed by egress 1 or 2 cycles ago is in delay stage 0 or
                  1, and a cell in a delay stage was freed exactly that long ago.
                  A cell freed 3 cycles ago is in the list, and one freed 4 cycles
                  ago is in the list or the read in flight (lemma).
================= =================================================================

The free count lemma in ap_pointers is stated over the unit's counters and
not over the used places. Together with ap_conserved it shows that the list
has room whenever an owned cell is freed, by arithmetic alone, where a proof
from the places would need a counting argument over all 16 cells.

The cover statements below were reached from reset at the step given. Two
cases need every other cell allocated first and lie deeper than the formal
run: all 16 cells allocated (``cp_all_owned``) and a cell allocated exactly 5
cycles after its egress free (``cp_reuse``). They are concurrent covers in
the random run, and its testbench fails unless both occur.

================= ============================================= =====
Cover             Scenario                                      Step
================= ============================================= =====
cp_sweep_done     first cycle of ``o_init_done``                17
cp_alloc          allocation                                    17
cp_free           egress free                                   18
cp_walk           walker free taken                             18
cp_pf_full        prefetch holds all 16 cells                   19
cp_walk_blocked   walker free held by an egress free            20
================= ============================================= =====

Running
=======

``make formal`` runs the jobs below, four at a time (``FORMAL_PARALLEL``),
prints one line per job and closes with ``N passed, N failed``. It fails if
any proof fails or does not finish, any cover is unreached, or a simulation
fails. Build output goes to ``build/formal``. The agt_pifo times below come
from one run of ``make formal`` with ``FORMAL_PARALLEL=3`` on a machine of 8
cores shared with other work, at a load average between 17 and 34. That run
was stopped for 25 minutes while a layout was in detailed routing, so its
wall times are not a measure, and the table gives the process time of each
job from its SBY log, which leaves out the build. The free list and
simulation jobs ran after the stop, and their rows give wall times that
include the build.

=============================== ============================================ ====== ======
Job                             Content                                      Time   Result
=============================== ============================================ ====== ======
agt_pifo ``cover``              12 covers, depth 18, every group assumed     247 s  pass
agt_pifo ``class_change``       shape group and ap_sorted under class table  188 s  pass
                                changes, depth 10
agt_pifo ``bmc``                pipe, shape, order, le and output groups,    180 s  pass
                                depth 8
agt_pifo ``prove_source``       source group, 1-induction                    172 s  pass
agt_pifo ``prove_place``        place group, 1-induction                     334 s  pass
agt_pifo ``prove_next_*``       next group, six replace cases, 1-induction,  248 s  pass
                                longest of the six tasks
agt_pifo ``prove_order``        order group, 1-induction                     117 s  pass
agt_pifo ``prove_pipe``,        pipe, shape, le and output groups,           49 s   pass
``prove_shape``, ``prove_le``,  1-induction, longest of the four tasks
``prove_output``
agt_cellbuf_freelist ``prove``  all free list properties, 16 cells and a     189 s  pass
                                16-entry prefetch, 1-induction, smtbmc
                                bitwuzla
agt_cellbuf_freelist ``refill`` all free list properties, 8 cells and a      24 s   pass
                                4-entry prefetch, 1-induction, smtbmc
                                bitwuzla
agt_cellbuf_freelist ``bmc``    all free list properties, 16 cells, depth    153 s  pass
                                22, smtbmc yices
agt_cellbuf_freelist ``cover``  6 covers, depth 21                           25 s   pass
``tb_pifo_fv``                  concurrent form, seeds 1, 7, 42,             91 s   pass
                                100,000 cycles each, class table changes
``tb_cellbuf_freelist_fv``      concurrent form, seeds 1, 7, 42,             37 s   pass
                                100,000 cycles each
=============================== ============================================ ====== ======

All 22 jobs passed, in 3,619 seconds of wall time including the stop.

A bounded depth counts cycles from the reset cycle, so depth 8 reaches the
end of the fourth slot and depth 22 reaches five cycles past the end of the
sweep.

The sixteen agt_pifo jobs took 2,103 seconds of process time together, and
the longest took 334 seconds.

Results and limits
==================

No property of ``make formal`` failed, and ``class_change`` passes to depth
10. ``class_free``, which ``make formal`` does not run, fails as given in
Section 2.4.

The PIFO ``prove_*`` tasks together hold at every depth for full 32-bit
values, any start value of ``i_now``, the clamp of aged time values, and a
class table that changes within the rules of Section 2.1. They cover every
push, pop, bypass, fused replace, raise, substitution and clamp from any
reachable array, including a full array, values of one priority on both
sides of the 2^32 wrap and time values at the clamp threshold, and every flag
setting in every slot. The ``bmc`` task checks every group but the split
lemmas (source, place, next) from reset to depth 8, and it is kept as a check
of the lemmas that does not depend on the split of Section 2.3. No value
width is reduced, so no width argument is needed.

The free list ``prove`` task holds at every depth for 16 cells and the
16-entry prefetch of the full design. The list fills, empties and turns every
cell any number of times, with egress and walker frees in any order and any
allocation pattern, and every cell stays in exactly one place. The
``refill`` task holds at every depth for 8 cells and a 4-entry prefetch,
where the room limit of the prefetch holds back list reads. The
same lemmas did not close at 16 cells with a smaller prefetch: the induction
step with bitwuzla ran 5 minutes without an answer at an 8-entry and at a
4-entry prefetch. At 16 cells and the 16-entry prefetch the induction step
ran 7 minutes with yices and 5 minutes with ``abc pdr`` without an answer,
which is why bitwuzla is used. The covers reach only the first cycles after
the sweep. All 16 cells allocated and a reuse at the earliest cycle are
reached by the random runs, which make 100,000 cycles on each of seeds 1, 7
and 42 with a reset at cycle 40,000.

Two deliberate test bugs were applied to copies of ``agt_cellbuf_freelist``
to check that the proofs can fail. A walker free taken in the cycle of a
delayed egress free fails ``ap_cells_placed`` and ``ap_pointers`` at step 21
of the ``bmc`` task, fails the induction step of ``prove``, and fails
``ap_cells_placed`` in the random run with seed 1. A list read issued when
the prefetch and the read in flight already fill the prefetch fails the
induction step of ``refill`` on ``ap_pointers``. That second bug does not
change the behavior at 16 cells and a 16-entry prefetch, because the list is
empty whenever the prefetch and the read in flight hold 16 cells.

The PIFO lemmas name the phase A results that agt_pifo holds for phase B and
the sources of its phase B shift (``src`` of agt_pifo_group), so a change of
that pipeline needs new lemmas.

The following points limit what the proofs say.

* The PIFO order is proved only for values of one priority that lie within
  2^31 of each other. The agt_rank unit description, Value range, gives
  START_TAG values the range ``[V - 2^31, V + 2^30)`` and FINISH_TAG values
  ``[V - 2^31, V + 2^31)``, both wider than that window, because a start tag
  can take ``V`` of a time cycle up to 127 cycles back. Two such values more
  than 2^31 apart would be misordered by any serial compare.
* In the first slot after reset the unit clamps nothing, because the sampled
  programs are reset to zero. A time value more than 2^30 old pushed in that
  slot would be stored unclamped and compared raw in the next slot. This
  cannot happen in the instance, because ``now`` restarts at zero with reset,
  and the environment encodes it by allowing time values at most 8 cycles
  old in the first two slots.
* A class changes its priority or program only while it is not busy
  (am_class_steady), which the class table enforces from the busy bits of
  agt_tiers and agt_rank. The agt_rank part is checked by assertions and its
  unit testbench, not by a proof. ``class_change`` is bounded at depth
  10.
* Tag programs are never raised, and the proof of order with two tag classes
  on one priority rests on that. A class table that breaks the sharing rule
  is outside every task.
* The free list is checked without ECC errors, and ``agt_cellbuf`` around it
  (data banks, links, walker) is not part of the proof.
