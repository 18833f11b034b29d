rtl/mc_pkg.sv
rtl/mc_lane_pkg.sv
rtl/mc_rf_1r1w.sv
rtl/mc_lane_tx.sv
rtl/mc_lane_rx_deskew.sv
rtl/mc_lane_rx.sv
rtl/mc_train_fsm.sv
rtl/mc_train_send.sv
rtl/mc_train_disc.sv
rtl/mc_train_receive.sv
rtl/mc_link_phy_tx.sv
rtl/mc_link_phy_rx.sv
dv/unit/lane/tb_lane_fmt.sv
dv/unit/train/tb_train_wire.sv
dv/unit/trainb/tb_trainb_pkg.sv
dv/unit/trainb/tb_trainb_sideband.sv
dv/unit/trainb/tb_trainb_tx_end.sv
dv/unit/trainb/tb_trainb_rx_end.sv
dv/unit/trainb/tb_trainb.sv
