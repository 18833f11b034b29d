rtl/mc_pkg.sv
rtl/mc_txcred.sv
dv/formal/fv_txcred_core.sv
dv/formal/fv_txcred.sv
dv/unit/txcred/tb_txcred.sv
