rtl/mc_pkg.sv
rtl/mc_crc32_table_pkg.sv
rtl/mc_crc32.sv
rtl/mc_pack_queue.sv
rtl/mc_pack.sv
rtl/mc_pack_framer.sv
dv/unit/pack/tb_pack.sv
