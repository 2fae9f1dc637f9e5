../vd_dfi_wr.sv
../vd_dfi_rd.sv
../vd_dfi.sv
