// =============================================================================
// vd_timing.sv : DRAM constraint state and candidate evaluation
// =============================================================================

`include "vd_assert.svh"

module vd_timing
  import vd_pkg::*;
  import vd_timing_pkg::*;
#(
    parameter int unsigned Ranks        = vd_pkg::NumRanks,
    parameter int unsigned Requestors   = vd_pkg::NumPorts,
    parameter int unsigned CntWidth     = 7,
    parameter int unsigned LongCntWidth = 11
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

    // Candidates of the next decision cycle
    input  cand_t      [Requestors-1:0]      hard_i,
    input  cand_t      [     Ranks-1:0][1:0] soft_cas_i,
    input  cand_t      [     Ranks-1:0][1:0] soft_pa_i,
    input  maint_req_t [     Ranks-1:0]      maint_i,
    output eval_t      [Requestors-1:0]      hard_eval_o,
    output eval_t      [     Ranks-1:0][1:0] soft_cas_eval_o,
    output eval_t      [     Ranks-1:0][1:0] soft_pa_eval_o,
    output eval_t      [     Ranks-1:0]      maint_eval_o,

    // Decision of the current cycle. Row, column and tag carry no timing.
    /* verilator lint_off UNUSEDSIGNAL */
    input issue_t cas_issue_i,
    input issue_t pa_issue_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Current cycle: effect of the previous decision and data bus limits
    output effect_tab_t                          effect_o,
    output phase_num_t  [              1:0][1:0] bus_o,        // [other rank][write]
    output logic        [              1:0]      follow_ok_o,  // tRTR point not yet passed
    output logic        [$clog2(Ranks)-1:0]      last_rank_o,

    // Next cycle: rank limits outside the CAS-to-CAS spacing are met
    output logic        [         Ranks-1:0][1:0] cas_ready_o   // [rank][write]
);

  localparam int unsigned ReqWidth = $clog2(Requestors);
  localparam int unsigned RankWidth = $clog2(Ranks);

  typedef logic [CntWidth-1:0] cnt_t;
  typedef logic [LongCntWidth-1:0] long_t;
  typedef logic [RankWidth-1:0] rank_idx_t;
  typedef logic [ReqWidth-1:0] req_idx_t;


  // ===========================================================================
  // Constraints
  // ===========================================================================
  typedef struct packed {
    limit_t rc_rcd;     // tRC - tRCD
    limit_t rc_ras;     // tRC - tRAS
    limit_t ras;
    limit_t rc;
    limit_t rp;
    limit_t rtp;
    limit_t wr_pre;     // write to PRE: CWL + 4 + tWR
    limit_t ccd_s;
    limit_t ccd_l;
    limit_t rtw_s;      // read to write: tRTW, at least tCCD
    limit_t rtw_l;
    limit_t wtr_s;      // write to read: CWL + 4 + tWTR
    limit_t wtr_l;
    limit_t rrd_s;
    limit_t rrd_l;
    limit_t faw;
    limit_t rfc;
    limit_t xp;
    limit_t xs;
    limit_t xsdll;
    limit_t mod;
    limit_t mrd;
    limit_t zqcs;
    limit_t cke;
    limit_t ckesr;
    limit_t rdpden;
    limit_t wrpden;
    limit_t own_rd_rd;  // own data through before the next CAS
    limit_t own_rd_wr;
    limit_t own_wr_wr;
  } limit_set_t;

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

    cl = limit_t'(timing_i.cl);
    cwl = limit_t'(timing_i.cwl);
    burst = limit_t'(BurstBeats / 2);

    limit_d.rc_rcd = limit_t'(timing_i.rc) - limit_t'(timing_i.rcd);
    limit_d.rc_ras = limit_t'(timing_i.rc) - limit_t'(timing_i.ras);
    if (timing_i.rc < timing_i.rcd) limit_d.rc_rcd = '0;
    if (timing_i.rc < timing_i.ras) limit_d.rc_ras = '0;
    limit_d.ras = limit_t'(timing_i.ras);
    limit_d.rc = limit_t'(timing_i.rc);
    limit_d.rp = limit_t'(timing_i.rp);
    limit_d.rtp = limit_t'(timing_i.rtp);
    limit_d.wr_pre = cwl + burst + limit_t'(timing_i.wr);
    limit_d.ccd_s = limit_t'(timing_i.ccd_s);
    limit_d.ccd_l = limit_t'(timing_i.ccd_l);
    limit_d.rtw_s = limit_max(limit_t'(timing_i.rtw), limit_t'(timing_i.ccd_s));
    limit_d.rtw_l = limit_max(limit_t'(timing_i.rtw), limit_t'(timing_i.ccd_l));
    limit_d.wtr_s = cwl + burst + limit_t'(timing_i.wtr_s);
    limit_d.wtr_l = cwl + burst + limit_t'(timing_i.wtr_l);
    limit_d.rrd_s = limit_t'(timing_i.rrd_s);
    limit_d.rrd_l = limit_t'(timing_i.rrd_l);
    limit_d.faw = limit_t'(timing_i.faw);
    limit_d.rfc = limit_t'(timing_i.rfc);
    limit_d.xp = limit_t'(timing_i.xp);
    limit_d.xs = limit_t'(timing_i.xs);
    limit_d.xsdll = limit_t'(timing_i.xsdll);
    limit_d.mod = limit_t'(timing_i.mod);
    limit_d.mrd = limit_t'(timing_i.mrd);
    limit_d.zqcs = limit_t'(timing_i.zqcs);
    limit_d.cke = limit_t'(timing_i.cke);
    limit_d.ckesr = limit_t'(timing_i.ckesr);
    limit_d.rdpden = limit_t'(timing_i.rdpden);
    limit_d.wrpden = limit_t'(timing_i.wrpden);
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

  assign effect_o = effect_q;

  // ===========================================================================
  // Constraint state
  // ===========================================================================
  // Each counter holds the nCK still to wait, from the start of the current
  // cycle, for one constraint of one cause. An issue reloads it with the
  // limit from the command's phase, so the update is a select and no counter
  // ever compares against another.
  typedef enum logic [1:0] {
    PowerUp   = 2'd0,
    PowerDown = 2'd1,
    PowerSelf = 2'd2
  } power_e;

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
    logic [Ranks-1:0]         rd;       // read of rank r
    logic [Ranks-1:0]         wr;       // write of rank r
    logic [NumBanks-1:0]      bank;
    logic [NumBankGroups-1:0] group;
    logic [Requestors-1:0]    own;      // hard CAS of requestor p
    logic                     write;
    bg_t                      bg;
    phase_mask_t              phase;    // one-hot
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

  cas_dec_t cas_dec_d, cas_dec_q;
  pa_dec_t  pa_dec_d, pa_dec_q;

  always_comb begin
    cas_dec_d       = '0;
    cas_dec_d.write = (cas_issue_i.cmd == CmdWr);
    cas_dec_d.bg    = cas_issue_i.bg;
    cas_dec_d.phase = phase_mask_t'(1) << cas_issue_i.phase;
    for (int r = 0; r < Ranks; r++) begin
      logic here;
      here            = cas_issue_i.valid && (rank_idx_t'(cas_issue_i.rank) == rank_idx_t'(r));
      cas_dec_d.rd[r] = here && (cas_issue_i.cmd == CmdRd);
      cas_dec_d.wr[r] = here && (cas_issue_i.cmd == CmdWr);
    end
    for (int b = 0; b < NumBanks; b++) begin
      cas_dec_d.bank[b] = ({cas_issue_i.bg, cas_issue_i.ba} == bank_t'(b));
    end
    for (int g = 0; g < NumBankGroups; g++) cas_dec_d.group[g] = (cas_issue_i.bg == bg_t'(g));
    for (int p = 0; p < Requestors; p++) begin
      cas_dec_d.own[p] = cas_issue_i.valid && (cas_issue_i.src == SrcHard) &&
                         (req_idx_t'(cas_issue_i.id) == req_idx_t'(p));
    end

    pa_dec_d       = '0;
    pa_dec_d.bg    = pa_issue_i.bg;
    pa_dec_d.phase = phase_mask_t'(1) << pa_issue_i.phase;
    for (int r = 0; r < Ranks; r++) begin
      logic here;
      here                = pa_issue_i.valid && (rank_idx_t'(pa_issue_i.rank) == rank_idx_t'(r));
      pa_dec_d.act[r]     = here && (pa_issue_i.cmd == CmdAct);
      pa_dec_d.close[r]   = here && (pa_issue_i.cmd inside {CmdPre, CmdPrea});
      pa_dec_d.refresh[r] = here && (pa_issue_i.cmd inside {CmdRef, CmdSre});
      pa_dec_d.pdx[r]     = here && (pa_issue_i.cmd == CmdPdx);
      pa_dec_d.pde[r]     = here && (pa_issue_i.cmd == CmdPde);
      pa_dec_d.sre[r]     = here && (pa_issue_i.cmd == CmdSre);
      pa_dec_d.srx[r]     = here && (pa_issue_i.cmd == CmdSrx);
      pa_dec_d.mrs[r]     = here && (pa_issue_i.cmd == CmdMrs);
      pa_dec_d.zq[r]      = here && (pa_issue_i.cmd inside {CmdZqcs, CmdZqcl});
    end
    for (int b = 0; b < NumBanks; b++) begin
      pa_dec_d.bank[b] = (pa_issue_i.cmd == CmdPrea) ||
                         ({pa_issue_i.bg, pa_issue_i.ba} == bank_t'(b));
    end
    for (int g = 0; g < NumBankGroups; g++) pa_dec_d.group[g] = (pa_issue_i.bg == bg_t'(g));
    for (int p = 0; p < Requestors; p++) begin
      pa_dec_d.own_act[p] = pa_issue_i.valid && (pa_issue_i.cmd == CmdAct) &&
                            (pa_issue_i.src == SrcHard) &&
                            (req_idx_t'(pa_issue_i.id) == req_idx_t'(p));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cas_dec_q <= '0;
      pa_dec_q  <= '0;
    end else begin
      cas_dec_q <= cas_dec_d;
      pa_dec_q  <= pa_dec_d;
    end
  end

  phase_mask_t cas_phase, pa_phase;

  assign cas_phase = cas_dec_q.phase;
  assign pa_phase  = pa_dec_q.phase;

  // Reload values of every limit for each phase of the command, registered
  // so that the phase only selects among them.
  typedef cnt_t [NumPhases-1:0] cnt_tab_t;
  typedef long_t [NumPhases-1:0] long_tab_t;

  typedef struct packed {
    cnt_tab_t  rc;
    cnt_tab_t  rp;
    cnt_tab_t  rtp;
    cnt_tab_t  wr_pre;
    cnt_tab_t  ras;
    cnt_tab_t  rrd_s;
    cnt_tab_t  rrd_l;
    cnt_tab_t  faw;
    cnt_tab_t  ccd_s;
    cnt_tab_t  ccd_l;
    cnt_tab_t  rtw_s;
    cnt_tab_t  rtw_l;
    cnt_tab_t  wtr_s;
    cnt_tab_t  wtr_l;
    cnt_tab_t  rdpden;
    cnt_tab_t  wrpden;
    cnt_tab_t  xp;
    cnt_tab_t  cke;
    cnt_tab_t  ckesr;
    cnt_tab_t  mod;
    cnt_tab_t  mrd;
    cnt_tab_t  zqcs;
    cnt_tab_t  own_rd_rd;
    cnt_tab_t  own_rd_wr;
    cnt_tab_t  own_wr_wr;
    long_tab_t rfc;
    long_tab_t xs;
    long_tab_t xsdll;
  } load_set_t;

  load_set_t load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= '0;
    end else begin
      for (int q = 0; q < NumPhases; q++) begin
        load_q.rc[q]        <= cnt_t'(from_next(limit_q.rc, phase_t'(q)));
        load_q.rp[q]        <= cnt_t'(from_next(limit_q.rp, phase_t'(q)));
        load_q.rtp[q]       <= cnt_t'(from_next(limit_q.rtp, phase_t'(q)));
        load_q.wr_pre[q]    <= cnt_t'(from_next(limit_q.wr_pre, phase_t'(q)));
        load_q.ras[q]       <= cnt_t'(from_next(limit_q.ras, phase_t'(q)));
        load_q.rrd_s[q]     <= cnt_t'(from_next(limit_q.rrd_s, phase_t'(q)));
        load_q.rrd_l[q]     <= cnt_t'(from_next(limit_q.rrd_l, phase_t'(q)));
        load_q.faw[q]       <= cnt_t'(from_next(limit_q.faw, phase_t'(q)));
        load_q.ccd_s[q]     <= cnt_t'(from_next(limit_q.ccd_s, phase_t'(q)));
        load_q.ccd_l[q]     <= cnt_t'(from_next(limit_q.ccd_l, phase_t'(q)));
        load_q.rtw_s[q]     <= cnt_t'(from_next(limit_q.rtw_s, phase_t'(q)));
        load_q.rtw_l[q]     <= cnt_t'(from_next(limit_q.rtw_l, phase_t'(q)));
        load_q.wtr_s[q]     <= cnt_t'(from_next(limit_q.wtr_s, phase_t'(q)));
        load_q.wtr_l[q]     <= cnt_t'(from_next(limit_q.wtr_l, phase_t'(q)));
        load_q.rdpden[q]    <= cnt_t'(from_next(limit_q.rdpden, phase_t'(q)));
        load_q.wrpden[q]    <= cnt_t'(from_next(limit_q.wrpden, phase_t'(q)));
        load_q.xp[q]        <= cnt_t'(from_next(limit_q.xp, phase_t'(q)));
        load_q.cke[q]       <= cnt_t'(from_next(limit_q.cke, phase_t'(q)));
        load_q.ckesr[q]     <= cnt_t'(from_next(limit_q.ckesr, phase_t'(q)));
        load_q.mod[q]       <= cnt_t'(from_next(limit_q.mod, phase_t'(q)));
        load_q.mrd[q]       <= cnt_t'(from_next(limit_q.mrd, phase_t'(q)));
        load_q.zqcs[q]      <= cnt_t'(from_next(limit_q.zqcs, phase_t'(q)));
        load_q.own_rd_rd[q] <= cnt_t'(from_next(limit_q.own_rd_rd, phase_t'(q)));
        load_q.own_rd_wr[q] <= cnt_t'(from_next(limit_q.own_rd_wr, phase_t'(q)));
        load_q.own_wr_wr[q] <= cnt_t'(from_next(limit_q.own_wr_wr, phase_t'(q)));
        load_q.rfc[q]       <= long_t'(from_next(limit_q.rfc, phase_t'(q)));
        load_q.xs[q]        <= long_t'(from_next(limit_q.xs, phase_t'(q)));
        load_q.xsdll[q]     <= long_t'(from_next(limit_q.xsdll, phase_t'(q)));
      end
    end
  end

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
        act_bank = act_here && pa_dec_q.bank[b];
        pre_bank = pre_any && pa_dec_q.bank[b];
        rd_bank  = rd_here && cas_dec_q.bank[b];
        wr_bank  = wr_here && cas_dec_q.bank[b];

        rc_now[r][b]  = act_bank ? pick(load_q.rc, pa_phase) : count(rc_q[r][b]);
        rp_now[r][b]  = pre_bank ? pick(load_q.rp, pa_phase) : count(rp_q[r][b]);
        rtp_now[r][b] = rd_bank ? pick(load_q.rtp, cas_phase) : count(rtp_q[r][b]);
        wr_now[r][b]  = wr_bank ? pick(load_q.wr_pre, cas_phase) : count(wr_q[r][b]);
        if (act_bank) open_now[r][b] = 1'b1;
        else if (pre_bank) open_now[r][b] = 1'b0;
      end

      // Bank groups
      for (int g = 0; g < NumBankGroups; g++) begin
        logic act_group, rd_group, wr_group;
        act_group = act_here && pa_dec_q.group[g];
        rd_group  = rd_here && cas_dec_q.group[g];
        wr_group  = wr_here && cas_dec_q.group[g];

        rrd_l_now[r][g]   = act_group ? pick(load_q.rrd_l, pa_phase) : count(rrd_l_q[r][g]);
        rd_rd_l_now[r][g] = rd_group ? pick(load_q.ccd_l, cas_phase) : count(rd_rd_l_q[r][g]);
        rd_wr_l_now[r][g] = rd_group ? pick(load_q.rtw_l, cas_phase) : count(rd_wr_l_q[r][g]);
        wr_rd_l_now[r][g] = wr_group ? pick(load_q.wtr_l, cas_phase) : count(wr_rd_l_q[r][g]);
        wr_wr_l_now[r][g] = wr_group ? pick(load_q.ccd_l, cas_phase) : count(wr_wr_l_q[r][g]);
      end

      // Activates
      rrd_s_now[r]  = act_here ? pick(load_q.rrd_s, pa_phase) : count(rrd_s_q[r]);
      faw_now[r][0] = act_here ? pick(load_q.faw, pa_phase) : count(faw_q[r][0]);
      for (int k = 1; k < 4; k++) begin
        faw_now[r][k] = act_here ? count(faw_q[r][k-1]) : count(faw_q[r][k]);
      end
      ras_any_now[r] = act_here ? pick(load_q.ras, pa_phase) : count(ras_any_q[r]);

      // Column commands
      rd_rd_s_now[r] = rd_here ? pick(load_q.ccd_s, cas_phase) : count(rd_rd_s_q[r]);
      rd_wr_s_now[r] = rd_here ? pick(load_q.rtw_s, cas_phase) : count(rd_wr_s_q[r]);
      wr_rd_s_now[r] = wr_here ? pick(load_q.wtr_s, cas_phase) : count(wr_rd_s_q[r]);
      wr_wr_s_now[r] = wr_here ? pick(load_q.ccd_s, cas_phase) : count(wr_wr_s_q[r]);
      rtp_any_now[r] = rd_here ? pick(load_q.rtp, cas_phase) : count(rtp_any_q[r]);
      wr_any_now[r] = wr_here ? pick(load_q.wr_pre, cas_phase) : count(wr_any_q[r]);
      rdpden_now[r] = rd_here ? pick(load_q.rdpden, cas_phase) : count(rdpden_q[r]);
      wrpden_now[r] = wr_here ? pick(load_q.wrpden, cas_phase) : count(wrpden_q[r]);

      // Precharge, refresh, power and mode registers
      rp_any_now[r] = pre_any ? pick(load_q.rp, pa_phase) : count(rp_any_q[r]);
      rfc_now[r] = pa_dec_q.refresh[r] ? pick_long(load_q.rfc, pa_phase) : count_long(rfc_q[r]);
      xp_now[r] = pa_dec_q.pdx[r] ? pick(load_q.xp, pa_phase) : count(xp_q[r]);
      cke_hi_now[r] = pa_dec_q.pdx[r] ? pick(load_q.cke, pa_phase) : count(cke_hi_q[r]);
      cke_lo_now[r] = pa_dec_q.pde[r] ? pick(load_q.cke, pa_phase) : count(cke_lo_q[r]);
      ckesr_now[r] = pa_dec_q.sre[r] ? pick(load_q.ckesr, pa_phase) : count(ckesr_q[r]);
      xs_now[r] = pa_dec_q.srx[r] ? pick_long(load_q.xs, pa_phase) : count_long(xs_q[r]);
      xsdll_now[r] = pa_dec_q.srx[r] ? pick_long(load_q.xsdll, pa_phase) :
                                       count_long(xsdll_q[r]);
      mod_now[r] = pa_dec_q.mrs[r] ? pick(load_q.mod, pa_phase) : count(mod_q[r]);
      mrd_now[r] = pa_dec_q.mrs[r] ? pick(load_q.mrd, pa_phase) : count(mrd_q[r]);
      zqcs_now[r] = pa_dec_q.zq[r] ? pick(load_q.zqcs, pa_phase) : count(zqcs_q[r]);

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
        own_rrd_s_now[p]  = pick(load_q.rrd_s, pa_phase);
        own_rrd_l_now[p]  = pick(load_q.rrd_l, pa_phase);
        own_faw_now[p]    = pick(load_q.faw, pa_phase);
        own_act_bg_now[p] = pa_dec_q.bg;
      end else begin
        own_rrd_s_now[p] = count(own_rrd_s_q[p]);
        own_rrd_l_now[p] = count(own_rrd_l_q[p]);
        own_faw_now[p]   = count(own_faw_q[p]);
      end
      if (cas_dec_q.own[p]) begin
        own_rd_same_now[p]  = cas_dec_q.write ? pick(load_q.wtr_l, cas_phase) :
                                                pick(load_q.own_rd_rd, cas_phase);
        own_rd_other_now[p] = cas_dec_q.write ? pick(load_q.wtr_s, cas_phase) :
                                                pick(load_q.own_rd_rd, cas_phase);
        own_wr_now[p]       = cas_dec_q.write ? pick(load_q.own_wr_wr, cas_phase) :
                                                pick(load_q.own_rd_wr, cas_phase);
        own_cas_bg_now[p]   = cas_dec_q.bg;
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
          bus_q[o][c] <= cas_issue_i.valid ? bus_tab_q[cas_issue_i.cmd == CmdWr][cas_issue_i.phase][o][c] : bus_count(bus_q[o][c]);
        end
      end
      for (int c = 0; c < 2; c++) begin
        follow_q[c] <= cas_issue_i.valid || (follow_q[c] && (bus_q[1][c] >= phase_num_t'(NumPhases)));
      end
      if (cas_issue_i.valid) last_rank_q <= rank_idx_t'(cas_issue_i.rank);
    end
  end

  // ===========================================================================
  // Earliest phases of the next cycle per bank, group and rank
  // ===========================================================================
  function automatic phase_num_t wait_of(input cnt_t value);
    return phase_sat(limit_t'(count(value)));
  endfunction

  function automatic phase_num_t wait_long(input long_t value);
    return phase_sat(limit_t'(count_long(value)));
  endfunction

  function automatic phase_num_t later(input phase_num_t a, input phase_num_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic phase_num_t wait_less(input cnt_t value, input limit_t offset);
    limit_t left;
    left = limit_t'(count(value));
    return phase_sat((left > offset) ? left - offset : '0);
  endfunction

  // Legal phases of the next cycle compare each counter with a constant
  // instead of taking the latest of the waits, which keeps the chain of
  // comparators off the PRE/ACT path.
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

  function automatic phase_mask_t after_less(input cnt_t value, input limit_t [NumPhases-1:0] bound);
    phase_mask_t mask;
    for (int q = 0; q < NumPhases; q++) mask[q] = (limit_t'(value) <= bound[q]);
    return mask;
  endfunction

  // Counter values at which phase q of the next cycle is past tRCD or tRAS.
  // They follow the limits one more cycle late, which the drained copy of the
  // set allows as well.
  limit_t [NumPhases-1:0] rcd_bound_q, ras_bound_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rcd_bound_q <= '0;
      ras_bound_q <= '0;
    end else begin
      for (int q = 0; q < NumPhases; q++) begin
        rcd_bound_q[q] <= limit_q.rc_rcd + limit_t'(q + NumPhases);
        ras_bound_q[q] <= limit_q.rc_ras + limit_t'(q + NumPhases);
      end
    end
  end

  // Earliest data start of a CAS, for the follow test of level 2
  phase_num_t  bank_cas   [Ranks][     NumBanks];
  phase_num_t  group_rd   [Ranks][NumBankGroups];
  phase_num_t  group_wr   [Ranks][NumBankGroups];
  phase_num_t  rank_rd    [Ranks];
  phase_num_t  rank_wr    [Ranks];

  // Legal phases
  phase_mask_t bank_cas_m [Ranks][     NumBanks];
  phase_mask_t bank_pre_m [Ranks][     NumBanks];
  phase_mask_t bank_act_m [Ranks][     NumBanks];
  phase_mask_t group_act_m[Ranks][NumBankGroups];
  phase_mask_t group_rd_m [Ranks][NumBankGroups];
  phase_mask_t group_wr_m [Ranks][NumBankGroups];
  phase_mask_t rank_rd_m  [Ranks];
  phase_mask_t rank_wr_m  [Ranks];
  phase_mask_t rank_act_m [Ranks];
  phase_mask_t rank_pre_m [Ranks];
  phase_mask_t rank_faw_m [Ranks];
  phase_mask_t rank_faw2_m[Ranks];
  phase_mask_t rank_prea_m[Ranks];
  phase_mask_t rank_idle_m[Ranks];  // REF, ZQ and SRE
  phase_mask_t rank_mrs_m [Ranks];
  phase_mask_t rank_pde_m [Ranks];
  phase_mask_t rank_pdx_m [Ranks];
  phase_mask_t rank_srx_m [Ranks];
  logic        rank_up    [Ranks];
  logic        rank_closed[Ranks];

  always_comb begin
    for (int r = 0; r < Ranks; r++) begin
      phase_num_t  base;
      phase_mask_t base_m, common_m, ready_rd_m;

      for (int b = 0; b < NumBanks; b++) begin
        bank_cas[r][b]   = wait_less(rc_now[r][b], limit_q.rc_rcd);
        bank_cas_m[r][b] = after_less(rc_now[r][b], rcd_bound_q);
        bank_pre_m[r][b] = after_less(rc_now[r][b], ras_bound_q) & after_of(rtp_now[r][b]) &
                           after_of(wr_now[r][b]);
        bank_act_m[r][b] = after_of(rc_now[r][b]) & after_of(rp_now[r][b]);
      end

      for (int g = 0; g < NumBankGroups; g++) begin
        group_rd[r][g]    = later(wait_of(rd_rd_l_now[r][g]), wait_of(wr_rd_l_now[r][g]));
        group_wr[r][g]    = later(wait_of(rd_wr_l_now[r][g]), wait_of(wr_wr_l_now[r][g]));
        group_act_m[r][g] = after_of(rrd_l_now[r][g]);
        group_rd_m[r][g]  = after_of(rd_rd_l_now[r][g]) & after_of(wr_rd_l_now[r][g]);
        group_wr_m[r][g]  = after_of(rd_wr_l_now[r][g]) & after_of(wr_wr_l_now[r][g]);
      end

      // Refresh, power-down exit, ZQ and self-refresh exit
      base = later(later(wait_long(rfc_now[r]), wait_of(xp_now[r])), wait_of(zqcs_now[r]));
      rank_rd[r] = later(later(base, wait_long(xsdll_now[r])),
                         later(wait_of(mod_now[r]),
                               later(wait_of(rd_rd_s_now[r]), wait_of(wr_rd_s_now[r]))));
      rank_wr[r] = later(later(later(base, wait_long(xs_now[r])), wait_of(mod_now[r])),
                         later(wait_of(rd_wr_s_now[r]), wait_of(wr_wr_s_now[r])));

      base_m = after_long(rfc_now[r]) & after_of(xp_now[r]) & after_of(zqcs_now[r]);
      common_m = base_m & after_long(xs_now[r]) & after_of(mod_now[r]);

      rank_rd_m[r] = base_m & after_long(xsdll_now[r]) & after_of(mod_now[r]) &
                     after_of(rd_rd_s_now[r]) & after_of(wr_rd_s_now[r]);
      rank_wr_m[r] = common_m & after_of(rd_wr_s_now[r]) & after_of(wr_wr_s_now[r]);
      rank_act_m[r] = common_m & after_of(rrd_s_now[r]);
      rank_pre_m[r] = common_m;
      rank_faw_m[r] = after_of(faw_now[r][3]);
      rank_faw2_m[r] = after_of(faw_now[r][2]);
      rank_prea_m[r] = common_m & after_of(ras_any_now[r]) & after_of(rtp_any_now[r]) &
                       after_of(wr_any_now[r]);
      rank_idle_m[r] = common_m & after_of(rp_any_now[r]);
      rank_mrs_m[r] = base_m & after_long(xs_now[r]) & after_of(rp_any_now[r]) &
                      after_of(mrd_now[r]);
      rank_pde_m[r] = common_m & after_of(rdpden_now[r]) & after_of(wrpden_now[r]) &
                      after_of(cke_hi_now[r]);
      rank_pdx_m[r] = after_of(cke_lo_now[r]);
      rank_srx_m[r] = after_of(ckesr_now[r]);
      rank_up[r] = (power_now[r] == PowerUp);
      rank_closed[r] = (open_now[r] == '0);

      // Readiness at level 2
      ready_rd_m = base_m & after_long(xsdll_now[r]) & after_of(mod_now[r]);
      cas_ready_o[r][0] = rank_up[r] && ready_rd_m[NumPhases-1];
      cas_ready_o[r][1] = rank_up[r] && common_m[NumPhases-1];
    end
  end

  // ===========================================================================
  // Candidate evaluation for the next cycle
  // ===========================================================================
  // A command is active when phase 3 of the next cycle meets its own
  // constraints, that is when its own wait is below NumPhases.
  typedef struct packed {
    logic        ok;        // bank and power state allow the command
    logic        up;        // CKE high, or the command raises it
    phase_mask_t own;       // own constraints
    phase_mask_t all;       // every constraint but the data bus and FAW
    phase_mask_t faw;
    phase_mask_t faw_alt;
    phase_num_t  early;     // CAS only: every constraint but the data bus
  } probe_t;

  function automatic eval_t finish(input probe_t pr);
    eval_t ev;
    logic  legal;
    legal       = pr.ok && pr.up;
    ev.active   = pr.ok && pr.own[NumPhases-1];
    ev.early    = legal ? pr.early : phase_num_t'(PhaseMax);
    ev.mask     = legal ? (pr.all & pr.faw) : '0;
    ev.mask_act = legal ? (pr.all & pr.faw_alt) : '0;
    return ev;
  endfunction

  // A PRE, ACT or CAS of rank r to a bank
  function automatic probe_t bank_probe(input cmd_e cmd, input logic valid, input rank_idx_t r,
                                        input bg_t bg, input ba_t ba);
    probe_t pr;
    bank_t  b;
    b          = {bg, ba};
    pr         = '0;
    pr.up      = rank_up[r];
    pr.own     = '1;
    pr.all     = '1;
    pr.faw     = '1;
    pr.faw_alt = '1;
    unique case (cmd)
      CmdAct: begin
        pr.ok      = valid && !open_now[r][b];
        pr.own     = bank_act_m[r][b];
        pr.all     = bank_act_m[r][b] & group_act_m[r][bg] & rank_act_m[r];
        pr.faw     = rank_faw_m[r];
        pr.faw_alt = rank_faw2_m[r];
      end
      CmdPre: begin
        pr.ok  = valid;
        pr.own = bank_pre_m[r][b];
        pr.all = bank_pre_m[r][b] & rank_pre_m[r];
      end
      CmdRd: begin
        pr.ok    = valid && open_now[r][b];
        pr.own   = bank_cas_m[r][b];
        pr.all   = bank_cas_m[r][b] & group_rd_m[r][bg] & rank_rd_m[r];
        pr.early = later(bank_cas[r][b], later(group_rd[r][bg], rank_rd[r]));
      end
      CmdWr: begin
        pr.ok    = valid && open_now[r][b];
        pr.own   = bank_cas_m[r][b];
        pr.all   = bank_cas_m[r][b] & group_wr_m[r][bg] & rank_wr_m[r];
        pr.early = later(bank_cas[r][b], later(group_wr[r][bg], rank_wr[r]));
      end
      default: pr.ok = 1'b0;
    endcase
    return pr;
  endfunction

  // Hard heads: bank, group and rank limits plus the requestor's own history
  always_comb begin
    for (int p = 0; p < Requestors; p++) begin
      probe_t      pr;
      phase_num_t  own_wait;
      phase_mask_t own_mask;
      bg_t         bg;

      bg = hard_i[p].bg;
      pr =
          bank_probe(hard_i[p].cmd, hard_i[p].valid, rank_idx_t'(hard_i[p].rank), bg, hard_i[p].ba);

      own_wait = '0;
      unique case (hard_i[p].cmd)
        CmdAct: begin
          own_mask = (own_act_bg_now[p] == bg) ? after_of(own_rrd_l_now[p]) :
                                                 after_of(own_rrd_s_now[p]);
          own_mask = own_mask & after_of(own_faw_now[p]);
        end
        CmdRd: begin
          own_wait = (own_cas_bg_now[p] == bg) ? wait_of(own_rd_same_now[p]) :
                                                 wait_of(own_rd_other_now[p]);
          own_mask = (own_cas_bg_now[p] == bg) ? after_of(own_rd_same_now[p]) :
                                                 after_of(own_rd_other_now[p]);
        end
        CmdWr: begin
          own_wait = wait_of(own_wr_now[p]);
          own_mask = after_of(own_wr_now[p]);
        end
        default: own_mask = '1;
      endcase

      pr.own   = pr.own & own_mask;
      pr.all   = pr.all & own_mask;
      pr.early = later(pr.early, own_wait);
      hard_eval_o[p] = finish(pr);
    end
  end

  // Soft candidates of each soft rank
  always_comb begin
    for (int r = 0; r < Ranks; r++) begin
      for (int k = 0; k < 2; k++) begin
        soft_cas_eval_o[r][k] = finish(
          bank_probe(
            soft_cas_i[r][k].cmd,
            soft_cas_i[r][k].valid,
            rank_idx_t'(r),
            soft_cas_i[r][k].bg,
            soft_cas_i[r][k].ba)
        );
        soft_pa_eval_o[r][k] = finish(
          bank_probe(
            soft_pa_i[r][k].cmd,
            soft_pa_i[r][k].valid,
            rank_idx_t'(r),
            soft_pa_i[r][k].bg,
            soft_pa_i[r][k].ba)
        );
      end
    end
  end

  // Maintenance commands
  always_comb begin
    for (int r = 0; r < Ranks; r++) begin
      probe_t pr;
      pr         = '0;
      pr.up      = rank_up[r];
      pr.own     = '1;
      pr.all     = '1;
      pr.faw     = '1;
      pr.faw_alt = '1;
      unique case (maint_i[r].cmd)
        CmdPrea: begin
          pr.ok  = 1'b1;
          pr.all = rank_prea_m[r];
        end
        CmdRef, CmdZqcs, CmdZqcl, CmdSre: begin
          pr.ok  = rank_closed[r];
          pr.all = rank_idle_m[r];
        end
        CmdMrs: begin
          pr.ok  = rank_closed[r];
          pr.all = rank_mrs_m[r];
        end
        CmdPde: begin
          pr.ok  = 1'b1;
          pr.all = rank_pde_m[r];
        end
        CmdPdx: begin
          pr.ok  = (power_now[r] == PowerDown);
          pr.up  = 1'b1;
          pr.all = rank_pdx_m[r];
        end
        CmdSrx: begin
          pr.ok  = (power_now[r] == PowerSelf);
          pr.up  = 1'b1;
          pr.all = rank_srx_m[r];
        end
        default: pr.ok = 1'b0;
      endcase
      pr.ok = pr.ok && maint_i[r].valid;
      maint_eval_o[r] = finish(pr);
    end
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
  logic long_fit, bank_fit, rank_fit, cas_after_rcd, act_after_rp, act_after_own_faw, issue_act;
  rank_idx_t issue_cas_rank, issue_pa_rank;
  bank_t issue_cas_bank, issue_pa_bank;

  assign issue_act      = pa_issue_i.valid && (pa_issue_i.cmd == CmdAct);
  assign issue_cas_rank = rank_idx_t'(cas_issue_i.rank);
  assign issue_pa_rank  = rank_idx_t'(pa_issue_i.rank);
  assign issue_cas_bank = {cas_issue_i.bg, cas_issue_i.ba};
  assign issue_pa_bank  = {pa_issue_i.bg, pa_issue_i.ba};

  always_comb begin
    long_fit = (limit_q.rfc <= LongFit) && (limit_q.xs <= LongFit) && (limit_q.xsdll <= LongFit);
    bank_fit      = (limit_q.rc <= CntFit) && (limit_q.ras <= CntFit) &&
                    (limit_q.wr_pre <= CntFit) && (limit_q.rp <= CntFit) &&
                    (limit_q.rtp <= CntFit);
    rank_fit      = (limit_q.faw <= CntFit) && (limit_q.wtr_l <= CntFit) &&
                    (limit_q.rtw_l <= CntFit) && (limit_q.zqcs <= CntFit) &&
                    (limit_q.mod <= CntFit) && (limit_q.wrpden <= CntFit) &&
                    (limit_q.rdpden <= CntFit) && (limit_q.xp <= CntFit) &&
                    (limit_q.own_rd_wr <= CntFit);
    cas_after_rcd = limit_t'(rc_now[issue_cas_rank][issue_cas_bank]) <=
                    limit_t'(cas_issue_i.phase) + limit_q.rc_rcd;
    act_after_rp  = (rp_now[issue_pa_rank][issue_pa_bank] <= cnt_t'(pa_issue_i.phase)) &&
                    (rc_now[issue_pa_rank][issue_pa_bank] <= cnt_t'(pa_issue_i.phase));
    act_after_own_faw = (pa_issue_i.src != SrcHard) ||
                        (own_faw_now[req_idx_t'(pa_issue_i.id)] <= cnt_t'(pa_issue_i.phase));
  end

  `VD_ASSERT(a_long_fit, long_fit, clk_i, rst_ni)
  `VD_ASSERT(a_bank_fit, bank_fit, clk_i, rst_ni)
  `VD_ASSERT(a_rank_fit, rank_fit, clk_i, rst_ni)
  // tRCD and tRAS are read from the tRC counter
  `VD_ASSERT(a_rc_covers, (timing_i.rc >= timing_i.ras) && (timing_i.ras >= timing_i.rcd), clk_i,
             rst_ni)
  `VD_ASSERT(a_act_to_closed_bank, !issue_act || !open_now[issue_pa_rank][issue_pa_bank], clk_i,
             rst_ni)
  `VD_ASSERT(a_cas_to_open_bank, !cas_issue_i.valid || open_now[issue_cas_rank][issue_cas_bank],
             clk_i, rst_ni)
  `VD_ASSERT(a_cas_cke_high, !cas_issue_i.valid || (power_now[issue_cas_rank] == PowerUp), clk_i,
             rst_ni)
  `VD_ASSERT(a_cas_after_rcd, !cas_issue_i.valid || cas_after_rcd, clk_i, rst_ni)
  `VD_ASSERT(a_act_after_rp, !issue_act || act_after_rp, clk_i, rst_ni)
  `VD_ASSERT(a_act_after_own_faw, !issue_act || act_after_own_faw, clk_i, rst_ni)
`endif

endmodule
