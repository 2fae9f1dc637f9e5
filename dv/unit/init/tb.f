+incdir+.
+incdir+../../../rtl/include
+incdir+../../..
init_tb_pkg.sv
../../../rtl/pkg/vd_pkg.sv
../../../rtl/pkg/vd_dfi_pkg.sv
../../../rtl/pkg/vd_reg_pkg.sv
-F ../../../rtl/units/vd_init.f
tb_init.sv
