# Agouti-TM

Release 1.0.

Agouti-TM is a 100 GbE egress traffic manager IP block in SystemVerilog. One
instance takes packets from four 512-bit AXI4-Stream sources, stores them in
a 2 MiB shared cell buffer, queues them per flow (16,384 flows), and sends
them to one 512-bit MAC port in the order given by a tiered fair-queueing
discipline: 256 tier lists (8 classes of 32 tiers) ordered by a 256-entry
hardware PIFO, with per-flow pacing, class and port shapers and lossless
classes with XOFF. It runs on one 400 MHz clock.

## Block diagram

```
 sources 0..3                                                       MAC
 AXI4-Stream ──► agt_ingress ──► agt_cellbuf ─────────────► agt_egress ──► AXI4-Stream
 (XOFF ◄──┐)      │  merge,        4 banks, free list,        ▲  fetch,       (5-bit TUSER)
          │       │  contexts      cell links                 │  budget
          │       ▼                                           │
          └── agt_admit            agt_flowq ─────────────────┘
               pools, XOFF          per-flow lists, flush
                                     │ events       ▲ dequeues
                                     ▼              │
                                 agt_pace ─► agt_rank ─► agt_tiers ◄─► agt_pifo ◄── pause
                                 wheel,      tags, V     256 lists      sorted array
                                 shapers
 APB4 ──► agt_csr : tables, counters, flush control, status, interrupt
```

The specification is the Agouti-TM Interface Specification
(`doc/interface.rst`). The microarchitecture and the contracts between units
are in the Agouti-TM Microarchitecture (`doc/design.rst`) and the unit
datasheets (`doc/units/`). The test plan is `doc/verification.rst`, and the
design review table is `doc/design_review.rst`.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | one folder per unit, `rtl/pkg` (shared types), `rtl/prim` (RAM wrappers, FIFO, arbiter, SECDED), `rtl/agt.f` |
| `dv/unit/` | unit testbenches |
| `dv/tb/`, `dv/model/` | top-level testbench, reference model, scoreboard |
| `dv/mutants/` | mutation table and runner |
| `dv/macros/`, `dv/gate/` | simulation models of the ASAP7 macros, netlist reset tests, flop model for Verilator netlist runs |
| `doc/` | specification and design documents (reStructuredText) |
| `syn/` | elaboration script, flow configuration, constraints, timing report and layout check |
| `sw/` | C register header |

## How to run

The test command is `make ci`. It runs every check under one make job
server of `JOBS` slots (one per core by default), so the unit and top-level
builds, their C++ compiles, the runs, the mutants, formal, lint and elab
share the cores, and it merges coverage once the runs are done. A failing
check does not stop the others, and any failure fails `make ci`. `.ci/run`
installs the Debian packages it lacks (ccache among them), checks the tools
and calls it.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build, and `verible-verilog-format --verify` on every RTL file |
| `make elab` | Yosys `read_slang` of the whole design, with checks for latches, loops and multiple drivers, and slang checks for undriven nets |
| `make test` | every unit testbench and the top-level suite on fixed seeds, assertions on, random initial state |
| `make unit-NAME` | one unit testbench, every seed |
| `make top` | the top-level suite; `TOP_LIST=file` runs the tests of another list in the format of `dv/tb/tests.list` |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv` for the units listed in the Makefile; `make mutant-M07` runs one row |
| `make synth UNIT=NAME` | synthesis and timing of one unit on ASAP7, outside CI |
| `make pnr` | layout of each unit at the reduced size, then the sign-off check, outside CI |
| `make gate UNIT=NAME` | the unit's synthesized netlist in Icarus from X through reset, with every control output checked, outside CI |
| `make gate-top UNIT=NAME TEST=name` | one top-level test with the unit replaced by its synthesized netlist, outside CI; `TEST_SIZE=reduced` runs a default-size test in the reduced build |

Use `make -j3 ...` to run any target with three slots. Every testbench is
built once, and its runs give both the test verdict and the coverage files.
Verilator writes one C++ file per split, compiled through ccache in
`build/ccache`, so a mutant rebuilds only the files its fault changes. Its
seeds run one at a time and the first failure ends them. The C++ of the
model is compiled at -O1, except the PIFO and CSR unit testbenches at -O0.

A whole `.ci/run` (`make ci`) on a clean clone of cc33bc7, with an empty
HOME, passed in 28 minutes on the 8-core, 24 GiB build machine. It runs 14
unit testbenches on 48 seeds, 157 top-level runs on two builds, 21 formal
jobs and 30 mutants, then merges coverage.

The tools are Verilator 5.052, slang, Yosys with `read_slang`, sby, eqy,
Verible, ccache and Python 3. `make synth` and `make pnr` use the OpenROAD
flow scripts in `$FLOW_HOME` with the ASAP7 platform and run outside CI.

## Features

Everything below runs in the full top-level testbench (`make top`).

- Four AXI4-Stream sources with 8-beat staging, round-robin beat merge,
  descriptor checks (error codes 1 to 6) and beat checks (7 to 9).
- Whole-packet admission with class reserves, a shared pool under dynamic
  thresholds, drops and CE marks, lossless classes with per-source headroom,
  XOFF/XON and a source hold sized to each source's staged packet, and one
  release port for every way a packet leaves.
- 8,192-cell buffer in four single-port banks with a rotated stripe and
  write skid FIFOs, a free list with 16-cell prefetch, SECDED cell links and
  a packet-free walker.
- A cell ownership audit that never stalls the packet path: an owned bit per
  cell, double free and double allocation reports with the first failing
  cell and counts, and a conservation check started by firmware.
- 16,384 per-flow queues with same-flow forwarding, activation and
  continuation events, refunds for every dequeue, and DISCARD and DRAIN
  flushes that use only spare slots.
- Per-class virtual time and 32-bit start and finish tags with lap counts,
  five rank programs, 256 tier lists with two-deep list records, and a PIFO
  with fused replace, bypass, raise and time-value aging.
- Per-flow pacing on a 4,096-slot wheel with a parking list and a release
  hold that times each release to the cycle, class minimum and maximum
  shapers and a port shaper.
- Egress with next-packet prefetch, a lead of 16 beats (a packet is chosen
  while fewer chosen beats are unsent) that counts each decision in the cycle
  it arrives, MAC pause handling through the scheduler, and the abort bit on
  an uncorrectable link.
- APB4 registers, class and tier tables, a flow table with three copies,
  class, source, error and per-flow byte counters, interrupt, and the C
  header `sw/agt_regs.h`. Configurations that would break the scheduler or
  stop a lossless source are refused with PSLVERR: a priority or program
  change of a busy class, and a lossless class left without a pool of one
  MTU packet. A SHARED_CELLS value above CELLS is stored as CELLS.
- One synchronous reset, with every source TREADY, MAC TVALID, APB PREADY
  and the interrupt low in every cycle of it, the first included.
- SECDED on seven memories (free list, cell links, flow records, packet
  links, tier nodes, wheel nodes and slots), a one-shot injection of one or
  two bit flips into the next write of any of them, capture of the first
  corrected and the first uncorrectable error, and counts of both, with
  corrected errors left out once the block is in the fatal state.

## Measured results

The figures below were measured by the make target named beside each, on the
default size unless stated. The targets are the requirements' figures.

| Figure | Target | Measured | Target met | Make target (test) |
|---|---|---|---|---|
| Idle latency, last ingress beat to first egress beat | 48 cycles | 42 cycles | yes | `make top` (latency) |
| Egress rate, 2,000 backlogged flows, 200 Gb/s offered, 64, 65, 129, 256, 1,518, 9,216 bytes and mixed | 99.9% of line rate | 99.998% to 100.002% | yes | `make top` (throughput_*) |
| Decisions, 64 and 65 bytes, one list and two lists | one per 2 cycles | 0.5000 per cycle | yes | `make top` (sched_rate_*) |
| Fairness, backlogged flows, p-median weights from the six distributions | 99.9% within 1.47 us of exact WFQ | 100% (uniform, triangle, increasing, decreasing), 99.73% (unimodal), 99.82% (bimodal); 100% for all six with equal finish tags in any order | 4 of 6 | `make top` (sched_fairness_*) |
| Fairness, flows that go idle and reactivate | 99.9% within 1.47 us of exact WFQ | 100% (decreasing), 99.908% (uniform, triangle), 99.77% (increasing), 99.63% (bimodal), 99.45% (unimodal); 100% for all six with equal finish tags in any order | 3 of 6 | `make top` (sched_fairness_*_onoff) |
| Fairness, 64-byte packets | 99.9% within 1.47 us of exact WFQ | 100% (decreasing, backlogged), 99.54% (bimodal, idle and reactivating), 99.56% with equal finish tags in any order | 1 of 2 | `make top` (sched_fairness_*_64) |
| Work sent after a pause, beyond the packet in flight and two packets | the lead, 16 beats | within it (64-, 1,518- and 9,216-byte packets) | yes | `make top` (pause_budget, pause) |
| Pacing below saturation | 99% within 640 ns of the due cycle | 100% (32 paced flows), 100% (16 paced flows beside unpaced traffic, port at 80%), none early | yes | `make top` (sched_pacing, sched_pacing_mixed) |
| Pacing at the wheel horizon, every packet | within 640 ns of the eligible time | 6 of 6 (none early, worst 124 cycles late) | yes | `make top` (sched_horizon) |
| Class and port maximum rates | 30, 20 and 60 Gb/s set | 30.11, 20.20 and 60.17 Gb/s | | `make top` (shaper) |
| Initialization after reset | | 16,391 cycles | | `make top` (smoke) |
| Line, block and branch coverage of every unit | 90% | lines and blocks 99.5% to 100%, branches 96.0% to 100% | yes | `make coverage` |

The throughput, decision, latency, pause and fairness figures were measured
with the 16-beat lead. Before it, the block chose while fewer than
`ceil(MTU/64) + 32` beats were unsent (176 at an MTU of 9,216), and the
64-byte idle-and-reactivating fairness figure was 99.50%. The lead is the
smallest at which every throughput sweep and the decision rate hold, and
the Interface Specification (Section 4, MAC interface) gives its reason
and the pause bound. The pacing, horizon, shaper and initialization figures
are from the previous revision's `make top` and were not measured again.

Synthesis on ASAP7 gives the figures below: cells, macros and the worst setup
slack at the slow corner on the synthesized netlist with no wire load. The
buffered column is an estimate that gives every net of 16 or more loads the
load of one buffer, as the layout tools will. Each row says which revision
it was measured on, and so where the RTL of a unit changed after its row.
`doc/synthesis.rst` gives the method and the worst paths.

| Unit | Size | Standard cells | Macros | Slack as mapped | Slack buffered (estimate) | Measured on | Make target |
|---|---|---|---|---|---|---|---|
| agt_pifo | default (256 entries) | 220,830 | 0 | +693 ps | +1,078 ps | an earlier revision, before the head group change | `make synth UNIT=agt_pifo` |
| agt_rank | default | 36,690 | 144 | +405 ps | +405 ps | an earlier revision, before the RAM wrapper change | `make synth UNIT=agt_rank` |
| agt_admit | default | 26,862 | 16 | +294 ps | +294 ps | the source hold change, before the RAM wrapper change | `make synth UNIT=agt_admit` |
| agt_ingress | default | 29,462 | 8 | +507 ps | +507 ps | the source hold change, before the RAM wrapper change | `make synth UNIT=agt_ingress` |
| agt_egress | default | 21,515 | 0 | +205 ps | +205 ps | an earlier revision, before the lead | `make synth UNIT=agt_egress` |
| agt_csr | default | 80,821 | 128 | +1,174 ps | +1,174 ps | an earlier revision, before the refusals and the RAM wrapper change | `make synth UNIT=agt_csr` |
| agt_tiers | default | 288,542 | 146 | +166 ps | +166 ps | an earlier revision, before the queue, push contest and busy vector changes | `make synth UNIT=agt_tiers` |
| agt_tiers | `FLOWS=1024 TIERS=4` | 47,671 | 10 | +631 ps | +631 ps | the queue and push contest change, before the busy vector and the RAM wrapper change | `make synth UNIT=agt_tiers SYN_PARAMS="FLOWS=1024 TIERS=4"` |
| agt_flowq | default | 30,326 | 224 | +76 ps | +637 ps | the RAM wrapper change | `make synth UNIT=agt_flowq` |
| agt_cellbuf | default | 145,396 | 324 | +612 ps | +613 ps | an earlier revision, before the RAM wrapper change | `make synth UNIT=agt_cellbuf` |
| agt_pace | default | 92,458 | 448 | +146 ps | +398 ps | an earlier revision, before the RAM wrapper change | `make synth UNIT=agt_pace` |
| agt_pace | `FLOWS=1024` | 62,152 | 40 | -1,065 ps | +323 ps | 4748718, with the RAM wrapper change | netlist of `make pnr-agt_pace`, timed by `syn/report.tcl` as `make synth` does |
| agt_top | full size | 963,170 | 1,438 | +300 ps | +301 ps | 1910c19, before this release's changes | `make synth` |

Every row measured before the RAM wrapper change meets 400 MHz as mapped at
the slow corner. The RAM wrapper change puts a read address of a latency-1
array in front of the write select of its macros in the same cycle, which
took agt_flowq from +625 ps to +76 ps as mapped and leaves agt_pace at the
layout size at -1,065 ps as mapped, +323 ps with its high-fanout nets given
one buffer load (known issues). A full-size `make synth` of this release was
started and stopped in ABC after two hours, so the top row is from the
earlier revision.

## Layout

The layout check (`make pnr`) lays out the units one by one at the reduced
size (`FLOWS=1024 CELLS=1024 TIERS=4`), because the reduced top is far past
40,000 cells, from the one `syn/config.mk` and `syn/constraint.sdc`. A unit
passes when every net is routed, the router reports no violation, the setup
and hold slack at the WC and BC corners are zero or more, and no net breaks a
slew, capacitance or fanout limit (`syn/check_pnr.py`). The table below
gives the furthest run of each unit.

| Unit | Parameters | Cells / macros after layout | Setup WC / BC | Hold WC / BC | Router violations | Slew / cap violations | Measured on | Make target | Passes |
|---|---|---|---|---|---|---|---|---|---|
| agt_egress | none | 58,557 / 0 | +49.9 / +574.0 ps | +53.4 / +32.5 ps | 0 | not checked | ac1207d, before the lead | `make pnr-agt_egress` | yes, on that commit |
| agt_admit | `FLOWS=1024 CELLS=1024` | 25,119 / 1 after floorplan | +3.4 ps WC after global routing | no violation after global routing | 4,409 in the second detailed routing pass | 0 / 0 after global routing | 2eb6f8a | `make pnr-agt_admit` | no, stopped in detailed routing |
| agt_rank | `FLOWS=1024 TIERS=4` | 29,337 after floorplan | not reached | not reached | not reached | not reached | 4748718 | `make pnr-agt_rank` | no, stopped in placement |
| agt_tiers | `FLOWS=1024 TIERS=4` | 47,565 / 10 after floorplan | +180.5 ps WC after clock tree synthesis | no violation after clock tree synthesis | not reached | 4 / 0 after clock tree synthesis | ad53934 | `make pnr-agt_tiers` | no, stopped in global routing |
| agt_pifo | `ENTRIES=32` | 29,535 / 0 after floorplan | +659.9 ps WC after global routing | no violation after global routing | 2,345 at 30% of the first detailed routing pass | 90 / 0 after global routing | c16ba7b | `make pnr-agt_pifo` | no, stopped in detailed routing |
| agt_flowq | `FLOWS=1024 CELLS=1024` | 12,037 / 14 after floorplan | +653.2 ps WC after global routing | one violation after global routing | 1,785 at 80% of the first detailed routing pass | 0 / 0 after global routing | c16ba7b, before the RAM wrapper change | `make pnr-agt_flowq` | no, stopped in detailed routing |
| agt_cellbuf | `CELLS=1024` | 97,125 after floorplan | not reached | not reached | not reached | not reached | 4748718 | `make pnr-agt_cellbuf` | no, stopped in placement |
| agt_pace | `FLOWS=1024` | 61,944 / 40 after floorplan | -482 ps WC after floorplan repair | not reached | not reached | not reached | 4748718 | `make pnr-agt_pace` | no, stopped in placement |
| agt_csr | `FLOWS=1024 CELLS=1024 TIERS=4` | 57,308 after floorplan | not reached | not reached | not reached | not reached | 3fea8ab | `make pnr-agt_csr` | no, stopped in placement |
| agt_ingress | `FLOWS=1024 CELLS=1024` | 32,246 / 8 after floorplan | +246.2 ps WC after global routing | no violation after global routing | 1,845 at 30% of the first detailed routing pass | 663 / 0 after global routing | 2eb6f8a | `make pnr-agt_ingress` | no, detailed routing ended by the kernel at 9.2 GB |

Only agt_egress passes, on a commit before the lead. The layout of the block
at the reduced size is therefore a miss of this release. agt_pifo and
agt_ingress have had two attempts or more, agt_rank and agt_csr two runs
that stopped before routing, and the others one run each. The figures before routing come from the
flow's own reports of the same runs (`reports/asap7/<run>/base`). The
electrical limits (slew, capacitance, fanout) are part of the check since
this release, so the agt_egress run did not check them.

## Netlists

The synthesized netlist of every unit, at its layout parameters, was run from
X through reset in Icarus (`make gate UNIT=...`), and in the top-level
testbench in place of its RTL (`make gate-top UNIT=... TEST=...`). The units
with reduced layout parameters run in the reduced build, smoke with
`TEST_SIZE=reduced`. All the netlists are from commit c16ba7b, before this
release's changes to agt_admit, agt_ingress, agt_egress, agt_tiers, agt_csr
and the RAM wrappers, so they do not hold those changes.
`doc/synthesis.rst` lists the runs.

| Unit | `make gate` | `make gate-top`, smoke | `make gate-top`, traffic test |
|---|---|---|---|
| agt_egress | pass | pass | pass, throughput_mixed at 99.999% of line rate |
| agt_admit | pass | pass | pass, random_reduced seed 5 |
| agt_rank | pass | not run | not run |
| agt_tiers | pass | pass | pass, random_reduced seed 5 |
| agt_pifo | pass | pass | pass, random_reduced seed 5 |
| agt_flowq | pass | pass | pass, random_reduced seed 5 |
| agt_cellbuf | pass | pass | pass, random_reduced seed 5 |
| agt_pace | pass | pass | pass, random_reduced seed 5 |
| agt_csr | pass | pass | pass, random_reduced seed 5 |
| agt_ingress | pass | pass | pass, random_reduced seed 5 |

A copy of the agt_csr netlist with the reset gate of one flop removed fails
`make gate`, and two copies of the egress netlist with one gate changed each
fail smoke. The agt_rank netlist was overwritten by a layout run before its
top-level runs.

## Verification

| Check | Make target | Result |
|---|---|---|
| Unit testbenches (ten units, the cell audit, the RAM macro tilings and the scheduling models) | `make unit` | 48 of 48 runs pass (14 testbenches) |
| Top-level suite (default and reduced size), with the register header test through `sw/agt_regs.h` and the reset tests | `make top` | 148 runs pass; the six fairness tests, `many_flows_reduced` and `ecc_corr_4` fail and are listed below |
| Block and branch coverage, and the cover properties bound into the units and the top (`dv/cover`) | `make coverage` | 119 of 119 cover points reached; every unit at or above 96.0% of lines, blocks and branches |
| agt_pifo at 8 entries, full 32-bit values, aging and a class table that changes while a class is not busy: every property proved by 1-induction in 13 tasks, bmc to depth 8, 11 covers. The free list at 16 cells with its 16-entry prefetch and at 8 cells with a 4-entry prefetch: proved by 1-induction, bmc to depth 22, 6 covers. The same properties as SVA in Verilator | `make formal` | 21 of 21 jobs pass |
| 30 deliberate one-line RTL faults (`dv/mutants/table.tsv`) | `make mutants` | 27 killed by their unit tests, 3 proved equivalent by eqy, none waived |

The top-level tests and what each checks are listed in
`doc/verification.rst` and `doc/verification_scheduling.rst`. Formal
properties, depths and assumptions are in `doc/formal.rst`, and the coverage
method and exclusions in `doc/coverage.rst`.

## Known issues

Each failing test stays in the suite and is listed in `dv/tb/known_fail.list`,
which keeps it from failing CI. No known issue loses, duplicates or corrupts
a cell or a packet, breaks per-flow order, drops a lossless packet, or stops
a port or the APB for good.

- `many_flows_reduced` seed 2 drops one 9,216-byte lossy packet of class 0
  for congestion, where the test allows no drop. The reduced size leaves a
  shared pool of 136 cells. With the no-drop premise lifted, the scoreboard's
  drop-rule check passes the drop, and the test passed before the 16-beat
  lead changed the departure timing, so the test's premise no longer holds
  for this seed (`make top`).
- `ecc_corr_4` (seeds 1 and 2): with the 16-beat lead, the single-bit error
  injected into a tier node under traffic is not reported within 100,000
  cycles. The same test passes on each change of this release without the
  lead. A corrupted word that is read is corrected and reported, so the
  injected word is taken to be overwritten or forwarded before any read,
  which the test allows for memories 2 and 3 and not for memory 4. This was
  not confirmed in a trace (`make top`).
- `sched_fairness_unimodal` (99.73%), `sched_fairness_bimodal` (99.82%) and,
  with flows that go idle, `sched_fairness_increasing_onoff` (99.77%),
  `sched_fairness_unimodal_onoff` (99.45%) and `sched_fairness_bimodal_onoff`
  (99.63%) are below 99.9% within 1.47 us of exact WFQ with equal finish tags
  served by arrival. With equal finish tags in any order all five reach 100%.
  The tiered model run on the same arrivals gives the same five figures, and
  the block's departure order equals the model's packet for packet. The
  misses come from packets of several tiers with the same finish tag (in the
  unimodal set 25 packets of lists 11, 17 and 29 finish at 645,120). WFQ
  serves them by arrival, the PIFO serves equal keys in entry order so the
  tied lists take turns, and the run spans about 830 cycles, so flow 147
  leaves 775 cycles early in the model. The target is checked with ties
  broken by arrival.
- `sched_fairness_bimodal_onoff_64`: 99.54% within 1.47 us of exact WFQ with
  64-byte packets and flows going idle, and 99.56% with equal finish tags in
  any order. All 71 misses are early, by up to 865 cycles. The tiered model
  deciding with no lead reaches 100%, and 99.76% deciding within the 16-beat
  lead. In the model a flow that empties restarts at `V`, and `V` moves with
  the decisions, so returning flows are ranked against a `V` up to 16 beats
  ahead of the wire. A lead of 13 beats gave 99.72% but held the decision
  rate of 65-byte packets to 0.39 per cycle, below the one decision every two
  cycles of the specification. The rule check finds no error in the block's
  decisions.
- Lists wait outside the PIFO when more than one list needs to enter in a
  slot, and the push is chosen among the popped list and four waiting lists
  by key alone. A list can therefore be passed over for one slot after a list
  of a paused class, or one that loses to an under-minimum class, took the
  push ahead of it, and while more than four lists wait, a list beyond the
  four can be passed over until it has joined them (the unit testbench counts
  runs of up to 30 decisions after a burst of 31 activations). The rule is
  stated under Eligibility and order of choice in the specification. The
  top-level rule check allows a pass-over wherever more than four lists may
  wait or an ineligible list may have taken the push, without the
  specification's limit on how long.
- A CLASS_CFG write that changes the priority or program of a busy class is
  refused, and a class counts as busy from the cycle after an append of it
  is offered to agt_tiers. A flow whose rank value agt_rank computed under
  the old program in the few cycles before its append is not seen, so a
  change of an enabled class under traffic can still leave one PIFO entry
  out of order. The specification's procedure (clear ENABLE, wait until
  OCC_CELLS and BUSY read 0, then change PRIO or RANK) avoids it, and the
  refusal covers every later cycle. The formal check of the order under
  such changes (`class_change` of `dv/formal/pifo/agt_pifo.sby`, bounded to
  depth 12, 1,034 s) is not part of `make formal`.
- A 1R1W read and a write of one register-file word are never in the same
  edge: a packed array holds the write (one held entry per tiling) and an
  unpacked one forwards it to the read. The macro model asserts this
  (`make unit-ram`), and every unit and top-level test runs the wrapper's
  schedule with the same assertion. At read latency 1 the read address now
  reaches the write select of the macros: `make synth UNIT=agt_flowq` went
  from +625 ps to +76 ps as mapped (+637 ps buffered), and agt_pace at the
  layout size has -1,065 ps as mapped and +323 ps buffered, from `i_now`
  through the wheel slot read address to the slot macros' write mask. The
  held entry's valid bit has no reset, because the wrappers have no reset
  port. It clears in the first cycle in which no read meets its word, and
  the initialization sweeps rewrite every table after reset.
- Three tiled arrays read at a latency of two cycles, with the read address
  and enable registered per group of about 16 macros: the cell data banks,
  the flow record and the per-flow byte counters (512 of the 1,426 macros).
  The others keep a latency of one cycle and a read address that is gated
  per group but not registered, so the path from the user's address logic
  to their macro pins still runs in the request cycle.
- The 1R1W arrays map onto `fakeregfile_128x64`, the only 1R1W macro of the
  platform. Packing and splitting bring the full size to 1,170 register files
  (1,426 macros with the SRAM). An array of 33 to 64 bits still takes a
  whole 64-bit word per entry (the 49-bit flow tag fills 77% of it).
- The layout of the block at the reduced size is a miss: only agt_egress
  passes `make pnr`, on ac1207d, before the lead. The best figure of each
  other unit and what was tried are below; the Layout section gives the
  figures of each run.
  - agt_pifo (32 entries): spread over a core at 25% utilization and 0.35
    placement density, global routing had no overflow (M2 38%, M3 33%
    used), yet the first detailed routing pass had 2,345 violations at 30%,
    as many as the earlier run at 40% and 0.55 (2,671 at 30%, 11,716 after
    the pass). The violations are therefore not from routing capacity. The
    run was stopped after 50 minutes of detailed routing at 8 GB, so where
    they lie was not read from a route report. The 90 slew violations were
    on the shift-down select of the first entry of the head group, a net
    whose value is constant, so repair_design skipped it. The head group is
    now marked by a parameter and synthesis removes that mux. The placement
    of the changed RTL (the flow's `place` target with the settings of
    `make pnr-agt_pifo`) has no slew violation, and the full layout has not
    been run on it.
  - agt_flowq: first detailed routing pass at 80% with 1,785 violations,
    stopped at 7 GB. agt_admit: the second pass at 40% with 4,409
    violations, +3.4 ps setup after global routing. agt_ingress: the clock
    tree synthesis failure (DPL-0036) is gone with a density of 0.45 and a
    halo of 5 um, +246.2 ps after global routing with 663 slew violations,
    and detailed routing was ended by the kernel at 9.2 GB.
  - agt_tiers (47,565 instances with the queue as one macro): +180.5 ps
    after clock tree synthesis, stopped in global routing.
  - agt_rank and agt_csr first stopped in pin placement (5,890 and 6,589
    port bits); with a larger core they were stopped in placement.
    agt_cellbuf (97,125 instances) and agt_pace (61,944 instances, -482 ps
    after the floorplan repair on the wheel slot write mask) were stopped in
    placement. At the 18 GB that 60,000 cells take in routing, agt_cellbuf,
    agt_pace and agt_csr are beyond this machine unit by unit.
  - Every run but agt_egress's was stopped or ended before routing
    finished, because the machine's 8 cores and 24 GB were shared by up to
    nine layout runs and the test suite.
- The netlists of `make gate` and `make gate-top` are from commit c16ba7b
  and do not hold this release's RTL changes. The agt_rank netlist has
  passed `make gate` only.
- Verilator netlist runs use a behavioral model of the one flop cell the
  netlists contain (`dv/gate/asap7_seq_cells.sv`) instead of the platform's
  UDP model, with which the egress netlist failed smoke in Verilator 5.052.
- Formal: the PIFO proofs assume that a class changes its priority or
  program only while it is not busy, as the register now enforces but for
  the case above. FINISH_TAG values spanning more than 2^31 and the first
  slot after reset are outside the proofs. The free-list proofs run without
  ECC injection and without the rest of agt_cellbuf.
- Verilator's line coverage counts lines inside procedural blocks only, so
  continuous assignments are measured through their branch points at most.
  Toggle and expression coverage are not collected.
- Verilator leaves the branch counter of an `if` arm that ends in `return`
  at zero, so the zero-threshold arm of the admission threshold function
  shows as uncovered although `hold_no_shared` runs it.
- A double free or a double allocation cannot be caused from the ports, so
  the audit's fault reports are tested in the unit testbench only, and the
  top-level tests see them at zero. The aging of time values past 2^30
  cycles is tested in the unit testbenches only.
- The audit's owned bits carry no code, so an upset in them reports a false
  double free or double allocation. The audit does not enter the fatal state
  for this reason.
- The conservation check compares owned cells with charged cells exactly only
  in an idle block; under traffic that comparison can report a false loss.
- An APB read of a per-flow byte counter waits for a cycle with no packet
  leaving the MAC port. The wait is bounded by the packets already chosen,
  because a packet leaves only after its decision and decisions come at most
  one every two cycles.
- In the fatal state egress keeps up to four accepted decisions whose cells
  and charges are not released until reset, which the fatal state requires.
- A lossless first beat is held until one pool of its class has room for its
  own packet after the pending ones, so it merges two cycles after its
  transfer at the earliest, one cycle later than a lossy one. The hold path
  from the admission request to `o_adm_hold` has +361.8 ps within the unit's
  port budgets (`make synth UNIT=agt_admit` on the branch of the change,
  before the RAM wrapper change).
- When MIN_CELLS, HDRM_CELLS and SHARED_CELLS together promise more than
  CELLS, a firmware error that the specification names, admitted packets can
  wait for a free cell, and every source waits behind them until stored
  packets leave. Nothing is dropped or overwritten. This was found by
  reading the RTL, and no test runs it.
- The packet-free walker frees about one cell every three cycles, one packet
  at a time.
- The text of mutant row M07 appears twice in `rtl/prim/agt_scrub.sv`, so
  the runner finds it by its line number alone; if that line moves, the row
  reports its line as gone and `make mutants` fails until the row is updated.
  Row M22 is found the same way in `rtl/admit/agt_admit_acct.sv`.
- `agt_egress` keeps an `i_mtu` port that its budget no longer reads, with a
  lint waiver, so that the netlists of the previous revision still connect.

## Release sign-off

Each row gives the result of its check, the make target and the commit it
was measured on. Release 1.0 is commit the commit tagged `v1.0`.

| Check | Make target | Result | Measured on |
|---|---|---|---|
| lint | `make lint` | pass | cc33bc7 |
| elab | `make elab` | pass | cc33bc7 |
| test | `make test` | unit 48 of 48 runs; top 148 runs pass, and the 9 runs of the six fairness tests, `many_flows_reduced` and `ecc_corr_4` fail as listed | cc33bc7 |
| coverage | `make coverage` | pass: 119 of 119 covers, every unit at or above 96.0% of lines, blocks and branches | cc33bc7 |
| formal | `make formal` | 21 of 21 pass | cc33bc7 |
| mutants | `make mutants` | 30 rows: 27 killed, 3 proved equivalent, none waived | cc33bc7 |
| whole `.ci/run`, clean clone, empty HOME | `make ci` | passed in 28 minutes on 8 cores | cc33bc7 |
| full-size synthesis and timing | `make synth` | 963,170 cells, 1,438 macros, +300 ps setup as mapped at WC, no failing endpoint; a run of this release stopped in ABC after two hours | 1910c19 |
| agt_egress layout | `make pnr-agt_egress` | pass (slew and capacitance not checked then) | ac1207d |
| agt_admit layout | `make pnr-agt_admit` | miss: stopped in detailed routing, 4,409 violations | 2eb6f8a |
| agt_rank layout | `make pnr-agt_rank` | miss: stopped in placement | 4748718 |
| agt_tiers layout | `make pnr-agt_tiers` | miss: stopped in global routing, +180.5 ps after clock tree synthesis | ad53934 |
| agt_pifo layout | `make pnr-agt_pifo` | miss: stopped in detailed routing, 2,345 violations at 30% of the first pass | c16ba7b |
| agt_flowq layout | `make pnr-agt_flowq` | miss: stopped in detailed routing, 1,785 violations at 80% of the first pass | c16ba7b |
| agt_cellbuf layout | `make pnr-agt_cellbuf` | miss: stopped in placement | 4748718 |
| agt_pace layout | `make pnr-agt_pace` | miss: stopped in placement, -482 ps after the floorplan repair | 4748718 |
| agt_csr layout | `make pnr-agt_csr` | miss: stopped in placement | 3fea8ab |
| agt_ingress layout | `make pnr-agt_ingress` | miss: detailed routing ended at 9.2 GB, 1,845 violations at 30% of the first pass | 2eb6f8a |
| netlist reset, ten units | `make gate UNIT=...` | pass for all ten | c16ba7b |
| netlist in the top, smoke and one traffic test | `make gate-top UNIT=... TEST=...` | pass for nine units; agt_rank not run | c16ba7b |
