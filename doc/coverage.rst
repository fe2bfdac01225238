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
cover properties and covergroups, of which the RTL and the testbenches hold
none at present.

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
   the table and the uncovered regions, and checks the cover points.

A failed run, a missing data file or a data file that does not parse fails
the unit that owns the testbench, and a unit with no coverage data fails.
``rtl/pkg`` holds packages only, which carry no counters, and is reported
without a verdict. Known top-level failures listed in
``dv/tb/known_fail.list`` are reported and do not fail the suite. The target
prints ``N passed, N failed`` over the units and exits with an error if any
unit fails, any cover point is not reached or any exclusion is malformed.
``COV_TARGET`` (default 90) sets the line and branch target in percent.

Exclusions
==========

``dv/coverage/exclusions`` lists each excluded region as a file, a kind and
a reason. The kind ``sim`` names every ``ifndef SYNTHESIS`` block of the file,
up to its matching ``endif``. The kind ``default:<anchor>`` names the default
arm of the case statement whose header holds the anchor text, found by its
indentation. Regions are found in the current source, so they follow RTL
edits. An entry that finds no region fails the target. A point whose line
lies in a region is removed before the figures are formed, and the report
prints the number of points each region removed.

Two kinds of region are excluded. Every ``ifndef SYNTHESIS`` block is
simulation-only assertion code. Most hold only concurrent assertions, which
carry no counter, but six also hold procedural helpers (shadow counts,
ownership records and an elaboration check). The default arm of a case
statement is excluded when it cannot be reached from reset, because the case
names every value of its selector or because no assignment can give the state
register an unnamed encoding. The defaults excluded are listed below.

============================== ========= ==========================================
File                           Lines     Reason
============================== ========= ==========================================
``agt_csr_apb.sv``             187-189   the case names all eight regions
``agt_flowq_flush.sv``         84-86     flush state encoding 3 is never assigned
``agt_pace_event.sv``          450       configuration state encodings 4 to 7 are
                                         never assigned
``agt_rank.sv``                441       configuration state encodings 6 and 7 are
                                         never assigned
``agt_tiers_node.sv``          201-203   scrub state encoding 3 is never assigned
============================== ========= ==========================================

Cover points
============

The cover points of the top-level verification plan are read from its cover
point table. No covergroup samples them, so a cover point counts as reached
when at least one of the tests named for it passes every seed in the coverage
run, since each of those tests checks the point with an exact or a rule
check. A cover point whose tests did not run is reported as not run and fails
the target.

Results
=======

The figures below were produced by ``make coverage`` with Verilator 5.052,
over the ten unit testbenches that hold RTL on their seeds and the top-level
suite of ``dv/tb/tests.list``. Every unit run passed. The top-level run had
46 passing runs, 13 failures listed as known and 19 unexpected failures. All
19 unexpected failures were tests that the top-level binary did not yet
contain (``unknown test``), because the suite was being extended while the
binary was built, so the top row fails.

========= ======= =========== ======= =========== ======== =========== =========
Unit      Line %  Lines       Block % Blocks      Branch % Branches    Verdict
========= ======= =========== ======= =========== ======== =========== =========
admit     100.0   127/127     100.0   51/51       97.6     41/42       pass
cellbuf   100.0   48/48       100.0   29/29       100.0    64/64       pass
csr       99.7    330/331     99.3    150/151     99.3     133/134     pass
egress    100.0   35/35       100.0   14/14       100.0    26/26       pass
flowq     100.0   132/132     100.0   48/48       100.0    68/68       pass
ingress   100.0   88/88       100.0   44/44       100.0    86/86       pass
pace      100.0   170/170     100.0   79/79       99.2     119/120     pass
pifo      100.0   84/84       100.0   30/30       100.0    46/46       pass
pkg       \-      \-          \-      \-          \-       \-          none
prim      100.0   41/41       100.0   21/21       100.0    36/36       pass
rank      100.0   125/125     100.0   55/55       96.8     60/62       pass
tiers     100.0   93/93       100.0   33/33       98.7     77/78       pass
top       \-      \-          \-      \-          \-       \-          fail
overall   99.9    1273/1274   99.8    554/555     99.2     756/762
========= ======= =========== ======= =========== ======== =========== =========

``rtl/pkg`` and ``rtl/top`` hold no procedural block, so Verilator places no
counter in them. ``agt_top`` is exercised only by the top-level suite, and its
continuous assignments and connections are not measured by this flow. Every
one of the 26 cover points of the plan was reached by at least one passing
test. The run ended with ``11 passed, 1 failed``.

The high figures are partly a property of the measure. Only procedural
blocks are counted, and much of the datapath is written as continuous
assignments, which carry no block point.

Uncovered code
==============

Every region left uncovered in the run is listed below with a test that would
reach it. The full list is written to ``build/cov/uncovered.txt`` and the
annotated sources to ``build/cov/annotate/``.

================================ ========= ========== =====================================================
File                             Lines     Point      Test that would reach it
================================ ========= ========== =====================================================
``agt_tiers_node.sv``            196-198   else arm   a correctable error in a list node that the scrubber
                                                      must wait to write back while appends take every
                                                      write slot
``agt_admit_acct.sv``            119-120   if arm     a lossy arrival while the shared pool is exhausted
                                                      or overdrawn by headroom, so the free count is zero
                                                      or below
``agt_csr_regs.sv``              220       then arm   enough corrected ECC events to saturate
                                                      ``ERR_COUNT`` of the ECC counter
``agt_csr_regs.sv``              270       block      a class-table write to an unused word at the
                                                      ``agt_csr_regs`` ports (the APB decoder refuses
                                                      these, so this may instead be excluded)
``agt_pace_event.sv``            439       else arm   a PACE_INTERVAL access while events hold the flow
                                                      table port for more than one cycle
``agt_rank.sv``                  422       else arm   a class table access while tag updates hold the
                                                      rank table port
``agt_rank.sv``                  433       else arm   a CLASS_CFG write that moves a flow to another class
                                                      while the clear port is busy
================================ ========= ========== =====================================================

Not run
=======

The items below were not part of the run.

* Toggle, expression and FSM coverage, which are not enabled.
* The 19 top-level runs that failed as unknown tests, and the 13 known
  failures. A failing run stops without writing its data file, so none of
  them contributes coverage.
* Functional coverage sampled by covergroups, because the testbenches hold
  none. Cover points are judged from test results as described above.
* The pifo unit run on seed 42 passes at time 0, because its done flags can
  start high under random initial state, so that seed contributes no
  coverage.
