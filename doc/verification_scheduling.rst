===========================================
Agouti-TM Scheduling Verification
===========================================

.. sectnum::

Reference models
================

The scheduling side of the top-level verification is one SystemVerilog
package, ``agt_sched_pkg`` (``dv/model/sched/``), of plain classes. It holds
an exact WFQ schedule, a model of the tiered discipline as the interface
specification states it (Section 6, Scheduling), the directional p-median
program that chooses tier weights, the measurements of the scheduling
targets and the top-level scenarios. Nothing in it is derived from the RTL.

Exact WFQ
---------

``agt_sched_wfq`` computes the packet-by-packet WFQ schedule of a set of
packets on one 100 GbE link. Each packet gets a start tag ``S = max(F_prev,
V(a))`` and a finish tag ``F = S + W x INV_WEIGHT`` at its arrival ``a``, where
``V`` is the GPS virtual time (Tiered-Service Fair Queueing thesis, Section
3.3). The link serves the smallest finish tag among the packets present, and
ties go to the earlier arrival. A flow's weight is ``1 / INV_WEIGHT`` of its
tier.

Time is kept in ticks of 1/125 cycle, so that one byte on the wire is exactly
four ticks at 31.25 bytes per cycle and link times stay integral. The work
``W`` of a packet in the tags and in GPS is its length plus 20 bytes of
preamble and gap, which makes the fluid system serve exactly the wire's
rate. For packets of one length this gives the same order as the block's
``L x INV_WEIGHT`` tags. GPS virtual time is a double and advances at 0.25
byte per tick over the sum of the weights of the flows busy in GPS.

A departure is the end of the frame on the wire. ``rate_divisor`` slows the
link by an integer factor, which the late-activating flow scenario uses for
a class shaped to 10% of the line.

Tiered discipline
-----------------

``agt_sched_tier`` holds the class, tier and flow tables and implements the
discipline of the interface specification in two ways.

``ideal_order()`` gives the exact decision order when every packet is queued
before the first decision. Flows are activated in arrival order, each list
is a FIFO of flows, a continuation is appended at its decision, the list of
the earliest key ``{7 - PRIO, value}`` is served and equal keys go in the
order they entered the PIFO. ``V[c]`` moves to the start tag of each packet
sent and never backwards. Tags are kept unwrapped in 64 bits, so ordering
them is what the block's 32-bit serial compare must reproduce. The order is
exact for the block when every list holds at least two backlogged flows of
one packet length, because the block's continuation latency is then hidden
behind the other flows of the list. Flows must start with ``F_prev`` at or
behind ``V``, as after reset.

The rule check (``arrive()``, ``pause()``, ``depart()``) replays the observed
traffic and decides, for each departure, whether the choice was legal at the
moment it was made. The exact cycle of a decision and of a list append is
not visible at the ports, so each is bounded by a window, and a choice is an
error only when it is wrong for every timing inside the windows. The
windows are set by the bounds below.

============== ======= ===========================================================
Bound          Default Meaning
============== ======= ===========================================================
act_min        4       last beat accepted at the source to list append, least
act_max        256     the same, most
cont_max       64      decision to the continuation's list append, most
lead_min       8       decision to first beat at the MAC, least
lead_max       1024    decision to first beat at the MAC, most
merge_max      48      last beat accepted to the block's arrival time stamp
wheel_early    256     release ahead of the eligible time, most
wheel_late     512     release after the eligible time, most
pause_lag      16      i_mac_pause change to its effect on decisions
============== ======= ===========================================================

``lead_max`` covers the beat budget (256 beats of 64-byte packets are 688
cycles at line rate) plus the packet in flight. A flow's append window is the
later of its arrival window and the window of its previous decision, pushed
to the wheel release window when it is paced. Start tags are carried as
ranges, using ``V`` after the decisions surely and possibly before the
append. A continuation whose packet was queued before the decision keeps
its exact place among the continuations of its list.

The rule check reports the errors below.

============ ================================================================
Error        Raised when
============ ================================================================
unknown      the packet never arrived or has already left
flow order   the packet is not its flow's head
early        the flow cannot have been listed, for example a paced flow sent
             more than one slot ahead of its eligible time
paused       the class was paused over the whole decision window
list order   another flow of the same list was surely appended first
priority     a list of a higher PRIO was surely listed and surely eligible
rank         every possible head of another list of the same PRIO had a
             smaller value than the chosen one
============ ================================================================

A list constrains a decision only when its class is enabled, has no maximum
rate and was not paused at any time in the window. When any enabled class
has a minimum rate, the rank and priority comparisons are skipped and the
decision is counted as not judged. The order of equal keys is not checked.
Blocked entries of a time-based program that keep their place behind a
chosen value (interface specification, Section 6.3) are given that value as
their upper bound.

Directional p-median
--------------------

``agt_sched_pmedian.choose()`` solves the directional p-median problem of
the Tiered-Service Fair Queueing thesis, Section 2.3, by dynamic
programming in ``O(n^2 p)``. Each of the ``p`` supply points is the largest
demand it serves, and the total excess of supply over demand is the least
possible. ``tier_of()`` maps a demand to the smallest supply point at or
above it, and ``inv_weight()`` turns a supply point into an inverse weight,
the highest rate getting 64. The demand spread must then stay within 1,024
to keep ``INV_WEIGHT`` within 16 bits.

``agt_sched_demand`` draws demand sets from the six distributions of the
thesis, Section 2.5, with a seeded xorshift generator. The shapes on
``[0, 1]`` are listed below.

=========== =============================================================
Shape       Draw
=========== =============================================================
uniform     uniform
triangle    mean of two uniforms, peak at 0.5
increasing  density rising linearly, square root of a uniform
decreasing  density falling linearly, one minus the square root
unimodal    normal, mean 0.5, sigma 0.125, redrawn outside [0, 1]
bimodal     normal at 0.25 or 0.75 with equal odds, sigma 0.08
=========== =============================================================

Measurements
------------

Each measurement prints its figure beside the requirement's target, ends
the line with ``met`` or ``MISSED`` and returns 1 when the target is met.
The four measurements are listed below.

=============================== ============================== ===========
Class                           Figure                         Target
=============================== ============================== ===========
``agt_sched_fairness``          packets whose last beat is      99.9%
                                within 588 cycles (1.47 us) of
                                their exact WFQ departure
``agt_sched_pacing``            paced packets whose first beat  99%
                                is within 256 cycles (640 ns)
                                of their eligible time, early
                                or late
``agt_sched_throughput``        bytes plus 20 per frame over    99.9%
                                31.25 bytes per cycle
``agt_sched_decision_rate``     decisions per cycle             0.5
=============================== ============================== ===========

Fairness runs exact WFQ over the packets that left, with each flow at its
tier weight. Packets that arrived while their class was held count as
arriving at the release. Pacing follows the block's rule for the eligible
time, ``max(eligible, now) + (L x PACE_INTERVAL) >> 12``, with the first
beat at the MAC standing in for the decision time, and a packet that
arrives after its eligible time is due at its arrival. Throughput counts a
frame in the cycle of its last beat and cuts the window to run from one
frame end to another, so that a jumbo frame at the edge does not bias the
figure. The decision rate counts one decision per packet at its first beat.

Use from the testbench
======================

The environment extends ``agt_sched_env`` once over its own register tasks,
source drivers and MAC model, and then runs a scenario in a few lines:

.. code-block:: systemverilog

   import agt_sched_pkg::*;

   class agt_tb_sched_env extends agt_sched_env;
     // the nine tasks and three functions below, each a call into the
     // testbench's own agents
   endclass

   agt_tb_sched_env       sched_env = new(...);
   agt_sched_fairness_test test      = new("fairness uniform", sched_env, DIST_UNIFORM, 0, seed);
   test.run();
   test.summary();
   if (!test.passed()) $error("scheduling scenario failed");

Every scenario expects a block fresh from reset (``V`` at zero, every flow
idle) and the MAC model at 100 GbE. The methods of the handle are listed
below.

====================== ========================================== ==============================================
Method                 Arguments                                  Action
====================== ========================================== ==============================================
``set_class``          cls, enable, prio, lossless, rank,         CLASS_CFG and the class shapers through
                       const_value, min_rate, max_rate,           agt_class, with the testbench's own pool
                       max_burst, output pslverr                  settings
``set_tier``           cls, tier, inv_weight                      agt_tier
``set_flow``           flow, cls, tier, pace_interval             agt_flow (PACE_INTERVAL, then FLOW_CFG)
``apb_write``          address, data, output pslverr              one APB write
``apb_read``           address, output data, output pslverr       one APB read
``send``               flow, cls, length, output id               queues one packet on a source and returns at
                                                                  once with a unique id
``set_pause``          mask                                       drives ``i_mac_pause``
``set_mac_full_rate``  full                                       MAC takes a beat every cycle (1) or drains at
                                                                  100 GbE with 20 bytes per frame (0)
``wait_cycles``        cycles                                     waits on ``i_clk``
``now``                                                           returns the current cycle
``record``             ref packets                                every packet sent since ``clear_record``,
                                                                  with its arrival, first and last beat cycles
``clear_record``                                                  starts a new record
====================== ========================================== ==============================================

In the record, ``arrival`` is the cycle in which the packet's last beat was
accepted at its source port, and ``first_beat`` and ``last_beat`` are the
cycles of its first and last beats at the MAC. Each is -1 until it happens,
and a dropped packet never leaves. The packet is matched by id, which the
scoreboard already tracks. The lossless classes that scenarios configure
must admit their preloads (at most 4,096 cells) without holding the sources
for good.

The models can also be used on their own. ``agt_sched_fairness.add_schedule()``
takes a record and a map from flow to inverse weight, and
``agt_sched_tier`` takes ``arrive()`` and ``depart()`` calls in cycle order.

Scenarios
=========

Each scenario is a class with ``run()``, ``passed()`` and ``summary()``.
Its constructor takes a name, the handle, the scenario's own arguments and
an optional seed. The own arguments are length and lists for the rate test,
profile for the throughput test (a length, or 0 for IMIX) and shape and
reactivate for the fairness test. Every scenario with traffic also replays its record through the rule check,
which must report no error. The scenarios and their checks are listed below.

========================================= ===================================================================
Scenario                                  Checks
========================================= ===================================================================
``agt_sched_rate_test``                   64 flows of 48 packets of 64 or 65 bytes, on one list or two, loaded
                                          while paused and drained by a MAC at one beat a cycle. Decision rate
                                          over the middle 80% at least 0.5 per cycle, departure order equal to
                                          the ideal tiered order.
``agt_sched_throughput_test``             2,000 flows over 32 tiers of one lossy class, 200 Gb/s offered for
                                          24,000 cycles, lengths 64, 65, 129, 256, 1,518, 9,216 or simple IMIX
                                          (64, 576 and 1,518 bytes at 7:4:1). Throughput over the last 20,000
                                          cycles at least 99.9%.
``agt_sched_fairness_test``               256 flows on 32 tiers chosen by the p-median program from one of the
                                          six distributions (rates 1 to 100), FINISH_TAG, 1,024-byte packets,
                                          loaded while paused and kept four packets deep for 40,000 cycles.
                                          With the reactivate argument set, flows go on and off for 2,000 to
                                          8,000 cycles.
                                          Fairness at least 99.9%, both figures reported.
``agt_sched_late_flow_test``              The thesis's late-activating flow (Section 4.1.2). Three flows of one
                                          tier are backlogged, a fourth joins between the second and third
                                          decisions of a class shaped to 10%. Decision order 1, 2, 3, 1, 2, 4, 3
                                          and the late flow no more than n - 2 = 2 places behind WFQ.
``agt_sched_wrap_test``                   Four flows at 0x7FFF and 0xFFFF, two per list, carry V across 2^32
                                          about every 11 packets and leave in the ideal order. An idle flow
                                          comes back while V is 2^31 to 2^32 past its F_prev modulo 2^32, the
                                          moment taken from the ideal order, and must restart at V with at
                                          most three packets going ahead of it.
``agt_sched_pause_test``                  Class 1 (PRIO 6) preloaded, class 0 (PRIO 2) at line rate, class 1
                                          paused for 8,000 cycles. Class 1 sends at most 256 beats plus one
                                          packet after the pause, class 0 fills the line during it, class 1
                                          resumes within 1,200 cycles (the decided class 0 work takes about
                                          600) and then holds the line.
``agt_sched_pacing_test``                 32 flows paced at 2 Gb/s with 64 to 1,518 bytes, RANK PACING.
                                          Pacing at least 99%.
``agt_sched_horizon_test``                Three flows eligible 4,094, 4,095 and 4,096 slots after their first
                                          packet, so filed 4,094 to 4,097 slots ahead. Every second packet
                                          within one slot of its eligible time, in order.
``agt_sched_refusal_test``                Raw CLASS_CFG writes: tag programs and mixed programs sharing a
                                          PRIO, programs 5 to 7, a disabled class, a class changing its own
                                          program. PSLVERR as the specification states and no change on a
                                          refused write.
========================================= ===================================================================

The fairness scenario ranks by finish tag, the order WFQ serves in. With
START_TAG a flow at 1/100 of the top rate leaves up to one of its own packet
times early, far beyond 588 cycles. Note that every flow starts backlogged
at the same instant, so that its tags and the WFQ tags differ by the same
offset. A flow that joins a running class starts at ``V``, the start tag of
the last packet sent, which can lie far behind the GPS virtual time after a
low-weight packet. The reactivating figure measures that cost.

The horizon scenario runs for about 1.05 million cycles. The others run for
under 100,000 cycles each.

Self-test
=========

``make unit-sched_model`` builds ``dv/unit/sched_model/tb_sched_model`` and
runs it on the seeds in ``dv/unit/sched_model/seeds`` (1, 7 and 42). The run
prints PASS only when every check passed, and exits with an error
otherwise. Every expected value is worked by hand, found by brute force or
taken from an independent implementation. The checks are listed below.

=================== ========================================================================
Group               Checks
=================== ========================================================================
WFQ by hand         equal weights, weights 1 and 1/2, a late-activating flow
                    (``V = 10 x 31.25 / 2``), V speeding up when a flow leaves GPS, unequal
                    weights across an idle gap, an idle link
WFQ against GPS     20 random sets per seed of 2 to 6 flows and 150 packets. A direct GPS
                    fluid simulation with no virtual time must finish packets in finish tag
                    order, and each WFQ departure must lie within one largest frame of its
                    GPS finish (Parekh and Gallager)
p-median            a six-point set worked by hand for p = 1, 2, 3 and 6, and 120 random
                    sets from the six shapes against exhaustive search
Demand shapes       20,000 draws of each shape against the exact mean and one or two
                    interval probabilities
Measurements        targets hit exactly and missed by one, window edges, pacing interval
                    rounding, a packet due at its arrival
Ideal order         START_TAG, FINISH_TAG, ARRIVAL and PRIO orders of three flows worked by
                    hand, and an order and its start tags across 2^32
Rule check          hand sequences for each error kind and their legal twins
Scenarios           every scenario run on a cycle-stepped stand-in written from the
                    specification, which must pass, the wraparound and fairness scenarios
                    on a stand-in that serves by arrival, and the wraparound scenario on
                    one that compares tags with no lap count, which must all fail
=================== ========================================================================

The results of the last run are below (Verilator 5.052).

======================= ====== ======== ========
Command                 Seeds  Checks   Result
======================= ====== ======== ========
make unit-sched_model   3      130 each PASS
======================= ====== ======== ========

The stand-in runs print the figures of a block that follows the
specification with zero extra latency. They are listed below for seed 1.

======================================= ==================================
Run on the stand-in                     Figure
======================================= ==================================
rate, 64 B one list and 65 B two lists  0.5000 decisions per cycle
throughput, 1,518 B and IMIX            99.997% and 100.009%
fairness, uniform, backlogged           100% (worst 144 cycles late)
fairness, bimodal, on and off           91.7% (MISSED, worst 1,748 late)
pause                                   256 beats after the pause, 100%
pacing                                  100% (worst 118 cycles early)
late flow                               place 6, WFQ place 4
======================================= ==================================

A frame counts in the cycle of its last beat, which is rounded down, so a
throughput figure can pass 100% by a few parts in 10^5. The on-and-off
figure is a property of the discipline as specified and not
of the stand-in. A block that follows the specification exactly is
expected to miss the fairness target with flows that reactivate, and the
top-level run will report by how much.

The scenarios have not yet been run against the RTL, because the
environment handle is not yet implemented by the top-level testbench.
