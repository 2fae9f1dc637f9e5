../vd_arb_l3.sv
../vd_arb_l2.sv
../vd_arb.sv
