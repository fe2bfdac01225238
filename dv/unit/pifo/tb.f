rtl/pkg/agt_pkg.sv
rtl/prim/agt_secded_pkg.sv
rtl/prim/agt_find_first.sv
rtl/pifo/agt_pifo_pkg.sv
rtl/pifo/agt_pifo_group.sv
rtl/pifo/agt_pifo.sv
dv/unit/tb_reset_watch.sv
dv/unit/pifo/tb_pifo_env.sv
dv/unit/pifo/tb_pifo.sv
dv/cover/agt_pifo_cover.sv
