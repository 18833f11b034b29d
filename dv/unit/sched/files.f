rtl/mc_pkg.sv
rtl/mc_onehot.sv
rtl/mc_sched_tree.sv
rtl/mc_sched_rr.sv
rtl/mc_txcred.sv
rtl/mc_sched_bank.sv
rtl/mc_sched.sv
dv/unit/sched/tb_sched.sv
