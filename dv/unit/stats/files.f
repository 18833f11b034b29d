rtl/mc_pkg.sv
rtl/mc_ram_sp.sv
rtl/mc_stats.sv
dv/unit/stats/tb_stats.sv
