// =============================================================================
// vd_arb_wait_inv.sv : invariants that strengthen the wait induction
// =============================================================================

`ifdef VD_WAIT_INV

// The checker reads the harness, the unit and the property checker by
// hierarchical name, so it is bound into the harness and has no ports but
// the clock and reset.
module vd_arb_wait_inv
  import vd_pkg::*;
  import vd_timing_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned Ranks = NumRanks;
  localparam int unsigned Requestors = NumPorts;
  localparam int unsigned CntWidth = 3;

  typedef logic [CntWidth-1:0] cnt_t;
  typedef logic [3:0] age_t;
  typedef logic [5:0] count_t;

  // ===========================================================================
  // Cycles since reset
  // ===========================================================================
  // The limit tables settle two cycles after reset. The count saturates, and
  // below saturation it also bounds every wait.
  count_t since_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) since_q <= '0;
    else if (since_q != '1) since_q <= since_q + 1'b1;
  end

  vd_reg_pkg::timing_t             timing;
  logic                [Ranks-1:0] hard;

  assign timing = vd_arb_formal.cfg.timing;
  assign hard   = vd_arb_formal.cfg.rank_hard;

  // Banks of each role: a hard requestor owns ba 0 or 2 of groups 0 and 1,
  // and the soft candidates reach ba 0 and 1 of the same groups.
  function automatic logic owned(input logic hard_rank, input int unsigned b);
    return hard_rank ? (b % 2 == 0) && (b < 8) : (b % 4 < 2) && (b < 8);
  endfunction

  // A task that proved a group in a run of its own assumes it instead
`ifdef VD_WAIT_INV_ASSUMED
  `define VD_INV(name, expr) \
    always @(posedge clk_i) if (rst_ni) name : assume (expr);
`else
  `define VD_INV(name, expr) \
    always @(posedge clk_i) if (rst_ni) name : assert (expr);
`endif
`ifdef VD_WAIT_SERVICE_ASSUMED
  `define VD_SERVICE(name, expr) \
    always @(posedge clk_i) if (rst_ni) name : assume (expr);
`else
  `define VD_SERVICE(name, expr) \
    always @(posedge clk_i) if (rst_ni) name : assert (expr);
`endif

  // ===========================================================================
  // First two cycles after reset
  // ===========================================================================
  // Nothing is queued or decided before the heads load, and the limit
  // registers still hold their reset values in the first cycle.
  logic start_empty, start_reset;

  always_comb begin
    start_empty = !u_arb.prev_cas_q.valid && !u_arb.prev_pa_q.valid &&
                  (u_arb.prev_sel_q == '0) && (u_arb.u_l3.cas_in_q == '0) &&
                  (u_arb.u_l3.pa_in_q == '0) && (u_arb.u_l3.cas_older_q == '0) &&
                  (u_arb.u_l3.pa_older_q == '0) && (u_props.entered_q == '0) &&
                  (u_props.issued_q == '0) && (u_arb.u_timing.u_state.cas_dec_q == '0) &&
                  (u_arb.u_timing.u_state.pa_dec_q == '0) && (u_arb.u_timing.u_state.bus_q == '0);
    for (int r = 0; r < Ranks; r++) begin
      for (int k = 0; k < 2; k++) begin
        if ((hard[r] || since_q == 0) &&
            (u_arb.cas_slot_q[r][k].valid || u_arb.pa_slot_q[r][k].valid)) begin
          start_empty = 1'b0;
        end
      end
    end
    start_reset = (u_arb.u_timing.u_limit.limit_q == '0) &&
                  (u_arb.u_timing.u_limit.effect_q == '0) &&
                  (u_arb.u_timing.u_limit.bus_tab_q == '0) &&
                  (u_arb.u_timing.u_limit.load_o == '0) &&
                  (u_arb.u_timing.u_limit.load_long_o == '0) && (vd_arb_formal.head_q == '0) &&
                  (vd_arb_formal.open_q == '0) && (vd_arb_formal.awake_q == '0);
    for (int r = 0; r < Ranks; r++) begin
      if (u_arb.maint_slot_q[r].valid) start_reset = 1'b0;
    end
  end

  `VD_INV(p_inv_start, since_q > 1 || (start_empty && (since_q != 0 || start_reset)))

  // ===========================================================================
  // Limit tables
  // ===========================================================================
  function automatic limit_t from_next(input limit_t limit, input int unsigned phase);
    limit_t sum;
    sum = limit + limit_t'(phase);
    return (sum > limit_t'(NumPhases)) ? sum - limit_t'(NumPhases) : '0;
  endfunction

  logic limits_held, loads_held;

  always_comb begin
    limits_held = (u_arb.u_timing.u_limit.limit_q == u_arb.u_timing.u_limit.limit_d) &&
                  (u_arb.u_timing.u_limit.effect_q == u_arb.u_timing.u_limit.effect_d) &&
                  (u_arb.u_timing.u_limit.bus_tab_q == u_arb.u_timing.u_limit.bus_tab_d);
    loads_held = 1'b1;
    for (int q = 0; q < NumPhases; q++) begin
      for (int n = 0; n < NumLoads; n++) begin
        if (u_arb.u_timing.u_limit.load_o[n][q] != cnt_t'(from_next(
                u_arb.u_timing.u_limit.load_limit[n], q
            ))) begin
          loads_held = 1'b0;
        end
      end
      for (int n = 0; n < NumLongLoads; n++) begin
        if (u_arb.u_timing.u_limit.load_long_o[n][q] != cnt_t'(from_next(
                u_arb.u_timing.u_limit.load_long_limit[n], q
            ))) begin
          loads_held = 1'b0;
        end
      end
      if (u_arb.u_timing.u_limit.ras_bound_o[q] !=
          u_arb.u_timing.u_limit.limit_d.rc_ras + limit_t'(q + NumPhases)) begin
        loads_held = 1'b0;
      end
    end
    for (int k = 0; k < PhaseMax; k++) begin
      if (u_arb.u_timing.u_limit.rcd_bound_o[k] !=
          u_arb.u_timing.u_limit.limit_d.rc_rcd + limit_t'(k + NumPhases)) begin
        loads_held = 1'b0;
      end
    end
  end

  `VD_INV(p_inv_limits, since_q < 1 || limits_held)
  `VD_INV(p_inv_loads, since_q < 2 || loads_held)

  // Copies of the tRAS bound. vd_timing keeps one per rank, and each loads
  // the capped sum of the bound that ras_bound_o loads in the same cycle, so
  // from the first cycle on every copy holds that sum of ras_bound_o. The
  // copies also equal each other in the reset cycle, when all are zero. With
  // the harness's timing set the sum reaches the cap in every phase, so only
  // a copy that falls below the cap can fail this.
  function automatic logic [CntWidth:0] within_of(input limit_t bound);
    logic [LimitWidth:0] top;
    top = {1'b0, bound} + (LimitWidth + 1)'(NumPhases);
    return (top > (LimitWidth + 1)'(1 << CntWidth)) ? (CntWidth + 1)'(1 << CntWidth) :
        (CntWidth + 1)'(top);
  endfunction

  logic ras_copies_same, ras_copies_held;

  always_comb begin
    ras_copies_same = 1'b1;
    ras_copies_held = 1'b1;
    for (int c = 0; c < Ranks; c++) begin
      for (int q = 0; q < NumPhases; q++) begin
        if (u_arb.u_timing.u_limit.ras_within_o[c][q] !=
            u_arb.u_timing.u_limit.ras_within_o[0][q]) begin
          ras_copies_same = 1'b0;
        end
        if (u_arb.u_timing.u_limit.ras_within_o[c][q] != within_of(
                u_arb.u_timing.u_limit.ras_bound_o[q]
            )) begin
          ras_copies_held = 1'b0;
        end
      end
    end
  end

  `VD_INV(p_inv_ras_within, ras_copies_same && (since_q < 1 || ras_copies_held))

  // Rank of each hard requestor, decoded from the configuration
  logic rank_sel_held;

  always_comb begin
    rank_sel_held = 1'b1;
    for (int p = 0; p < Requestors; p++) begin
      if (u_arb.u_timing.rank_sel_q[p] != (Ranks'(1) << vd_arb_formal.cfg.port[p].rank)) begin
        rank_sel_held = 1'b0;
      end
    end
  end

  `VD_INV(p_inv_rank_sel, since_q < 1 || rank_sel_held)

  // ===========================================================================
  // Heads and bank state of the harness
  // ===========================================================================
  // A head keeps its requestor's fixed rank, bank and port, and its command
  // matches the bank, as the input constraints choose it.
  function automatic logic shaped(input cand_t head, input int unsigned p);
    cand_t shape;
    shape          = '0;
    shape.rank     = rank_t'(p / 2);
    shape.ba       = ba_t'(2 * (p % 2));
    shape.tag.port = port_t'(p);
    if (!(head.cmd inside {CmdPre, CmdAct, CmdRd, CmdWr})) return 1'b0;
    head.valid = 1'b0;
    head.cmd   = CmdNop;
    head.bg[0] = 1'b0;
    return head == shape;
  endfunction

  logic heads_shaped, heads_match_bank;

  always_comb begin
    heads_shaped     = 1'b1;
    heads_match_bank = 1'b1;
    for (int p = 0; p < Requestors; p++) begin
      logic open;
      open = vd_arb_formal.open_q[p][vd_arb_formal.head_q[p].bg[0]];
      if (!shaped(vd_arb_formal.head_q[p], p)) heads_shaped = 1'b0;
      if (since_q >= 2 && !shaped(u_props.head_q[p], p)) heads_shaped = 1'b0;
      if (vd_arb_formal.head_q[p].valid &&
          ((vd_arb_formal.head_q[p].cmd == CmdAct) ? open : !open)) begin
        heads_match_bank = 1'b0;
      end
    end
  end

  `VD_INV(p_inv_heads_shaped, since_q < 1 || heads_shaped)
  `VD_INV(p_inv_heads_match_bank, heads_match_bank)

  // ===========================================================================
  // Bank and power state of the timing unit
  // ===========================================================================
  // Requestor p owns bank {0, g, p % 2, 0} of rank p / 2 in each group g, and
  // no other bank of a hard rank opens. A soft rank opens only the banks its
  // candidates reach.
  logic banks_match, power_match;

  always_comb begin
    banks_match = 1'b1;
    power_match = 1'b1;
    for (int r = 0; r < Ranks; r++) begin
      for (int b = 0; b < NumBanks; b++) begin
        logic open;
        if (hard[r]) begin
          open = owned(1'b1, b) ? vd_arb_formal.open_q[2*r+(b/2)%2][b/4] : 1'b0;
          if (u_arb.u_timing.u_state.open_now[r][b] != open) banks_match = 1'b0;
        end else if (!owned(1'b0, b) && u_arb.u_timing.u_state.open_now[r][b]) begin
          banks_match = 1'b0;
        end
      end
      if (u_arb.u_timing.u_state.power_now[r] !=
          (vd_arb_formal.awake_q[r] ? PowerUp : PowerDown)) begin
        power_match = 1'b0;
      end
    end
  end

  `VD_INV(p_inv_banks, banks_match)
  `VD_INV(p_inv_power, power_match)

  // ===========================================================================
  // Copies of the previous decision
  // ===========================================================================
  function automatic logic one_or_none(input logic [3:0] bits);
    return (bits & (bits - 4'd1)) == '0;
  endfunction

  logic prev_match, dec_match;

  always_comb begin
    logic cas_valid, pa_valid;
    cas_valid  = u_arb.prev_cas_q.valid;
    pa_valid   = u_arb.prev_pa_q.valid;
    prev_match = 1'b1;
    dec_match  = 1'b1;

    // Decision registers of vd_arb
    if (cas_valid && !(u_arb.prev_cas_q.src inside {SrcHard, SrcSoft} &&
                       u_arb.prev_cas_q.cmd inside {CmdRd, CmdWr})) begin
      prev_match = 1'b0;
    end
    if (pa_valid && !((u_arb.prev_pa_q.src inside {SrcHard, SrcSoft} &&
                       u_arb.prev_pa_q.cmd inside {CmdPre, CmdAct}) ||
                      (u_arb.prev_pa_q.src == SrcMaint && u_arb.prev_pa_q.cmd == CmdPdx))) begin
      prev_match = 1'b0;
    end
    if (!one_or_none(u_arb.prev_sel_q.cas_here) || !one_or_none(u_arb.prev_sel_q.pa_here)) begin
      prev_match = 1'b0;
    end
    if ((u_arb.prev_sel_q.cas_here != '0) != cas_valid) prev_match = 1'b0;
    if ((u_arb.prev_sel_q.pa_here != '0) != pa_valid) prev_match = 1'b0;
    if (!one_or_none(
            u_arb.prev_sel_q.pa_phase
        ) || ((u_arb.prev_sel_q.pa_phase != '0) != pa_valid)) begin
      prev_match = 1'b0;
    end
    if (cas_valid && u_arb.prev_cas_q.src == SrcHard &&
        (u_arb.prev_cas_q.bg[1] || u_arb.prev_cas_q.ba != ba_t'(2 * (u_arb.prev_cas_q.id % 2)))) begin
      prev_match = 1'b0;
    end
    if (cas_valid && u_arb.prev_cas_q.src == SrcSoft &&
        (u_arb.prev_cas_q.bg[1] || u_arb.prev_cas_q.ba[1] || u_arb.prev_cas_q.id != '0)) begin
      prev_match = 1'b0;
    end
    if (pa_valid && u_arb.prev_pa_q.src == SrcSoft &&
        (u_arb.prev_pa_q.bg[1] || u_arb.prev_pa_q.ba[1] || u_arb.prev_pa_q.id != '0)) begin
      prev_match = 1'b0;
    end
    if (pa_valid && u_arb.prev_pa_q.src == SrcHard &&
        (u_arb.prev_pa_q.bg[1] || u_arb.prev_pa_q.ba != ba_t'(2 * (u_arb.prev_pa_q.id % 2)))) begin
      prev_match = 1'b0;
    end
    if (pa_valid && u_arb.prev_pa_q.src == SrcMaint &&
        (u_arb.prev_pa_q.bg != '0 || u_arb.prev_pa_q.ba != '0)) begin
      prev_match = 1'b0;
    end
    for (int r = 0; r < Ranks; r++) begin
      if (u_arb.prev_sel_q.cas_here[r] &&
          (hard[r] ? (u_arb.prev_cas_q.src != SrcHard || u_arb.prev_cas_q.id / 2 != r) :
                     (u_arb.prev_cas_q.src != SrcSoft))) begin
        prev_match = 1'b0;
      end
      if (u_arb.prev_sel_q.pa_here[r] && u_arb.prev_pa_q.src == SrcHard &&
          (!hard[r] || u_arb.prev_pa_q.id / 2 != r)) begin
        prev_match = 1'b0;
      end
      if (u_arb.prev_sel_q.pa_here[r] && u_arb.prev_pa_q.src == SrcSoft && hard[r]) begin
        prev_match = 1'b0;
      end
      if (u_arb.prev_sel_q.act_here[r] !=
          (u_arb.prev_sel_q.pa_here[r] && u_arb.prev_pa_q.cmd == CmdAct)) begin
        prev_match = 1'b0;
      end
      if (u_arb.prev_sel_q.rank_touch[r] !=
          (u_arb.prev_sel_q.pa_here[r] && u_arb.prev_pa_q.src == SrcMaint)) begin
        prev_match = 1'b0;
      end
      if (u_arb.prev_sel_q.bank_touch[r] !=
          (u_arb.prev_sel_q.pa_here[r] && u_arb.prev_pa_q.cmd inside {CmdPre, CmdAct})) begin
        prev_match = 1'b0;
      end
    end

    // Decoded copies in the timing unit
    if (!one_or_none(
            u_arb.u_timing.u_state.cas_dec_q.phase
        ) || ((u_arb.u_timing.u_state.cas_dec_q.phase != '0) != cas_valid)) begin
      dec_match = 1'b0;
    end
    if (u_arb.u_timing.u_state.pa_dec_q.phase != u_arb.prev_sel_q.pa_phase) dec_match = 1'b0;
    if (u_arb.u_timing.u_state.cas_dec_q.write != (cas_valid && u_arb.prev_cas_q.cmd == CmdWr)) begin
      dec_match = 1'b0;
    end
    if (u_arb.u_timing.u_state.cas_dec_q.bg != (cas_valid ? u_arb.prev_cas_q.bg : '0)) begin
      dec_match = 1'b0;
    end
    if (u_arb.u_timing.u_state.pa_dec_q.bg != (pa_valid ? u_arb.prev_pa_q.bg : '0)) begin
      dec_match = 1'b0;
    end
    for (int r = 0; r < Ranks; r++) begin
      if (u_arb.u_timing.u_state.cas_dec_q.rd[r] !=
          (u_arb.prev_sel_q.cas_here[r] && u_arb.prev_cas_q.cmd == CmdRd)) begin
        dec_match = 1'b0;
      end
      if (u_arb.u_timing.u_state.cas_dec_q.wr[r] !=
          (u_arb.prev_sel_q.cas_here[r] && u_arb.prev_cas_q.cmd == CmdWr)) begin
        dec_match = 1'b0;
      end
      if (u_arb.u_timing.u_state.pa_dec_q.act[r] != u_arb.prev_sel_q.act_here[r]) dec_match = 1'b0;
      if (u_arb.u_timing.u_state.pa_dec_q.close[r] !=
          (u_arb.prev_sel_q.pa_here[r] && u_arb.prev_pa_q.cmd == CmdPre)) begin
        dec_match = 1'b0;
      end
      if (u_arb.u_timing.u_state.pa_dec_q.pdx[r] !=
          (u_arb.prev_sel_q.pa_here[r] && u_arb.prev_pa_q.cmd == CmdPdx)) begin
        dec_match = 1'b0;
      end
    end
    if (u_arb.u_timing.u_state.pa_dec_q.refresh != '0 || u_arb.u_timing.u_state.pa_dec_q.pde != '0 ||
        u_arb.u_timing.u_state.pa_dec_q.sre != '0 || u_arb.u_timing.u_state.pa_dec_q.srx != '0 ||
        u_arb.u_timing.u_state.pa_dec_q.mrs != '0 || u_arb.u_timing.u_state.pa_dec_q.zq != '0) begin
      dec_match = 1'b0;
    end
    for (int b = 0; b < NumBanks; b++) begin
      if (u_arb.u_timing.u_state.cas_dec_q.bank[b] !=
          (cas_valid && {u_arb.prev_cas_q.bg, u_arb.prev_cas_q.ba} == bank_t'(b))) begin
        dec_match = 1'b0;
      end
      if (u_arb.u_timing.u_state.pa_dec_q.bank[b] !=
          (pa_valid && {u_arb.prev_pa_q.bg, u_arb.prev_pa_q.ba} == bank_t'(b))) begin
        dec_match = 1'b0;
      end
    end
    for (int g = 0; g < NumBankGroups; g++) begin
      if (u_arb.u_timing.u_state.cas_dec_q.group[g] !=
          (cas_valid && u_arb.prev_cas_q.bg == bg_t'(g))) begin
        dec_match = 1'b0;
      end
      if (u_arb.u_timing.u_state.pa_dec_q.group[g] != (pa_valid && u_arb.prev_pa_q.bg == bg_t'(g))) begin
        dec_match = 1'b0;
      end
    end
    for (int p = 0; p < Requestors; p++) begin
      if (u_arb.u_timing.u_state.cas_dec_q.own[p] !=
          (cas_valid && u_arb.prev_cas_q.src == SrcHard && u_arb.prev_cas_q.id == 3'(p))) begin
        dec_match = 1'b0;
      end
      if (u_arb.u_timing.u_state.pa_dec_q.own_act[p] !=
          (pa_valid && u_arb.prev_pa_q.src == SrcHard && u_arb.prev_pa_q.cmd == CmdAct &&
           u_arb.prev_pa_q.id == 3'(p))) begin
        dec_match = 1'b0;
      end
    end
  end

  `VD_INV(p_inv_prev, prev_match)
  `VD_INV(p_inv_dec, dec_match)

  // The CAS decode by rank and bank and by rank and group, which the
  // evaluation reads in place of the bank and group fields of cas_dec_q: a
  // bit is set when cas_dec_q holds a read or write of that rank to that
  // bank or group.
  logic dec_rank_match;

  always_comb begin
    dec_rank_match = 1'b1;
    for (int r = 0; r < Ranks; r++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (u_arb.u_timing.u_state.rd_bank_q[r][b] !=
            (u_arb.u_timing.u_state.cas_dec_q.rd[r] && u_arb.u_timing.u_state.cas_dec_q.bank[b])) begin
          dec_rank_match = 1'b0;
        end
        if (u_arb.u_timing.u_state.wr_bank_q[r][b] !=
            (u_arb.u_timing.u_state.cas_dec_q.wr[r] && u_arb.u_timing.u_state.cas_dec_q.bank[b])) begin
          dec_rank_match = 1'b0;
        end
      end
      for (int g = 0; g < NumBankGroups; g++) begin
        if (u_arb.u_timing.u_state.rd_group_q[r][g] !=
            (u_arb.u_timing.u_state.cas_dec_q.rd[r] && u_arb.u_timing.u_state.cas_dec_q.group[g])) begin
          dec_rank_match = 1'b0;
        end
        if (u_arb.u_timing.u_state.wr_group_q[r][g] !=
            (u_arb.u_timing.u_state.cas_dec_q.wr[r] && u_arb.u_timing.u_state.cas_dec_q.group[g])) begin
          dec_rank_match = 1'b0;
        end
      end
    end
  end

  `VD_INV(p_inv_dec_rank, dec_rank_match)

  // Decoded fields of every copy of the issue register: the power-down and
  // self-refresh entries and exits of the maintenance command that the
  // previous decision took, the rank of its PRE, ACT or PREA, and the CAS
  // slot of its soft CAS
  logic issued_match;

  always_comb begin
    logic maint_here, soft_here;
    issued_match = 1'b1;
    for (int c = 0; c < NumIssueCopies; c++) begin
      for (int r = 0; r < Ranks; r++) begin
        maint_here = u_arb.prev_sel_q.pa_here[r] && u_arb.prev_pa_q.src == SrcMaint;
        soft_here  = u_arb.prev_sel_q.cas_here[r] && u_arb.prev_cas_q.src == SrcSoft;
        if (u_arb.issued_o[c].low_enter[r] !=
            (maint_here && u_arb.prev_pa_q.cmd inside {CmdPde, CmdSre})) begin
          issued_match = 1'b0;
        end
        if (u_arb.issued_o[c].low_exit[r] !=
            (maint_here && u_arb.prev_pa_q.cmd inside {CmdPdx, CmdSrx})) begin
          issued_match = 1'b0;
        end
        if (u_arb.issued_o[c].bank_cmd[r] !=
            (u_arb.prev_sel_q.pa_here[r] && u_arb.prev_pa_q.cmd inside {CmdAct, CmdPre, CmdPrea})) begin
          issued_match = 1'b0;
        end
        for (int k = 0; k < 2; k++) begin
          if (u_arb.issued_o[c].soft_slot[r][k] != (soft_here && u_arb.prev_alt_q[r] == k[0])) begin
            issued_match = 1'b0;
          end
        end
      end
    end
  end

  `VD_INV(p_inv_issued, issued_match)

  // ===========================================================================
  // Data bus counters
  // ===========================================================================
  // A burst loads at most phase 3 + CL + tRTR - CWL, so larger values come
  // only from an unreachable start.
  logic bus_small;

  always_comb begin
    bus_small = 1'b1;
    for (int o = 0; o < 2; o++) begin
      for (int c = 0; c < 2; c++) begin
        if (u_arb.u_timing.u_state.bus_q[o][c] >
            phase_num_t'(NumPhases - 1 + timing.cl + timing.rtr - timing.cwl)) begin
          bus_small = 1'b0;
        end
      end
    end
  end

  `VD_INV(p_inv_bus_small, since_q < 2 || bus_small)

  // ===========================================================================
  // Counters that no command of the harness loads
  // ===========================================================================
  // Banks outside those the harness reaches, groups 2 and 3, refresh,
  // self-refresh, mode register and ZQ limits stay at zero.
  logic idle_zero;

  always_comb begin
    idle_zero = 1'b1;
    for (int r = 0; r < Ranks; r++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (!owned(
                hard[r], b
            ) && (u_arb.u_timing.u_state.rc_q[r][b] != '0 || u_arb.u_timing.u_state.rp_q[r][b] !=
                  '0 || u_arb.u_timing.u_state.rtp_q[r][b] != '0 ||
                  u_arb.u_timing.u_state.wr_q[r][b] != '0)) begin
          idle_zero = 1'b0;
        end
      end
      for (int g = 2; g < NumBankGroups; g++) begin
        if (u_arb.u_timing.u_state.rrd_l_q[r][g] != '0 ||
            u_arb.u_timing.u_state.rd_rd_l_q[r][g] != '0 ||
            u_arb.u_timing.u_state.rd_wr_l_q[r][g] != '0 ||
            u_arb.u_timing.u_state.wr_rd_l_q[r][g] != '0 ||
            u_arb.u_timing.u_state.wr_wr_l_q[r][g] != '0) begin
          idle_zero = 1'b0;
        end
      end
      if (u_arb.u_timing.u_state.rfc_q[r] != '0 || u_arb.u_timing.u_state.xs_q[r] != '0 ||
          u_arb.u_timing.u_state.xsdll_q[r] != '0 || u_arb.u_timing.u_state.mod_q[r] != '0 ||
          u_arb.u_timing.u_state.mrd_q[r] != '0 || u_arb.u_timing.u_state.zqcs_q[r] != '0 ||
          u_arb.u_timing.u_state.cke_lo_q[r] != '0 || u_arb.u_timing.u_state.ckesr_q[r] != '0) begin
        idle_zero = 1'b0;
      end
    end
  end

  `VD_INV(p_inv_idle_zero, idle_zero)

  // ===========================================================================
  // Requestor queues of level 3
  // ===========================================================================
  logic order_strict;

  always_comb begin
    order_strict = 1'b1;
    for (int p = 0; p < Requestors; p++) begin
      if (!hard[p/2] && (u_arb.u_l3.cas_in_q[p] || u_arb.u_l3.pa_in_q[p])) order_strict = 1'b0;
    end
    for (int j = 0; j < Requestors; j++) begin
      for (int p = 0; p < Requestors; p++) begin
        if (u_arb.u_l3.cas_older_q[j][p] && !(u_arb.u_l3.cas_in_q[j] && u_arb.u_l3.cas_in_q[p])) begin
          order_strict = 1'b0;
        end
        if (u_arb.u_l3.pa_older_q[j][p] && !(u_arb.u_l3.pa_in_q[j] && u_arb.u_l3.pa_in_q[p])) begin
          order_strict = 1'b0;
        end
        if (j == p && (u_arb.u_l3.cas_older_q[j][p] || u_arb.u_l3.pa_older_q[j][p])) begin
          order_strict = 1'b0;
        end
        if (j != p && u_arb.u_l3.cas_in_q[j] && u_arb.u_l3.cas_in_q[p] &&
            u_arb.u_l3.cas_older_q[j][p] == u_arb.u_l3.cas_older_q[p][j]) begin
          order_strict = 1'b0;
        end
        if (j != p && u_arb.u_l3.pa_in_q[j] && u_arb.u_l3.pa_in_q[p] &&
            u_arb.u_l3.pa_older_q[j][p] == u_arb.u_l3.pa_older_q[p][j]) begin
          order_strict = 1'b0;
        end
      end
    end
  end

  `VD_INV(p_inv_order, order_strict)

  // ===========================================================================
  // Bookkeeping of the property checker
  // ===========================================================================
  // The checker's queue is the unit's CAS queue less the requestor that
  // issued in the previous cycle, whose head the unit passes over once.
  logic book_match;

  always_comb begin
    book_match = 1'b1;
    for (int p = 0; p < Requestors; p++) begin
      if (u_props.issued_q[p] != u_arb.skip[p]) book_match = 1'b0;
      if (u_props.entered_q[p] != (u_arb.u_l3.cas_in_q[p] && !u_props.issued_q[p])) begin
        book_match = 1'b0;
      end
      if (!u_props.issued_q[p] && u_props.head_q[p].valid &&
          u_props.head_q[p] != vd_arb_formal.head_q[p]) begin
        book_match = 1'b0;
      end
      if (u_props.entered_q[p] && since_q != '1 && u_props.wait_q[p] >= since_q) begin
        book_match = 1'b0;
      end
      if (u_props.entered_q[p] && !(vd_arb_formal.head_q[p].valid &&
                                    vd_arb_formal.head_q[p].cmd inside {CmdRd, CmdWr} &&
                                    u_props.head_q[p] == vd_arb_formal.head_q[p])) begin
        book_match = 1'b0;
      end
      for (int q = 0; q < Requestors; q++) begin
        if (u_props.entered_q[p] && u_props.entered_q[q] &&
            u_props.older_q[q][p] != u_arb.u_l3.cas_older_q[q][p]) begin
          book_match = 1'b0;
        end
      end
    end
  end

  `VD_INV(p_inv_book, book_match)

  // ===========================================================================
  // Own spacing against the checker's ages
  // ===========================================================================
  // Each counter of the timing unit holds what its limit leaves after the
  // age that the checker keeps for the same command.
  function automatic cnt_t left(input int unsigned limit, input age_t age);
    return (limit > age) ? cnt_t'(limit - age) : '0;
  endfunction

  logic own_match, act_match;

  always_comb begin
    int unsigned cl, cwl, burst;
    cl        = timing.cl;
    cwl       = timing.cwl;
    burst     = BurstBeats / 2;
    own_match = 1'b1;
    act_match = 1'b1;
    for (int p = 0; p < Requestors; p++) begin
      int unsigned same, other, write;
      age_t age;
      age = u_props.own_cas_age_q[p];
      same = u_props.own_cas_wr_q[p] ? cwl + burst + timing.wtr_l : cl + burst;
      other = u_props.own_cas_wr_q[p] ? cwl + burst + timing.wtr_s : cl + burst;
      write = u_props.own_cas_wr_q[p] ? cwl + burst :
          ((timing.rtw > cl + burst) ? timing.rtw : cl + burst);
      if (u_arb.u_timing.u_state.own_rd_same_now[p] != left(same, age)) own_match = 1'b0;
      if (u_arb.u_timing.u_state.own_rd_other_now[p] != left(other, age)) own_match = 1'b0;
      if (u_arb.u_timing.u_state.own_wr_now[p] != left(write, age)) own_match = 1'b0;
      if (u_arb.u_timing.u_state.own_cas_bg_now[p] != u_props.own_cas_bg_q[p]) own_match = 1'b0;
    end
    for (int r = 0; r < Ranks; r++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (hard[r] && u_arb.u_timing.u_state.rc_now[r][b] != left(
                timing.rc, u_props.act_age_q[r][b]
            )) begin
          act_match = 1'b0;
        end
      end
    end
  end

  `VD_INV(p_inv_own, own_match)
  `VD_INV(p_inv_act, act_match)

  // ===========================================================================
  // Candidate slots
  // ===========================================================================
  // A hard slot holds the previous cycle's head of a requestor of its rank,
  // and the CAS slots hold the oldest entries of the rank's queue. A soft
  // slot holds a command of its kind to a bank the soft candidates reach.
  logic slots_match;

  // A hard slot matches the checker's copy of its requestor's head
  function automatic logic hard_slot(input src_e src, input int unsigned p, input int unsigned r,
                                     input cmd_e cmd, input bg_t bg, input ba_t ba,
                                     input logic cas);
    cand_t head;
    head = u_props.head_q[p];
    return src == SrcHard && p / 2 == r && cmd == head.cmd && bg == head.bg && ba == head.ba &&
        (cas ? head.cmd inside {CmdRd, CmdWr} : head.cmd inside {CmdPre, CmdAct});
  endfunction

  function automatic logic soft_slot(input src_e src, input logic [2:0] id, input cmd_e cmd,
                                     input bg_t bg, input ba_t ba, input logic cas);
    return src == SrcSoft && id == '0 && !bg[1] && !ba[1] &&
        (cas ? cmd inside {CmdRd, CmdWr} : cmd inside {CmdPre, CmdAct});
  endfunction

  always_comb begin
    slots_match = 1'b1;
    for (int r = 0; r < Ranks; r++) begin
      for (int k = 0; k < 2; k++) begin
        int unsigned cas_id, pa_id;
        int older;
        logic cas_ok, pa_ok;
        cas_id = u_arb.cas_slot_q[r][k].id;
        pa_id  = u_arb.pa_slot_q[r][k].id;
        if (hard[r]) begin
          cas_ok = hard_slot(
            u_arb.cas_slot_q[r][k].src,
            cas_id,
            r,
            u_arb.cas_slot_q[r][k].cmd,
            u_arb.cas_slot_q[r][k].bg,
            u_arb.cas_slot_q[r][k].ba,
            1'b1
          ) && u_arb.u_l3.cas_in_q[cas_id];
          pa_ok = hard_slot(
            u_arb.pa_slot_q[r][k].src,
            pa_id,
            r,
            u_arb.pa_slot_q[r][k].cmd,
            u_arb.pa_slot_q[r][k].bg,
            u_arb.pa_slot_q[r][k].ba,
            1'b0
          ) && u_arb.u_l3.pa_in_q[pa_id];
        end else begin
          cas_ok = soft_slot(
            u_arb.cas_slot_q[r][k].src,
            u_arb.cas_slot_q[r][k].id,
            u_arb.cas_slot_q[r][k].cmd,
            u_arb.cas_slot_q[r][k].bg,
            u_arb.cas_slot_q[r][k].ba,
            1'b1
          );
          pa_ok = soft_slot(
            u_arb.pa_slot_q[r][k].src,
            u_arb.pa_slot_q[r][k].id,
            u_arb.pa_slot_q[r][k].cmd,
            u_arb.pa_slot_q[r][k].bg,
            u_arb.pa_slot_q[r][k].ba,
            1'b0
          );
        end
        if (u_arb.cas_slot_q[r][k].valid && !cas_ok) slots_match = 1'b0;
        if (u_arb.pa_slot_q[r][k].valid && !pa_ok) slots_match = 1'b0;

        // Entries of the rank's queue older than the one in CAS slot k
        older = 0;
        for (int j = 0; j < Requestors; j++) begin
          if (j / 2 == r && u_arb.u_l3.cas_in_q[j] && u_arb.u_l3.cas_older_q[j][cas_id]) older++;
        end
        if (hard[r] && u_arb.cas_slot_q[r][k].valid && older != k) slots_match = 1'b0;
      end
      if (hard[r] && u_arb.cas_slot_q[r][1].valid && !u_arb.cas_slot_q[r][0].valid) begin
        slots_match = 1'b0;
      end
      if (u_arb.maint_slot_q[r].valid && u_arb.maint_slot_q[r].req.cmd != CmdPdx) begin
        slots_match = 1'b0;
      end
      if (u_arb.maint_slot_q[r].valid !=
          (!vd_arb_formal.awake_q[r] ||
           (u_arb.prev_sel_q.pa_here[r] && u_arb.prev_pa_q.src == SrcMaint))) begin
        slots_match = 1'b0;
      end
    end
  end

  `VD_INV(p_inv_slots, since_q < 1 || slots_match)

`ifdef VD_WAIT_SERVICE
  // ===========================================================================
  // Service of each rank
  // ===========================================================================
  // A rank with a queued CAS issues one within ServiceGap cycles. A requestor
  // is served by the second such CAS at the latest, because its rank's queue
  // holds one other requestor and stays in order, so its wait is at most
  // 2 ServiceGap + 1 cycles, within the limit of p_cas_bound.
  localparam int unsigned ServiceGap = 20;

  count_t                  starve_q [Ranks];
  logic   [Requestors-1:0] served_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int r = 0; r < Ranks; r++) starve_q[r] <= '0;
      served_q <= '0;
    end else begin
      for (int r = 0; r < Ranks; r++) begin
        logic pending, issue;
        pending = 1'b0;
        for (int p = 2 * r; p < 2 * r + 2; p++) begin
          pending = pending || u_props.entered_q[p] || u_props.entering[p];
        end
        issue = vd_arb_formal.cas_issue.valid && (vd_arb_formal.cas_issue.rank == rank_t'(r));
        if (issue || !pending) starve_q[r] <= '0;
        else if (starve_q[r] != '1) starve_q[r] <= starve_q[r] + 1'b1;
      end
      for (int p = 0; p < Requestors; p++) begin
        logic other;
        other = vd_arb_formal.cas_issue.valid && (vd_arb_formal.cas_issue.rank == rank_t'(p / 2)) &&
            (vd_arb_formal.cas_issue.id != PoolIdxWidth'(p));
        served_q[p] <= u_props.entered_q[p] && !u_props.entering[p] && !u_props.is_issued[p] &&
            (served_q[p] || other);
      end
    end
  end

  logic service_ok, served_ok;

  always_comb begin
    service_ok = 1'b1;
    served_ok  = 1'b1;
    for (int r = 0; r < Ranks; r++) begin
      logic oldest;
      if (starve_q[r] > count_t'(ServiceGap)) service_ok = 1'b0;

      // The requestor that started the count is still queued
      oldest = 1'b0;
      for (int p = 2 * r; p < 2 * r + 2; p++) begin
        if (u_props.entered_q[p] && u_props.wait_q[p] + 1 >= starve_q[r]) oldest = 1'b1;
      end
      if (starve_q[r] != '0 && !oldest) served_ok = 1'b0;
      if (since_q != '1 && starve_q[r] > since_q) served_ok = 1'b0;
    end
    for (int p = 0; p < Requestors; p++) begin
      int unsigned mate, most;
      mate = p ^ 1;
      most = served_q[p] ? starve_q[p/2] + ServiceGap + 1 : starve_q[p/2];
      if (served_q[p] &&
          (!u_props.entered_q[p] || (u_props.entered_q[mate] && u_props.older_q[mate][p]))) begin
        served_ok = 1'b0;
      end
      if (u_props.entered_q[p] && u_props.wait_q[p] > most) served_ok = 1'b0;
    end
  end

  `VD_SERVICE(p_inv_served, served_ok)
  `VD_SERVICE(p_rank_service, service_ok)
`endif

  `undef VD_INV
  `undef VD_SERVICE

  // ===========================================================================
  // Longest waits reached from reset
  // ===========================================================================
  // Prove tasks drop these, and cover tasks drop the invariants above.
  logic [5:0] wait_most;

  always_comb begin
    wait_most = '0;
    for (int p = 0; p < Requestors; p++) begin
      if (u_props.entered_q[p] && u_props.wait_q[p] > wait_most) wait_most = u_props.wait_q[p];
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      c_wait_14 : cover (wait_most >= 14);
      c_wait_16 : cover (wait_most >= 16);
      c_wait_18 : cover (wait_most >= 18);
      c_wait_20 : cover (wait_most >= 20);
      c_wait_22 : cover (wait_most >= 22);
      c_wait_24 : cover (wait_most >= 24);
      c_wait_28 : cover (wait_most >= 28);
    end
  end

`ifdef VD_WAIT_SERVICE
  count_t starve_most;

  always_comb begin
    starve_most = '0;
    for (int r = 0; r < Ranks; r++) begin
      if (starve_q[r] > starve_most) starve_most = starve_q[r];
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      c_starve_12 : cover (starve_most >= 12);
      c_starve_16 : cover (starve_most >= 16);
      c_starve_18 : cover (starve_most >= 18);
      c_starve_20 : cover (starve_most >= 20);
      c_starve_21 : cover (starve_most >= 21);
    end
  end
`endif

endmodule

bind vd_arb_formal vd_arb_wait_inv u_wait_inv (
  .clk_i (clk_i),
  .rst_ni(rst_n)
);

`endif
