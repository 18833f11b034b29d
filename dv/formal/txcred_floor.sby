[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions mc_pkg.sv mc_txcred.sv fv_txcred_core.sv --top fv_txcred_core
read_slang -D FORMAL -G HonestPeer=1 -G StableCtrl=0 -G CheckFloor=1 mc_pkg.sv fv_txcred.sv --top fv_txcred
prep -top fv_txcred

[files]
rtl/mc_pkg.sv
rtl/mc_txcred.sv
dv/formal/fv_txcred_core.sv
dv/formal/fv_txcred.sv
