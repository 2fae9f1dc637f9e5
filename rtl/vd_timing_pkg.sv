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

  // ---------------------------------------------------------------------------
  // Evaluation of one candidate for the next decision cycle
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic        active;    // own constraints met in the next cycle
    phase_mask_t mask;      // legal phases, no ACT in the current cycle
    phase_mask_t mask_act;  // legal phases, ACT of this rank in the current cycle
    phase_num_t  early;     // earliest phase, data bus and current cycle aside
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
