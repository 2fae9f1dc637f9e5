../vd_map.sv
