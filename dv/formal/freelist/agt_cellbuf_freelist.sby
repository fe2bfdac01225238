# =============================================================================
# agt_cellbuf_freelist.sby : free list proofs and covers
# =============================================================================

[tasks]
prove
refill
cover
bmc

[options]
prove: mode prove
prove: depth 1
refill: mode prove
refill: depth 1
cover: mode cover
cover: depth 21
bmc: mode bmc
bmc: depth 22

[engines]
prove: smtbmc bitwuzla
refill: smtbmc bitwuzla
cover: smtbmc yices
bmc: smtbmc yices

[script]
# At 16 cells the prefetch holds every cell, so its room limit never stops a
# list read. The refill task proves that limit with fewer cells than entries.
refill: read_slang -D FORMAL agt_pkg.sv agt_secded_pkg.sv agt_secded_enc.sv agt_secded_dec.sv agt_secded_inject.sv agt_ram_1r1w.sv agt_fifo.sv agt_cellbuf_freelist.sv agt_cellbuf_freelist_fv.sv --top agt_cellbuf_freelist_fv -G CELLS=8 -G PF_DEPTH=4
prove: read_slang -D FORMAL agt_pkg.sv agt_secded_pkg.sv agt_secded_enc.sv agt_secded_dec.sv agt_secded_inject.sv agt_ram_1r1w.sv agt_fifo.sv agt_cellbuf_freelist.sv agt_cellbuf_freelist_fv.sv --top agt_cellbuf_freelist_fv
cover: read_slang -D FORMAL agt_pkg.sv agt_secded_pkg.sv agt_secded_enc.sv agt_secded_dec.sv agt_secded_inject.sv agt_ram_1r1w.sv agt_fifo.sv agt_cellbuf_freelist.sv agt_cellbuf_freelist_fv.sv --top agt_cellbuf_freelist_fv
bmc: read_slang -D FORMAL agt_pkg.sv agt_secded_pkg.sv agt_secded_enc.sv agt_secded_dec.sv agt_secded_inject.sv agt_ram_1r1w.sv agt_fifo.sv agt_cellbuf_freelist.sv agt_cellbuf_freelist_fv.sv --top agt_cellbuf_freelist_fv
prep -top agt_cellbuf_freelist_fv

[files]
rtl/pkg/agt_pkg.sv
rtl/prim/agt_secded_pkg.sv
rtl/prim/agt_secded_enc.sv
rtl/prim/agt_secded_dec.sv
rtl/prim/agt_secded_inject.sv
rtl/prim/agt_ram_1r1w.sv
rtl/prim/agt_fifo.sv
rtl/cellbuf/agt_cellbuf_freelist.sv
dv/formal/freelist/agt_cellbuf_freelist_fv.sv
