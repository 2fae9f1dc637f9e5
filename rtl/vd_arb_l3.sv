// =============================================================================
// vd_arb_l3.sv : per-rank requestor queues of the hard ranks
// =============================================================================

`include "vd_assert.svh"

module vd_arb_l3
  import vd_pkg::*;
  import vd_timing_pkg::*;
#(
  parameter int unsigned Ranks      = vd_pkg::NumRanks,
  parameter int unsigned Requestors = vd_pkg::NumPorts
) (
    input logic             clk_i,
    // Assertions read the reset synchronously in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the rank roles and the port table are read
    /* verilator lint_off UNUSEDSIGNAL */
    input vd_reg_pkg::cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input cand_t [Requestors-1:0] hard_i,
    input eval_t [Requestors-1:0] eval_i,
    input logic  [Requestors-1:0] skip_i,  // issued in the previous cycle

    // Oldest two of each queue for the next cycle, one-hot over requestors
    output logic [Ranks-1:0][1:0][Requestors-1:0] cas_pick_o,
    output logic [Ranks-1:0][1:0][Requestors-1:0] pa_pick_o
);

  localparam int unsigned RankWidth = $clog2(Ranks);

  typedef logic [RankWidth-1:0] rank_idx_t;

  // ===========================================================================
  // Heads
  // ===========================================================================
  logic [Requestors-1:0] head_cas, head_pa, pa_legal;
  rank_idx_t rank_of[Requestors];

  always_comb begin
    for (int p = 0; p < Requestors; p++) begin
      logic on;
      rank_of[p] = rank_idx_t'(cfg_i.port[p].rank);
      on = cfg_i.port[p].enable && cfg_i.port[p].hard && cfg_i.rank_hard[cfg_i.port[p].rank];
      head_cas[p] = on && hard_i[p].valid && !skip_i[p] && is_cas(hard_i[p].cmd);
      head_pa[p] = on && hard_i[p].valid && !skip_i[p] && is_pa(hard_i[p].cmd);
      pa_legal[p] = (eval_i[p].mask != '0);
    end
  end

  // ===========================================================================
  // Queues
  // ===========================================================================
  // A queue is a membership vector and an age matrix: older_q[j][p] is set
  // when requestor j entered before p. Requestors that enter together are
  // ordered by index.
  logic [Requestors-1:0] cas_in_q, pa_in_q;
  logic [Requestors-1:0] cas_stay, cas_new, cas_member;
  logic [Requestors-1:0] pa_stay, pa_new, pa_member;
  logic [Requestors-1:0][Requestors-1:0] cas_older_q, cas_older;
  logic [Requestors-1:0][Requestors-1:0] pa_older_q, pa_older;

  always_comb begin
    cas_stay = cas_in_q & head_cas;
    pa_stay  = pa_in_q & head_pa;
    for (int p = 0; p < Requestors; p++) begin
      cas_new[p] = !cas_stay[p] && head_cas[p] && eval_i[p].active;
      pa_new[p]  = !pa_stay[p] && head_pa[p] && eval_i[p].active;
    end
    cas_member = cas_stay | cas_new;
    pa_member  = pa_stay | pa_new;

    for (int j = 0; j < Requestors; j++) begin
      for (int p = 0; p < Requestors; p++) begin
        cas_older[j][p] = (cas_stay[j] && cas_new[p]) ||
                          (cas_stay[j] && cas_stay[p] && cas_older_q[j][p]) ||
                          (cas_new[j] && cas_new[p] && (j < p));
        pa_older[j][p]  = (pa_stay[j] && pa_new[p]) ||
                          (pa_stay[j] && pa_stay[p] && pa_older_q[j][p]) ||
                          (pa_new[j] && pa_new[p] && (j < p));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cas_in_q    <= '0;
      pa_in_q     <= '0;
      cas_older_q <= '0;
      pa_older_q  <= '0;
    end else begin
      cas_in_q    <= cas_member;
      pa_in_q     <= pa_member;
      cas_older_q <= cas_older;
      pa_older_q  <= pa_older;
    end
  end

  // ===========================================================================
  // Oldest two per rank
  // ===========================================================================
  // CAS order is plain FCFS. The PRE/ACT scan passes the oldest entries that
  // are legal in the next cycle, ahead of the previous decision.
  //
  // Entries that stay are older than every new one, and new ones are ordered
  // by index. An entry that stays is therefore ranked among the others that
  // stay, from registers alone, and a new one by the count of those that stay
  // and of new ones with a lower index. The evaluation of the heads reaches
  // only the second count.
  function automatic logic [1:0] at_least(input logic [Requestors-1:0] vec);
    logic one, two;
    one = 1'b0;
    two = 1'b0;
    for (int j = 0; j < Requestors; j++) begin
      if (vec[j]) begin
        two = two || one;
        one = 1'b1;
      end
    end
    return {two, one};
  endfunction

  always_comb begin
    cas_pick_o = '0;
    pa_pick_o  = '0;
    for (int p = 0; p < Requestors; p++) begin
      logic [Requestors-1:0] same, cas_before, pa_before, cas_lower, pa_lower;
      logic [1:0] cas_stays, pa_stays, cas_news, pa_news, cas_ahead, pa_ahead;

      for (int j = 0; j < Requestors; j++) begin
        same[j]       = (j != p) && (rank_of[j] == rank_of[p]);
        cas_before[j] = same[j] && cas_stay[j] && (cas_new[p] || cas_older_q[j][p]);
        pa_before[j]  = same[j] && pa_stay[j] && pa_legal[j] && (pa_new[p] || pa_older_q[j][p]);
        cas_lower[j]  = same[j] && (j < p) && cas_new[j];
        pa_lower[j]   = same[j] && (j < p) && pa_new[j] && pa_legal[j];
      end
      cas_stays = at_least(cas_before);
      pa_stays = at_least(pa_before);
      cas_news = cas_new[p] ? at_least(cas_lower) : 2'b00;
      pa_news = pa_new[p] ? at_least(pa_lower) : 2'b00;

      // Entries ahead of p: at least one, at least two
      cas_ahead = {
        cas_stays[1] || cas_news[1] || (cas_stays[0] && cas_news[0]), cas_stays[0] || cas_news[0]
      };
      pa_ahead = {
        pa_stays[1] || pa_news[1] || (pa_stays[0] && pa_news[0]), pa_stays[0] || pa_news[0]
      };

      cas_pick_o[rank_of[p]][0][p] = cas_member[p] && !cas_ahead[0];
      cas_pick_o[rank_of[p]][1][p] = cas_member[p] && cas_ahead[0] && !cas_ahead[1];
      pa_pick_o[rank_of[p]][0][p] = pa_member[p] && pa_legal[p] && !pa_ahead[0];
      pa_pick_o[rank_of[p]][1][p] = pa_member[p] && pa_legal[p] && pa_ahead[0] && !pa_ahead[1];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  for (genvar r = 0; r < Ranks; r++) begin : g_rank_checks
    for (genvar k = 0; k < 2; k++) begin : g_pick
      `VD_ASSERT_ONEHOT0(a_cas_pick_onehot, cas_pick_o[r][k], clk_i, rst_ni)
      `VD_ASSERT_ONEHOT0(a_pa_pick_onehot, pa_pick_o[r][k], clk_i, rst_ni)
    end
  end

  for (genvar p = 0; p < Requestors; p++) begin : g_order_checks
    for (genvar j = 0; j < Requestors; j++) begin : g_pair
      if (j != p) begin : g_other
        // Age is a strict order among members
        `VD_ASSERT(a_cas_order_total,
                   !(cas_in_q[j] && cas_in_q[p]) || (cas_older_q[j][p] != cas_older_q[p][j]), clk_i,
                   rst_ni)
        `VD_ASSERT(a_pa_order_total,
                   !(pa_in_q[j] && pa_in_q[p]) || (pa_older_q[j][p] != pa_older_q[p][j]), clk_i,
                   rst_ni)
        // An entry that stays never overtakes one that stays with it
        `VD_ASSERT(a_cas_fcfs,
                   !(cas_in_q[j] && cas_in_q[p] && cas_older_q[j][p] && cas_stay[j] &&
                     cas_stay[p]) || cas_older[j][p],
                   clk_i, rst_ni)
      end
    end
  end

endmodule
