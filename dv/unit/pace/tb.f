rtl/pkg/agt_pkg.sv
rtl/prim/agt_secded_pkg.sv
rtl/prim/agt_ram_pkg.sv
rtl/prim/agt_ram_1r1w.sv
rtl/prim/agt_fifo.sv
rtl/prim/agt_rr_arb.sv
rtl/prim/agt_find_first.sv
rtl/prim/agt_secded_enc.sv
rtl/prim/agt_secded_dec.sv
rtl/prim/agt_secded_inject.sv
rtl/pace/agt_pace_pkg.sv
rtl/pace/agt_pace_bucket.sv
rtl/pace/agt_pace_shaper.sv
rtl/prim/agt_scrub.sv
rtl/pace/agt_pace_event.sv
rtl/pace/agt_pace_hold.sv
rtl/pace/agt_pace_wheel.sv
rtl/pace/agt_pace.sv
dv/unit/tb_reset_watch.sv
dv/unit/pace/tb_pace_scrub_mon.sv
dv/unit/pace/tb_pace.sv
dv/cover/agt_pace_cover.sv
