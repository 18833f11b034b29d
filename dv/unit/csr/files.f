rtl/mc_pkg.sv
rtl/mc_ram_sp.sv
rtl/mc_stats.sv
rtl/mc_csr_events.sv
rtl/mc_csr.sv
dv/unit/csr/tb_csr.sv
