rtl/mc_pkg.sv
rtl/mc_onehot.sv
rtl/mc_ram_sp.sv
rtl/mc_rf_1r1w.sv
rtl/mc_txbuf_free.sv
rtl/mc_txbuf_bank.sv
rtl/mc_txbuf_link.sv
rtl/mc_txbuf_list.sv
rtl/mc_txbuf_alloc.sv
rtl/mc_txbuf_ingress.sv
rtl/mc_txbuf_out.sv
rtl/mc_txbuf_quota.sv
rtl/mc_txbuf.sv
dv/unit/txbuf/tb_txbuf_env.sv
dv/unit/txbuf/tb_txbuf.sv
