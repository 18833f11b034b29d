rtl/mc_pkg.sv
rtl/mc_onehot.sv
rtl/mc_ram_sp.sv
rtl/mc_rf_1r1w.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_64x256.sv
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
