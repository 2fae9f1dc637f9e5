../vd_pwr_rank.sv
../vd_pwr_lp.sv
../vd_pwr.sv
