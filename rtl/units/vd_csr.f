../vd_csr_pkg.sv
../vd_csr_apb.sv
../vd_csr_cfg.sv
../vd_csr_commit.sv
../vd_csr_log.sv
../vd_csr.sv
