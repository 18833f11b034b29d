rtl/mc_pkg.sv
rtl/mc_lane_pkg.sv
rtl/mc_rf_1r1w.sv
rtl/mc_lane_tx.sv
rtl/mc_lane_rx_deskew.sv
rtl/mc_lane_rx.sv
rtl/mc_train_disc.sv
rtl/mc_train_fsm.sv
rtl/mc_train_receive.sv
rtl/mc_train_send.sv
rtl/mc_link_phy.sv
dv/unit/lane/tb_lane_fmt.sv
dv/unit/train/tb_train_wire.sv
dv/unit/train/tb_train_side.sv
dv/unit/train/tb_train_fsm.sv
dv/unit/train/tb_train.sv
