../vd_arb_l3.sv
../vd_arb.sv
