==================================
Agouti-TM Synthesis and Timing
==================================

.. sectnum::

Flow
====

The block is synthesized and laid out with the OpenROAD flow scripts on the
ASAP7 platform, at 400 MHz on the one clock ``i_clk``. One configuration
(``syn/config.mk``) and one constraint file (``syn/constraint.sdc``) serve
every unit and the top. The Makefile passes the design name, its parameters
and the source list (``rtl/agt.f`` plus the two macro tiling modules) to the
flow, so no per-unit copy exists.

Synthesis reads the RTL through slang with ``SYNTHESIS`` and
``AGT_ASAP7_MACROS`` defined. Yosys runs with ``-noabc`` in its generic
script, and the flow then maps the logic with ABC against the slow-corner
Liberty files at the 2,500 ps target.

The two targets are listed below. Every output goes to
``build/syn/<design>[_<parameters>]/``, and nothing there is committed.

====================================================== =====================================================
Target                                                 Runs
====================================================== =====================================================
``make synth``                                         full-size ``agt_top``, synthesis and static timing
``make synth UNIT=agt_pifo SYN_PARAMS="ENTRIES=32"``   one unit, with parameter overrides
``make pnr``                                           ``agt_top`` with ``FLOWS=1024 CELLS=1024 TIERS=4``
                                                       through the whole flow, then sign-off timing
====================================================== =====================================================

Each run writes ``summary.txt`` (cell and macro count, worst slack per corner,
the 20 worst setup endpoints), ``setup_paths_*.rpt`` and ``hold_paths_bc.rpt``
(the five worst paths in full), ``area.rpt`` and ``synth_stat.txt`` (Yosys
cell statistics). The target fails when the summary is not written.

``make pnr`` is run outside CI. The full-size instance is not laid out,
because its 256-entry PIFO alone would not route in the memory of the build
machines. The reduced instance has 32 PIFO entries.

Macro mapping
=============

Every memory sits behind ``agt_ram_1p`` or ``agt_ram_1r1w``. With
``AGT_ASAP7_MACROS`` defined, an array over 4,096 bits is tiled from ASAP7
macros in rows of depth and columns of width. Smaller arrays, and every array
in simulation, use the behavioral model. The tiling rule is given in the
table below.

============== ==================================== ==========================================
Wrapper        Array shape                          Macro
============== ==================================== ==========================================
agt_ram_1p     128 bits or wider, 256 words or more ``fakeram7_256x256``
agt_ram_1p     128 bits or wider, under 256 words   ``fakeram7_64x256``
agt_ram_1p     narrower, 2,048 words or more        ``fakeram7_2048x39``
agt_ram_1p     narrower, under 2,048 words          ``fakeram7_256x32``
agt_ram_1r1w   any                                  ``fakeregfile_128x64``
============== ==================================== ==========================================

The read data of a tiled array passes through a row multiplexer selected by
a row index registered with the read. All five macro types are listed in the
flow configuration. At the current sizes only two are used, as the table
below shows. It was read from the elaborated design.

=============================== ================ ===================== ===================== ======================
Array                           Depth x width    Macro                 Count, full size      Count, ``make pnr``
=============================== ================ ===================== ===================== ======================
cellbuf data (4 banks)          8192 x 512       fakeram7_256x256      4 x 64                4 x 8
cellbuf cell link               8192 x 19        fakeregfile_128x64    64                    8
cellbuf free list               8192 x 19        fakeregfile_128x64    64                    8
flowq packet info               8192 x 61        fakeregfile_128x64    64                    8
flowq packet next               8192 x 19        fakeregfile_128x64    64                    8
flowq flow record               16384 x 35       fakeregfile_128x64    128                   8
admit flow table                16384 x 5        fakeregfile_128x64    128                   8
rank flow tag                   16384 x 49       fakeregfile_128x64    128                   8
rank flow schedule              16384 x 8        fakeregfile_128x64    128                   8
pace flow time                  16384 x 45       fakeregfile_128x64    128                   8
pace flow interval              16384 x 24       fakeregfile_128x64    128                   8
pace wheel head                 16384 x 78       fakeregfile_128x64    256                   16
pace wheel node                 16384 x 20       fakeregfile_128x64    128                   8
pace wheel slot                 4096 x 36        fakeregfile_128x64    32                    32
tiers node                      16384 x 71       fakeregfile_128x64    256                   16
tiers queue                     256 x 43         fakeregfile_128x64    2                     flops
csr flow bytes                  16384 x 48       fakeregfile_128x64    128                   8
=============================== ================ ===================== ===================== ======================

The full-size instance holds 256 SRAM macros and 1,842 register-file macros,
and the reduced one 32 and 160. The widths at ``make pnr`` size are smaller
where they carry a flow or cell index. Note that the one-shape register file
is poorly filled by narrow tables (the admit flow table uses 5 of 64 bits in
128 macros).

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
========================= ========== ===================================================================

The constraint file sets ``clk_period`` by that name, because the flow reads
the ABC target period from it. It holds no false path, multicycle path or
other exception.

The flow configuration departs from the platform defaults in three places:

* ``ADDER_MAP_FILE`` is empty, so adders are left to ABC and not mapped onto
  the platform's full-adder cells.
* ``SYNTH_MEMORY_MAX_BITS`` is 8,192, because the ingress staging FIFOs are
  flop arrays of 8 x 609 bits by design. Arrays in the RAM wrappers never
  reach the guard, since those over 4,096 bits become macros.
* ``MACRO_PLACE_HALO`` is 2 x 2 um, and ``GDS_ALLOW_EMPTY`` accepts the macros,
  which have no layout.

Timing before placement
=======================

``make synth`` times the synthesized netlist in OpenSTA, with no wire load
and an ideal clock, at the slow (WC) and fast (BC) corners. Two setup figures
are given.

* **As mapped.** Every net is timed as synthesized. Before placement no net
  has a buffer tree, so a net to many macro pins (an address or enable to 128
  register files) is far slower than it will be.
* **Buffered.** Each net with 16 or more loads is given the load of one buffer
  (4 fF). This estimates the path with its buffer tree in place, but without
  the delay of the tree or of the wire.

The synchronous reset is one unbuffered net until placement, so paths from
``i_rst_n`` are excluded from both figures. This applies to the report only
and is not in the constraint file. Hold figures before clock tree synthesis
are given for completeness and are not a check.

Results
=======

The results are from the RTL as it stands, at the parameters shown (defaults
where none are given). Every figure below was produced by ``make synth`` with
the ``UNIT`` and ``SYN_PARAMS`` shown, and the slack is the worst setup slack
at the WC corner. Cell counts are standard cells after synthesis.

=============== ================ ========= ====== =========== =========== ===============================================
``UNIT``        ``SYN_PARAMS``   Cells     Macros As mapped   Buffered    Worst buffered path (start, end)
=============== ================ ========= ====== =========== =========== ===============================================
agt_admit                        19,148    128    -2,615.1    254.1       ``i_class_cfg`` to ``u_acct.o_occ`` register
agt_ingress                      132,168   0      387.9       387.9       ``i_cb_wr_done_seq`` to ``o_free_valid``
agt_csr                          82,408    128    -1,934.6    1,199.2     ``i_occ`` to ``u_apb.o_apb_prdata`` register
agt_rank                         42,488    256    -6,707.2    237.4       ``i_inv_weight`` to ``tag_span_r``
agt_egress                       21,665    0      1,107.1     1,107.1     ``i_refund`` to ``u_budget.refund_r``
agt_pifo        ENTRIES=32       27,971    0      1,009.3     1,009.3     ``i_push`` to ``g_grp[1].u_group.o_le``
=============== ================ ========= ====== =========== =========== ===============================================

Every unit measured meets 400 MHz once its high-fanout nets are buffered, and
no endpoint fails in that estimate, so every failure as mapped runs through a
net of 16 or more loads. The worst of them end at macro address pins, driven
by one net to every macro of a tiled array (128 or 256 register files). These
nets are buffered in placement, but the wire across a tiled array of that
size is not in either figure and is the first thing to check in the layout
run.

The following were not run: ``agt_pifo`` at 256 entries, ``agt_pace``,
``agt_cellbuf``, ``agt_flowq`` and ``agt_tiers`` (started, not finished when
this table was written), the full-size ``agt_top`` and ``make pnr``. No
sign-off figure (routed, both corners, setup and hold) exists yet.
