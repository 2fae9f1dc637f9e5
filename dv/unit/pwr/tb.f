+incdir+.
+incdir+../../../rtl/include
+incdir+../../..
../../../rtl/pkg/vd_pkg.sv
../../../rtl/pkg/vd_dfi_pkg.sv
../../../rtl/pkg/vd_reg_pkg.sv
pwr_tb_pkg.sv
-F ../../../rtl/units/vd_pwr.f
pwr_arb_stub.sv
pwr_ref_stub.sv
pwr_sys_stub.sv
pwr_checker.sv
tb_pwr.sv
