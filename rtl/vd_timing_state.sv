// =============================================================================
// vd_timing_state.sv : DRAM constraint counters per bank, rank and requestor
// =============================================================================

`include "vd_assert.svh"

module vd_timing_state
  import vd_pkg::*;
  import vd_timing_pkg::*;
#(
  parameter int unsigned Ranks        = vd_pkg::NumRanks,
  parameter int unsigned Requestors   = vd_pkg::NumPorts,
  parameter int unsigned CntWidth     = 7,
  parameter int unsigned LongCntWidth = 11
) (
    input logic clk_i,
    // Assertions read the reset synchronously in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Limits of the active set
    input limit_t                                                           rc_rcd_i,
    input bus_tab_t                                                         bus_tab_i,
    input logic         [    NumLoads-1:0][NumPhases-1:0][    CntWidth-1:0] load_i,
    input logic         [NumLongLoads-1:0][NumPhases-1:0][LongCntWidth-1:0] load_long_i,
    input limit_t       [    PhaseMax-1:0]                                  rcd_bound_i,
    input limit_t       [   NumPhases-1:0]                                  ras_bound_i,
    input phase_mask_t  [    NumLoads-1:0][NumPhases-1:0]                   load_after_i,
    input phase_mask_t  [NumLongLoads-1:0][NumPhases-1:0]                   load_long_after_i,
    input phase_mask_t  [   NumPhases-1:0]                                  ras_after_i,
    input phase_reach_t [   NumPhases-1:0]                                  rcd_reach_i,
    input logic         [    PhaseMax-1:0][   CntWidth:0]                   rcd_within_i,
    input logic         [       Ranks-1:0][NumPhases-1:0][      CntWidth:0] ras_within_i,

    // Decision of the current cycle, for the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input issue_t cas_issue_i,
    input issue_t pa_issue_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // The same decision by rank: the command each rank offers, and one-hot
    // grant and phase. Row, column and tag carry no timing.
    /* verilator lint_off UNUSEDSIGNAL */
    input issue_t      [Ranks-1:0] cas_offer_i,
    input issue_t      [Ranks-1:0] pa_offer_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [Ranks-1:0] cas_grant_i,
    input phase_mask_t             cas_phase_i,
    input logic        [Ranks-1:0] pa_grant_i,
    input phase_mask_t             pa_phase_i,

    // Current cycle: data bus limits
    output phase_num_t [              1:0][1:0] bus_o,        // [other rank][write]
    output logic       [              1:0]      follow_ok_o,  // tRTR point not yet passed
    output logic       [$clog2(Ranks)-1:0]      last_rank_o,

    // Next cycle: constraint state per rank and per hard requestor
    output rank_view_t [     Ranks-1:0]      rank_o,
    output own_view_t  [Requestors-1:0]      own_o,
    output logic       [     Ranks-1:0][1:0] cas_ready_o  // [rank][write]
);

  localparam int unsigned ReqWidth = $clog2(Requestors);
  localparam int unsigned RankWidth = $clog2(Ranks);

  typedef logic [CntWidth-1:0] cnt_t;
  typedef logic [LongCntWidth-1:0] long_t;
  typedef logic [RankWidth-1:0] rank_idx_t;
  typedef logic [ReqWidth-1:0] req_idx_t;

  // ===========================================================================
  // Counters
  // ===========================================================================
  // Each counter holds the nCK still to wait, from the start of the current
  // cycle, for one constraint of one cause. An issue reloads it with the
  // limit from the command's phase, so the update is a select and no counter
  // ever compares against another.

  // Banks. tRCD and tRAS run out a fixed time before tRC of the same ACT, so
  // they are read from the tRC counter.
  cnt_t rc_q[Ranks][NumBanks];
  cnt_t rc_now[Ranks][NumBanks];
  cnt_t rp_q[Ranks][NumBanks];
  cnt_t rp_now[Ranks][NumBanks];
  cnt_t rtp_q[Ranks][NumBanks];
  cnt_t rtp_now[Ranks][NumBanks];
  cnt_t wr_q[Ranks][NumBanks];
  cnt_t wr_now[Ranks][NumBanks];
  logic [NumBanks-1:0] open_q[Ranks];
  logic [NumBanks-1:0] open_now[Ranks];

  // Bank groups
  cnt_t rrd_l_q[Ranks][NumBankGroups];
  cnt_t rrd_l_now[Ranks][NumBankGroups];
  cnt_t rd_rd_l_q[Ranks][NumBankGroups];
  cnt_t rd_rd_l_now[Ranks][NumBankGroups];
  cnt_t rd_wr_l_q[Ranks][NumBankGroups];
  cnt_t rd_wr_l_now[Ranks][NumBankGroups];
  cnt_t wr_rd_l_q[Ranks][NumBankGroups];
  cnt_t wr_rd_l_now[Ranks][NumBankGroups];
  cnt_t wr_wr_l_q[Ranks][NumBankGroups];
  cnt_t wr_wr_l_now[Ranks][NumBankGroups];

  // Ranks
  cnt_t rrd_s_q[Ranks];
  cnt_t rrd_s_now[Ranks];
  cnt_t faw_q[Ranks][4];  // last four ACTs, newest first
  cnt_t faw_now[Ranks][4];
  cnt_t rd_rd_s_q[Ranks];
  cnt_t rd_rd_s_now[Ranks];
  cnt_t rd_wr_s_q[Ranks];
  cnt_t rd_wr_s_now[Ranks];
  cnt_t wr_rd_s_q[Ranks];
  cnt_t wr_rd_s_now[Ranks];
  cnt_t wr_wr_s_q[Ranks];
  cnt_t wr_wr_s_now[Ranks];
  cnt_t ras_any_q[Ranks];
  cnt_t ras_any_now[Ranks];
  cnt_t rtp_any_q[Ranks];
  cnt_t rtp_any_now[Ranks];
  cnt_t wr_any_q[Ranks];
  cnt_t wr_any_now[Ranks];
  cnt_t rp_any_q[Ranks];
  cnt_t rp_any_now[Ranks];
  cnt_t rdpden_q[Ranks];
  cnt_t rdpden_now[Ranks];
  cnt_t wrpden_q[Ranks];
  cnt_t wrpden_now[Ranks];
  cnt_t xp_q[Ranks];
  cnt_t xp_now[Ranks];
  cnt_t cke_hi_q[Ranks];
  cnt_t cke_hi_now[Ranks];
  cnt_t cke_lo_q[Ranks];
  cnt_t cke_lo_now[Ranks];
  cnt_t ckesr_q[Ranks];
  cnt_t ckesr_now[Ranks];
  cnt_t mod_q[Ranks];
  cnt_t mod_now[Ranks];
  cnt_t mrd_q[Ranks];
  cnt_t mrd_now[Ranks];
  cnt_t zqcs_q[Ranks];
  cnt_t zqcs_now[Ranks];
  long_t rfc_q[Ranks];
  long_t rfc_now[Ranks];
  long_t xs_q[Ranks];
  long_t xs_now[Ranks];
  long_t xsdll_q[Ranks];
  long_t xsdll_now[Ranks];
  power_e power_q[Ranks];
  power_e power_now[Ranks];

  // Own history of each hard requestor
  cnt_t own_rrd_s_q[Requestors];
  cnt_t own_rrd_s_now[Requestors];
  cnt_t own_rrd_l_q[Requestors];
  cnt_t own_rrd_l_now[Requestors];
  cnt_t own_faw_q[Requestors];
  cnt_t own_faw_now[Requestors];
  bg_t own_act_bg_q[Requestors];
  bg_t own_act_bg_now[Requestors];
  cnt_t own_rd_same_q[Requestors];
  cnt_t own_rd_same_now[Requestors];
  cnt_t own_rd_other_q[Requestors];
  cnt_t own_rd_other_now[Requestors];
  cnt_t own_wr_q[Requestors];
  cnt_t own_wr_now[Requestors];
  bg_t own_cas_bg_q[Requestors];
  bg_t own_cas_bg_now[Requestors];

  // Data bus. The other-rank limits double as the tRTR point that L2
  // compares against. They clamp at zero, so follow_q marks that the point
  // is still ahead of the current cycle.
  phase_num_t [1:0][1:0] bus_q;
  logic [1:0] follow_q;
  rank_idx_t last_rank_q;

  assign bus_o       = bus_q;
  assign follow_ok_o = follow_q;
  assign last_rank_o = last_rank_q;

  function automatic cnt_t count(input cnt_t value);
    return (value > cnt_t'(NumPhases)) ? value - cnt_t'(NumPhases) : '0;
  endfunction

  function automatic long_t count_long(input long_t value);
    return (value > long_t'(NumPhases)) ? value - long_t'(NumPhases) : '0;
  endfunction

  function automatic phase_num_t bus_count(input phase_num_t value);
    return (value > phase_num_t'(NumPhases)) ? value - phase_num_t'(NumPhases) : '0;
  endfunction

  // Decisions of the previous cycle, decoded to one-hot selects. The counters
  // take them one cycle late and the values below apply them on the read
  // side, so the arbiter's late decision only reaches these few registers,
  // and the decode does not sit in front of the evaluation.
  typedef struct packed {
    logic [Ranks-1:0]         rd;     // read of rank r
    logic [Ranks-1:0]         wr;     // write of rank r
    logic [NumBanks-1:0]      bank;
    logic [NumBankGroups-1:0] group;
    logic [Requestors-1:0]    own;    // hard CAS of requestor p
    logic                     write;
    bg_t                      bg;
    phase_mask_t              phase;  // one-hot
  } cas_dec_t;

  typedef struct packed {
    logic [Ranks-1:0]         act;
    logic [Ranks-1:0]         close;    // PRE or PREA
    logic [Ranks-1:0]         refresh;  // REF or SRE
    logic [Ranks-1:0]         pdx;
    logic [Ranks-1:0]         pde;
    logic [Ranks-1:0]         sre;
    logic [Ranks-1:0]         srx;
    logic [Ranks-1:0]         mrs;
    logic [Ranks-1:0]         zq;
    logic [NumBanks-1:0]      bank;     // ACT bank, or every bank a PRE or PREA closes
    logic [NumBankGroups-1:0] group;
    logic [Requestors-1:0]    own_act;  // hard ACT of requestor p
    bg_t                      bg;
    phase_mask_t              phase;    // one-hot
  } pa_dec_t;

  // The evaluation reads the bank and group of the registered CAS decode
  // through the per-rank registers below; the fields stay for the
  // invariants of formal/vd_arb_wait_inv.sv
  /* verilator lint_off UNUSEDSIGNAL */
  cas_dec_t cas_dec_d, cas_dec_q;
  /* verilator lint_on UNUSEDSIGNAL */
  pa_dec_t pa_dec_d, pa_dec_q;

  // The CAS decode by rank and bank, and by rank and group, registered as
  // well, so that the per-rank read and write bits do not fan out to every
  // bank of the rank at the start of the evaluation
  logic [Ranks-1:0][NumBanks-1:0] rd_bank_q, wr_bank_q;
  logic [Ranks-1:0][NumBankGroups-1:0] rd_group_q, wr_group_q;

  // Each decoded field is the OR over ranks of the granted rank's own
  // decode, which is ready before the grant.
  always_comb begin
    cas_dec_d       = '0;
    cas_dec_d.phase = cas_phase_i;
    for (int r = 0; r < Ranks; r++) begin
      logic here;
      here            = cas_grant_i[r];
      cas_dec_d.rd[r] = here && (cas_offer_i[r].cmd == CmdRd);
      cas_dec_d.wr[r] = here && (cas_offer_i[r].cmd == CmdWr);
      cas_dec_d.write = cas_dec_d.write || cas_dec_d.wr[r];
      cas_dec_d.bg    = cas_dec_d.bg | (here ? cas_offer_i[r].bg : '0);
      for (int b = 0; b < NumBanks; b++) begin
        cas_dec_d.bank[b] = cas_dec_d.bank[b] ||
                            (here && ({cas_offer_i[r].bg, cas_offer_i[r].ba} == bank_t'(b)));
      end
      for (int g = 0; g < NumBankGroups; g++) begin
        cas_dec_d.group[g] = cas_dec_d.group[g] || (here && (cas_offer_i[r].bg == bg_t'(g)));
      end
      for (int p = 0; p < Requestors; p++) begin
        cas_dec_d.own[p] = cas_dec_d.own[p] ||
                           (here && (cas_offer_i[r].src == SrcHard) &&
                            (req_idx_t'(cas_offer_i[r].id) == req_idx_t'(p)));
      end
    end

    pa_dec_d       = '0;
    pa_dec_d.phase = pa_phase_i;
    for (int r = 0; r < Ranks; r++) begin
      logic here;
      here                = pa_grant_i[r];
      pa_dec_d.act[r]     = here && (pa_offer_i[r].cmd == CmdAct);
      pa_dec_d.close[r]   = here && (pa_offer_i[r].cmd inside {CmdPre, CmdPrea});
      pa_dec_d.refresh[r] = here && (pa_offer_i[r].cmd inside {CmdRef, CmdSre});
      pa_dec_d.pdx[r]     = here && (pa_offer_i[r].cmd == CmdPdx);
      pa_dec_d.pde[r]     = here && (pa_offer_i[r].cmd == CmdPde);
      pa_dec_d.sre[r]     = here && (pa_offer_i[r].cmd == CmdSre);
      pa_dec_d.srx[r]     = here && (pa_offer_i[r].cmd == CmdSrx);
      pa_dec_d.mrs[r]     = here && (pa_offer_i[r].cmd == CmdMrs);
      pa_dec_d.zq[r]      = here && (pa_offer_i[r].cmd inside {CmdZqcs, CmdZqcl});
      pa_dec_d.bg         = pa_dec_d.bg | (here ? pa_offer_i[r].bg : '0);
      for (int b = 0; b < NumBanks; b++) begin
        pa_dec_d.bank[b] = pa_dec_d.bank[b] ||
                           (here && ((pa_offer_i[r].cmd == CmdPrea) ||
                                     ({pa_offer_i[r].bg, pa_offer_i[r].ba} == bank_t'(b))));
      end
      for (int g = 0; g < NumBankGroups; g++) begin
        pa_dec_d.group[g] = pa_dec_d.group[g] || (here && (pa_offer_i[r].bg == bg_t'(g)));
      end
      for (int p = 0; p < Requestors; p++) begin
        pa_dec_d.own_act[p] = pa_dec_d.own_act[p] ||
                              (here && (pa_offer_i[r].cmd == CmdAct) &&
                               (pa_offer_i[r].src == SrcHard) &&
                               (req_idx_t'(pa_offer_i[r].id) == req_idx_t'(p)));
      end
    end
  end

  // Data bus limits that the decided CAS loads, selected by its phase
  logic                  cas_valid;
  rank_idx_t             cas_rank;
  phase_num_t [1:0][1:0] bus_load;

  always_comb begin
    cas_valid = (cas_grant_i != '0);
    cas_rank  = '0;
    for (int r = 0; r < Ranks; r++) begin
      if (cas_grant_i[r]) cas_rank = cas_rank | rank_idx_t'(r);
    end
    bus_load = '0;
    for (int q = 0; q < NumPhases; q++) begin
      for (int o = 0; o < 2; o++) begin
        for (int c = 0; c < 2; c++) begin
          bus_load[o][c] = bus_load[o][c] |
                           (cas_phase_i[q] ? bus_tab_i[cas_dec_d.write][q][o][c] : '0);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cas_dec_q  <= '0;
      pa_dec_q   <= '0;
      rd_bank_q  <= '0;
      wr_bank_q  <= '0;
      rd_group_q <= '0;
      wr_group_q <= '0;
    end else begin
      cas_dec_q <= cas_dec_d;
      pa_dec_q  <= pa_dec_d;
      for (int r = 0; r < Ranks; r++) begin
        rd_bank_q[r]  <= cas_dec_d.rd[r] ? cas_dec_d.bank : '0;
        wr_bank_q[r]  <= cas_dec_d.wr[r] ? cas_dec_d.bank : '0;
        rd_group_q[r] <= cas_dec_d.rd[r] ? cas_dec_d.group : '0;
        wr_group_q[r] <= cas_dec_d.wr[r] ? cas_dec_d.group : '0;
      end
    end
  end

  phase_mask_t cas_phase, pa_phase;

  assign cas_phase = cas_dec_q.phase;
  assign pa_phase  = pa_dec_q.phase;

  // Reload values, selected by the one-hot phase of the command
  typedef cnt_t [NumPhases-1:0] cnt_tab_t;
  typedef long_t [NumPhases-1:0] long_tab_t;

  function automatic cnt_t pick(input cnt_tab_t values, input phase_mask_t phase);
    cnt_t value;
    value = '0;
    for (int q = 0; q < NumPhases; q++) value = value | (values[q] & {CntWidth{phase[q]}});
    return value;
  endfunction

  function automatic long_t pick_long(input long_tab_t values, input phase_mask_t phase);
    long_t value;
    value = '0;
    for (int q = 0; q < NumPhases; q++) value = value | (values[q] & {LongCntWidth{phase[q]}});
    return value;
  endfunction

  always_comb begin
    for (int r = 0; r < Ranks; r++) begin
      logic rd_here, wr_here, act_here, pre_any;
      open_now[r]  = open_q[r];
      power_now[r] = power_q[r];
      rd_here      = cas_dec_q.rd[r];
      wr_here      = cas_dec_q.wr[r];
      act_here     = pa_dec_q.act[r];
      pre_any      = pa_dec_q.close[r];

      // Banks
      for (int b = 0; b < NumBanks; b++) begin
        logic act_bank, pre_bank, rd_bank, wr_bank;
        act_bank      = act_here && pa_dec_q.bank[b];
        pre_bank      = pre_any && pa_dec_q.bank[b];
        rd_bank       = rd_bank_q[r][b];
        wr_bank       = wr_bank_q[r][b];

        rc_now[r][b]  = act_bank ? pick(load_i[LoadRc], pa_phase) : count(rc_q[r][b]);
        rp_now[r][b]  = pre_bank ? pick(load_i[LoadRp], pa_phase) : count(rp_q[r][b]);
        rtp_now[r][b] = rd_bank ? pick(load_i[LoadRtp], cas_phase) : count(rtp_q[r][b]);
        wr_now[r][b]  = wr_bank ? pick(load_i[LoadWrPre], cas_phase) : count(wr_q[r][b]);
        if (act_bank) open_now[r][b] = 1'b1;
        else if (pre_bank) open_now[r][b] = 1'b0;
      end

      // Bank groups
      for (int g = 0; g < NumBankGroups; g++) begin
        logic act_group, rd_group, wr_group;
        act_group         = act_here && pa_dec_q.group[g];
        rd_group          = rd_group_q[r][g];
        wr_group          = wr_group_q[r][g];

        rrd_l_now[r][g]   = act_group ? pick(load_i[LoadRrdL], pa_phase) : count(rrd_l_q[r][g]);
        rd_rd_l_now[r][g] = rd_group ? pick(load_i[LoadCcdL], cas_phase) : count(rd_rd_l_q[r][g]);
        rd_wr_l_now[r][g] = rd_group ? pick(load_i[LoadRtwL], cas_phase) : count(rd_wr_l_q[r][g]);
        wr_rd_l_now[r][g] = wr_group ? pick(load_i[LoadWtrL], cas_phase) : count(wr_rd_l_q[r][g]);
        wr_wr_l_now[r][g] = wr_group ? pick(load_i[LoadCcdL], cas_phase) : count(wr_wr_l_q[r][g]);
      end

      // Activates
      rrd_s_now[r]  = act_here ? pick(load_i[LoadRrdS], pa_phase) : count(rrd_s_q[r]);
      faw_now[r][0] = act_here ? pick(load_i[LoadFaw], pa_phase) : count(faw_q[r][0]);
      for (int k = 1; k < 4; k++) begin
        faw_now[r][k] = act_here ? count(faw_q[r][k-1]) : count(faw_q[r][k]);
      end
      ras_any_now[r] = act_here ? pick(load_i[LoadRas], pa_phase) : count(ras_any_q[r]);

      // Column commands
      rd_rd_s_now[r] = rd_here ? pick(load_i[LoadCcdS], cas_phase) : count(rd_rd_s_q[r]);
      rd_wr_s_now[r] = rd_here ? pick(load_i[LoadRtwS], cas_phase) : count(rd_wr_s_q[r]);
      wr_rd_s_now[r] = wr_here ? pick(load_i[LoadWtrS], cas_phase) : count(wr_rd_s_q[r]);
      wr_wr_s_now[r] = wr_here ? pick(load_i[LoadCcdS], cas_phase) : count(wr_wr_s_q[r]);
      rtp_any_now[r] = rd_here ? pick(load_i[LoadRtp], cas_phase) : count(rtp_any_q[r]);
      wr_any_now[r] = wr_here ? pick(load_i[LoadWrPre], cas_phase) : count(wr_any_q[r]);
      rdpden_now[r] = rd_here ? pick(load_i[LoadRdpden], cas_phase) : count(rdpden_q[r]);
      wrpden_now[r] = wr_here ? pick(load_i[LoadWrpden], cas_phase) : count(wrpden_q[r]);

      // Precharge, refresh, power and mode registers
      rp_any_now[r] = pre_any ? pick(load_i[LoadRp], pa_phase) : count(rp_any_q[r]);
      rfc_now[r] = pa_dec_q.refresh[r] ? pick_long(load_long_i[LoadRfc], pa_phase) :
          count_long(rfc_q[r]);
      xp_now[r] = pa_dec_q.pdx[r] ? pick(load_i[LoadXp], pa_phase) : count(xp_q[r]);
      cke_hi_now[r] = pa_dec_q.pdx[r] ? pick(load_i[LoadCke], pa_phase) : count(cke_hi_q[r]);
      cke_lo_now[r] = pa_dec_q.pde[r] ? pick(load_i[LoadCke], pa_phase) : count(cke_lo_q[r]);
      ckesr_now[r] = pa_dec_q.sre[r] ? pick(load_i[LoadCkesr], pa_phase) : count(ckesr_q[r]);
      xs_now[r] = pa_dec_q.srx[r] ? pick_long(load_long_i[LoadXs], pa_phase) : count_long(xs_q[r]);
      xsdll_now[r] = pa_dec_q.srx[r] ? pick_long(load_long_i[LoadXsdll], pa_phase) :
          count_long(xsdll_q[r]);
      mod_now[r] = pa_dec_q.mrs[r] ? pick(load_i[LoadMod], pa_phase) : count(mod_q[r]);
      mrd_now[r] = pa_dec_q.mrs[r] ? pick(load_i[LoadMrd], pa_phase) : count(mrd_q[r]);
      zqcs_now[r] = pa_dec_q.zq[r] ? pick(load_i[LoadZqcs], pa_phase) : count(zqcs_q[r]);

      // CKE state
      if (pa_dec_q.pde[r]) power_now[r] = PowerDown;
      if (pa_dec_q.sre[r]) power_now[r] = PowerSelf;
      if (pa_dec_q.pdx[r] || pa_dec_q.srx[r]) power_now[r] = PowerUp;
    end

    // Requestors
    for (int p = 0; p < Requestors; p++) begin
      own_act_bg_now[p] = own_act_bg_q[p];
      own_cas_bg_now[p] = own_cas_bg_q[p];
      if (pa_dec_q.own_act[p]) begin
        own_rrd_s_now[p]  = pick(load_i[LoadRrdS], pa_phase);
        own_rrd_l_now[p]  = pick(load_i[LoadRrdL], pa_phase);
        own_faw_now[p]    = pick(load_i[LoadFaw], pa_phase);
        own_act_bg_now[p] = pa_dec_q.bg;
      end else begin
        own_rrd_s_now[p] = count(own_rrd_s_q[p]);
        own_rrd_l_now[p] = count(own_rrd_l_q[p]);
        own_faw_now[p]   = count(own_faw_q[p]);
      end
      if (cas_dec_q.own[p]) begin
        own_rd_same_now[p] = cas_dec_q.write ? pick(load_i[LoadWtrL], cas_phase) :
            pick(load_i[LoadOwnRdRd], cas_phase);
        own_rd_other_now[p] = cas_dec_q.write ? pick(load_i[LoadWtrS], cas_phase) :
            pick(load_i[LoadOwnRdRd], cas_phase);
        own_wr_now[p] = cas_dec_q.write ? pick(load_i[LoadOwnWrWr], cas_phase) :
            pick(load_i[LoadOwnRdWr], cas_phase);
        own_cas_bg_now[p] = cas_dec_q.bg;
      end else begin
        own_rd_same_now[p]  = count(own_rd_same_q[p]);
        own_rd_other_now[p] = count(own_rd_other_q[p]);
        own_wr_now[p]       = count(own_wr_q[p]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < Ranks; r++) begin
        for (int b = 0; b < NumBanks; b++) begin
          rc_q[r][b]  <= '0;
          rp_q[r][b]  <= '0;
          rtp_q[r][b] <= '0;
          wr_q[r][b]  <= '0;
        end
        for (int g = 0; g < NumBankGroups; g++) begin
          rrd_l_q[r][g]   <= '0;
          rd_rd_l_q[r][g] <= '0;
          rd_wr_l_q[r][g] <= '0;
          wr_rd_l_q[r][g] <= '0;
          wr_wr_l_q[r][g] <= '0;
        end
        for (int k = 0; k < 4; k++) faw_q[r][k] <= '0;
        open_q[r]    <= '0;
        rrd_s_q[r]   <= '0;
        rd_rd_s_q[r] <= '0;
        rd_wr_s_q[r] <= '0;
        wr_rd_s_q[r] <= '0;
        wr_wr_s_q[r] <= '0;
        ras_any_q[r] <= '0;
        rtp_any_q[r] <= '0;
        wr_any_q[r]  <= '0;
        rp_any_q[r]  <= '0;
        rdpden_q[r]  <= '0;
        wrpden_q[r]  <= '0;
        xp_q[r]      <= '0;
        cke_hi_q[r]  <= '0;
        cke_lo_q[r]  <= '0;
        ckesr_q[r]   <= '0;
        mod_q[r]     <= '0;
        mrd_q[r]     <= '0;
        zqcs_q[r]    <= '0;
        rfc_q[r]     <= '0;
        xs_q[r]      <= '0;
        xsdll_q[r]   <= '0;
        // CKE is low out of reset
        power_q[r]   <= PowerDown;
      end
      for (int p = 0; p < Requestors; p++) begin
        own_rrd_s_q[p]    <= '0;
        own_rrd_l_q[p]    <= '0;
        own_faw_q[p]      <= '0;
        own_act_bg_q[p]   <= '0;
        own_rd_same_q[p]  <= '0;
        own_rd_other_q[p] <= '0;
        own_wr_q[p]       <= '0;
        own_cas_bg_q[p]   <= '0;
      end
      bus_q       <= '0;
      follow_q    <= '0;
      last_rank_q <= '0;
    end else begin
      cke_hi_q       <= cke_hi_now;
      cke_lo_q       <= cke_lo_now;
      ckesr_q        <= ckesr_now;
      faw_q          <= faw_now;
      mod_q          <= mod_now;
      mrd_q          <= mrd_now;
      open_q         <= open_now;
      own_act_bg_q   <= own_act_bg_now;
      own_cas_bg_q   <= own_cas_bg_now;
      own_faw_q      <= own_faw_now;
      own_rd_other_q <= own_rd_other_now;
      own_rd_same_q  <= own_rd_same_now;
      own_rrd_l_q    <= own_rrd_l_now;
      own_rrd_s_q    <= own_rrd_s_now;
      own_wr_q       <= own_wr_now;
      power_q        <= power_now;
      ras_any_q      <= ras_any_now;
      rc_q           <= rc_now;
      rd_rd_l_q      <= rd_rd_l_now;
      rd_rd_s_q      <= rd_rd_s_now;
      rd_wr_l_q      <= rd_wr_l_now;
      rd_wr_s_q      <= rd_wr_s_now;
      rdpden_q       <= rdpden_now;
      rfc_q          <= rfc_now;
      rp_q           <= rp_now;
      rp_any_q       <= rp_any_now;
      rrd_l_q        <= rrd_l_now;
      rrd_s_q        <= rrd_s_now;
      rtp_q          <= rtp_now;
      rtp_any_q      <= rtp_any_now;
      wr_q           <= wr_now;
      wr_any_q       <= wr_any_now;
      wr_rd_l_q      <= wr_rd_l_now;
      wr_rd_s_q      <= wr_rd_s_now;
      wr_wr_l_q      <= wr_wr_l_now;
      wr_wr_s_q      <= wr_wr_s_now;
      wrpden_q       <= wrpden_now;
      xp_q           <= xp_now;
      xs_q           <= xs_now;
      xsdll_q        <= xsdll_now;
      zqcs_q         <= zqcs_now;

      // Data bus
      for (int o = 0; o < 2; o++) begin
        for (int c = 0; c < 2; c++) begin
          bus_q[o][c] <= cas_valid ? bus_load[o][c] : bus_count(bus_q[o][c]);
        end
      end
      for (int c = 0; c < 2; c++) begin
        follow_q[c] <= cas_valid || (follow_q[c] && (bus_q[1][c] >= phase_num_t'(NumPhases)));
      end
      if (cas_valid) last_rank_q <= cas_rank;
    end
  end

  // ===========================================================================
  // Earliest phases of the next cycle per bank, group and rank
  // ===========================================================================
  // Phases k of the next cycle that a counter allows: its value less
  // NumPhases is at most k. Each bit is a compare with a constant.
  function automatic phase_reach_t reach_of(input cnt_t value);
    phase_reach_t reach;
    for (int k = 0; k < PhaseMax; k++) reach[k] = (limit_t'(value) <= limit_t'(k + NumPhases));
    return reach;
  endfunction

  function automatic phase_reach_t reach_long(input long_t value);
    phase_reach_t reach;
    for (int k = 0; k < PhaseMax; k++) reach[k] = (limit_t'(value) <= limit_t'(k + NumPhases));
    return reach;
  endfunction


  // Each view of a counter is worked out for both of its next values, the
  // reload selected by the command's phase and the count of the register,
  // and the decoded decision then selects one. The decode thus meets only
  // the select and not the compares. The count is compared as the register
  // value against a limit NumPhases higher, which needs no subtraction.
  function automatic phase_mask_t after_held(input limit_t value);
    phase_mask_t mask;
    for (int q = 0; q < NumPhases; q++) mask[q] = (value <= limit_t'(q + 2 * NumPhases));
    return mask;
  endfunction

  function automatic phase_reach_t reach_held(input limit_t value);
    phase_reach_t reach;
    for (int k = 0; k < PhaseMax; k++) reach[k] = (value <= limit_t'(k + 2 * NumPhases));
    return reach;
  endfunction

  // The count of held is within its bound, given as the bound plus NumPhases
  typedef logic [CntWidth:0] within_t;

  function automatic logic held_within(input cnt_t held, input within_t top);
    return {1'b0, held} <= top;
  endfunction

  // Reloaded values arrive already compared, as tables of masks by phase
  typedef phase_mask_t [NumPhases-1:0] mask_tab_t;
  typedef phase_reach_t [NumPhases-1:0] reach_tab_t;

  function automatic phase_mask_t after_sel(input logic load, input phase_mask_t phase,
                                            input mask_tab_t masks, input cnt_t held);
    phase_mask_t loaded;
    loaded = '0;
    for (int q = 0; q < NumPhases; q++) loaded = loaded | (phase[q] ? masks[q] : '0);
    return load ? loaded : after_held(limit_t'(held));
  endfunction

  function automatic phase_reach_t reach_sel(input logic load, input phase_mask_t phase,
                                             input cnt_tab_t values, input cnt_t held);
    phase_reach_t loaded;
    loaded = '0;
    for (int q = 0; q < NumPhases; q++) loaded = loaded | (phase[q] ? reach_of(values[q]) : '0);
    return load ? loaded : reach_held(limit_t'(held));
  endfunction

  function automatic phase_mask_t after_long_sel(input logic load, input phase_mask_t phase,
                                                 input mask_tab_t masks, input long_t held);
    phase_mask_t loaded;
    loaded = '0;
    for (int q = 0; q < NumPhases; q++) loaded = loaded | (phase[q] ? masks[q] : '0);
    return load ? loaded : after_held(limit_t'(held));
  endfunction

  function automatic phase_reach_t reach_long_sel(input logic load, input phase_mask_t phase,
                                                  input long_tab_t values, input long_t held);
    phase_reach_t loaded;
    loaded = '0;
    for (int q = 0; q < NumPhases; q++) begin
      loaded = loaded | (phase[q] ? reach_long(values[q]) : '0);
    end
    return load ? loaded : reach_held(limit_t'(held));
  endfunction

  function automatic phase_reach_t reach_less_sel(input logic load, input phase_mask_t phase,
                                                  input reach_tab_t reaches, input cnt_t held,
                                                  input within_t [PhaseMax-1:0] bound);
    phase_reach_t loaded, counted;
    loaded = '0;
    for (int q = 0; q < NumPhases; q++) loaded = loaded | (phase[q] ? reaches[q] : '0);
    for (int k = 0; k < PhaseMax; k++) counted[k] = held_within(held, bound[k]);
    return load ? loaded : counted;
  endfunction

  function automatic phase_mask_t after_less_sel(input logic load, input phase_mask_t phase,
                                                 input mask_tab_t masks, input cnt_t held,
                                                 input within_t [NumPhases-1:0] bound);
    phase_mask_t loaded, counted;
    loaded = '0;
    for (int q = 0; q < NumPhases; q++) loaded = loaded | (phase[q] ? masks[q] : '0);
    for (int k = 0; k < NumPhases; k++) counted[k] = held_within(held, bound[k]);
    return load ? loaded : counted;
  endfunction

  // ===========================================================================
  // Earliest and legal phases of the next cycle per bank, group and rank
  // ===========================================================================
  always_comb begin
    for (int r = 0; r < Ranks; r++) begin
      logic rd_here, wr_here, act_here, pre_any;
      phase_reach_t base, rd_rd_s, wr_rd_s, rd_wr_s, wr_wr_s, xsdll, xs, mod;
      phase_mask_t base_m, common_m, ready_rd_m, rd_rd_s_m, wr_rd_s_m, rd_wr_s_m, wr_wr_s_m;
      phase_mask_t xsdll_m, xs_m, mod_m, rp_any_m;

      rd_here  = cas_dec_q.rd[r];
      wr_here  = cas_dec_q.wr[r];
      act_here = pa_dec_q.act[r];
      pre_any  = pa_dec_q.close[r];

      for (int b = 0; b < NumBanks; b++) begin
        logic act_bank, pre_bank, rd_bank, wr_bank;
        act_bank = act_here && pa_dec_q.bank[b];
        pre_bank = pre_any && pa_dec_q.bank[b];
        rd_bank = rd_bank_q[r][b];
        wr_bank = wr_bank_q[r][b];

        rank_o[r].bank_cas[b] =
            reach_less_sel(act_bank, pa_phase, rcd_reach_i, rc_q[r][b], rcd_within_i);
        rank_o[r].bank_cas_m[b] = rank_o[r].bank_cas[b][NumPhases-1:0];
        rank_o[r].bank_pre_m[b] =
            after_less_sel(act_bank, pa_phase, ras_after_i, rc_q[r][b], ras_within_i[r]) &
            after_sel(rd_bank, cas_phase, load_after_i[LoadRtp], rtp_q[r][b]) &
            after_sel(wr_bank, cas_phase, load_after_i[LoadWrPre], wr_q[r][b]);
        rank_o[r].bank_act_m[b] = after_sel(act_bank, pa_phase, load_after_i[LoadRc], rc_q[r][b]) &
            after_sel(pre_bank, pa_phase, load_after_i[LoadRp], rp_q[r][b]);
      end

      for (int g = 0; g < NumBankGroups; g++) begin
        logic act_group, rd_group, wr_group;
        act_group = act_here && pa_dec_q.group[g];
        rd_group = rd_group_q[r][g];
        wr_group = wr_group_q[r][g];

        rank_o[r].group_rd[g] = reach_sel(rd_group, cas_phase, load_i[LoadCcdL], rd_rd_l_q[r][g]) &
            reach_sel(wr_group, cas_phase, load_i[LoadWtrL], wr_rd_l_q[r][g]);
        rank_o[r].group_wr[g] = reach_sel(rd_group, cas_phase, load_i[LoadRtwL], rd_wr_l_q[r][g]) &
            reach_sel(wr_group, cas_phase, load_i[LoadCcdL], wr_wr_l_q[r][g]);
        rank_o[r].group_act_m[g] =
            after_sel(act_group, pa_phase, load_after_i[LoadRrdL], rrd_l_q[r][g]);
        rank_o[r].group_rd_m[g] =
            after_sel(rd_group, cas_phase, load_after_i[LoadCcdL], rd_rd_l_q[r][g]) &
            after_sel(wr_group, cas_phase, load_after_i[LoadWtrL], wr_rd_l_q[r][g]);
        rank_o[r].group_wr_m[g] =
            after_sel(rd_group, cas_phase, load_after_i[LoadRtwL], rd_wr_l_q[r][g]) &
            after_sel(wr_group, cas_phase, load_after_i[LoadCcdL], wr_wr_l_q[r][g]);
      end

      // Refresh, power-down exit, ZQ and self-refresh exit
      base = reach_long_sel(pa_dec_q.refresh[r], pa_phase, load_long_i[LoadRfc], rfc_q[r]) &
          reach_sel(pa_dec_q.pdx[r], pa_phase, load_i[LoadXp], xp_q[r]) &
          reach_sel(pa_dec_q.zq[r], pa_phase, load_i[LoadZqcs], zqcs_q[r]);
      xsdll = reach_long_sel(pa_dec_q.srx[r], pa_phase, load_long_i[LoadXsdll], xsdll_q[r]);
      xs = reach_long_sel(pa_dec_q.srx[r], pa_phase, load_long_i[LoadXs], xs_q[r]);
      mod = reach_sel(pa_dec_q.mrs[r], pa_phase, load_i[LoadMod], mod_q[r]);
      rd_rd_s = reach_sel(rd_here, cas_phase, load_i[LoadCcdS], rd_rd_s_q[r]);
      rd_wr_s = reach_sel(rd_here, cas_phase, load_i[LoadRtwS], rd_wr_s_q[r]);
      wr_rd_s = reach_sel(wr_here, cas_phase, load_i[LoadWtrS], wr_rd_s_q[r]);
      wr_wr_s = reach_sel(wr_here, cas_phase, load_i[LoadCcdS], wr_wr_s_q[r]);
      rank_o[r].rd = base & xsdll & mod & rd_rd_s & wr_rd_s;
      rank_o[r].wr = base & xs & mod & rd_wr_s & wr_wr_s;

      base_m = after_long_sel(pa_dec_q.refresh[r], pa_phase, load_long_after_i[LoadRfc], rfc_q[r]) &
          after_sel(pa_dec_q.pdx[r], pa_phase, load_after_i[LoadXp], xp_q[r]) &
          after_sel(pa_dec_q.zq[r], pa_phase, load_after_i[LoadZqcs], zqcs_q[r]);
      xsdll_m = after_long_sel(pa_dec_q.srx[r], pa_phase, load_long_after_i[LoadXsdll], xsdll_q[r]);
      xs_m = after_long_sel(pa_dec_q.srx[r], pa_phase, load_long_after_i[LoadXs], xs_q[r]);
      mod_m = after_sel(pa_dec_q.mrs[r], pa_phase, load_after_i[LoadMod], mod_q[r]);
      rd_rd_s_m = after_sel(rd_here, cas_phase, load_after_i[LoadCcdS], rd_rd_s_q[r]);
      rd_wr_s_m = after_sel(rd_here, cas_phase, load_after_i[LoadRtwS], rd_wr_s_q[r]);
      wr_rd_s_m = after_sel(wr_here, cas_phase, load_after_i[LoadWtrS], wr_rd_s_q[r]);
      wr_wr_s_m = after_sel(wr_here, cas_phase, load_after_i[LoadCcdS], wr_wr_s_q[r]);
      rp_any_m = after_sel(pre_any, pa_phase, load_after_i[LoadRp], rp_any_q[r]);
      common_m = base_m & xs_m & mod_m;

      rank_o[r].rd_m = base_m & xsdll_m & mod_m & rd_rd_s_m & wr_rd_s_m;
      rank_o[r].wr_m = common_m & rd_wr_s_m & wr_wr_s_m;
      rank_o[r].act_m = common_m &
          after_sel(act_here, pa_phase, load_after_i[LoadRrdS], rrd_s_q[r]);
      rank_o[r].pre_m = common_m;
      // The newest three ACTs shift down one place on an ACT
      rank_o[r].faw_m = act_here ? after_held(limit_t'(faw_q[r][2])) :
          after_held(limit_t'(faw_q[r][3]));
      rank_o[r].faw2_m = act_here ? after_held(limit_t'(faw_q[r][1])) :
          after_held(limit_t'(faw_q[r][2]));
      rank_o[r].prea_m = common_m &
          after_sel(act_here, pa_phase, load_after_i[LoadRas], ras_any_q[r]) &
          after_sel(rd_here, cas_phase, load_after_i[LoadRtp], rtp_any_q[r]) &
          after_sel(wr_here, cas_phase, load_after_i[LoadWrPre], wr_any_q[r]);
      rank_o[r].idle_m = common_m & rp_any_m;
      rank_o[r].mrs_m = base_m & xs_m & rp_any_m &
          after_sel(pa_dec_q.mrs[r], pa_phase, load_after_i[LoadMrd], mrd_q[r]);
      // A PDE may fall inside tRFC. The power unit keeps it two cycles after
      // the REF, which covers tREFPDEN, and every other command still waits.
      rank_o[r].pde_m = after_sel(pa_dec_q.pdx[r], pa_phase, load_after_i[LoadXp], xp_q[r]) &
          after_sel(pa_dec_q.zq[r], pa_phase, load_after_i[LoadZqcs], zqcs_q[r]) & xs_m & mod_m &
          after_sel(rd_here, cas_phase, load_after_i[LoadRdpden], rdpden_q[r]) &
          after_sel(wr_here, cas_phase, load_after_i[LoadWrpden], wrpden_q[r]) &
          after_sel(pa_dec_q.pdx[r], pa_phase, load_after_i[LoadCke], cke_hi_q[r]);
      rank_o[r].pdx_m = after_sel(pa_dec_q.pde[r], pa_phase, load_after_i[LoadCke], cke_lo_q[r]);
      rank_o[r].srx_m = after_sel(pa_dec_q.sre[r], pa_phase, load_after_i[LoadCkesr], ckesr_q[r]);
      rank_o[r].open = open_now[r];
      rank_o[r].closed = (open_now[r] == '0);
      rank_o[r].power = power_now[r];

      // Readiness at level 2
      ready_rd_m = base_m & xsdll_m & mod_m;
      cas_ready_o[r][0] = (power_now[r] == PowerUp) && ready_rd_m[NumPhases-1];
      cas_ready_o[r][1] = (power_now[r] == PowerUp) && common_m[NumPhases-1];
    end
  end

  // Own spacing of each hard requestor
  always_comb begin
    for (int p = 0; p < Requestors; p++) begin
      logic act, cas, write;
      act = pa_dec_q.own_act[p];
      cas = cas_dec_q.own[p];
      write = cas_dec_q.write;

      own_o[p].act_bg = own_act_bg_now[p];
      own_o[p].act_same_m = after_sel(act, pa_phase, load_after_i[LoadRrdL], own_rrd_l_q[p]);
      own_o[p].act_other_m = after_sel(act, pa_phase, load_after_i[LoadRrdS], own_rrd_s_q[p]);
      own_o[p].faw_m = after_sel(act, pa_phase, load_after_i[LoadFaw], own_faw_q[p]);
      own_o[p].cas_bg = own_cas_bg_now[p];
      own_o[p].rd_same = write ? reach_sel(cas, cas_phase, load_i[LoadWtrL], own_rd_same_q[p]) :
          reach_sel(cas, cas_phase, load_i[LoadOwnRdRd], own_rd_same_q[p]);
      own_o[p].rd_other = write ? reach_sel(cas, cas_phase, load_i[LoadWtrS], own_rd_other_q[p]) :
          reach_sel(cas, cas_phase, load_i[LoadOwnRdRd], own_rd_other_q[p]);
      own_o[p].wr = write ? reach_sel(cas, cas_phase, load_i[LoadOwnWrWr], own_wr_q[p]) :
          reach_sel(cas, cas_phase, load_i[LoadOwnRdWr], own_wr_q[p]);
      own_o[p].rd_same_m = write ?
          after_sel(cas, cas_phase, load_after_i[LoadWtrL], own_rd_same_q[p]) :
          after_sel(cas, cas_phase, load_after_i[LoadOwnRdRd], own_rd_same_q[p]);
      own_o[p].rd_other_m = write ?
          after_sel(cas, cas_phase, load_after_i[LoadWtrS], own_rd_other_q[p]) :
          after_sel(cas, cas_phase, load_after_i[LoadOwnRdRd], own_rd_other_q[p]);
      own_o[p].wr_m = write ? after_sel(cas, cas_phase, load_after_i[LoadOwnWrWr], own_wr_q[p]) :
          after_sel(cas, cas_phase, load_after_i[LoadOwnRdWr], own_wr_q[p]);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef VD_NO_ASSERT
  logic cas_after_rcd, act_after_rp, act_after_own_faw, issue_act;
  rank_idx_t issue_cas_rank, issue_pa_rank;
  bank_t issue_cas_bank, issue_pa_bank;

  assign issue_act      = pa_issue_i.valid && (pa_issue_i.cmd == CmdAct);
  assign issue_cas_rank = rank_idx_t'(cas_issue_i.rank);
  assign issue_pa_rank  = rank_idx_t'(pa_issue_i.rank);
  assign issue_cas_bank = {cas_issue_i.bg, cas_issue_i.ba};
  assign issue_pa_bank  = {pa_issue_i.bg, pa_issue_i.ba};

  always_comb begin
    cas_after_rcd = limit_t'(rc_now[issue_cas_rank][issue_cas_bank]) <=
                    limit_t'(cas_issue_i.phase) + rc_rcd_i;
    act_after_rp  = (rp_now[issue_pa_rank][issue_pa_bank] <= cnt_t'(pa_issue_i.phase)) &&
                    (rc_now[issue_pa_rank][issue_pa_bank] <= cnt_t'(pa_issue_i.phase));
    act_after_own_faw = (pa_issue_i.src != SrcHard) ||
                        (own_faw_now[req_idx_t'(pa_issue_i.id)] <= cnt_t'(pa_issue_i.phase));
  end

  // The capped compare of every tRC counter agrees with its full bound
  logic within_ok;

  always_comb begin
    within_ok = 1'b1;
    for (int r = 0; r < Ranks; r++) begin
      for (int b = 0; b < NumBanks; b++) begin
        for (int k = 0; k < PhaseMax; k++) begin
          within_ok = within_ok && (held_within(rc_q[r][b], rcd_within_i[k]) ==
                                    ({1'b0, limit_t'(rc_q[r][b])} <=
                                     {1'b0, rcd_bound_i[k]} + (LimitWidth + 1)'(NumPhases)));
        end
        for (int q = 0; q < NumPhases; q++) begin
          within_ok = within_ok && (held_within(rc_q[r][b], ras_within_i[r][q]) ==
                                    ({1'b0, limit_t'(rc_q[r][b])} <=
                                     {1'b0, ras_bound_i[q]} + (LimitWidth + 1)'(NumPhases)));
        end
      end
    end
  end

  `VD_ASSERT(a_cas_after_rcd, !cas_issue_i.valid || cas_after_rcd, clk_i, rst_ni)
  `VD_ASSERT(a_within_bound, within_ok, clk_i, rst_ni)
  `VD_ASSERT(a_act_after_rp, !issue_act || act_after_rp, clk_i, rst_ni)
  `VD_ASSERT(a_act_after_own_faw, !issue_act || act_after_own_faw, clk_i, rst_ni)
`endif

endmodule
