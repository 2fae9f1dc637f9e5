+incdir+include
pkg/vd_pkg.sv
pkg/vd_axi_pkg.sv
pkg/vd_dfi_pkg.sv
pkg/vd_reg_pkg.sv
-F lib/vd_lib.f
-F units/vd_axi_port.f
-F units/vd_map.f
-F units/vd_hcmd.f
-F units/vd_soft.f
-F units/vd_timing.f
-F units/vd_arb.f
-F units/vd_dp.f
-F units/vd_dfi.f
-F units/vd_csr.f
-F units/vd_ref.f
-F units/vd_pwr.f
-F units/vd_init.f
vd_ddrc.sv
