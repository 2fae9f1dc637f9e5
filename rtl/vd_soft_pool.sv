// =============================================================================
// vd_soft_pool.sv : soft line pool, order and eligibility
// =============================================================================

`include "vd_assert.svh"

module vd_soft_pool
  import vd_pkg::*;
  import vd_soft_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Settings
    input pass_t                age_limit_i,
    input logic                 qos_tick_i,
    input logic  [NumRanks-1:0] hold_write_i,
    input logic  [NumRanks-1:0] hold_read_i,

    // New line and its bank state
    input logic       ins_valid_i,
    input soft_line_t ins_line_i,
    input logic       ins_open_i,
    input logic       ins_hit_i,
    input rcd_t       ins_wait_i,

    // Commands decided in the previous cycle and RMW completions
    input cas_prev_t                     cas_prev_i,
    input logic      [NumRanks-1:0][1:0] cas_match_i,  // CAS of the rank's candidate k
    input pa_prev_t                      pa_prev_i,
    input rcd_t                          act_wait_i,
    input rmw_done_t                     rmw_done_i,

    // Entries of the CAS candidates that the arbiter holds for its decision
    input logic      [NumRanks-1:0][1:0] sent_valid_i,
    input pool_idx_t [NumRanks-1:0][1:0] sent_entry_i,

    // Entries
    output pool_vec_t                   valid_o,
    output soft_line_t  [PoolDepth-1:0] line_o,
    output stage_e      [PoolDepth-1:0] stage_o,
    output pool_vec_t                   open_o,
    output pool_vec_t                   aged_o,
    output logic                        free_one_o,
    output logic                        free_two_o,
    output shared_vec_t                 rmw_free_o,

    // Selection inputs
    output pool_vec_t                 cas_member_o,
    output pool_vec_t                 pa_member_o,
    output pool_vec_t                 cas_ok_o,
    output pool_vec_t                 pa_ok_o,
    output pool_vec_t [PoolDepth-1:0] beats_o,

    // Per rank state for write batching
    output logic   [NumRanks-1:0] reads_waiting_o,
    output logic   [NumRanks-1:0] writes_waiting_o,
    output count_t [NumRanks-1:0] write_count_o
);

  // ===========================================================================
  // State
  // ===========================================================================
  pool_vec_t valid_q, valid_d;
  soft_line_t [PoolDepth-1:0] line_q, line_n;
  stage_e [PoolDepth-1:0] stage_q, stage_d;
  pool_vec_t open_q, open_d;
  pool_vec_t hit_q, hit_d;
  rcd_t [PoolDepth-1:0] wait_q, wait_d;
  pool_vec_t [PoolDepth-1:0] older_q, older_d;  // [i][j]: j is older than i
  pool_vec_t ready_q, ready_d;  // CAS is next and may be offered
  pool_vec_t need_q, need_d;  // PRE or ACT is next and may be offered
  pool_vec_t order_free_q, order_free_d;  // no older access to the line

  // ===========================================================================
  // Events of this cycle
  // ===========================================================================
  pool_vec_t                 ins_hot;
  pool_vec_t                 issued;
  pool_vec_t                 touched;
  pool_vec_t                 freed;
  pool_vec_t                 rmw_match;
  pool_vec_t                 to_rmw_rd;
  pool_vec_t                 to_rmw_wr;
  pool_vec_t                 kept;

  // Next state of an entry that is not new. A kept entry never is, so the
  // flags that need one read these, off the bank table's lookup.
  stage_e    [PoolDepth-1:0] stage_stay;
  pool_vec_t                 hit_stay;
  pool_vec_t                 waited_stay;  // no ACT to CAS wait left

  // The free entry for the next line is found a cycle ahead, from the next
  // state, to keep its search chain away from the wide fan-out of insertion.
  pool_vec_t                 free_first_q;

  assign ins_hot = ins_valid_i ? free_first_q : '0;

  // Slots of the arbiter that each entry's CAS candidate sits in. Only the
  // sent candidates of a rank can be its CAS in the next cycle's issue
  // register, so the entry is found from the slot that matched.
  logic [PoolDepth-1:0][1:0] sent_q, sent_d;

  always_comb begin
    for (int i = 0; i < PoolDepth; i++) begin
      for (int k = 0; k < 2; k++) begin
        sent_d[i][k] = 1'b0;
        for (int r = 0; r < NumRanks; r++) begin
          if (sent_valid_i[r][k] && sent_entry_i[r][k] == pool_idx_t'(i)) sent_d[i][k] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < PoolDepth; i++) begin
      logic [1:0] match;
      match = cas_match_i[line_q[i].rank];
      issued[i] = (sent_q[i][0] && match[0]) || (sent_q[i][1] && match[1]);

      touched[i] = pa_prev_i.valid && valid_q[i] && (line_q[i].rank == pa_prev_i.rank) &&
                   (pa_prev_i.all || (line_q[i].bg == pa_prev_i.bg &&
                                      line_q[i].ba == pa_prev_i.ba));

      rmw_match[i] = rmw_done_i.valid && valid_q[i] && line_q[i].partial &&
                     (stage_q[i] == StageRmwRd) && (line_q[i].rmw_idx == rmw_done_i.idx);

      to_rmw_rd[i] = issued[i] && line_q[i].partial && (stage_q[i] == StageWait);
      to_rmw_wr[i] = rmw_match[i] && !rmw_done_i.uncorrectable;
      freed[i] = (issued[i] && !to_rmw_rd[i]) || (rmw_match[i] && rmw_done_i.uncorrectable);
    end
  end

  assign kept = valid_q & ~freed;

  // ===========================================================================
  // Entry update
  // ===========================================================================
  always_comb begin
    for (int i = 0; i < PoolDepth; i++) begin
      logic act_here;
      logic close_here;

      line_n[i]     = ins_hot[i] ? ins_line_i : line_q[i];
      valid_d[i]    = ins_hot[i] || kept[i];

      stage_stay[i] = stage_q[i];
      if (to_rmw_rd[i]) stage_stay[i] = StageRmwRd;
      else if (to_rmw_wr[i]) stage_stay[i] = StageRmwWr;
      stage_d[i] = ins_hot[i] ? StageWait : stage_stay[i];

      act_here   = touched[i] && pa_prev_i.act;
      close_here = touched[i] && !pa_prev_i.act;

      if (act_here) begin
        hit_stay[i]    = (line_q[i].row == pa_prev_i.row);
        waited_stay[i] = (act_wait_i == '0);
      end else begin
        hit_stay[i]    = hit_q[i] && !close_here;
        waited_stay[i] = (wait_q[i] <= rcd_t'(1));
      end

      if (ins_hot[i]) begin
        open_d[i] = ins_open_i;
        hit_d[i]  = ins_hit_i;
        wait_d[i] = ins_wait_i;
      end else if (act_here) begin
        open_d[i] = 1'b1;
        hit_d[i]  = hit_stay[i];
        wait_d[i] = act_wait_i;
      end else begin
        open_d[i] = open_q[i] && !close_here;
        hit_d[i]  = hit_stay[i];
        wait_d[i] = (wait_q[i] != '0) ? wait_q[i] - rcd_t'(1) : '0;
      end

      // Rows of a new entry take every surviving entry as older, and a freed
      // entry leaves every row.
      for (int j = 0; j < PoolDepth; j++) begin
        older_d[i][j] = ins_hot[i] ? kept[j] : (older_q[i][j] && kept[j] && kept[i]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < PoolDepth; i++) begin
        stage_q[i] <= StageWait;
      end
      valid_q      <= '0;
      free_first_q <= pool_vec_t'(1);
      open_q       <= '0;
      hit_q        <= '0;
      wait_q       <= '0;
      older_q      <= '0;
      ready_q      <= '0;
      need_q       <= '0;
      order_free_q <= '0;
      sent_q       <= '0;
    end else begin
      valid_q      <= valid_d;
      free_first_q <= first_clear(valid_d);
      stage_q      <= stage_d;
      open_q       <= open_d;
      hit_q        <= hit_d;
      wait_q       <= wait_d;
      older_q      <= older_d;
      ready_q      <= ready_d;
      need_q       <= need_d;
      order_free_q <= order_free_d;
      sent_q       <= sent_d;
    end
  end

  // Line fields load only on insertion
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < PoolDepth; i++) begin
      if (ins_hot[i]) line_q[i] <= ins_line_i;
    end
  end

  // ===========================================================================
  // Pool space and shared RMW entries
  // ===========================================================================
  assign free_one_o = (valid_q != '1);
  assign free_two_o = (count_onehot(~valid_q) & 4'b1100) != '0;

  always_comb begin
    rmw_free_o = '0;
    for (int i = 0; i < PoolDepth; i++) begin
      for (int k = 0; k < NumShared; k++) begin
        if (freed[i] && line_q[i].partial && line_q[i].rmw_idx == rmw_idx_t'(RmwSharedBase + k)) begin
          rmw_free_o[k] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Ordering, priority and eligibility
  // ===========================================================================
  if (SoftReorder) begin : g_reorder

    pool_vec_t [PoolDepth-1:0] dep_q, dep_d;  // [i][j]: j is an older access to the line of i
    logic [PoolDepth-1:0][PoolDepth-1:0] bank_pair_q, bank_pair_d;  // [i][j], j < i only
    pass_t [PoolDepth-1:0] remain_q, remain_d;
    qos_t [PoolDepth-1:0] qos_q, qos_d;
    pool_vec_t aged_q, aged_d;
    logic [NumRanks-1:0] aged_touched;
    logic [NumRanks-1:0][NumBanks-1:0] aged_bank_q, aged_bank_d;
    pool_vec_t held_q, held_d;
    pool_vec_t guarded_q, guarded_d;
    pool_vec_t blocked_q, blocked_d;
    pool_vec_t was_blocked_q;
    pool_vec_t passed;
    logic [PoolDepth-1:0][1:0] pass_q, pass_d;  // [i][k]: the rank's slot k holds a younger entry
    pool_vec_t                                guard_src;
    logic      [PoolDepth-1:0][PoolDepth-1:0] bank_pair_n;  // bank_pair_d of valid pairs
    pool_vec_t [PoolDepth-1:0] order_q, order_d;  // [i][j]: j goes first, bank groups aside
    logic [PoolDepth-1:0][PoolDepth-1:0] peer_q, peer_d;  // [i][j], j < i only

    // -------------------------------------------------------------------------
    // Same-line and same-bank pairs
    // -------------------------------------------------------------------------
    always_comb begin
      bank_pair_n = '0;
      bank_pair_d = '0;
      for (int i = 0; i < PoolDepth; i++) begin
        for (int j = 0; j < PoolDepth; j++) begin
          dep_d[i][j] = ins_hot[i] ?
              (kept[j] && same_line(ins_line_i, line_q[j])) : (dep_q[i][j] && kept[j]);
        end
        order_free_d[i] = (dep_d[i] == '0);
        for (int j = 0; j < i; j++) begin
          if (ins_hot[i]) bank_pair_n[i][j] = same_bank(ins_line_i, line_q[j]);
          else if (ins_hot[j]) bank_pair_n[i][j] = same_bank(ins_line_i, line_q[i]);
          else bank_pair_n[i][j] = bank_pair_q[i][j];
          bank_pair_d[i][j] = bank_pair_n[i][j] && valid_d[i] && valid_d[j];
        end
      end
    end

    // -------------------------------------------------------------------------
    // Passes by younger CAS commands and QoS aging
    // -------------------------------------------------------------------------
    // An entry still waiting for its first CAS counts each CAS of a younger
    // entry of its rank. The count runs down from the programmed limit.
    //
    // Whether the candidates in the arbiter's slots are younger is looked up
    // while they are decided, so the CAS in the issue register only selects
    // its slot. A free entry's rank is never loaded, so rank 0 stands in for
    // it, and its column of the age order is clear anyway.
    always_comb begin
      for (int i = 0; i < PoolDepth; i++) begin
        rank_t rank;
        rank = valid_q[i] ? line_q[i].rank : '0;
        for (int k = 0; k < 2; k++) begin
          pool_idx_t entry;
          entry        = sent_entry_i[rank][k];
          pass_d[i][k] = sent_valid_i[rank][k] && older_q[entry][i];
        end
      end
    end

    always_comb begin
      for (int i = 0; i < PoolDepth; i++) begin
        logic [1:0] match;
        match = cas_match_i[line_q[i].rank];
        passed[i] = valid_q[i] && (stage_q[i] == StageWait) &&
                    ((pass_q[i][0] && match[0]) || (pass_q[i][1] && match[1]));

        if (ins_hot[i]) remain_d[i] = age_limit_i;
        else if (passed[i] && remain_q[i] != '0) remain_d[i] = remain_q[i] - pass_t'(1);
        else remain_d[i] = remain_q[i];

        if (ins_hot[i]) qos_d[i] = ins_line_i.qos;
        else if (qos_tick_i && qos_q[i] != '1) qos_d[i] = qos_q[i] + qos_t'(1);
        else qos_d[i] = qos_q[i];

        // An entry that stays waiting, as aged_q has it, unless its own CAS
        // issued, or that reaches the limit with this pass
        if (ins_hot[i]) aged_d[i] = (age_limit_i == '0);
        else aged_d[i] = !issued[i] && (aged_q[i] || (passed[i] && remain_q[i] == pass_t'(1)));
      end
    end

    // -------------------------------------------------------------------------
    // Write batching, row guard and the age block
    // -------------------------------------------------------------------------
    // A held entry offers nothing. An aged entry or a pending RMW write is
    // never held.
    //
    // An aged entry that cannot take its CAS now blocks every younger entry
    // of its rank. Blocking is skipped when the aged entry is ready, because
    // it then leads the candidate order. A blocked entry opens no row either,
    // or it could take the bank from an older entry that the aged one waits
    // for.
    //
    // A PRE is offered only when no hit that can go on needs the open row.
    // Held hits and hits that wait behind an older access to their line do
    // not count, because what they wait for may itself wait for the PRE.
    // Older hits count always, younger hits only for an entry that is not
    // aged, so they cannot keep an aged entry's row closed for ever, and only
    // when not blocked. Aged entries of a rank are always its oldest waiting
    // ones, so an aged hit is never younger than the entry it guards against.
    //
    // The blocked state of younger hits is taken a cycle late, which keeps
    // the two pool-wide reductions apart. A hit that leaves the block then
    // waits a cycle before it is offered, so it never meets a PRE offered
    // in the cycle it did not yet guard.
    //
    // Both reductions take the age order and bank pairs of entries that stay
    // valid, and the flag of an entry that leaves is cleared last, which
    // keeps the frees of this cycle off the wide terms.
    always_comb begin
      for (int i = 0; i < PoolDepth; i++) begin
        logic block;
        held_d[i] = valid_d[i] && !aged_d[i] && (stage_d[i] != StageRmwWr) &&
                    (line_n[i].write ? hold_write_i[line_n[i].rank] : hold_read_i[line_n[i].rank]);
        block = 1'b0;
        for (int j = 0; j < PoolDepth; j++) begin
          block = block || (aged_d[j] && !ready_d[j] && j != i && (ins_hot[i] || older_q[i][j]) &&
                            (line_n[j].rank == line_n[i].rank));
        end
        blocked_d[i] = block && valid_d[i];
        guard_src[i] = kept[i] && hit_stay[i] && !held_d[i] &&
                       ((stage_stay[i] != StageWait) || order_free_q[i]);
      end

      for (int i = 0; i < PoolDepth; i++) begin
        logic guard;
        guard = 1'b0;
        for (int j = 0; j < PoolDepth; j++) begin
          logic pair;
          if (j < i) pair = bank_pair_n[i][j];
          else if (j > i) pair = bank_pair_n[j][i];
          else pair = 1'b0;
          guard = guard || (guard_src[j] && pair &&
                            ((ins_hot[i] || older_q[i][j]) || (!aged_d[i] && !blocked_q[j])));
        end
        guarded_d[i] = guard && valid_d[i];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dep_q         <= '0;
        pass_q        <= '0;
        bank_pair_q   <= '0;
        remain_q      <= '0;
        qos_q         <= '0;
        aged_q        <= '0;
        held_q        <= '0;
        guarded_q     <= '0;
        blocked_q     <= '0;
        was_blocked_q <= '0;
      end else begin
        dep_q         <= dep_d;
        pass_q        <= pass_d;
        bank_pair_q   <= bank_pair_d;
        remain_q      <= remain_d;
        qos_q         <= qos_d;
        aged_q        <= aged_d;
        held_q        <= held_d;
        guarded_q     <= guarded_d;
        blocked_q     <= blocked_d;
        was_blocked_q <= blocked_q;
      end
    end

    // -------------------------------------------------------------------------
    // Priority order
    // -------------------------------------------------------------------------
    // Key: aged, pending RMW write, another bank group than the rank's last
    // CAS, then QoS. Ties go to the older entry. Aged entries drop the rest,
    // so they leave in arrival order and none is passed by a younger aged
    // one.
    //
    // The bank group term makes the candidates alternate between groups, so
    // a second candidate standing in after a CAS meets tCCD_S rather than
    // tCCD_L. A run in one group could not go faster than every other cycle
    // anyway.
    //
    // The order without the bank group term is registered from the next
    // state, together with the pairs that the term may reorder (same rank,
    // neither aged, same RMW state). Only the term itself, which follows the
    // last CAS, is applied in the selection cycle.
    //
    // Rows and columns of entries that are not valid in the next cycle are
    // never read, because each pick masks them out with its member set. The
    // matrices below are right only for pairs of entries that are both valid
    // then. That keeps the frees of this cycle off them, and the aged flags
    // select between the age order and the key compare last.
    always_comb begin
      pool_vec_t                  rmw_write;
      logic      [$bits(qos_t):0] key       [PoolDepth];
      peer_d = '0;
      for (int i = 0; i < PoolDepth; i++) begin
        rmw_write[i] = !ins_hot[i] && (to_rmw_wr[i] || stage_q[i] == StageRmwWr);
        key[i]       = {rmw_write[i], qos_d[i]};
      end
      for (int i = 0; i < PoolDepth; i++) begin
        for (int j = 0; j < PoolDepth; j++) begin
          logic same_rank;
          logic first;
          logic ahead;
          same_rank = (line_n[i].rank == line_n[j].rank);
          first     = (ins_hot[i] && j != i) || older_q[i][j];
          ahead     = (key[j] > key[i]) || ((key[j] == key[i]) && first);
          if (j == i) order_d[i][j] = 1'b0;
          else if (aged_d[j]) order_d[i][j] = same_rank && (!aged_d[i] || first);
          else order_d[i][j] = same_rank && !aged_d[i] && ahead;
          if (j < i) begin
            peer_d[i][j] = same_rank && !aged_d[i] && !aged_d[j] && (rmw_write[i] == rmw_write[j]);
          end
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        order_q <= '0;
        peer_q  <= '0;
      end else begin
        order_q <= order_d;
        peer_q  <= peer_d;
      end
    end

    always_comb begin
      pool_vec_t other_group;
      for (int i = 0; i < PoolDepth; i++) begin
        other_group[i] = !(cas_prev_i.valid && cas_prev_i.rank == line_q[i].rank &&
                           cas_prev_i.bg == line_q[i].bg);
      end
      for (int i = 0; i < PoolDepth; i++) begin
        for (int j = 0; j < PoolDepth; j++) begin
          logic peer;
          if (j < i) peer = peer_q[i][j];
          else if (j > i) peer = peer_q[j][i];
          else peer = 1'b0;
          beats_o[i][j] = (peer && other_group[i] != other_group[j]) ? other_group[j] :
                                                                       order_q[i][j];
        end
      end
    end

    // An aged entry that a PRE or PREA just reached still looks ready, so it
    // does not block yet. Its rank offers no CAS for that cycle, or a younger
    // entry could take its place at the head of the candidates. The banks
    // with an aged entry are registered, so the PRE or PREA meets them
    // directly rather than through the entries.
    always_comb begin
      aged_bank_d = '0;
      for (int i = 0; i < PoolDepth; i++) begin
        if (aged_d[i]) aged_bank_d[line_n[i].rank][{line_n[i].bg, line_n[i].ba}] = 1'b1;
      end
      for (int r = 0; r < NumRanks; r++) begin
        aged_touched[r] = pa_prev_i.valid && (pa_prev_i.rank == rank_t'(r)) &&
                          (pa_prev_i.all ? (aged_bank_q[r] != '0) :
                                           aged_bank_q[r][{pa_prev_i.bg, pa_prev_i.ba}]);
      end
      for (int i = 0; i < PoolDepth; i++) begin
        cas_member_o[i] = ready_q[i] && !held_q[i] && !blocked_q[i] && !was_blocked_q[i] &&
                          !issued[i] && !touched[i] && !aged_touched[line_q[i].rank];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) aged_bank_q <= '0;
      else aged_bank_q <= aged_bank_d;
    end

    assign aged_o = aged_q;
    assign pa_member_o = need_q & ~held_q & ~blocked_q & ~(open_q & guarded_q) & ~issued & ~touched;
    assign cas_ok_o = cas_member_o;
    assign pa_ok_o = pa_member_o;

    for (genvar i = 0; i < PoolDepth; i++) begin : g_order_check
      pool_vec_t unaged_older;
      always_comb begin
        for (int j = 0; j < PoolDepth; j++) begin
          unaged_older[j] = older_q[i][j] && (stage_q[j] == StageWait) && !aged_q[j] &&
                            (line_q[j].rank == line_q[i].rank);
        end
      end

      `VD_ASSERT(a_dep_older, (dep_q[i] & ~older_q[i]) == '0, clk_i, rst_ni)
      // The row guard relies on aged entries being the oldest waiting ones
      `VD_ASSERT(a_aged_oldest, !aged_q[i] || (unaged_older == '0), clk_i, rst_ni)
    end

`ifndef VD_NO_ASSERT
    // Priority order from the whole keys of every entry, to check the order
    // between valid entries
    pool_vec_t [PoolDepth-1:0] order_ref_q, order_ref_d;

    always_comb begin
      key_t rest[PoolDepth];
      for (int i = 0; i < PoolDepth; i++) begin
        rest[i] = aged_d[i] ? {1'b1, 1'b0, qos_t'(0)} : {1'b0, stage_d[i] == StageRmwWr, qos_d[i]};
      end
      for (int i = 0; i < PoolDepth; i++) begin
        for (int j = 0; j < PoolDepth; j++) begin
          order_ref_d[i][j] = (line_n[i].rank == line_n[j].rank) &&
                              ((rest[j] > rest[i]) || ((rest[j] == rest[i]) && older_d[i][j]));
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) order_ref_q <= '0;
      else order_ref_q <= order_ref_d;
    end

    for (genvar i = 0; i < PoolDepth; i++) begin : g_order_ref
      `VD_ASSERT(a_order_ref, !valid_q[i] || ((order_q[i] ^ order_ref_q[i]) & valid_q) == '0, clk_i,
                 rst_ni)
    end

    // Passes from the issued entry's own row of the age order
    pool_vec_t passed_ref;

    always_comb begin
      for (int i = 0; i < PoolDepth; i++) begin
        logic younger_cas;
        younger_cas = 1'b0;
        for (int j = 0; j < PoolDepth; j++) begin
          younger_cas = younger_cas || (issued[j] && older_q[j][i]);
        end
        passed_ref[i] = younger_cas && valid_q[i] && (stage_q[i] == StageWait) &&
                        (line_q[i].rank == cas_prev_i.rank);
      end
    end

    `VD_ASSERT(a_passed_ref, passed == passed_ref, clk_i, rst_ni)
`endif

  end else begin : g_fifo

    // Arrival order per rank makes every same-line access wait its turn, so
    // no dependency vectors are kept.
    assign order_free_d = '1;

    always_comb begin
      for (int i = 0; i < PoolDepth; i++) begin
        for (int j = 0; j < PoolDepth; j++) begin
          beats_o[i][j] = (line_q[i].rank == line_q[j].rank) && older_q[i][j];
        end
      end
    end

    // An entry whose RMW read just issued keeps its place in the order
    assign cas_member_o = valid_q & ~freed;
    assign pa_member_o  = valid_q & ~freed;
    assign cas_ok_o     = ready_q & ~issued & ~touched;
    assign pa_ok_o      = need_q & ~touched;

    assign aged_o       = '0;

    // Settings and fields that only the reordering build reads
    logic unused_settings;
    assign unused_settings = ^{age_limit_i, qos_tick_i, hold_write_i, hold_read_i, line_n,
                               cas_prev_i.bg};

  end

  // ===========================================================================
  // Next command of each entry
  // ===========================================================================
  // A new line is offered from its second cycle in the pool, and a line
  // whose older access to the line has left a cycle later. Both keep the
  // insertion compares and the dependency reduction off the paths into the
  // eligibility and guard flags, at a cost of one cycle of latency.
  always_comb begin
    for (int i = 0; i < PoolDepth; i++) begin
      logic startable;
      startable  = (stage_stay[i] == StageRmwWr) ||
                   ((stage_stay[i] == StageWait) && order_free_q[i]);
      ready_d[i] = kept[i] && startable && hit_stay[i] && waited_stay[i];
      need_d[i] = kept[i] && startable && !hit_stay[i];
    end
  end

  // ===========================================================================
  // Per rank waiting lines
  // ===========================================================================
  // A line behind an older access to its line does not count as waiting.
  // Counting it would let a read of line X hold the older write of X that it
  // waits for, and the drain has the mirror case with reads.
  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      reads_waiting_o[r]  = 1'b0;
      writes_waiting_o[r] = 1'b0;
      write_count_o[r]    = '0;
      for (int i = 0; i < PoolDepth; i++) begin
        logic here;
        here = valid_q[i] && (line_q[i].rank == rank_t'(r));
        if (here && line_q[i].write) write_count_o[r] = write_count_o[r] + count_t'(1);
        if (here && order_free_q[i] && stage_q[i] == StageWait) begin
          if (line_q[i].write) writes_waiting_o[r] = 1'b1;
          else reads_waiting_o[r] = 1'b1;
        end
      end
    end
  end

  assign valid_o = valid_q;
  assign line_o  = line_q;
  assign stage_o = stage_q;
  assign open_o  = open_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // A port never has two lines in flight on one slot and direction
  pool_vec_t owner_taken;
  always_comb begin
    for (int i = 0; i < PoolDepth; i++) begin
      owner_taken[i] = kept[i] && same_owner(line_q[i], ins_line_i);
    end
  end

`ifndef VD_NO_ASSERT
  // The entry found through the slots is the one whose line the issued CAS
  // names. A soft CAS is known by rank, port, slot and direction, and an RMW
  // read belongs to a write line.
  pool_vec_t issued_line;

  always_comb begin
    for (int i = 0; i < PoolDepth; i++) begin
      issued_line[i] = cas_prev_i.valid && valid_q[i] && (line_q[i].rank == cas_prev_i.rank) &&
                       (line_q[i].port == cas_prev_i.port) && (line_q[i].slot == cas_prev_i.slot) &&
                       (line_q[i].write == (cas_prev_i.write || cas_prev_i.rmw));
    end
  end

  `VD_ASSERT(a_issued_line, issued == issued_line, clk_i, rst_ni)
`endif

  `VD_ASSERT_ONEHOT0(a_issued_onehot, issued, clk_i, rst_ni)
  `VD_ASSERT(a_issued_known_entry, !cas_prev_i.valid || (issued != '0), clk_i, rst_ni)
  `VD_ASSERT(a_issued_was_ready, (issued & ~ready_q) == '0, clk_i, rst_ni)
  `VD_ASSERT(a_ins_has_room, !ins_valid_i || (valid_q != '1), clk_i, rst_ni)
  `VD_ASSERT(a_free_first, free_first_q == first_clear(valid_q), clk_i, rst_ni)
  `VD_ASSERT(a_ins_known, !ins_valid_i || !$isunknown
             ({ins_line_i, ins_open_i, ins_hit_i, ins_wait_i}), clk_i, rst_ni)
  `VD_ASSERT(a_rmw_done_match,
             !(rmw_done_i.valid && rmw_done_i.idx >= rmw_idx_t'(RmwSharedBase)) || $onehot
             (rmw_match), clk_i, rst_ni)
  `VD_ASSERT(a_one_owner, !ins_valid_i || !(|owner_taken), clk_i, rst_ni)

  for (genvar i = 0; i < PoolDepth; i++) begin : g_entry_check
    `VD_ASSERT(a_older_clean, (older_q[i] & ~valid_q) == '0, clk_i, rst_ni)
    `VD_ASSERT(a_older_strict, !older_q[i][i], clk_i, rst_ni)
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================
  `VD_COVER(c_pool_full, valid_q == '1, clk_i, rst_ni)

  // An aged entry waits beside an unaged one, and a tick raises the QoS of
  // a waiting entry
  if (SoftReorder) begin : g_cover
    pool_vec_t promoted;

    for (genvar i = 0; i < PoolDepth; i++) begin : g_promote
      assign promoted[i] = valid_q[i] && qos_tick_i && (g_reorder.qos_q[i] != '1);
    end

    `VD_COVER(c_qos_promote, promoted != '0, clk_i, rst_ni)
    `VD_COVER(c_age_cap_expiry, (g_reorder.aged_d & ~g_reorder.aged_q) != '0, clk_i, rst_ni)
  end

endmodule
