// =============================================================================
// vd_arb_l2.sv : rank choice of the CAS and of the PRE/ACT slot
// =============================================================================

`include "vd_assert.svh"

module vd_arb_l2
  import vd_pkg::*;
  import vd_timing_pkg::*;
#(
  parameter int unsigned Ranks = vd_pkg::NumRanks
) (
    input logic clk_i,
    // Assertions read the reset synchronously in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // CAS candidate of each rank
    input logic        [Ranks-1:0] cas_has_i,     // usable
    input logic        [Ranks-1:0] cas_iss_i,     // has a legal phase
    input logic        [Ranks-1:0] cas_follow_i,  // its data follows the last burst
    input phase_mask_t [Ranks-1:0] cas_mask_i,
    input logic        [Ranks-1:0] keep_i,        // second CAS may keep the turn

    // PRE, ACT or maintenance candidate of each rank
    input logic        [Ranks-1:0] pa_has_i,
    input phase_mask_t [Ranks-1:0] pa_mask_i,
    input logic        [Ranks-1:0] pa_clash_i, // cannot go with its rank's CAS

    // One-hot decision
    output logic        [Ranks-1:0] cas_grant_o,
    output phase_mask_t             cas_phase_o,
    output logic        [Ranks-1:0] pa_grant_o,
    output phase_mask_t             pa_phase_o
);

  localparam int unsigned RankWidth = $clog2(Ranks);

  typedef logic [RankWidth-1:0] rank_idx_t;

  // ===========================================================================
  // Level 2 and level 1: CAS
  // ===========================================================================
  // The rank in turn is served when its data can follow the last burst
  // within tRTR. Otherwise the next rank in order that can follow is served
  // and the turn stays. When no rank can follow, the rank in turn is served
  // if it can issue, else the next rank in order that can.
  //
  // After its own service the rank in turn keeps the turn for one more CAS
  // when its second queued CAS is not a read behind a write. Each rank's
  // write-to-read wait then starts at the end of its turn, and the other
  // ranks' turns fill it.
  function automatic rank_idx_t first_from(input logic [Ranks-1:0] vec, input rank_idx_t start);
    rank_idx_t index;
    logic      found;
    index = start;
    found = 1'b0;
    for (int i = 0; i < Ranks; i++) begin
      rank_idx_t r;
      r = start + rank_idx_t'(i);
      if (vec[r] && !found) begin
        index = r;
        found = 1'b1;
      end
    end
    return index;
  endfunction

  function automatic logic [Ranks-1:0] first_onehot(input logic [Ranks-1:0] vec,
                                                    input rank_idx_t start);
    logic [Ranks-1:0] onehot;
    logic             found;
    onehot = '0;
    found  = 1'b0;
    for (int i = 0; i < Ranks; i++) begin
      rank_idx_t r;
      r = start + rank_idx_t'(i);
      if (vec[r] && !found) begin
        onehot[r] = 1'b1;
        found     = 1'b1;
      end
    end
    return onehot;
  endfunction

  phase_mask_t [Ranks-1:0] cas_first;

  always_comb begin
    for (int r = 0; r < Ranks; r++) cas_first[r] = first_phase(cas_mask_i[r]);
  end

  rank_idx_t turn_q, turn_d, turn_rank;
  logic kept_q, kept_d;
  logic cas_go, cas_keep, served_turn;

  // The outcome is worked out for each rank that may be in turn, side by side
  // with the search for the rank in turn, which then only selects one.
  always_comb begin
    logic [Ranks-1:0] grant_for[Ranks];
    logic [Ranks-1:0] turn_sel;

    turn_rank = first_from(cas_has_i, turn_q);
    turn_sel  = first_onehot(cas_has_i, turn_q);

    for (int t = 0; t < Ranks; t++) begin
      logic [Ranks-1:0] others;
      others       = cas_has_i & ~(Ranks'(1) << t);
      grant_for[t] = '0;
      if (cas_has_i == '0) begin
        grant_for[t] = '0;
      end else if (cas_follow_i[t]) begin
        grant_for[t] = cas_iss_i[t] ? (Ranks'(1) << t) : '0;
      end else if ((others & cas_follow_i & cas_iss_i) != '0) begin
        grant_for[t] = first_onehot(others & cas_follow_i & cas_iss_i, rank_idx_t'(t));
      end else if ((others & cas_follow_i) != '0) begin
        // A rank that can follow waits for its phase in a later cycle
        grant_for[t] = '0;
      end else if (cas_iss_i[t]) begin
        grant_for[t] = Ranks'(1) << t;
      end else if ((others & cas_iss_i) != '0) begin
        grant_for[t] = first_onehot(others & cas_iss_i, rank_idx_t'(t));
      end
    end

    // One-hot grant, selected by the one-hot turn
    cas_grant_o = '0;
    for (int t = 0; t < Ranks; t++) cas_grant_o = cas_grant_o | (turn_sel[t] ? grant_for[t] : '0);
    cas_go      = (cas_grant_o != '0);
    served_turn = ((cas_grant_o & turn_sel) != '0);

    cas_phase_o = '0;
    for (int r = 0; r < Ranks; r++)
    cas_phase_o = cas_phase_o | (cas_grant_o[r] ? cas_first[r] : '0);
    cas_keep = ((cas_grant_o & keep_i) != '0) && !(kept_q && turn_rank == turn_q);

    turn_d   = turn_q;
    kept_d   = kept_q;
    if (served_turn) begin
      turn_d = cas_keep ? turn_rank : turn_rank + rank_idx_t'(1);
      kept_d = cas_keep;
    end else if (cas_go && turn_rank != turn_q) begin
      turn_d = turn_rank;
      kept_d = 1'b0;
    end
  end

  // ===========================================================================
  // Level 2 and level 1: PRE, ACT and maintenance
  // ===========================================================================
  rank_idx_t pa_ptr_q, pa_ptr_d, pa_next;
  logic                                 pa_go;

  // Each rank's PRE/ACT outcome is prepared for every phase the CAS may take,
  // and for no CAS, so the CAS decision only selects among them.
  phase_mask_t [Ranks-1:0][NumPhases:0] pa_first;  // index NumPhases: no CAS

  always_comb begin
    for (int r = 0; r < Ranks; r++) begin
      for (int q = 0; q < NumPhases; q++) begin
        pa_first[r][q] = first_phase(pa_mask_i[r] & ~(phase_mask_t'(1) << q));
      end
      pa_first[r][NumPhases] = first_phase(pa_mask_i[r]);
    end
  end

  // Level 2 is run for every outcome of the CAS (rank c on phase q, or no
  // CAS), and the CAS grant and the first phase of the granted rank then
  // select one result with an AND-OR.
  typedef struct packed {
    logic [Ranks-1:0] grant;
    phase_mask_t      phase;
  } pa_pick_t;

  function automatic pa_pick_t pa_outcome(input logic cas, input int unsigned cas_rank_at,
                                          input int unsigned cas_phase_at);
    pa_pick_t                pick;
    logic        [Ranks-1:0] elig;
    phase_mask_t [Ranks-1:0] first;
    for (int r = 0; r < Ranks; r++) begin
      first[r] = pa_first[r][cas?cas_phase_at : NumPhases];
      elig[r]  = pa_has_i[r] && (first[r] != '0) && !(cas && (cas_rank_at == r) && pa_clash_i[r]);
    end
    pick.grant = first_onehot(elig, pa_ptr_q);
    pick.phase = '0;
    for (int r = 0; r < Ranks; r++) pick.phase = pick.phase | (pick.grant[r] ? first[r] : '0);
    return pick;
  endfunction

  always_comb begin
    pa_pick_t pick;

    pick = (cas_grant_o == '0) ? pa_outcome(1'b0, 0, 0) : '0;
    for (int c = 0; c < Ranks; c++) begin
      for (int q = 0; q < NumPhases; q++) begin
        pick = pick | ((cas_grant_o[c] && cas_first[c][q]) ? pa_outcome(1'b1, c, q) : '0);
      end
    end

    pa_grant_o = pick.grant;
    pa_phase_o = pick.phase;
    pa_go      = (pa_grant_o != '0);
    pa_next    = '0;
    for (int r = 0; r < Ranks; r++) begin
      pa_next = pa_next | (pa_grant_o[r] ? rank_idx_t'(r + 1) : '0);
    end
    pa_ptr_d = pa_go ? pa_next : pa_ptr_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q   <= '0;
      kept_q   <= 1'b0;
      pa_ptr_q <= '0;
    end else begin
      turn_q   <= turn_d;
      kept_q   <= kept_d;
      pa_ptr_q <= pa_ptr_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `VD_ASSERT_ONEHOT0(a_cas_grant_onehot, cas_grant_o, clk_i, rst_ni)
  `VD_ASSERT_ONEHOT0(a_pa_grant_onehot, pa_grant_o, clk_i, rst_ni)
  `VD_ASSERT_ONEHOT0(a_cas_phase_onehot, cas_phase_o, clk_i, rst_ni)
  `VD_ASSERT_ONEHOT0(a_pa_phase_onehot, pa_phase_o, clk_i, rst_ni)
  `VD_ASSERT(a_cas_grant_has, (cas_grant_o & ~cas_iss_i) == '0, clk_i, rst_ni)
  `VD_ASSERT(a_pa_grant_has, (pa_grant_o & ~pa_has_i) == '0, clk_i, rst_ni)
  `VD_ASSERT(a_cas_phase_given, (cas_grant_o == '0) == (cas_phase_o == '0), clk_i, rst_ni)
  `VD_ASSERT(a_pa_phase_given, (pa_grant_o == '0) == (pa_phase_o == '0), clk_i, rst_ni)

endmodule
