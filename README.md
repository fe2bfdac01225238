# Agouti-TM

Agouti-TM is not yet signed off for release 1.0, although every layout
target now passes on its final RTL (Layout). The fairness target is missed by flows that empty and come back every few packets, a
single flow of packets shorter than 24 beats does not fill the MAC port,
and a list waiting to enter the PIFO can still be passed over without
limit by periodic bursts of earlier keys (Known issues).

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
          │       │  contexts      cell links                 │  budget,
          │       ▼                                           │  packet start
          └── agt_admit            agt_flowq ─────────────────┘
               pools, XOFF          per-flow lists, flush
                                     │ events       ▲ dequeues
                                     ▼              │
                                 agt_pace ─► agt_rank ─► agt_tiers ◄─► agt_pifo ◄── pause
                                 wheel,      tags, V,    256 lists      sorted array
                                 shapers     weights
 APB4 ──► agt_csr : tables, counters, flush control, status, interrupt
```

The specification is the Agouti-TM Interface Specification. The
microarchitecture and the contracts between units are in the Agouti-TM
Microarchitecture and the unit datasheets. The test plans are the Agouti-TM
Top-Level Verification Plan and Agouti-TM Scheduling Verification, and the
review findings are in the Agouti-TM Design Review.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | one folder per unit, `rtl/pkg` (shared types), `rtl/prim` (RAM wrappers, clock inverter, FIFO, arbiter, SECDED), `rtl/agt.f` |
| `dv/unit/` | unit testbenches |
| `dv/tb/`, `dv/model/` | top-level testbench, reference models, scoreboard |
| `dv/formal/` | formal wrappers and tasks |
| `dv/mutants/` | mutation table and runner |
| `dv/macros/`, `dv/gate/` | simulation models of the ASAP7 macros, netlist reset tests, flop model for Verilator netlist runs |
| `doc/` | specification and design documents (reStructuredText) |
| `syn/` | flow configuration, constraints, timing report and layout check |
| `sw/` | C register header |

## How to run

The test command is `make ci`. It runs lint, elab, the unit and top-level
tests, formal and the mutants under one make job server of `JOBS` slots (one
per core by default), and merges coverage once the runs are done. A failing check does not stop the others, and any failure
fails `make ci`. `.ci/run` installs the Debian packages it lacks, checks the
tools and calls it.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` on the full and the reduced build, slang on the full build, and `verible-verilog-format --verify` on every RTL file |
| `make elab` | Yosys `read_slang` of the whole design, with checks for latches, loops, multiple drivers and undriven nets |
| `make test` | every unit testbench (`make unit`) and the top-level suite (`make top`) on fixed seeds, assertions on, random initial state |
| `make unit-NAME` | one unit testbench, every seed |
| `make top` | the top-level suite of `dv/tb/tests.list`, where a test in `dv/tb/known_fail.list` that fails only on its listed check is reported but does not fail the target |
| `make coverage` | line, block and branch coverage and the bound cover points, merged over the runs |
| `make formal` | the SymbiYosys tasks of `FORMAL_JOBS`, which are every task of the two `.sby` files but `class_free` (run by hand, expected to fail), and the two simulation twins |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv`, and `make mutant-M07` runs one row |
| `make synth UNIT=NAME` | synthesis and timing of one unit on ASAP7, outside CI |
| `make pnr`, `make pnr-NAME` | layout of every target of `PNR_UNITS`, or of one, then the sign-off check, outside CI |
| `make gate UNIT=NAME` | the unit's netlist in Icarus from X through reset, every control output checked, outside CI |
| `make gate-top UNIT=NAME TEST=name` | one top-level test with the unit replaced by its netlist, outside CI |

A whole `.ci/run` on a clean clone of 0b607f8, with an empty HOME and
alone on the 8-core, 24 GiB build machine, passed with status 0 in 28
minutes. The unit testbenches are built without Verilator's precompiled
header, so that a mutant copy recompiles only the files its fault changes
(in this run a mutant took 15 to 538 seconds from copy to verdict, 78 at the median, under the load of the whole run). The Verification and
Release sign-off figures come from that run. The Measured results figures
come from the run on 3592976, and the run on 0b607f8 gave the same fairness
figures for all 13 bursty tests, the ones read. A whole run leaves about 2 GB in `build/`.

The tools are Verilator 5.052, slang, Yosys with `read_slang`, sby, eqy,
Verible, ccache and Python 3. `make synth` and `make pnr` use the OpenROAD
flow scripts in `$FLOW_HOME` with the ASAP7 platform.

## Features

Every feature below runs in a unit testbench, and nearly all of them in the
top-level suite (`make top`) as well. Agouti-TM RTL Coverage names the runs
that reach each cover point.

- Four AXI4-Stream sources with 8-beat staging, round-robin beat merge,
  descriptor checks (error codes 1 to 6) and beat checks (7 to 9).
- Whole-packet admission with class reserves, a shared pool under dynamic
  thresholds, drops and CE marks, lossless classes with a headroom pool charged per source,
  XOFF/XON and a source hold sized to each staged packet's own cells, and one
  release port for every way a packet leaves. The hold leaves first beats of
  lossy and disabled classes alone, and XOFF is released once the class's
  shared occupancy is zero or at least XON_OFFSET below its threshold
  (Section 5.3).
- 8,192-cell buffer in four single-port banks with write skid FIFOs, a free
  list with 16-cell prefetch, SECDED cell links, a packet-free walker and a
  cell ownership audit that never stalls the packet path.
- 16,384 per-flow queues with forwarded flow records, activation and
  continuation events, refunds for every dequeue, and DISCARD and DRAIN
  flushes that use only spare slots.
- Per-class virtual time `V` that moves when a packet's first beat is
  accepted on the MAC port. Start tags wait in decision order in two queues
  of 20, and a decision that never reaches the wire does not move `V`. A
  flow starts from `V` of its head packet's arrival or due cycle, kept for
  the last 128 cycles, so the delay before ranking does not shift its tags
  (Interface Specification, Section 6.2).
- 32-bit start and finish tags with lap counts, kept within 2^31 of each
  other in one priority by three rules: INV_WEIGHT of at most 8,191, start
  tags at most `3 x 2^27` ahead of `V`, and a window around `V` on every tag
  that enters the PIFO (Section 6.3).
- Five rank programs, 256 tier
  lists with two-deep list records, and a PIFO with fused replace, bypass,
  raise and time-value aging. The key is `{7 - PRIO, value, tie}`, so lists
  of a tag program with equal tags are served in list order, and lists with
  one CONSTANT value take turns in entry order (Section 6.1).
- The 256-entry inverse weight table (16-bit fields holding 0 to 8,191) sits in agt_rank, written and read by
  agt_csr through a port of one entry. The start tag of a FINISH_TAG decision
  uses the weight in force at the decision, because the table keeps the old
  value of a write for two cycles.
- Per-flow pacing on a 4,096-slot wheel with a parking list, class minimum
  and maximum shapers and a port shaper.
- Egress with next-packet prefetch, a lead of 20 beats (Section 4), MAC pause
  handled by the scheduler, a packet start pulse for `V`, and the abort bit
  on an uncorrectable link.
- APB4 registers, class and tier tables, a flow table with three copies,
  class, source, error and per-flow byte counters, interrupt, and the C
  header `sw/agt_regs.h`. A CLASS_CFG write that changes PRIO or RANK of a
  busy class is refused with PSLVERR, and so is a CONST_VALUE of 2^31 or
  more and any write that leaves a lossless class without a pool of one MTU
  packet (Sections 5.3 and 6.3).
- One synchronous reset, with every source TREADY, MAC TVALID, APB PREADY
  and the interrupt low in every cycle of it, the first included.
- SECDED on seven memories, a one-shot injection of one or two bit flips,
  capture and counts of corrected and uncorrectable errors, and the fatal
  state. Section 8.3 gives, per memory, what a read in the cycle of a write
  of the same word returns and reports.
- RAM wrappers for every array over 4,096 bits, with read latency 1 or 2.
  The 1R1W register-file macros are read on the rising edge and written on
  the falling edge from registers, each through its own write clock inverter
  (`agt_clk_inv`). Every wrapper has `i_rst_n`, resets its control state and
  stores no write offered while `i_rst_n` is low (Agouti-TM
  Microarchitecture, Section 2.3). The simulation builds use the
  behavioural array of each wrapper, so the macro tiling runs in
  `make unit-ram` and in the netlists only.

## Measured results

The figures below were measured in the `.ci/run` on 3592976 by the make
target named in each row, at the default size. The targets are the
requirements' figures.

| Figure | Target | Measured | Met | Make target (test) |
|---|---|---|---|---|
| Idle latency, last ingress beat to first egress beat | 48 cycles | 42 cycles | yes | `make top` (latency) |
| Egress rate, 2,000 backlogged flows, 200 Gb/s offered, 64 to 9,216 bytes and mixed | 99.9% of line rate | 99.998% to 100.005% | yes | `make top` (throughput_*) |
| Decisions, 64 and 65 bytes, one list and two | one per 2 cycles | 0.5000 per cycle | yes | `make top` (sched_rate_*) |
| Fairness, 1,024-byte packets, six weight sets, flows backlogged, and flows on and off for 2,000 to 8,000 cycles (12 tests) | 99.9% within 1.47 us of exact WFQ | 100% in each, worst 22.2 cycles early and 45.6 late backlogged, 456.5 early and 446.2 late on and off | 12 of 12 | `make top` (sched_fairness_*) |
| Fairness, 64-byte packets, decreasing backlogged and bimodal on and off | 99.9% within 1.47 us of exact WFQ | 100% in each, worst 7.5 cycles early and 431.4 late (decreasing), 545.0 early and 468.2 late (bimodal) | 2 of 2 | `make top` (sched_fairness_*_64) |
| Fairness, flows that empty and come back every few packets, 1,024 bytes, seven weight sets, in the traffic of the tests named (the figure depends on the traffic) | 99.9% within 1.47 us of exact WFQ | 35.6% to 62.5% (the tiered discipline without a pipeline 34.0% to 61.1%) | no, 0 of 7 | `make top` (sched_fairness_*_bursty) |
| Fairness, flows that empty and come back every few packets, 64 bytes, six weight sets, in the traffic of the tests named | 99.9% within 1.47 us of exact WFQ | 98.91% to 100% (the discipline without a pipeline 100%) | no, 3 of 6 | `make top` (sched_fairness_*_bursty_64) |
| Work sent after a pause, beyond the packet in flight and two packets | the lead, 20 beats | within it (sched_pause 32 beats of 52 allowed) | yes | `make top` (pause_budget, pause, sched_pause) |
| Back-to-back packets with the MAC ready in every cycle, 65 to 9,216 bytes on 32 flows | no idle cycle | none | yes | `make top` (back_to_back_<length>) |
| Back-to-back packets with the MAC ready in every cycle, on one flow | no idle cycle | none at 1,518 and 9,216 bytes; one packet every 24 cycles at 65 to 1,024 bytes | no, 2 of 6 | `make top` (back_to_back_one_flow_<length>) |
| Pacing, port below its line rate | 99% within 640 ns of the due cycle | 100%, none early, worst 237 cycles late, and 100% beside unpaced traffic (worst 148 late) | yes | `make top` (sched_pacing, sched_pacing_mixed) |
| Pacing at the wheel horizon | within 640 ns of the due cycle | 6 of 6, none early, worst 42 cycles late, with flows filed 4,094, 4,095 and 4,096 slots ahead | yes | `make top` (sched_horizon) |
| Class and port maximum rates | 30, 20 and 60 Gb/s set | 29.76, 20.14 and 60.07 Gb/s | yes, within 1% | `make top` (shaper) |
| Initialization after reset, to the end of the first STATUS read that sees INIT_DONE | INIT_DONE when TIME reads 16,385 (Section 8.2) | 16,391 cycles | yes | `make top` (smoke) |
| Line and branch coverage of every unit (blocks for information) | 90% | lines 99.8% to 100%, blocks 99.5% to 100%, branches 97.9% to 100% | yes | `make coverage` |

Exact WFQ serves equal finish tags by list and then by arrival, and the
block's rank key breaks equal tags by list (Agouti-TM Scheduling
Verification, Section 1.1).

## Synthesis

Synthesis on ASAP7 gives the figures below, each measured by
`make synth UNIT=<unit>` with the parameters given, on the commit given. The
slack is the worst setup slack at the slow corner on the synthesized netlist
with no wire load. The buffered column is an estimate that gives every net of
16 or more loads the load of one buffer. No run has a failing endpoint.
Agouti-TM Synthesis and Timing, Section 7, gives the worst paths.

| Unit | Parameters | Standard cells | Macros | Slack as mapped | Slack buffered (estimate) | Commit |
|---|---|---|---|---|---|---|
| agt_ingress | default | 26,667 | 8 | +507.2 ps | +507.2 ps | c3b8998 |
| agt_admit | default | 26,148 | 16 | +315.0 ps | +315.0 ps | c3b8998 |
| agt_cellbuf | default | 143,763 | 324 | +611.0 ps | +612.7 ps | c3b8998 |
| agt_flowq | default | 24,180 | 224 | +597.8 ps | +1,015.3 ps | c3b8998 |
| agt_pace | default | 91,503 | 448 | +257.2 ps | +398.4 ps | c3b8998 |
| agt_pace | `FLOWS=1024` | 55,711 | 40 | +331.9 ps | +437.9 ps | c3b8998 |
| agt_rank | default | 77,226 | 148 | +407.9 ps | +407.9 ps | 6c2c215 |
| agt_rank | `FLOWS=1024 TIERS=4` | 41,523 | 13 | +732.1 ps | +732.1 ps | 02d0ef5 |
| agt_tiers | default | 319,004 | 146 | +290.3 ps | +303.4 ps | e5af03e |
| agt_pifo | default | 262,325 | 0 | +458.7 ps | +526.4 ps | 6aebbec |
| agt_egress | default | 22,051 | 0 | +261.9 ps | +261.9 ps | a49dee9 |
| agt_csr | default | 55,893 | 128 | +857.6 ps | +857.6 ps | c3b8998 |

After 6c2c215 agt_rank changed in its assertions (ae599ec), which synthesis
does not read, and in places that synthesis reads: the start tag selection
(175da96), the write enable of the virtual time history, now the reset net
instead of a constant (6294e7c), and the start tag limit. The default agt_rank
row therefore predates the final agt_rank RTL. The reduced agt_rank row is of 02d0ef5,
the final agt_rank RTL with the start tag limit, and its worst path runs from
the flow schedule memory read data to `tag_span_r`. The agt_pifo row is of
the tag window (6aebbec), the final agt_pifo RTL, and took 9 minutes; its
worst path as mapped runs from `class_tag_r` through the push key compare in
phase B to `valid_r`. The agt_tiers row is of the order stamp of the
waiting lists (f969042), the final agt_tiers RTL, and took 13 minutes with a
peak of 2.6 GB. Its worst path as mapped runs from the pop index to the node
memory read address, and with the high-fanout nets buffered from a waiting
set entry to the push register. At the `make pnr` size the same RTL gives
50,651 cells, 10 macros and +458.5 ps
(`make synth UNIT=agt_tiers SYN_PARAMS="FLOWS=1024 TIERS=4"`).

Four units changed RTL after the commit of their rows, and none of these
rows was measured again: agt_admit (9de6245, the source hold of a disabled
class, and 3cd869c, the XOFF release at zero occupancy), agt_csr (c7537d8,
the CONST_VALUE refusal, the INV_WEIGHT refusal and the class in use with
cells, all in agt_csr_regs), agt_egress (4dbb0b7, `BUDGET_LEAD` 20 in agt_egress_budget,
and 49fd1f1, the release FIFO wait at a packet's first beat) and agt_rank at its default size (4dbb0b7, the start tag queues of 20 entries, `START_DEPTH`, and the start tag limit).
The RAM wrapper change 4f49011 gates the write of the behavioural 1R1W model
with `i_rst_n`, which synthesis uses for arrays of 4,096 bits or fewer. Of
the units of the table only agt_cellbuf_audit at the `make pnr` size
(`CELLS=1024`, 1,024 bits) has such an array. The same change touches the
read latency 1 path of `agt_ram_1p_macro` and the behavioural 1P model,
which no synthesized unit uses, and 09f99b0 changed an assertion. No other
unit's RTL changed after the commit of its row.

The full-size `agt_top` was synthesized and timed as one netlist by
`make synth` on 11c7eca, whose RTL is that of the final commit. It has
1,050,347 standard cells and 1,442 macros, and its worst setup slack at the
slow corner is +184.5 ps as mapped and +208.6 ps with high-fanout nets
buffered, with no failing endpoint, and +738.0 ps at the fast corner. The
worst path crosses from agt_pifo to agt_tiers, from the tag flag
`class_tag_r` or a group's push key register through the push key compare
that the tag window moved to phase B, and the push handshake, to a waiting
set entry of agt_tiers, so it is also the worst path between two units. The
worst crossing hold path has +28.6 ps. The worst hold slack at the fast
corner is -3.1 ps on this netlist with ideal clocks, before clock tree
synthesis, as in the unit runs of Agouti-TM Synthesis and Timing. Yosys and
ABC took 38 minutes with a peak of 3.9 GB, beside three layouts and test
runs, and the whole run 60 minutes. The run on badb793, before the tag range
rules, gave 1,016,700 cells, +305.5 ps as mapped, +374.2 ps buffered and
+542.0 ps between units. The report lists the worst slack of every
input-to-output path through each unit (`unit_paths.txt`, given in each unit
datasheet). Agouti-TM Synthesis and Timing, Section 7, gives the run on
1d4fabb in full, with its 20 worst paths between units.

## Layout

The layout check (`make pnr`) lays out each target of `PNR_UNITS` at the
parameters that `agt_top` gives it at the reduced size
(`FLOWS=1024 CELLS=1024 TIERS=4`), from one `syn/config.mk` and
`syn/constraint.sdc`, because the reduced top is past 40,000 cells. agt_egress,
agt_admit, agt_rank, agt_tiers, agt_pifo (`ENTRIES=32`), agt_flowq and
agt_ingress are laid out whole. Three units are laid out by their submodules,
each a target of its own with the ports constrained as a whole unit's
(Agouti-TM Synthesis and Timing, Section 2.1):

- agt_cellbuf: `agt_cellbuf_bank`, `_audit`, `_freelist`, `_links` and
  `_walker`. The four data banks are one module at one set of parameters, so
  one layout serves them.
- agt_pace: `agt_pace_event`, `_wheel` and `_shaper`.
- agt_csr: `agt_csr_stats`, `_regs`, `_errors`, `_flow_bytes`, `_apb`, `_cfg`
  and `_flush`.

The glue logic of the parent modules (agt_cellbuf, its data bank wrapper,
agt_pace and agt_csr) and the 1,440-bit class table bus from `agt_csr_regs`
are in no layout target. A target passes when every net is routed, the
router reports no violation, the setup and hold slack at the WC and BC
corners are zero or more, and no net breaks a slew, capacitance or fanout
limit (`syn/check_pnr.py`).

The runs of this release are listed below, each by the make target of its
row. Instances include fill and tap cells, and slack is in picoseconds.

| Make target | Parameters | Instances / macros | Setup WC / BC | Hold WC / BC | Router violations | Slew / cap violations | Commit | Passes |
|---|---|---|---|---|---|---|---|---|
| `make pnr-agt_csr_flush` | none | 377 / 0 | +888.8 / +948.6 | +50.9 / +41.2 | 0 | 0 / 0 | a49dee9 | yes |
| `make pnr-agt_csr_cfg` | none | 1,435 / 0 | +1,307.3 / +1,540.3 | +61.8 / +45.9 | 0 | 0 / 0 | abe9e35 | yes |
| `make pnr-agt_cellbuf_walker` | none | 969 / 0 | +868.6 / +939.5 | +53.9 / +43.0 | 0 | 0 / 0 | abe9e35 | yes |
| `make pnr-agt_csr_apb` | `FLOWS=1024 TIERS=4` | 3,367 / 0 | +852.3 / +930.7 | +71.1 / +48.4 | 0 | 0 / 0 | abe9e35 | yes |
| `make pnr-agt_cellbuf_links` | `CELLS=1024` | 6,496 / 4 | +771.0 / +900.7 | +84.1 / +22.0 | 0 | 0 / 0 | 1e79bb9 | yes |
| `make pnr-agt_csr_flow_bytes` | `FLOWS=1024` | 13,259 / 8 | +833.7 / +929.0 | +45.7 / +2.6 | 0 | 0 / 0 | 1e79bb9 | yes |
| `make pnr-agt_csr_errors` | `FLOWS=1024 CELLS=1024` | 9,706 / 0 | +433.2 / +741.9 | +47.6 / +37.1 | 0 | 0 / 0 | 1e79bb9 | yes |
| `make pnr-agt_pifo`, attempt 1 | `ENTRIES=32` | not recorded | +614.1 / +1,201.2 | +65.1 / +44.3 | 0 after 7 iterations | 90 slew | abe9e35 | no |
| `make pnr-agt_flowq` | `FLOWS=1024 CELLS=1024` | 42,616 / 14 | +668.7 / +950.5 | +58.2 / +26.4 | 0 | 0 / 0 | c3b8998 | yes |
| `make pnr-agt_egress` | none | 59,484 / 0 | +162.1 / +611.7 | +56.2 / +31.1 | 0 | 0 / 0 | c3b8998 | yes |
| `make pnr-agt_pifo`, attempt 2 | `ENTRIES=32` | 94,305 / 0 | +605.7 / +1,216.0 | +68.8 / +46.8 | 0 | 0 / 0 | ec8d102 | yes |
| `make pnr-agt_cellbuf_freelist` | `CELLS=1024 PF_DEPTH=16` | 10,581 / 4 | +730.6 / +882.1 | +11.2 / +16.0 | 0 | 0 / 0 | d094c25 | yes |
| `make pnr-agt_csr_regs` | `FLOWS=1024 CELLS=1024 TIERS=4` | 41,386 / 0 | +16.2 / +509.4 | +27.5 / +21.0 | 0 | 0 / 0 | 9faf4fc | yes |
| `make pnr-agt_pace_event` | `FLOWS=1024` | 41,991 / 12 | +135.7 / +608.7 | +61.8 / +28.1 | 0 | 0 / 0 | 9faf4fc | yes |
| `make pnr-agt_pace_wheel` | `FLOWS=1024` | 83,242 / 28 | +137.8 / +623.0 | +76.4 / +40.0 | 0 | 0 / 0 | 9faf4fc | yes |
| `make pnr-agt_admit` | `FLOWS=1024 CELLS=1024` | 64,688 / 1 | +41.4 / +595.7 | +80.7 / +41.2 | 0 | 0 / 0 | daf22b4 | yes |
| `make pnr-agt_ingress` | `FLOWS=1024 CELLS=1024` | 81,225 / 8 | +39.9 / +692.4 | +76.0 / +46.7 | 0 | 0 / 0 | daf22b4 | yes |
| `make pnr-agt_cellbuf_audit` | `CELLS=1024` | 63,502 / 0 | +816.4 / +1,566.0 | +17.4 / +21.2 | 0 | 0 / 0 | daf22b4 | yes |
| `make pnr-agt_pace_shaper` | none | 54,043 / 0 | +184.5 / +621.5 | +43.3 / +34.4 | 0 | 0 / 0 | daf22b4 | yes |
| `make pnr-agt_csr_stats` | none | 78,016 / 0 | +66.9 / +527.3 | +17.2 / +19.9 | 0 | 0 / 0 | daf22b4 | yes |
| `make pnr-agt_tiers`, attempt 1 | `FLOWS=1024 TIERS=4` | 46,235 cells and 10 macros as synthesized | +81.2 after global routing / not reached | not reached | 6,837 after 3 of the iterations, stopped | not reached | b3b3e10 | no |
| `make pnr-agt_rank`, attempt 1 | `FLOWS=1024 TIERS=4` | 105,483 / 13 | +186.4 / +1,018.8 | +12.8 / +9.1 | 0 after 7 iterations | 353 / 0 | 73de44b | no |
| `make pnr-agt_cellbuf_bank`, attempt 2 | `CELLS=1024 SKID_DEPTH=4` | 90,459 / 8 | +882.7 / +1,266.4 | +13.5 / -33.2 | 0 after 5 iterations | 10 / 0 | 26c43ba | no |
| `make pnr-agt_cellbuf_bank`, attempt 3 | `CELLS=1024 SKID_DEPTH=4` | 89,104 / 8 | +796.5 / +1,278.2 | +61.8 / +29.4 | 0 after 5 iterations | 0 / 0 | 3db754a | yes |
| `make pnr-agt_rank`, attempt 2 | `FLOWS=1024 TIERS=4` | 105,078 / 13 | +184.9 / +1,020.5 | +23.7 / +19.3 | 0 after 7 iterations | 43 / 0 | 1d4fabb | no |
| `make pnr-agt_rank`, attempt 3 | `FLOWS=1024 TIERS=4` | 105,080 / 13 | +202.3 / +1,026.0 | +20.0 / +18.2 | 0 after 5 iterations | 0 / 0 | df21fab | yes |
| `make pnr-agt_csr_regs` | `FLOWS=1024 CELLS=1024 TIERS=4` | 42,382 / 0 | +58.2 / +532.3 | +27.5 / +21.0 | 0 after 4 iterations | 0 / 0 | 75d3605 | yes |
| `make pnr-agt_egress` | none | 59,667 / 0 | +265.4 / +665.2 | +54.9 / +28.7 | 0 after 3 iterations | 0 / 0 | 75d3605 | yes |
| `make pnr-agt_cellbuf_audit` | `CELLS=1024` | 63,531 / 0 | +635.9 / +1,310.7 | +14.4 / +18.2 | 0 after 5 iterations | 0 / 0 | 75d3605 | yes |
| `make pnr-agt_admit` | `FLOWS=1024 CELLS=1024` | 66,253 / 1 | +24.8 / +581.3 | +63.1 / +27.5 | 0 after 7 iterations | 0 / 0 | 75d3605 | yes |
| `make pnr-agt_rank`, attempt 4 | `FLOWS=1024 TIERS=4` | 109,323 / 13 | +132.2 / +991.8 | +13.8 / +19.0 | 0 after 5 iterations | 0 / 0 | 75d3605 | yes |
| `make pnr-agt_pifo`, attempt 3 | `ENTRIES=32` | 95,346 / 0 | +571.9 / +1,214.6 | +59.4 / +39.1 | 0 after 5 iterations | 0 / 0 | 75d3605 | yes |
| `make pnr-agt_tiers`, attempt 2 | `FLOWS=1024 TIERS=4` | 156,128 / 10 | +17.5 / +931.7 | +15.3 / +17.2 | 0 after 8 iterations | 0 / 0 | 75d3605 | yes |
| `make pnr-agt_egress` | none | 58,276 / 0 | +152.7 / +610.8 | +53.2 / +27.9 | 0 after 3 iterations | 0 / 0 | badb793 | yes |
| `make pnr-agt_rank`, attempt 5 | `FLOWS=1024 TIERS=4` | 113,596 / 13 | +295.3 / +988.7 | +27.0 / +25.5 | 0 after 5 iterations | 0 / 0 | 02d0ef5 | yes |
| `make pnr-agt_pifo`, attempt 4 | `ENTRIES=32` | 112,628 / 0 | +173.5 / +1,006.1 | +56.8 / +40.0 | 0 after 7 iterations | 0 / 0 | 43d8603 | yes |
| `make pnr-agt_csr_regs` | `FLOWS=1024 CELLS=1024 TIERS=4` | 43,929 / 0 | +25.0 / +516.0 | +27.5 / +21.0 | 0 after 5 iterations | 0 / 0 | 11c7eca | yes |

The RTL of agt_rank at 02d0ef5, of agt_pifo at 43d8603 and of agt_csr_regs
at 11c7eca, after the three tag range rules and the class in use with cells
(Interface Specification, Section 6.3), is that of the final commit. agt_rank
ran alone on 6 threads in 46 minutes with a router peak of 14.8 GB, agt_pifo
alone on 6 threads in 45 minutes with a peak of 14.4 GB, and agt_csr_regs on
4 threads in 20 minutes with a peak of 6.5 GB, beside the full-size
synthesis. The worst setup path of agt_csr_regs at WC is the port path from
`i_req` to `o_flush_start`, +25.0 ps. The worst setup path of agt_pifo at WC runs from
`class_tag_r` to `o_pop`, through the push key compare that the window moved
to phase B. The RTL of agt_egress at badb793, after its release FIFO wait moved to a
packet's first beat (49fd1f1), is that of the final commit. Its run took 30
minutes on 6 threads with a router peak of 8.6 GB, beside the full-size
synthesis. For every other unit the RTL of 75d3605 is that of the final
commit. On 75d3605 agt_csr_regs and agt_egress ran side by side on 4 threads each, in 27 and 32 minutes, with peaks of 6.7
and 8.5 GB, beside the full-size synthesis. agt_cellbuf_audit and agt_admit
ran side by side on 4 threads each, in 41 and 47 minutes, with peaks of 8.8
and 9.1 GB. The worst setup path of agt_admit at WC still starts at the
`i_class_cfg` port. Attempt 4 of agt_rank, on 75d3605, ran alone on 8
threads in 42 minutes with a router peak of 15.4 GB, and attempt 3 of
agt_pifo, after its group stage registers gained a reset (188476d), alone
on 8 threads in 44 minutes with a router peak of 13.7 GB. The RTL of every
other passing target is unchanged from the commit of its run to the final
commit.
Between a49dee9 and the repairs listed under Synthesis (`git log -- rtl/`)
the RTL changed only by the following, and Agouti-TM Synthesis and Timing,
Section 7.1, lists the files of each:

- 1e79bb9, the write clock inverter, in every target with register-file
  macros, none of which had a passing run before it.
- d72147e, assertions in the RAM macro wrappers of every target with
  macros, which synthesis does not read.
- ec8d102, the head group change, in agt_pifo only.
- d0be405, the node scrubber change, in agt_tiers only.
- 0ae7faf (start tag weight), 3136760 (virtual time history), a9c212c (a
  comment and an assertion name), 6c2c215 (request hold), ae599ec
  (assertions) and 175da96 (start tag at `F_prev` only under a tag
  program), in agt_rank only. 3136760 also added `agt_rank_vhist.sv` to
  `rtl/agt.f`, which every target reads, but only agt_rank instantiates it.
- 6294e7c, the history write enable, in agt_rank only, after its attempt 1.
- 6de2efa (age order of equal keys), 2d58b6c (hold of an equal-key
  queue head) and f969042 (order stamp of waiting lists, in place of the
  hold), in agt_tiers only, after its attempt 1.

The `make pnr-agt_cellbuf_links` run on abe9e35 failed on 4 slew violations of up
to 480 ps at the one mapped write clock inverter that clock tree synthesis
had copied per macro, which the inverter cell of each macro removed.

Attempt 1 of agt_pifo routed every net, and its router violations fell from 9,520
to 0 in seven iterations (about 60 minutes of detailed routing on 5
threads). It fails on 90 slew violations of up to 680 ps against 320 ps, all
on A2 pins of AO21 cells in group 0, fed by one net that an AO21x1 cell
drives into about 43 loads. `repair_design` repaired no net after placement
or after global routing. An earlier run, before this release, had 2,345
router violations at 30% of its first detailed routing pass. Where those lay
was not read from a route report, and attempt 1 had none left.

Attempt 2 of agt_pifo (ec8d102) passes. The 90 slew violations of attempt 1
were on the select of the shift into the first entry of group 0. agt_pifo
tied that group's head input high through a port, and synthesis keeps the
groups as modules, so the constant was not folded and the mux stayed in the
netlist with a constant select, which the layout resizer did not repair. A
slew margin of 30% and a fanout limit of 16, tried on the placement of the
unchanged RTL, left all 90. The head group is now marked by a parameter, so
synthesis removes that mux (Agouti-TM Design Review, row R28), and the
256-entry `make synth UNIT=agt_pifo` still meets 400 MHz (+698.4 ps as
mapped). Attempt 2 ran alone on 8 threads in 53 minutes with a peak of
13.4 GB, and detailed routing went from 10,270 violations to 0 in six
iterations.

Attempt 3 of agt_pifo (75d3605, the final RTL) follows the reset of the
group stage registers (188476d) and passes with the same settings.
Synthesis gives 31,533 cells, and the floorplan, placement, clock tree
synthesis and global routing took 11 minutes. Detailed routing went from
10,443 violations to 0 in five iterations in 25 minutes, with a router peak
of 13.7 GB. The worst setup path at WC runs from the port `i_push` to a
group's `o_le` register, +571.9 ps. Its netlist passes `make gate` and
`make gate-top` on smoke and `random_reduced` seed 5 (Netlists).

agt_flowq and agt_egress ran side by side on 4 threads each, in 50 and 57
minutes, with peaks of 7.3 and 8.2 GB, and agt_cellbuf_freelist in 15
minutes with a peak of 3.5 GB. agt_csr_regs and agt_pace_event ran side by
side on 4 threads each, in 65 and 63 minutes, with peaks of 6.7 and 6.8 GB,
and detailed routing cleared 4,218 and 2,578 violations in five iterations.
The setup slack of agt_csr_regs at WC is thin, on the path from its request
port to `o_flush_start`, which the port delays of the unit constraints leave
1,000 ps. agt_pace_wheel took 89 minutes on 4 threads with a peak of 12.6 GB,
and detailed routing cleared 5,580 violations in seven iterations.

`make pnr-agt_cellbuf_bank` started beside agt_pace_wheel, both under 30,000
cells as synthesized. It was stopped in its first detailed routing
iteration, at 1,008 violations, when its router held 13.1 GB and was still
growing, with 0.2 GB of the machine's 24 GB left. It is not an attempt at
the layout, and it must run alone.

agt_admit and agt_ingress ran side by side on 4 threads each, in 81 and 107
minutes, with peaks of 8.7 and 11.0 GB. Detailed routing took them from
6,487 and 6,828 violations to 0 in six and seven iterations. The worst setup
path of each at WC starts at an input port (`i_class_cfg` into the admission
accounts, `i_fatal` into the staging RAM write registers), within the port
delays of the unit constraints. The netlists of both runs equal those of the
`make gate` and `make gate-top` runs below (c3b8998) apart from the source
paths in their attributes. How they were compared is not recorded, and no
make target compares netlists. `make gate` passes on both.
`make pnr-agt_cellbuf_audit` ran beside agt_ingress on 4 threads, in 58
minutes with a peak of 8.8 GB, and detailed routing went from 4,597
violations to 0 in four iterations. `make pnr-agt_pace_shaper` ran on 8
threads, with a `make gate-top` run beside it in synthesis and placement,
in 31 minutes with a peak of 8.2 GB, and detailed routing went from 5,065
violations to 0 in five iterations. Its worst setup path at WC runs from
the port `i_pop_ev` to `o_class_max_near`, within the 1,000 ps that the port
delays leave a path from input to output. `make pnr-agt_csr_stats` ran
alone on 8 threads in 43 minutes with a peak of 11.9 GB, and detailed
routing went from 9,295 violations to 0 in seven iterations. Its worst setup
path at WC runs from the port `i_rd_counter` to `o_cnt_value`, also a path
from input to output.

Attempt 1 of agt_tiers (b3b3e10, before the agt_tiers changes 6de2efa,
2d58b6c and f969042) ran alone on 8 threads with the common floorplan. Synthesis,
placement, clock tree synthesis and global routing finished in 43 minutes,
with a worst setup slack of +81.2 ps at WC after global routing. Detailed
routing started at 27,564 violations after its first iteration, then 7,374
and 6,837, about 25 minutes an iteration, with a router peak of 19.9 GB, and
it was stopped in its fourth iteration after 87 minutes to free the machine
for the full-size synthesis and the CI run. Most violations were end-of-line
keep-out, end-of-line and short faults on M2, that is pin access. Global
routing had no overflow, and a read of the placement found the pin-dense
AND-OR cells of the register files packed into two thirds of the core, with
a third of the adjacent cells abutting. The next attempt pads every cell by
one site on each side (`syn/config.mk`).

A run of `make pnr-agt_tiers` with that padding on the final agt_tiers RTL
(984966a) was stopped in its third detailed routing iteration to free the
machine for the CI run, so it is not an attempt. It ran on 6 threads beside
the CI run through placement. Synthesis to global routing took 21 minutes,
with 50,311 instances after detailed placement and a worst setup slack of
+21.4 ps after global routing. Detailed routing left 25,759 violations after
its first iteration and 6,672 after its second (attempt 1: 27,564 and 7,374),
at 12 to 15 minutes an iteration and a router peak of 19.99 GB.

Attempt 2 of agt_tiers (75d3605, whose agt_tiers RTL is that of f969042 and
of the final commit) ran the same padded configuration alone on 8 threads
to the end and passes, in 77 minutes. Synthesis gives 50,661 cells, and
synthesis to global routing took 24 minutes. Detailed routing went from
25,759 violations to 6,672, 5,718, 196, 6, 4, 4 and 0 in eight iterations in
43 minutes, with a router peak of 21.1 GB of the machine's 24 GB, so this
target must run alone. The worst setup path at WC runs between two entries
of the waiting set, +17.5 ps, the path that is also the worst of the
full-size synthesis, and no net breaks a slew or capacitance limit. Its
netlist passes `make gate` and `make gate-top` on smoke and `random_reduced`
seed 5 (Netlists).

Attempt 1 of agt_cellbuf_bank (89ce967) ran with its macros placed in two
blocks that face 40 um channels (Agouti-TM Synthesis and Timing, Section 1),
on 6 threads beside the full-size synthesis. Floorplan, placement, clock
tree synthesis and global routing finished in 32 minutes. Detailed routing
left 5,358 violations after its first iteration and was at 617 with 90% of
the second done, with a router peak of 13.4 GB, when it was stopped at the
end of the working time. It is the first run of this target that reached
detailed routing alone with a floorplan of its own, and it has no result.

Attempt 1 of agt_rank (73de44b) ran alone on 8 threads in 41 minutes, and
the machine's memory in use peaked at 15.0 GB. Every net was routed and
detailed routing went from 9,247 violations to 0 in seven iterations, but
353 slew violations of up to 1,890 ps against 320 ps remained, all in the
RAM wrapper of the virtual time history. agt_rank_vhist tied the wrapper's
write enable high through a port, and synthesis keeps the wrapper as a
module. An inverter of that constant drove the hold muxes of 263 write
register bits (264 violations, up to 1,890 ps), and a second tied net drove
89 AND2 inputs (up to 425 ps), nets the resizer did not buffer. The enable is now the reset
net, which writes the memory exactly as before (Agouti-TM Design Review, row
R34, 6294e7c).

Attempt 2 of agt_rank (1d4fabb, whose agt_rank RTL is that of df21fab) ran alone on 8
threads in 36 minutes, with the full-size timing report beside it and a
machine peak of 20.9 GB. Detailed routing went from 9,082 violations to 0
in seven iterations and the timing at both corners is met, but 43 slew
violations remain, of up to 342.7 ps against 320 ps, all on one net that an
INVx11 drives into 38 OA211 gates and five placement buffers. What the net
carries was not read. The worst setup path at WC runs from the port
`i_class_cfg` to a tag memory write data register, +184.9 ps.

The net of attempt 2 was read on the placement of the same netlist (the
synthesis of `make synth UNIT=agt_rank SYN_PARAMS="FLOWS=1024 TIERS=4"`). It is
the inverted low tier bit of the flow schedule RAM read data (`look_list[0]`),
the select of the `LISTS`-way inverse weight multiplexer. In the synthesized
netlist an INVx3 drives 702 OA211 gates through 81 buffers. The floorplan
removes those buffers, and the layout resizer buffers the net again from
placement and global route wire estimates, upsizing the root inverter to
INVx11 (73 loads after placement). Its estimates were within the 320 ps limit,
and the detailed route wires put the root segment 7% over it, after the last
repair of the flow. The RTL needs no change for it. The resizer now buffers
agt_rank nets to 80% of the slew limit (`SLEW_MARGIN = 20` in
`syn/config.mk`, df21fab), which repaired five nets after placement where one
was repaired before.

Attempt 3 (df21fab, whose agt_rank RTL is that of 1d4fabb and of the final
commit) passes. It reused the netlist of that synthesis and ran from the
floorplan alone on 8 threads in 46 minutes. Detailed routing went from 9,004
violations to 0 in five iterations in 31 minutes, with a router peak of
14.2 GB. The worst setup path at WC runs from the port `i_class_cfg` to a tag
memory write data register, +202.3 ps. Its netlist passed `make gate` and
`make gate-top` on smoke and `random_reduced` seed 5.

The agt_rank RTL then changed by 4dbb0b7, which deepens the two start tag
queues from 16 to 20 entries. Attempt 4
(75d3605, the final RTL) ran the whole flow with the settings of attempt 3
and passes. Synthesis gives 39,814 cells, and the floorplan, placement,
clock tree synthesis and global routing took 11 minutes. Detailed routing
went from 9,500 violations to 0 in five iterations in 22 minutes, with a
router peak of 15.4 GB. The worst setup path at WC again runs from the port
`i_class_cfg` to a tag memory write data register, +132.2 ps, and no net
breaks a slew or capacitance limit. Its netlist
passes `make gate` and `make gate-top` on smoke and `random_reduced` seed 5
(Netlists).

Attempt 2 of agt_cellbuf_bank (26c43ba, whose agt_cellbuf_bank RTL is that
of the final commit) ran alone on 8 threads in 36 minutes, with the
full-size synthesis beside it and a machine peak of 18.3 GB. Detailed
routing went from 5,358 violations to 0 in five iterations and setup is met
at both corners, but the hold slack at BC is -33.2 ps, at the write data
pins of a data macro from the wrapper's write data registers, with the
macro clock 42.5 ps later than that of the registers, and 10 slew
violations of up to 354.5 ps against 320 ps remain in the skid FIFO. A
third run with a hold repair margin of 50 ps and a slew margin of 20% for
this target (bbead9d) stopped in clock tree synthesis, when the hold repair
reached the flow's limit on inserted buffers after 4,121, and the margins
were taken out again (3a63e4e).

The causes of attempt 2 were read on runs of the same RTL up to global
routing. Clock tree synthesis builds the macro clock apart from the register
tree and delays it by a chain of six buffers, about 158 ps at BC, so that it
arrives no earlier than the register clock. With a macro hold time of 50 ps
and a register clock-to-output of about 52 ps, every write data pin then sits
near zero hold slack. Hold repair at BC saw and repaired these paths after
clock tree synthesis and after global routing (673 pins, to +0.06 ps), and the
slack went negative only on the detailed route wires of the macro clock, one
buffer driving four macros over about 217 um. The 50 ps margin failed because
the hold repair after clock tree synthesis is capped at 20% of the instances
(4,118 buffers), and it already uses 3,806 to 4,029 of them with no margin on
the input port paths into the skid FIFO and write data registers. The slews
were on the skid FIFO entry write enables, each driving 544 flop enables
through a tree sized to the limit on global route wires, at 271 to 300 ps
before detailed routing.

Attempt 3 (3db754a) passes with two settings for this target, each with its
reason in `syn/config.mk`. A script run after clock tree synthesis
(`syn/cellbuf_bank_cts.tcl`) takes out the delay chain, so the macros are
clocked ahead of their write data registers, which have over 1.6 ns of setup
slack at the macro pins, and the resizer buffers nets to 80% of the slew
limit. The write data hold at BC is +53.9 ps, with the macro clock 41.7 ps
earlier than the registers, and the worst hold path at BC runs from the port
`i_wr_data` to a skid FIFO data register, +29.4 ps. The worst routed slew is
298.6 ps, 93% of the limit, in the skid FIFO. Detailed routing went from 4,821
violations to 0 in five iterations. The run took 41 minutes on 8 threads,
beside the full-size synthesis, with a flow peak of 14.3 GB and a machine peak
of 23.2 GB.

## Netlists

The netlist of every unit at its layout parameters was run from X through
reset in Icarus. Each run below was made by `make gate UNIT=<unit>` on the
netlist of `make synth UNIT=<unit>` at the parameters of its `make pnr`
target, and passed, with every checked control bit known after reset and
the initialization sweep, where the unit has one, done within the window.
The agt_rank netlist is that of `make pnr-agt_rank` attempt 5 (02d0ef5), the
agt_pifo netlist that of `make pnr-agt_pifo` attempt 4 (43d8603), and the
agt_tiers netlist that of `make pnr-agt_tiers` attempt 2 (75d3605). The agt_egress netlist is that
of its `make pnr` run on badb793, the agt_admit netlist that of its `make pnr`
run on 75d3605, the agt_csr netlist that of `make synth` on 11c7eca, and the
agt_cellbuf netlist that of `make synth` on 75d3605, all of the final RTL.

| Unit | Parameters | Control bits checked | Cycles checked | Netlist commit |
|---|---|---|---|---|
| agt_ingress | `FLOWS=1024 CELLS=1024` | 25 | 256 | c3b8998 |
| agt_admit | `FLOWS=1024 CELLS=1024` | 340 | 2,048 | 75d3605 |
| agt_cellbuf | `CELLS=1024` | 75 | 2,048 | 75d3605 |
| agt_flowq | `FLOWS=1024 CELLS=1024` | 31 | 2,048 | c3b8998 |
| agt_rank | `FLOWS=1024 TIERS=4` | 28 | 2,048 | 02d0ef5 |
| agt_tiers | `FLOWS=1024 TIERS=4` | 19 | 2,048 | 75d3605 |
| agt_pifo | `ENTRIES=32` | 9 | 256 | 43d8603 |
| agt_pace | `FLOWS=1024` | 46 | 8,192 | c3b8998 |
| agt_egress | none | 11 | 64 | badb793 |
| agt_csr | `FLOWS=1024 CELLS=1024 TIERS=4` | 1,639 | 2,048 | 11c7eca |

`make gate-top` runs a top-level test, with all of its checks, with one
unit replaced by its netlist. It was run on the netlist of every unit, and
every run below passed. The netlist of agt_flowq is from its `make pnr`
run, that of agt_egress from its `make pnr` run on badb793, those of
agt_admit, agt_tiers and agt_cellbuf_audit from their `make pnr` runs on
75d3605, those of agt_rank (02d0ef5), agt_pifo (43d8603) and agt_csr_regs
(11c7eca) from their `make pnr` runs with the tag range rules (agt_csr_regs
and agt_cellbuf_audit in place of the whole agt_csr and agt_cellbuf), and the others are the netlists
of the `make gate` table above. The reduced-size netlists ran
smoke with `TEST_SIZE=reduced`. The traffic runs on 75d3605, badb793 and later used
the testbench of their commit, so their counts differ from the older rows.

| Unit | Netlist commit | Smoke | Traffic test |
|---|---|---|---|
| agt_flowq | c3b8998 | pass, 3,206 checks, cycle 7,068 | `random_reduced` seed 5: pass, 229,444 checks, cycle 120,277 |
| agt_pifo | 43d8603 | pass, 3,206 checks, cycle 7,068 | `random_reduced` seed 5: pass, 226,203 checks, cycle 98,542 |
| agt_egress | badb793 | pass, 7,302 checks, cycle 19,356 | `throughput_mixed`: pass, 314,619 checks, 100.005% of line rate |
| agt_ingress | c3b8998 | pass, 3,206 checks, cycle 7,068 | `random_reduced` seed 5: pass, 229,444 checks, cycle 120,277 |
| agt_admit | 75d3605 | pass, 3,206 checks, cycle 7,068 | `random_reduced` seed 5: pass, 226,193 checks, cycle 98,542 |
| agt_cellbuf_audit | 75d3605 | pass, 3,206 checks, cycle 7,068 | `random_reduced` seed 5: pass, 226,193 checks, cycle 98,542 |
| agt_rank | 02d0ef5 | pass, 3,206 checks, cycle 7,068 | `random_reduced` seed 5: pass, 226,203 checks, cycle 98,542 |
| agt_tiers | 75d3605 | pass, 3,206 checks, cycle 7,068 | `random_reduced` seed 5: pass, 226,193 checks, cycle 98,542 |
| agt_pace | c3b8998 | pass, 3,206 checks, cycle 7,068 | `random_reduced` seed 5: pass, 229,444 checks, cycle 120,277 |
| agt_csr_regs | 11c7eca | pass, 3,206 checks, cycle 7,068 | `random_reduced` seed 5: pass, 226,203 checks, cycle 98,542 |

## Verification

The checks below were run in the whole `.ci/run` on 0b607f8.

| Check | Make target | Result |
|---|---|---|
| Lint and elaboration | `make lint`, `make elab` | pass |
| Unit testbenches (ten units, agt_tiers also at 256 lists, the cell audit, the RAM macro tilings and the scheduling models) | `make unit` | 49 of 49 runs pass (15 testbenches) |
| Top-level suite (default and reduced size), with the register header test and the reset tests | `make top` | 237 of 255 runs pass, and the other 18 are the known failures of `dv/tb/known_fail.list` (10 bursty fairness, 4 back-to-back on one flow, 2 `mac_gap` and 2 `mac_gap_reduced`), each failing only on its listed check |
| Line, block and branch coverage, and the cover properties bound into the units and the top | `make coverage` | 122 of 122 cover points, every unit at or above 99.8% of lines, 99.5% of blocks and 97.9% of branches (agt_admit), and 99.9%, 99.9% and 99.5% overall |
| agt_pifo at 8 entries in 13 induction tasks, bmc to depth 8 and 12 covers, and its order under class table changes (`class_change`, bmc to depth 10). The free list at 16 and at 8 cells by induction, bmc to depth 22 and 6 covers. The same properties as SVA in Verilator | `make formal` | 22 of 22 jobs pass |
| 33 deliberate one-line RTL faults (`dv/mutants/table.tsv`), 30 drawn by the runner and 3 chosen by hand | `make mutants` | of the drawn rows 27 killed by their unit tests and 3 proved equivalent by eqy, all three chosen rows killed, none waived |

The tests and their checks are in the Agouti-TM Top-Level Verification Plan
(Section 5) and Agouti-TM Scheduling Verification (Section 3). The formal
properties, depths and assumptions are in Agouti-TM Formal Verification, and
the coverage method and exclusions in Agouti-TM RTL Coverage.

## Known issues

Each failing test stays in the suite and is listed in `dv/tb/known_fail.list`,
which keeps it from failing CI. The ten fairness tests, the four
back-to-back tests on one flow, `mac_gap` and `mac_gap_reduced` below are
listed there. No known issue loses, duplicates
or corrupts a cell or a packet, breaks per-flow order, drops a lossless
packet, or stops a port or the APB for good.

- The fairness target (99.9% of packets within 1.47 us of their departure in
  exact WFQ) is missed by flows that empty and come back every few packets.
  In the `sched_fairness_*_bursty` tests of `make top` (128 flows of one
  FINISH_TAG class on 32 p-median tiers, bursts of 1 to 24 packets, at most
  three queued per flow, idle times of up to 30,000 cycles) the block gave
  35.6% to 62.5% at 1,024 bytes in the `.ci/run` of 3592976, in all seven
  weight sets. These figures belong to the traffic of those tests, and other
  traffic of this kind gives figures outside them. The tiered
  discipline of the specification without a pipeline gives 34.0% to 61.1% on
  the same arrivals, so the miss comes from the discipline (a flow back from
  idle starts at `V` and waits in its tier FIFO behind later tags), which the
  specification keeps. At 64 bytes (`*_bursty_64`, idle times of up to 3,000
  cycles) the block gives 98.91% to 100%, and three of six weight sets miss.
  There the discipline without a pipeline gives 100%, and the block departs
  from it by up to 5,189 cycles without breaking a rule of the rule check.
  That difference was not traced to its cause. Agouti-TM Scheduling
  Verification gives every figure.
- A single backlogged flow is sent one packet every 24 cycles, so packets
  shorter than 24 beats queued on one flow do not leave back to back
  (Interface Specification, Section 5.4). A flow alone in its list leaves the
  list at its decision (Section 6.1) and comes back only as the continuation
  that its dequeue sends through agt_pace and agt_rank, after which the list
  enters the PIFO again as a list that became non-empty (Section 6.3). That
  loop takes 24 cycles from one decision of the flow to the next: 2 from the
  decision to the dequeue request, 8 in agt_flowq (one of them waiting for
  its slot), 6 in agt_pace, 3 in agt_rank and 5 from the append to the
  decision. The specification sets 7 of them (Sections 6.2 and 6.3), from the
  ranking of the flow to its append and from the append to the decision, and
  the other 17 come from the pipelines of the units. Because the continuation
  is ranked only after its dequeue, a pipeline without those stages would
  still choose such a flow at most once in four slots. With up to 2,000
  packets queued and the MAC ready in every cycle, 65-byte packets take
  47,978 cycles for 4,000 beats, and 1,024-byte packets 23,992 cycles for
  16,000 beats (`make top`, `back_to_back_one_flow_65` and
  `back_to_back_one_flow_1024`, in the `.ci/run` of 3592976). The same
  packets spread over 32 flows leave with no idle cycle, and 1,518-byte and
  9,216-byte packets on one flow do too. The throughput targets, with 2,000 backlogged flows, are
  met (Measured results).
- No top-level test fills the egress release queue. `mac_gap` and
  `mac_gap_reduced` (`make top`) send runs of one- to four-beat packets with
  the MAC ready in every cycle while flush discards and drops of errors 7
  to 9 compete for the release port, and check in every cycle that
  `o_mac_tvalid` stays high inside a packet. In the `.ci/run` of 3592976
  they saw no gap, but one-beat packets left at most 6 back to back, short
  of the 16 that the test takes
  as needed to fill the 8 entries against one other source, so both fail on
  their own load check (`release-load`). The wait for release room at a
  packet's first beat is tested by `make unit-egress`, which holds the
  release port low, and the port assertion `a_mac_in_packet` checks the rule
  in every top-level test.
- The glue logic of the split units and the class table bus are in no
  layout target. agt_tiers passes its layout with +17.5 ps of setup slack
  at WC and a router peak of 21.1 GB on the 24 GB machine, so it has little
  margin in either.
- A waiting list is passed over only within `LISTS - 1` slots of the later
  of the slot in which it began to wait and its last lost rotation
  (Interface Specification, Section 6.3), and the number of lost rotations
  has no limit. Periodic bursts of lists with earlier keys, timed to the
  queue, can keep a list from being chosen while lists of later keys are
  chosen. The `starve` run of `make unit-tiers` shows it at 32 lists, on
  every seed of the `.ci/run` of 3592976. Of the 29,998 decisions of a
  60,000-cycle window, a list of priority 5 takes 12, the last in cycle 186,
  and then waits 59,816 cycles without a choice, while lists of priority 4
  take 10,909, because bursts of one list of priority 7 and four of priority
  6 every 44 cycles send it to the back of the queue 1,361 times. The run
  reports this as a known issue and
  does not fail. A bound from the slot in which a list began to wait needs the
  waiting lists kept in order, or more than one list entering the PIFO in a
  slot, and neither was built. A list of a tag class passed over for so long
  that `V` moves more than 2^31 past its tag enters the PIFO at `V + 2^29 - 1`
  and is served after the lists of its class that entered meanwhile, and the
  wait order compares it wrongly (Section 6.3, design review R39). The PIFO
  stays sorted. No test reaches this case.
- Lists of one key lose their fixed rotation while lists of an earlier key
  join the four from the queue, as the specification allows. In the `catch`
  runs of `make unit-tiers32` (16 lists of one key beside single flows of
  priority 7) a list is passed over in up to 23 turns of its key, against 15
  in a fixed rotation, in the `.ci/run` of 3592976. The two turn checks
  report these as known issues at 32 lists and fail the run at 4 lists,
  where they hold.
- Stamps more than 2^18 cycles old are clamped, and equal clamped stamps go in
  list order. Lists of one key that wait that long again and again, behind
  lists of a higher priority backlogged for longer than 2^18 cycles with one
  free decision between, can be chosen in list order every time, so one of
  them is not chosen. No test drives this.
- `sched3_const_turns` never makes more than four lists wait at once (its
  lists enter one a slot), so its equal-key turns are those of the four.
  `sched3_wait_bound` and `sched3_wait_bound_reduced` (`make top`) reach the
  queue beyond the four, with at most 132 and 16 lists that must have waited
  at once, counted from the port events in the `.ci/run` of 3592976.
- The tail group of agt_pifo takes its next-entry inputs through ports tied
  low, the pattern that left a mux with a constant select, unbuffered, in
  the head group before it was made a parameter. It caused no violation in
  `make pnr-agt_pifo`, and it was not changed.
- The top-level rule check judges a pass-over of a waiting list against
  the bound of `LISTS - 1` slots only as far as the port events show it. A
  list whose clock may have restarted, because four other lists of earlier
  or equal keys were non-empty while more than four lists may have waited,
  is not judged for `LISTS - 1` slots. In `sched_fairness_bimodal_onoff_64`
  2,361 of its 15,451 decisions are judged on the waiting rule, and in
  `sched_fairness_decreasing_64` 15,674 of 15,876. The other twelve backlogged
  and on-and-off fairness runs judge all of their decisions on it, and the
  bursty runs only 97 to 164 of 1,655 to 6,359, in the `.ci/run` on 3592976.
  Every decision of every fairness run is judged on rank.
- A change of PRIO or RANK is refused while the class is busy, and a class
  with traffic is busy most of the time. Firmware must clear ENABLE, which
  drops the class's new packets with error 3, and wait until OCC_CELLS and
  BUSY read zero (Interface Specification, Section 6.3).
- The register-file macros are written half a period (1,250 ps) after their
  write registers load, and the platform view gives no timing between their
  read and write clock pins. The worst falling-edge path read is a
  packet-next write mask in agt_flowq, +943.7 ps (`make synth UNIT=agt_flowq`,
  a22dbd8), and agt_csr had +967.8 ps (`make synth UNIT=agt_csr`, a22dbd8).
  The falling-edge paths of the other units were not read on their own and
  lie within each unit's worst slack.
- Arrays at read latency 1 gate the read address per group of macros but do
  not register it, so the path from the user's address logic to the macro
  pins runs in the request cycle. Only the cell data banks, the flow record
  and the per-flow byte counters read at latency 2.
- The 1R1W arrays map onto `fakeregfile_128x64`, the platform's only 1R1W
  macro, so an array of 33 to 64 bits takes a whole 64-bit word per entry.
- Per Interface Specification Section 8.3, a read of the flow record, packet
  next or wheel slot memory in the cycle of a write of the same word takes
  the written value forwarded and does not report the stored word. A packet
  next word stays in error, unreported, until it is written again. The tier
  node scrubber does not forward. It drops a read whose node an append
  writes in the read cycle or the check cycle after it, and reads that node
  again in its next pass, within `4 x FLOWS` cycles.
- Verilator netlist runs use a behavioral model of the flop cell
  (`dv/gate/asap7_seq_cells.sv`) instead of the platform's UDP model, with
  which the egress netlist failed smoke in Verilator 5.052.
- The PIFO proofs assume that a class changes PRIO or RANK only while
  it is not busy. The agt_rank side of the busy bit is checked by assertions
  and its unit testbench, not by a proof, and `class_change` is bounded at
  depth 10. They also assume what Section 6.3 derives, that the `V` of the
  next slot lies within `-3 x 2^29` to `+2^29` of every held tag and of the
  push (`am_vtime_reach`), and that a tag program has a priority to itself.
  The first slot after reset is outside the proofs. The free-list proofs run without ECC errors
  and without the rest of agt_cellbuf (Agouti-TM Formal Verification,
  Section 5).
- The rule check of the scenario runs can seldom tell `V` of the time cycle
  from `V` of the ranking cycle, because its windows are wide. An activation
  may be ranked up to 254 cycles after its arrival, and a paced flow from
  282 cycles before to 510 cycles after its due cycle, so most start tags
  admit both values. A block that took `V` of the ranking cycle would be
  caught mainly by the unit cases of `make unit-sched_model` and
  `make unit-rank` (Agouti-TM Scheduling Verification, Section 1.2).
- The first phase of `case_4` judges none of its decisions on rank, because
  a class has a minimum rate throughout it. Its second phase must have at
  least 10,000 decisions judged on rank (`make top`).
- Verilator's line coverage counts lines inside procedural blocks only, so
  continuous assignments are measured through their branch points at most.
  Toggle and expression coverage are not collected. The branch counter of an
  `if` arm that ends in `return` stays at zero, so the zero-threshold arm of
  the admission threshold function shows as uncovered although
  `hold_no_shared` runs it.
- A double free or a double allocation cannot be caused from the ports, so
  the audit's fault reports are tested in the unit testbench only. The aging
  of time values past 2^30 cycles is tested in the unit testbenches only.
- The audit's owned bits carry no code, so an upset in them reports a false
  double free or double allocation. The audit does not enter the fatal state.
- The conservation check compares owned cells with charged cells exactly only
  in an idle block. Under traffic that comparison can report a false loss.
- An APB read of a per-flow byte counter waits for a cycle with no packet
  leaving the MAC port. The wait is bounded, because a packet leaves only
  after its decision and decisions come at most one every two cycles.
- In the fatal state egress keeps up to four accepted decisions whose cells
  and charges are not released until reset, which the fatal state requires.
- A first beat of an enabled lossless class is held until one pool of its
  class has room for its own packet after the pending ones, so it merges two
  cycles after its transfer at the earliest, one cycle later than a lossy
  one. A first beat that will fail a descriptor check other than errors 3
  and 6 (a flow out of range, for example) is held like any other and then
  dropped, because those checks need the flow table, which is read after the
  merge.
- A shared-pool charge of any class voids the XON threshold test of every
  class for a cycle (Interface Specification, Section 5.3). While other
  classes charge the shared pool in every cycle, a lossless class with shared
  cells in use keeps its XOFF until its shared occupancy falls to zero. In
  `xon_under_charges` a lossless class drains at 50 Gb/s while 64-byte lossy
  packets are charged in every cycle, and it kept XOFF for 2,499 cycles after
  the threshold test alone would have released it, until 7 cycles before the
  model found its shared cells at zero (`make top`, seeds 1 and 2, in the
  `.ci/run` of 3592976). With one cycle in 128 left without a charge, XOFF
  fell in the cycle after the first cycle that the rule allows, 77 and 34
  cycles after the threshold test passed (`xon_under_charges_gap`, seeds 1
  and 2, in the same run). Good packets alone cannot be
  charged in every cycle for long, because the flow queues take one packet
  per two-cycle slot, so every other lossy packet of the test carries a TKEEP
  error and is charged and then dropped.
- The 1R1W RAM tiling at read latency 2 drops a write requested in the cycle
  before a reset, because the reset clears its write enable register before
  the falling-edge write. `make unit-ram` reports it as a known issue and does
  not fail. Every memory whose state matters after reset is swept by its unit
  (Agouti-TM Microarchitecture, Initialization), so by that reasoning the
  block is not affected. No top-level test drives it.
- When MIN_CELLS, HDRM_CELLS and SHARED_CELLS together promise more than
  CELLS, a firmware error that the specification names, admitted packets can
  wait for a free cell, and every source waits behind them until stored
  packets leave. Nothing is dropped or overwritten. `pools_over_promise`
  (`make top`) fills the buffer with such pools and checks that every
  source waits, resumes and drains without a loss.
- The packet-free walker frees about one cell every three cycles, one packet
  at a time.
- The text of eight mutant rows (M02, M07, M15, M18, M22, M26, M27 and M33)
  appears more than once in its file, so the runner finds each by its line
  number alone. If such a line moves, the row reports its line as gone and
  `make mutants` fails until the row is updated.
- The SECDED decoder (`agt_secded_dec`) corrects one flipped bit and reports
  two, as an extended Hamming code does. A word with three or more flipped
  bits can be miscorrected. Where such a word has odd parity and a syndrome
  that names no bit of the codeword (19 to 31 for a 13-bit word), the
  decoder reports a corrected error and changes no bit, although it could
  report the word as uncorrectable. The decoder is shared by every memory
  with a code, and it was not changed in this release.
- A write into a cell buffer skid FIFO waits while its bank is read. A bank
  read in every cycle would hold the write without bound. Egress reads a
  bank in fewer than half the cycles, so the wait is bounded in the block,
  and only the unit testbench can hold a bank busy for longer.
- ECC injection into the link memory is not held off by the cell buffer
  during the sweep after reset. The register block keeps injection disarmed
  until INIT_DONE, so the block cannot inject during the sweep.

## Release sign-off

Each row gives one check, its make target, its result and the commit it was
measured on.

| Check | Make target | Result | Met | Commit |
|---|---|---|---|---|
| lint | `make lint` | pass | yes | 0b607f8 |
| elab | `make elab` | pass | yes | 0b607f8 |
| test | `make test` | unit 49 of 49 runs, top 237 of 255 runs; the other 18 are the bursty fairness tests, which miss the fairness target, the back-to-back tests on one flow, `mac_gap` and `mac_gap_reduced` (Known issues) | no | 0b607f8 |
| coverage | `make coverage` | 122 of 122 cover points, every unit at or above 97.9% of lines, blocks and branches | yes | 0b607f8 |
| formal | `make formal` | 22 of 22 jobs | yes | 0b607f8 |
| mutants | `make mutants` | 30 drawn rows, 27 killed and 3 proved equivalent, and 3 chosen rows, all killed, none waived | yes | 0b607f8 |
| whole `.ci/run`, clean clone, empty HOME | `make ci` | passed, status 0, 28 minutes | yes | 0b607f8 |
| full-size synthesis and timing | `make synth` | 1,050,347 cells and 1,442 macros, +184.5 ps as mapped and +208.6 ps buffered, no failing endpoint, paths between units +184.5 ps | yes | 11c7eca |
| agt_egress layout | `make pnr-agt_egress` | pass on the final RTL | yes | badb793 |
| agt_admit layout | `make pnr-agt_admit` | pass on the final RTL | yes | 75d3605 |
| agt_rank layout | `make pnr-agt_rank` | pass on attempt 5, the final RTL, and on attempts 3 (df21fab) and 4 (75d3605); attempts 1 (73de44b) and 2 (1d4fabb) failed on 353 and 43 slew violations | yes | 02d0ef5 |
| agt_tiers layout | `make pnr-agt_tiers` | pass on attempt 2, the final RTL; attempt 1 (b3b3e10, before the last agt_tiers changes) and a padded run (984966a) were stopped in detailed routing | yes | 75d3605 |
| agt_pifo layout | `make pnr-agt_pifo` | pass on attempt 4, the final RTL, and on attempts 2 (ec8d102) and 3 (75d3605); attempt 1 (abe9e35) failed on 90 slew violations | yes | 43d8603 |
| agt_flowq layout | `make pnr-agt_flowq` | pass | yes | c3b8998 |
| agt_ingress layout | `make pnr-agt_ingress` | pass | yes | daf22b4 |
| agt_cellbuf_bank layout | `make pnr-agt_cellbuf_bank` | pass on attempt 3; attempt 2 (26c43ba) failed on -33.2 ps of hold at BC and 10 slew violations | yes | 3db754a |
| agt_cellbuf_audit layout | `make pnr-agt_cellbuf_audit` | pass on the final RTL | yes | 75d3605 |
| agt_cellbuf_freelist layout | `make pnr-agt_cellbuf_freelist` | pass | yes | d094c25 |
| agt_cellbuf_links layout | `make pnr-agt_cellbuf_links` | pass | yes | 1e79bb9 |
| agt_cellbuf_walker layout | `make pnr-agt_cellbuf_walker` | pass | yes | abe9e35 |
| agt_pace_event layout | `make pnr-agt_pace_event` | pass | yes | 9faf4fc |
| agt_pace_wheel layout | `make pnr-agt_pace_wheel` | pass | yes | 9faf4fc |
| agt_pace_shaper layout | `make pnr-agt_pace_shaper` | pass | yes | daf22b4 |
| agt_csr_stats layout | `make pnr-agt_csr_stats` | pass | yes | daf22b4 |
| agt_csr_regs layout | `make pnr-agt_csr_regs` | pass on the final RTL | yes | 11c7eca |
| agt_csr_errors layout | `make pnr-agt_csr_errors` | pass | yes | 1e79bb9 |
| agt_csr_flow_bytes layout | `make pnr-agt_csr_flow_bytes` | pass | yes | 1e79bb9 |
| agt_csr_apb layout | `make pnr-agt_csr_apb` | pass | yes | abe9e35 |
| agt_csr_cfg layout | `make pnr-agt_csr_cfg` | pass | yes | abe9e35 |
| agt_csr_flush layout | `make pnr-agt_csr_flush` | pass | yes | a49dee9 |
| netlist reset, ten units | `make gate UNIT=...` | pass for all ten, each on a netlist of its final RTL | yes | c3b8998, agt_egress badb793, agt_admit, agt_cellbuf and agt_tiers 75d3605, agt_rank 02d0ef5, agt_pifo 43d8603, agt_csr 11c7eca |
| netlist in the top | `make gate-top UNIT=... TEST=...` | pass for all ten units, smoke and one traffic test each, each on a netlist of its final RTL | yes | c3b8998, agt_egress badb793, agt_admit, agt_cellbuf_audit and agt_tiers 75d3605, agt_rank 02d0ef5, agt_pifo 43d8603, agt_csr_regs 11c7eca |
