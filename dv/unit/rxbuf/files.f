rtl/mc_pkg.sv
rtl/mc_ram_sp.sv
rtl/mc_rf_1r1w.sv
rtl/mc_rxbuf_parse.sv
rtl/mc_rxbuf_arb.sv
rtl/mc_rxbuf_ahead.sv
rtl/mc_rxbuf_out.sv
rtl/mc_onehot.sv
rtl/mc_rxbuf_place.sv
rtl/mc_rxbuf_link.sv
rtl/mc_rxbuf_abort.sv
rtl/mc_rxbuf.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_64x256.sv
dv/unit/rxbuf/tb_rxbuf.sv
