+incdir+dv/model/sched
dv/model/sched/agt_sched_pkg.sv
dv/unit/sched_model/tb_sched_mock_pkg.sv
dv/unit/sched_model/tb_sched_model.sv
