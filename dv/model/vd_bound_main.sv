// =============================================================================
// vd_bound_main.sv : latency bound table of every hard port
// =============================================================================

module vd_bound_main;

  import vd_pkg::*;
  import vd_reg_pkg::*;
  import vd_ref_pkg::*;

  `include `VD_TIMING_FILE
  `include `VD_MAP_FILE

  initial begin
    cfg_t cfg;

    cfg           = '0;
    cfg.timing    = TimingSet;
    cfg.dfi       = TimingDfi;
    cfg.rank_hard = MapRankHard;
    cfg.port      = MapPorts;
    cfg.soft_map  = MapSoft;

    print_bound_table(cfg);
    $finish;
  end

endmodule
