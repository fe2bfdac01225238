rtl/pkg/agt_pkg.sv
rtl/prim/agt_secded_pkg.sv
rtl/prim/agt_ram_pkg.sv
rtl/prim/agt_ram_1p.sv
rtl/prim/agt_ram_1r1w.sv
rtl/prim/agt_fifo.sv
rtl/prim/agt_secded_enc.sv
rtl/prim/agt_secded_dec.sv
rtl/prim/agt_secded_inject.sv
rtl/cellbuf/agt_cellbuf_bank.sv
rtl/cellbuf/agt_cellbuf_data.sv
rtl/cellbuf/agt_cellbuf_freelist.sv
rtl/cellbuf/agt_cellbuf_links.sv
rtl/cellbuf/agt_cellbuf_walker.sv
rtl/cellbuf/agt_cellbuf_audit.sv
rtl/cellbuf/agt_cellbuf.sv
dv/unit/cellbuf/tb_cellbuf.sv
dv/cover/agt_cellbuf_cover.sv
