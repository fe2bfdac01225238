rtl/prim/agt_ram_pkg.sv
rtl/prim/agt_ram_1p.sv
rtl/prim/agt_ram_1r1w.sv
dv/unit/ram/tb_ram_pair.sv
dv/unit/ram/tb_ram.sv
dv/unit/ram_model/tb_ram_model.sv
