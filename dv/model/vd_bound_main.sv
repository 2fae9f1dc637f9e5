// =============================================================================
// vd_bound_main.sv : latency bound table of every hard port
// =============================================================================

module vd_bound_main;

  import vd_pkg::*;
  import vd_reg_pkg::*;
  import vd_ref_pkg::*;

  `include `VD_TIMING_FILE
  `include `VD_MAP_FILE

  // Complete bound of every hard port with refresh and the update slot on
  function automatic void print_complete(cfg_t base);
    cfg_t cfg;
    $display("");
    $display("Complete bound with REF_EN set and UPD_SLOT 256, controller cycles");
    $display("");
    $display("port  ZQ  PD  open rd  close rd  open wr  close wr  open pw  close pw");
    for (int p = 0; p < NumPorts; p++) begin
      if (!base.port[p].enable || !base.port[p].hard) continue;
      for (int zq = 1; zq >= 0; zq--) begin
        for (int pd = 0; pd < 2; pd++) begin
          cfg                  = base;
          cfg.refresh.ref_en   = 1'b1;
          cfg.refresh.zq_en    = zq[0];
          cfg.refresh.upd_slot = 10'd256;
          cfg.pwr.pd_en        = pd[0] ? base.rank_hard : '0;
          $display("%4d  %2d  %2d  %7d  %8d  %7d  %8d  %7d  %8d", p, zq, pd, class_bound(
                   cfg, p, BndOpenRd), class_bound(cfg, p, BndCloseRd), class_bound(
                   cfg, p, BndOpenWr), class_bound(cfg, p, BndCloseWr), class_bound(
                   cfg, p, BndOpenPw), class_bound(cfg, p, BndClosePw));
        end
      end
    end
  endfunction

  initial begin
    cfg_t cfg;

    cfg           = '0;
    cfg.timing    = TimingSet;
    cfg.dfi       = TimingDfi;
    cfg.rank_hard = MapRankHard;
    cfg.port      = MapPorts;
    cfg.soft_map  = MapSoft;

    print_bound_table(cfg);
    print_complete(cfg);
    $finish;
  end

endmodule
