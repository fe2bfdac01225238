rtl/pkg/agt_pkg.sv
rtl/prim/agt_secded_pkg.sv
rtl/prim/agt_fifo.sv
rtl/egress/agt_egress_pkg.sv
rtl/egress/agt_egress_fetch.sv
rtl/egress/agt_egress_budget.sv
rtl/egress/agt_egress.sv
dv/unit/tb_reset_watch.sv
dv/unit/egress/tb_egress.sv
dv/cover/agt_egress_cover.sv
