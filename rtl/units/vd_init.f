../vd_init.sv
