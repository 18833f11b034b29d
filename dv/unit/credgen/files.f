rtl/mc_pkg.sv
rtl/mc_onehot.sv
rtl/mc_credgen_read.sv
rtl/mc_credgen_rule.sv
rtl/mc_credgen_bank.sv
rtl/mc_credgen_state.sv
rtl/mc_credgen_queue.sv
rtl/mc_credgen_slot.sv
rtl/mc_credgen.sv
dv/unit/credgen/tb_credgen.sv
