+define+MC_REDUCED
+incdir+dv/tb
+incdir+dv/tb_b
dv/tb/tb_pkg.sv
dv/tb_b/tb_b_pkg.sv
dv/tb_b/tb_b_cover.sv
dv/tb_b/tb_top_b.sv
