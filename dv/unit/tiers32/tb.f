rtl/pkg/agt_pkg.sv
rtl/prim/agt_secded_pkg.sv
rtl/prim/agt_ram_pkg.sv
rtl/prim/agt_ram_1r1w.sv
rtl/prim/agt_fifo.sv
rtl/prim/agt_find_first.sv
rtl/prim/agt_secded_enc.sv
rtl/prim/agt_secded_dec.sv
rtl/prim/agt_secded_inject.sv
rtl/pifo/agt_pifo_pkg.sv
rtl/pifo/agt_pifo_group.sv
rtl/pifo/agt_pifo.sv
rtl/tiers/agt_tiers_pkg.sv
rtl/tiers/agt_tiers_pushq.sv
rtl/tiers/agt_tiers_wait.sv
rtl/tiers/agt_tiers_regfile.sv
rtl/tiers/agt_tiers_node.sv
rtl/tiers/agt_tiers.sv
dv/unit/tb_reset_watch.sv
dv/unit/tiers/tb_tiers.sv
dv/unit/tiers32/tb_tiers32.sv
dv/cover/agt_pifo_cover.sv
