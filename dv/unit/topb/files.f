-f rtl/mc_build_b.f
dv/unit/topb/tb_topb.sv
