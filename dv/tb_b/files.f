-f rtl/mc_build_b.f
+incdir+dv/tb
+incdir+dv/tb_b
dv/tb/tb_pkg.sv
dv/tb_b/tb_b_pkg.sv
dv/tb_b/tb_b_cover.sv
dv/tb_b/tb_top_b.sv
dv/tb/tb_crc.cpp -LDFLAGS -lz
