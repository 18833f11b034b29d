rtl/mc_pkg.sv
rtl/mc_ram_sp.sv
rtl/mc_replay.sv
dv/unit/replay/tb_replay.sv
