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
modules) to the flow, so no per-unit copy exists.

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
the 20 worst setup endpoints), ``setup_paths_*.rpt`` and ``hold_paths_bc.rpt``
(the five worst paths in full), ``area.rpt`` and ``synth_stat.txt`` (Yosys
cell statistics). ``make synth`` fails when the summary is not written.

Layout
======

The requirements allow a block past 40,000 cells to be laid out at reduced
sizes or unit by unit. The reduced top (``FLOWS=1024 CELLS=1024 TIERS=4``) is
far past that limit, because ``agt_ingress`` alone has 132,168 cells at every
size (its staging and merge do not depend on the flow or cell count). About
30,000 cells route in an hour on the build machines, and 60,000 take 18 GB.
``make pnr`` therefore lays out the units one by one, each at the parameters
that ``agt_top`` gives it at the reduced size. The table below gives them.

============== ================================== ==================================
Unit           Parameters                         ``make pnr`` target
============== ================================== ==================================
agt_egress     none                               ``make pnr-agt_egress``
agt_admit      ``FLOWS=1024 CELLS=1024``          ``make pnr-agt_admit``
agt_rank       ``FLOWS=1024 TIERS=4``             ``make pnr-agt_rank``
agt_tiers      ``FLOWS=1024 TIERS=4``             ``make pnr-agt_tiers``
agt_pifo       ``ENTRIES=32``                     ``make pnr-agt_pifo``
agt_flowq      ``FLOWS=1024 CELLS=1024``          ``make pnr-agt_flowq``
agt_cellbuf    ``CELLS=1024``                     ``make pnr-agt_cellbuf``
agt_pace       ``FLOWS=1024``                     ``make pnr-agt_pace``
agt_csr        ``FLOWS=1024 CELLS=1024 TIERS=4``  ``make pnr-agt_csr``
agt_ingress    ``FLOWS=1024 CELLS=1024``          ``make pnr-agt_ingress``
============== ================================== ==================================

After the flow, ``syn/report.tcl`` times the routed design with extracted
parasitics and a propagated clock at both corners, and ``syn/check_pnr.py``
reads the summary and the router metrics. A unit passes when every net is
routed, the router reports no DRC violation, and the worst setup and hold
slack at the WC and BC corners are zero or more. The check fails when a
figure is missing or does not parse.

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
counts were read from the elaborated top (``read_slang`` with
``AGT_ASAP7_MACROS``, then a count of macro cells). Widths at the reduced size
are smaller where a field holds a flow or cell index, so some arrays pack
further there.

=============================== ================ ==================================== ============ ==============
Array                           Depth x width    Tiling at full size                  Full size    ``make pnr``
=============================== ================ ==================================== ============ ==============
cellbuf data (4 banks)          8192 x 512       ``fakeram7_256x256``, 32 x 2         4 x 64       4 x 8
cellbuf cell link               8192 x 19        2 words per macro word               32           4
cellbuf free list               8192 x 19        2 words per macro word               32           4
flowq packet info               8192 x 61        one column                           64           8
flowq packet next               8192 x 19        2 words per macro word               32           2
flowq flow record               16384 x 35       one column                           128          4
admit flow table                16384 x 5        8 words per macro word               16           1
rank flow tag                   16384 x 49       one column                           128          8
rank flow schedule              16384 x 8        8 words per macro word               16           1
pace flow time                  16384 x 45       one column                           128          8
pace flow interval              16384 x 24       2 words per macro word               64           4
pace wheel head                 16384 x 78       64-bit column, 14-bit remainder      128 + 32     8 + 2
                                                 at 4 words per macro word
pace wheel node                 16384 x 20       2 words per macro word               64           2
pace wheel slot                 4096 x 36        one column                           32           16
tiers node                      16384 x 71       64-bit column, 7-bit remainder       128 + 16     8 + 1
                                                 at 8 words per macro word
tiers queue                     256 x 43         one column                           2            flops
csr flow bytes                  16384 x 48       one column                           128          8
**Total**                                                                             **1,426**    **121**
=============================== ================ ==================================== ============ ==============

The full-size instance holds 256 SRAM macros and 1,170 register-file macros,
against 256 and 1,842 before packing and splitting. The reduced one holds 32
and 89, against 32 and 160.

RAM wrapper timing
==================

A tiled array spreads one port over up to 256 macros, so the wrappers keep
every net of the port to a group of about 16 macro pins, and no net relies on
buffers inserted in placement. The read latency stays one cycle, as the
wrappers state and their users expect. The methods are given in the table
below.

===================== ================================================================================
Port                  Method
===================== ================================================================================
1R1W write            Address, data, lane and row enable are registered once per group of rows, each
                      copy loaded only by writes to its group. The macros are written one cycle after
                      the request, and a read of that address in the next cycle takes the registered
                      data, so the port behaves as the model does.
1R1W read             The row address reaches each group through its own AND gate with the group
                      select, and each row enable comes from a two-level decode.
1P (all)              Address, write data and write enable reach each group through an AND gate with
                      the group select. A write cannot be delayed on a single port without meeting
                      the next read.
Read data (both)      The row and lane selects are registered one-hot, one flop per row and lane,
                      and the data passes an AND-OR over the rows.
===================== ================================================================================

The read address itself is not registered inside the wrapper, because that
would add a cycle of read latency to every user. It is gated per group, so
its nets are short, but the path from the user's address logic through the
gate to the macro still runs in the cycle of the request.

The write registers have no reset. At the first clock edge after power-up they
may write one random word into one macro, which is no different from the
random contents of the array, and every user writes a word before it reads it.

``dv/unit/ram`` (``make unit-ram``) builds both wrappers with
``AGT_ASAP7_MACROS`` and simulation models of the five macros
(``dv/macros``), at eight shapes of the design, and compares every read with a
reference array. A third of the reads fall on the address written in the same
or the previous cycle.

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
* ``SYNTH_MEMORY_MAX_BITS`` is 8,192, because the ingress staging FIFOs
  (8 x 609 bits) are flops by design. Arrays in the RAM wrappers never reach
  the guard, since those over 4,096 bits become macros. The tiers list
  record data is held in packed register files, which infer no memory, and
  the largest array inferred in agt_tiers is its record control
  (256 x 5 bits).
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

Results
=======

The figures below are from the RTL of this revision unless stated, at the
default size, each measured by the make target given. The slack is the worst
setup slack at the WC corner before placement (section 6), and a cell count
is standard cells after synthesis. The buffered column is an estimate.

============= ========= ====== =========== ============= ==================================== ================================
Unit          Cells     Macros As mapped   Buffered      Worst path as mapped (start, end)    Target
                                           (estimate)
============= ========= ====== =========== ============= ==================================== ================================
agt_pifo      220,830   0      +693.2      +1,077.9      ``class_under_min_r`` to a group's   ``make synth UNIT=agt_pifo``
                                                         ``o_pop_before`` (phase A select)
agt_rank      36,690    144    +404.5      +404.5        ``i_inv_weight`` to ``tag_span_r``   ``make synth UNIT=agt_rank``
agt_admit     18,343    16     +280.2      +280.2        ``i_class_cfg`` to                   ``make synth UNIT=agt_admit``
                                                         ``u_acct.hdrm_src_r``
agt_flowq     24,181    224    +503.8      +927.0        record read data to the packet-next  ``make synth UNIT=agt_flowq``
                                                         read address
agt_cellbuf   128,388   324    +792.1      +792.1        bank 2 skid to ``o_wr_done_seq``     ``make synth UNIT=agt_cellbuf``
agt_pace      91,340    448    -329.8      -329.8        ``i_pop_ev`` to                      ``make synth UNIT=agt_pace``
                                                         ``o_class_max_near`` (port to port)
agt_csr       80,252    128    +1,174.1    +1,174.1      ``i_occ`` to the audit's             ``make synth UNIT=agt_csr``
                                                         ``charged_pair_r``
agt_tiers     288,542   146    +165.9      +166.1        ``i_pop`` to the waiting set         ``make synth UNIT=agt_tiers``
                                                         ``u_wait.entry_r`` (push-back)
============= ========= ====== =========== ============= ==================================== ================================

The 256-entry PIFO meets 400 MHz as mapped. Its five worst endpoints as mapped
are in phase A, and phase B (compare of the candidate, replace decision and
shift) has +1,077.9 ps or more in the buffered estimate, where its worst
endpoints are the ``o_pop`` outputs.
In agt_rank and agt_admit no path through a tiled array remains among the
worst, where the earlier wrapper, with one net from the port to every macro,
gave -6,707 ps and -2,615 ps as mapped. No endpoint of the three units fails
in either column.
agt_pace fails on 18 endpoints, all paths from the pop event input to the
class and port near flags. The shaper projects a pop's charge in the cycle
it arrives, so the path crosses the unit from input to output, and the unit
constraints leave it 1,000 ps (750 ps of input delay and 750 ps of output
delay). Its timing inside the top has not been run.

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
section 5), which also cuts the data read multiplexers from 680 bits wide
per list to 240. The register files hold 253,809 of the unit's cells. Their
reads and writes are one-hot AND-OR selects, because binary multiplexer
trees of the same register files gave 341,600 cells (376,406 for the unit,
+189.1 ps).

The runs below did not give figures in this revision, and the cause is given
for each.

============================ ======================================================================
Run                          Cause
============================ ======================================================================
``make synth UNIT=agt_pifo`` The flat synthesis spent 30 minutes in one ABC call on 224,000 gates
(flat, earlier RTL)          with 36% of a core on the shared build machine and was stopped. The
                             hierarchical run of this revision took 40 minutes (15 minutes of CPU).
full-size agt_top            Not run. Runs are made one at a time on the shared machine, and
                             agt_pifo took 40 minutes.
agt_ingress, agt_egress      Not rerun. The figures of the flat synthesis of the previous
                             revision are given: agt_ingress 132,168 cells, +387.9 ps, agt_egress
                             21,665 cells, +1,107.1 ps, both as mapped and buffered. The RTL of
                             agt_ingress is unchanged. agt_egress has since changed its beat
                             budget and gates TLAST with the output valid flag.
============================ ======================================================================

The layout runs of this revision are listed below. The first agt_egress run
stopped in clock tree synthesis with 3,462 endpoints failing hold by up to
206 ps and the hold repair at its buffer limit. Every failing path started at
an input port, whose delay was then measured from the ideal clock edge while
the capturing flop sat at the end of the new tree. With the port delays
referenced to a register clock pin (section 5), the same unit had no setup or
hold violation after clock tree synthesis.

=========================== ========= ========================================================================
Run                         Cells     Result
=========================== ========= ========================================================================
``make pnr-agt_egress``     22,055    Passes ``syn/check_pnr.py``: every net routed, no router violation,
                                      58,557 cells after layout. Worst setup slack +49.9 ps (WC) and
                                      +574.0 ps (BC), worst hold slack +53.4 ps (WC) and +32.5 ps (BC).
                                      The worst setup paths run from ``i_pop_ev`` to ``o_budget_ok`` and
                                      ``o_budget_near``. The run took 46 minutes in detailed routing on 3
                                      threads and peaked at 8.1 GB.
``make pnr-agt_tiers``       57,713    Did not finish. The run of the binary-multiplexer register files was
                                      stopped in global routing after about 2 hours on 2 threads, at
                                      1.3 GB peak memory, so no routed figure exists. After clock tree
                                      synthesis (314 hold buffers) the worst setup slack at WC was
                                      +18.3 ps, from ``i_pop`` to the push register, and the worst hold
                                      slack +0.1 ps.
other units                           Not run in this revision. agt_ingress (132,168 cells) and agt_csr
                                      (82,408 cells at full size in the previous revision) are past what the
                                      build machines can route.
=========================== ========= ========================================================================

``make gate UNIT=agt_egress`` simulates the synthesized agt_egress netlist in
Icarus with the platform cell models, from X, through 16 cycles of reset with
every input at zero. It passes: all ten control outputs are known in each of
the 64 cycles checked after reset. On the netlist of the previous revision
``o_mac_tlast`` stayed unknown, because it was read from the output FIFO
storage, which has no reset; it is now gated by the FIFO's valid flag. The
synthesized netlist has not been run in a top-level test.
