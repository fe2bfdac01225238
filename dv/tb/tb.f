-f rtl/agt.f
+incdir+dv/tb
+incdir+dv/model/sched
dv/model/sched/agt_sched_pkg.sv
dv/model/agt_model_pkg.sv
dv/tb/agt_tb_if.sv
dv/tb/agt_tb_pkg.sv
dv/tb/tb_top.sv
