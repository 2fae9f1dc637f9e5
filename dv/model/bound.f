+incdir+../../rtl/include
../../rtl/pkg/vd_pkg.sv
../../rtl/pkg/vd_axi_pkg.sv
../../rtl/pkg/vd_reg_pkg.sv
vd_ref_pkg.sv
vd_bound_main.sv
