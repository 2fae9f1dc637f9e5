../vd_soft_pkg.sv
../vd_soft_bank.sv
../vd_soft_pool.sv
../vd_soft_pick.sv
../vd_soft.sv
