+incdir+../../../rtl/include
+incdir+../../..
../../../rtl/pkg/vd_pkg.sv
../../../rtl/pkg/vd_reg_pkg.sv
-F ../../../rtl/lib/vd_lib.f
-F ../../../rtl/units/vd_csr.f
tb_csr.sv
