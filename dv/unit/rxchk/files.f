rtl/mc_pkg.sv
rtl/mc_crc32_table_pkg.sv
rtl/mc_crc32.sv
rtl/mc_rxchk.sv
dv/unit/rxchk/tb_rxchk.sv
