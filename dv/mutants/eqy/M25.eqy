# =============================================================================
# M25.eqy : cell data banks against the extra bank instance
# =============================================================================

# The RAM model is a black box on both sides, so its instances are matched by
# name and only their inputs are compared. The out-of-range bank index is an
# error in slang by default and is lowered to a warning for the gate. Nets of
# the extra bank alias those of bank 3, so they are hidden from matching.

[gold]
read_slang -D SYNTHESIS --top agt_cellbuf_data --blackboxed-module agt_ram_1p gold/rtl/pkg/agt_pkg.sv gold/rtl/prim/agt_fifo.sv gold/rtl/prim/agt_ram_1p.sv gold/rtl/cellbuf/agt_cellbuf_bank.sv gold/rtl/cellbuf/agt_cellbuf_data.sv
prep -top agt_cellbuf_data
memory_map
opt -full

[gate]
read_slang -D SYNTHESIS --top agt_cellbuf_data --blackboxed-module agt_ram_1p -Wno-error=index-oob rtl/pkg/agt_pkg.sv rtl/prim/agt_fifo.sv rtl/prim/agt_ram_1p.sv rtl/cellbuf/agt_cellbuf_bank.sv rtl/cellbuf/agt_cellbuf_data.sv
prep -top agt_cellbuf_data
rename -hide w:g_bank?4?.*
memory_map
opt -full

# Bits of one net share a partition, so the 512-bit data paths do not split
# into thousands of proofs.
[collect *]
join *

[strategy sat]
use sat
depth 5
