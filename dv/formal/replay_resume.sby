[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions mc_pkg.sv mc_ram_sp.sv mc_replay.sv fv_replay_core.sv --top fv_replay_core
read_slang -D FORMAL -G CheckPointers=0 -G CheckData=0 -G CheckOrder=0 -G CheckBounds=0 -G CheckResend=0 mc_pkg.sv fv_replay.sv --top fv_replay
prep -top fv_replay

[files]
rtl/mc_pkg.sv
rtl/mc_ram_sp.sv
rtl/mc_replay.sv
dv/formal/fv_replay_core.sv
dv/formal/fv_replay.sv
