../vd_timing_pkg.sv
../vd_timing.sv
