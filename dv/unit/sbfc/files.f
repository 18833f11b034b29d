rtl/mc_pkg.sv
rtl/mc_sync_bit.sv
rtl/mc_sync_reset.sv
rtl/mc_sync_bus.sv
rtl/mc_sync_handshake.sv
rtl/mc_rf_dual_clock.sv
rtl/mc_async_fifo.sv
rtl/mc_crc8.sv
rtl/mc_ddr_out.sv
rtl/mc_ddr_in.sv
rtl/mc_sbfc_tx.sv
rtl/mc_sbfc_rx.sv
dv/unit/sbfc/tb_sbfc.sv
