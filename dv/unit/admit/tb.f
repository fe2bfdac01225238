rtl/pkg/agt_pkg.sv
rtl/prim/agt_secded_pkg.sv
rtl/prim/agt_ram_pkg.sv
rtl/prim/agt_ram_1r1w.sv
rtl/prim/agt_fifo.sv
rtl/prim/agt_rr_arb.sv
rtl/admit/agt_admit_acct.sv
rtl/admit/agt_admit.sv
dv/unit/admit/tb_admit.sv
dv/cover/agt_admit_cover.sv
