../vd_dp_pkg.sv
../vd_dp_enc.sv
../vd_dp_dec.sv
../vd_dp_rmw.sv
../vd_dp_rtnq.sv
../vd_dp_wr.sv
../vd_dp_rd.sv
../vd_dp_scrub.sv
../vd_dp.sv
