// =============================================================================
// vd_arb_props.sv : scheduling properties checked from the DDR4 rules
// =============================================================================

`include "vd_assert.svh"

// Formal tools take immediate assertions; simulators run the concurrent form.
// The unbounded wait proof (VD_WAIT_PROOF) keeps only p_cas_bound, because
// the time stamps of the other checks wrap in an unbounded run, and the
// unbounded order proof (VD_ORDER_PROOF) keeps only p_fcfs, which reads no
// time stamp. The bounded proofs leave p_cas_bound out, as their depth is
// short of its limit, and the cover tasks (VD_COVER_ONLY) keep no assertion.
`ifdef FORMAL
`define VD_FORMAL_PROP(name, expr) \
  always @(posedge clk_i) if (rst_ni && started_q) name : assert (expr);
`ifdef VD_COVER_ONLY
`define VD_PROP(name, expr)
`define VD_WAIT_PROP(name, expr)
`define VD_ORDER_PROP(name, expr)
`elsif VD_WAIT_PROOF
`define VD_PROP(name, expr)
`define VD_WAIT_PROP(name, expr) `VD_FORMAL_PROP(name, expr)
`define VD_ORDER_PROP(name, expr)
`elsif VD_ORDER_PROOF
`define VD_PROP(name, expr)
`define VD_WAIT_PROP(name, expr)
`define VD_ORDER_PROP(name, expr) `VD_FORMAL_PROP(name, expr)
`else
`define VD_PROP(name, expr) `VD_FORMAL_PROP(name, expr)
`define VD_WAIT_PROP(name, expr)
`define VD_ORDER_PROP(name, expr) `VD_FORMAL_PROP(name, expr)
`endif
`else
`define VD_PROP(name, expr) `VD_ASSERT(name, expr, clk_i, rst_ni && started_q)
`define VD_WAIT_PROP(name, expr) `VD_PROP(name, expr)
`define VD_ORDER_PROP(name, expr) `VD_PROP(name, expr)
`endif

module vd_arb_props
  import vd_pkg::*;
#(
  parameter int unsigned Ranks = vd_pkg::NumRanks,
  parameter int unsigned Requestors = vd_pkg::NumPorts,
  parameter int unsigned TimeWidth = 32,
  parameter int unsigned TimeStart = 4096,  // nCK of the first cycle, past every limit
  parameter int unsigned AgeWidth = 8,  // nCK since a requestor's own commands
  parameter int unsigned WaitWidth = 10,  // cycles since CAS queue entry
  parameter int unsigned Bound = 0  // tighter wait cap of a testbench, 0 for none
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input vd_reg_pkg::timing_t                  timing_i,
    input rank_t               [Requestors-1:0] rank_of_i,
    input cand_t               [Requestors-1:0] hard_i,
    input issue_t                               cas_issue_i,
    input issue_t                               pa_issue_i,
    input logic                                 check_gap_i,
    input logic                                 check_bound_i
);

  typedef logic [TimeWidth-1:0] time_t;

  // ===========================================================================
  // Time
  // ===========================================================================
  logic  started_q;
  time_t now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      now_q     <= time_t'(TimeStart);
    end else begin
      started_q <= 1'b1;
      now_q     <= now_q + time_t'(NumPhases);
    end
  end

  function automatic time_t after(input time_t from, input int unsigned gap);
    return from + time_t'(gap);
  endfunction

  function automatic time_t latest(input time_t a, input time_t b);
    return (a > b) ? a : b;
  endfunction

  // Limits in nCK
  int unsigned cl, cwl, burst;
  assign cl    = int'(timing_i.cl);
  assign cwl   = int'(timing_i.cwl);
  assign burst = BurstBeats / 2;

  // ===========================================================================
  // History of the channel
  // ===========================================================================
  logic  open_q       [Ranks] [     NumBanks];
  time_t act_q        [Ranks] [     NumBanks];
  time_t pre_q        [Ranks] [     NumBanks];
  time_t rd_q         [Ranks] [     NumBanks];
  time_t wr_end_q     [Ranks] [     NumBanks];
  time_t act_bg_q     [Ranks] [NumBankGroups];
  time_t cas_bg_q     [Ranks] [NumBankGroups];
  time_t wr_end_bg_q  [Ranks] [NumBankGroups];
  time_t act_hist_q   [Ranks] [            4];
  time_t cas_rank_q   [Ranks];
  time_t rd_rank_q    [Ranks];
  time_t wr_end_rank_q[Ranks];
  time_t pdx_q        [Ranks];
  logic  cke_q        [Ranks];
  time_t bus_end_q;
  logic  bus_used_q;
  rank_t bus_rank_q;

  time_t cas_at, pa_at, cas_start;
  logic cas_rd;
  bank_t cas_bank, pa_bank;

  assign cas_at    = now_q + time_t'(cas_issue_i.phase);
  assign pa_at     = now_q + time_t'(pa_issue_i.phase);
  assign cas_rd    = (cas_issue_i.cmd == CmdRd);
  assign cas_start = after(cas_at, cas_rd ? cl : cwl);
  assign cas_bank  = {cas_issue_i.bg, cas_issue_i.ba};
  assign pa_bank   = {pa_issue_i.bg, pa_issue_i.ba};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < Ranks; r++) begin
        for (int b = 0; b < NumBanks; b++) begin
          open_q[r][b]   <= 1'b0;
          act_q[r][b]    <= '0;
          pre_q[r][b]    <= '0;
          rd_q[r][b]     <= '0;
          wr_end_q[r][b] <= '0;
        end
        for (int g = 0; g < NumBankGroups; g++) begin
          act_bg_q[r][g]    <= '0;
          cas_bg_q[r][g]    <= '0;
          wr_end_bg_q[r][g] <= '0;
        end
        for (int k = 0; k < 4; k++) act_hist_q[r][k] <= '0;
        cas_rank_q[r]    <= '0;
        rd_rank_q[r]     <= '0;
        wr_end_rank_q[r] <= '0;
        pdx_q[r]         <= '0;
        cke_q[r]         <= 1'b0;
      end
      bus_end_q  <= '0;
      bus_used_q <= 1'b0;
      bus_rank_q <= '0;
    end else begin
      if (cas_issue_i.valid) begin
        cas_bg_q[cas_issue_i.rank][cas_issue_i.bg] <= cas_at;
        cas_rank_q[cas_issue_i.rank]               <= cas_at;
        if (cas_rd) begin
          rd_q[cas_issue_i.rank][cas_bank] <= cas_at;
          rd_rank_q[cas_issue_i.rank]      <= cas_at;
        end else begin
          wr_end_q[cas_issue_i.rank][cas_bank]          <= after(cas_start, burst);
          wr_end_bg_q[cas_issue_i.rank][cas_issue_i.bg] <= after(cas_start, burst);
          wr_end_rank_q[cas_issue_i.rank]               <= after(cas_start, burst);
        end
        bus_end_q  <= after(cas_start, burst);
        bus_used_q <= 1'b1;
        bus_rank_q <= cas_issue_i.rank;
      end
      if (pa_issue_i.valid) begin
        unique case (pa_issue_i.cmd)
          CmdAct: begin
            open_q[pa_issue_i.rank][pa_bank]         <= 1'b1;
            act_q[pa_issue_i.rank][pa_bank]          <= pa_at;
            act_bg_q[pa_issue_i.rank][pa_issue_i.bg] <= pa_at;
            act_hist_q[pa_issue_i.rank][0]           <= pa_at;
            for (int k = 1; k < 4; k++) begin
              act_hist_q[pa_issue_i.rank][k] <= act_hist_q[pa_issue_i.rank][k-1];
            end
          end
          CmdPre: begin
            open_q[pa_issue_i.rank][pa_bank] <= 1'b0;
            pre_q[pa_issue_i.rank][pa_bank]  <= pa_at;
          end
          CmdPrea: begin
            for (int b = 0; b < NumBanks; b++) begin
              open_q[pa_issue_i.rank][b] <= 1'b0;
              pre_q[pa_issue_i.rank][b]  <= pa_at;
            end
          end
          CmdPdx, CmdSrx: begin
            cke_q[pa_issue_i.rank] <= 1'b1;
            pdx_q[pa_issue_i.rank] <= pa_at;
          end
          CmdPde, CmdSre: cke_q[pa_issue_i.rank] <= 1'b0;
          default:        ;
        endcase
      end
    end
  end

  // Earliest nCK of a CAS by the rules of its bank, group and rank
  function automatic time_t cas_ready(input logic rd, input rank_t r, input bg_t g, input bank_t b);
    time_t e;
    e = after(act_q[r][b], timing_i.rcd);
    e = latest(e, after(cas_bg_q[r][g], timing_i.ccd_l));
    e = latest(e, after(cas_rank_q[r], timing_i.ccd_s));
    e = latest(e, after(pdx_q[r], timing_i.xp));
    if (rd) begin
      e = latest(e, after(wr_end_bg_q[r][g], timing_i.wtr_l));
      e = latest(e, after(wr_end_rank_q[r], timing_i.wtr_s));
    end else begin
      e = latest(e, after(rd_rank_q[r], timing_i.rtw));
    end
    return e;
  endfunction

  // ===========================================================================
  // Commands break no rule
  // ===========================================================================
  logic cas_legal, pa_legal, bus_legal;

  always_comb begin
    rank_t r;
    cas_legal = 1'b1;
    bus_legal = 1'b1;
    if (cas_issue_i.valid) begin
      r = cas_issue_i.rank;
      cas_legal = open_q[r][cas_bank] && cke_q[r] &&
          (cas_at >= cas_ready(cas_rd, r, cas_issue_i.bg, cas_bank));
      if (bus_used_q) begin
        bus_legal = (cas_start >= bus_end_q) &&
            ((r == bus_rank_q) || (cas_start >= after(bus_end_q, timing_i.rtr)));
      end
    end

    pa_legal = 1'b1;
    if (pa_issue_i.valid) begin
      r = pa_issue_i.rank;
      unique case (pa_issue_i.cmd)
        CmdAct: begin
          time_t ready;
          ready    = after(pre_q[r][pa_bank], timing_i.rp);
          ready    = latest(ready, after(act_q[r][pa_bank], timing_i.rc));
          ready    = latest(ready, after(act_bg_q[r][pa_issue_i.bg], timing_i.rrd_l));
          ready    = latest(ready, after(act_hist_q[r][0], timing_i.rrd_s));
          ready    = latest(ready, after(act_hist_q[r][3], timing_i.faw));
          ready    = latest(ready, after(pdx_q[r], timing_i.xp));
          pa_legal = !open_q[r][pa_bank] && cke_q[r] && (pa_at >= ready);
        end
        CmdPre: begin
          time_t ready;
          ready    = after(act_q[r][pa_bank], timing_i.ras);
          ready    = latest(ready, after(rd_q[r][pa_bank], timing_i.rtp));
          ready    = latest(ready, after(wr_end_q[r][pa_bank], timing_i.wr));
          ready    = latest(ready, after(pdx_q[r], timing_i.xp));
          pa_legal = cke_q[r] && (pa_at >= ready);
        end
        CmdPdx:  pa_legal = !cke_q[r];
        default: pa_legal = 1'b1;
      endcase
    end
  end

  `VD_PROP(p_cas_legal, cas_legal)
  `VD_PROP(p_bus_legal, bus_legal)
  `VD_PROP(p_pa_legal, pa_legal)
  `VD_PROP(p_one_per_phase,
           !(cas_issue_i.valid && pa_issue_i.valid) || (cas_issue_i.phase != pa_issue_i.phase))
  logic pa_on_cas_bank;

  assign pa_on_cas_bank = cas_issue_i.valid && pa_issue_i.valid &&
                          (pa_issue_i.cmd inside {CmdPre, CmdAct}) &&
                          (pa_issue_i.rank == cas_issue_i.rank) && (pa_bank == cas_bank);

  `VD_PROP(p_pa_not_cas_bank, !pa_on_cas_bank)

  // ===========================================================================
  // Ages of each requestor's own commands
  // ===========================================================================
  // Activeness reads saturating ages instead of the time stamps above, so the
  // unbounded wait proof has a finite state. An age is the nCK from the
  // command to the start of the current cycle.
  typedef logic [AgeWidth-1:0] age_t;

  localparam age_t AgeMax = '1;

  age_t act_age_q    [     Ranks] [NumBanks];
  age_t own_cas_age_q[Requestors];

  function automatic age_t age_step(input age_t age);
    return (age > AgeMax - age_t'(NumPhases)) ? AgeMax : age + age_t'(NumPhases);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < Ranks; r++) begin
        for (int b = 0; b < NumBanks; b++) act_age_q[r][b] <= AgeMax;
      end
    end else begin
      for (int r = 0; r < Ranks; r++) begin
        for (int b = 0; b < NumBanks; b++) begin
          if (pa_issue_i.valid && pa_issue_i.cmd == CmdAct && pa_issue_i.rank == rank_t'(r) &&
              pa_bank == bank_t'(b)) begin
            act_age_q[r][b] <= age_t'(NumPhases) - age_t'(pa_issue_i.phase);
          end else begin
            act_age_q[r][b] <= age_step(act_age_q[r][b]);
          end
        end
      end
    end
  end

  // nCK still needed after `age` to meet a spacing of `gap`
  function automatic int unsigned left_after(input int unsigned gap, input age_t age);
    return (gap > int'(age)) ? gap - int'(age) : 0;
  endfunction

  // Every spacing must fit the age counters, or a saturated age would hide it
  logic ages_fit;

  assign ages_fit = int'(timing_i.rcd) <= int'(AgeMax) && cl + burst <= int'(AgeMax) &&
                    int'(timing_i.rtw) <= int'(AgeMax) &&
                    cwl + burst + int'(timing_i.wtr_l) <= int'(AgeMax) &&
                    cwl + burst + int'(timing_i.wtr_s) <= int'(AgeMax);

  `VD_PROP(p_ages_fit, ages_fit)

  // ===========================================================================
  // CAS queue order
  // ===========================================================================
  // A CAS head is examined in every cycle but the one after its requestor
  // issued, when it may still show the issued command. It enters its rank's
  // queue in the first cycle examined in which the requestor's own limits let
  // it issue in the following cycle: tRCD of its bank and the data of its
  // last CAS.
  logic [Requestors-1:0] cas_head, is_issued, new_head, entering;
  logic [Requestors-1:0] issued_q, entered_q;
  cand_t [Requestors-1:0]                 head_q;
  logic  [Requestors-1:0][Requestors-1:0] older_q;
  logic                                   own_cas_wr_q[Requestors];
  bg_t                                    own_cas_bg_q[Requestors];
  time_t                                  own_ready   [Requestors];
  logic  [ WaitWidth-1:0]                 wait_q      [Requestors];

  always_comb begin
    for (int p = 0; p < Requestors; p++) begin
      int unsigned gap, left;
      cand_t c;
      c = hard_i[p];
      cas_head[p] = c.valid && (c.cmd inside {CmdRd, CmdWr});
      is_issued[p] = (cas_issue_i.valid && cas_issue_i.src == SrcHard &&
                      cas_issue_i.id == PoolIdxWidth'(p)) ||
                     (pa_issue_i.valid && pa_issue_i.src == SrcHard &&
                      pa_issue_i.id == PoolIdxWidth'(p));
      new_head[p] = issued_q[p] || (hard_i[p] != head_q[p]);

      // Spacing after the requestor's own last CAS
      if (own_cas_wr_q[p]) begin
        gap = (c.cmd == CmdWr) ? cwl + burst :
            cwl + burst + ((own_cas_bg_q[p] == c.bg) ? timing_i.wtr_l : timing_i.wtr_s);
      end else begin
        gap = (c.cmd == CmdWr && timing_i.rtw > cl + burst) ? timing_i.rtw : cl + burst;
      end
      left = left_after(gap, own_cas_age_q[p]);
      if (left_after(timing_i.rcd, act_age_q[c.rank][{c.bg, c.ba}]) > left) begin
        left = left_after(timing_i.rcd, act_age_q[c.rank][{c.bg, c.ba}]);
      end
      own_ready[p] = after(now_q, left);

      // Issue is possible in the next cycle when left <= 7
      entering[p] = cas_head[p] && !issued_q[p] && !(entered_q[p] && !new_head[p]) &&
                    (left <= 2 * NumPhases - 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q  <= '0;
      entered_q <= '0;
      head_q    <= '0;
      older_q   <= '0;
      for (int p = 0; p < Requestors; p++) begin
        own_cas_age_q[p] <= AgeMax;
        own_cas_wr_q[p]  <= 1'b0;
        own_cas_bg_q[p]  <= '0;
        wait_q[p]        <= '0;
      end
    end else begin
      issued_q <= is_issued;
      head_q   <= hard_i;
      for (int p = 0; p < Requestors; p++) begin
        if (entering[p]) begin
          entered_q[p] <= 1'b1;
          wait_q[p]    <= 0;
          for (int q = 0; q < Requestors; q++) begin
            older_q[q][p] <= (q != p) && (entered_q[q] && !is_issued[q] || entering[q] && (q < p));
            older_q[p][q] <= 1'b0;
          end
        end else if (is_issued[p] || !cas_head[p] || new_head[p]) begin
          entered_q[p] <= 1'b0;
        end else if (entered_q[p] && wait_q[p] != '1) begin
          wait_q[p] <= wait_q[p] + 1'b1;
        end
        if (is_issued[p] && cas_issue_i.valid && cas_issue_i.src == SrcHard &&
            cas_issue_i.id == PoolIdxWidth'(p)) begin
          own_cas_age_q[p] <= age_t'(NumPhases) - age_t'(cas_issue_i.phase);
          own_cas_wr_q[p]  <= !cas_rd;
          own_cas_bg_q[p]  <= cas_issue_i.bg;
        end else begin
          own_cas_age_q[p] <= age_step(own_cas_age_q[p]);
        end
      end
    end
  end

  // The issued CAS had entered, and no older entry of its rank waits
  logic fcfs_ok;

  always_comb begin
    int unsigned p;
    fcfs_ok = 1'b1;
    if (cas_issue_i.valid && cas_issue_i.src == SrcHard) begin
      p       = int'(cas_issue_i.id) % Requestors;
      fcfs_ok = entered_q[p];
      for (int q = 0; q < Requestors; q++) begin
        if (q != p && rank_of_i[q] == rank_of_i[p] && entered_q[q] && older_q[q][p]) begin
          fcfs_ok = 1'b0;
        end
      end
    end
  end

  `VD_ORDER_PROP(p_fcfs, fcfs_ok)

  // ===========================================================================
  // An active CAS issues within its wait bound
  // ===========================================================================
  // C_rd and C_wr are the CAS waits of bound_terms in the reference model
  // (vd_ref_pkg), for R ranks and the M requestors of the rank. The chain
  // starts at most CL + 3 nCK after the start of the entry cycle, and a CAS
  // decided w cycles after entry starts its data no earlier than 4 w + L, so
  // w <= floor((C_x + CL - L + 3) / 4). The formal harness compares these
  // limits with the reference model itself.
  function automatic int cas_wait_limit(input vd_reg_pkg::timing_t t, input int ranks,
                                        input int requestors, input logic write);
    int d, g_rd, g_wr, g_2, q_rd, q_wr, q_max, t_turn, t_own, c;
    d      = int'(t.cl) - int'(t.cwl);
    g_rd   = max_int(t.ccd_l, 4 + int'(t.wtr_l) + int'(t.cl));
    g_wr   = max_int(t.ccd_l, int'(t.rtw) - d);
    g_2    = max_int(max_int(t.ccd_l, int'(t.rtw) - d), int'(t.wtr_l) - int'(t.wtr_s));
    q_rd   = g_rd + int'(t.rtr) - 1;
    q_wr   = g_wr + d + int'(t.rtr) - 1;
    q_max  = max_int(q_rd, q_wr);
    t_turn = q_max + g_2 + d + int'(t.rtr) + 7;
    t_own  = q_max + 4;
    c      = requestors * (ranks - 1) * t_turn + (requestors - 1) * t_own;
    return write ? (c + q_wr + d + 3) / 4 : (c + q_rd + 3) / 4;
  endfunction

  function automatic int max_int(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  localparam int WaitMax = 2 ** WaitWidth - 1;

  int   wait_rd_limit[Ranks];
  int   wait_wr_limit[Ranks];
  logic bound_ok;

  always_comb begin
    for (int r = 0; r < Ranks; r++) begin
      int requestors;
      requestors = 0;
      for (int q = 0; q < Requestors; q++) requestors += int'(rank_of_i[q] == rank_t'(r));
      wait_rd_limit[r] = cas_wait_limit(timing_i, Ranks, requestors, 1'b0);
      wait_wr_limit[r] = cas_wait_limit(timing_i, Ranks, requestors, 1'b1);
    end

    // A limit at the saturated count could never be passed
    bound_ok = ages_fit;
    for (int q = 0; q < Requestors; q++) begin
      int limit;
      limit = (hard_i[q].cmd == CmdWr) ? wait_wr_limit[rank_of_i[q]] : wait_rd_limit[rank_of_i[q]];
      if (limit >= WaitMax) bound_ok = 1'b0;
      if (entered_q[q] && int'(wait_q[q]) > limit) bound_ok = 1'b0;
      if (entered_q[q] && Bound != 0 && int'(wait_q[q]) >= Bound) bound_ok = 1'b0;
    end
  end

  `VD_WAIT_PROP(p_cas_bound, !check_bound_i || bound_ok)

  // ===========================================================================
  // Backlogged bursts sit at most tRTR apart
  // ===========================================================================
  // When the oldest queued CAS of any rank could start its data within tRTR of
  // the end of the last burst, the next burst starts within tRTR.
  logic follow_now, follow_seen_q, gap_ok;

  always_comb begin
    follow_now = 1'b0;
    for (int p = 0; p < Requestors; p++) begin
      logic  head;
      time_t ready;
      cand_t c;
      c    = hard_i[p];
      head = entered_q[p];
      for (int q = 0; q < Requestors; q++) begin
        if (q != p && rank_of_i[q] == rank_of_i[p] && entered_q[q] && older_q[q][p]) head = 1'b0;
      end
      ready = latest(now_q,
                     latest(own_ready[p], cas_ready(c.cmd == CmdRd, c.rank, c.bg, {c.bg, c.ba})));
      if (head && bus_used_q && open_q[c.rank][{c.bg, c.ba}] && cke_q[c.rank] && after(
              ready, (c.cmd == CmdRd) ? cl : cwl
          ) <= after(
              bus_end_q, timing_i.rtr
          )) begin
        follow_now = 1'b1;
      end
    end
    gap_ok = !(cas_issue_i.valid && bus_used_q && (follow_now || follow_seen_q) &&
               (cas_start > after(bus_end_q, timing_i.rtr)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) follow_seen_q <= 1'b0;
    else follow_seen_q <= !cas_issue_i.valid && (follow_seen_q || follow_now);
  end

  `VD_PROP(p_backlog_gap, !check_gap_i || gap_ok)

endmodule

`undef VD_PROP
`undef VD_WAIT_PROP
`undef VD_ORDER_PROP
`ifdef FORMAL
`undef VD_FORMAL_PROP
`endif
