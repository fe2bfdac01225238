rtl/pkg/agt_pkg.sv
rtl/pifo/agt_pifo_pkg.sv
rtl/prim/agt_find_first.sv
rtl/pifo/agt_pifo_group.sv
rtl/pifo/agt_pifo.sv
dv/formal/pifo/agt_pifo_fv.sv
dv/formal/sim/tb_pifo_fv.sv
