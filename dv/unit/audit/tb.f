rtl/pkg/agt_pkg.sv
rtl/prim/agt_ram_pkg.sv
rtl/prim/agt_ram_1r1w.sv
rtl/cellbuf/agt_cellbuf_audit.sv
dv/unit/audit/tb_audit.sv
