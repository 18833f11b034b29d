rtl/mc_pkg.sv
rtl/mc_lane_pkg.sv
rtl/mc_rf_1r1w.sv
rtl/mc_lane_tx.sv
rtl/mc_lane_rx_deskew.sv
rtl/mc_lane_rx.sv
dv/unit/lane/tb_lane_fmt.sv
dv/unit/lane/tb_lane_dir.sv
dv/unit/lane/tb_lane_deskew.sv
dv/unit/lane/tb_lane.sv
