+define+AGT_ASAP7_MACROS
rtl/prim/agt_ram_pkg.sv
rtl/prim/agt_ram_1p.sv
rtl/prim/agt_ram_1r1w.sv
rtl/prim/agt_ram_1p_macro.sv
rtl/prim/agt_clk_inv.sv
rtl/prim/agt_ram_1r1w_macro.sv
dv/macros/agt_macro_1p_model.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x32.sv
dv/macros/fakeregfile_128x64.sv
dv/unit/ram/tb_ram_pair.sv
dv/unit/ram/tb_ram.sv
