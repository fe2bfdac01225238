-f rtl/agt.f
+incdir+dv/tb
+incdir+dv/model/sched
dv/model/sched/agt_sched_pkg.sv
dv/model/agt_model_pkg.sv
dv/tb/agt_tb_if.sv
dv/tb/agt_tb_pkg.sv
dv/tb/tb_top.sv
dv/tb/agt_regs_dpi.c
dv/cover/agt_ingress_cover.sv
dv/cover/agt_admit_cover.sv
dv/cover/agt_cellbuf_cover.sv
dv/cover/agt_flowq_cover.sv
dv/cover/agt_pace_cover.sv
dv/cover/agt_rank_cover.sv
dv/cover/agt_pifo_cover.sv
dv/cover/agt_egress_cover.sv
dv/cover/agt_csr_cover.sv
dv/cover/agt_top_cover.sv
