vd_sync.sv
vd_rst_sync.sv
vd_clkgate.sv
vd_ram_1rw.sv
vd_fifo.sv
