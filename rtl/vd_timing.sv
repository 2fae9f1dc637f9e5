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
    input logic                                 clk_i,
    // Assertions read the reset synchronously in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic                                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input vd_reg_pkg::timing_t                  timing_i,
    input rank_t               [Requestors-1:0] rank_of_i, // rank of each hard requestor

    // Candidates of the next decision cycle
    input  cand_t      [Requestors-1:0]      hard_i,
    input  cand_t      [     Ranks-1:0][1:0] soft_cas_i,
    input  cand_t      [     Ranks-1:0][1:0] soft_pa_i,
    input  maint_req_t [     Ranks-1:0]      maint_i,
    output eval_t      [Requestors-1:0]      hard_eval_o,
    output eval_t      [     Ranks-1:0][1:0] soft_cas_eval_o,
    output eval_t      [     Ranks-1:0][1:0] soft_pa_eval_o,
    output eval_t      [     Ranks-1:0]      maint_eval_o,

    // Decision of the current cycle, whole and by rank
    input issue_t                  cas_issue_i,
    input issue_t                  pa_issue_i,
    input issue_t      [Ranks-1:0] cas_offer_i,
    input issue_t      [Ranks-1:0] pa_offer_i,
    input logic        [Ranks-1:0] cas_grant_i,
    input phase_mask_t             cas_phase_i,
    input logic        [Ranks-1:0] pa_grant_i,
    input phase_mask_t             pa_phase_i,

    // Current cycle: effect of the previous decision and data bus limits
    output effect_tab_t                          effect_o,
    output phase_num_t  [              1:0][1:0] bus_o,        // [other rank][write]
    output logic        [              1:0]      follow_ok_o,  // tRTR point not yet passed
    output logic        [$clog2(Ranks)-1:0]      last_rank_o,

    // Next cycle: rank limits outside the CAS-to-CAS spacing are met
    output logic [Ranks-1:0][1:0] cas_ready_o  // [rank][write]
);

  localparam int unsigned RankWidth = $clog2(Ranks);

  typedef logic [RankWidth-1:0] rank_idx_t;

  // ===========================================================================
  // Limits and constraint state
  // ===========================================================================
  limit_t                                                           rc_rcd;
  bus_tab_t                                                         bus_tab;
  logic         [    NumLoads-1:0][NumPhases-1:0][    CntWidth-1:0] load;
  logic         [NumLongLoads-1:0][NumPhases-1:0][LongCntWidth-1:0] load_long;
  limit_t       [    PhaseMax-1:0]                                  rcd_bound;
  limit_t       [   NumPhases-1:0]                                  ras_bound;
  phase_mask_t  [    NumLoads-1:0][NumPhases-1:0]                   load_after;
  phase_mask_t  [NumLongLoads-1:0][NumPhases-1:0]                   load_long_after;
  phase_mask_t  [   NumPhases-1:0]                                  ras_after;
  phase_reach_t [   NumPhases-1:0]                                  rcd_reach;
  logic         [    PhaseMax-1:0][   CntWidth:0]                   rcd_within;
  logic         [       Ranks-1:0][NumPhases-1:0][      CntWidth:0] ras_within;
  rank_view_t   [       Ranks-1:0]                                  rank;
  own_view_t    [  Requestors-1:0]                                  own;

  vd_timing_limit #(
    .CntWidth    (CntWidth),
    .LongCntWidth(LongCntWidth),
    .RasCopies   (Ranks)
  ) u_limit (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .timing_i         (timing_i),
    .rc_rcd_o         (rc_rcd),
    .effect_o         (effect_o),
    .bus_tab_o        (bus_tab),
    .load_o           (load),
    .load_long_o      (load_long),
    .rcd_bound_o      (rcd_bound),
    .ras_bound_o      (ras_bound),
    .load_after_o     (load_after),
    .load_long_after_o(load_long_after),
    .ras_after_o      (ras_after),
    .rcd_reach_o      (rcd_reach),
    .rcd_within_o     (rcd_within),
    .ras_within_o     (ras_within)
  );

  vd_timing_state #(
    .Ranks       (Ranks),
    .Requestors  (Requestors),
    .CntWidth    (CntWidth),
    .LongCntWidth(LongCntWidth)
  ) u_state (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .rc_rcd_i         (rc_rcd),
    .bus_tab_i        (bus_tab),
    .load_i           (load),
    .load_long_i      (load_long),
    .rcd_bound_i      (rcd_bound),
    .ras_bound_i      (ras_bound),
    .load_after_i     (load_after),
    .load_long_after_i(load_long_after),
    .ras_after_i      (ras_after),
    .rcd_reach_i      (rcd_reach),
    .rcd_within_i     (rcd_within),
    .ras_within_i     (ras_within),
    .cas_issue_i      (cas_issue_i),
    .pa_issue_i       (pa_issue_i),
    .cas_offer_i      (cas_offer_i),
    .pa_offer_i       (pa_offer_i),
    .cas_grant_i      (cas_grant_i),
    .cas_phase_i      (cas_phase_i),
    .pa_grant_i       (pa_grant_i),
    .pa_phase_i       (pa_phase_i),
    .bus_o            (bus_o),
    .follow_ok_o      (follow_ok_o),
    .last_rank_o      (last_rank_o),
    .rank_o           (rank),
    .own_o            (own),
    .cas_ready_o      (cas_ready_o)
  );

  // ===========================================================================
  // Candidate evaluation for the next cycle
  // ===========================================================================
  // A command is active when phase 3 of the next cycle meets its own
  // constraints, that is when its own wait is below NumPhases.
  typedef struct packed {
    logic         ok;       // bank and power state allow the command
    logic         up;       // CKE high, or the command raises it
    phase_mask_t  own;      // own constraints
    phase_mask_t  all;      // every constraint but the data bus and FAW
    phase_mask_t  faw;
    phase_mask_t  faw_alt;
    phase_reach_t early;    // CAS only: every constraint but the data bus
  } probe_t;

  function automatic eval_t finish(input probe_t pr);
    eval_t ev;
    logic  legal;
    legal       = pr.ok && pr.up;
    ev.active   = pr.ok && pr.own[NumPhases-1];
    ev.early    = legal ? pr.early : '0;
    ev.mask     = legal ? (pr.all & pr.faw) : '0;
    ev.mask_act = legal ? (pr.all & pr.faw_alt) : '0;
    return ev;
  endfunction

  // A PRE, ACT or CAS to a bank of the rank whose view is given. The
  // maintenance masks of the view are not read here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic probe_t bank_probe(input cmd_e cmd, input logic valid, input rank_view_t view,
                                        input bg_t bg, input ba_t ba);
    probe_t pr;
    bank_t  b;
    b          = {bg, ba};
    pr         = '0;
    pr.up      = (view.power == PowerUp);
    pr.own     = '1;
    pr.all     = '1;
    pr.faw     = '1;
    pr.faw_alt = '1;
    pr.early   = '1;
    unique case (cmd)
      CmdAct: begin
        pr.ok      = valid && !view.open[b];
        pr.own     = view.bank_act_m[b];
        pr.all     = view.bank_act_m[b] & view.group_act_m[bg] & view.act_m;
        pr.faw     = view.faw_m;
        pr.faw_alt = view.faw2_m;
      end
      CmdPre: begin
        pr.ok  = valid;
        pr.own = view.bank_pre_m[b];
        pr.all = view.bank_pre_m[b] & view.pre_m;
      end
      CmdRd: begin
        pr.ok    = valid && view.open[b];
        pr.own   = view.bank_cas_m[b];
        pr.all   = view.bank_cas_m[b] & view.group_rd_m[bg] & view.rd_m;
        pr.early = view.bank_cas[b] & view.group_rd[bg] & view.rd;
      end
      CmdWr: begin
        pr.ok    = valid && view.open[b];
        pr.own   = view.bank_cas_m[b];
        pr.all   = view.bank_cas_m[b] & view.group_wr_m[bg] & view.wr_m;
        pr.early = view.bank_cas[b] & view.group_wr[bg] & view.wr;
      end
      default: pr.ok = 1'b0;
    endcase
    return pr;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A hard requestor's heads all go to the rank that the configuration gives
  // it, which changes only while the controller is quiesced for a commit.
  // The rank of each is kept here decoded, so the view of that rank is
  // selected from a register and a head's own fields only pick the bank.
  // Like the limit tables, the copy follows the configuration a cycle late.
  logic [Requestors-1:0][Ranks-1:0] rank_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_sel_q <= '0;
    end else begin
      for (int p = 0; p < Requestors; p++) begin
        rank_sel_q[p] <= Ranks'(1) << rank_idx_t'(rank_of_i[p]);
      end
    end
  end

  function automatic rank_view_t view_of(input logic [Ranks-1:0] sel);
    rank_view_t view;
    view = '0;
    for (int r = 0; r < Ranks; r++) view = view | (sel[r] ? rank[r] : '0);
    return view;
  endfunction

  // Hard heads: bank, group and rank limits plus the requestor's own history
  always_comb begin
    for (int p = 0; p < Requestors; p++) begin
      probe_t       pr;
      phase_reach_t own_wait;
      phase_mask_t  own_mask;
      bg_t          bg;

      bg = hard_i[p].bg;
      pr = bank_probe(hard_i[p].cmd, hard_i[p].valid, view_of(rank_sel_q[p]), bg, hard_i[p].ba);

      own_wait = '1;
      unique case (hard_i[p].cmd)
        CmdAct: begin
          own_mask = (own[p].act_bg == bg) ? own[p].act_same_m : own[p].act_other_m;
          own_mask = own_mask & own[p].faw_m;
        end
        CmdRd: begin
          own_wait = (own[p].cas_bg == bg) ? own[p].rd_same : own[p].rd_other;
          own_mask = (own[p].cas_bg == bg) ? own[p].rd_same_m : own[p].rd_other_m;
        end
        CmdWr: begin
          own_wait = own[p].wr;
          own_mask = own[p].wr_m;
        end
        default: own_mask = '1;
      endcase

      pr.own         = pr.own & own_mask;
      pr.all         = pr.all & own_mask;
      pr.early       = pr.early & own_wait;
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
            rank[r],
            soft_cas_i[r][k].bg,
            soft_cas_i[r][k].ba)
        );
        soft_pa_eval_o[r][k] = finish(
          bank_probe(
            soft_pa_i[r][k].cmd,
            soft_pa_i[r][k].valid,
            rank[r],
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
      pr.up      = (rank[r].power == PowerUp);
      pr.own     = '1;
      pr.all     = '1;
      pr.faw     = '1;
      pr.faw_alt = '1;
      unique case (maint_i[r].cmd)
        CmdPrea: begin
          pr.ok  = 1'b1;
          pr.all = rank[r].prea_m;
        end
        CmdRef, CmdZqcs, CmdZqcl, CmdSre: begin
          pr.ok  = rank[r].closed;
          pr.all = rank[r].idle_m;
        end
        CmdMrs: begin
          pr.ok  = rank[r].closed;
          pr.all = rank[r].mrs_m;
        end
        CmdPde: begin
          pr.ok  = 1'b1;
          pr.all = rank[r].pde_m;
        end
        CmdPdx: begin
          pr.ok  = (rank[r].power == PowerDown);
          pr.up  = 1'b1;
          pr.all = rank[r].pdx_m;
        end
        CmdSrx: begin
          pr.ok  = (rank[r].power == PowerSelf);
          pr.up  = 1'b1;
          pr.all = rank[r].srx_m;
        end
        default: pr.ok = 1'b0;
      endcase
      pr.ok           = pr.ok && maint_i[r].valid;
      maint_eval_o[r] = finish(pr);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef VD_NO_ASSERT
  logic issue_act;
  rank_idx_t issue_cas_rank, issue_pa_rank;
  bank_t issue_cas_bank, issue_pa_bank;

  assign issue_act      = pa_issue_i.valid && (pa_issue_i.cmd == CmdAct);
  assign issue_cas_rank = rank_idx_t'(cas_issue_i.rank);
  assign issue_pa_rank  = rank_idx_t'(pa_issue_i.rank);
  assign issue_cas_bank = {cas_issue_i.bg, cas_issue_i.ba};
  assign issue_pa_bank  = {pa_issue_i.bg, pa_issue_i.ba};

  `VD_ASSERT(a_act_to_closed_bank, !issue_act || !rank[issue_pa_rank].open[issue_pa_bank], clk_i,
             rst_ni)
  `VD_ASSERT(a_cas_to_open_bank, !cas_issue_i.valid || rank[issue_cas_rank].open[issue_cas_bank],
             clk_i, rst_ni)
  `VD_ASSERT(a_cas_cke_high, !cas_issue_i.valid || (rank[issue_cas_rank].power == PowerUp), clk_i,
             rst_ni)
`endif

endmodule
