==================================
Agouti-TM Synthesis and Timing
==================================

.. sectnum::

Flow
====

The block is synthesized and laid out with the OpenROAD flow scripts on the
ASAP7 platform, at 400 MHz on the one clock ``i_clk``. One configuration
(``syn/config.mk``) and one constraint file (``syn/constraint.sdc``) serve
every unit and every layout. The Makefile passes the design name, its
parameters and the source list (``rtl/agt.f`` plus the two macro tiling
modules) to the flow, so no per-unit copy exists. The floorplan settings of
five layout targets differ from the common ones inside the same file, each
with its reason, as listed below.

================ ======================================= =========================================
Unit             Setting                                 Reason
================ ======================================= =========================================
agt_pifo         ``CORE_UTILIZATION`` 25,                the entry array is one dense block of
                 ``PLACE_DENSITY`` 0.35                  shift and compare logic
agt_ingress      ``PLACE_DENSITY`` 0.45,                 detailed placement after clock tree
                 ``MACRO_PLACE_HALO`` 5 5                synthesis found no site for a buffer
                                                         beside a staging macro (DPL-0036)
agt_csr_regs     ``CORE_UTILIZATION`` 20                 its 2,267 port bits need a longer core
                                                         edge than about 11,000 cells give at 40%
agt_cellbuf_bank ``DIE_AREA`` 226.8 x 198.72,            the macro placer left four of the eight
                 macros placed by                        macros with their pin edge 4 um from the
                 ``syn/cellbuf_bank_macros.tcl``,        back of another, so two blocks of four
                 ports on the top and bottom edges       face 40 um channels, and the left and
                                                         right edges are macro backs
agt_tiers        ``CELL_PAD_IN_SITES_GLOBAL_PLACEMENT``  the pin-dense register files filled two
                 1,                                      thirds of the core with a third of the
                 ``CELL_PAD_IN_SITES_DETAIL_PLACEMENT``  cells abutting, and detailed routing
                 1                                       converged slowly on M2 pin access
others           ``CORE_UTILIZATION`` 40,                common settings
                 ``PLACE_DENSITY`` 0.55,
                 ``MACRO_PLACE_HALO`` 2 2
================ ======================================= =========================================

Synthesis reads the RTL through slang with ``SYNTHESIS`` and
``AGT_ASAP7_MACROS`` defined. Yosys runs with ``-noabc`` in its generic
script, and the flow then maps the logic with ABC against the slow-corner
Liberty files at the 2,500 ps target. Synthesis is hierarchical: ABC maps each
module of 1,000 or more gate equivalents on its own, and smaller modules are
flattened into their parent. A flat run of the 256-entry PIFO spent more than
30 minutes in one ABC call on 224,000 gates and was stopped. OpenROAD reads the
netlist flat, so the layout is not affected.

The targets are listed below. Every output goes to
``build/syn/<design>[_<parameters>]/``, and nothing there is committed. The
flow uses ``NUM_CORES`` cores, 3 by default.

=========================================================== ====================================================
Target                                                      Runs
=========================================================== ====================================================
``make synth``                                              full-size ``agt_top``, synthesis and static timing
``make synth UNIT=agt_pifo SYN_PARAMS="ENTRIES=32"``        one unit, with parameter overrides
``make pnr``                                                every unit of ``PNR_UNITS`` at its reduced size,
                                                            through the whole flow, then sign-off checks
``make pnr PNR_UNITS=agt_egress``                           one unit of the list
=========================================================== ====================================================

Each run writes ``summary.txt`` (cell and macro count, worst slack per corner,
the 5 worst setup endpoints as mapped, after synthesis also the 20 worst with
high-fanout nets buffered, after layout the slew, capacitance and fanout
violation counts, and for ``agt_top`` the paths between units of section
6.1), ``setup_paths_*.rpt`` and ``hold_paths_bc.rpt``
(the five worst paths in full), ``area.rpt`` and ``synth_stat.txt`` (Yosys
cell statistics). ``make synth`` fails when the summary is not written.

Layout
======

The requirements allow a block past 40,000 cells to be laid out at reduced
sizes or unit by unit. The reduced top (``FLOWS=1024 CELLS=1024 TIERS=4``) is
past that limit, since ``agt_ingress`` and ``agt_egress`` alone have 48,718
cells after synthesis and neither depends on the flow or cell count. The
count is the sum of 26,667 cells from ``make synth UNIT=agt_ingress`` on
c3b8998 and 22,051 from ``make synth UNIT=agt_egress`` on a49dee9 (section 7).
About 30,000 cells route in an hour on the build machines, and 60,000 take
18 GB of the 24 GB of the machine, so no single layout run may be larger than
about 50,000 cells. Both figures come from ``make pnr`` runs before this
release, whose units and commits were not recorded. ``make pnr`` therefore
lays out the units one by one, each at the parameters that ``agt_top`` gives
it at the reduced size. The units laid out whole are listed below.

============== ================================== ==================================
Unit           Parameters                         ``make pnr`` target
============== ================================== ==================================
agt_egress     none                               ``make pnr-agt_egress``
agt_admit      ``FLOWS=1024 CELLS=1024``          ``make pnr-agt_admit``
agt_rank       ``FLOWS=1024 TIERS=4``             ``make pnr-agt_rank``
agt_tiers      ``FLOWS=1024 TIERS=4``             ``make pnr-agt_tiers``
agt_pifo       ``ENTRIES=32``                     ``make pnr-agt_pifo``
agt_flowq      ``FLOWS=1024 CELLS=1024``          ``make pnr-agt_flowq``
agt_ingress    ``FLOWS=1024 CELLS=1024``          ``make pnr-agt_ingress``
============== ================================== ==================================

Split units
-----------

A unit past the limit at the reduced size is laid out by its submodules, each
a ``make pnr`` target of its own at the parameters that its parent gives it,
from the same configuration and constraint file. A submodule still past the
limit is split again. Three units are split. Their sizes after synthesis are
given below (``make synth UNIT=<unit> SYN_PARAMS=...`` with the parameters
shown, on commit 4196217 for agt_cellbuf and abe2b71 for the others).

============== ================================== ======== ====== ====================================
Unit           Parameters                         Cells    Macros Split
============== ================================== ======== ====== ====================================
agt_cellbuf    ``CELLS=1024``                     97,085   40     by submodule, and ``agt_cellbuf_data``
                                                                  (66,650 cells) by bank
agt_pace       ``FLOWS=1024``                     62,152   40     by submodule
agt_csr        ``FLOWS=1024 CELLS=1024 TIERS=4``  49,832   8      by submodule
============== ================================== ======== ====== ====================================

agt_csr is just under the limit after synthesis, but a layout adds cells.
In ``make pnr-agt_admit`` runs before this release agt_admit had 20,941
cells after synthesis (c16ba7b) and 25,119 after the floorplan (2eb6f8a), so
agt_csr is split as well. The four data banks of agt_cellbuf are one module
at one set of parameters, so one layout serves all four.

The split targets are listed below. Each cell count and slack is from ``make
synth UNIT=<submodule> SYN_PARAMS=...`` with the parameters of its target,
as mapped at the WC corner (section 6). The layout runs of this release are
listed in section 7.1.

========================== ========================== ======== ====== ========== ========================
Target                     Parameters                 Cells    Macros As mapped  Source
========================== ========================== ======== ====== ========== ========================
``agt_cellbuf_bank``       ``CELLS=1024``             15,323   8      +1,361.2   ``make synth``, 0889398
                           ``SKID_DEPTH=4``
``agt_cellbuf_audit``      ``CELLS=1024``             24,811   0      +1,448.9   ``make synth``, 0889398
``agt_cellbuf_freelist``   ``CELLS=1024``             3,533    4      +779.5     ``make synth``, 0889398
                           ``PF_DEPTH=16``
``agt_cellbuf_links``      ``CELLS=1024``             1,898    4      +372.5     ``make synth``, 0889398
``agt_cellbuf_walker``     none                       306      0      +898.3     ``make synth``, 0889398
``agt_pace_event``         ``FLOWS=1024``             13,166   12     +192.1     ``make synth``, 0889398
``agt_pace_wheel``         ``FLOWS=1024``             21,474   28     +188.0     ``make synth``, a49dee9
``agt_pace_shaper``        none                       22,247   0      +404.7     ``make synth``, 0889398
``agt_csr_stats``          none                       31,801   0      +588.1     ``make synth``, 1d0e952
``agt_csr_regs``           ``FLOWS=1024 CELLS=1024``  10,562   0      +74.6      ``make synth``, 0889398
                           ``TIERS=4``
``agt_csr_errors``         ``FLOWS=1024 CELLS=1024``  3,317    0      +550.3     ``make synth``, 0889398
``agt_csr_flow_bytes``     ``FLOWS=1024``             2,215    8      +814.8     ``make synth``, 0889398
``agt_csr_apb``            ``FLOWS=1024 TIERS=4``     1,061    0      +1,372.2   ``make synth``, 0889398
``agt_csr_cfg``            none                       356      0      +1,492.5   ``make synth``, 0889398
``agt_csr_flush``          none                       104      0      +945.4     ``make synth``, 0889398
========================== ========================== ======== ====== ========== ========================

The logic that sits in a split unit itself, or in ``agt_cellbuf_data`` above
the banks, is in no layout target. In the unit runs it comes to about 5,400
cells for the bank select and write numbering of ``agt_cellbuf_data`` (its
count less four banks synthesized alone), 563 cells for ``agt_pace`` with its
output arbiter, and less than 613 and 670 cells for ``agt_cellbuf`` and
``agt_csr``, whose counts also hold the links, walker, configuration bus and
flush modules flattened into them.
The class table bus from ``agt_csr_regs`` (1,440 bits) is in no layout
target either.

``agt_pace_wheel`` had -1,038.1 ps as mapped with the earlier 1R1W wrapper
(1d0e952), on the path from ``i_now`` to the write mask of the wheel slot
RAM. With the falling-edge writes it has +188.0 ps, from ``i_now`` to
``o_file_ready``. The thin margin of
``agt_csr_regs`` is on a path through the unit from the decoded access to
``o_flush_start``, which the port budget gives 1,000 ps.

Every input but ``i_clk`` of a split target gets the same maximum and minimum
input delay, and every output the same output delays, as the ports of a whole
unit (section 5), referenced to a register clock pin of the target. The
constraint file stops with an error on a design without an ``i_clk`` port or
without a register, so that no target is left with untimed ports. The budget
gives each side of a port 70% of the period, which covers a path between two
targets when one side has a register at the port. A path with logic on both
sides is timed as a whole only by ``make synth`` of its unit. An example is
the register read data, decoded in ``agt_csr_regs`` from the access register
of ``agt_csr_apb`` and selected there into the read data register. agt_csr
has +989.2 ps on its worst path as mapped (``make synth UNIT=agt_csr
SYN_PARAMS="FLOWS=1024 CELLS=1024 TIERS=4"`` on c3b8998, section 7).

After the flow, ``syn/report.tcl`` times the routed design with extracted
parasitics and a propagated clock at both corners, and ``syn/check_pnr.py``
reads the summary and the router metrics. A unit passes when every net is
routed, the router reports no DRC violation, the worst setup and hold slack
at the WC and BC corners are zero or more, and no net breaks a maximum slew,
capacitance or fanout limit at either corner. Neither the libraries nor the
constraints set a fanout limit, and the summary then says so in place of a
count. The check fails when a figure is missing or does not parse.

Macro mapping
=============

Every memory sits behind ``agt_ram_1p`` or ``agt_ram_1r1w``. With
``AGT_ASAP7_MACROS`` defined, an array over 4,096 bits is tiled from ASAP7
macros in rows of depth and columns of width. Smaller arrays, and every array
in the unit and top-level tests, use the behavioral model. The choice of macro
is given in the table below.

============== ==================================== ==========================================
Wrapper        Array shape                          Macro
============== ==================================== ==========================================
agt_ram_1p     128 bits or wider, 256 words or more ``fakeram7_256x256``
agt_ram_1p     128 bits or wider, under 256 words   ``fakeram7_64x256``
agt_ram_1p     narrower, 2,048 words or more        ``fakeram7_2048x39``
agt_ram_1p     narrower, under 2,048 words          ``fakeram7_256x32``
agt_ram_1r1w   any                                  ``fakeregfile_128x64``
============== ==================================== ==========================================

The register file is the only 1R1W macro of the platform, so the 1R1W tiling
fits narrow arrays to its 64-bit word in two ways.

* **Packing.** An array of 32 bits or less keeps ``L`` words in one macro word,
  ``L`` being the largest power of two with ``L`` times the width within 64
  bits. A write goes to its lane under the macro's write mask, and a read
  selects its lane with the low address bits registered beside the row.
* **Split.** An array wider than 64 bits whose remainder past whole columns is
  32 bits or less keeps the remainder in a second, packed tiling instead of a
  column of mostly empty macros.

The tilings at full size and at the ``make pnr`` size are listed below. The
counts are worked by hand, outside any make target, from the ``DEPTH`` and
``WIDTH`` of each ``agt_ram_1p`` and ``agt_ram_1r1w`` instance in ``rtl/``
(20 instances) and the tiling rule above, and no target checks them. An
earlier count was read from the elaborated top (``read_slang`` with
``AGT_ASAP7_MACROS``) before the virtual time history of agt_rank was added.
Widths at the reduced size are smaller where a field holds a flow or cell
index, so some arrays pack further there. The last column gives the
``READ_LATENCY`` of each array (section 4).

=============================== ================ ==================================== ============ ============== =======
Array                           Depth x width    Tiling at full size                  Full size    ``make pnr``   Latency
=============================== ================ ==================================== ============ ============== =======
cellbuf data (4 banks)          8192 x 512       ``fakeram7_256x256``, 32 x 2         4 x 64       4 x 8          2
cellbuf cell link               8192 x 19        2 words per macro word               32           4              1
cellbuf free list               8192 x 19        2 words per macro word               32           4              1
flowq packet info               8192 x 61        one column                           64           8              1
flowq packet next               8192 x 19        2 words per macro word               32           2              1
flowq flow record               16384 x 35       one column                           128          4              2
admit flow table                16384 x 5        8 words per macro word               16           1              1
rank flow tag                   16384 x 49       one column                           128          8              1
rank flow schedule              16384 x 8        8 words per macro word               16           1              1
rank virtual time history       128 x 256        four columns                         4            4              1
pace flow time                  16384 x 45       one column                           128          8              1
pace flow interval              16384 x 24       2 words per macro word               64           4              1
pace wheel head                 16384 x 78       64-bit column, 14-bit remainder      128 + 32     8 + 2          1
                                                 at 4 words per macro word
pace wheel node                 16384 x 20       2 words per macro word               64           2              1
pace wheel slot                 4096 x 36        one column                           32           16             1
tiers node                      16384 x 71       64-bit column, 7-bit remainder       128 + 16     8 + 1          1
                                                 at 8 words per macro word
tiers queue                     256 x 43         one column                           2            1              1
csr flow bytes                  16384 x 48       one column                           128          8              2
**Total**                                                                             **1,430**    **126**
=============================== ================ ==================================== ============ ============== =======

By the same hand count the arrays of the table take 256 SRAM macros and
1,174 register-file macros at full size, against 256 and 1,830 with one
array word per macro word and no split, and 32 and 94 at the ``make pnr``
size, against 32 and 165.

The table leaves out two arrays. The agt_ingress staging RAM (64 x 512) is
eight register-file macros at both sizes (section 7), and the four 128 x 64
bit maps of ``agt_cellbuf_audit`` are one register-file macro each at full
size and flops at the ``make pnr`` size. With them the totals are 1,442 and
134. They equal the sums of the macro counts of the latest ``make synth``
run of each unit at each size (section 7), and the full-size total equals
the 1,442 macros of the ``agt_top`` run on 1d4fabb.

The tiers queue RAM is at least 128 words deep at every size (``agt_tiers``
datasheet, section 5), so at the ``make pnr`` size it is one macro and not
1,376 bits of flops, and the unit has one structure at both sizes. Its count
there is from ``make synth UNIT=agt_tiers SYN_PARAMS="FLOWS=1024 TIERS=4"``,
and the other rows were not read again. Every other array of agt_tiers is a
macro at both sizes (the node memory) or flops at both sizes (the list
records, the record control, the waiting set and the FIFOs).

RAM wrapper timing
==================

A tiled array spreads one port over up to 256 macros, so the wrappers keep
every net of the port to a group of about 16 macro pins, and no net relies on
buffers inserted in placement. Both wrappers take a ``READ_LATENCY`` parameter
of 1 or 2. A read requested in cycle ``t`` returns its word in cycle
``t + READ_LATENCY`` and holds it until the next read returns. At either
latency a read returns every write requested before cycle ``t``, and no write
requested in cycle ``t`` or later. A write leaves the read data unchanged. The
behavioral model follows the same rule, so a unit sees the same data in
simulation and in the tiled array for every overlap of reads and writes.

The methods per port are given in the table below.

===================== ========= ======================================================================
Port                  Latency   Method
===================== ========= ======================================================================
1R1W write            1         Address, data, lane and row enable are registered once per group of
                                rows, each copy loaded only by writes to its group. The macros are
                                written on the falling edge half a cycle after the registers load.
1R1W write            2         The write is first registered once (the pending write) and then per
                                group of rows, so the macros are written one and a half cycles after
                                the request.
1R1W read             1         The row address reaches each group through its own AND gate with
                                the group select, and each row enable comes from a two-level decode.
1R1W read             2         The row address is registered once per group of rows, loaded only by
                                reads of the group, and the row enable once per row. The macros are
                                read one cycle after the request.
1P (all)              1         Address, write data and write enable reach each group through an AND
                                gate with the group select.
1P (all)              2         Address, write data, write enable and row enable are registered per
                                group of rows, so every access reaches the macros one cycle after its
                                request and the accesses keep their order.
Read data (both)      both      The row and lane selects are registered one-hot, one flop per row
                                and lane, one cycle behind the macro read, and the data passes an
                                AND-OR over the rows.
===================== ========= ======================================================================

A write offered while ``i_rst_n`` is low is not stored by either wrapper, at
either latency, tiled or modelled. At ``READ_LATENCY`` 1 the write enable of
the one-port tiling and of both behavioral models is gated with ``i_rst_n``,
and the row write enables of the 1R1W tiling are reset. At 2 the write enable
registers of both tilings are reset, so a write of the reset cycles never
reaches the macros. In the 1R1W tiling at ``READ_LATENCY`` 2, a write offered
in the cycle just before reset is still in its pending register when reset
arrives and is lost, and ``make unit-ram`` reports it as a known issue.
``o_rdata`` is undefined from reset until the first read after it returns,
because the read data and read select registers of the tilings and the
models are not reset.

At ``READ_LATENCY`` 1 the read address is gated per group, so its nets are
short, but the path from the user's address logic through the gate to the
macro still runs in the cycle of the request. At 2 that path ends at the
group registers, and the macro pins are driven from flops.

Read and write of one macro word
--------------------------------

The platform views of ``fakeregfile_128x64`` give no result for a read of a
word that is written in the same edge, and in a packed array the read can be
of another lane of the written word, whose data no register holds. The 1R1W
macros are therefore read on the rising edge of ``i_clk`` and written on its
falling edge. The register file has its own write clock pin (``wclk``),
which the tiling drives from ``i_clk`` through an inverter of its own per
macro (``agt_clk_inv``, an x4 cell in synthesis), so a read and a write never
share an edge. The clock tree ends at the inverter input, and the cell alone
drives the macro pin. One mapped inverter, copied per macro by clock tree
synthesis, left slews of up to 480 ps against the 320 ps limit.

A write requested in cycle ``t`` is in the write registers from the rising
edge that ends ``t`` and reaches the macros at the falling edge in the middle
of ``t + 1``. A read requested in ``t + 1`` at read latency 1 reaches the
macros at the rising edge that ends ``t + 1``, half a cycle later, and sees
the write. A read requested in ``t`` reaches them at the end of ``t``,
before the write. At read latency 2 both the read and the write reach the
macros one cycle later, so the same order holds. No read is dropped or
forwarded, no write waits, and every macro write pin (enable, address, data
and mask) is driven from a register, so no path runs from a read address to
a write pin.

The write pins are timed against the falling edge, with half a period
(1,250 ps) from the write registers. Each register drives one group of about
16 pins and passes no logic but the spreading of a packed word over its
lanes, so the half period is ample. The constraint file holds no exception
for these paths. The register file view gives no timing between its two
clock pins, and the half period separates the write from the next read of
the same word.

Three arrays use a read latency of 2: the four cell data banks, the flowq
flow record and the csr flow byte counters, 512 of the 1,442 macros at full
size. The flow record and flow byte reads are made one cycle earlier than
before, and the data banks drop the register after their bank select, so no
unit latency has changed. The arrays below stay at 1, and the reason is
given for each.

=========================== ==============================================================================
Array                       Reason for read latency 1
=========================== ==============================================================================
rank flow tag and schedule  Read from the request port in the cycle of acceptance, with a re-read stall
                            and a scrubber (``agt_scrub``) that expect data in the next cycle. Latency 2
                            needs a further stage and a longer re-read window.
pace flow time and interval Read from the event queue head with the same re-read stall and scrubber as
                            rank.
pace wheel head and node    Read by the release walk, which follows one node per cycle. Latency 2 would
                            halve the walk rate unless the walk is restructured.
pace wheel slot             Read and written back by the wheel operation pipeline in consecutive cycles.
tiers node                  Read from the pop logic of ``agt_tiers`` in the pop cycle, so the refill would
                            need a new stage in that unit.
admit flow table            16 macros in one group. Read from the request port, and the response at
                            ``ADM_LAT`` (2) needs the data in the next cycle.
cellbuf cell link           32 macros in two groups. Its corrected link is registered for ``CB_LINK_LAT``
                            (2), so latency 2 would leave the SECDED decode on the output path.
cellbuf free list           32 macros in two groups. It could read one cycle earlier with two reads in
                            flight, which changes the free list that the formal proofs cover.
flowq packet info and next  Read from the record resolved in the same cycle, and the data is used in the
                            next cycle.
=========================== ==============================================================================

Each wrapper and tiling has an ``i_rst_n`` port. The write enables per
row, the pending write of read latency 2, the registered row enables of a
read and the read valid bits are reset synchronously. Address, data, lane
and read select registers are not, because they are only used under a valid
bit. The arrays start with unknown contents, and every user writes a word
before it reads it.

``dv/unit/ram`` (``make unit-ram``) builds both wrappers with
``AGT_ASAP7_MACROS`` and simulation models of the five macros
(``dv/macros``), at eight shapes of the design and both read latencies. The
test resets the wrappers, writes every word, and then compares the read data
in every cycle with a reference array that states the rule above. A third
of the reads fall on the address of a write in the same cycle or in one of
the three cycles before, and the test fails if any of these four distances
is reached by fewer than 250 reads. A further part of the reads go to
another address of the macro word written one cycle before, and bursts of
32 cycles read and write 4 or 16 neighbouring addresses. Per tiling the test
counts the events below and fails on fewer than the number given.

=========================================================== ========
Event, per tiling                                           Minimum
=========================================================== ========
read of the macro word written one cycle before             200
read of another lane of that word (packed tilings)          20
read of the macro word written in the same cycle            20
write of the macro word written one cycle before            20
(another lane in a packed tiling)
=========================================================== ========

The model of ``fakeregfile_128x64`` fails an assertion, and returns an
unknown word, when a read and a write of one word come at the same time
step, on one clock or on two. Two copies of the tiling were run through
``make unit-ram`` as probes and both failed: one with the write clock tied
to ``i_clk``, where the model's assertion fired, and one at read latency 2
without the pending write, where reads returned the write of their own
cycle.

``dv/unit/ram_model`` (``make unit-ram_model``) runs the same shapes,
stimulus and reference without ``AGT_ASAP7_MACROS``, so it checks the
behavioral model that every other simulation uses. The tiling and the macro
pins are checked only by ``make unit-ram``.

Constraints
===========

All times are in picoseconds. The clock and port constraints are listed
below, with the reason for each value.

========================= ========== ===================================================================
Constraint                Value      Reason
========================= ========== ===================================================================
``i_clk`` period          2,500      400 MHz, the one clock of the block
input delay, max          750        30% of the period for the driving register and the wire to the port
input delay, min          30         an abutting register with no wire, fast-corner clock-to-output
output delay, max         750        30% of the period for the wire and the receiving register's setup
output delay, min         -15        an abutting receiving register with no wire, its hold time
input drive               BUFx2      a small buffer drives every input but ``i_clk``
output load               4 fF       a few gate inputs on every output
port delay reference      clock pin  the neighbouring registers hang on the same balanced clock tree, so
                          of one     the port delays start from the clock at a register of the block
                          register   rather than from the ideal edge at ``i_clk``
========================= ========== ===================================================================

The constraint file sets ``clk_period`` by that name, because the flow reads
the ABC target period from it. It holds no false path, multicycle path or
other exception.

The flow configuration departs from the platform defaults in four places:

* ``ADDER_MAP_FILE`` is empty, so adders are left to ABC and not mapped onto
  the platform's full-adder cells.
* ``SYNTH_MEMORY_MAX_BITS`` is 8,192. Arrays over 4,096 bits sit in the RAM
  wrappers and become macros, so the guard only stops a large array left in
  flops by mistake. The tiers list record data is held in packed register
  files, which infer no memory, and the largest array inferred in agt_tiers
  is its record control (256 x 5 bits).
* ``SYNTH_HIERARCHICAL`` is 1, for the run time of ABC (section 1).
* ``MACRO_PLACE_HALO`` is 2 x 2 um, and ``GDS_ALLOW_EMPTY`` accepts the macros,
  which have no layout.

Timing before placement
=======================

``make synth`` times the synthesized netlist in OpenSTA, with no wire load
and an ideal clock, at the slow (WC) and fast (BC) corners. Two setup figures
are given.

* **As mapped.** Every net is timed as synthesized. Before placement no net
  has a buffer tree, so a net to many loads is far slower than it will be.
* **Buffered (estimate).** Each net with 16 or more loads is given the load of
  one buffer (4 fF). This estimates the path with its buffer tree in place,
  but without the delay of the tree or of the wire.

The synchronous reset is one unbuffered net until placement, so paths from
``i_rst_n`` are excluded from both figures. This applies to the report only
and is not in the constraint file. Hold figures before clock tree synthesis
are given for completeness and are not a check.

Paths between units
-------------------

Each unit run times the paths that leave or enter the unit only against the
750 ps port budgets. The ``agt_top`` run therefore also lists the paths
between its ten units, which it times whole. The unit of a pin is the
top-level instance that holds it, the few gates of the top itself count as
one more unit (``top``), and a path crosses when its pins lie in two or more
units. Paths from the input ports into one unit and from one unit to
the output ports meet the port budgets and do not count. The summary gives
the 20 worst crossing setup paths at WC, as mapped and with high-fanout nets
buffered, and the worst crossing hold path at BC, each with the unit of its
startpoint and endpoint (``port`` for a port of the block). The hold path is
timed with the buffered loads, like the other hold figures. The summary
lines of this part are listed below.

======================== ============================================================
Summary line             Contents
======================== ============================================================
``units``                the unit instances and the number of boundary pins
``crossing setup WC``    worst crossing setup slack as mapped, and the number of
                         crossing endpoints with negative slack
``crossing buffered WC`` the same with high-fanout nets buffered
``crossing hold BC``     worst crossing hold slack, with its start and end unit
======================== ============================================================

The boundary pins are the loads inside a unit of every net driven from
outside that unit.
Every crossing path passes one, so a search through them gives the worst
crossing path into each endpoint, even where a path inside one unit is
worse. Only that path is listed, and a second crossing path into the same
endpoint is not. Clock pins are not boundary pins.

Only a module that Yosys keeps can be a unit, because the gates of a
flattened module lose its instance name. The report stops with an error when
a unit of ``agt_top`` is not kept, when no net joins two units, when a search
finds no path, or when a listed path does not pass through two units. A unit run
leaves this part out, since most submodules of a unit are flattened
(``agt_egress`` keeps only ``u_out_fifo``). ``SYN_UNITS`` names the unit
instances of a run in place of the ten of ``agt_top``, for example
``make synth UNIT=agt_egress SYN_UNITS=u_out_fifo``.

Results
=======

The figures below are the first runs of this release at the default size,
each measured by the make target given. Every unit row predates later changes to
its unit or to the RAM wrappers, and none of those holds for the RTL of this
release. Later runs of the units are in the tables at the end of this
section. The agt_top row is the run of the full-size top on 1d4fabb, as
given below the table. A later run on the final RTL is given after it. The slack
is the worst setup slack at the WC corner before placement (section 6), and
a cell count is standard cells after synthesis. The buffered column is an
estimate.

============= ========= ====== =========== ============= ==================================== ================================
Unit          Cells     Macros As mapped   Buffered      Worst path as mapped (start, end)    Target
                                           (estimate)
============= ========= ====== =========== ============= ==================================== ================================
agt_pifo      220,830   0      +693.2      +1,077.9      ``class_under_min_r`` to a group's   ``make synth UNIT=agt_pifo``
                                                         ``o_pop_before`` (phase A select)
agt_rank      36,690    144    +404.5      +404.5        ``i_inv_weight`` to ``tag_span_r``   ``make synth UNIT=agt_rank``
agt_admit     22,875    16     +218.3      +218.3        ``i_adm_req`` to ``o_adm_hold``      ``make synth UNIT=agt_admit``
                                                         (port to port)
agt_flowq     24,796    224    +575.7      +1,003.6      packet-next read data to the         ``make synth UNIT=agt_flowq``
                                                         packet-next read address
agt_cellbuf   145,396   324    +611.5      +612.7        bank 0 skid to ``o_wr_done_seq``     ``make synth UNIT=agt_cellbuf``
agt_pace      92,458    448    +146.3      +398.4        ``i_now`` to the wheel slot memory   ``make synth UNIT=agt_pace``
                                                         read address
agt_csr       80,821    128    +1,174.1    +1,174.1      ``i_occ`` to the audit's             ``make synth UNIT=agt_csr``
                                                         ``charged_pair_r``
agt_tiers     288,542   146    +165.9      +166.1        ``i_pop`` to the waiting set         ``make synth UNIT=agt_tiers``
                                                         ``u_wait.entry_r`` (push-back)
agt_ingress   28,460    8      +442.0      +442.0        ``i_fatal`` to ``o_src_tready[0]``   ``make synth UNIT=agt_ingress``
                                                         (port to port)
agt_egress    21,515    0      +204.6      +204.6        ``i_pop_ev`` to ``o_budget_ok``      ``make synth UNIT=agt_egress``
                                                         (port to port)
agt_top       1,015,877 1,442  +294.5      +370.8        ``u_tiers`` ``pop_idx`` to the       ``make synth`` on 1d4fabb
                                                         node memory read address
============= ========= ====== =========== ============= ==================================== ================================

The agt_rank and agt_csr rows were measured while the inverse weight table
sat in agt_csr and reached agt_rank as a 4,096-bit port (``i_inv_weight``).
The table now sits in agt_rank (``agt_rank_weights``), and neither row has
been measured again at full size.

The agt_flowq, agt_cellbuf and agt_csr rows were measured after their
arrays moved to read latency 2 (section 4). Against the runs before, agt_cellbuf
gained 17,008 cells, most of them the per-group request registers of the four
data banks (512 data bits, address and enables per group of 16 macros), and
agt_flowq 615 and agt_csr 594. The agt_pifo and agt_rank rows were not rerun,
because neither unit has changed, and the arrays of agt_rank keep read
latency 1, whose wrapper logic is unchanged. The agt_csr row was then run
once more with the fatal-state error mask (80,821 cells). In the agt_cellbuf
netlist the cell data read path, now unregistered from the macros through the
row and bank selects to ``o_rd_data``, arrives at 525.4 ps (218.0 ps of it the
macro), which leaves +1,224.6 ps against the 750 ps output delay. That figure
was taken from the same netlist with a ``report_checks`` to the ``o_rd_data``
ports.

The 256-entry PIFO meets 400 MHz as mapped. Its five worst endpoints as mapped
are in phase A, and phase B (compare of the candidate, replace decision and
shift) has +1,077.9 ps or more in the buffered estimate, where its worst
endpoints are the ``o_pop`` outputs.
In agt_rank and agt_admit no path through a tiled array remains among the
worst, where the earlier wrapper, with one net from the port to every macro,
gave -6,707 ps and -2,615 ps as mapped. No endpoint of the three units fails
in either column.
In agt_pace the pop event still reaches the class and port short and near
flags in the cycle it arrives, because the PIFO needs them so, but only
through a 14-bit length compare against registered values. These paths cross
the unit from input to output and have +398.4 ps or more in the buffered
estimate of the 1,000 ps that the unit constraints leave them. The earlier
shaper, which added the pop to the level in the same path, failed them by
329.8 ps.

In agt_tiers the 20 worst endpoints of the buffered estimate all lie on the
push-back path. It starts at ``i_pop`` (the PIFO's phase B choice), reads the
next-flow valid bit and value of the popped list through the 256-way record
multiplexers, compares the key with the four waiting entries and ends in a
waiting set entry, with +165.9 ps as mapped. The run took 63 minutes on the
loaded build machine, of which ABC took 21 minutes of CPU for the nine kept
modules, and peaked at 0.8 GB. The earlier RTL held the whole record in one
array with five full-width read ports, and ABC did not finish the agt_tiers
module in 45 minutes. The record data is now split by field into register
files that carry only the ports each field needs (``agt_tiers`` datasheet,
section 6), which also cuts the data read multiplexers from 680 bits wide
per list to 240. The register files hold 253,809 of the unit's cells. Their
reads and writes are one-hot AND-OR selects, because binary multiplexer
trees of the same register files gave 341,600 cells (376,406 for the unit,
+189.1 ps).
That run is of the RTL before the two changes below and was not repeated.

At the ``make pnr`` size agt_tiers was synthesized before and after two
changes of this revision, each time with ``make synth UNIT=agt_tiers
SYN_PARAMS="FLOWS=1024 TIERS=4" NUM_CORES=2``. The overflow queue RAM was
made at least 128 words deep, so it is one ``fakeregfile_128x64`` as at full
size instead of a flop array. The push contest no longer compares the
push-back key after the record multiplexer. The earliest waiting entry is
compared with the first next value of every list from flops, and ``i_pop``
only selects the result (``agt_tiers`` datasheet, section 2.3). The cell
counts per part are given below, read from ``synth_stat.txt``, where each
macro counts as one cell.

============================================== ========= =========
Part                                           Before    After
============================================== ========= =========
list record register files (six)               31,777    32,583
overflow queue RAM                             7,408     409
node memory tiling (9 macros)                  1,176     1,176
node SECDED, sweep and scrubber                2,013     2,020
waiting set                                    3,817     3,420
record control, pop path, push register        4,913     9,249
total                                          51,104    47,681
============================================== ========= =========

The summary figures of the same runs are given below. Slack is at the WC
corner as mapped, and the buffered estimate gives the same worst figure in
both runs.

======================================= ======================= =======================
Figure                                  Before                  After
======================================= ======================= =======================
standard cells                          51,095                  47,671
macros                                  9                       10
worst setup slack                       +358.7, ``i_pop`` to    +630.5, node read to
                                        the push register       ``o_ecc_capt``
``i_pop`` to the push register          +358.7                  +905.6
worst hold slack, BC                    -2.3                    -2.3
slew violations                         33                      22
capacitance violations                  0                       4
======================================= ======================= =======================

Before the change the 35-bit compare took about 570 ps of the ``i_pop``
path. The worst path into the push register now starts at a waiting set
entry and runs through the per-list compares, with +743.6 ps. The compares
cost about 130 cells per list, so at full size the 256 lists should add
about 35,000 cells. That figure is an estimate, because the full-size unit
was not synthesized again. The ``i_pop`` figure after the change comes from
``report_checks`` from the ``i_pop`` ports on the same netlist.

The 57,713 cells of an earlier ``make pnr-agt_tiers`` run came from the
binary-multiplexer register files. Of the 51,095 cells before this change,
the register files hold 31,777 with their 5,184 flops, and they keep this
structure at both sizes. The overflow queue held 7,408 cells for 1,376 bits,
where the full-size unit has two macros, and it is the part that the
reduced layout did not need.

The report step of ``make synth`` (``syn/report.tcl``) stopped with a
segmentation fault in the OpenSTA fanout check
(``sta::max_fanout_violation_count``) on both netlists, so ``make synth``
failed without writing a summary. The figures above were taken with a copy
of the script, run on the same netlists, that leaves out the fanout count
and the fanout part of the limits report. The fanout limits of these
netlists were therefore not checked.

The worst path of agt_admit crosses the unit, from the admission request to
the lossless hold, within the 1,000 ps that the unit constraints leave a
path from input to output. It continues into the agt_ingress merge, so only
a full-size top run times it whole. In the run below it has +1,064.7 ps from
the admission request to the hold.

agt_ingress stages the data of its beats in one 64 x 512 RAM (eight
``fakeregfile_128x64`` macros) and keeps only 41 bits of control per staged
beat in flops. Before this change the four staging FIFOs held all 609 bits of
every beat in flops, and the merged beat queue held 644 bits per entry. The
table below gives the cells of each part in the run before the change and in
this revision, both from ``make synth UNIT=agt_ingress``.

============================================= ========= ========= =========
Part                                          Before    After     Flops now
============================================= ========= ========= =========
staging (four FIFOs, then the write arbiter,  105,604   11,435    1,398
control FIFOs and RAM write multiplexer)
staging RAM wrapper (``agt_ram_1r1w_macro``)  none      4,479     1,032
merge and merged beat queue                   23,254    3,040     534
write contexts (``agt_ingress_wr``)           4,553     3,275     457
completion queue (``agt_ingress_cq``)         5,027     5,081     1,040
pending table (``agt_ingress_pend``)          1,158     1,158     231
total                                         139,596   28,468    4,692
============================================= ========= ========= =========

The full-size top was synthesized and timed by ``make synth`` with
``NUM_CORES=2`` on 11c7eca, whose RTL is that of the final commit. It has
1,050,347 standard cells and 1,442 macros. The worst setup slack at WC is
+184.5 ps as mapped and +208.6 ps with high-fanout nets buffered, and
+738.0 ps at the fast corner, with no failing endpoint. The worst path in
both columns crosses from agt_pifo to agt_tiers: it starts at the tag flag
``class_tag_r`` (as mapped) or a group's registered push key
``push_key_r`` (buffered) of agt_pifo, runs through the push key compare,
which the tag window moved to phase B, and the push handshake, and ends at a
waiting set entry of agt_tiers. It is therefore also the worst crossing
setup path, +184.5 ps and +208.6 ps. The worst crossing hold path has
+28.6 ps, from agt_ingress to agt_admit, and the worst hold slack at BC is
-3.1 ps with ideal clocks. Yosys and ABC took 38 minutes with a peak of
3.9 GB, beside three layouts, and the whole run 60 minutes. The report step
also writes ``unit_paths.txt``, the worst slack through each pair of an
input and an output port of a unit that ``syn/report.tcl`` lists for
agt_top. It lists the same 38 pairs as the runs before, and its worst pair
is 458.3 ps, from ``i_src_tvalid`` to ``o_src_tready`` of agt_ingress. The
script times that fixed list and does not search for pairs, so a pair that
the RTL adds is timed only once it is added to the list. The unit datasheets
give the pairs of the runs named in them.

The run on badb793, before the three tag range rules of Agouti-TM Interface
Specification, Section 6.3, had 1,016,700 standard cells, +305.5 ps as
mapped, from ``pop_idx`` of agt_tiers to the node memory read address,
+374.2 ps buffered and +542.0 ps on the worst crossing path. The window
costs 121 ps of the worst slack through the push compare of agt_pifo and
adds 33,647 cells, most of them in agt_pifo.

The run on 75d3605, before the release FIFO wait of agt_egress moved to a
packet's first beat (49fd1f1), has 1,016,478 standard cells and 1,442
macros, +304.7 ps at WC as mapped and buffered, from a waiting set entry of
agt_tiers to another entry of the set, and the same crossing and fast corner
figures. Its Yosys and ABC step took 48 minutes with a peak of 3.8 GB beside
two layouts and a CI run, and its report step 14 minutes.

The run before it, on 034f571, before the repairs of the admission hold,
the XON release, the CONST_VALUE refusal, the lead and the PIFO stage
reset, followed the order stamp of the agt_tiers waiting lists (f969042). It
has 1,027,756 standard cells and 1,442 macros. The worst setup slack at WC is +294.4 ps as
mapped, from ``pop_idx`` of agt_tiers to the node memory read address, and
+299.1 ps buffered, from a waiting set entry to an order stamp register of the
set, +773.9 ps at the fast corner, with no failing endpoint. The worst
crossing setup path has +542.0 ps in both columns, from ``i_src_tvalid`` to
``o_src_tready``, and the worst crossing hold path +28.6 ps. Yosys and ABC
took 32 minutes with a peak of 3.9 GB, and the report step 15 minutes.

The run before it, on 3a63e4e, with ``NUM_CORES=1``, before the order stamp, beside a
whole CI run, had 1,015,122 standard cells and 1,442 macros. The worst
setup slack at WC is +280.8 ps as mapped, from the same ``pop_idx``
register to the node memory read address, and +466.9 ps buffered, +773.9 ps
at the fast corner, with no failing endpoint. The report found 29,639
boundary pins, the worst crossing setup path has +542.0 ps in both columns
and the worst crossing hold path +28.6 ps, from agt_ingress to agt_admit as
before. Yosys and ABC took 36 minutes with a peak of 3.8 GB. The worst paths
of this run were not read beyond its summary, and the lists below are of the
run on 1d4fabb.

The agt_top row is the full-size top, synthesized and timed as one netlist
by ``make synth`` with ``NUM_CORES=2`` on 1d4fabb. Against the earlier run
on bcc1935 its RTL adds the agt_rank start tag change of 175da96, the
agt_rank history write enable of 6294e7c and the agt_tiers waiting set age
order of 6de2efa. The run predates the agt_tiers queue head hold of
2d58b6c (``agt_tiers_wait.sv``), the one later change to ``rtl/``, and the
RTL of every other unit is that of the final commit. No endpoint fails setup in either column or at the fast
corner (+773.9 ps). Yosys and ABC took 37 minutes with a peak of 3.8 GB,
the final synthesis step 47 seconds at 4.1 GB, and the report step
8 minutes. The worst path as mapped runs from ``pop_idx`` of agt_tiers to a
read address pin of its node memory, as on bcc1935. With high-fanout nets
buffered the worst path runs from the tag flag ``class_tag_r`` of agt_tiers
to a waiting set entry. The fast-corner hold figure before clock tree
synthesis is -3.1 ps, at a RAM wrapper address register of a cell data bank
to its macro pin, as in the units. The report found 29,651 boundary pins
between the ten units and the top's own gates. The worst crossing setup path
has +542.0 ps in both columns, with no failing crossing endpoint, and the
worst crossing hold path at the fast corner has +28.6 ps, from the
agt_ingress admission request register to a read address pin of the
agt_admit table.

The run on bcc1935 gave 1,019,948 cells, +270.5 ps as mapped, +426.0 ps
buffered and +445.2 ps on the worst crossing path, with the same 1,442
macros. The causes of the differences were not read from the reports.

The 20 worst crossing setup paths as mapped are listed below, as the
report gives them, with the common prefix
``u_tiers/u_node/u_ram.g_macro.g_part[0].u_macro/`` shortened to
``u_tiers/u_node/.../``. The four worst run from the ``i_src_tvalid``
ports to the ``o_src_tready`` ports and are timed from port to port, within
the 1,000 ps that the constraints leave such a path. The gates along them
were not read from the path report. The next 16 start at one agt_rank
register and end in the write group registers of the agt_tiers node memory.

::

       slack  from unit   to unit     startpoint                                                endpoint
       542.0  port        port        i_src_tvalid[3]                                           o_src_tready[0]
       566.1  port        port        i_src_tvalid[3]                                           o_src_tready[2]
       569.8  port        port        i_src_tvalid[3]                                           o_src_tready[1]
       586.2  port        port        i_src_tvalid[3]                                           o_src_tready[3]
       731.0  u_rank      u_tiers     u_rank/_28410_/Q                                          u_tiers/u_node/.../wgrp_addr_r[28]$_DFFE_PP_/D
       731.5  u_rank      u_tiers     u_rank/_28410_/Q                                          u_tiers/u_node/.../wgrp_addr_r[29]$_DFFE_PP_/D
       731.5  u_rank      u_tiers     u_rank/_28410_/Q                                          u_tiers/u_node/.../grp_line[301]$_DFFE_PP_/D
       731.5  u_rank      u_tiers     u_rank/_28410_/Q                                          u_tiers/u_node/.../grp_line[302]$_DFFE_PP_/D
       731.5  u_rank      u_tiers     u_rank/_28410_/Q                                          u_tiers/u_node/.../grp_line[303]$_DFFE_PP_/D
       731.5  u_rank      u_tiers     u_rank/_28410_/Q                                          u_tiers/u_node/.../grp_line[304]$_DFFE_PP_/D
       731.5  u_rank      u_tiers     u_rank/_28410_/Q                                          u_tiers/u_node/.../grp_line[305]$_DFFE_PP_/D
       731.5  u_rank      u_tiers     u_rank/_28410_/Q                                          u_tiers/u_node/.../grp_line[306]$_DFFE_PP_/D
       731.5  u_rank      u_tiers     u_rank/_28410_/Q                                          u_tiers/u_node/.../grp_line[307]$_DFFE_PP_/D
       731.5  u_rank      u_tiers     u_rank/_28410_/Q                                          u_tiers/u_node/.../grp_line[308]$_DFFE_PP_/D
       731.5  u_rank      u_tiers     u_rank/_28410_/Q                                          u_tiers/u_node/.../grp_line[309]$_DFFE_PP_/D
       731.5  u_rank      u_tiers     u_rank/_28410_/Q                                          u_tiers/u_node/.../grp_line[310]$_DFFE_PP_/D
       731.5  u_rank      u_tiers     u_rank/_28410_/Q                                          u_tiers/u_node/.../grp_line[311]$_DFFE_PP_/D
       731.5  u_rank      u_tiers     u_rank/_28410_/Q                                          u_tiers/u_node/.../grp_line[312]$_DFFE_PP_/D
       731.5  u_rank      u_tiers     u_rank/_28410_/Q                                          u_tiers/u_node/.../grp_line[313]$_DFFE_PP_/D
       731.5  u_rank      u_tiers     u_rank/_28410_/Q                                          u_tiers/u_node/.../grp_line[314]$_DFFE_PP_/D

The 20 worst with high-fanout nets buffered are listed below. After the
same four port-to-port paths, they run from the ``o_le`` flags of PIFO
group 9 into entries of the agt_tiers waiting set.

::

       slack  from unit   to unit     startpoint                                                endpoint
       542.0  port        port        i_src_tvalid[3]                                           o_src_tready[0]
       566.1  port        port        i_src_tvalid[3]                                           o_src_tready[2]
       569.8  port        port        i_src_tvalid[3]                                           o_src_tready[1]
       586.2  port        port        i_src_tvalid[3]                                           o_src_tready[3]
       763.3  u_pifo      u_tiers     u_pifo/g_grp[9].u_group/o_le[7]$_DFFE_PP_/Q               u_tiers/u_wait/entry_r[35]$_DFFE_PP_/D
       763.3  u_pifo      u_tiers     u_pifo/g_grp[9].u_group/o_le[7]$_DFFE_PP_/Q               u_tiers/u_wait/entry_r[36]$_DFFE_PP_/D
       763.3  u_pifo      u_tiers     u_pifo/g_grp[9].u_group/o_le[7]$_DFFE_PP_/Q               u_tiers/u_wait/entry_r[34]$_DFFE_PP_/D
       763.3  u_pifo      u_tiers     u_pifo/g_grp[9].u_group/o_le[7]$_DFFE_PP_/Q               u_tiers/u_wait/entry_r[27]$_DFFE_PP_/D
       763.3  u_pifo      u_tiers     u_pifo/g_grp[9].u_group/o_le[7]$_DFFE_PP_/Q               u_tiers/u_wait/entry_r[33]$_DFFE_PP_/D
       763.3  u_pifo      u_tiers     u_pifo/g_grp[9].u_group/o_le[7]$_DFFE_PP_/Q               u_tiers/u_wait/entry_r[23]$_DFFE_PP_/D
       763.3  u_pifo      u_tiers     u_pifo/g_grp[9].u_group/o_le[7]$_DFFE_PP_/Q               u_tiers/u_wait/entry_r[16]$_DFFE_PP_/D
       763.3  u_pifo      u_tiers     u_pifo/g_grp[9].u_group/o_le[7]$_DFFE_PP_/Q               u_tiers/u_wait/entry_r[17]$_DFFE_PP_/D
       763.3  u_pifo      u_tiers     u_pifo/g_grp[9].u_group/o_le[7]$_DFFE_PP_/Q               u_tiers/u_wait/entry_r[19]$_DFFE_PP_/D
       763.3  u_pifo      u_tiers     u_pifo/g_grp[9].u_group/o_le[7]$_DFFE_PP_/Q               u_tiers/u_wait/entry_r[21]$_DFFE_PP_/D
       763.3  u_pifo      u_tiers     u_pifo/g_grp[9].u_group/o_le[7]$_DFFE_PP_/Q               u_tiers/u_wait/entry_r[22]$_DFFE_PP_/D
       763.3  u_pifo      u_tiers     u_pifo/g_grp[9].u_group/o_le[7]$_DFFE_PP_/Q               u_tiers/u_wait/entry_r[24]$_DFFE_PP_/D
       763.3  u_pifo      u_tiers     u_pifo/g_grp[9].u_group/o_le[7]$_DFFE_PP_/Q               u_tiers/u_wait/entry_r[25]$_DFFE_PP_/D
       763.3  u_pifo      u_tiers     u_pifo/g_grp[9].u_group/o_le[7]$_DFFE_PP_/Q               u_tiers/u_wait/entry_r[28]$_DFFE_PP_/D
       763.3  u_pifo      u_tiers     u_pifo/g_grp[9].u_group/o_le[7]$_DFFE_PP_/Q               u_tiers/u_wait/entry_r[29]$_DFFE_PP_/D
       763.3  u_pifo      u_tiers     u_pifo/g_grp[9].u_group/o_le[7]$_DFFE_PP_/Q               u_tiers/u_wait/entry_r[30]$_DFFE_PP_/D

The total after the change counts the eight macros. The worst paths of
agt_ingress run from ``i_fatal`` through the staging write arbiter to
``o_src_tready``, because the arbiter grants a source in the cycle its beat is
offered.

The units were synthesized again after the 1R1W macros moved to
falling-edge writes and the wrappers gained their reset (section 4), and
agt_rank, agt_csr, agt_tiers, agt_pifo and agt_egress again after the
scheduling and weight table changes. The table below gives these runs, each
with the commit it was measured on. Later changes touch the RTL of these
rows as listed below, and section 7.1 lists every RTL change with its files.
The write clock inverter of 1e79bb9 (section 4.1) changed
``agt_ram_1r1w_macro`` after the runs of every unit with register-file
macros, that is every unit but agt_pifo and agt_egress. The head group change
of ec8d102 came after the agt_pifo row. The tier node scrubber change of
d0be405 (``agt_tiers_node.sv``), the waiting set age order of 6de2efa and
the queue head hold of 2d58b6c (both ``agt_tiers_wait.sv``) came after both
agt_tiers rows. Both agt_rank rows
predate the virtual time history of 3136760 (``agt_rank_vhist``, added to
``rtl/agt.f``) and the rename of one of its assertions in a9c212c, the
request hold of 6c2c215, the assertions of ae599ec, the start tag change
of 175da96 (``agt_rank.sv``) and the history write enable of 6294e7c
(``agt_rank_vhist.sv``). The rows on a22dbd8 and a49dee9 also predate
d72147e, which added assertions to both RAM macro wrappers inside
``ifndef SYNTHESIS`` and so changed nothing that synthesis reads. The runs
after these changes are in the tables that follow, except that no agt_rank
synthesis run follows 175da96 or 6294e7c and no full-size agt_tiers run
follows 6de2efa. Only the ``agt_top`` run on 1d4fabb includes those three
changes, and no full-size run includes 2d58b6c, whose only synthesis is
the reduced agt_tiers run given below. The main table above keeps the
earlier figures.

=========== ============ ======= ====== =========== =========== ====================================== ==========
Unit        Parameters   Cells   Macros As mapped   Buffered    Worst path as mapped (start, end)      RTL
                                                    (estimate)
=========== ============ ======= ====== =========== =========== ====================================== ==========
agt_flowq   defaults     23,868  224    +590.2      +956.5      flow record read data to the           a22dbd8
                                                                packet-next read address
agt_pace    FLOWS=1024   54,562  40     +329.5      +392.3      ``i_now`` to the wheel operation       a22dbd8
                                                                index ``op2_idx_r``
agt_pace    defaults     91,174  448    +181.0      +398.4      ``i_now`` to the wheel slot memory     a22dbd8
                                                                read address
agt_admit   defaults     26,736  16     +294.3      +294.3      ``i_class_cfg`` to the occupancy       a22dbd8
                                                                count ``o_occ``
agt_ingress defaults     26,662  8      +507.2      +507.2      ``i_fatal`` to ``o_src_tready[3]``     a22dbd8
                                                                (port to port)
agt_cellbuf defaults     143,711 324    +611.0      +612.7      bank 0 skid to ``o_wr_done_seq``       a22dbd8
agt_rank    defaults     74,308  144    +555.4      +587.8      ``i_req_valid`` to the tag memory      abe9e35
                                                                read address
agt_rank    FLOWS=1024   34,929  9      +741.7      +741.7                                             abe9e35
            TIERS=4
agt_csr     defaults     55,984  128    +857.6      +857.6      ``i_class_busy`` to the APB read data  a49dee9
agt_csr     FLOWS=1024   49,285  8      +989.2      +989.2                                             abe9e35
            CELLS=1024
            TIERS=4
agt_tiers   defaults     311,892 146    +345.2      +377.1      ``i_app`` to a node write address      a49dee9
                                                                register
agt_tiers   FLOWS=1024   47,121  10     +469.6      +469.6                                             abe9e35
            TIERS=4
agt_egress  defaults     22,051  0      +261.9      +261.9      ``i_pop_ev`` to ``o_budget_near``      a49dee9
agt_pifo    defaults     232,631 0      +657.5      +888.1      ``i_push`` to a group's ``o_le``       abe9e35
agt_cellbuf CELLS=1024   95,116  40     +743.0      +743.0                                             abe9e35
agt_admit   FLOWS=1024   25,637  1      +294.3      +294.3                                             abe9e35
            CELLS=1024
=========== ============ ======= ====== =========== =========== ====================================== ==========

Each row was measured by ``make synth UNIT=<unit>`` with the parameters
given. No endpoint fails in either column. Against the wrapper with the held
entry, agt_flowq went from +75.8 ps to +590.2 ps as mapped and from 30,326
to 23,868 cells, and agt_pace at the layout size from -1,065 ps to +329.5 ps.
The agt_pace report at the default size was written by the report step of
``make synth`` run on its own on the same netlist, because the first report
step was stopped. In the agt_flowq netlist the worst path to a write pin of
a register file (a packet-next write mask) has +943.7 ps against the falling
edge, read with a ``report_checks`` to the write pins of the same netlist.
In agt_csr a falling-edge write path is the worst as mapped, with +967.8 ps
of the 1,250 ps at a22dbd8. agt_rank holds the 4,096-bit weight table that
agt_csr held before, so about 26,000 cells moved from agt_csr to agt_rank.

Every unit with a register-file macro was synthesized again on c3b8998,
after the write clock inverter, at the default size and at the parameters of
its ``make pnr`` target, agt_pifo on ec8d102, after the head group change
(section 7.1), and agt_tiers on 664f0b6, after the tier node scrubber
change (Agouti-TM Design Review, row R29), and agt_rank on ca965b8, after
the virtual time history (row R30). The table below gives these runs. No
endpoint fails in either column.

=========== ============ ======= ====== =========== =========== ==========================================
Unit        Parameters   Cells   Macros As mapped   Buffered    Worst path as mapped (start, end)
=========== ============ ======= ====== =========== =========== ==========================================
agt_ingress defaults     26,667  8      +507.2      +507.2      ``i_fatal`` to ``o_src_tready[3]``
agt_admit   defaults     26,148  16     +315.0      +315.0      ``i_class_cfg`` to the shared occupancy
agt_cellbuf defaults     143,763 324    +611.0      +612.7      bank 0 skid to ``o_wr_done_seq``
agt_flowq   defaults     24,180  224    +597.8      +1,015.3    flow record read data to a packet-next
                                                                read row register
agt_pace    defaults     91,503  448    +257.2      +398.4      ``i_pop_ev`` to ``o_class_max_near``
agt_rank    defaults     77,061  148    +469.1      +469.1      schedule memory read data to ``tag_span_r``
agt_tiers   defaults     311,965 146    +197.0      +378.1      ``pop_idx`` to a node memory read address
agt_csr     defaults     55,893  128    +857.6      +857.6      ``i_class_busy`` to the APB read data
agt_pifo    defaults     235,322 0      +698.4      +871.0      ``i_push`` to a group's ``o_le``
agt_pifo    ENTRIES=32   31,474  0      +975.8      +991.5      ``i_push`` to a group's ``o_le``
agt_ingress FLOWS=1024   26,667  8      +507.2      +507.2
            CELLS=1024
agt_admit   FLOWS=1024   25,603  1      +266.8      +266.8
            CELLS=1024
agt_cellbuf CELLS=1024   95,115  40     +743.0      +743.0
agt_flowq   FLOWS=1024   11,220  14     +871.4      +1,032.0
            CELLS=1024
agt_pace    FLOWS=1024   55,711  40     +331.9      +437.9      ``i_pop_ev`` to ``o_class_max_near``
agt_rank    FLOWS=1024   38,211  13     +719.6      +719.6
            TIERS=4
agt_tiers   FLOWS=1024   46,225  10     +527.4      +527.4
            TIERS=4
agt_csr     FLOWS=1024   49,315  8      +989.2      +989.2
            CELLS=1024
            TIERS=4
=========== ============ ======= ====== =========== =========== ==========================================

agt_rank was synthesized again on 6c2c215, after the configuration write
was made to hold requests in the cycle of the flow schedule write as well
(Agouti-TM Design Review, row R31). Both runs below were made by
``make synth UNIT=agt_rank`` with the parameters given, and no endpoint fails
in either column. The change adds one state compare to ``o_req_ready``. The
worst path at the default size starts and ends where it did on ca965b8, with
61.2 ps less slack, and the cause of that difference was not read.

=========== ============ ======= ====== =========== =========== ==========================================
Unit        Parameters   Cells   Macros As mapped   Buffered    Worst path as mapped (start, end)
=========== ============ ======= ====== =========== =========== ==========================================
agt_rank    defaults     77,226  148    +407.9      +407.9      schedule memory read data to ``tag_span_r``
agt_rank    FLOWS=1024   38,328  13     +608.8      +608.8
            TIERS=4
=========== ============ ======= ====== =========== =========== ==========================================

The full run took 5 minutes 24 seconds with a peak of 0.8 GB, and the
reduced run 2 minutes 53 seconds with a peak of 0.5 GB. Both runs predate
ae599ec, whose assertions synthesis does not read, and two changes that
synthesis reads. 175da96 changes the start tag selection of the tag stage,
and 6294e7c drives the write enable of the virtual time history memory from
the reset net instead of a constant. Both rows therefore predate the final
agt_rank RTL. No ``make synth UNIT=agt_rank`` run on either commit is given
in this document. The ``agt_top`` run on 1d4fabb and the synthesis step of
``make pnr-agt_rank`` attempt 2 on the same commit (section 7.1) are the
only runs that include both.

agt_tiers was synthesized again at the ``make pnr`` size on bdfbf22, after
the waiting set gained the age order of its entries (Agouti-TM Design Review,
row R33), by ``make synth UNIT=agt_tiers SYN_PARAMS="FLOWS=1024 TIERS=4"
NUM_CORES=1``. The agt_tiers RTL of the runs on 664f0b6 and b3b3e10 is the
same as before this change. The table below compares the runs, and no
endpoint fails in either column.

================================= ============= =============
Figure                            664f0b6       bdfbf22
================================= ============= =============
standard cells                    46,225        46,585
macros                            10            10
worst setup slack, WC, as mapped  +527.4 ps     +532.2 ps
worst setup slack, WC, buffered   +527.4 ps     +532.2 ps
================================= ============= =============

The waiting set module holds 4,160 of the cells. The worst path as mapped
runs from the tag flag ``class_tag_r`` through the order of the waiting set,
which now includes the age bits, and the compares of the earliest entry with
the first next value of every list, to a waiting set entry. The run took
1 minute 48 seconds with a peak of 0.6 GB.

The unit was synthesized again, by the same command, on 2d58b6c, which holds
the queue head on an equal key until the latest waiting list has been served
(Agouti-TM Design Review, row R33). A run on 3b1a482, whose agt_tiers RTL is
that of bdfbf22, gave the figures of the bdfbf22 column again. The table
below gives the new run, and no endpoint fails.

================================= ============= =============
Figure                            3b1a482       2d58b6c
================================= ============= =============
standard cells                    46,585        48,354
macros                            10            10
worst setup slack, WC, as mapped  +532.2 ps     +561.6 ps
worst setup slack, WC, buffered   +532.2 ps     +561.6 ps
================================= ============= =============

The waiting set module holds 4,097 of the cells, 63 fewer than before. The
six tier register files grew by 1,877 cells in all (``u_head``, ``u_next1``
and ``u_next2`` from 5,413 to 5,897 cells each, the two value files from
5,982 to 6,175 and ``u_tail`` from 2,486 to 2,525), although their RTL did
not change, and the cause was not read. The worst path as mapped now runs from a waiting set
entry through the set order to another waiting set entry, and no path through
the hold or the queue take is among the five worst. The run took 1 minute 45
seconds.


The runs below did not give figures in this revision, and the cause is given
for each.

============================ ======================================================================
Run                          Cause
============================ ======================================================================
``make synth UNIT=agt_pifo`` The flat synthesis spent 30 minutes in one ABC call on 224,000 gates
(flat, earlier RTL)          with 36% of a core on the shared build machine and was stopped. The
                             hierarchical run of this revision took 40 minutes (15 minutes of CPU).
============================ ======================================================================

Layout runs
-----------

The port delays of every layout target are referenced to a register clock
pin (section 5). An earlier agt_egress run with the delays taken from the
ideal clock edge stopped in clock tree synthesis with 3,462 endpoints failing
hold by up to 206 ps and the hold repair at its buffer limit. Every failing
path started at an input port, while the capturing flop sat at the end of the
new tree. With the present reference the same unit had no setup or hold
violation after clock tree synthesis.

The layout runs of this release are listed below, each measured by the
``make pnr-<target>`` of its row on the commit given. Instances include fill
and tap cells, and slack is in picoseconds. A run passes when
``syn/check_pnr.py`` passes (section 2). Every passing run has no router
violation and no slew or capacitance violation.

========================================= ================ ==================== ================= ======== ======
Target                                    Instances /      Setup WC / BC        Hold WC / BC      Commit   Result
                                          macros
========================================= ================ ==================== ================= ======== ======
``make pnr-agt_csr_flush``                377 / 0          +888.8 / +948.6      +50.9 / +41.2     a49dee9  pass
``make pnr-agt_csr_cfg``                  1,435 / 0        +1,307.3 / +1,540.3  +61.8 / +45.9     abe9e35  pass
``make pnr-agt_cellbuf_walker``           969 / 0          +868.6 / +939.5      +53.9 / +43.0     abe9e35  pass
``make pnr-agt_csr_apb``                  3,367 / 0        +852.3 / +930.7      +71.1 / +48.4     abe9e35  pass
``make pnr-agt_cellbuf_links``            6,496 / 4        +771.0 / +900.7      +84.1 / +22.0     1e79bb9  pass
``make pnr-agt_csr_flow_bytes``           13,259 / 8       +833.7 / +929.0      +45.7 / +2.6      1e79bb9  pass
``make pnr-agt_csr_errors``               9,706 / 0        +433.2 / +741.9      +47.6 / +37.1     1e79bb9  pass
``make pnr-agt_pifo``                     not recorded     +614.1 / +1,201.2    +65.1 / +44.3     abe9e35  fail
``make pnr-agt_flowq``                    42,616 / 14      +668.7 / +950.5      +58.2 / +26.4     c3b8998  pass
``make pnr-agt_egress``                   59,484 / 0       +162.1 / +611.7      +56.2 / +31.1     c3b8998  pass
``make pnr-agt_pifo``                     94,305 / 0       +605.7 / +1,216.0    +68.8 / +46.8     ec8d102  pass
``make pnr-agt_cellbuf_freelist``         10,581 / 4       +730.6 / +882.1      +11.2 / +16.0     d094c25  pass
``make pnr-agt_csr_regs``                 41,386 / 0       +16.2 / +509.4       +27.5 / +21.0     9faf4fc  pass
``make pnr-agt_pace_event``               41,991 / 12      +135.7 / +608.7      +61.8 / +28.1     9faf4fc  pass
``make pnr-agt_pace_wheel``               83,242 / 28      +137.8 / +623.0      +76.4 / +40.0     9faf4fc  pass
``make pnr-agt_admit``                    64,688 / 1       +41.4 / +595.7       +80.7 / +41.2     daf22b4  pass
``make pnr-agt_ingress``                  81,225 / 8       +39.9 / +692.4       +76.0 / +46.7     daf22b4  pass
``make pnr-agt_cellbuf_audit``            63,502 / 0       +816.4 / +1,566.0    +17.4 / +21.2     daf22b4  pass
``make pnr-agt_pace_shaper``              54,043 / 0       +184.5 / +621.5      +43.3 / +34.4     daf22b4  pass
``make pnr-agt_csr_stats``                78,016 / 0       +66.9 / +527.3       +17.2 / +19.9     daf22b4  pass
``make pnr-agt_tiers``, attempt 1         not reached      +81.2 / not reached  not reached       b3b3e10  stopped
``make pnr-agt_cellbuf_bank``, attempt 1  not recorded     not recorded /       not reached       89ce967  stopped
                                                           not reached
``make pnr-agt_rank``, attempt 1          105,483 / 13     +186.4 / +1,018.8    +12.8 / +9.1      73de44b  fail
``make pnr-agt_rank``, attempt 2          105,078 / 13     +184.9 / +1,020.5    +23.7 / +19.3     1d4fabb  fail
``make pnr-agt_cellbuf_bank``, attempt 2  90,459 / 8       +882.7 / +1,266.4    +13.5 / -33.2     26c43ba  fail
``make pnr-agt_cellbuf_bank``, margins    not reached      not reached          not reached       6e413e0  stopped
``make pnr-agt_rank``, attempt 3          105,080 / 13     +202.3 / +1,026.0    +20.0 / +18.2     df21fab  pass
``make pnr-agt_cellbuf_bank``, attempt 3  89,104 / 8       +796.5 / +1,278.2    +61.8 / +29.4     3db754a  pass
``make pnr-agt_tiers``, padded            50,311 placed    +21.4 / not reached  not reached       984966a  stopped
``make pnr-agt_csr_regs``                 42,382 / 0       +58.2 / +532.3       +27.5 / +21.0     75d3605  pass
``make pnr-agt_egress``                   59,667 / 0       +265.4 / +665.2      +54.9 / +28.7     75d3605  pass
``make pnr-agt_cellbuf_audit``            63,531 / 0       +635.9 / +1,310.7    +14.4 / +18.2     75d3605  pass
``make pnr-agt_admit``                    66,253 / 1       +24.8 / +581.3       +63.1 / +27.5     75d3605  pass
``make pnr-agt_rank``, attempt 4          109,323 / 13     +132.2 / +991.8      +13.8 / +19.0     75d3605  pass
``make pnr-agt_pifo``, attempt 3          95,346 / 0       +571.9 / +1,214.6    +59.4 / +39.1     75d3605  pass
``make pnr-agt_tiers``, attempt 2         156,128 / 10     +17.5 / +931.7       +15.3 / +17.2     75d3605  pass
``make pnr-agt_egress``                   58,276 / 0       +152.7 / +610.8      +53.2 / +27.9     badb793  pass
========================================= ================ ==================== ================= ======== ======

The RTL of each passing target is the same at the final commit as at the
commit of its last run. agt_admit, agt_csr_regs, agt_egress,
agt_cellbuf_audit, agt_rank and agt_pifo, whose RTL changed by the last rows
of the table below, were laid out again on 75d3605, and agt_egress again on
badb793 after 49fd1f1. The RTL of each at that commit is that of the final
commit. Every RTL change after
a49dee9, the earliest commit of a passing run, is listed below (``git log --
rtl/``) with the layout targets whose design contains the changed modules.

========= ========================================== ========================== ================================
Commit    Change                                     Files                      Layout targets
========= ========================================== ========================== ================================
0ae7faf   start tag weight taken as in force at the  ``agt_rank.sv``,           agt_rank
          decision                                   ``agt_rank_vtime.sv``,
                                                     ``agt_rank_weights.sv``
d72147e   one-row assertions in the RAM macro        ``agt_ram_1p_macro.sv``,   every target with macros
          wrappers, inside ``ifndef SYNTHESIS``      ``agt_ram_1r1w_macro.sv``
1e79bb9   write clock inverter cell per macro        ``agt_ram_1r1w_macro.sv``, every target with register-file
                                                     ``agt_clk_inv.sv``         macros
ec8d102   head group marked by a parameter           ``agt_pifo.sv``,           agt_pifo
                                                     ``agt_pifo_group.sv``
d0be405   tier node scrubber read dropped under an   ``agt_tiers_node.sv``      agt_tiers
          append
3136760   start tags from ``V`` of the time cycle,   ``rtl/agt.f``,             agt_rank. ``rtl/agt.f`` is read
          a 128-cycle history in the new             ``agt_rank.sv``,           by every target, but only
          ``agt_rank_vhist``                         ``agt_rank_pkg.sv``,       agt_rank instantiates the added
                                                     ``agt_rank_vhist.sv``,     module.
                                                     ``agt_rank_vtime.sv``
a9c212c   a comment and an assertion name in the     ``agt_rank_vhist.sv``      agt_rank
          history, no logic change
6c2c215   requests held in the flow schedule write   ``agt_rank.sv``            agt_rank
          cycle of a configuration write
ae599ec   class change assertions, inside            ``agt_rank.sv``            agt_rank
          ``ifndef SYNTHESIS``
175da96   start tag at ``F_prev`` only under a tag   ``agt_rank.sv``            agt_rank
          program
6de2efa   waiting set entries of equal keys ordered  ``agt_tiers_wait.sv``      agt_tiers
          by age
6294e7c   history RAM written under the reset net    ``agt_rank_vhist.sv``      agt_rank
          instead of a constant write enable
2d58b6c   queue head held on a key equal to that of  ``agt_tiers_wait.sv``      agt_tiers
          the latest waiting list
f969042   order stamp of waiting lists in place of   ``agt_tiers.sv``,          agt_tiers
          the queue head hold                        ``agt_tiers_wait.sv``,
                                                     ``agt_tiers_pushq.sv``,
                                                     ``agt_tiers_pkg.sv``
9de6245   source hold only for classes with LOSSLESS ``agt_admit_acct.sv``      agt_admit
          and ENABLE set
3cd869c   XOFF released at zero shared occupancy     ``agt_admit_acct.sv``      agt_admit
c7537d8   CONST_VALUE with bit 31 set refused        ``agt_csr_regs.sv``        agt_csr_regs
4f49011   write offered in reset not stored, in the  ``agt_ram_1p.sv``,         agt_cellbuf_audit (its 1,024-bit
          behavioural models and the 1P tiling at    ``agt_ram_1r1w.sv``,       array uses the 1R1W model)
          read latency 1                             ``agt_ram_1p_macro.sv``
4dbb0b7   lead of 20 beats, start tag queues of 20   ``agt_pkg.sv``             agt_egress, agt_rank
188476d   group stage registers reset                ``agt_pifo_group.sv``      agt_pifo
49fd1f1   release FIFO room needed at a packet's     ``agt_egress.sv``,         agt_egress
          first beat instead of its last             ``agt_egress_fetch.sv``
d1a624e   a halt assertion moved into the fetch,     ``agt_egress.sv``,         agt_egress
          and its unused port removed                ``agt_egress_fetch.sv``
========= ========================================== ========================== ================================

The passing runs on a49dee9 and abe9e35 are of targets without macros.
Every other passing run is on 1e79bb9 or later, and agt_pifo passes on
75d3605 (attempt 3) and on ec8d102 (attempt 2). agt_rank passes on 75d3605 (attempt 4) and on df21fab
(attempt 3), agt_cellbuf_bank on 3db754a (attempt 3) and agt_tiers on
75d3605 (attempt 2). No change after 89ce967, the
commit of the first agt_cellbuf_bank attempt, touches agt_cellbuf_bank, so
every attempt of that target is of its final RTL. The agt_rank RTL of
attempt 2 on 1d4fabb is that of attempt 3, attempt 1 on 73de44b predates
6294e7c, and only attempt 4 follows 4dbb0b7. The agt_tiers attempt 1 on
b3b3e10 predates 6de2efa, 2d58b6c and f969042. The padded run on 984966a, of
the final agt_tiers RTL, was stopped in detailed routing at 6,672
violations after two iterations, with a router peak of 19.99 GB, and
attempt 2 on 75d3605 ran the same configuration to the end (below).

The ``make pnr-agt_cellbuf_links`` run on abe9e35 failed on 4 slew violations
of up to 480 ps, on the one mapped write clock inverter that clock tree
synthesis had copied per macro. The inverter cell of each macro (section
4.1) removed them.

``make pnr-agt_pifo`` (``ENTRIES=32``, attempt 1, abe9e35) routed every net.
The router violations fell from 9,520 to 1,438, 854, 17, 3, 3 and 0 over
seven iterations, in about 60 minutes of detailed routing on 5 threads. The
run fails the check on 90 slew violations of up to 680 ps against the
320 ps limit. All of them are on A2 pins of AO21 cells in group 0, fed by one
net that an AO21x1 cell drives into about 43 loads, and ``repair_design``
repaired no net after placement or after global routing. An earlier run of
the unit, before this release, stopped in its first detailed routing pass
with 2,345 violations at 30% of the pass. Where those lay was not read from
a route report, and attempt 1 no longer shows them.

Attempt 2 of agt_pifo (ec8d102) passes. The 90 slew violations of attempt 1
were on the select of the shift into the first entry of group 0. agt_pifo
tied that group's head input high through a port, and synthesis keeps the
groups as modules, so the constant was not folded and the mux stayed in the
netlist with a constant select, which the layout resizer did not repair. A
slew margin of 30% and a fanout limit of 16, tried on the placement of the
unchanged RTL, left all 90. The head group is now marked by a parameter, so
synthesis removes that mux (Agouti-TM Design Review, row R28), and the
256-entry ``make synth UNIT=agt_pifo`` still meets 400 MHz (+698.4 ps as
mapped). Attempt 2 ran alone on 8 threads in 53 minutes with a peak of
13.4 GB, and detailed routing went from 10,270 violations to 0 in six
iterations.

Attempt 3 of agt_pifo (75d3605, the final RTL, after the reset of the group
stage registers of 188476d) ran alone on 8 threads in 44 minutes with the
same settings and passes. Synthesis gives 31,533 cells, and the floorplan,
placement, clock tree synthesis and global routing took 11 minutes. Detailed
routing went from 10,443 violations to 0 in five iterations in 25 minutes,
with a router peak of 13.7 GB. The worst setup path at WC runs from the port
``i_push`` to a group's ``o_le`` register, +571.9 ps, and no net breaks a
slew or capacitance limit. ``make gate UNIT=agt_pifo`` and ``make gate-top
UNIT=agt_pifo`` pass on the netlist of this run (section 8.2).

The run of agt_egress on badb793 follows 49fd1f1, which makes a packet's
first beat wait for release FIFO room instead of its last beat. It ran on 6
threads in 30 minutes beside the full-size synthesis, with a router peak of
8.6 GB, and detailed routing went from 3,713 violations to 0 in three
iterations. The worst setup path at WC runs from ``i_pop_ev`` to
``o_budget_ok``, +152.7 ps. ``make gate UNIT=agt_egress``
and ``make gate-top UNIT=agt_egress`` pass on its netlist (section 8.2).

``make pnr-agt_flowq`` and ``make pnr-agt_egress`` ran side by side on 4
threads each, in 50 and 57 minutes, with peaks of 7.3 and 8.2 GB, and
``make pnr-agt_cellbuf_freelist`` in 15 minutes with a peak of 3.5 GB.
``make pnr-agt_csr_regs`` and ``make pnr-agt_pace_event`` ran side by side on
4 threads each, in 65 and 63 minutes, with peaks of 6.7 and 6.8 GB. Detailed
routing took them from 4,218 and 2,578 violations to 0 in five iterations.
The worst setup path of agt_csr_regs at WC, +16.2 ps, runs from its request
port to ``o_flush_start`` within the 1,000 ps that the port delays leave an
input-to-output path (section 5). ``make pnr-agt_pace_wheel`` took 89
minutes on 4 threads with a peak of 12.6 GB, and detailed routing went from
5,580 violations to 0 in seven iterations.

``make pnr-agt_cellbuf_bank``, started beside agt_pace_wheel with both
targets under 30,000 cells as synthesized, was stopped in its first detailed
routing iteration at 1,008 violations. Its router held 13.1 GB and was still
growing, and 0.2 GB of the machine's 24 GB was left. That run is not an
attempt at the layout, and the target must run alone.

``make pnr-agt_admit`` and ``make pnr-agt_ingress`` ran side by side on 4
threads each, in 81 and 107 minutes, with peaks of 8.7 and 11.0 GB.
Detailed routing took them from 6,487 and 6,828 violations to 0 in six and
seven iterations. The worst setup path of each at WC starts at an input port
(``i_class_cfg`` into the admission accounts, ``i_fatal`` into the staging
RAM write registers). The netlists of both runs equal the c3b8998 netlists
of the simulation runs (section 8) apart from the source paths in their
attributes. How they were compared is not recorded, and no make target
compares netlists. ``make gate`` passes on both.
``make pnr-agt_cellbuf_audit`` ran beside agt_ingress on 4 threads, in 58
minutes with a peak of 8.8 GB, and detailed routing went from 4,597
violations to 0 in four iterations. ``make pnr-agt_pace_shaper`` ran on 8
threads, with a ``make gate-top`` run beside it in synthesis and placement,
in 31 minutes with a peak of 8.2 GB. Detailed routing went from 5,065
violations to 0 in five iterations. Its worst setup path at WC runs from
the port ``i_pop_ev`` to ``o_class_max_near``, within the 1,000 ps that the
port delays leave an input-to-output path (section 5).
``make pnr-agt_csr_stats`` ran alone on 8 threads in 43 minutes with a peak
of 11.9 GB. Detailed routing went from 9,295 violations to 0 in seven
iterations. Its worst setup path at WC runs from the port ``i_rd_counter``
to ``o_cnt_value``, also an input-to-output path.

``make pnr-agt_tiers`` (attempt 1, b3b3e10, before the waiting set changes
of 6de2efa and 2d58b6c) ran alone on 8 threads with the common floorplan. The setup figure
in its row is the WC slack after global routing. Synthesis (46,235 cells,
10 macros), placement, clock tree synthesis and global routing took
43 minutes, and global routing had no overflow on any layer. Detailed routing
left 27,564 violations after its first iteration, then 7,374 and 6,837, at
about 25 minutes an iteration with a peak of 19.9 GB, and the run was stopped
in the fourth iteration after 87 minutes, to free the machine for the
full-size synthesis and the CI run. After the second iteration 4,305 of the
7,374 violations were end-of-line keep-out faults on M2, 947 end-of-line
faults on M2 and 473 shorts on M2, so pin access dominated. A read of the
placement (``3_place.odb``) found the cells packed at a local density of
about 0.5 over two thirds of the free core, holding 91% of the pins, with a
third of the adjacent cell pairs abutting and the AND-OR cells of the tier
register files carrying half of all pins. The next attempt pads every cell
by one site on each side in global and detailed placement (section 1),
which raises the uniform density from 0.40 to 0.48 within the same die.

``make pnr-agt_tiers`` attempt 2 (75d3605, whose agt_tiers RTL is that of
f969042 and of the final commit) ran with that padding alone on 8 threads
and passes, in 77 minutes. Synthesis gives 50,661 cells and 10 macros, and
synthesis to global routing took 24 minutes. Detailed routing went from
25,759 violations to 6,672, 5,718, 196, 6, 4, 4 and 0 in eight iterations in
43 minutes, with a router peak of 21.1 GB, so the target must run alone on
the 24 GB machine. The worst setup path at WC, +17.5 ps, runs between two
entries of the waiting set (``u_wait/entry_r``), as in the full-size
synthesis, and no net breaks a slew or capacitance limit. ``make gate
UNIT=agt_tiers`` and ``make gate-top UNIT=agt_tiers`` pass on the netlist of
this run (section 8.2).

``make pnr-agt_cellbuf_bank`` (attempt 1, 89ce967, whose agt_cellbuf_bank
RTL is that of the final commit) ran with the macros placed by
``syn/cellbuf_bank_macros.tcl`` in two blocks that face 40 um channels
(section 1), on 6 threads beside the full-size synthesis. Floorplan,
placement, clock tree synthesis and global routing took 32 minutes. Detailed
routing left 5,358 violations after its first iteration and was at 617, with
90% of the second iteration done and a router peak of 13.4 GB, when the run
was stopped at the end of the working time. It is the first run of this
target that reached detailed routing alone with a floorplan of its own, and
it has no result. The instance count and the setup slack after global
routing were not recorded.

``make pnr-agt_cellbuf_bank`` attempt 2 (26c43ba) ran on 8 threads in
36 minutes, beside the full-size synthesis, and the memory in use on the
machine peaked at 18.3 GB. Detailed routing went from 5,358 violations to 0
in five iterations. The run fails the check on hold at BC and on slew, with
no capacitance violation. The worst hold path, -33.2 ps, runs from a write
data register of the wrapper to a write data pin of a ``fakeram7_256x256``
macro, whose clock arrives 42.5 ps later than that of the register. The 10
slew violations lie in the skid FIFO (``u_skid``), the worst at 354.5 ps
against the 320 ps limit.

``make pnr-agt_cellbuf_bank`` attempt 3 ran on 6e413e0 with
``HOLD_SLACK_MARGIN`` 50 and ``SLEW_MARGIN`` 20 set for this design in
``syn/config.mk`` (bbead9d, reverted by 3a63e4e). It stopped in clock tree
synthesis with the error RSZ-0060 (maximum buffer count reached) after
4,121 hold buffers had been inserted, and it has no result. The final
configuration holds neither margin.

``make pnr-agt_rank`` attempt 1 (73de44b) ran alone on 8 threads in
41 minutes, and the memory in use on the machine peaked at 15.0 GB.
Detailed routing went from 9,247 violations to 0 in seven iterations. The
run fails the check on 353 slew violations, with no capacitance violation,
all of them inside the tiling of the virtual time history RAM
(``u_vhist/u_hist_ram``). ``agt_rank_vhist`` tied the write enable of its
wrapper to 1'b1 through a port, and synthesis keeps the wrapper as a
module, so the constant was not folded. In the routed netlist a tie-high
cell drives one INVx2 cell, whose output net (``_0469_``) reaches the A1 or
A2 pins of 263 AO21 hold muxes of the wrapper's write registers. These pins
have slews of up to 1,890 ps against the 320 ps limit, and with the
inverter output they make 264 of the violations. The other 89 are the A
pins of AND2 cells on a second tie-high net of the same wrapper, at up to
425 ps. Since 6294e7c the history is written under the reset net instead
of a constant (Agouti-TM Design Review, row R34).

``make pnr-agt_rank`` attempt 2 (1d4fabb) ran on 8 threads in 36 minutes,
beside the full-size timing report, and the memory in use on the machine
peaked at 20.9 GB. Detailed routing went from 9,082 violations to 0 in
seven iterations. No violation remains in the history RAM. The run fails
the check on 43 slew violations of up to 342.7 ps against the 320 ps limit,
with no capacitance violation. All of them lie on one net, which an INVx11
cell drives into the C pins of 38 OA211 gates and the A pins of five
placement buffers. ``make gate UNIT=agt_rank`` and ``make gate-top
UNIT=agt_rank`` passed on the netlist of this run.

``make pnr-agt_rank`` attempt 4 (75d3605, the final RTL, after the start tag
queues grew to 20 entries) ran alone on 8 threads in 42 minutes with the
settings of attempt 3. Synthesis gives 39,814 cells, and the floorplan,
placement, clock tree synthesis and global routing took 11 minutes.
Detailed routing went from 9,500 violations to 0 in five iterations in 22
minutes, with a router peak of 15.4 GB. The worst setup path at WC runs from
the port ``i_class_cfg`` to a tag memory write data register, +132.2 ps, and
no net breaks a slew or capacitance limit. ``make gate UNIT=agt_rank`` and
``make gate-top UNIT=agt_rank`` pass on the netlist of this run
(section 8.2).

The logic of the split parents and the 1,440-bit class table bus from
``agt_csr_regs`` are in no layout target (section 2.1).

Netlist simulation
==================

Two targets simulate the netlist of a unit as synthesized
(``1_2_yosys.v`` of its ``make synth`` or ``make pnr`` run). ``GATE_NET``
points them to another netlist.

* ``make gate UNIT=<unit>`` runs the unit alone in Icarus with the platform
  cell models, so every flop and macro word starts at X. Reset is asserted
  for 16 cycles with every input at zero, and the testbench
  (``dv/gate/tb_gate_<unit>.sv``) then checks that each of its control
  outputs is 0 or 1 in every cycle of a window after reset. A unit with an
  initialization sweep must also raise ``o_init_done`` within the window.
* ``make gate-top UNIT=<unit> TEST=<test>`` runs one test of the top-level
  list in Verilator with that unit replaced by its netlist, at the test's
  size and cycle limit and with all of its checks. The RTL of the modules the
  netlist defines, and every cover file bound into one of them, are left
  out, so that the netlist of a split submodule builds too. A unit with
  ``make pnr`` parameters runs only in the reduced build, and the build
  fails if a netlist port is missing. ``TEST_SIZE=reduced`` runs a test of
  the default build in the reduced one. The test selection of the top-level
  testbench has no reduced smoke test, so smoke is run this way on a reduced
  netlist.

The platform flop models are tables of user-defined primitives. Verilator
5.052 compiles them but writes the flop state with blocking assignments.
With them the agt_egress netlist failed the top-level smoke test on a packet
that never left, and a build of the egress unit testbench with the netlist in
place of the RTL, made by hand, failed at cycle 14. Verilator builds
therefore use ``dv/gate/asap7_seq_cells.sv``, which models
``DFFHQx4_ASAP7_75t_R``, the only sequential cell in the netlists that
``make gate-top`` has run, as its Liberty view states it (``next_state`` D on the rising
edge of CLK, Q equal to the state). With it the same hand-made unit build
passed its four seeds. Icarus keeps the platform models, because the reset
check relies on their X behaviour.

Reset from X
------------

The outputs that each testbench checks are listed below. Ready inputs are
held high. The inputs named in the last column change after reset, and every
other input stays at zero.

============== ======== ===================================================== ============================
Unit           Window   Control outputs checked                               Inputs driven after reset
============== ======== ===================================================== ============================
agt_egress     64       every valid and ready, ``o_budget_ok``,               none
                        ``o_budget_near``, ``o_mac_tlast``
agt_admit      2,048    ``o_init_done``, ``o_adm_rsp_valid``, ``o_adm_hold``, ``i_init_done`` at cycle 64
                        ``o_src_xoff``, ``o_xoff_ev``, ``o_rel_ready``,
                        ``o_cfg_ack``, ``o_occ``
agt_rank       2,048    ``o_init_done``, ``o_req_ready``, ``o_app_valid``,    none
                        ``o_cfg_ack``, ``o_weight_rd_value`` (list 0)
agt_tiers      2,048    ``o_init_done``, every valid and ready, the error     none
                        and injection flags, the flags of the capture
agt_pifo       256      ``o_push_ready``, ``o_pop_valid``, ``o_slot_end``,    none
                        ``o_count``
agt_flowq      2,048    ``o_init_done``, every valid and ready,               none
                        ``o_flush_done``, ``o_flush_query_flow``, the error
                        and injection flags, the flags of both captures
agt_cellbuf    2,048    ``o_init_done``, every valid and ready,               none
                        ``o_link_rd_uncorr``, the error and injection flags,
                        the flags of both captures and of the audit,
                        ``o_wr_done_seq``, ``o_free_count``, the audit counts
agt_pace       8,192    ``o_init_done``, every valid and ready,               none
                        ``o_cfg_ack``, the bucket flags of every class and
                        of the port, the error and injection flags, the
                        flags of both captures
agt_csr        2,048    ``o_apb_pready``, ``o_apb_pslverr``, ``o_irq``,       ``i_init_done`` (all six) at
                        ``o_init_done``, ``o_fatal``, ``o_cfg_valid``,        cycle 64
                        ``o_flush_valid``, ``o_weight_wr_valid``,
                        ``o_ecc_inject``, the tables (``o_class_cfg``,
                        ``o_mtu``, ``o_flow_count``, ``o_shared_cells``,
                        ``o_port_cfg``), ``o_now``
agt_ingress    256      ``o_src_tready``, every valid, ``o_alloc_take``,      ``i_src_tvalid`` of every
                        ``o_flush_busy``                                      source at cycle 16,
                                                                              ``i_init_done`` at cycle 64
============== ======== ===================================================== ============================

The window counts cycles after reset and covers the longest initialization
sweep at the ``make pnr`` size (``WHEEL_SLOTS`` in agt_pace, ``FLOWS`` or
``CELLS`` elsewhere). In agt_admit the late ``i_init_done`` shows both states
of the XOFF override. In agt_ingress ``o_src_tready`` is formed from
``i_src_tvalid`` in the same cycle, so the four sources offer beats of zeros
from cycle 16. TREADY is then seen low before ``i_init_done`` and granting
after it, until the staging is full and the write stage waits for a verdict
that never comes.

An earlier agt_cellbuf netlist failed on ``o_link_rd_uncorr`` alone, which
stayed unknown while ``o_link_rd_valid`` was low, because the flag register
had no reset. The register is now reset.

Netlist runs
------------

The ``make gate UNIT=<unit>`` runs of this release are listed below. Every
netlist was written at the unit's ``make pnr`` parameters on the commit
given, by ``make synth`` or by the synthesis step of a ``make pnr`` run. The
agt_admit, agt_rank, agt_tiers and agt_pifo netlists are those of their
``make pnr`` runs on 75d3605, and the agt_egress netlist that of its
``make pnr`` run on badb793. The control bits column gives the
number of bits of the outputs of section 8.1 that the testbench checks.

============= ========================== ============ ======== ======
Unit          Parameters                 Control bits Commit   Result
============= ========================== ============ ======== ======
agt_ingress   ``FLOWS=1024 CELLS=1024``  25           c3b8998  pass
agt_admit     ``FLOWS=1024 CELLS=1024``  340          75d3605  pass
agt_cellbuf   ``CELLS=1024``             75           75d3605  pass
agt_flowq     ``FLOWS=1024 CELLS=1024``  31           c3b8998  pass
agt_rank      ``FLOWS=1024 TIERS=4``     28           75d3605  pass
agt_tiers     ``FLOWS=1024 TIERS=4``     19           75d3605  pass
agt_pifo      ``ENTRIES=32``             9            75d3605  pass
agt_pace      ``FLOWS=1024``             46           c3b8998  pass
agt_egress    none                       11           badb793  pass
agt_csr       ``FLOWS=1024 CELLS=1024``  1,639        75d3605  pass
              ``TIERS=4``
============= ========================== ============ ======== ======

``make gate-top`` was run in this release on the netlist of every unit. The
netlist of agt_flowq is taken from its ``make pnr`` run with ``GATE_NET``,
that of agt_egress from its ``make pnr`` run on badb793, those of agt_admit,
agt_rank, agt_tiers, agt_pifo, agt_csr_regs and agt_cellbuf_audit from their
``make pnr`` runs on 75d3605 (the last two in place of the whole agt_csr and
agt_cellbuf), and the others are those of
the ``make gate`` table above. The reduced netlists ran ``make gate-top
UNIT=<unit> TEST=smoke TEST_SIZE=reduced`` and ``TEST=random_reduced
SEED=5``, and the agt_egress netlist ``TEST=smoke`` and
``TEST=throughput_mixed``. Every run passed with no scoreboard or assertion
error.

================= ======== =========================== =====================================
Unit              Commit   Smoke                       Traffic test
================= ======== =========================== =====================================
agt_flowq         c3b8998  3,206 checks, cycle 7,068   ``random_reduced`` seed 5: 229,444
                                                       checks, cycle 120,277
agt_pifo          75d3605  3,206 checks, cycle 7,068   ``random_reduced`` seed 5: 226,193
                                                       checks, cycle 98,542
agt_egress        badb793  7,302 checks, cycle 19,356  ``throughput_mixed``: 314,619 checks,
                                                       100.005% of line rate
agt_ingress       c3b8998  3,206 checks, cycle 7,068   ``random_reduced`` seed 5: 229,444
                                                       checks, cycle 120,277
agt_admit         75d3605  3,206 checks, cycle 7,068   ``random_reduced`` seed 5: 226,193
                                                       checks, cycle 98,542
agt_cellbuf_audit 75d3605  3,206 checks, cycle 7,068   ``random_reduced`` seed 5: 226,193
                                                       checks, cycle 98,542
agt_rank          75d3605  3,206 checks, cycle 7,068   ``random_reduced`` seed 5: 226,193
                                                       checks, cycle 98,542
agt_tiers         75d3605  3,206 checks, cycle 7,068   ``random_reduced`` seed 5: 226,193
                                                       checks, cycle 98,542
agt_pace          c3b8998  3,206 checks, cycle 7,068   ``random_reduced`` seed 5: 229,444
                                                       checks, cycle 120,277
agt_csr_regs      75d3605  3,206 checks, cycle 7,068   ``random_reduced`` seed 5: 226,193
                                                       checks, cycle 98,542
================= ======== =========================== =====================================

Each traffic run, and the agt_egress smoke run, ends at the same cycle with
the same check count as the RTL run of the same test and seed in a
``.ci/run``, that of cdbe4cf for the rows with 229,444 checks and that of
f0ac138 for the others. The netlist runs on 75d3605 used the testbench of
that commit. Smoke at the reduced size is not in that suite, and every
reduced netlist ends it at the same cycle with the same count.

The checks can fail on a netlist. A copy of the agt_csr netlist whose
``o_fatal`` flop lost its reset gate (an OA21 gate replaced by an OR2 gate)
failed ``make gate UNIT=agt_csr``, with ``o_fatal`` unknown in every cycle of
the window. On earlier netlists, two copies of agt_egress, each with one cell
changed, failed smoke (``make gate-top UNIT=agt_egress TEST=smoke
GATE_NET=<copy> GATE_NAME=<name>``). In the first, the AO21 gate that drives
``o_mac_tdata[2]`` was replaced by an OA21 gate, and the scoreboard reported
a data mismatch in beat 1 of a 65-byte packet before the cycle watchdog ended
the run. In the second, the AND2 gate that forms ``o_mac_tlast`` from the
output FIFO's valid flag was replaced by an OR2 gate, and a 65-byte packet
ended after 64 bytes. A copy of the PIFO netlist whose ``o_slot_end`` flop
lost its reset gate (one AND2 replaced by a buffer) failed ``make gate
UNIT=agt_pifo``, with ``o_slot_end`` and ``o_pop_valid`` unknown from the
first cycle after reset and ``o_count`` from the second. Every copy is a
deliberate test bug, made in the build folder and not committed.
