rtl/mc_rf_1r1w.sv
rtl/mc_ram_sp.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_64x256.sv
dv/unit/mem/tb_mem_rf.sv
dv/unit/mem/tb_mem_ram.sv
dv/unit/mem/tb_mem.sv
