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
others in every task.

The files are listed below.

=================================================== =========================================
File                                                Contents
=================================================== =========================================
``dv/formal/pifo/agt_pifo_fv.sv``                   PIFO wrapper, properties in both forms
``dv/formal/pifo/agt_pifo.sby``                     PIFO tasks ``prove``, ``bmc``, ``cover``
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
list. The assumptions below hold whenever reset is released.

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
am_push_legal      Any other value keeps the values of its priority Agouti-TM Interface Specification,
                   in the array and the push within one window of   Eligibility and order of choice
                   less than 2^31 (the push is not both before the
                   first and after the last entry of its priority).
am_class_rule      Classes that share a priority share a program.   Agouti-TM Interface Specification,
                                                                    Eligibility and order of choice
am_class_static    Priority and program of every class are          formal scope
                   constant.
am_time_base       ``i_now`` advances by one every cycle, from any  Agouti-TM Microarchitecture, Time base
                   value after reset.
================== ================================================ ===========================================

The pause, maximum, minimum, short and near flags, the port and budget inputs
and ``i_pop_ready`` are free in every cycle. The window rule is checked
against the array, which matches the real contract, in which values stay
comparable for as long as they are held. The two tag programs are not
restricted to separate priorities, which makes the proof more general than
the class table rule.

The ``prove`` task adds the window environment below (``FV_WINDOW`` and
``FV_FIXED_TABLE`` in the wrapper). The induction step over the full 32-bit
values did not finish (Section 5), while the window keeps the wrap of the
value space and every interaction of push, pop and replace.

================== ================================================================
Assumption         Rule
================== ================================================================
am_window_value    Every pushed value lies from -16 to 15, that is from
                   ``0xFFFF_FFF0`` to ``0x0000_000F``, so values of one priority
                   straddle the 2^32 wrap.
am_window_start    ``i_now`` is zero in the first cycle after reset.
am_window_span     ``i_now`` stays below 2^29, so no value reaches the clamp
                   threshold ``now - 2^30``.
am_window_table    Classes 0 and 1 have priority 7 and START_TAG, class 2 has
                   priority 6 and ARRIVAL, and class 3 has priority 5 and
                   FINISH_TAG.
================== ================================================================

Properties
----------

The wrapper samples the class flags and the pop enable in phase B and the push
in phase A, as the unit description gives them, and checks the unit against
these copies. The sampled eligibility and pop enable include the charge hold
given in the agt_pifo unit description, Interface, including the budget
near flag. The reference selection clamps the array and the push key with
``now - 2^30``, places the push key behind every entry at or ahead of it, and
takes the first eligible entry of an under-minimum class, or else the first
eligible entry.

================================ =============================================================
Property                         Statement
================================ =============================================================
ap_sorted                        Every valid entry is at or behind every entry ahead of it:
                                 lower ``prio_inv`` first, and within a priority ``b - a``
                                 below 2^31 for ``a`` ahead of ``b``. This holds for all
                                 pairs, not only neighbours, so each priority lies in one
                                 window and the serial order is consistent.
ap_prefix                        Valid entries form a prefix and ``o_count`` counts them.
ap_one_entry_per_list            No list appears twice among the valid entries.
ap_no_loss                       The lists in the array are exactly the held lists, and every
                                 entry is one of the eight lists.
ap_pop_once                      A pop is of a held list or of the push taken in that cycle
                                 (bypass), so every taken push is popped exactly once.
ap_pop_eligible                  A pop comes in phase B of a slot whose pop enable was set and
                                 is of a class that was eligible for that slot.
ap_pop_first                     The popped entry, with its clamped value, equals the
                                 reference selection.
ap_pop_progress                  If pops are enabled for the slot and an eligible entry or an
                                 eligible push is present, a pop is made in that slot.
ap_push_taken                    A push valid in phase A is taken in phase B of the same slot.
ap_push_phase                    ``o_push_ready`` is high only in phase B for a push that was
                                 valid in phase A.
ap_slot                          ``o_slot_end`` is high in every second cycle from reset.
ap_entry_prio                    Every entry carries the priority of its class (lemma).
ap_entry_recent                  Every time value in the array is at most 256 cycles ahead of
                                 ``i_now``. From the third slot on it is at most 2^30 + 3
                                 cycles behind in phase A and 2^30 + 4 in phase B, and in the
                                 first two slots at most 9 and 10 (lemma).
ap_slot_inputs                   The unit's slot registers equal the wrapper's copies (lemma).
ap_first_slots                   The array is empty in the first slot and holds at most one
                                 entry in the second, the time base runs from the second cycle
                                 after reset, and the sampled programs match the class table
                                 (lemma).
ap_threshold                     The sampled clamp threshold is ``now - 2^30`` of the last
                                 phase B (lemma).
ap_group_regs                    In phase B the selection registers (candidate, its clamp
                                 flag, eligible and under-minimum found), the group compare,
                                 clamp, pop position and same-priority registers and the push
                                 register equal what phase A derives from the unchanged array
                                 and the push sampled in phase A, and that push was legal when
                                 sampled (lemma).
ap_window_values                 Every value in the array, and a sampled push, lies in the
                                 window (lemma, ``prove`` task only).
================================ =============================================================

The cover statements below show that the properties are not vacuous. Each
was reached from reset at the step given.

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
cp_under_min     under-minimum entry popped ahead of the first eligible  6
cp_clamp         array entry clamped to the age threshold                8
cp_full          all eight entries valid                                 17
================ ======================================================= =====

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
fails. Build output goes to ``build/formal``. The results of one run are
listed below. The machine had 8 cores shared with other work at a load
average near 20, and the whole target took 4 minutes 57 seconds.

=============================== ============================================ ====== ======
Job                             Content                                      Time   Result
=============================== ============================================ ====== ======
agt_pifo ``prove``              all PIFO properties and lemmas, window       60 s   pass
                                environment, 1-induction, smtbmc yices
agt_pifo ``bmc``                all PIFO properties but the two induction    271 s  pass
                                lemmas, full values, depth 8, smtbmc
                                bitwuzla
agt_pifo ``cover``              11 covers, depth 18                          297 s  pass
agt_cellbuf_freelist ``prove``  all free list properties, 16 cells and a     174 s  pass
                                16-entry prefetch, 1-induction, smtbmc
                                bitwuzla
agt_cellbuf_freelist ``refill`` all free list properties, 8 cells and a      19 s   pass
                                4-entry prefetch, 1-induction, smtbmc
                                bitwuzla
agt_cellbuf_freelist ``bmc``    all free list properties, 16 cells, depth    129 s  pass
                                22, smtbmc yices
agt_cellbuf_freelist ``cover``  6 covers, depth 21                           19 s   pass
``tb_pifo_fv``                  concurrent form, seeds 1, 7, 42,             143 s  pass
                                100,000 cycles each
``tb_cellbuf_freelist_fv``      concurrent form, seeds 1, 7, 42,             57 s   pass
                                100,000 cycles each
=============================== ============================================ ====== ======

The free list rows come from a later run of ``make formal`` with
``FORMAL_PARALLEL=2`` at a load average near 20, which took 7 minutes 46
seconds in all.

The times include the build. A bounded depth counts cycles from the reset
cycle, so depth 8 reaches the end of the fourth slot and depth 22 reaches
five cycles past the end of the sweep.

Results and limits
==================

No property failed in any run, so there is no known failure.

The PIFO ``prove`` task holds at every depth in the window environment. It
covers every push, pop, bypass, fused replace, raise and substitution from
any reachable array, including a full array and values of one priority on
both sides of the 2^32 wrap, and every flag setting in every slot. It does
not cover the clamp of aged time values, because no value reaches the
threshold, nor values more than 31 apart, nor class tables other than the
one fixed. The ``bmc`` task covers those with full 32-bit values, any class
table within the class rule and the clamp, but only to depth 8, which cannot
fill the array. Full values were not proved at any depth beyond 8. With the
lemmas of Section 2.2 the induction step over full values ran 15 minutes
with yices, 22 minutes with bitwuzla and 25 minutes with ``abc pdr`` without
an answer, the window environment with a free class table ran 17 minutes
with yices without an answer, and ``abc bmc3`` over full or window values
needed over a minute per step by depth 8.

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

The lemmas ``ap_group_regs`` and ``ap_window_values`` are checked only by
the PIFO ``prove`` task and the random run, because they slowed the bounded
run past the time budget. They name the phase A results that agt_pifo holds
for phase B, so a change of that pipeline needs a new lemma.

The following points limit what the proofs say.

* The PIFO order is proved only for values of one priority that lie within
  2^31 of each other. The agt_rank unit description, Value range, gives
  FINISH_TAG values the range ``[V - 2^30, V + 2^31)``, which is wider than
  that window. Two such values more than 2^31 apart would be misordered by
  any serial compare.
* In the first slot after reset the unit clamps nothing, because the sampled
  programs are reset to zero. A time value more than 2^30 old pushed in that
  slot would be stored unclamped and compared raw in the next slot. This
  cannot happen in the instance, because ``now`` restarts at zero with reset,
  and the environment encodes it.
* Class priorities and programs are held constant. A program change of a
  class with entries in the PIFO is not covered.
* The free list is checked without ECC errors, and ``agt_cellbuf`` around it
  (data banks, links, walker) is not part of the proof.
