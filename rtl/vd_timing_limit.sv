// =============================================================================
// vd_timing_limit.sv : constraint limits and counter reload tables
// =============================================================================

`include "vd_assert.svh"

module vd_timing_limit
  import vd_pkg::*;
  import vd_timing_pkg::*;
#(
  parameter int unsigned CntWidth     = 7,
  parameter int unsigned LongCntWidth = 11,
  parameter int unsigned RasCopies    = 1    // copies of ras_within_o
) (
    input logic                clk_i,
    // Assertions read the reset synchronously in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // tREFI belongs to the refresh timer
    /* verilator lint_off UNUSEDSIGNAL */
    input vd_reg_pkg::timing_t timing_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output limit_t                                                          rc_rcd_o,
    output effect_tab_t                                                     effect_o,
    output bus_tab_t                                                        bus_tab_o,
    output logic        [    NumLoads-1:0][NumPhases-1:0][    CntWidth-1:0] load_o,
    output logic        [NumLongLoads-1:0][NumPhases-1:0][LongCntWidth-1:0] load_long_o,
    output limit_t      [    PhaseMax-1:0]                                  rcd_bound_o,
    output limit_t      [   NumPhases-1:0]                                  ras_bound_o,

    // Legal phases of the next cycle right after each reload
    output phase_mask_t [NumLoads-1:0][NumPhases-1:0] load_after_o,
    output phase_mask_t [NumLongLoads-1:0][NumPhases-1:0] load_long_after_o,
    output phase_mask_t [NumPhases-1:0] ras_after_o,  // tRC reload past tRAS
    output phase_reach_t [NumPhases-1:0] rcd_reach_o,  // tRC reload past tRCD

    // The bounds plus NumPhases, capped just above the counter range
    output logic [ PhaseMax-1:0][   CntWidth:0]             rcd_within_o,
    output logic [RasCopies-1:0][NumPhases-1:0][CntWidth:0] ras_within_o
);

  typedef logic [CntWidth-1:0] cnt_t;
  typedef logic [LongCntWidth-1:0] long_t;

  // ===========================================================================
  // Constraints
  // ===========================================================================
  limit_set_t limit_d, limit_q;
  effect_tab_t effect_d, effect_q;
  bus_tab_t bus_tab_d, bus_tab_q;

  function automatic limit_t limit_max(input limit_t a, input limit_t b);
    return (a > b) ? a : b;
  endfunction

  // Limit of a command on phase p, counted from the start of the next cycle
  function automatic limit_t from_next(input limit_t limit, input phase_t phase);
    limit_t sum;
    sum = limit + limit_t'(phase);
    return (sum > limit_t'(NumPhases)) ? sum - limit_t'(NumPhases) : '0;
  endfunction

  always_comb begin
    limit_t cl, cwl, burst;

    cl             = limit_t'(timing_i.cl);
    cwl            = limit_t'(timing_i.cwl);
    burst          = limit_t'(BurstBeats / 2);

    limit_d.rc_rcd = limit_t'(timing_i.rc) - limit_t'(timing_i.rcd);
    limit_d.rc_ras = limit_t'(timing_i.rc) - limit_t'(timing_i.ras);
    if (timing_i.rc < timing_i.rcd) limit_d.rc_rcd = '0;
    if (timing_i.rc < timing_i.ras) limit_d.rc_ras = '0;
    limit_d.ras       = limit_t'(timing_i.ras);
    limit_d.rc        = limit_t'(timing_i.rc);
    limit_d.rp        = limit_t'(timing_i.rp);
    limit_d.rtp       = limit_t'(timing_i.rtp);
    limit_d.wr_pre    = cwl + burst + limit_t'(timing_i.wr);
    limit_d.ccd_s     = limit_t'(timing_i.ccd_s);
    limit_d.ccd_l     = limit_t'(timing_i.ccd_l);
    limit_d.rtw_s     = limit_max(limit_t'(timing_i.rtw), limit_t'(timing_i.ccd_s));
    limit_d.rtw_l     = limit_max(limit_t'(timing_i.rtw), limit_t'(timing_i.ccd_l));
    limit_d.wtr_s     = cwl + burst + limit_t'(timing_i.wtr_s);
    limit_d.wtr_l     = cwl + burst + limit_t'(timing_i.wtr_l);
    limit_d.rrd_s     = limit_t'(timing_i.rrd_s);
    limit_d.rrd_l     = limit_t'(timing_i.rrd_l);
    limit_d.faw       = limit_t'(timing_i.faw);
    limit_d.rfc       = limit_t'(timing_i.rfc);
    limit_d.xp        = limit_t'(timing_i.xp);
    limit_d.xs        = limit_t'(timing_i.xs);
    limit_d.xsdll     = limit_t'(timing_i.xsdll);
    limit_d.mod       = limit_t'(timing_i.mod);
    limit_d.mrd       = limit_t'(timing_i.mrd);
    limit_d.zqcs      = limit_t'(timing_i.zqcs);
    limit_d.cke       = limit_t'(timing_i.cke);
    limit_d.ckesr     = limit_t'(timing_i.ckesr);
    limit_d.rdpden    = limit_t'(timing_i.rdpden);
    limit_d.wrpden    = limit_t'(timing_i.wrpden);
    limit_d.own_rd_rd = cl + burst;
    limit_d.own_rd_wr = limit_max(cl + burst, limit_t'(timing_i.rtw));
    limit_d.own_wr_wr = cwl + burst;

    // Previous decision seen from the next cycle
    for (int p = 0; p < NumPhases; p++) begin
      phase_t ph;
      ph                           = phase_t'(p);
      effect_d.cas_cas[0][0][0][p] = phase_sat(from_next(limit_d.ccd_s, ph));
      effect_d.cas_cas[0][1][1][p] = phase_sat(from_next(limit_d.ccd_s, ph));
      effect_d.cas_cas[0][0][1][p] = phase_sat(from_next(limit_d.rtw_s, ph));
      effect_d.cas_cas[0][1][0][p] = phase_sat(from_next(limit_d.wtr_s, ph));
      effect_d.cas_cas[1][0][0][p] = phase_sat(from_next(limit_d.ccd_l, ph));
      effect_d.cas_cas[1][1][1][p] = phase_sat(from_next(limit_d.ccd_l, ph));
      effect_d.cas_cas[1][0][1][p] = phase_sat(from_next(limit_d.rtw_l, ph));
      effect_d.cas_cas[1][1][0][p] = phase_sat(from_next(limit_d.wtr_l, ph));
      effect_d.cas_pre[0][p]       = phase_sat(from_next(limit_d.rtp, ph));
      effect_d.cas_pre[1][p]       = phase_sat(from_next(limit_d.wr_pre, ph));
      effect_d.act_act[0][p]       = phase_sat(from_next(limit_d.rrd_s, ph));
      effect_d.act_act[1][p]       = phase_sat(from_next(limit_d.rrd_l, ph));
    end

    // Data bus after a burst: end plus gap, less the next command's latency
    for (int w = 0; w < 2; w++) begin
      for (int p = 0; p < NumPhases; p++) begin
        for (int o = 0; o < 2; o++) begin
          for (int c = 0; c < 2; c++) begin
            limit_t start, need;
            start = limit_t'(p) + (w[0] ? cwl : cl) + (o[0] ? limit_t'(timing_i.rtr) : '0);
            need = c[0] ? cwl : cl;
            bus_tab_d[w][p][o][c] = phase_sat((start > need) ? start - need : '0);
          end
        end
      end
    end
  end

  // Derived values follow the active set one cycle late, which is safe
  // because the set is copied only while every queue is drained.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q   <= '0;
      effect_q  <= '0;
      bus_tab_q <= '0;
    end else begin
      limit_q   <= limit_d;
      effect_q  <= effect_d;
      bus_tab_q <= bus_tab_d;
    end
  end

  assign effect_o  = effect_q;

  assign rc_rcd_o  = limit_q.rc_rcd;
  assign bus_tab_o = bus_tab_q;

  // ===========================================================================
  // Reload tables
  // ===========================================================================
  // Reload values of every limit for each phase of the command, registered
  // so that the phase only selects among them.
  limit_t [    NumLoads-1:0] load_limit;
  limit_t [NumLongLoads-1:0] load_long_limit;

  always_comb begin
    load_limit[LoadRc]         = limit_q.rc;
    load_limit[LoadRp]         = limit_q.rp;
    load_limit[LoadRtp]        = limit_q.rtp;
    load_limit[LoadWrPre]      = limit_q.wr_pre;
    load_limit[LoadRas]        = limit_q.ras;
    load_limit[LoadRrdS]       = limit_q.rrd_s;
    load_limit[LoadRrdL]       = limit_q.rrd_l;
    load_limit[LoadFaw]        = limit_q.faw;
    load_limit[LoadCcdS]       = limit_q.ccd_s;
    load_limit[LoadCcdL]       = limit_q.ccd_l;
    load_limit[LoadRtwS]       = limit_q.rtw_s;
    load_limit[LoadRtwL]       = limit_q.rtw_l;
    load_limit[LoadWtrS]       = limit_q.wtr_s;
    load_limit[LoadWtrL]       = limit_q.wtr_l;
    load_limit[LoadRdpden]     = limit_q.rdpden;
    load_limit[LoadWrpden]     = limit_q.wrpden;
    load_limit[LoadXp]         = limit_q.xp;
    load_limit[LoadCke]        = limit_q.cke;
    load_limit[LoadCkesr]      = limit_q.ckesr;
    load_limit[LoadMod]        = limit_q.mod;
    load_limit[LoadMrd]        = limit_q.mrd;
    load_limit[LoadZqcs]       = limit_q.zqcs;
    load_limit[LoadOwnRdRd]    = limit_q.own_rd_rd;
    load_limit[LoadOwnRdWr]    = limit_q.own_rd_wr;
    load_limit[LoadOwnWrWr]    = limit_q.own_wr_wr;
    load_long_limit[LoadRfc]   = limit_q.rfc;
    load_long_limit[LoadXs]    = limit_q.xs;
    load_long_limit[LoadXsdll] = limit_q.xsdll;
  end

  // The phases that a reloaded counter allows are compared here, on the
  // table side of the register, so the evaluation only selects them.
  typedef cnt_t [NumPhases-1:0] cnt_tab_t;
  typedef long_t [NumPhases-1:0] long_tab_t;

  cnt_tab_t  [    NumLoads-1:0] load_d;
  long_tab_t [NumLongLoads-1:0] load_long_d;
  limit_t    [    PhaseMax-1:0] rcd_bound_d;
  limit_t    [   NumPhases-1:0] ras_bound_d;

  always_comb begin
    for (int q = 0; q < NumPhases; q++) begin
      for (int n = 0; n < NumLoads; n++) begin
        load_d[n][q] = cnt_t'(from_next(load_limit[n], phase_t'(q)));
      end
      for (int n = 0; n < NumLongLoads; n++) begin
        load_long_d[n][q] = long_t'(from_next(load_long_limit[n], phase_t'(q)));
      end
    end
    for (int k = 0; k < PhaseMax; k++) rcd_bound_d[k] = limit_q.rc_rcd + limit_t'(k + NumPhases);
    for (int q = 0; q < NumPhases; q++) ras_bound_d[q] = limit_q.rc_ras + limit_t'(q + NumPhases);
  end

  function automatic phase_mask_t after_of(input cnt_t value);
    phase_mask_t mask;
    for (int q = 0; q < NumPhases; q++) mask[q] = (value <= cnt_t'(q + NumPhases));
    return mask;
  endfunction

  function automatic phase_mask_t after_long(input long_t value);
    phase_mask_t mask;
    for (int q = 0; q < NumPhases; q++) mask[q] = (value <= long_t'(q + NumPhases));
    return mask;
  endfunction

  function automatic phase_mask_t after_less(input cnt_t value,
                                             input limit_t [NumPhases-1:0] bound);
    phase_mask_t mask;
    for (int q = 0; q < NumPhases; q++) mask[q] = (limit_t'(value) <= bound[q]);
    return mask;
  endfunction

  function automatic phase_reach_t reach_less(input cnt_t value,
                                              input limit_t [PhaseMax-1:0] bound);
    phase_reach_t reach;
    for (int k = 0; k < PhaseMax; k++) reach[k] = (limit_t'(value) <= bound[k]);
    return reach;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_o            <= '0;
      load_long_o       <= '0;
      load_after_o      <= '0;
      load_long_after_o <= '0;
      ras_after_o       <= '0;
      rcd_reach_o       <= '0;
    end else begin
      load_o      <= load_d;
      load_long_o <= load_long_d;
      for (int q = 0; q < NumPhases; q++) begin
        for (int n = 0; n < NumLoads; n++) load_after_o[n][q] <= after_of(load_d[n][q]);
        for (int n = 0; n < NumLongLoads; n++) begin
          load_long_after_o[n][q] <= after_long(load_long_d[n][q]);
        end
        ras_after_o[q] <= after_less(load_d[LoadRc][q], ras_bound_d);
        rcd_reach_o[q] <= reach_less(load_d[LoadRc][q], rcd_bound_d);
      end
    end
  end

  // Counter values at which phase k of the next cycle is past tRCD (every
  // phase a CAS can wait for) or tRAS (the phases of the cycle). They follow
  // the limits one more cycle late, which the drained copy of the set allows
  // as well.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rcd_bound_o <= '0;
      ras_bound_o <= '0;
    end else begin
      rcd_bound_o <= rcd_bound_d;
      ras_bound_o <= ras_bound_d;
    end
  end

  // A held counter is compared with its bound from the next cycle on. The sum
  // is formed here and capped, so the compare is only as wide as the counter.
  typedef logic [CntWidth:0] within_t;

  function automatic within_t within_of(input limit_t bound);
    logic [LimitWidth:0] top;
    top = {1'b0, bound} + (LimitWidth + 1)'(NumPhases);
    return (top > (LimitWidth + 1)'(1 << CntWidth)) ? within_t'(1 << CntWidth) : within_t'(top);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rcd_within_o <= '0;
    end else begin
      for (int k = 0; k < PhaseMax; k++) rcd_within_o[k] <= within_of(rcd_bound_d[k]);
    end
  end

  // The tRAS bound is read by the PRE check of every bank, so each group of
  // readers has a register of its own, kept apart in synthesis
  for (genvar c = 0; c < RasCopies; c++) begin : g_ras_within
    (* keep *) logic [NumPhases-1:0][CntWidth:0] ras_within_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ras_within_q <= '0;
      end else begin
        for (int q = 0; q < NumPhases; q++) ras_within_q[q] <= within_of(ras_bound_d[q]);
      end
    end

    assign ras_within_o[c] = ras_within_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef VD_NO_ASSERT
  localparam cnt_t CntMax = '1;
  localparam long_t LongMax = '1;
  localparam limit_t CntFit = limit_t'(CntMax) + limit_t'(1);
  localparam limit_t LongFit = limit_t'(LongMax) + limit_t'(1);

  // A limit past the counter range would be cut short. A counter loads at
  // most the limit less one, so a limit of CntMax + 1 still fits.
  logic long_fit, bank_fit, rank_fit;

  always_comb begin
    long_fit = (limit_q.rfc <= LongFit) && (limit_q.xs <= LongFit) && (limit_q.xsdll <= LongFit);
    bank_fit = (limit_q.rc <= CntFit) && (limit_q.ras <= CntFit) &&
               (limit_q.wr_pre <= CntFit) && (limit_q.rp <= CntFit) &&
               (limit_q.rtp <= CntFit);
    rank_fit = (limit_q.faw <= CntFit) && (limit_q.wtr_l <= CntFit) &&
               (limit_q.rtw_l <= CntFit) && (limit_q.zqcs <= CntFit) &&
               (limit_q.mod <= CntFit) && (limit_q.wrpden <= CntFit) &&
               (limit_q.rdpden <= CntFit) && (limit_q.xp <= CntFit) &&
               (limit_q.own_rd_wr <= CntFit);
  end

  `VD_ASSERT(a_long_fit, long_fit, clk_i, rst_ni)
  `VD_ASSERT(a_bank_fit, bank_fit, clk_i, rst_ni)
  `VD_ASSERT(a_rank_fit, rank_fit, clk_i, rst_ni)
  // tRCD and tRAS are read from the tRC counter
  `VD_ASSERT(a_rc_covers, (timing_i.rc >= timing_i.ras) && (timing_i.ras >= timing_i.rcd), clk_i,
             rst_ni)
`endif

endmodule
