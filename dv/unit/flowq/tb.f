rtl/pkg/agt_pkg.sv
rtl/prim/agt_secded_pkg.sv
rtl/prim/agt_ram_pkg.sv
rtl/prim/agt_ram_1r1w.sv
rtl/prim/agt_fifo.sv
rtl/prim/agt_secded_enc.sv
rtl/prim/agt_secded_dec.sv
rtl/prim/agt_secded_inject.sv
rtl/flowq/agt_flowq_pkg.sv
rtl/flowq/agt_flowq_pipe.sv
rtl/flowq/agt_flowq_flush.sv
rtl/flowq/agt_flowq.sv
dv/unit/flowq/tb_flowq_model_pkg.sv
dv/unit/flowq/tb_flowq.sv
dv/cover/agt_flowq_cover.sv
