+incdir+../../..
+incdir+../../../rtl/include
../../../rtl/pkg/vd_pkg.sv
../../../rtl/pkg/vd_axi_pkg.sv
../../../rtl/pkg/vd_dfi_pkg.sv
../../../rtl/pkg/vd_reg_pkg.sv
-F ../../tb/components.f
tb_ddr4_model.sv
