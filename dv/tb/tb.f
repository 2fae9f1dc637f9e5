+incdir+../..
+incdir+../tests
+incdir+../tests/cases
-F components.f
../model/vd_ref_pkg.sv
../tests/vd_test_cfg_pkg.sv
../model/vd_scoreboard.sv
../model/vd_bound_monitor.sv
../model/vd_maint_monitor.sv
../model/vd_power_monitor.sv
tb_top.sv
