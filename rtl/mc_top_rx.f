rtl/mc_pkg.sv
rtl/mc_lane_pkg.sv
rtl/mc_ram_sp.sv
rtl/mc_rf_1r1w.sv
rtl/mc_sync_bit.sv
rtl/mc_sync_reset.sv
rtl/mc_crc32_table_pkg.sv
rtl/mc_crc32.sv
rtl/mc_onehot.sv
rtl/mc_lane_rx_deskew.sv
rtl/mc_lane_rx.sv
rtl/mc_train_disc.sv
rtl/mc_train_fsm.sv
rtl/mc_train_receive.sv
rtl/mc_link_phy_rx.sv
rtl/mc_rxchk.sv
rtl/mc_rxbuf_parse.sv
rtl/mc_rxbuf_arb.sv
rtl/mc_rxbuf_ahead.sv
rtl/mc_rxbuf_out.sv
rtl/mc_rxbuf_place.sv
rtl/mc_rxbuf_link.sv
rtl/mc_rxbuf_abort.sv
rtl/mc_rxbuf.sv
rtl/mc_credgen_read.sv
rtl/mc_credgen_rule.sv
rtl/mc_credgen_bank.sv
rtl/mc_credgen_state.sv
rtl/mc_credgen_queue.sv
rtl/mc_credgen_slot.sv
rtl/mc_credgen.sv
rtl/mc_rx_path.sv
rtl/mc_stats_bank.sv
rtl/mc_stats.sv
rtl/mc_csr_events.sv
rtl/mc_csr.sv
rtl/mc_sync_bus.sv
rtl/mc_sync_handshake.sv
rtl/mc_rf_dual_clock.sv
rtl/mc_async_fifo.sv
rtl/mc_crc8.sv
rtl/mc_ddr_out.sv
rtl/mc_ddr_in.sv
rtl/mc_sbfc_tx.sv
rtl/mc_top_rx.sv
