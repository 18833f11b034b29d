+define+MC_REDUCED
+incdir+dv/tb
dv/tb/tb_pkg.sv
dv/tb/tb_cover.sv
dv/tb/tb_top.sv
