+incdir+.
+incdir+../../../rtl/include
ref_fail_pkg.sv
../../../rtl/pkg/vd_pkg.sv
../../../rtl/pkg/vd_dfi_pkg.sv
../../../rtl/pkg/vd_reg_pkg.sv
-F ../../../rtl/units/vd_ref.f
ref_tb_pkg.sv
ref_arb_stub.sv
ref_phy_stub.sv
ref_checker.sv
tb_ref.sv
