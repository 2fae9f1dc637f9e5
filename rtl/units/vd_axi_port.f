../vd_axi_port_pkg.sv
../vd_axi_port_order.sv
../vd_axi_port_rr.sv
../vd_axi_port_wdata.sv
../vd_axi_port_wr.sv
../vd_axi_port_rd.sv
../vd_axi_port.sv
