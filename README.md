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
| `make gate-top UNIT=NAME TEST=name` | one top-level test with the unit replaced by its synthesized netlist, outside CI |

Use `make -j3 ...` to run any target with three slots. Every testbench is
built once, and its runs give both the test verdict and the coverage files.
Verilator writes one C++ file per split, compiled through ccache in
`build/ccache`, so a mutant rebuilds only the files its fault changes. Its
seeds run one at a time and the first failure ends them. The C++ of the
model is compiled at -O1, except the PIFO and CSR unit testbenches at -O0.

The stage times below were measured on a shared 8-core, 24 GiB machine
with the make target named, while other builds kept the load average
between 10 and 32. Wall times are therefore long, and the CPU time (user
and system) is the figure that adds up on an idle machine.

| Stage | Make target | Wall | CPU |
|---|---|---|---|
| 11 unit testbenches, builds and 40 runs | `make -j3 unit` | 8.8 min | 15.4 min |
| Top-level build, default size | `make -j3 build/top/full/sim` | 13.5 min | 9.3 min |
| Top-level suite, 78 runs and the reduced-size build | `make -j3 top` | 12.2 min | 21.0 min |
| 30 mutants, after the unit builds | `make -j3 mutants` | 15.0 min | 22.0 min |
| One PIFO mutant (M04) | `make -j3 mutant-M04` | 43 s | |
| Formal | `make formal` | 5.3 min | 5.7 min |
| Lint and elab | `make lint elab` | under 1 min each | |

A whole `.ci/run` on a clean clone, with an empty HOME, took 25 minutes
(1,497 s) on the same 8-core machine while a unit layout and a synthesis run
shared it.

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
| Idle latency, last ingress beat to first egress beat | 48 cycles | 41 to 42 cycles | yes | `make top` (latency) |
| Egress rate, 2,000 backlogged flows, 200 Gb/s offered, 64, 65, 129, 256, 1,518, 9,216 bytes and mixed | 99.9% of line rate | 99.998% to 100.002% | yes | `make top` (throughput_*) |
| Decisions, 64 and 65 bytes, one list and two lists | one per 2 cycles | 0.5000 per cycle | yes | `make top` (sched_rate_*) |
| Fairness, backlogged flows, p-median weights from the six distributions | 99.9% within 1.47 us of exact WFQ | 100% (uniform, triangle, increasing, decreasing), 99.73% (unimodal), 99.82% (bimodal); 100% for all six with equal finish tags in any order | 4 of 6 | `make top` (sched_fairness_*) |
| Fairness, flows that go idle and reactivate | 99.9% within 1.47 us of exact WFQ | 100% (decreasing), 99.908% (uniform, triangle), 99.77% (increasing), 99.63% (bimodal), 99.45% (unimodal); 100% for all six with equal finish tags in any order | 3 of 6 | `make top` (sched_fairness_*_onoff) |
| Fairness, 64-byte packets | 99.9% within 1.47 us of exact WFQ | 100% (decreasing, backlogged), 99.50% (bimodal, idle and reactivating), the same with equal finish tags in any order | 1 of 2 | `make top` (sched_fairness_*_64) |
| Pacing below saturation | 99% within 640 ns of the due cycle | 100% (32 paced flows), 100% (16 paced flows beside unpaced traffic, port at 80%), none early | yes | `make top` (sched_pacing, sched_pacing_mixed) |
| Pacing at the wheel horizon, every packet | within 640 ns of the eligible time | 6 of 6 (none early, worst 124 cycles late) | yes | `make top` (sched_horizon) |
| Class and port maximum rates | 30, 20 and 60 Gb/s set | 30.11, 20.20 and 60.17 Gb/s | | `make top` (shaper) |
| Initialization after reset | | 16,391 cycles | | `make top` (smoke) |
| Line and branch coverage of every unit | 90% | 96.0% to 100% | yes | `make coverage` |

Synthesis on ASAP7 gives the figures below: cells, macros and the worst setup
slack at the slow corner on the synthesized netlist with no wire load. The
buffered column is an estimate that gives every net of 16 or more loads the
load of one buffer, as the layout tools will. `doc/synthesis.rst` gives the
method and the worst paths.

| Unit | Size | Standard cells | Macros | Slack as mapped | Slack buffered (estimate) | Make target |
|---|---|---|---|---|---|---|
| agt_pifo | default (256 entries) | 220,830 | 0 | +693 ps | +1,078 ps | `make synth UNIT=agt_pifo` |
| agt_rank | default | 36,690 | 144 | +405 ps | +405 ps | `make synth UNIT=agt_rank` |
| agt_admit | default | 22,875 | 16 | +218 ps | +218 ps | `make synth UNIT=agt_admit` |
| agt_ingress | default | 28,460 | 8 | +442 ps | +442 ps | `make synth UNIT=agt_ingress` |
| agt_egress | default | 21,515 | 0 | +205 ps | +205 ps | `make synth UNIT=agt_egress` |
| agt_csr | default | 80,821 | 128 | +1,174 ps | +1,174 ps | `make synth UNIT=agt_csr` |
| agt_tiers | default | 288,542 | 146 | +166 ps | +166 ps | `make synth UNIT=agt_tiers` |
| agt_flowq | default | 24,796 | 224 | +576 ps | +1,004 ps | `make synth UNIT=agt_flowq` |
| agt_cellbuf | default | 145,396 | 324 | +612 ps | +613 ps | `make synth UNIT=agt_cellbuf` |
| agt_pace | default | 92,458 | 448 | +146 ps | +398 ps | `make synth UNIT=agt_pace` |
| agt_top | full size | 963,170 | 1,438 | +300 ps | +301 ps | `make synth` (this revision's RTL but for the reset of one agt_cellbuf flag) |

Every row of the table meets 400 MHz as mapped at the slow corner. The worst path of the top runs from a PIFO group's
comparison flags through the tiers push-back compare into a waiting-set entry.
The top run took 65 minutes in Yosys and ABC at 3.3 GB, and the fast-corner
hold figure before clock tree synthesis is -3.1 ps, at a RAM wrapper's write
register to its macro pin, as in every unit with macros. The 256-entry PIFO
alone took 40 minutes and agt_tiers 63 minutes.

The layout check (`make pnr`) lays out the units one by one at the reduced
size, because the reduced top is far past 40,000 cells. Only agt_egress has
passed it (`make pnr-agt_egress`): every net routed, no router violation, and
worst slack of +49.9 ps setup and +53.4 ps hold at the slow corner, +574.0 ps
setup and +32.5 ps hold at the fast corner, with 58,557 cells after layout.
Four more units were started and none passed, so the layout of the block at
the reduced size is a miss of this revision (known issues give each run's
best figure). agt_admit, agt_rank, agt_flowq, agt_cellbuf and agt_csr have
not been laid out.

The synthesized netlists of agt_egress, agt_pifo, agt_rank, agt_admit,
agt_flowq and agt_cellbuf, at their layout parameters, leave reset from X in
Icarus with every control output their testbenches check known
(`make gate UNIT=...`). agt_cellbuf passes since its link read uncorrectable
flag is reset; before that it stayed unknown while its valid was low. With agt_egress replaced by its netlist, 13 full-size top-level
tests pass with all their checks (`make gate-top UNIT=agt_egress TEST=...`),
smoke and throughput_mixed among them, the latter at 100.002% of line rate.
With agt_pifo (32 entries), agt_rank, agt_admit or agt_flowq replaced by
its netlist, reduced-size runs pass: five for the PIFO and three for each of
the others (`make gate-top UNIT=... TEST=...`). Two copies of the egress netlist,
each with one gate changed (on `o_mac_tdata[2]` and on `o_mac_tlast`), fail
smoke. `doc/synthesis.rst` lists the runs.

## Verification

| Check | Make target | Result |
|---|---|---|
| Unit testbenches (ten units, the cell audit, the RAM macro tilings and the scheduling models) | `make unit` | all seeds pass |
| Top-level suite (default and reduced size) | `make top` | all pass except the known failures below |
| Block and branch coverage, and 119 cover properties bound into the units and the top (`dv/cover`) | `make coverage` | all 119 cover points reached over every unit testbench and the whole top-level suite on both builds; every unit at or above 96.0% of lines, blocks and branches |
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
- `sched_fairness_bimodal_onoff_64`: 99.50% within 1.47 us of exact WFQ with
  64-byte packets and flows going idle, and 99.51% with equal finish tags in
  any order. All 77 misses are early, by up to 897 cycles, and in the
  previous revision's analysis they belonged to low-weight flows that had
  been queued for thousands of cycles. The tiered model deciding with no lead
  reaches 100%, and the model deciding ahead whenever the beat budget allows
  reaches 90.38%. In the model a flow that empties restarts at `V`, and with 64-byte
  packets up to 176 packets are chosen and not yet sent, so `V` runs ahead of
  the wire and returning flows are ranked behind the queued low-weight
  packets. The rule check finds no error in the block's 15,454 decisions, so
  the misses are a cost of deciding ahead that the specification allows.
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
  specification's limit on how long. The port events cannot bound the
  waiting lists tightly, and in the fairness runs more than four may wait
  at 96% to 99.9% of the decisions, so there a passed-over list would not be
  flagged. No decision of the scheduling runs needed either allowance.
- Three tiled arrays read at a latency of two cycles, with the read address
  and enable registered per group of about 16 macros: the cell data banks,
  the flow record and the per-flow byte counters (512 of the 1,426 macros).
  The others, among them the rank flow tag, the pace flow time, wheel head
  and node and the tiers node, keep a latency of one cycle and a read
  address that is gated per group but not registered, so the path from the
  user's address logic to their macro pins still runs in the request cycle.
  The reason for each is given in `doc/synthesis.rst`. Writes are registered
  per group in every 1R1W array. The cell data read port is now driven from
  the macro outputs through the row and bank selects, without a register.
- In a packed 1R1W array a read can reach a register-file word in the same
  edge as a masked write to another lane of that word (the read one cycle
  after the write, at either read latency). Its own lane is unchanged, and
  the macro model returns the old word, but the platform views do not state
  what the macro returns in that case. This was found by reading the tiling,
  and only the macro model has been simulated.
- The 1R1W arrays map onto `fakeregfile_128x64`, the only 1R1W macro of the
  platform. Packing and splitting bring the full size to 1,170 register files
  (1,426 macros with the SRAM). An array of 33 to 64 bits still takes a
  whole 64-bit word per entry (the 49-bit flow tag fills 77% of it).
- The layout of the block at the reduced size is missed after two attempts:
  only agt_egress passes `make pnr`. Each unit run of this revision stopped
  short, with these best figures:
  - `make pnr-agt_pifo` (32 entries, 28,588 cells): the first detailed
    routing pass ended with 11,716 violations after 75 minutes, up from 2,671
    at 30% of it, and the run was stopped in the second pass. The shift and
    compare array of the PIFO is congested at this density.
  - `make pnr-agt_tiers` (57,713 cells, the register files as binary
    multiplexers): stopped in global routing after 2 hours on 2 threads.
    After clock tree synthesis the push-back path from `i_pop` to the push
    register had +18.3 ps setup slack with 32 lists, against +166 ps for 256
    lists in synthesis, so this path may fail at full size once placed.
  - `make pnr-agt_pace`: stopped after global routing (61,443 nets, no
    overflow). After clock tree synthesis setup slack was +129 ps, with
    maximum-slew violations of up to -168 ps on the wheel slot RAM nets.
  - `make pnr-agt_ingress` (28,595 cells): one run, before the discard wait
    was narrowed, reached global routing with no overflow, +212.8 ps setup at
    the slow corner and two hold misses of up to -1.75 ps at the fast corner
    on the write data pins of a staging macro, and was stopped in detailed
    routing; a second run on this revision failed in clock tree synthesis,
    where detailed placement could not place one inserted cell (DPL-0036).
  - agt_admit, agt_rank, agt_flowq, agt_cellbuf and agt_csr were not run.
- Only the agt_egress, agt_pifo, agt_rank, agt_admit and agt_flowq netlists
  have been run in top-level tests, and only on the tests listed in
  `doc/synthesis.rst`.
- The agt_tiers, agt_pace, agt_csr and agt_ingress netlists have no reset
  check from X.
- Verilator netlist runs use a behavioral model of the one flop cell the
  netlists contain (`dv/gate/asap7_seq_cells.sv`) instead of the platform's
  UDP model, with which the egress netlist failed smoke in Verilator 5.052.
- Formal: full 32-bit PIFO values (with aging) are proved to depth 8 only,
  which cannot fill the array, and the free list at 16 cells to depth 22,
  five cycles past its sweep. The unbounded proofs hold for PIFO values in a
  32-wide window with one class table, and for a free list of 4 cells.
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
  leaving the MAC port.
- In the fatal state egress keeps up to four accepted decisions whose cells
  and charges are not released until reset.
- The lossless source hold allows for a packet of MTU size, because
  agt_admit sees a packet's length only at its request, and it counts each
  pending request against every pool the request may use. A source is
  therefore held while no pool keeps room for an MTU packet after the
  pending requests, even when its staged packet is shorter, and a lossless
  class whose three pools are each smaller than one MTU packet (36 cells at
  an MTU of 9,216) is held even when they are empty. The specification
  states this rule. Passing the length of each staged first beat from
  agt_ingress would let the hold follow the packet's own size.
- The lossless hold has a combinational path from the admission request
  input to `o_adm_hold`, which feeds the agt_ingress merge. It is the worst
  path of agt_admit (+218 ps within the unit's port budgets). In the
  full-size top synthesis it is not among the 20 worst endpoints (worst
  +300 ps), and it has not been timed after placement.
- The packet-free walker frees about one cell every three cycles, one packet
  at a time.
- The text of mutant row M07 appears twice in `rtl/prim/agt_scrub.sv`, so
  the runner finds it by its line number alone; if that line moves, the row
  reports its line as gone and `make mutants` fails until the row is updated.
