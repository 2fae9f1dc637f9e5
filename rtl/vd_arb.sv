// =============================================================================
// vd_arb.sv : three-level command arbiter and phase placement
// =============================================================================

`include "vd_assert.svh"

module vd_arb
  import vd_pkg::*;
  import vd_timing_pkg::*;
#(
  parameter int unsigned Ranks        = vd_pkg::NumRanks,
  parameter int unsigned Requestors   = vd_pkg::NumPorts,
  parameter int unsigned CntWidth     = 7,
  parameter int unsigned LongCntWidth = 11
) (
    input logic             clk_i,
    // Assertions read the reset synchronously in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input vd_reg_pkg::cfg_t cfg_i,

    input cand_t      [Requestors-1:0]      hard_i,
    input cand_t      [     Ranks-1:0][1:0] soft_cas_i,
    input cand_t      [     Ranks-1:0][1:0] soft_pa_i,
    input maint_req_t [     Ranks-1:0]      maint_i,
    input logic       [     Ranks-1:0]      hold_i,
    input logic       [     Ranks-1:0]      scrub_i,
    input logic                             rd_block_i,

    output issue_t cas_count_o,  // CAS decision of the previous cycle, counter fields only

    output issued_t [NumIssueCopies-1:0] issued_o
);

  localparam int unsigned RankWidth = $clog2(Ranks);
  localparam int unsigned ReqWidth = $clog2(Requestors);

  typedef logic [RankWidth-1:0] rank_idx_t;
  typedef logic [ReqWidth-1:0] req_idx_t;

  // Candidate registered one cycle ahead of its decision. A hard slot keeps
  // the requestor and reads row, column and tag from its head at issue,
  // which vd_hcmd holds until the command issues.
  typedef struct packed {
    logic     valid;
    src_e     src;
    req_idx_t id;
    cmd_e     cmd;
    bg_t      bg;
    ba_t      ba;
    eval_t    eval;
  } slot_t;

  typedef struct packed {
    row_t     row;
    lcol_t    col;
    cas_tag_t tag;
  } payload_t;

  typedef struct packed {
    logic       valid;
    maint_req_t req;
    eval_t      eval;
  } maint_slot_t;

  // Rank rotation wraps by truncation
  if ((1 << RankWidth) != Ranks) begin : g_bad_ranks
    $error("vd_arb: Ranks must be a power of two");
  end

  // ===========================================================================
  // Previous decision
  // ===========================================================================
  // Fields of the previous decision that the current one reads
  typedef struct packed {
    logic     valid;
    cmd_e     cmd;
    bg_t      bg;
    ba_t      ba;
    src_e     src;
    req_idx_t id;
  } prev_t;

  issue_t cas_issue, pa_issue;
  logic        [Ranks-1:0] maint_ack;
  effect_tab_t             effect;

  // The decision by rank: what each rank offers, and one-hot grant and phase
  issue_t [Ranks-1:0] cas_offer, pa_offer;
  logic [Ranks-1:0] cas_grant, pa_grant;
  phase_mask_t cas_phase, pa_phase;

  // The copies of the decision below and the decoded decision in vd_timing
  // load equal values. They are kept apart because the merged register would
  // carry the loads of both onto the start of the decision loop.
  // The bank of the CAS copy is matched a cycle early instead, and is kept
  // for the checks that read the previous decision
  /* verilator lint_off UNUSEDSIGNAL */
  (* keep *)prev_t                  prev_cas_q;
  /* verilator lint_on UNUSEDSIGNAL */
  // The command of the PRE/ACT copy is read only through prev_sel_q below
  /* verilator lint_off UNUSEDSIGNAL */
  (* keep *)prev_t                  prev_pa_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [Requestors-1:0] skip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_cas_q <= '0;
      prev_pa_q  <= '0;
    end else begin
      prev_cas_q <= '{
          valid: cas_issue.valid,
          cmd: cas_issue.cmd,
          bg: cas_issue.bg,
          ba: cas_issue.ba,
          src: cas_issue.src,
          id: req_idx_t'(cas_issue.id)
      };
      prev_pa_q <= '{
          valid: pa_issue.valid,
          cmd: pa_issue.cmd,
          bg: pa_issue.bg,
          ba: pa_issue.ba,
          src: pa_issue.src,
          id: req_idx_t'(pa_issue.id)
      };
    end
  end

  // The previous decision is also kept decoded per rank, with the effect
  // values of its CAS already selected by the CAS phase. These registers are loaded from the
  // decision through a little logic, so synthesis cannot merge them with the
  // plain copies downstream, and they keep the per-rank decode and the phase
  // select off the start of the next decision.
  typedef struct packed {
    logic [Ranks-1:0]      cas_here;
    logic [Ranks-1:0]      pa_here;
    logic [Ranks-1:0]      act_here;
    logic [Ranks-1:0]      rank_touch;  // maintenance command of the rank
    logic [Ranks-1:0]      bank_touch;  // PRE or ACT of the rank
    logic [Ranks-1:0]      prea_here;
    phase_num_t [1:0][1:0] cas_cas;     // same bg, write
    phase_mask_t           pa_phase;    // one-hot
    phase_num_t            cas_pre;
  } prev_sel_t;

  prev_sel_t prev_sel_d;
  (* keep *)prev_sel_t prev_sel_q;

  always_comb begin
    logic write;
    prev_sel_d = '0;
    write      = 1'b0;
    for (int r = 0; r < Ranks; r++) begin
      prev_sel_d.cas_here[r]   = cas_grant[r];
      prev_sel_d.pa_here[r]    = pa_grant[r];
      prev_sel_d.act_here[r]   = pa_grant[r] && (pa_offer[r].cmd == CmdAct);
      prev_sel_d.rank_touch[r] = pa_grant[r] && (pa_offer[r].src == SrcMaint);
      prev_sel_d.bank_touch[r] = pa_grant[r] && is_pa(pa_offer[r].cmd);
      prev_sel_d.prea_here[r]  = pa_grant[r] && (pa_offer[r].cmd == CmdPrea);
      write                    = write || (cas_grant[r] && (cas_offer[r].cmd == CmdWr));
    end
    for (int q = 0; q < NumPhases; q++) begin
      if (cas_phase[q]) begin
        for (int g = 0; g < 2; g++) begin
          for (int w = 0; w < 2; w++) begin
            prev_sel_d.cas_cas[g][w] = prev_sel_d.cas_cas[g][w] | effect.cas_cas[g][write][w][q];
          end
        end
        prev_sel_d.cas_pre = prev_sel_d.cas_pre | effect.cas_pre[write][q];
      end
    end
    prev_sel_d.pa_phase = pa_phase;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_sel_q <= '0;
    end else begin
      prev_sel_q <= prev_sel_d;
    end
  end

  // PRE, ACT and maintenance commands of the decision before the previous
  // one. Their consumers learn of them a cycle late from the issue register,
  // so a candidate built in that cycle can still show the old bank or rank
  // state and is dropped as well.
  typedef struct packed {
    logic [Ranks-1:0] rank_touch;
    logic [Ranks-1:0] bank_touch;
  } prev2_t;

  prev2_t prev2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev2_q <= '0;
    end else begin
      prev2_q <= '{rank_touch: prev_sel_q.rank_touch, bank_touch: prev_sel_q.bank_touch};
    end
  end

  // The bank of the previous PRE or ACT is matched against each slot a cycle
  // early (see the slot matches below), so only the hit of the offer that
  // was taken is selected here.
  logic [Ranks-1:0][2:0] pa_taken_q;  // offer of the rank: slot 0, slot 1, maintenance

  // bank_hit[3]: same bank as the PRE/ACT decision before the previous one
  function automatic logic touched_at(input rank_idx_t rank, input logic [3:0] bank_hit);
    return prev_sel_q.rank_touch[rank] || prev2_q.rank_touch[rank] ||
        (prev_sel_q.bank_touch[rank] && ((bank_hit[2:0] & pa_taken_q[rank]) != '0)) ||
        (prev2_q.bank_touch[rank] && bank_hit[3]);
  endfunction

  // A head may still show the command that issued last cycle, so it is
  // passed over for one cycle.
  always_comb begin
    for (int p = 0; p < Requestors; p++) begin
      skip[p] = (prev_cas_q.valid && prev_cas_q.src == SrcHard &&
                 prev_cas_q.id == req_idx_t'(p)) ||
                (prev_pa_q.valid && prev_pa_q.src == SrcHard &&
                 prev_pa_q.id == req_idx_t'(p));
    end
  end

  // ===========================================================================
  // Hard heads
  // ===========================================================================
  // The heads come straight from their registers in vd_hcmd, which has not
  // yet applied the previous decision. A head whose own command was decided
  // then is skipped, so only a PREA of its rank is left to apply here, after
  // which the head is an ACT. The decode then starts from a register of this
  // unit instead of from the issue copy of vd_hcmd.
  cand_t [Requestors-1:0] hard_head;

  always_comb begin
    for (int p = 0; p < Requestors; p++) begin
      hard_head[p] = hard_i[p];
      if (prev_sel_q.prea_here[rank_idx_t'(hard_i[p].rank)]) hard_head[p].cmd = CmdAct;
    end
  end

  // ===========================================================================
  // Timing state and candidate evaluation
  // ===========================================================================
  eval_t      [Requestors-1:0]      hard_eval;
  eval_t      [     Ranks-1:0][1:0] soft_cas_eval;
  eval_t      [     Ranks-1:0][1:0] soft_pa_eval;
  eval_t      [     Ranks-1:0]      maint_eval;
  phase_num_t [           1:0][1:0] bus;
  logic       [           1:0]      follow_ok;
  rank_idx_t                        last_rank;
  logic       [     Ranks-1:0][1:0] cas_ready;
  rank_t      [Requestors-1:0]      rank_of;

  always_comb begin
    for (int p = 0; p < Requestors; p++) rank_of[p] = cfg_i.port[p].rank;
  end

  vd_timing #(
    .Ranks       (Ranks),
    .Requestors  (Requestors),
    .CntWidth    (CntWidth),
    .LongCntWidth(LongCntWidth)
  ) u_timing (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .timing_i       (cfg_i.timing),
    .rank_of_i      (rank_of),
    .hard_i         (hard_head),
    .soft_cas_i     (soft_cas_i),
    .soft_pa_i      (soft_pa_i),
    .maint_i        (maint_i),
    .hard_eval_o    (hard_eval),
    .soft_cas_eval_o(soft_cas_eval),
    .soft_pa_eval_o (soft_pa_eval),
    .maint_eval_o   (maint_eval),
    .cas_issue_i    (cas_issue),
    .pa_issue_i     (pa_issue),
    .cas_offer_i    (cas_offer),
    .pa_offer_i     (pa_offer),
    .cas_grant_i    (cas_grant),
    .cas_phase_i    (cas_phase),
    .pa_grant_i     (pa_grant),
    .pa_phase_i     (pa_phase),
    .effect_o       (effect),
    .bus_o          (bus),
    .follow_ok_o    (follow_ok),
    .last_rank_o    (last_rank),
    .cas_ready_o    (cas_ready)
  );

  // ===========================================================================
  // Level 3: hard requestor queues
  // ===========================================================================
  logic [Ranks-1:0][1:0][Requestors-1:0] cas_pick, pa_pick;

  vd_arb_l3 #(
    .Ranks     (Ranks),
    .Requestors(Requestors)
  ) u_l3 (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .cfg_i     (cfg_i),
    .hard_i    (hard_head),
    .eval_i    (hard_eval),
    .skip_i    (skip),
    .cas_pick_o(cas_pick),
    .pa_pick_o (pa_pick)
  );

  // ===========================================================================
  // Candidate slots
  // ===========================================================================
  slot_t       cas_slot_d  [Ranks] [2];
  slot_t       cas_slot_q  [Ranks] [2];
  slot_t       pa_slot_d   [Ranks] [2];
  slot_t       pa_slot_q   [Ranks] [2];
  payload_t    soft_cas_q  [Ranks] [2];
  payload_t    soft_pa_q   [Ranks] [2];
  logic        same_line_q [Ranks] [2] [2];  // [k][j]: new CAS candidate k is the line in slot j
  maint_slot_t maint_slot_d[Ranks];
  maint_slot_t maint_slot_q[Ranks];

  // Matches of each next slot against the offers of its rank in this cycle.
  // The PRE/ACT offers are [0] and [1] for the slots and [2] for the
  // maintenance slot, the CAS offers are the two CAS slots. Bank hit [3] is
  // the PRE/ACT decision of the previous cycle, which is the one before the
  // previous decision when the slot is read.
  logic [Ranks-1:0][1:0][3:0] cas_bank_hit_d, cas_bank_hit_q;  // CAS slot on PRE/ACT bank
  logic [Ranks-1:0][1:0][3:0] pa_bank_hit_d, pa_bank_hit_q;  // PRE/ACT slot on PRE/ACT bank
  logic [Ranks-1:0][1:0][2:0] pa_group_hit_d, pa_group_hit_q;  // PRE/ACT slot on PRE/ACT group
  logic [Ranks-1:0][1:0][1:0] cas_group_hit_d, cas_group_hit_q;  // CAS slot on CAS group
  logic [Ranks-1:0][1:0][1:0] pre_bank_hit_d, pre_bank_hit_q;  // PRE/ACT slot on CAS bank

  function automatic slot_t pick_hard(input logic [Requestors-1:0] pick,
                                      input cand_t [Requestors-1:0] cand,
                                      input eval_t [Requestors-1:0] eval);
    slot_t slot;
    slot     = '0;
    slot.src = SrcHard;
    for (int p = 0; p < Requestors; p++) begin
      if (pick[p]) begin
        slot.valid = 1'b1;
        slot.id    = slot.id | req_idx_t'(p);
        slot.cmd   = cmd_e'(slot.cmd | cand[p].cmd);
        slot.bg    = slot.bg | cand[p].bg;
        slot.ba    = slot.ba | cand[p].ba;
        slot.eval  = slot.eval | eval[p];
      end
    end
    return slot;
  endfunction

  // A CAS held by tXSDLL, tXS, tRFC, tXP, tMOD, tZQCS or CKE low is not offered
  // to level 2. Its rank would otherwise keep the turn far longer than any
  // CAS-to-CAS wait, while one other rank that can follow takes every CAS.
  // Each hard head's readiness is looked up before the queues pick, so the
  // pick selects it like any other field of the head.
  logic [Requestors-1:0] hard_ready;

  always_comb begin
    for (int p = 0; p < Requestors; p++) begin
      hard_ready[p] = cas_ready[rank_idx_t'(rank_of[p])][hard_head[p].cmd==CmdWr];
    end
  end

  always_comb begin
    for (int r = 0; r < Ranks; r++) begin
      logic ready[2];

      for (int k = 0; k < 2; k++) begin
        if (cfg_i.rank_hard[r] && !scrub_i[r]) begin
          cas_slot_d[r][k] = pick_hard(cas_pick[r][k], hard_head, hard_eval);
          pa_slot_d[r][k]  = pick_hard(pa_pick[r][k], hard_head, hard_eval);
        end else begin
          cas_slot_d[r][k]       = '0;
          cas_slot_d[r][k].valid = soft_cas_i[r][k].valid && is_cas(soft_cas_i[r][k].cmd);
          cas_slot_d[r][k].src   = scrub_i[r] ? SrcScrub : SrcSoft;
          cas_slot_d[r][k].cmd   = soft_cas_i[r][k].cmd;
          cas_slot_d[r][k].bg    = soft_cas_i[r][k].bg;
          cas_slot_d[r][k].ba    = soft_cas_i[r][k].ba;
          cas_slot_d[r][k].eval  = soft_cas_eval[r][k];
          pa_slot_d[r][k]        = '0;
          pa_slot_d[r][k].valid  = soft_pa_i[r][k].valid && is_pa(soft_pa_i[r][k].cmd);
          pa_slot_d[r][k].src    = scrub_i[r] ? SrcScrub : SrcSoft;
          pa_slot_d[r][k].cmd    = soft_pa_i[r][k].cmd;
          pa_slot_d[r][k].bg     = soft_pa_i[r][k].bg;
          pa_slot_d[r][k].ba     = soft_pa_i[r][k].ba;
          pa_slot_d[r][k].eval   = soft_pa_eval[r][k];
        end

        if (cfg_i.rank_hard[r] && !scrub_i[r]) begin
          ready[k] = (cas_pick[r][k] & ~hard_ready) == '0;
        end else begin
          ready[k] = !cas_slot_d[r][k].valid || cas_ready[r][soft_cas_i[r][k].cmd==CmdWr];
        end
      end
      maint_slot_d[r] = '{valid: maint_i[r].valid, req: maint_i[r], eval: maint_eval[r]};

      // A held head also hides the entry behind it, to keep FCFS
      if (!ready[0]) begin
        cas_slot_d[r][0].valid = 1'b0;
        cas_slot_d[r][1].valid = 1'b0;
      end
      if (!ready[1]) cas_slot_d[r][1].valid = 1'b0;
    end
  end

  // Slot matches
  // A hard slot's fields reach the slot late through the queue pick, so each
  // head is matched against the offers of every rank alongside the pick,
  // and the pick then selects the matches like any other field of the head.
  logic [Requestors-1:0][Ranks-1:0][3:0] head_pa_bank;
  logic [Requestors-1:0][Ranks-1:0][2:0] head_pa_group;
  logic [Requestors-1:0][Ranks-1:0][1:0] head_cas_bank, head_cas_group;

  always_comb begin
    for (int p = 0; p < Requestors; p++) begin
      for (int r = 0; r < Ranks; r++) begin
        for (int j = 0; j < 2; j++) begin
          head_pa_group[p][r][j] = (hard_head[p].bg == pa_slot_q[r][j].bg);
          head_pa_bank[p][r][j] = head_pa_group[p][r][j] && (hard_head[p].ba == pa_slot_q[r][j].ba);
          head_cas_group[p][r][j] = (hard_head[p].bg == cas_slot_q[r][j].bg);
          head_cas_bank[p][r][j]  = head_cas_group[p][r][j] &&
                                    (hard_head[p].ba == cas_slot_q[r][j].ba);
        end
        head_pa_group[p][r][2] = (hard_head[p].bg == maint_slot_q[r].req.bg);
        head_pa_bank[p][r][2]  = head_pa_group[p][r][2] &&
                                 (hard_head[p].ba == maint_slot_q[r].req.ba);
        head_pa_bank[p][r][3]  = (hard_head[p].bg == prev_pa_q.bg) &&
                                 (hard_head[p].ba == prev_pa_q.ba);
      end
    end
  end

  always_comb begin
    for (int r = 0; r < Ranks; r++) begin
      for (int k = 0; k < 2; k++) begin
        cas_bank_hit_d[r][k]  = '0;
        pa_bank_hit_d[r][k]   = '0;
        pa_group_hit_d[r][k]  = '0;
        cas_group_hit_d[r][k] = '0;
        pre_bank_hit_d[r][k]  = '0;
        if (cfg_i.rank_hard[r] && !scrub_i[r]) begin
          for (int p = 0; p < Requestors; p++) begin
            if (cas_pick[r][k][p]) begin
              cas_bank_hit_d[r][k]  = cas_bank_hit_d[r][k] | head_pa_bank[p][r];
              cas_group_hit_d[r][k] = cas_group_hit_d[r][k] | head_cas_group[p][r];
            end
            if (pa_pick[r][k][p]) begin
              pa_bank_hit_d[r][k]  = pa_bank_hit_d[r][k] | head_pa_bank[p][r];
              pa_group_hit_d[r][k] = pa_group_hit_d[r][k] | head_pa_group[p][r];
              pre_bank_hit_d[r][k] = pre_bank_hit_d[r][k] | head_cas_bank[p][r];
            end
          end
        end else begin
          for (int j = 0; j < 2; j++) begin
            cas_bank_hit_d[r][k][j]  = (soft_cas_i[r][k].bg == pa_slot_q[r][j].bg) &&
                                       (soft_cas_i[r][k].ba == pa_slot_q[r][j].ba);
            pa_group_hit_d[r][k][j] = (soft_pa_i[r][k].bg == pa_slot_q[r][j].bg);
            pa_bank_hit_d[r][k][j]   = pa_group_hit_d[r][k][j] &&
                                       (soft_pa_i[r][k].ba == pa_slot_q[r][j].ba);
            cas_group_hit_d[r][k][j] = (soft_cas_i[r][k].bg == cas_slot_q[r][j].bg);
            pre_bank_hit_d[r][k][j]  = (soft_pa_i[r][k].bg == cas_slot_q[r][j].bg) &&
                                       (soft_pa_i[r][k].ba == cas_slot_q[r][j].ba);
          end
          cas_bank_hit_d[r][k][2] = (soft_cas_i[r][k].bg == maint_slot_q[r].req.bg) &&
                                    (soft_cas_i[r][k].ba == maint_slot_q[r].req.ba);
          pa_group_hit_d[r][k][2] = (soft_pa_i[r][k].bg == maint_slot_q[r].req.bg);
          pa_bank_hit_d[r][k][2]  = pa_group_hit_d[r][k][2] &&
                                    (soft_pa_i[r][k].ba == maint_slot_q[r].req.ba);
          cas_bank_hit_d[r][k][3] = (soft_cas_i[r][k].bg == prev_pa_q.bg) &&
                                    (soft_cas_i[r][k].ba == prev_pa_q.ba);
          pa_bank_hit_d[r][k][3]  = (soft_pa_i[r][k].bg == prev_pa_q.bg) &&
                                    (soft_pa_i[r][k].ba == prev_pa_q.ba);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cas_bank_hit_q  <= '0;
      pa_bank_hit_q   <= '0;
      pa_group_hit_q  <= '0;
      cas_group_hit_q <= '0;
      pre_bank_hit_q  <= '0;
    end else begin
      cas_bank_hit_q  <= cas_bank_hit_d;
      pa_bank_hit_q   <= pa_bank_hit_d;
      pa_group_hit_q  <= pa_group_hit_d;
      cas_group_hit_q <= cas_group_hit_d;
      pre_bank_hit_q  <= pre_bank_hit_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < Ranks; r++) begin
        for (int k = 0; k < 2; k++) begin
          cas_slot_q[r][k] <= '0;
          pa_slot_q[r][k]  <= '0;
          soft_cas_q[r][k] <= '0;
          soft_pa_q[r][k]  <= '0;
          for (int j = 0; j < 2; j++) same_line_q[r][k][j] <= 1'b0;
        end
        maint_slot_q[r] <= '0;
      end
    end else begin
      cas_slot_q   <= cas_slot_d;
      pa_slot_q    <= pa_slot_d;
      maint_slot_q <= maint_slot_d;
      for (int r = 0; r < Ranks; r++) begin
        for (int k = 0; k < 2; k++) begin
          for (int j = 0; j < 2; j++) begin
            same_line_q[r][k][j] <= (soft_cas_i[r][k].tag == soft_cas_q[r][j].tag);
          end
          soft_cas_q[r][k] <= '{
              row: soft_cas_i[r][k].row,
              col: soft_cas_i[r][k].col,
              tag: soft_cas_i[r][k].tag
          };
          soft_pa_q[r][k] <= '{row: soft_pa_i[r][k].row, col: '0, tag: '0};
        end
      end
    end
  end

  // ===========================================================================
  // Slots seen from the decision cycle
  // ===========================================================================
  // A slot is dropped when it issued in the previous cycle, or when its bank
  // or rank took a PRE, ACT or maintenance command in either of the two
  // previous cycles. The second slot
  // stands in for a dropped first one. A soft CAS is known by its tag, which
  // names one line of one port. The tags are compared when the slots load,
  // against the slot that the previous CAS of the rank came from, which keeps
  // the comparator off the decision.
  logic [Ranks-1:0] prev_cas_here, prev_pa_here, prev_act_here;

  logic [Ranks-1:0] cas_has, cas_iss, cas_follow, cas_alt, cas_next_wr, cas_next_live;
  logic        [Ranks-1:0] prev_alt_q;  // slot of each rank that its previous CAS came from
  phase_mask_t [Ranks-1:0] cas_mask;
  slot_t                   cas_pick_slot                                                    [Ranks];

  logic [Ranks-1:0] pa_has, pa_maint, pa_alt, pa_held;
  phase_mask_t [Ranks-1:0] pa_mask;
  slot_t                   pa_pick_slot[Ranks];

  assign prev_cas_here = prev_sel_q.cas_here;
  assign prev_pa_here  = prev_sel_q.pa_here;
  assign prev_act_here = prev_sel_q.act_here;

  // ACT-to-ACT wait of the previous ACT by bank group, selected once by its
  // phase for every slot
  phase_num_t [1:0] act_effect;

  always_comb begin
    act_effect = '0;
    for (int q = 0; q < NumPhases; q++) begin
      for (int g = 0; g < 2; g++) begin
        act_effect[g] = act_effect[g] | (prev_sel_q.pa_phase[q] ? effect.act_act[g][q] : '0);
      end
    end
  end

  // CAS slots that survive the drop rule, for the open-bank check
  logic [Ranks-1:0][1:0] cas_live;

  always_comb begin
    for (int r = 0; r < Ranks; r++) begin
      logic        live    [2];
      logic        usable  [2];
      logic        follow  [2];
      phase_mask_t mask    [2];
      phase_mask_t pa_legal[2];

      // CAS slots
      for (int k = 0; k < 2; k++) begin
        // The bank of the slot is read only through the slot matches
        /* verilator lint_off UNUSEDSIGNAL */
        slot_t slot;
        /* verilator lint_on UNUSEDSIGNAL */
        logic wr, issued, touched;
        phase_num_t effect_phase, bus_phase, follow_phase;

        slot = cas_slot_q[r][k];
        wr = (slot.cmd == CmdWr);
        issued  = prev_cas_q.valid && (prev_cas_q.src == slot.src) &&
                  ((slot.src == SrcHard) ? (prev_cas_q.id == slot.id) :
                   (prev_cas_here[r] && (prev_cas_q.cmd == slot.cmd) &&
                    same_line_q[r][k][prev_alt_q[r]]));
        touched = touched_at(rank_idx_t'(r), cas_bank_hit_q[r][k]);
        live[k] = slot.valid && !issued && !touched;
        cas_live[r][k] = live[k];

        effect_phase = prev_cas_here[r] ?
            prev_sel_q.cas_cas[cas_group_hit_q[r][k][prev_alt_q[r]]][wr] : '0;
        bus_phase = bus[last_rank!=rank_idx_t'(r)][wr];
        follow_phase = bus[1][wr];

        mask[k] = slot.eval.mask & phase_from(effect_phase) & phase_from(bus_phase);
        usable[k] = live[k] && !(hold_i[r] && slot.src != SrcScrub) && !(rd_block_i && !wr);
        follow[k] = usable[k] && follow_ok[wr] && phase_reached(slot.eval.early, follow_phase) &&
            (effect_phase <= follow_phase);
      end

      // FCFS: the second slot is used only when the first was dropped
      cas_alt[r]       = !live[0];
      cas_pick_slot[r] = cas_alt[r] ? cas_slot_q[r][1] : cas_slot_q[r][0];
      cas_has[r]       = cas_alt[r] ? usable[1] : usable[0];
      cas_mask[r]      = cas_has[r] ? (cas_alt[r] ? mask[1] : mask[0]) : '0;
      cas_iss[r]       = (cas_mask[r] != '0);
      cas_follow[r]    = cas_alt[r] ? follow[1] : follow[0];
      cas_next_live[r] = !cas_alt[r] && live[1];
      cas_next_wr[r]   = cas_next_live[r] && (cas_slot_q[r][1].cmd == CmdWr);

      // PRE/ACT slots
      for (int k = 0; k < 2; k++) begin
        logic act, touched;
        phase_num_t act_phase, pre_phase;

        act = (pa_slot_q[r][k].cmd == CmdAct);
        touched = touched_at(rank_idx_t'(r), pa_bank_hit_q[r][k]);

        act_phase = (act && prev_act_here[r]) ?
            act_effect[(pa_group_hit_q[r][k]&pa_taken_q[r])!='0] : '0;
        pre_phase = (!act && prev_cas_here[r] && pre_bank_hit_q[r][k][prev_alt_q[r]]) ?
                    prev_sel_q.cas_pre : '0;

        pa_legal[k] = (prev_act_here[r] ? pa_slot_q[r][k].eval.mask_act :
                                          pa_slot_q[r][k].eval.mask) &
                      phase_from(act_phase) & phase_from(pre_phase);
        if (!pa_slot_q[r][k].valid || touched) pa_legal[k] = '0;
      end

      // A maintenance request takes the rank's place. It waits out a cycle
      // after any command of its rank, whose limits the slot does not hold.
      // Scrub candidates pass the hold, which only stops normal traffic.
      pa_held[r]      = hold_i[r] && (pa_slot_q[r][0].src != SrcScrub);
      pa_maint[r]     = maint_slot_q[r].valid;
      pa_alt[r]       = 1'b0;
      pa_pick_slot[r] = pa_slot_q[r][0];
      pa_mask[r]      = '0;
      if (pa_maint[r]) begin
        if (!prev_cas_here[r] && !prev_pa_here[r]) pa_mask[r] = maint_slot_q[r].eval.mask;
      end else if (pa_legal[0] != '0) begin
        if (!pa_held[r]) pa_mask[r] = pa_legal[0];
      end else begin
        pa_alt[r]       = 1'b1;
        pa_pick_slot[r] = pa_slot_q[r][1];
        if (!pa_held[r]) pa_mask[r] = pa_legal[1];
      end
      pa_has[r] = (pa_mask[r] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_alt_q <= '0;
      pa_taken_q <= '0;
    end else begin
      prev_alt_q <= cas_alt;
      for (int r = 0; r < Ranks; r++) begin
        pa_taken_q[r] <= {pa_maint[r], !pa_maint[r] && pa_alt[r], !pa_maint[r] && !pa_alt[r]};
      end
    end
  end

  // ===========================================================================
  // Level 2 and level 1
  // ===========================================================================
  logic [Ranks-1:0] keep_for;

  // A rank keeps the turn when its second CAS is live and is not a read
  // behind a write
  always_comb begin
    for (int r = 0; r < Ranks; r++) begin
      keep_for[r] = cas_next_live[r] && !((cas_pick_slot[r].cmd == CmdWr) && !cas_next_wr[r]);
    end
  end

  logic [Ranks-1:0] pa_clash;

  // A PRE or ACT cannot go with a CAS of its rank to the same bank
  always_comb begin
    for (int r = 0; r < Ranks; r++) begin
      pa_clash[r] = pa_maint[r] || ((pa_pick_slot[r].bg == cas_pick_slot[r].bg) &&
                                    (pa_pick_slot[r].ba == cas_pick_slot[r].ba));
    end
  end

  vd_arb_l2 #(
    .Ranks(Ranks)
  ) u_l2 (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cas_has_i   (cas_has),
    .cas_iss_i   (cas_iss),
    .cas_follow_i(cas_follow),
    .cas_mask_i  (cas_mask),
    .keep_i      (keep_for),
    .pa_has_i    (pa_has),
    .pa_mask_i   (pa_mask),
    .pa_clash_i  (pa_clash),
    .cas_grant_o (cas_grant),
    .cas_phase_o (cas_phase),
    .pa_grant_o  (pa_grant),
    .pa_phase_o  (pa_phase)
  );

  // ===========================================================================
  // Decision by rank
  // ===========================================================================
  // Each rank's offer carries its whole command, read from the slots and the
  // heads before the decision, so the grant and the phase only select one.
  // The hard heads reach this unit late, and a head looked up by the
  // decided slot would put their mux behind the decision.
  payload_t [Ranks-1:0][1:0] cas_payload;
  row_t     [Ranks-1:0][1:0] pa_row;

  always_comb begin
    for (int r = 0; r < Ranks; r++) begin
      for (int k = 0; k < 2; k++) begin
        req_idx_t cas_id, pa_id;
        cas_id = cas_slot_q[r][k].id;
        pa_id  = pa_slot_q[r][k].id;
        if (cas_slot_q[r][k].src == SrcHard) begin
          cas_payload[r][k] = '{
              row: hard_i[cas_id].row,
              col: hard_i[cas_id].col,
              tag: hard_i[cas_id].tag
          };
        end else begin
          cas_payload[r][k] = soft_cas_q[r][k];
        end
        if (pa_slot_q[r][k].src == SrcHard) begin
          pa_row[r][k] = hard_i[pa_id].row;
        end else begin
          pa_row[r][k] = soft_pa_q[r][k].row;
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < Ranks; r++) begin
      payload_t cas_load;
      cas_load = cas_payload[r][cas_alt[r]];

      cas_offer[r] = '0;
      cas_offer[r].valid = cas_has[r];
      cas_offer[r].cmd = cas_pick_slot[r].cmd;
      cas_offer[r].rank = rank_t'(r);
      cas_offer[r].bg = cas_pick_slot[r].bg;
      cas_offer[r].ba = cas_pick_slot[r].ba;
      cas_offer[r].row = cas_load.row;
      cas_offer[r].col = cas_load.col;
      cas_offer[r].tag = cas_load.tag;
      cas_offer[r].src = cas_pick_slot[r].src;
      cas_offer[r].id = (cas_pick_slot[r].src == SrcHard) ? PoolIdxWidth'(cas_pick_slot[r].id) : '0;

      pa_offer[r] = '0;
      pa_offer[r].valid = pa_has[r];
      pa_offer[r].rank = rank_t'(r);
      if (pa_maint[r]) begin
        pa_offer[r].cmd = maint_slot_q[r].req.cmd;
        pa_offer[r].bg  = maint_slot_q[r].req.bg;
        pa_offer[r].ba  = maint_slot_q[r].req.ba;
        pa_offer[r].row = maint_slot_q[r].req.row;
        pa_offer[r].src = SrcMaint;
      end else begin
        pa_offer[r].cmd = pa_pick_slot[r].cmd;
        pa_offer[r].bg  = pa_pick_slot[r].bg;
        pa_offer[r].ba  = pa_pick_slot[r].ba;
        pa_offer[r].row = pa_row[r][pa_alt[r]];
        pa_offer[r].src = pa_pick_slot[r].src;
        pa_offer[r].id  = (pa_pick_slot[r].src == SrcHard) ? PoolIdxWidth'(pa_pick_slot[r].id) : '0;
      end
    end
  end

  // ===========================================================================
  // Decided commands
  // ===========================================================================
  always_comb begin
    cas_issue = '0;
    pa_issue  = '0;
    for (int r = 0; r < Ranks; r++) begin
      cas_issue    = cas_issue | (cas_grant[r] ? cas_offer[r] : '0);
      pa_issue     = pa_issue | (pa_grant[r] ? pa_offer[r] : '0);
      maint_ack[r] = pa_grant[r] && pa_maint[r];
    end
    cas_issue.valid = (cas_grant != '0);
    cas_issue.phase = phase_index(cas_phase);
    pa_issue.valid  = (pa_grant != '0);
    pa_issue.phase  = phase_index(pa_phase);
  end

  // ===========================================================================
  // Issue register
  // ===========================================================================
  // Every consumer but the timing tracker and this unit takes the decision a
  // cycle late from here. Each group has a copy of its own, so the decision
  // drives only these flops and synthesis does not merge them into one net
  // that crosses the die.
  // Beside the decided commands, each copy carries the decision decoded by
  // rank from the slots and grants: the power-down and self-refresh entries
  // and exits, whose CKE change the power unit's hold needs early in its
  // cycle, and the CAS slot that a soft CAS was taken from, which the pool
  // would otherwise find by comparing the decided CAS with its candidates.
  // The rank of a decided PRE, ACT or PREA is decoded for the soft unit,
  // which drops its registered candidates of that rank's bank with it.
  logic [Ranks-1:0] bank_cmd, low_enter, low_exit;
  logic [Ranks-1:0][1:0] soft_slot;

  always_comb begin
    for (int r = 0; r < Ranks; r++) begin
      bank_cmd[r]     = pa_grant[r] && (pa_offer[r].cmd inside {CmdAct, CmdPre, CmdPrea});
      low_enter[r]    = maint_ack[r] && (maint_slot_q[r].req.cmd inside {CmdPde, CmdSre});
      low_exit[r]     = maint_ack[r] && (maint_slot_q[r].req.cmd inside {CmdPdx, CmdSrx});
      soft_slot[r][0] = cas_grant[r] && (cas_pick_slot[r].src == SrcSoft) && !cas_alt[r];
      soft_slot[r][1] = cas_grant[r] && (cas_pick_slot[r].src == SrcSoft) && cas_alt[r];
    end
  end

  for (genvar c = 0; c < NumIssueCopies; c++) begin : g_issue
    (* keep *) issued_t issued_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        issued_q <= '0;
      end else begin
        issued_q <= '{
            cas: cas_issue,
            pa: pa_issue,
            ack: NumRanks'(maint_ack),
            bank_cmd: NumRanks'(bank_cmd),
            low_enter: NumRanks'(low_enter),
            low_exit: NumRanks'(low_exit),
            soft_slot: (2 * NumRanks)'(soft_slot)
        };
      end
    end

    assign issued_o[c] = issued_q;
  end

  // ===========================================================================
  // Registered copy for the performance counters
  // ===========================================================================
  // The counters take each CAS one cycle after its decision, from a register
  // of their own that is kept apart from the other copies of the decision.
  // Their decode and load enables are then off the decision path.
  typedef struct packed {
    logic  valid;
    cmd_e  cmd;
    rank_t rank;
    port_t port;
    logic  scrub;
  } count_t;

  (* keep *) count_t cas_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cas_count_q <= '0;
    end else begin
      cas_count_q <= '{
          valid: cas_issue.valid,
          cmd: cas_issue.cmd,
          rank: cas_issue.rank,
          port: cas_issue.tag.port,
          scrub: cas_issue.tag.scrub
      };
    end
  end

  always_comb begin
    cas_count_o           = '0;
    cas_count_o.valid     = cas_count_q.valid;
    cas_count_o.cmd       = cas_count_q.cmd;
    cas_count_o.rank      = cas_count_q.rank;
    cas_count_o.tag.port  = cas_count_q.port;
    cas_count_o.tag.scrub = cas_count_q.scrub;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef VD_NO_ASSERT
  logic pa_on_cas_bank, cas_rank_ok, cas_head_held, pa_head_held, cas_again, pa_again;

  always_comb begin
    req_idx_t cas_id, pa_id;
    cas_id = req_idx_t'(cas_issue.id);
    pa_id = req_idx_t'(pa_issue.id);
    pa_on_cas_bank = cas_issue.valid && pa_issue.valid && is_pa(pa_issue.cmd) &&
        (cas_issue.rank == pa_issue.rank) && (cas_issue.bg == pa_issue.bg) &&
        (cas_issue.ba == pa_issue.ba);
    cas_rank_ok = (cas_issue.src != SrcHard) || (cfg_i.port[cas_id].rank == cas_issue.rank);
    // A hard head holds until it issues, so the slot still matches it
    cas_head_held  = (cas_issue.src != SrcHard) ||
                     (hard_head[cas_id].valid && (hard_head[cas_id].cmd == cas_issue.cmd) &&
                      (hard_head[cas_id].bg == cas_issue.bg) &&
                      (hard_head[cas_id].ba == cas_issue.ba));
    pa_head_held   = (pa_issue.src != SrcHard) ||
                     (hard_head[pa_id].valid && (hard_head[pa_id].cmd == pa_issue.cmd) &&
                      (hard_head[pa_id].bg == pa_issue.bg) && (hard_head[pa_id].ba == pa_issue.ba));
    // Two decisions in a row never issue the same hard command twice
    cas_again      = prev_cas_q.valid && (cas_issue.src == SrcHard) &&
                     (prev_cas_q.src == SrcHard) && (cas_id == prev_cas_q.id);
    pa_again       = prev_pa_q.valid && (pa_issue.src == SrcHard) && (prev_pa_q.src == SrcHard) &&
                     (pa_id == prev_pa_q.id);
  end

  // Level 2 counts a live CAS as usable, so a CAS to a closed bank would
  // keep its rank's turn without ever issuing and hold off the hard ranks.
  // Every source offers a CAS only to a bank open in its own view, and the
  // drop rule covers the two decisions that view may lag.
  for (genvar r = 0; r < Ranks; r++) begin : g_cas_open
    for (genvar k = 0; k < 2; k++) begin : g_slot
      `VD_ASSERT(
          a_cas_open,
          cas_live[r][k] |-> u_timing.u_state.open_q[r][{cas_slot_q[r][k].bg, cas_slot_q[r][k].ba}],
          clk_i, rst_ni)
    end
  end

  `VD_ASSERT(a_one_command_per_phase,
             !(cas_issue.valid && pa_issue.valid) || (cas_issue.phase != pa_issue.phase), clk_i,
             rst_ni)
  `VD_ASSERT(a_no_pa_to_cas_bank, !pa_on_cas_bank, clk_i, rst_ni)
  `VD_ASSERT(a_cas_is_cas, !cas_issue.valid || is_cas(cas_issue.cmd), clk_i, rst_ni)
  `VD_ASSERT(a_hold_cas, !(cas_issue.valid && cas_issue.src != SrcScrub && hold_i[cas_issue.rank]),
             clk_i, rst_ni)
  `VD_ASSERT(
      a_hold_pa,
      !(pa_issue.valid && !(pa_issue.src inside {SrcMaint, SrcScrub}) && hold_i[pa_issue.rank]),
      clk_i, rst_ni)
  `VD_ASSERT(a_scrub_src, !(cas_issue.valid && cas_issue.src == SrcScrub) || cas_issue.tag.scrub,
             clk_i, rst_ni)
  `VD_ASSERT(a_rd_block, !(cas_issue.valid && cas_issue.cmd == CmdRd && rd_block_i), clk_i, rst_ni)
  `VD_ASSERT_ONEHOT0(a_maint_ack_onehot, maint_ack, clk_i, rst_ni)
  // The slot still holds a request in the cycle after its acknowledge, and
  // only the wait after a command of the rank keeps it from a second one
  `VD_ASSERT(a_maint_ack_once, (maint_ack & issued_o[CopyPwr].ack) == '0, clk_i, rst_ni)
  `VD_ASSERT(a_hard_cas_rank, !cas_issue.valid || cas_rank_ok, clk_i, rst_ni)
  // The decoded fields of the issue register agree with the decided commands
  `VD_ASSERT(
      a_bank_cmd_rank,
      (bank_cmd == '0) || (pa_issue.cmd inside {CmdAct, CmdPre, CmdPrea} && bank_cmd == pa_grant),
      clk_i, rst_ni)
  `VD_ASSERT(a_low_enter_cmd,
             (low_enter == '0) || (pa_issue.cmd inside {CmdPde, CmdSre} && low_enter == maint_ack),
             clk_i, rst_ni)
  `VD_ASSERT(a_low_exit_cmd,
             (low_exit == '0) || (pa_issue.cmd inside {CmdPdx, CmdSrx} && low_exit == maint_ack),
             clk_i, rst_ni)
  `VD_ASSERT(
      a_soft_slot_cas,
      (soft_slot == '0) || (cas_issue.valid && cas_issue.src == SrcSoft && soft_slot[cas_issue.rank] != '0),
      clk_i, rst_ni)
  `VD_ASSERT_ONEHOT0(a_soft_slot_onehot, soft_slot, clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_cas_known, cas_issue.valid, clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_pa_known, pa_issue.valid, clk_i, rst_ni)
  `VD_ASSERT(a_cas_head_held, !cas_issue.valid || cas_head_held, clk_i, rst_ni)
  `VD_ASSERT(a_pa_head_held, !pa_issue.valid || pa_head_held, clk_i, rst_ni)
  `VD_ASSERT(a_no_double_cas, !(cas_issue.valid && cas_again), clk_i, rst_ni)
  `VD_ASSERT(a_no_double_pa, !(pa_issue.valid && pa_again), clk_i, rst_ni)
`endif

endmodule
