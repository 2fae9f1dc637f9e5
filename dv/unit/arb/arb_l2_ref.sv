// =============================================================================
// arb_l2_ref.sv : level 2 CAS reference, compared every cycle
// =============================================================================

`timescale 1ns / 1ps

module arb_l2_ref
  import vd_pkg::*;
  import vd_reg_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        check_i,
    input timing_t                     timing_i,
    input rank_t   [NumPorts-1:0]      rank_of_i,
    input cand_t   [NumPorts-1:0]      hard_i,
    input logic    [NumRanks-1:0]      soft_rank_i,
    input logic    [NumRanks-1:0]      scrub_i,
    input cand_t   [NumRanks-1:0][1:0] soft_cas_i,
    input issue_t                      cas_issue_i,
    input issue_t                      pa_issue_i
);

  localparam longint Never = -1_000_000;
  localparam int MaxReports = 20;

  // ===========================================================================
  // Command history, nCK of decision time
  // ===========================================================================
  longint act_at     [NumRanks] [     NumBanks];
  longint pa_cycle   [NumRanks] [     NumBanks];
  longint maint_cycle[NumRanks];
  longint cas_bg_at  [NumRanks] [NumBankGroups];
  longint wr_end_bg  [NumRanks] [NumBankGroups];
  longint cas_at     [NumRanks];
  longint rd_at      [NumRanks];
  longint wr_end     [NumRanks];
  longint ref_at     [NumRanks];
  longint pdx_at     [NumRanks];
  longint srx_at     [NumRanks];
  longint mrs_at     [NumRanks];
  longint zq_at      [NumRanks];
  longint bus_end;
  int     bus_rank;

  // ===========================================================================
  // Requestors and CAS queues
  // ===========================================================================
  typedef struct {
    bit     valid;
    cand_t  cmd;
    longint shown;
    longint first;  // first cycle it may be offered, by the pipeline
    longint entry;  // cycle it entered its rank's queue, Never before
  } head_t;

  head_t                 head          [NumPorts];
  cand_t                 soft_offer    [NumRanks] [2];
  cand_t                 soft_issued   [NumRanks];
  logic   [NumRanks-1:0] scrub_q;
  longint                soft_issued_at[NumRanks];
  longint                issued_at     [NumPorts];
  longint                own_cas_at    [NumPorts];
  bit                    own_cas_wr    [NumPorts];
  int                    own_cas_bg    [NumPorts];

  // ===========================================================================
  // Turn and results
  // ===========================================================================
  int                    turn;
  bit                    kept;
  longint                cycle;
  int                    checked;
  int                    total_checked;
  int                    mismatches;
  int                    reported;
  int                    case_count    [     1:4];

  function automatic longint max2(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint latency(cmd_e cmd);
    return (cmd == CmdRd) ? longint'(timing_i.cl) : longint'(timing_i.cwl);
  endfunction

  function automatic void clear();
    for (int r = 0; r < NumRanks; r++) begin
      for (int b = 0; b < NumBanks; b++) begin
        act_at[r][b]   = Never;
        pa_cycle[r][b] = Never;
      end
      for (int g = 0; g < NumBankGroups; g++) begin
        cas_bg_at[r][g] = Never;
        wr_end_bg[r][g] = Never;
      end
      cas_at[r]      = Never;
      maint_cycle[r] = Never;
      rd_at[r]       = Never;
      wr_end[r]      = Never;
      ref_at[r]      = Never;
      pdx_at[r]      = Never;
      srx_at[r]      = Never;
      mrs_at[r]      = Never;
      zq_at[r]       = Never;
    end
    bus_end  = Never;
    bus_rank = -1;
    foreach (head[p]) begin
      head[p]       = '{valid: 1'b0, cmd: '0, shown: Never, first: Never, entry: Never};
      issued_at[p]  = Never;
      own_cas_at[p] = Never;
      own_cas_wr[p] = 1'b0;
      own_cas_bg[p] = 0;
    end
    foreach (soft_issued[r]) begin
      soft_offer[r][0]  = '0;
      soft_offer[r][1]  = '0;
      soft_issued[r]    = '0;
      soft_issued_at[r] = Never;
    end
    scrub_q = '0;
    turn    = 0;
    kept    = 1'b0;
    cycle   = 0;
  endfunction

  // Optional trace of the reference view over a cycle window
  longint trace_from;
  longint trace_to;

  initial begin
    if (!$value$plusargs("L2_TRACE_FROM=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("L2_TRACE_TO=%d", trace_to)) trace_to = -2;
  end

  initial begin
    clear();
    checked       = 0;
    total_checked = 0;
    mismatches    = 0;
    reported      = 0;
    foreach (case_count[k]) case_count[k] = 0;
  end

  function automatic void report(string what);
    mismatches++;
    arb_fail_pkg::failures++;
    if (mismatches <= MaxReports) $error("arb_l2_ref: cycle %0d: %s", cycle, what);
  endfunction

  // ===========================================================================
  // Earliest data starts
  // ===========================================================================
  // Constraints of the rank, without the data bus
  function automatic longint rank_earliest(cand_t c);
    int     r = c.rank;
    int     g = c.bg;
    longint e;
    e = act_at[r][{c.bg, c.ba}] + timing_i.rcd;
    e = max2(e, cas_bg_at[r][g] + timing_i.ccd_l);
    e = max2(e, cas_at[r] + timing_i.ccd_s);
    e = max2(e, ref_at[r] + timing_i.rfc);
    e = max2(e, pdx_at[r] + timing_i.xp);
    e = max2(e, mrs_at[r] + timing_i.mod);
    e = max2(e, zq_at[r] + timing_i.zqcs);
    if (c.cmd == CmdRd) begin
      e = max2(e, wr_end_bg[r][g] + timing_i.wtr_l);
      e = max2(e, wr_end[r] + timing_i.wtr_s);
      e = max2(e, srx_at[r] + timing_i.xsdll);
    end else begin
      e = max2(e, rd_at[r] + timing_i.rtw);
      e = max2(e, srx_at[r] + timing_i.xs);
    end
    return e;
  endfunction

  // Constraints of the requestor's own earlier commands: its ACT, and its
  // previous CAS, whose burst the next one must follow
  function automatic longint requestor_earliest(int p, cand_t c);
    longint e;
    e = act_at[c.rank][{c.bg, c.ba}] + timing_i.rcd;
    if (own_cas_at[p] != Never) begin
      longint gap;
      if (!own_cas_wr[p]) begin
        gap = timing_i.cl + 4;
        if (c.cmd == CmdWr) gap = max2(gap, timing_i.rtw);
      end else begin
        gap = timing_i.cwl + 4;
        if (c.cmd == CmdRd) gap += (own_cas_bg[p] == c.bg) ? timing_i.wtr_l : timing_i.wtr_s;
      end
      e = max2(e, own_cas_at[p] + gap);
    end
    return e;
  endfunction

  // ===========================================================================
  // Queue entry
  // ===========================================================================
  // A CAS head is offered from the first cycle that is at least a command gap
  // after its requestor's previous decision and an event gap after its
  // acceptance, and in which its own constraints let it issue. It enters the
  // queue one cycle before, and heads entering together go in port order.
  function automatic void track_heads();
    for (int p = 0; p < NumPorts; p++) begin
      cand_t c = hard_i[p];
      bit    is_cas = c.valid && (c.cmd inside {CmdRd, CmdWr});
      bit    fresh;

      // The head seen in the cycle of its own issue is already gone
      if (issued_at[p] == cycle) continue;
      fresh = !head[p].valid || head[p].cmd != c || issued_at[p] == cycle - 1;
      if (!is_cas) begin
        head[p].valid = 1'b0;
      end else if (fresh) begin
        head[p].valid = 1'b1;
        head[p].cmd   = c;
        head[p].shown = cycle;
        head[p].first = (issued_at[p] == cycle - 1) ? cycle + 2 : cycle + 1;
        head[p].entry = Never;
      end
      if (head[p].valid && head[p].entry == Never && cycle + 1 >= head[p].first) begin
        if (requestor_earliest(p, head[p].cmd) <= 4 * (cycle + 1) + 3) head[p].entry = cycle;
      end
    end
  endfunction

  // Candidate k (0 head, 1 second) of a rank in this cycle. A soft rank, or
  // a rank taking the scrubber's candidates, takes the two offered in the
  // previous cycle, a hard rank the two oldest of its queue. One that issued
  // in the previous cycle stands down, and so does one whose bank took a PRE
  // or ACT, or whose rank took a maintenance command, in either of the two
  // previous cycles.
  function automatic bit candidate(int r, int k, output cand_t c, output int port);
    int n;
    port = -1;
    c    = '0;
    if (touched_rank(r)) return 1'b0;
    n = 0;
    for (int slot = 0; slot < 2; slot++) begin
      cand_t offer;
      int    from;
      if (soft_rank_i[r] || scrub_q[r]) begin
        offer = soft_offer[r][slot];
        from  = -1;
        if (!offer.valid) continue;
        if (soft_issued_at[r] == cycle - 1 && same_cas(offer, soft_issued[r])) continue;
      end else begin
        from = queued(r, slot);
        if (from < 0) continue;
        offer = head[from].cmd;
      end
      if (touched_bank(r, {offer.bg, offer.ba})) continue;
      if (n == k) begin
        c    = offer;
        port = from;
        return 1'b1;
      end
      n++;
    end
    return 1'b0;
  endfunction

  function automatic bit touched_rank(int r);
    return (maint_cycle[r] == cycle - 1) || (maint_cycle[r] == cycle - 2);
  endfunction

  function automatic bit touched_bank(int r, int b);
    return (pa_cycle[r][b] == cycle - 1) || (pa_cycle[r][b] == cycle - 2);
  endfunction

  function automatic bit same_cas(cand_t a, cand_t b);
    return a.valid && a.cmd == b.cmd && a.bg == b.bg && a.ba == b.ba && a.col == b.col
        && a.tag == b.tag;
  endfunction

  // Queue position k (0 head, 1 second) of a hard rank in cycle c
  function automatic int queued(int r, int k);
    int order[$];
    for (int p = 0; p < NumPorts; p++) begin
      if (rank_of_i[p] != r || !head[p].valid) continue;
      if (head[p].entry == Never || head[p].entry >= cycle) continue;
      order.push_back(p);
    end
    order.sort() with (head[item].entry * NumPorts + item);
    return (k < order.size()) ? order[k] : -1;
  endfunction

  // ===========================================================================
  // Level 2 rule
  // ===========================================================================
  typedef struct {
    bit     has;
    int     port;
    bit     write;
    longint own;
    longint need;
    bit     follow;
    bit     issue;
  } rank_view_t;

  function automatic void evaluate(output int chosen, output int phase, output int rule,
                                   output int in_turn, output rank_view_t view[NumRanks]);
    longint follow_point;
    longint now;

    now          = 4 * cycle;
    follow_point = (bus_end == Never) ? Never : bus_end + timing_i.rtr;
    for (int r = 0; r < NumRanks; r++) begin
      cand_t c;
      int    p;
      bit    has;
      has = candidate(r, 0, c, p);
      view[r] = '{
          has: has,
          port: p,
          write: 1'b0,
          own: Never,
          need: Never,
          follow: 1'b0,
          issue: 1'b0
      };
      if (!has) continue;
      begin
        longint lat = latency(c.cmd);
        view[r].write = (c.cmd == CmdWr);
        view[r].own   = rank_earliest(c) + lat;
        if (p >= 0) view[r].own = max2(view[r].own, requestor_earliest(p, c) + lat);
        view[r].need = (bus_end == Never) ? Never :
            (bus_rank == r) ? bus_end : bus_end + timing_i.rtr;
        view[r].follow = view[r].own <= follow_point && follow_point - lat >= now;
        view[r].issue = max2(view[r].own, view[r].need) <= now + 3 + lat;
      end
    end

    chosen  = -1;
    phase   = 0;
    rule    = 0;
    in_turn = -1;
    for (int k = 0; k < NumRanks; k++) begin
      int r = (turn + k) % NumRanks;
      if (view[r].has) begin
        in_turn = r;
        break;
      end
    end
    if (in_turn < 0) return;

    if (view[in_turn].follow) begin
      rule = 1;
      if (view[in_turn].issue) chosen = in_turn;
    end else begin
      for (int k = 1; k < NumRanks && rule == 0; k++) begin
        int r = (in_turn + k) % NumRanks;
        if (view[r].has && view[r].follow && view[r].issue) begin
          rule   = 2;
          chosen = r;
        end
      end
      for (int k = 1; k < NumRanks && rule == 0; k++) begin
        int r = (in_turn + k) % NumRanks;
        if (view[r].has && view[r].follow) rule = 3;
      end
      if (rule == 0) begin
        rule = 4;
        for (int k = 0; k < NumRanks && chosen < 0; k++) begin
          int r = (in_turn + k) % NumRanks;
          if (view[r].has && view[r].issue) chosen = r;
        end
      end
    end

    if (chosen >= 0) begin
      longint lat = view[chosen].write ? longint'(timing_i.cwl) : longint'(timing_i.cl);
      longint start = max2(max2(view[chosen].own, view[chosen].need), now + lat);
      phase = int'(start - lat - now);
    end
  endfunction

  // Turn after the cycle's CAS of rank r (-1 for none) while in_turn held
  // the turn. When another rank issues, the pointer is set to the rank in
  // turn, which may lie past it. A second CAS counts only when it is already
  // offered in this cycle.
  function automatic void move_turn(int r, int in_turn, bit write);
    cand_t second;
    int    port;
    if (in_turn < 0 || r < 0) return;
    if (r != in_turn) begin
      if (turn != in_turn) kept = 1'b0;
      turn = in_turn;
      return;
    end
    if ((!kept || turn != r) && candidate(
            r, 1, second, port
        ) && !(write && second.cmd == CmdRd)) begin
      turn = r;
      kept = 1'b1;
    end else begin
      turn = (r + 1) % NumRanks;
      kept = 1'b0;
    end
  endfunction

  // ===========================================================================
  // History update from the decisions of the cycle
  // ===========================================================================
  function automatic void apply(issue_t c);
    longint nck = 4 * cycle + c.phase;
    int     r = c.rank;
    if (c.cmd inside {CmdAct, CmdPre}) pa_cycle[r][{c.bg, c.ba}] = cycle;
    if (c.cmd == CmdPrea) for (int b = 0; b < NumBanks; b++) pa_cycle[r][b] = cycle;
    if (c.src == SrcMaint) maint_cycle[r] = cycle;
    unique case (c.cmd)
      CmdAct:           act_at[r][{c.bg, c.ba}] = nck;
      CmdRef:           ref_at[r] = nck;
      CmdPdx:           pdx_at[r] = nck;
      CmdSrx:           srx_at[r] = nck;
      CmdMrs:           mrs_at[r] = nck;
      CmdZqcs, CmdZqcl: zq_at[r] = nck;
      CmdRd, CmdWr: begin
        longint data_end = nck + latency(c.cmd) + BurstBeats / 2;
        cas_at[r]          = nck;
        cas_bg_at[r][c.bg] = nck;
        if (c.cmd == CmdRd) begin
          rd_at[r] = nck;
        end else begin
          wr_end[r]          = data_end;
          wr_end_bg[r][c.bg] = data_end;
        end
        bus_end  = data_end;
        bus_rank = r;
      end
      default:          ;
    endcase
    if (c.src inside {SrcSoft, SrcScrub} && c.cmd inside {CmdRd, CmdWr}) begin
      soft_issued[r] = '{
          valid: 1'b1,
          cmd: c.cmd,
          rank: c.rank,
          bg: c.bg,
          ba: c.ba,
          row: c.row,
          col: c.col,
          tag: c.tag
      };
      soft_issued_at[r] = cycle;
    end
    if (c.src == SrcHard) begin
      issued_at[c.id] = cycle;
      if (c.cmd inside {CmdRd, CmdWr}) begin
        own_cas_at[c.id] = nck;
        own_cas_wr[c.id] = (c.cmd == CmdWr);
        own_cas_bg[c.id] = c.bg;
        head[c.id].valid = 1'b0;
      end
    end
  endfunction

  function automatic string view_text(rank_view_t view[NumRanks]);
    string s = "";
    for (int r = 0; r < NumRanks; r++) begin
      if (!view[r].has) s = {s, $sformatf(" r%0d -", r)};
      else
        s = {
          s,
          $sformatf(
              " r%0d p%0d %s own %0d need %0d f%0d i%0d",
              r,
              view[r].port,
              view[r].write ? "WR" : "RD",
              view[r].own,
              view[r].need,
              view[r].follow,
              view[r].issue
          )
        };
    end
    return s;
  endfunction

  // ===========================================================================
  // Every cycle
  // ===========================================================================
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear();
    end else begin
      int         chosen;
      int         phase;
      int         rule;
      int         in_turn;
      int         seen;
      rank_view_t view    [NumRanks];

      evaluate(chosen, phase, rule, in_turn, view);
      if (cycle >= trace_from && cycle <= trace_to) begin
        $display("l2 trace %0d: turn %0d kept %0d rule %0d chosen %0d/%0d%s", cycle, turn, kept,
                 rule, chosen, phase, view_text(view));
        for (int p = 0; p < NumPorts; p++) begin
          if (head[p].valid)
            $display(
                "   port %0d %s shown %0d first %0d entry %0d req %0d",
                p,
                head[p].cmd.cmd.name(),
                head[p].shown,
                head[p].first,
                head[p].entry,
                requestor_earliest(
                    p, head[p].cmd
                )
            );
        end
        if (cas_issue_i.valid)
          $display(
              "   CAS %s r%0d id %0d ph %0d",
              cas_issue_i.cmd.name(),
              cas_issue_i.rank,
              cas_issue_i.id,
              cas_issue_i.phase
          );
        if (pa_issue_i.valid)
          $display(
              "   PA %s r%0d id %0d ph %0d bank %0d",
              pa_issue_i.cmd.name(),
              pa_issue_i.rank,
              pa_issue_i.id,
              pa_issue_i.phase,
              {
                pa_issue_i.bg, pa_issue_i.ba
              }
          );
      end
      seen = (cas_issue_i.valid && cas_issue_i.src inside {SrcHard, SrcSoft, SrcScrub}) ?
          int'(cas_issue_i.rank) : -1;
      if (check_i && (seen >= 0 || !cas_issue_i.valid)) begin
        checked++;
        total_checked++;
        if (rule > 0) case_count[rule]++;
        if (seen != chosen) begin
          report($sformatf(
                 "rule %0d, turn %0d (pointer %0d, kept %0d): expected %s, seen %s, bus end %0d rank %0d:%s",
                 rule,
                 in_turn,
                 turn,
                 kept,
                 (chosen < 0) ? "no CAS" : $sformatf(
                     "rank %0d phase %0d", chosen, phase
                 ),
                 (seen < 0) ? "no CAS" : $sformatf(
                     "rank %0d phase %0d", seen, cas_issue_i.phase
                 ),
                 bus_end,
                 bus_rank,
                 view_text(
                     view
                 )
                 ));
        end else if (seen >= 0 && ((view[seen].port >= 0 && int'(cas_issue_i.id) != view[seen].port)
                                   || int'(cas_issue_i.phase) != phase)) begin
          report($sformatf(
                 "rank %0d: expected port %0d phase %0d, seen port %0d phase %0d",
                 seen,
                 view[seen].port,
                 phase,
                 cas_issue_i.id,
                 cas_issue_i.phase
                 ));
        end
      end

      // Follow the decisions seen, so one difference is reported once
      move_turn(seen, in_turn, cas_issue_i.cmd == CmdWr);
      if (cas_issue_i.valid) apply(cas_issue_i);
      if (pa_issue_i.valid) apply(pa_issue_i);
      track_heads();
      for (int r = 0; r < NumRanks; r++) begin
        soft_offer[r][0] = soft_cas_i[r][0];
        soft_offer[r][1] = soft_cas_i[r][1];
      end
      scrub_q = scrub_i;
      cycle++;
    end
  end

  // Summary of one bench phase
  function automatic void print_summary(string phase_name);
    if (checked > 0)
      $display(
          "arb_l2_ref: %s: %0d cycles compared, rule 1/2/3/4 %0d/%0d/%0d/%0d, %0d differences",
          phase_name,
          checked,
          case_count[1],
          case_count[2],
          case_count[3],
          case_count[4],
          mismatches - reported
      );
    reported = mismatches;
    checked  = 0;
    foreach (case_count[k]) case_count[k] = 0;
  endfunction

endmodule
