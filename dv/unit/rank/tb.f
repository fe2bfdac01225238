rtl/pkg/agt_pkg.sv
rtl/prim/agt_secded_pkg.sv
rtl/prim/agt_ram_pkg.sv
rtl/prim/agt_ram_1r1w.sv
rtl/prim/agt_fifo.sv
rtl/rank/agt_rank_pkg.sv
rtl/rank/agt_rank_vtime.sv
rtl/rank/agt_rank_vhist.sv
rtl/rank/agt_rank_busy.sv
rtl/rank/agt_rank_weights.sv
rtl/prim/agt_scrub.sv
rtl/rank/agt_rank.sv
dv/unit/tb_reset_watch.sv
dv/unit/rank/tb_rank.sv
dv/cover/agt_rank_cover.sv
