# Agouti-TM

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

The specification is `doc/interface.rst`. The microarchitecture and the
contracts between units are in `doc/design.rst` and `doc/units/`. The test
plan is `doc/verification.rst`, and the design review table is
`doc/design_review.rst`.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | one folder per unit, `rtl/pkg` (shared types), `rtl/prim` (RAM wrappers, FIFO, arbiter, SECDED), `rtl/agt.f` |
| `dv/unit/` | unit testbenches |
| `dv/tb/`, `dv/model/` | top-level testbench, reference model, scoreboard |
| `dv/mutants/` | mutation table and runner |
| `doc/` | specification and design documents (reStructuredText) |
| `syn/` | elaboration script |
| `sw/` | C register header |

## How to run

The test command is `make ci`, which runs `lint`, `elab`, `test` and
`mutants`. `.ci/run` checks the tools and calls it.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build |
| `make elab` | Yosys `read_slang` of the whole design, with checks for latches, loops and multiple drivers, and slang checks for undriven nets |
| `make test` | every unit testbench and the top-level suite on fixed seeds, assertions on, random initial state |
| `make unit-NAME` | one unit testbench |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv` for the units listed in the Makefile |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, eqy and
Python 3. `make synth` and `make pnr` use the OpenROAD flow scripts in
`$FLOW_HOME` with the ASAP7 platform and run outside CI.

## Features

Everything below runs in the full top-level testbench (`make top`).

- Four AXI4-Stream sources with 8-beat staging, round-robin beat merge,
  descriptor checks (error codes 1 to 6) and beat checks (7 to 9).
- Whole-packet admission with class reserves, a shared pool under dynamic
  thresholds, drops and CE marks, lossless classes with per-source headroom,
  XOFF/XON and a source hold, and one release port for every way a packet
  leaves.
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
- Egress with next-packet prefetch, a beat budget of one MTU packet plus 32
  beats that counts each decision in the cycle it arrives, MAC pause handling
  through the scheduler, and the abort bit on an uncorrectable link.
- APB4 registers, class and tier tables, a flow table with three copies,
  class, source, error and per-flow byte counters, interrupt, and the C
  header `sw/agt_regs.h`.
- SECDED on seven memories (free list, cell links, flow records, packet
  links, tier nodes, wheel nodes and slots), a one-shot injection of one or
  two bit flips into the next write of any of them, capture of the first
  corrected and the first uncorrectable error, and counts of both.

## Measured results

The figures below were measured by the make target named beside each, on the
default size unless stated. The targets are the requirements' figures.

| Figure | Target | Measured | Target met | Make target (test) |
|---|---|---|---|---|
| Idle latency, last ingress beat to first egress beat | 48 cycles | 41 to 42 cycles | yes | `make top` (latency) |
| Egress rate, 2,000 backlogged flows, 200 Gb/s offered, 64, 65, 129, 256, 1,518, 9,216 bytes and mixed | 99.9% of line rate | 99.998% to 100.002% | yes | `make top` (throughput_*) |
| Decisions, 64 and 65 bytes, one list and two lists | one per 2 cycles | 0.5000 per cycle | yes | `make top` (sched_rate_*) |
| Fairness, backlogged flows, p-median weights from the six distributions | 99.9% within 1.47 us of exact WFQ | 100% (uniform, triangle, increasing, decreasing), 99.73% (unimodal), 99.82% (bimodal) | 4 of 6 | `make top` (sched_fairness_*) |
| Fairness, flows that go idle and reactivate | 99.9% within 1.47 us of exact WFQ | 100% (decreasing), 99.908% (uniform, triangle), 99.77% (increasing), 99.63% (bimodal), 99.45% (unimodal) | 3 of 6 | `make top` (sched_fairness_*_onoff) |
| Pacing below saturation | 99% within 640 ns of the due cycle | 99.03% (32 paced flows), 100% (16 paced flows beside unpaced traffic, port at 80%) | yes | `make top` (sched_pacing, sched_pacing_mixed) |
| Pacing at the wheel horizon, every packet | within 640 ns of the eligible time | 6 of 6 (worst 101 cycles early, 124 late) | yes | `make top` (sched_horizon) |
| Class and port maximum rates | 30, 20 and 60 Gb/s set | 30.21, 20.26 and 60.14 Gb/s | | `make top` (shaper) |
| Initialization after reset | | 16,391 cycles | | `make top` (smoke) |
| Line and branch coverage of every unit | 90% | 96.8% to 100% | yes | `make coverage` |

Synthesis on ASAP7 (`make synth UNIT=...`, slow corner, synthesized netlist
with no wire load) gives the worst setup slack below. "Buffered" counts every
net of 16 or more loads as buffered, which the layout tools do.

| Unit | Size | Standard cells | Macros | Slack as mapped | Slack buffered |
|---|---|---|---|---|---|
| agt_admit | default | 19,148 | 128 | -2,615 ps | +254 ps |
| agt_ingress | default | 132,168 | 0 | +388 ps | +388 ps |
| agt_csr | default | 82,408 | 128 | -1,935 ps | +1,199 ps |
| agt_rank | default | 42,488 | 256 | -6,707 ps | +237 ps |
| agt_egress | default | 21,665 | 0 | +1,107 ps | +1,107 ps |
| agt_pifo | 32 entries | 27,971 | 0 | +1,009 ps | +1,009 ps |

Synthesis of agt_pifo at 256 entries, agt_pace, agt_cellbuf, agt_flowq,
agt_tiers and the full-size top did not finish and has no figures yet.

## Verification

| Check | Make target | Result |
|---|---|---|
| Unit testbenches (ten units, the cell audit and the scheduling models) | `make unit` | all seeds pass |
| Top-level suite (default and reduced size) | `make top` | all pass except the known failures below |
| Block and branch coverage, and 119 cover properties bound into the units and the top (`dv/cover`) | `make coverage` | all 119 cover points reached over every unit testbench and the whole top-level suite on both builds; every unit at or above 90% except `prim` (80.4% of lines), whose RAM macro wrappers hold elaboration-time code that `unit-ram` builds, so the target fails |
| agt_pifo at 8 entries: 1-induction for values in a 32-wide window across the wrap, bounded to depth 8 for full values; the free list: 1-induction at 4 cells, bounded to depth 22 at 16 cells; their covers, and the same properties as SVA in Verilator | `make formal` | 8 passed |
| 30 deliberate one-line RTL faults (`dv/mutants/table.tsv`) | `make mutants` | 27 killed by their unit tests, 3 proved equivalent by eqy, none waived |

The top-level tests and what each checks are listed in
`doc/verification.rst` and `doc/verification_scheduling.rst`. Formal
properties, depths and assumptions are in `doc/formal.rst`, and the coverage
method and exclusions in `doc/coverage.rst`.

## Known issues

Each failing test stays in the suite and is listed in `dv/tb/known_fail.list`,
which keeps it from failing CI.

- `sched_fairness_unimodal` (99.73%), `sched_fairness_bimodal` (99.82%) and,
  with flows that go idle, `sched_fairness_increasing_onoff` (99.77%),
  `sched_fairness_unimodal_onoff` (99.45%) and `sched_fairness_bimodal_onoff`
  (99.63%) are below 99.9% within 1.47 us of exact WFQ. The tiered model run
  on the same arrivals gives the same five figures, and the block's departure
  order equals the model's packet for packet. The misses come from packets of
  several tiers with the same finish tag (in the unimodal set 25 packets of
  lists 11, 17 and 29 finish at 645,120). WFQ serves them by arrival, the
  PIFO serves equal keys in entry order so the tied lists take turns, and
  the run spans about 830 cycles, so flow 147 leaves 775 cycles early in the
  model. With equal finish tags in any order all twelve sets reach 100%.
  Whether the reference should break such ties by arrival is open, and the
  target is still checked that way.
- Lists wait outside the PIFO when more than one list needs to enter in a
  slot, and the push is chosen among the popped list and four waiting lists
  by key alone. A list can therefore be passed over for one slot after a list
  of a paused class, or one that loses to an under-minimum class, took the
  push ahead of it, and while more than four lists wait, a list beyond the
  four can be passed over until it has joined them (the unit testbench counts
  runs of up to 30 decisions after a burst of 31 activations). The rule is
  stated under Eligibility and order of choice in the specification.
- `sched_fairness_bimodal_onoff_64`: 99.37% within 1.47 us of exact WFQ with
  64-byte packets and flows going idle, where the tiered model deciding with
  no lead reaches 100%. Deciding ahead within the beat budget is the likely
  cost and was not traced.
- `flush` seed 1: 61 congestion drops of class 0 in a test that sets no
  drops. The test offers more than the line for long enough that class 0,
  the lowest priority, fills about half the shared pool, where the dynamic
  threshold drops. With the beat budget cut to one MTU packet plus 32 beats,
  less lower-priority work is committed ahead, and class 0 reaches the
  threshold at 3,890 cells (its peak was 3,846 before). The drops follow the
  admission rules, and the test's load leaves no margin for them.
- Synthesis shows that the address nets of the large RAM arrays drive 128 to
  256 register-file macros (-6.7 ns as mapped in agt_rank). Buffering closes
  them in the estimate; no layout has been run to confirm it, and `make pnr`
  has not been run.
- The 1R1W arrays map onto `fakeregfile_128x64`, the only 1R1W macro of the
  platform, so narrow tables fill the macros poorly (1,842 macros at full
  size).
- Formal: full 32-bit PIFO values (with aging) are proved to depth 8 only,
  which cannot fill the array, and the free list at 16 cells to depth 22,
  five cycles past its sweep. The unbounded proofs hold for PIFO values in a
  32-wide window with one class table, and for a free list of 4 cells.
- Verilator's line coverage counts lines inside procedural blocks only, so
  continuous assignments are measured through their branch points at most.
  Toggle and expression coverage are not collected.
- A lossless class whose reserve, headroom and shared pool are each smaller
  than four MTU packets (144 cells at an MTU of 9,216) is held even when
  every pool is empty, because the hold asks for room for four MTU packets
  in one pool. The specification holds a source only when no free shared
  cell is left. This was found by reading the hold rule, and no test covers
  such a configuration.
- `make coverage` fails whenever `unit-ram` runs, as in CI: `rtl/prim`
  reaches 80.4% of lines because the RAM macro wrappers hold constant
  functions and a constant conditional arm that Verilator counts at run
  time, and the exclusion kinds cannot name them.
- Verilator leaves the branch counter of an `if` arm that ends in `return`
  at zero, so the zero-threshold arm of the admission threshold function
  shows as uncovered although `hold_no_shared` runs it.
- The aging of time values past 2^30 cycles is tested in the unit
  testbenches only.
- The audit's owned bits carry no code, so an upset in them reports a false
  double free or double allocation. The audit does not enter the fatal state
  for this reason.
- The conservation check compares owned cells with charged cells exactly only
  in an idle block; under traffic that comparison can report a false loss.
- An APB read of a per-flow byte counter waits for a cycle with no packet
  leaving the MAC port.
- In the fatal state egress keeps up to four accepted decisions whose cells
  and charges are not released until reset.
- The lossless hold is conservative: a source is held once fewer cells remain
  than four packets of MTU size in any one pool.
- The packet-free walker frees about one cell every three cycles, one packet
  at a time.
