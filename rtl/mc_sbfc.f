rtl/mc_sbfc_tx.sv
rtl/mc_sbfc_rx.sv
