rtl/pkg/agt_pkg.sv
rtl/prim/agt_secded_pkg.sv
rtl/prim/agt_secded_enc.sv
rtl/prim/agt_secded_dec.sv
rtl/prim/agt_secded_inject.sv
rtl/prim/agt_ram_pkg.sv
rtl/prim/agt_ram_1r1w.sv
rtl/prim/agt_fifo.sv
rtl/cellbuf/agt_cellbuf_freelist.sv
dv/formal/freelist/agt_cellbuf_freelist_fv.sv
dv/formal/sim/tb_cellbuf_freelist_fv.sv
