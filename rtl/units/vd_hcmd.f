../vd_hcmd_req.sv
../vd_hcmd.sv
