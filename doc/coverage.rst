======================
Agouti-TM RTL Coverage
======================

.. sectnum::

Measurement
===========

Code coverage of the RTL is collected by Verilator 5.052 with
``--coverage-line --coverage-user`` added to the simulation flags of every
unit testbench that holds RTL and of the top-level testbench. Toggle,
expression and FSM coverage are not enabled. ``--coverage-user`` compiles in
the cover properties that ``dv/cover`` binds into the design (Section 4).

``--coverage-line`` places two kinds of counter. A block point counts the
executions of one procedural statement block (an ``always`` body, an ``if`` or
``else`` arm that holds statements, a case item), and records the source lines
the block spans. A branch point counts one arm of a decision: both arms of
every ``if``, the implicit ``else`` included, and both arms of a conditional
operator. Continuous assignments carry no block point, but their conditional
operators carry branch points. Some conditional operators nested inside an
expression carry none. The three figures below are formed from these
counters.

============ ====================================================================
Figure       Definition
============ ====================================================================
Line %       Source lines listed by block points. A line is covered when every
             block point that lists it was executed at least once.
Block %      Block points executed at least once.
Branch %     Branch points taken at least once.
============ ====================================================================

Only files under ``rtl/`` are counted. Points are summed by source position
over every instance, parameterization and run, so a line of a shared
primitive is covered when any testbench reaches it. The requirement is 90% of
lines and 90% of branches in every unit (``rtl/<unit>/``). Block % is
reported for information.

Flow
====

Every simulation build of ``make test`` carries the coverage flags, and every
unit and top-level run writes its own data file beside its log
(``build/results/<run>.seed<n>.dat``, through ``+verilator+coverage+file``).
A run passes with the verdict of ``make unit`` and ``make top`` and only when
it also leaves its data file. ``make coverage`` runs after ``make test`` and
does the steps below, writing under ``build/cov``.

1. ``verilator_coverage --write`` merges the data files into ``merged.dat``,
   and ``--annotate`` writes annotated sources to ``annotate/``.
2. ``dv/coverage/cov_report.py`` applies ``dv/coverage/exclusions``, prints
   the table and the uncovered regions, and lists every cover point with its
   count and the runs that reached it.

A failed run, a missing data file or a data file that does not parse fails
the unit that owns the testbench, and a unit with no coverage data fails.
``rtl/pkg`` holds packages only, which carry no counters, and is reported
without a verdict. Known top-level failures listed in
``dv/tb/known_fail.list`` are reported and do not fail the suite. The target
prints ``N passed, N failed`` over the units and exits with an error if any
unit fails, any cover point is not reached or absent, or any exclusion is
malformed.
``COV_TARGET`` (default 90) sets the line and branch target in percent.

Exclusions
==========

``dv/coverage/exclusions`` lists each excluded region as a file, a kind and
a reason. The kind ``sim`` names every ``ifndef SYNTHESIS`` block of the file,
up to its matching ``endif``. The kind ``default:<anchor>`` names the default
arm of the case statement whose header holds the anchor text, found by its
indentation. The kind ``function:<name>`` names the body of a function that
is called only on parameters, at elaboration. Regions are found in the current source, so they follow RTL
edits. An entry that finds no region fails the target. A point whose line
lies in a region is removed before the figures are formed, and the report
prints the number of points each region removed.

Three kinds of region are excluded. The sizing functions of the RAM macro
tilings (``pow2_floor``, ``group_rows``, ``lanes_for``, ``rows_for``,
``cols_for``, ``write_group_rows`` and ``read_group_rows``, all in the prim
package ``agt_ram_pkg``) run only at elaboration. They were excluded while
they sat in the wrapper modules, where Verilator placed run-time counters in
their bodies. The ``sim`` kind names every ``ifndef SYNTHESIS`` block of the
45 files listed with it. Most of these blocks hold only concurrent
assertions, which carry no counter, and some also hold procedural helpers
(shadow counts, ownership records, list occupancy vectors). The default arm
of a case statement is excluded when it cannot be reached from reset,
because the case names every value of its selector, because the only value
that reaches it always takes another path first, or because no assignment
can give the state register an unnamed encoding.

The regions that the report of ``make coverage`` printed, measured on
a49dee9 within a full ``make ci`` run, are counted below. The file then
listed 44 files with the ``sim`` kind, and the entry of
``agt_rank_vhist.sv`` was added after it (8fb77fa).

========== ======= ==============
Kind       Regions Points removed
========== ======= ==============
sim        44      39
function   7       0
default    6       6
total      57      45
========== ======= ==============

The 39 points of the ``sim`` kind came from seven regions, in
``agt_admit_acct.sv`` (12), ``agt_tiers.sv`` (7), ``agt_ingress.sv`` (6),
``agt_pifo.sv`` (6), ``agt_cellbuf.sv`` (5), ``agt_egress_budget.sv`` (2) and
``agt_csr_regs.sv`` (1). The seven function regions in ``agt_ram_pkg``
removed no point, so in that run the package functions carried no counter
and their entries changed no figure.

The defaults excluded are listed below, with their lines in a49dee9.

============================== ========= ==========================================
File                           Lines     Reason
============================== ========= ==========================================
``agt_csr_apb.sv``             188-190   the decode case names all eight regions
``agt_csr_apb.sv``             249-252   the execute case reaches its default only
                                         with no region, which always takes the
                                         error path
``agt_flowq_flush.sv``         84-86     flush state encoding 3 is never assigned
``agt_pace_event.sv``          473       configuration state encodings 4 to 7 are
                                         never assigned
``agt_rank.sv``                504       configuration state encodings 6 and 7 are
                                         never assigned
``agt_tiers_node.sv``          228-230   scrub state encoding 3 is never assigned
============================== ========= ==========================================

Eleven files hold an ``ifndef SYNTHESIS`` block and are not listed with the
``sim`` kind, so their blocks are counted. Nine of them had such a block in
a49dee9. In the run on a49dee9 five of those nine held counted points,
listed below, and every one of those points was executed. The blocks of
``agt_top.sv``, ``agt_pace_hold.sv``, ``agt_pace_shaper.sv`` and
``agt_csr_errors.sv`` held no counted point. The other two files are the RAM
macro wrappers ``agt_ram_1p_macro.sv`` and ``agt_ram_1r1w_macro.sv``, whose
blocks were added by d72147e and hold only concurrent assertions. The
wrappers are counted in the prim row through ``unit-ram``, and in the merged
data of the ``.ci/run`` of 004fc08 their blocks held no counted point.

========================== ================== ======= ==========================================
File                       Lines in a49dee9   Unit    Content
========================== ================== ======= ==========================================
``agt_rank_busy.sv``       81-84              rank    queued total of ``ap_queued_range``, two
                                                      block points
``agt_tiers_regfile.sv``   101-104            tiers   one-hot check of the write selects
``agt_tiers_wait.sv``      232-237, 240-241,  tiers   duplicate list and late load checks
                           244
``agt_cellbuf_audit.sv``   289-290            cellbuf ``initial`` check of CELLS
``agt_secded_inject.sv``   45-46              prim    ``initial`` check of the code width
========================== ================== ======= ==========================================

Cover points
============

Bound cover properties
----------------------

Functional cover points are concurrent ``cover property`` statements in
``dv/cover``. Each file holds one checker module and the ``bind`` statement
that places it in a unit, so nothing is added to the shipped RTL. The unit
file lists and ``dv/tb/tb.f`` name the bind files of the units they build, so
the cover points run in every unit testbench and top-level test that
contains their unit. Most points are written on ports of the unit or of its
submodules. Where a point needs the unit's own state, the ``bind`` port list
names it, and a renamed signal then stops the build instead of leaving the
point silent. The targets and the signals used are listed below.

======================== ======================= ===================================================
File                     Bound into              Signals
======================== ======================= ===================================================
``agt_ingress_cover``    ``agt_ingress``         source ports, packet outcome (``o_stat``)
``agt_admit_cover``      ``agt_admit``           request, response, hold, XOFF, occupancy ports
``agt_cellbuf_cover``    ``agt_cellbuf_data``    write request and the skid-room outputs of the banks
``agt_flowq_cover``      ``agt_flowq_pipe``      forwarding match registers and pop stage
``agt_pace_cover``       ``agt_pace_wheel``      filing decision, release pointer distance, release
``agt_rank_cover``       ``agt_rank``            append port, class table, ``agt_rank_vtime`` outputs,
                                                 tag stage laps
``agt_pifo_cover``       ``agt_pifo``            ports, array, phase B decision
``agt_egress_cover``     ``agt_egress``          MAC ports
``agt_csr_cover``        ``agt_csr_apb``         APB ports and ``i_init_done``
``agt_top_cover``        ``agt_top``             top ports and the flow queue, egress and admission
                                                 ports inside it
======================== ======================= ===================================================

Every cover property is a single-cycle condition, and history (a packet in
progress, a flush in progress, the flows on their way to egress) is kept in
registers of the checker. Sequence operators are not used, because Verilator
5.052 accepts ``or``, ``within`` and ``[->N]`` without checking them.
Verilator merges the cover points of a generate loop into one counter, so a
point per source, bank or error code is written out once per value.
``--coverage-user`` writes each point to the data file of every run, and
``make coverage`` sums them by file and label over all runs. Covergroups are
not used, because their results can only be read back from the data file in
the same way and ``get_coverage()`` returns 0 in Verilator.

``dv/coverage/cov_report.py`` lists every point with its count and the first
runs that reached it. The target fails when a point has a zero count, when a
label in ``dv/cover`` appears in no data file (its unit was not built with
the bind file), or when the data cannot be read.

Cover point list
----------------

The cover points are listed below with the condition that each counts. The
last column names the row of the cover point table of the Agouti-TM
Top-Level Verification Plan, or the corner case or design review item, that
the point measures.

=============================================== ============================================ ======================================
Cover point                                     Condition                                    Plan row or item
=============================================== ============================================ ======================================
``ingress:cp_len_1``, ``_63``, ``_64``,         a packet of that length enqueued             every length class
``_65``, ``_256``, ``_257``
``admit:cp_len_mtu``                            an admission request of length MTU           every length class
``ingress:cp_four_sources_interleaved``         a beat taken while all four sources are in   packet interleave of four sources
                                                a packet
``ingress:cp_one_flow_two_sources``             two sources in a packet of one flow          one flow over several sources
``egress:cp_mac_stall_in_frame``                MAC TREADY low after the first beat of a     backpressure with a frame in flight
                                                frame
``ingress:cp_drop_congestion``                  a congestion drop                            congestion drop of a lossy class
``ingress:cp_ce_mark``                          an enqueued packet with CE set               CE mark
``admit:cp_xoff_source_0`` to ``_3``            an XOFF event on that source                 XOFF and XON per source
``admit:cp_xon_source_0`` to ``_3``             an XOFF bit of that source falls while       XOFF and XON per source
                                                running
``top:cp_lazy_source``                          a packet starts on a source whose class      XOFF rise and XON, lazy source
                                                is under XOFF
``admit:cp_jumbo_headroom_full``                a lossless request of 9,000 bytes or more    jumbo packet with headroom exactly
                                                while the class headroom is exactly full     full (R13)
``admit:cp_pool_beyond``                        a lossless packet charged beyond the         lossless packet beyond the threshold
                                                threshold
``admit:cp_pool_headroom``                      a packet charged to headroom                 lossless classes
``admit:cp_hold_no_shared``                     a lossless class held by the pool rule       lossless source held with no free
                                                while no shared cell is free (Section 4.3)   shared cell
``ingress:cp_error_<c>_source_<s>``             a packet dropped with code c (1 to 9) on     every error code on every source,
(36 points)                                     source s (0 to 3)                            new packet of a flushing flow (5),
                                                                                             R6, R12
``top:cp_reset_source_in_packet``               reset asserted while a source is in a        reset in mid-frame
                                                packet
``top:cp_reset_mac_in_frame``                   reset asserted while the MAC is in a frame   reset in mid-frame
``top:cp_first_cycle_access_and_beat``          APB select and a source TVALID in the first  access and beat in the first cycle
                                                cycle after reset                            after reset
``csr:cp_flow_access_before_init``              a flow table access waiting while            flow table access waiting for
                                                ``i_init_done`` is low                       INIT_DONE
``top:cp_flush_discard_queued``                 a DISCARD flush frees a queued packet        flush against a queued flow
``top:cp_flush_drain_queued``                   a DRAIN flush sees a dequeue of its flow     flush against a queued flow
``top:cp_flush_discard_sending``,               a flush taken while a decision of its flow   flush mid-dequeue
``top:cp_flush_drain_sending``                  is between the flow queues and the end of
                                                its frame at egress
``top:cp_flush_discard_paused``,                a flush frees or dequeues a packet of its    flush against a paused flow
``top:cp_flush_drain_paused``                   flow whose class was paused since the flush
                                                was taken
``ingress:cp_error_5_source_<s>``               code 5                                       new packet of a flushing flow
``top:cp_flush_ctrl_busy``                      a FLUSH_CTRL write while a flush is in the   FLUSH_CTRL while busy
                                                flow queues
``csr:cp_class_cfg_refused``,                   a CLASS_CFG write refused or taken           refused CLASS_CFG
``csr:cp_class_cfg_written``
``admit:cp_flow_at_count``                      a request for flow id FLOW_COUNT             flow id at FLOW_COUNT
``admit:cp_flow_at_flows``                      a request for flow id FLOWS (reduced sizes   flow id at FLOWS
                                                only)
``top:cp_mtu_change``                           an MTU write after traffic                   MTU change between packets
``pifo:cp_head_paused``                         a pop while the head entry is paused         pause of the class at the PIFO head
``pifo:cp_shared_prio_blocked``                 a time-program class popped while a paused   blocked class sharing a priority
                                                class shares its priority                    with a time program (R9)
``top:cp_reset_in_flush``                       reset asserted while a flush is busy         reset during a flush
``top:cp_flow_cfg_cells_held``                  a FLOW_CFG write while cells are charged     FLOW_CFG write with packets queued
``pifo:cp_class_over_max``,                     a class or the port over its maximum rate    class and port maximum rate
``pifo:cp_port_over_max``
``pace:cp_file_wheel``                          a flow filed into the wheel                  paced flow
``pace:cp_file_pass``                           a filed flow already due, sent to rank       paced flow
``pace:cp_park``, ``pace:cp_refile_wheel``,     a flow parked, a parked flow filed into the  wheel park and re-file (R11)
``pace:cp_refile_park``                         wheel, or parked again
``pace:cp_horizon_less_2``,                     a filing 4,094, 4,095 or 4,096 slots from    wheel horizon boundary (R11)
``_less_1``, ``pace:cp_horizon``                the release pointer
``pace:cp_release``                             a flow released by the wheel                 paced flow (R4)
``pifo:cp_bypass``                              a push popped in its own slot                bypass pop (R1)
``pifo:cp_replace_no_raise``                    a fused replace with no raise                fused replace without a raise
``pifo:cp_replace_raise``                       a fused replace that raises entries ahead    fused replace with a raise (R2)
                                                of the popped one
``pifo:cp_replace_subst``                       a replace whose push takes the popped value  fused replace with a raise (R2)
                                                and place
``pifo:cp_pop_raise``                           a pop without a push that raises entries     raise
``pifo:cp_push_full_wait``                      a push held in phase B of a full array       push into a full PIFO
``pifo:cp_push_full_replace``                   a replace of a full array                    push into a full PIFO
``pifo:cp_under_min_pop``                       a pop of an under-minimum class              class minimum rate
``cellbuf:cp_skid_full_bank_0`` to ``_3``       a write offered while that bank's skid is    skid full on each bank (R5)
                                                full
``flowq:cp_forward_1``, ``_2``, ``_3``          a flow record taken from the op resolved     same-flow forwarding
                                                one, two or three ahead
``flowq:cp_forward_next``                       a new head taken from the link write         same-flow forwarding
                                                register
``flowq:cp_enq_after_deq``,                     an enqueue and a dequeue of one flow         same-flow forwarding
``flowq:cp_deq_after_enq``                      resolved back to back
``rank:cp_prog_start_tag`` to                   an append under each of the five rank        each rank program chosen
``rank:cp_prog_constant`` (5 points)            programs
``rank:cp_lap_change``                          the lap count of a class's V changes         tag lap change
``rank:cp_vtime_wrap``                          V of a class wraps past 2^32                 tag wraparound
``rank:cp_finish_lap_ahead``                    a finish tag in a later lap than its start   tag lap change
``rank:cp_start_limited``                       a start tag taken as ``V + 3 x 2^27``        start tag limit (R38)
``pifo:cp_window_ahead``,                       a tag-class push taken as ``V + 2^29 - 1``   tag window (R37)
``pifo:cp_window_behind``                       or as ``V - 2^30``
``egress:cp_mac_abort``                         a frame ended with the abort bit             uncorrectable link (R10)
=============================================== ============================================ ======================================

Lossless hold with no free shared cell
--------------------------------------

A first beat of an enabled lossless class is held once none of the pools it
may draw on (its reserve, its headroom and the free shared cells) keeps room
for its own packet after the requests still to be decided, so the hold is set
while shared cells are still free. The pool can still run out while the
hold is on, because a lossy class is admitted to the shared pool while its
own shared occupancy plus the packet is at most the free count shifted by
ALPHA_SHIFT. A lossy class with no shared cells and an ALPHA_SHIFT of 0
therefore takes a packet as large as the free count.

The point is kept and is reached by the ``hold_no_shared`` test. It uses a
shared pool of 200 cells, a lossless class with a reserve and a headroom of
16 cells each, and stops the MAC port, so that no charge is released. The
fourth source first sends lossy packets of five classes, each sized from
SHARED_USED and the class occupancy, until fewer free shared cells are left
than the lossless packets will need (20 on seeds 1 and 2). Three sources
then send packets of the lossless class of 21 to 36 cells, more than any pool
of the class has free, which are held at once. The fourth source
then takes the cells left, until SHARED_USED equals SHARED_CELLS. The test
checks that the three sources keep TREADY low on a first beat before and
after the pool runs out, that a further lossy packet is dropped, and that
every lossless packet is sent once the port runs again.

The condition was narrowed from any bit of ``o_adm_hold`` to the hold of a
lossless class outside a flow table access. A flow table access holds every
source for one cycle whatever the pools hold, and that hold is not the one
the plan row names. The checker takes the access from the admission
configuration state through its ``bind`` port list.

Lossless classes with small pools are run by the admission unit testbench,
with pools of 143, 144 and 36 cells, where the class must be admitted from
empty pools, and of 35 cells, where it stays held as the specification
states.

Results
=======

Code coverage
-------------

The figures below were measured on ca965b8 by ``make coverage`` with
Verilator 5.052, at the end of a whole ``.ci/run`` of a clean clone. The run
took in every unit testbench on its seeds (48 runs, all passed) and the
whole top-level suite of ``dv/tb/tests.list`` on both builds (167 runs, all
passed), so every run added its data. ``make coverage`` passed, with every
unit at or above the target of 90%.

========= ======= =========== ======= =========== ======== =========== =========
Unit      Line %  Lines       Block % Blocks      Branch % Branches    Verdict
========= ======= =========== ======= =========== ======== =========== =========
admit     100.0   183/183     100.0   64/64       97.9     47/48       pass
cellbuf   100.0   99/99       100.0   46/46       100.0    88/88       pass
csr       99.8    441/442     99.5    185/186     99.1     216/218     pass
egress    100.0   36/36       100.0   15/15       100.0    30/30       pass
flowq     100.0   146/146     100.0   55/55       100.0    72/72       pass
ingress   100.0   103/103     100.0   53/53       100.0    104/104     pass
pace      100.0   187/187     100.0   89/89       99.2     119/120     pass
pifo      100.0   95/95       100.0   33/33       100.0    56/56       pass
pkg       \-      \-          \-      \-          \-       \-          none
prim      100.0   100/100     100.0   60/60       100.0    92/92       pass
rank      100.0   168/168     100.0   79/79       97.5     78/80       pass
tiers     100.0   176/176     100.0   81/81       100.0    96/96       pass
top       \-      \-          \-      \-          \-       \-          none
overall   99.9    1734/1735   99.9    760/761     99.4     998/1004
========= ======= =========== ======= =========== ======== =========== =========

In the ``.ci/run`` of 862c4f3 every figure of the table was the same except
those of agt_rank, 79 of 80 branches (98.8%), and the overall branch figure,
999 of 1,004 (99.5%). The class change case of ``unit-rank`` delays a
configuration access behind a same-flow stall, which reaches the else arm of
``agt_rank.sv`` line 508 in the list of uncovered regions below. The other
regions of that list stayed uncovered, the second one of ``agt_rank.sv`` now
at line 522.

Earlier full runs gave the overall figures below, and every unit passed in
each. agt_rank had the lowest branch figure in each of them, 96.6% (56 of
58) on a49dee9 and 96.8% (60 of 62) in the ``.ci/run`` of cdbe4cf and of
004fc08.

========= ====================== ================== ==================
Commit    Lines                  Blocks             Branches
========= ====================== ================== ==================
a49dee9   99.9% (1,698 of 1,699) 99.9% (741 of 742) 99.4% (974 of 980)
cdbe4cf   99.9% (1,705 of 1,706) 99.9% (745 of 746) 99.4% (978 of 984)
004fc08   99.9% (1,708 of 1,709) 99.9% (746 of 747) 99.4% (980 of 986)
========= ====================== ================== ==================

An earlier coverage run left ``rtl/prim`` at 80.4% of lines, because
``unit-ram`` builds the RAM macro wrappers, whose constant sizing functions
then held run-time counters. Those functions have since moved to
``agt_ram_pkg``, and the prim row above has no uncovered point.

``rtl/pkg`` and ``rtl/top`` hold no procedural block, so Verilator places no
counter in them. The high figures are partly a property of the measure.
Only procedural blocks are counted, and much of the datapath is written as
continuous assignments, which carry no block point.

Cover point results
-------------------

The same run on ca965b8 reached all 119 cover points. The count is summed
over every run, the runs column gives how many runs reached the point, and
the first run in name order that reached it is named.

======================================= ========== ===== ==============================
Cover point                                  Count  Runs First run
======================================= ========== ===== ==============================
``admit:cp_flow_at_count``                       5     3 top-errors seed 1
``admit:cp_flow_at_flows``                       2     1 top-flow_range seed 1
``admit:cp_hold_no_shared``                 23,097     9 top-hold_no_shared seed 1
``admit:cp_jumbo_headroom_full``                41     7 top-headroom seed 1
``admit:cp_len_mtu``                        15,758   116 top-admission seed 1
``admit:cp_pool_beyond``                     1,765    20 top-headroom seed 1
``admit:cp_pool_headroom``                   5,166    35 top-case_4 seed 1
``admit:cp_xoff_source_0``                     857    36 top-case_4 seed 1
``admit:cp_xoff_source_1``                   1,029    37 top-case_4 seed 1
``admit:cp_xoff_source_2``                     946    37 top-case_4 seed 1
``admit:cp_xoff_source_3``                     901    34 top-case_4 seed 1
``admit:cp_xon_source_0``                      853    36 top-case_4 seed 1
``admit:cp_xon_source_1``                    1,024    37 top-case_4 seed 1
``admit:cp_xon_source_2``                      940    37 top-case_4 seed 1
``admit:cp_xon_source_3``                      897    34 top-case_4 seed 1
``cellbuf:cp_skid_full_bank_0``                226     4 unit-cellbuf seed 1
``cellbuf:cp_skid_full_bank_1``                230     4 unit-cellbuf seed 1
``cellbuf:cp_skid_full_bank_2``                225     4 unit-cellbuf seed 1
``cellbuf:cp_skid_full_bank_3``                226     4 unit-cellbuf seed 1
``csr:cp_class_cfg_refused``                 2,734    11 top-apb seed 1
``csr:cp_class_cfg_written``                 3,677   171 top-admission seed 1
``csr:cp_flow_access_before_init``         148,804     8 top-reset seed 1
``egress:cp_mac_abort``                         15     7 top-ecc_after_fatal seed 1
``egress:cp_mac_stall_in_frame``         4,140,161   160 top-admission seed 1
``flowq:cp_deq_after_enq``                  32,933   123 top-case_1 seed 1
``flowq:cp_enq_after_deq``                  31,072   119 top-case_1 seed 1
``flowq:cp_forward_1``                      64,781   125 top-case_1 seed 1
``flowq:cp_forward_2``                     158,793   122 top-apb seed 1
``flowq:cp_forward_3``                      33,944   126 top-case_1 seed 1
``flowq:cp_forward_next``                    1,955    96 top-case_1 seed 1
``ingress:cp_ce_mark``                       3,462    11 top-admission seed 1
``ingress:cp_drop_congestion``              51,771    28 top-admission seed 1
``ingress:cp_error_1_source_0``                 11     5 top-errors seed 1
``ingress:cp_error_1_source_1``                 15     6 top-errors seed 1
``ingress:cp_error_1_source_2``                 24     6 top-errors seed 1
``ingress:cp_error_1_source_3``                 18     6 top-errors seed 1
``ingress:cp_error_2_source_0``                 18    10 top-errors seed 1
``ingress:cp_error_2_source_1``                 13     8 top-errors seed 1
``ingress:cp_error_2_source_2``                 17     7 top-errors seed 1
``ingress:cp_error_2_source_3``                 13     7 top-errors seed 1
``ingress:cp_error_3_source_0``                 12     5 top-errors seed 1
``ingress:cp_error_3_source_1``                  8     4 top-errors seed 1
``ingress:cp_error_3_source_2``                 12     5 top-errors seed 1
``ingress:cp_error_3_source_3``                 12     5 top-errors seed 1
``ingress:cp_error_4_source_0``                 12     7 top-errors seed 1
``ingress:cp_error_4_source_1``                 21     7 top-errors seed 1
``ingress:cp_error_4_source_2``                 14     7 top-errors seed 1
``ingress:cp_error_4_source_3``                 21     7 top-errors seed 1
``ingress:cp_error_5_source_0``                 10     6 top-errors seed 1
``ingress:cp_error_5_source_1``                 10     7 top-errors seed 1
``ingress:cp_error_5_source_2``                 14     6 top-errors seed 1
``ingress:cp_error_5_source_3``                 17     7 top-errors seed 1
``ingress:cp_error_6_source_0``                 17     4 top-errors seed 1
``ingress:cp_error_6_source_1``                 23     5 top-errors seed 1
``ingress:cp_error_6_source_2``                 16     5 top-errors seed 1
``ingress:cp_error_6_source_3``                 18     5 top-errors seed 1
``ingress:cp_error_7_source_0``                 88     5 top-errors seed 1
``ingress:cp_error_7_source_1``                 99     5 top-errors seed 1
``ingress:cp_error_7_source_2``                 99     5 top-errors seed 1
``ingress:cp_error_7_source_3``                131     5 top-errors seed 1
``ingress:cp_error_8_source_0``                 41     5 top-errors seed 1
``ingress:cp_error_8_source_1``                 49     5 top-errors seed 1
``ingress:cp_error_8_source_2``                 50     5 top-errors seed 1
``ingress:cp_error_8_source_3``                 45     5 top-errors seed 1
``ingress:cp_error_9_source_0``                 59     5 top-errors seed 1
``ingress:cp_error_9_source_1``                 69     5 top-errors seed 1
``ingress:cp_error_9_source_2``                 68     5 top-errors seed 1
``ingress:cp_error_9_source_3``                 56     5 top-errors seed 1
``ingress:cp_four_sources_interleaved``    672,671   136 top-case_1 seed 1
``ingress:cp_len_1``                           291    90 top-admission seed 1
``ingress:cp_len_256``                      12,649    42 top-admission seed 1
``ingress:cp_len_257``                          53    47 top-admission seed 1
``ingress:cp_len_63``                          208    77 top-class_cfg_traffic seed 1
``ingress:cp_len_64``                      236,651   129 top-admission seed 1
``ingress:cp_len_65``                       69,012   113 top-admission seed 1
``ingress:cp_one_flow_two_sources``        271,277   107 top-class_cfg_traffic seed 1
``pace:cp_file_pass``                          115     5 top-sched_pacing seed 1
``pace:cp_file_wheel``                       4,389    20 top-ecc_corr_5 seed 1
``pace:cp_horizon``                              4     4 top-sched_horizon seed 1
``pace:cp_horizon_less_1``                       8     4 top-sched_horizon seed 1
``pace:cp_horizon_less_2``                       4     4 top-sched_horizon seed 1
``pace:cp_park``                                27     4 top-sched_horizon seed 1
``pace:cp_refile_park``                          9     3 unit-pace seed 1
``pace:cp_refile_wheel``                        27     4 top-sched_horizon seed 1
``pace:cp_release``                         85,663    20 top-ecc_corr_5 seed 1
``pifo:cp_bypass``                         280,497   168 top-admission seed 1
``pifo:cp_class_over_max``                 325,142     7 top-sched_late_flow seed 1
``pifo:cp_head_paused``                     12,351    32 top-class_cfg_traffic seed 1
``pifo:cp_pop_raise``                        2,214     7 top-class_cfg_traffic seed 3
``pifo:cp_port_over_max``                   63,468     5 top-shaper seed 1
``pifo:cp_push_full_replace``                2,521     4 unit-pifo seed 1
``pifo:cp_push_full_wait``                   6,237     4 unit-pifo seed 1
``pifo:cp_replace_no_raise``                64,041   143 top-case_3 seed 1
``pifo:cp_replace_raise``                    2,335     5 top-class_cfg_traffic seed 3
``pifo:cp_replace_subst``                      373     4 unit-pifo seed 1
``pifo:cp_shared_prio_blocked``              2,135     8 top-class_cfg_traffic seed 1
``pifo:cp_under_min_pop``                   29,247     6 top-case_4 seed 1
``rank:cp_finish_lap_ahead``                   704    12 top-class_cfg_traffic seed 1
``rank:cp_lap_change``                     131,311    12 top-class_cfg_traffic seed 1
``rank:cp_prog_arrival``                    17,457    23 top-class_cfg_traffic seed 1
``rank:cp_prog_constant``                   20,124    25 top-class_cfg_traffic seed 1
``rank:cp_prog_finish_tag``                117,081   118 top-admission seed 1
``rank:cp_prog_pacing``                      8,727    23 top-class_cfg_traffic seed 1
``rank:cp_prog_start_tag``                 408,341   149 top-admission seed 1
``rank:cp_vtime_wrap``                      32,820     6 top-sched_wrap seed 1
``top:cp_first_cycle_access_and_beat``           2     2 top-reset seed 1
``top:cp_flow_cfg_cells_held``                  43     2 top-reconfig seed 1
``top:cp_flush_ctrl_busy``                       6     4 top-apb seed 1
``top:cp_flush_discard_paused``                131    12 top-apb seed 1
``top:cp_flush_discard_queued``                286    16 top-apb seed 1
``top:cp_flush_discard_sending``                18     7 top-flush seed 2
``top:cp_flush_drain_paused``                   16     2 top-flush seed 1
``top:cp_flush_drain_queued``                  189     8 top-flush seed 1
``top:cp_flush_drain_sending``                  19     7 top-flush seed 1
``top:cp_lazy_source``                         740    26 top-case_4 seed 1
``top:cp_mtu_change``                            5     3 top-errors seed 1
``top:cp_reset_in_flush``                        4     2 top-reset_in_flush seed 1
``top:cp_reset_mac_in_frame``                   14     4 top-reset seed 1
``top:cp_reset_source_in_packet``               17     8 top-ecc_fatal_0 seed 1
======================================= ========== ===== ==============================

``pace:cp_horizon``, a filing exactly 4,096 slots from the release pointer,
was reached on a49dee9 only by the pace unit testbench. The run before
a49dee9 counted it 4 times in ``sched_horizon`` seed 1, and on a49dee9 it had
no hit there, so the top-level horizon test then filed no flow
at the horizon itself. Commit 3667e1e made ``sched_horizon`` file its three
flows exactly 4,094, 4,095 and 4,096 slots ahead, and in the ``.ci/run`` of
004fc08 and of ca965b8 its seed 1 reached ``pace:cp_horizon``.

An earlier run, before the tests below were added, reached 113 of the 119
points, ``cellbuf:cp_skid_full_bank_2`` among them. The tests that reach the
other six, the skid points of banks 0, 1 and 3 and the points of the last
three rows, are listed below.

=================================== ==========================================================
Cover point                         Test that reaches it
=================================== ==========================================================
``cellbuf:cp_skid_full_bank_0``     The agt_cellbuf testbench, every seed. For each bank in
to ``_3``                           turn, reads take the bank in every cycle while writes to
                                    it wait in its skid FIFO, writes to the opposite bank
                                    complete around them, and a third of the cells have the
                                    beat written twice while the first write still waits. The
                                    write ready and the done sequence number are checked
                                    against the model in every cycle, the skid must reach its
                                    depth of 4, and every beat written is read back.
``admit:cp_hold_no_shared``         ``hold_no_shared`` (Section 4.3).
``top:cp_reset_in_flush``           ``reset_in_flush``, in two rounds. A flow has 40 packets
                                    queued, with the MAC port holding TREADY low for a DRAIN
                                    flush and with the flow's class paused for a DISCARD
                                    flush. Reset comes while STATUS.FLUSH_BUSY is set, after
                                    a refused second FLUSH_CTRL write. The test then checks
                                    STATUS in the first cycle after reset (all four bits
                                    clear), that a FLOW_CFG read of the flushed flow waits for
                                    INIT_DONE and reads the flow invalid, the reset values of
                                    STATUS, IRQ_STATUS and the pool and free counts, that no
                                    frame leaves in 5,000 cycles with the port ready, that a
                                    packet of the flow is dropped with code 2 and not 5, and
                                    that once the flow is configured again its packets pass
                                    and a new flush completes.
``admit:cp_flow_at_flows``          ``flow_range`` on the reduced build.
=================================== ==========================================================

The reset points of ``agt_top_cover`` read checker registers on the edge
where reset falls. Before the checker was changed, the first edge of
power-on read their random initial state, so ``cp_reset_source_in_packet``,
``cp_reset_mac_in_frame`` and ``cp_reset_in_flush`` were counted in runs with
no reset under traffic (``smoke`` among them). Over the suite that gave 111,
73 and 40 hits, and the earlier results for these three points are not
valid. The sampled reset in the checker now starts low, and the counts above
were taken with that checker. On a49dee9 ``cp_reset_in_flush`` was reached
only by the two seeds of ``reset_in_flush``.

Uncovered code
==============

Every region left uncovered in the run on ca965b8 is listed below, with its
lines in that revision. The report printed the same seven regions that
``build/cov/uncovered.txt`` holds, and the annotated sources are written to
``build/cov/annotate/``. The run on a49dee9 left the same seven regions
uncovered, with the two of ``agt_rank.sv`` at lines 482 and 493.

================================ ========= ========== =====================================================
File                             Lines     Point      Test that would reach it
================================ ========= ========== =====================================================
``agt_admit_acct.sv``            129-130   if arm     a threshold taken with no free shared cell. The arm
                                                      runs in ``hold_no_shared``. Over the merged data the
                                                      function is entered 223,458,222 times and its else
                                                      arm is taken 223,343,781 times, but Verilator leaves
                                                      the counter of an arm that ends in ``return`` at
                                                      zero.
``agt_csr_errors.sv``            222       then arm   enough uncorrectable ECC events to saturate
                                                      ``ECC_FATAL_COUNT``
``agt_csr_regs.sv``              310       then arm   enough corrected ECC events to saturate
                                                      ``ECC_CORR_COUNT``
``agt_csr_regs.sv``              360       block      a class-table write to an unused word at the
                                                      ``agt_csr_regs`` ports (the APB decoder refuses
                                                      these, so this may instead be excluded)
``agt_pace_event.sv``            462       else arm   a PACE_INTERVAL access while events hold the flow
                                                      table port for more than one cycle
``agt_rank.sv``                  508       else arm   a class table access while tag updates hold the
                                                      rank table port
``agt_rank.sv``                  519       else arm   a CLASS_CFG write that moves a flow to another class
                                                      while the clear port is busy
================================ ========= ========== =====================================================

The RAM macro wrapper rows of the earlier run are gone, because the sizing
functions moved to ``agt_ram_pkg`` and the row index of a one-row tiling is
chosen by a generate branch.

Not run
=======

The items below were not part of the run.

* Toggle, expression and FSM coverage, which are not enabled.
* A failing run stops without writing its data file, so the known top-level
  failures contribute no coverage when the suite runs. On a49dee9 that was
  seed 1 of ``sched_fairness_bimodal_onoff_64``, and on ca965b8 no run
  failed.
* Covergroups, which are not used (Section 4).
