=====================================
Agouti-TM Design Review
=====================================

.. sectnum::

Findings
========

An independent review checked the architecture before design work. It
worked concrete cases through the architecture and recomputed its budgets. A
second review, of the architecture against the requirements, added the five
cases R18 to R22. A review of the rules that keep tags of one priority within
2^31, working cases from the specification alone, added R38 to R41. Each finding is listed below with its failing case, its
severity, the fix taken and the test or run that covers it. Unit tests are run
by ``make unit-NAME`` and top-level tests by ``make top`` (test name given).
A cover that is not yet in place names the entry in the Known issues section
of Agouti-TM that stands in for it.

Ordinary operation
------------------

The findings on ordinary operation are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - One backlogged list is popped, returns to the array two slots later, and gets a decision every other slot (67% of line rate at 64 bytes).
     - high
     - List records keep the next two flows with values, the list is pushed back in the next slot, and a replace pops its own push key when that key would be chosen.
     - unit-pifo (bypass every slot), unit-tiers (one list at peak, two lists), top throughput_64 and throughput_65
   * - R2
     - A fused replace with a raise leaves the array unsorted: [X(100, blocked), Y(300)], push Z(200) while Y is popped.
     - high
     - A push key of the popped priority that lands ahead of the popped entry takes the popped value and place.
     - unit-pifo (array X, Y with push Z), sortedness assertion, formal proof of agt_pifo at 8 entries
   * - R3
     - Lengths reach egress after the pop, so several jumbo decisions are made before any is charged and a paused class sends far past its pause.
     - high
     - Tier nodes and list records carry the head length, and the pop charges the budget and shapers with it.
     - unit-egress (budget model), top pause
   * - R4
     - A flow released by the wheel has no length or arrival time for its rank.
     - high
     - Flow events carry the head length and arrival time, and the pace record keeps them while the flow waits.
     - unit-pace (paced flows with mixed lengths), unit-rank
   * - R5
     - Two packets of one flow from two sources complete out of order when the first waits in a bank skid.
     - medium
     - A completion queue holds the packets in merge order. Its head retires only when every beat is in the SRAM.
     - unit-ingress (one flow on two sources, one bank 24 cycles slow), top two_source

Limits, errors and mode changes
-------------------------------

The findings on limits, errors and mode changes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R6
     - A packet longer than its descriptor with no TLAST takes every cell and the block deadlocks.
     - high
     - Beats are counted per source. Allocation stops at the first beat past the length, the rest of the packet is discarded up to TLAST, and the packet is dropped with its cells freed.
     - unit-ingress (over-length, missing and early TLAST, bad TKEEP mid-traffic), top errors
   * - R7
     - Only egress releases admission charges, so a discard flush or an error drop leaks the charge and XOFF stays set.
     - high
     - One release port in agt_admit, fed by egress, flush discards and error drops, undoes the stored charge.
     - unit-admit (releases from all three requesters), top flush and errors (counters back to zero)
   * - R8
     - An idle flow's eligible time wraps after 2^31 cycles and it is parked for seconds.
     - high
     - A scrubber marks pace records whose eligible time has passed.
     - unit-pace (the wheel, and a second instance whose flow idles for 3 x 2^30 cycles past its eligible time, which the scrubber must mark stale within one sweep while it never marks a young record)
   * - R9
     - Values of a paused tag class fall more than 2^31 behind a shared V and starve.
     - high
     - V per class, one tag class per priority and one program per priority (refused by the class table), time values in tier nodes aged.
     - unit-rank (V per class, wraparound), unit-csr (refused class configurations), unit-tiers (arrival values across time jumps)
   * - R10
     - A double-bit error in a cell link mid-packet follows a bad pointer or leaves the MAC without TLAST.
     - high
     - The packet ends at once with TLAST and abort, no cell past the last good link is freed, and the block enters its fatal state.
     - unit-egress (uncorrectable link in head and later cells), unit-cellbuf (double-bit link error), top ecc_link_abort (frame aborted in the failing cell, the cells behind it kept, fatal state, reset)
   * - R11
     - A flow exactly 4,096 slots ahead wraps into the slot being released and leaves 2.6 ms early.
     - medium
     - The distance is counted from the release pointer, and a flow 4,095 or more slots ahead goes to the parking list.
     - unit-pace (4,094, 4,095, 4,096 and 10,000 slots, with and without release lag)
   * - R12
     - A flow id beyond the configured count aliases onto a low flow.
     - medium
     - Dropped and counted as error code 1.
     - unit-admit (error codes), top flow_range (reduced size)
   * - R13
     - The lossless fallback takes other classes' reserves when a jumbo arrives inside the XOFF window.
     - medium
     - The fallback takes only shared cells beyond the threshold and then holds the source. The headroom per source and class is stated in the specification.
     - unit-admit (jumbo from every source with headroom exactly full), top headroom

Budgets
-------

The findings on budgets are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R14
     - Multiply and add in one rank stage do not close at 400 MHz, nor do the finish-tag V update and the pacing update.
     - high
     - Multiply and serial compare in one stage, add in the next, in rank, virtual time and pacing.
     - make synth (timing report per unit)
   * - R15
     - With one FIFO per tier, a flow that activates after its tier-mates were served leaves late against exact WFQ.
     - high
     - None. One FIFO per tier is the required discipline. Both fairness profiles are measured and each figure is reported.
     - unit-sched_model (scenarios on the model), top sched_fairness_* (every set meets the target, each at 100% in the .ci/run of ca965b8)
   * - R16
     - The full-size PIFO does not place and route in the machine's memory.
     - high
     - make pnr lays out the units at 1,024 flows, 1,024 cells and 4 tiers per class, which gives a 32-entry PIFO. Each unit is synthesized and timed at full size, and the full-size top is synthesized and timed as one netlist by make synth on 3a63e4e.
     - make synth of every unit and the make pnr runs, given with the revision of each in the Synthesis and Layout sections of Agouti-TM, whose figures are not repeated here
   * - R17
     - Appends and pops need 1.5 reads and writes per cycle of one 1R1W list-record memory.
     - medium
     - List tails in flops, list heads and next flows in flops.
     - unit-tiers (appends and pops at peak on one list and all lists)

Second review
-------------

The cases of the second review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R18
     - A discard flush frees a flow's packets while it waits in a list. Its empty pop charges the beat budget for a packet that is never sent, until the budget is spent for good.
     - high
     - Every dequeue sends a refund with the charged and the actual length, and egress and the shapers undo the difference, which is the whole charge for an empty pop.
     - unit-egress (empty-pop and stale-length refunds), unit-pace (bucket refunds, empty pop), unit-flowq (empty pops after a discard flush)
   * - R19
     - A flow reassigned to a paused lossless class after its flush completes is still in its old list and sends during the pause.
     - high
     - Flush done waits until the flow has left the scheduler (``scheduled`` clear) and ingress holds no packet of it.
     - unit-flowq (busy holds done back, flush during an in-flight dequeue), top flush
   * - R20
     - V falls back after a flow with a late start tag is served, and a flow activating in a light tier then sends about 512 packets in a row.
     - high
     - V never moves backwards, and a start tag before V is taken as V.
     - unit-rank (weights 32,768 and 64, the new flow must start at exactly 49,152,000)
   * - R21
     - Arrival times in the PIFO wrap when a class is blocked for over 5.4 seconds.
     - medium
     - Time values more than 2^30 cycles old are clamped in the PIFO, list records, tier nodes and at the flow queue head.
     - unit-pifo (age clamp after a time jump), unit-tiers (three time jumps), unit-flowq (arrival aging)
   * - R22
     - The push bypass overrides the minimum-rate choice, holding an under-minimum class near 34 Gb/s.
     - medium
     - The minimum-rate rule is applied to the array and the push key together. The bypass is taken only when the push key is that choice.
     - unit-pifo (H must not bypass an under-minimum M)

Faults found in verification
----------------------------

Thirteen faults found after the reviews are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R23
     - Lists of one class with equal tags take turns in the PIFO, while exact WFQ serves equal tags in one fixed order. Five fairness runs missed the 99.9% target (sched_fairness_unimodal_onoff at 99.45%).
     - medium
     - The key is ``{7 - PRIO, value, tie}`` with the list id as ``tie`` for START_TAG and FINISH_TAG, in the PIFO array, its bypass and the push contest of agt_tiers. Entries of a tag program are not raised.
     - unit-pifo (equal tags in list order, equal CONSTANT values in turn, random tag ties), unit-tiers (decisions between equal tags), formal agt_pifo (ap_sorted over the full key), top sched_fairness_*, sched_tie_start, sched_tie_finish and sched_tie_constant.
   * - R24
     - A PRIO or RANK write is accepted while a flow of the class is in the rank pipeline. Its value is computed under the old program and its entry is compared under the new one, so one PIFO entry is out of order.
     - medium
     - agt_rank counts a flow from the cycle after its class is read and reads the program in that cycle. agt_top ORs this vector with the agt_tiers one.
     - unit-rank (busy of every class checked in every cycle against the requests in flight), assertions ap_program_counted and ap_tag_counted (agt_rank_busy), ap_busy_covers_list (agt_tiers) and ap_busy_keeps_order (agt_csr) in every simulation, formal agt_pifo ``class_change`` (PIFO side)
   * - R25
     - V moves at each PIFO pop, up to the lead and the decisions ahead of the wire before the packet is sent. A flow that returns from idle restarts at a V ahead of the wire and is served early (``sched_fairness_bimodal_onoff_64``, 99.54% within 1.47 us of exact WFQ against 99.9%).
     - medium
     - Start tags wait in decision order in two queues of 16 in ``agt_rank_vtime``, the first paired with the dequeue refunds, which drop empty decisions, the second with the packet start pulse from ``agt_egress``. V moves only at a packet's first beat on the MAC port.
     - unit-rank (start tag queues, V checked in every cycle), unit-egress (packet start after every first beat, aborted packets included), top sched_fairness_* (after this fix sched_fairness_bimodal_onoff_64 still missed, at 99.76% on 004fc08, until R30)
   * - R26
     - A weight write to a list of a FINISH_TAG class lands in the cycle after a decision of that list and before its pop event reaches agt_rank_vtime two cycles later. The start tag is taken as the value minus ``L x`` the new weight instead of the weight in force at the decision, so ``V`` jumps by ``L`` times the change (class 6 at weight 40,000 written to 10 moved ``V`` by 39,995,000 instead of 5,000).
     - medium
     - agt_rank_weights keeps the old value of each weight write for two cycles and gives it for a pop event of the same list, so the pop sees the table of its decision cycle.
     - unit-rank (pop events one, two and three cycles after a weight write), assertion ap_pop_at_decision (agt_rank_weights) in every simulation
   * - R27
     - The falling-edge write clock of the register-file macros came from one inverter per tiling. Clock tree synthesis copied the mapped inverter per macro, and the copies left slews of up to 480 ps against the 320 ps limit at the macro clock pins of agt_cellbuf_links.
     - medium
     - Each macro's write clock comes from its own inverter cell (``agt_clk_inv``, an x4 cell in synthesis), so the clock tree ends at the inverter input and the cell alone drives the macro pin.
     - ``make pnr-agt_cellbuf_links``, ``make pnr-agt_csr_flow_bytes``, ``make pnr-agt_flowq`` (no slew violation), unit-ram
   * - R28
     - agt_pifo passed the head flag to its first group as a port tied high. Synthesis keeps the groups as modules, so the shift into the first entry stayed in the netlist with a constant select. Its AO21x1 driver fed 43 loads with slews of up to 680 ps after routing, and the layout resizer, which saw a constant net, never buffered it.
     - medium
     - The head group is marked by the ``HEAD`` parameter of agt_pifo_group, so synthesis removes the shift into its first entry.
     - ``make pnr-agt_pifo`` (no slew violation on attempt 2), unit-pifo, formal agt_pifo
   * - R29
     - An append writes a tier node in the cycle the scrubber reads it. The scrubber checks the old word and reports an uncorrectable error in it, so the block enters the fatal state, although the append has replaced the word with a good one.
     - medium
     - A scrubber read is dropped, with no report and no write-back, when an append writes its node in the read cycle or the check cycle. The compare of the check cycle is registered with the report, which leaves agt_tiers_node from flops one cycle after the check.
     - unit-tiers (corrected and uncorrectable words appended over in the scrubber read cycle and check cycle, an append after the check with the write-back pending, and words left to the scrubber and the refill, which must still be reported), assertions ap_scrub_drop_read_cycle and ap_scrub_drop_check_cycle (agt_tiers_node)
   * - R30
     - A flow that returns from idle is ranked tens of cycles after its last source beat, behind ingress, the flow queue and pacing, and starts at V of that later cycle. Returning flows start late (``sched_fairness_bimodal_onoff_64`` at 99.76% against 99.9%).
     - medium
     - The start tag takes V of the head packet's time cycle, its eligible time. agt_rank_vhist writes V of every class into a 128-word memory in every cycle at ``i_now`` and reads it at the eligible time. V of the lookup cycle is used when the time cycle is ahead of the lookup or 128 or more cycles back, when the lap count moved in between, and in the first 128 cycles after reset.
     - unit-rank (time cycle history at ages 0, 1, 2, 64, 127, 128 and 129 and 1 and 24 cycles ahead, same-flow stalls to ages 1, 2, 127 and 128, lap crossings at and after the time cycle, a continuing flow, a FINISH_TAG class, the first 128 cycles after reset, and random requests with older time cycles), assertions ap_same_lap and ap_not_ahead (agt_rank_vhist) in every simulation, top sched_fairness_* (sched_fairness_bimodal_onoff_64 at 100% of 15,451 packets within 1.47 us in the .ci/run of ca965b8)
   * - R31
     - A FLOW_CFG write moves a flow to another class while requests for it arrive. A request accepted in the cycle in which agt_rank writes the new class into its flow schedule reads the old class and tag record, and writes its record two cycles later, over the clear of the write. The next start tag compares the old class's ``F_prev`` and lap with the new class's ``V``, so the flow starts ahead of ``V`` (unit-rank seed 7 before the fix: start tag 0x0FF90950 in class 7, whose ``V`` is 0xE0000000).
     - medium
     - ``o_req_ready`` is also low in the cycle of the flow schedule write, so requests wait in the access and write cycles of a FLOW_CFG write. A request read after them takes the new class and the cleared record.
     - unit-rank (class change under requests: one request first offered 3 cycles before the write to 6 after it, and requests back to back, with the flow's record ahead of ``V`` of the new class), assertions ap_no_req_in_cfg and ap_clear_kept (agt_rank) in every simulation
   * - R32
     - Under ARRIVAL, PACING and CONSTANT the class's V stands still, but each append started at F_prev and added ``L x INV_WEIGHT`` to it, so the records of busy flows ran laps ahead of V. After a change to START_TAG such a flow's start tag was F_prev modulo 2^32, which a serial compare can put before V: three appends of 16,383 bytes at INV_WEIGHT 65,535 gave 0xBFFC4003 against V of 0 (unit-rank program change case before the fix). The flow was served ahead of the flows at V, and V did not move when it started, until its tags wrapped.
     - medium
     - The start tag is F_prev only under a tag program, with the program read in the tag stage, and V under the others, so every record stays within one ``L x INV_WEIGHT`` of V while V stands still.
     - unit-rank (program change: three ranks near 2^30 under ARRIVAL, then START_TAG; the start tags of the flow and of a fresh flow in ``[V - 2^31, V + 2^30)`` and in serial order), the unit-rank model in every append
   * - R33
     - Lists of one CONSTANT value wait in the agt_tiers waiting set. On equal keys the set entry with the lowest index won the push contest, and the push-back that lost took the winner's entry, so the same two lists were served in every slot and the others never (unit-tiers seed 1 before the fix: tiers 2 and 3 of class 6 popped 0 times in 200 decisions, and every seed failed). A list in the overflow queue joined the set only with a key earlier than the latest entry, so on an equal key it never joined. After the age order was added, equal-key lists beyond the four could still starve. The rotation ran in every slot with the set full, and the queue head joined on an equal key in place of the youngest entry. In a slot in which a list of an earlier key was popped and pushed back, no entry of the key was written, so the rotation swapped the head with the list the previous rotation had brought in, and that place and the queue turned as a ring that was never served (unit-tiers seed 1 on 3b1a482, with eight lists of one key beside a list of priority 7 paused one slot in every 2, 4, 6 or 8 slots: two or three of the eight chosen 0 times in 256 decisions of their key).
     - high
     - The waiting set keeps the age order of its entries in a 4 x 4 matrix. On equal keys the oldest entry is the earliest and the youngest the latest, a push-back that loses becomes the youngest, and the queue head joins when its key is earlier than the latest. Each entry also has a served flag, set when a lost push-back writes it. On an equal key the head joins only in place of a served latest entry and is otherwise held at the queue head, so the queue moves by one list per decision of the key and lists of one key join the set in the order in which they were chosen. The Interface Specification, Section 6.3, gives the turns, the joining rule, the hold and the compare bound over the slots without a hold. A copy that sends a held head to the queue tail instead still starves two lists at periods 3, 6 and 9.
     - unit-tiers (one class and two classes of one priority with one CONSTANT value, no list waiting more than ``M - 1`` decisions for ``M`` lists; eight lists of one key beside a list of priority 7 that is paused one slot per period, or takes bursts or single flows, for periods of 2 to 9 slots, every list chosen in 256 decisions of the key and none waiting more than 7 of them; queue heads compared within ``N + 1`` slots without a hold, and every hold checked against its rule), unit-tiers32 (the same at 32 tiers, with 32 and 64 lists in the first cases), assertions ap_wait_order, ap_load_earliest, ap_stamp_range and ap_rotate_earlier (agt_tiers_wait) and ap_wait_bound and ap_rotate_waiting (agt_tiers) in every simulation, which check the order stamp that replaced the age order, the served flags and the hold (R35)
   * - R34
     - agt_rank_vhist tied the write enable of its history memory high through a port. Synthesis keeps the RAM wrapper as a module, so the constant was not folded, and the hold mux of every write register of the wrapper stayed in the netlist. One INVx2 fed 263 of them, and a second tied net 89 AND2 inputs, and ``make pnr-agt_rank`` attempt 1 failed on 353 slew violations of up to 1,890 ps against 320 ps, all on those two nets, which the layout resizer saw as constant and did not buffer.
     - medium
     - The write enable is the reset net. The wrapper already writes nothing in reset, because its row enables are reset, so the memory is written exactly as before.
     - ``make pnr-agt_rank`` attempt 2, unit-rank
   * - R35
     - Three classes of one priority have the CONSTANT program, class B with value 7, C with 8 and D with 10. More than four lists become non-empty in one burst, so lists wait beyond the four. The four hold lists of D that have not been chosen since they joined, the queue head is a list of D, and a list of B is behind it. Lists of C are in the PIFO and backlogged, so every decision chooses a list of C, whose push-back beats every list of the four. The head is held on its equal key because the latest of the four has not been chosen, so B is never compared and C is chosen ahead of B for as long as C has packets. A list of an earlier key that joins from the queue also sends an unchosen latest list to the queue tail, and a periodic pattern of such joins keeps catching one list.
     - high
     - The hold and the served flags are replaced by an order stamp, the cycle in which a list began to wait, carried with the list in the staging FIFO, the set and the queue RAM word (43-bit entry and 21-bit stamp in 64 bits). Waiting lists are ordered by full key, stamp and list, a total order, so the rotation compares the queue head with the latest entry in every slot with the set full and needs no hold. A stamp more than 2^18 cycles old is clamped. The Interface Specification, Section 6.3, gives the rule, the bound of ``LISTS - 1`` slots on passing over a waiting list with its derivation, and the cases outside it. A list that a join from the queue sends to the tail can still miss more than one turn of its key within the bound.
     - unit-tiers and unit-tiers32 (the failing case above and the periodic joins), top sched3_wait_bound, assertions ap_wait_bound (agt_tiers) and ap_wait_order, ap_load_earliest and ap_rotate_earlier (agt_tiers_wait) in every simulation
   * - R36
     - The cell fetch of agt_egress waited before a packet's last beat while its release FIFO of 8 charges was full, so ``o_mac_tvalid`` fell between two beats of one packet, and a MAC that cannot take a gap inside a frame would underrun. With the release port held low under runs of short packets, the MAC port idled for 361 to 378 cycles inside one packet (unit-egress before the fix).
     - high
     - A packet's first beat waits for release FIFO room instead of its last. The fetch holds one packet, so no other charge is pushed before its own, and the room is still there at its last beat. A full release FIFO now delays the next packet at a packet boundary. The Interface Specification, Section 4, states that ``o_mac_tvalid`` stays high from a packet's first beat to its last.
     - unit-egress (release port held low and in bursts under one-beat and multi-beat packets, and the fatal state while a loaded packet waits for room), assertions ap_mac_in_packet (agt_egress) and ap_rel_kept (agt_egress_fetch) in every simulation, port assertion a_mac_in_packet in every top-level test, mutant M38; top mac_gap and mac_gap_reduced do not fill the release FIFO (Known issues)
   * - R37
     - FINISH_TAG values of one class are compared as serial numbers, but nothing keeps them within 2^31. A head can run ``(3 x MTU + 1,216) x INV_WEIGHT`` ahead of ``V``, so at an MTU of 16,383 bytes a flow at INV_WEIGHT 0xFFFF ranked 3,300,670,274 after 30 one-byte packets of flows at INV_WEIGHT 1 and left ahead of them. With random traffic at that weight the sorted array broke (``ap_le_prefix``) and the port stopped.
     - high
     - Three rules of Agouti-TM Interface Specification, Section 6.3: INV_WEIGHT writes with any of bits 15:13 set are refused, start tags are limited to ``3 x 2^27`` ahead of ``V`` (agt_rank), and a list's tag enters the PIFO through a window of ``[V - 2^30, V + 2^29)`` (agt_pifo). Held values then lie within 2^31 in every case.
     - unit-csr, unit-rank, unit-pifo (window boundaries, a lagging list), top sched_tag_spread, sched_tag_spread_two, sched_tag_range_random
   * - R38
     - Empty decisions of flushed flows never move ``V`` but keep ``F_prev``, so a flow flushed again and again in an otherwise idle class runs its ``F_prev`` ahead of ``V`` by one span per flush, past 2^31, and its next tag compares as earlier than the tags of other flows.
     - medium
     - The start tag limit of R37 stops the lead at ``3 x 2^27``.
     - unit-rank (a flow ranked again and again while ``V`` stands still), top sched_flush_chain
   * - R39
     - A list that is passed over outside the PIFO again and again (the waiting-list case of Section 6.3 with no bound) can see ``V`` move more than 2^31 past its tag. Its tag then reads as ahead, so the window takes it as ``V + 2^29 - 1`` and the list is served after the lists of its class that entered meanwhile, and the wait order compares it wrongly.
     - medium
     - None beyond the window, which keeps the PIFO sorted. The case needs the unbounded passing over of waiting lists, which stands in the Known issues of Agouti-TM.
     - none (reasoned from the specification)
   * - R40
     - A CLASS_CFG write was checked against classes in use (enabled or busy), and a flow waiting in the pacing wheel does not make its class busy. A disabled class with such a flow could lose its priority to another tag class, and the released flow then shared one priority with tags of another virtual time.
     - medium
     - A class is also in use while OCC_CELLS of the class is not zero (Section 6.3).
     - unit-csr
   * - R41
     - The specification promised the lap count only for idle flows, while a flow whose next packet waits long in the pacing wheel can see ``V`` pass its ``F_prev`` by more than 2^31 too; and the lead bound of a start tag was written with the weight in force, which a later INV_WEIGHT write lowers.
     - low
     - Documentation. The lap count is kept with every ``F_prev`` and covers both cases, and the lead bound is stated at the limits of MTU and INV_WEIGHT (Sections 6.1 and 6.2).
     - unit-rank (lap cases)
