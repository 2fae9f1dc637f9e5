// =============================================================================
// vd_timing_pkg.sv : scheduling core types and phase arithmetic
// =============================================================================

package vd_timing_pkg;

  import vd_pkg::*;

  // ---------------------------------------------------------------------------
  // Phase numbers
  // ---------------------------------------------------------------------------
  // Earliest legal phases are counted in nCK from the start of a decision
  // cycle and saturate at PhaseMax, which the data bus never reaches.
  localparam int unsigned PhaseNumWidth = 5;
  localparam int unsigned PhaseMax = (1 << PhaseNumWidth) - 1;
  localparam int unsigned LimitWidth = 12;

  typedef logic [PhaseNumWidth-1:0] phase_num_t;
  typedef logic [LimitWidth-1:0] limit_t;
  typedef logic [NumPhases-1:0] phase_mask_t;

  // Earliest phase as a thermometer: bit k is set when phase k is reached.
  // PhaseMax is always reached and has no bit. The latest of several waits
  // is then the AND of their thermometers, which needs no comparator chain.
  typedef logic [PhaseMax-1:0] phase_reach_t;

  // ---------------------------------------------------------------------------
  // Evaluation of one candidate for the next decision cycle
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic         active;    // own constraints met in the next cycle
    phase_mask_t  mask;      // legal phases, no ACT in the current cycle
    phase_mask_t  mask_act;  // legal phases, ACT of this rank in the current cycle
    phase_reach_t early;     // earliest phase, data bus and current cycle aside
  } eval_t;

  // ---------------------------------------------------------------------------
  // Effect of the previous decision on the current cycle
  // ---------------------------------------------------------------------------
  typedef phase_num_t [1:0][1:0][1:0][NumPhases-1:0] cas_cas_tab_t;  // same bg, prev wr, wr, phase
  typedef phase_num_t [1:0][NumPhases-1:0] cas_pre_tab_t;  // prev wr, phase
  typedef phase_num_t [1:0][NumPhases-1:0] act_act_tab_t;  // same bg, phase
  typedef phase_num_t [1:0][NumPhases-1:0][1:0][1:0] bus_tab_t;  // prev wr, phase, other rank, wr

  typedef struct packed {
    cas_cas_tab_t cas_cas;
    cas_pre_tab_t cas_pre;
    act_act_tab_t act_act;
  } effect_tab_t;

  // ---------------------------------------------------------------------------
  // Constraints of the active timing set
  // ---------------------------------------------------------------------------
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

  // Counter reload values, one table of phases per limit
  typedef enum int unsigned {
    LoadRc,
    LoadRp,
    LoadRtp,
    LoadWrPre,
    LoadRas,
    LoadRrdS,
    LoadRrdL,
    LoadFaw,
    LoadCcdS,
    LoadCcdL,
    LoadRtwS,
    LoadRtwL,
    LoadWtrS,
    LoadWtrL,
    LoadRdpden,
    LoadWrpden,
    LoadXp,
    LoadCke,
    LoadCkesr,
    LoadMod,
    LoadMrd,
    LoadZqcs,
    LoadOwnRdRd,
    LoadOwnRdWr,
    LoadOwnWrWr,
    NumLoads
  } load_e;

  typedef enum int unsigned {
    LoadRfc,
    LoadXs,
    LoadXsdll,
    NumLongLoads
  } load_long_e;

  // ---------------------------------------------------------------------------
  // Constraint state seen by the evaluation of the next cycle
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PowerUp   = 2'd0,
    PowerDown = 2'd1,
    PowerSelf = 2'd2
  } power_e;

  // Earliest phases (waits) and legal phases (masks) of one rank
  typedef struct packed {
    phase_reach_t [NumBanks-1:0]      bank_cas;
    phase_mask_t [NumBanks-1:0]       bank_cas_m;
    phase_mask_t [NumBanks-1:0]       bank_pre_m;
    phase_mask_t [NumBanks-1:0]       bank_act_m;
    phase_reach_t [NumBankGroups-1:0] group_rd;
    phase_reach_t [NumBankGroups-1:0] group_wr;
    phase_mask_t [NumBankGroups-1:0]  group_act_m;
    phase_mask_t [NumBankGroups-1:0]  group_rd_m;
    phase_mask_t [NumBankGroups-1:0]  group_wr_m;
    phase_reach_t                     rd;
    phase_reach_t                     wr;
    phase_mask_t                      rd_m;
    phase_mask_t                      wr_m;
    phase_mask_t                      act_m;
    phase_mask_t                      pre_m;
    phase_mask_t                      faw_m;
    phase_mask_t                      faw2_m;
    phase_mask_t                      prea_m;
    phase_mask_t                      idle_m;       // REF, ZQ and SRE
    phase_mask_t                      mrs_m;
    phase_mask_t                      pde_m;
    phase_mask_t                      pdx_m;
    phase_mask_t                      srx_m;
    logic [NumBanks-1:0]              open;
    logic                             closed;
    power_e                           power;
  } rank_view_t;

  // Spacing of a hard requestor's head after its own previous ACT and CAS
  typedef struct packed {
    bg_t          act_bg;
    phase_mask_t  act_same_m;
    phase_mask_t  act_other_m;
    phase_mask_t  faw_m;
    bg_t          cas_bg;
    phase_reach_t rd_same;
    phase_reach_t rd_other;
    phase_reach_t wr;
    phase_mask_t  rd_same_m;
    phase_mask_t  rd_other_m;
    phase_mask_t  wr_m;
  } own_view_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic phase_num_t phase_sat(input limit_t value);
    return (value > limit_t'(PhaseMax)) ? phase_num_t'(PhaseMax) : phase_num_t'(value);
  endfunction

  // Phases q of the cycle with q >= earliest
  function automatic phase_mask_t phase_from(input phase_num_t earliest);
    phase_mask_t mask;
    for (int q = 0; q < NumPhases; q++) begin
      mask[q] = (earliest <= phase_num_t'(q));
    end
    return mask;
  endfunction

  // Phase at is reached by the thermometer. PhaseMax takes the set bit
  // placed above it, so the index never passes the end of the vector.
  function automatic logic phase_reached(input phase_reach_t reach, input phase_num_t at);
    logic [PhaseMax:0] full;
    full = {1'b1, reach};
    return full[at];
  endfunction

  // Lowest set phase as one-hot
  function automatic phase_mask_t first_phase(input phase_mask_t mask);
    return mask & ~(mask - phase_mask_t'(1));
  endfunction

  function automatic phase_t phase_index(input phase_mask_t onehot);
    phase_t index;
    index = '0;
    for (int q = 0; q < NumPhases; q++) begin
      if (onehot[q]) index = phase_t'(q);
    end
    return index;
  endfunction

  function automatic logic is_cas(input cmd_e cmd);
    return (cmd == CmdRd) || (cmd == CmdWr);
  endfunction

  function automatic logic is_pa(input cmd_e cmd);
    return (cmd == CmdPre) || (cmd == CmdAct);
  endfunction

endpackage
