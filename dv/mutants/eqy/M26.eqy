# =============================================================================
# M26.eqy : cell data bank selects against the extra bank iteration
# =============================================================================

# The RAM model is a black box on both sides, so its instances are matched by
# name and only their inputs are compared. The writes to bank 4 are out of
# range and are dropped by the frontend.

[gold]
read_slang -D SYNTHESIS --top agt_cellbuf_data --blackboxed-module agt_ram_1p gold/rtl/pkg/agt_pkg.sv gold/rtl/prim/agt_fifo.sv gold/rtl/prim/agt_ram_1p.sv gold/rtl/cellbuf/agt_cellbuf_bank.sv gold/rtl/cellbuf/agt_cellbuf_data.sv
prep -top agt_cellbuf_data
memory_map
opt -full

[gate]
read_slang -D SYNTHESIS --top agt_cellbuf_data --blackboxed-module agt_ram_1p rtl/pkg/agt_pkg.sv rtl/prim/agt_fifo.sv rtl/prim/agt_ram_1p.sv rtl/cellbuf/agt_cellbuf_bank.sv rtl/cellbuf/agt_cellbuf_data.sv
prep -top agt_cellbuf_data
memory_map
opt -full

# Bits of one net share a partition, so the 512-bit data paths do not split
# into thousands of proofs.
[collect *]
join *

[strategy sat]
use sat
depth 5
