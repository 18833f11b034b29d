rtl/mc_pkg.sv
rtl/mc_csr.sv
dv/unit/csr/tb_csr.sv
