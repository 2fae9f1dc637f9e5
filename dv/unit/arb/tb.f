+incdir+.
+incdir+../../../rtl/include
+incdir+../../../tim
arb_fail_pkg.sv
../../../rtl/pkg/vd_pkg.sv
../../../rtl/pkg/vd_reg_pkg.sv
-F ../../../rtl/units/vd_timing.f
-F ../../../rtl/units/vd_arb.f
arb_check_pkg.sv
../../../formal/vd_arb_props.sv
arb_l2_ref.sv
tb_arb.sv
