rtl/pkg/agt_pkg.sv
rtl/prim/agt_secded_pkg.sv
rtl/prim/agt_fifo.sv
rtl/prim/agt_rr_arb.sv
rtl/prim/agt_ram_pkg.sv
rtl/prim/agt_ram_1r1w.sv
rtl/ingress/agt_ingress_pkg.sv
rtl/ingress/agt_ingress_stage.sv
rtl/ingress/agt_ingress_pend.sv
rtl/ingress/agt_ingress_wr.sv
rtl/ingress/agt_ingress_cq.sv
rtl/ingress/agt_ingress.sv
dv/unit/ingress/tb_ingress.sv
dv/cover/agt_ingress_cover.sv
