// =============================================================================
// tb_arb.sv : unit testbench of the scheduling core
// =============================================================================

`timescale 1ns / 1ps

module tb_arb;

  import vd_pkg::*;
  import vd_reg_pkg::*;
  import arb_check_pkg::*;

  `include "ddr4_3200.svh"

  localparam int unsigned ReqPerRank = 2;
  localparam int unsigned Watchdog = 400_000;
  localparam int unsigned PropBound = 64;  // cycles from queue entry to CAS, no maintenance
  localparam int unsigned SoftRank = 3;
  localparam int unsigned SoftPool = 12;

  // ===========================================================================
  // Clock, reset and the unit
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #1.25 clk = ~clk;

  cfg_t                                 cfg;
  cand_t      [      NumPorts-1:0]      hard;
  cand_t      [      NumRanks-1:0][1:0] soft_cas;
  cand_t      [      NumRanks-1:0][1:0] soft_pa;
  maint_req_t [      NumRanks-1:0]      maint;
  logic       [      NumRanks-1:0]      hold;
  logic       [      NumRanks-1:0]      scrub;
  logic       [      NumRanks-1:0]      maint_ack;
  logic                                 rd_block;
  issue_t                               cas_issue;
  issue_t                               pa_issue;
  issued_t    [NumIssueCopies-1:0]      issued;

  vd_arb u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .cfg_i      (cfg),
    .hard_i     (hard),
    .soft_cas_i (soft_cas),
    .soft_pa_i  (soft_pa),
    .maint_i    (maint),
    .hold_i     (hold),
    .scrub_i    (scrub),
    .rd_block_i (rd_block),
    .cas_count_o(),
    .issued_o   (issued)
  );

  // Decisions in the cycle they are made, which the unit keeps inside
  assign cas_issue = u_dut.cas_issue;
  assign pa_issue  = u_dut.pa_issue;
  assign maint_ack = u_dut.maint_ack;


  // Scheduling properties, shared with the formal proof
  rank_t [NumPorts-1:0] rank_table;
  logic check_gap, check_bound;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) rank_table[p] = cfg.port[p].rank;
  end

  vd_arb_props #(
    .Bound(PropBound)
  ) u_props (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .timing_i     (cfg.timing),
    .rank_of_i    (rank_table),
    .hard_i       (hard),
    .cas_issue_i  (cas_issue),
    .pa_issue_i   (pa_issue),
    .check_gap_i  (check_gap),
    .check_bound_i(check_bound)
  );

  // Level 2 CAS reference
  logic check_l2;

  arb_l2_ref u_l2_ref (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .check_i    (check_l2),
    .timing_i   (cfg.timing),
    .rank_of_i  (rank_table),
    .hard_i     (hard),
    .soft_rank_i(~cfg.rank_hard),
    .scrub_i    (scrub),
    .soft_cas_i (soft_cas),
    .cas_issue_i(cas_issue),
    .pa_issue_i (pa_issue)
  );

  // ===========================================================================
  // Test phases
  // ===========================================================================
  typedef enum int {
    ReleaseHcmd,    // next head two cycles after the last CAS, as vd_hcmd
    ReleaseAtIssue  // next request right after the CAS, held back by activeness
  } release_e;

  typedef enum int {
    TrafficRandom,
    TrafficAlternate,  // open requests, reads and writes alternate per requestor
    TrafficPair        // two requestors of rank 0, one request each
  } traffic_e;

  typedef struct {
    string    name;
    int       cycles;
    traffic_e traffic;
    release_e release_mode;
    int       open_pct;
    int       write_pct;
    int       think_max;
    bit       in_phase;
    bit       maint_on;
    bit       gap_check;
    bit       soft_on;       // rank 3 soft, served by the soft source model
  } phase_t;

  int unsigned seed;
  timing_t     timing;

  ddr4_rules   rules;
  phase_t      ph;
  // Rank 3 stays hard and held, and the soft source model stands in for the
  // patrol scrubber
  bit          scrub_mode;
  src_e        soft_src;

  assign soft_src = scrub_mode ? SrcScrub : SrcSoft;
  assign scrub    = (ph.soft_on && scrub_mode) ? NumRanks'(1) << SoftRank : '0;
  longint cycle;
  int     errors;
  bit     running;

  assign check_gap   = running && ph.gap_check;
  assign check_bound = running && !ph.maint_on;

  assign check_l2    = running && !ph.maint_on;

  // ===========================================================================
  // Requestor model, as vd_hcmd presents its heads
  // ===========================================================================
  cand_t cmd_q[NumPorts][$];
  longint next_req_at[NumPorts];  // first cycle the next head may show
  bit req_busy[NumPorts];
  int open_row[NumRanks][NumBanks];
  int soft_row[NumBanks];  // rows of the soft rank as its model sees them
  bit next_wr[NumPorts];
  int bank_step[NumPorts];
  int requests[NumPorts];
  longint req_start[NumPorts];
  int setup_left[NumPorts];  // banks still to open before the run
  longint sync_at;
  longint max_wait;
  int max_cas_wait;  // queue entry to CAS, from the property checker

  // FCFS model of each rank's CAS queue
  longint head_since[NumPorts];
  longint entry_at[NumPorts];
  longint own_cas_at[NumPorts];
  bit own_cas_wr[NumPorts];
  int own_cas_bg[NumPorts];
  longint issued_at[NumPorts];

  function automatic int rank_of(int p);
    return p / ReqPerRank;
  endfunction

  function automatic int own_bank(int p, int k);
    int g = k % NumBankGroups;
    int ba = (p % 2) * 2 + (k / NumBankGroups) % 2;
    return g * NumBankGroups + ba;
  endfunction

  function automatic bit port_on(int p);
    if (ph.traffic == TrafficPair) return (p < 2);
    if (ph.soft_on && rank_of(p) == SoftRank) return 1'b0;
    return 1'b1;
  endfunction

  function automatic cand_t make_cmd(int p, cmd_e cmd, int bank, int row, int col);
    cand_t c;
    c          = '0;
    c.valid    = 1'b1;
    c.cmd      = cmd;
    c.rank     = rank_t'(rank_of(p));
    c.bg       = bg_t'(bank / NumBankGroups);
    c.ba       = ba_t'(bank % NumBankGroups);
    c.row      = row_t'(row);
    c.col      = lcol_t'(col);
    c.tag.port = port_t'(p);
    c.tag.slot = slot_t'(requests[p]);
    return c;
  endfunction

  task automatic new_request(int p);
    int r = rank_of(p);
    int bank, row, col;
    bit   wr;
    cmd_e cas;

    if (setup_left[p] > 0) begin
      bank = (ph.traffic == TrafficPair) ? own_bank(p, bank_step[p]) :
          own_bank(p, 8 - setup_left[p]);
      setup_left[p]--;
      cmd_q[p].push_back(make_cmd(p, CmdAct, bank, 5, 0));
      req_busy[p]  = 1'b1;
      req_start[p] = cycle + 1;
      return;
    end
    if (ph.traffic == TrafficRandom) begin
      bank = own_bank(p, $urandom_range(7));
      wr   = ($urandom_range(99) < ph.write_pct);
      if (open_row[r][bank] >= 0 && $urandom_range(99) < ph.open_pct) row = open_row[r][bank];
      else row = $urandom_range(15);
    end else begin
      bank = own_bank(p, bank_step[p]);
      bank_step[p]++;
      wr         = next_wr[p];
      next_wr[p] = !next_wr[p];
      row        = 5;
    end
    col = $urandom_range(127);
    cas = wr ? CmdWr : CmdRd;

    if (open_row[r][bank] != row) begin
      if (open_row[r][bank] >= 0) cmd_q[p].push_back(make_cmd(p, CmdPre, bank, row, col));
      cmd_q[p].push_back(make_cmd(p, CmdAct, bank, row, col));
    end
    cmd_q[p].push_back(make_cmd(p, cas, bank, row, col));
    req_busy[p]  = 1'b1;
    req_start[p] = cycle + 1;
    requests[p]++;
  endtask

  // After PREA the rows are closed and a request re-issues its ACT
  task automatic rows_closed(int r);
    for (int b = 0; b < NumBanks; b++) open_row[r][b] = -1;
    for (int p = 0; p < NumPorts; p++) begin
      if (rank_of(p) == r && cmd_q[p].size() > 0) begin
        cand_t cas = cmd_q[p][cmd_q[p].size()-1];
        cmd_q[p].delete();
        cmd_q[p].push_back(make_cmd(p, CmdAct, {cas.bg, cas.ba}, cas.row, cas.col));
        cmd_q[p].push_back(cas);
        head_since[p] = cycle + 1;
      end
    end
  endtask

  // ===========================================================================
  // Queue entry
  // ===========================================================================
  // A CAS head is examined from the cycle after it shows, or a cycle later
  // when its requestor issued in the cycle before it showed. It enters the
  // queue in the first such cycle in which its own constraints let it issue
  // in the following cycle.

  function automatic longint own_earliest(int p, cand_t c);
    int     r = rank_of(p);
    int     bank = {c.bg, c.ba};
    longint e = rules.act_at[r][bank] + timing.rcd;
    if (own_cas_at[p] != Never) begin
      longint gap;
      if (!own_cas_wr[p]) begin
        gap = timing.cl + 4;
        if (c.cmd == CmdWr && timing.rtw > gap) gap = timing.rtw;
      end else if (c.cmd == CmdWr) begin
        gap = timing.cwl + 4;
      end else begin
        gap = timing.cwl + 4 + ((own_cas_bg[p] == c.bg) ? timing.wtr_l : timing.wtr_s);
      end
      e = ddr4_rules::max2(e, own_cas_at[p] + gap);
    end
    return e;
  endfunction

  function automatic longint ceil_quarter(longint value);
    return (value >= 0) ? (value + 3) / 4 : -((-value) / 4);
  endfunction

  function automatic longint entry_cycle(int p, cand_t c);
    longint from = (issued_at[p] == head_since[p] - 1) ? head_since[p] + 1 : head_since[p];
    longint e = own_earliest(p, c);
    // Issue is possible in cycle x + 1 when e <= 4 * (x + 1) + 3
    return ddr4_rules::max2(from, ceil_quarter(e - 3) - 1);
  endfunction

  // ===========================================================================
  // Soft source model
  // ===========================================================================
  // A small pool served oldest first. It offers the two oldest row hits as
  // CAS candidates and the PRE or ACT of the two oldest misses on distinct
  // banks, so a hit and an older miss of one bank can show together. It drops
  // an issued CAS from its next offer, but learns of PRE, ACT and PREA only
  // from the issue register, a cycle later. Its offers then show a bank
  // state as old as the two-cycle drop rule allows.
  typedef struct {
    int bank;
    int row;
    int col;
    bit wr;
    int slot;
  } soft_req_t;

  soft_req_t soft_pool      [$];
  int        soft_slot_next;
  int        soft_served;
  int        soft_b2b;
  longint    soft_last_cas;

  function automatic cand_t soft_cmd(cmd_e cmd, soft_req_t q);
    cand_t c;
    c           = '0;
    c.valid     = 1'b1;
    c.cmd       = cmd;
    c.rank      = rank_t'(SoftRank);
    c.bg        = bg_t'(q.bank / NumBankGroups);
    c.ba        = ba_t'(q.bank % NumBankGroups);
    c.row       = row_t'(q.row);
    c.col       = lcol_t'(q.col);
    c.tag.port  = port_t'(6 + q.slot % 2);
    c.tag.slot  = slot_t'(q.slot);
    c.tag.scrub = scrub_mode;
    return c;
  endfunction

  task automatic update_soft();
    cand_t [1:0] cas_offer, pa_offer;
    int n_cas, n_pa;
    bit bank_seen[NumBanks];

    if (!ph.soft_on) begin
      soft_cas <= '0;
      soft_pa  <= '0;
      return;
    end

    if (cas_issue.valid && cas_issue.rank == SoftRank && cas_issue.tag.scrub != scrub_mode) begin
      fail("CAS of rank 3 with the wrong scrub mark");
    end
    if (cas_issue.valid && cas_issue.src == soft_src) begin
      int hit = -1;
      foreach (soft_pool[i]) begin
        if (hit < 0 && soft_pool[i].slot == int'(cas_issue.tag.slot)) hit = i;
      end
      if (hit < 0) begin
        fail("soft CAS issued twice or never offered");
      end else begin
        soft_req_t q = soft_pool[hit];
        if ((cas_issue.cmd == CmdWr) != q.wr || {cas_issue.bg, cas_issue.ba} != q.bank ||
            open_row[SoftRank][q.bank] != q.row) begin
          fail("soft CAS does not match its request or its row");
        end
        soft_pool.delete(hit);
        soft_served++;
        if (soft_last_cas == cycle - 1) soft_b2b++;
        soft_last_cas = cycle;
      end
    end
    if (pa_issue.valid && pa_issue.src == soft_src) begin
      open_row[SoftRank][{
        pa_issue.bg, pa_issue.ba
      }] = (pa_issue.cmd == CmdAct) ? int'(pa_issue.row) : -1;
    end
    if (pa_issue.valid && pa_issue.cmd == CmdPrea && pa_issue.rank == SoftRank) begin
      for (int b = 0; b < NumBanks; b++) open_row[SoftRank][b] = -1;
    end
    if (issued[CopySoft].pa.valid && issued[CopySoft].pa.src == soft_src) begin
      soft_row[{
        issued[CopySoft].pa.bg, issued[CopySoft].pa.ba
      }] = (issued[CopySoft].pa.cmd == CmdAct) ? int'(issued[CopySoft].pa.row) : -1;
    end
    if (issued[CopySoft].pa.valid && issued[CopySoft].pa.cmd == CmdPrea &&
        issued[CopySoft].pa.rank == SoftRank) begin
      for (int b = 0; b < NumBanks; b++) soft_row[b] = -1;
    end

    // New requests to eight banks and four rows, for frequent conflicts
    if (cycle < window_to && soft_pool.size() < SoftPool && $urandom_range(99) < 40) begin
      soft_req_t q;
      q.bank         = {$urandom_range(3), 1'b0, 1'($urandom_range(1))};
      q.row          = $urandom_range(3);
      q.col          = $urandom_range(127);
      q.wr           = ($urandom_range(99) < 40);
      q.slot         = soft_slot_next;
      soft_slot_next = (soft_slot_next + 1) % 64;
      soft_pool.push_back(q);
    end

    cas_offer = '0;
    pa_offer  = '0;
    n_cas     = 0;
    n_pa      = 0;
    foreach (bank_seen[b]) bank_seen[b] = 1'b0;
    foreach (soft_pool[i]) begin
      soft_req_t q = soft_pool[i];
      if (soft_row[q.bank] == q.row) begin
        if (n_cas < 2) cas_offer[n_cas++] = soft_cmd(q.wr ? CmdWr : CmdRd, q);
      end else if (!bank_seen[q.bank]) begin
        bank_seen[q.bank] = 1'b1;
        if (n_pa < 2) begin
          pa_offer[n_pa++] = soft_cmd((soft_row[q.bank] >= 0) ? CmdPre : CmdAct, q);
        end
      end
    end
    for (int k = 0; k < 2; k++) begin
      soft_cas[SoftRank][k] <= cas_offer[k];
      soft_pa[SoftRank][k]  <= pa_offer[k];
    end
  endtask

  // ===========================================================================
  // Stimulus and checks, one decision cycle per clock
  // ===========================================================================
  int     b2b_rank_cas;  // CAS of two requestors of one rank in consecutive cycles
  int     b2b_rank_act;
  int     prev_cas_req;
  longint prev_cas_cycle;
  int     prev_act_req;
  longint prev_act_cycle;
  bit     follow_seen;
  string  follow_note;
  int     gap_checks;
  longint window_from, window_to;
  longint util_busy, util_first, util_last;
  int     maint_state                                                            [NumRanks];
  longint maint_next                                                             [NumRanks];
  int     maint_kind                                                             [NumRanks];
  int     maint_done;
  int     rd_block_left;
  int     rd_blocks;
  longint own_act_at                                                             [NumPorts];
  int     own_act_near;  // ACT pairs of one requestor closer than tRCD + tRP + 9
  int     ready_cycles;  // cycles with a hard head held by a rank exit time

  function automatic void fail(string what);
    errors++;
    $error("tb_arb: cycle %0d: %s", cycle, what);
  endfunction

  // Every pending CAS head of rank r in queue order
  function automatic int fcfs_head(int r, longint at);
    int best = -1;
    for (int p = 0; p < NumPorts; p++) begin
      if (rank_of(p) != r || !port_on(p) || cmd_q[p].size() == 0) continue;
      if (!(cmd_q[p][0].cmd inside {CmdRd, CmdWr})) continue;
      if (entry_at[p] == Never || entry_at[p] > at - 1) continue;
      if (best < 0 || entry_at[p] < entry_at[best]) best = p;
    end
    return best;
  endfunction

  task automatic check_decisions();
    issue_t cmds[$];

    // Phase order matters for same-cycle rules
    if (cas_issue.valid) cmds.push_back(cas_issue);
    if (pa_issue.valid) begin
      if (cas_issue.valid && pa_issue.phase < cas_issue.phase) cmds.push_front(pa_issue);
      else cmds.push_back(pa_issue);
    end

    if (cas_issue.valid && pa_issue.valid) begin
      if (cas_issue.phase == pa_issue.phase) fail("CAS and PRE/ACT share a phase");
      if (pa_issue.cmd inside {CmdPre, CmdAct} && pa_issue.rank == cas_issue.rank &&
          pa_issue.bg == cas_issue.bg && pa_issue.ba == cas_issue.ba) begin
        fail("PRE/ACT to the bank of the same-cycle CAS");
      end
    end

    // CAS queue order and the gap rule, before the history moves on
    if (cas_issue.valid) begin
      int r = cas_issue.rank;
      int p = cas_issue.id;
      int head;
      longint start = 4 * cycle + cas_issue.phase +
                      ((cas_issue.cmd == CmdRd) ? timing.cl : timing.cwl);
      if (cas_issue.src != SrcHard && !(ph.soft_on && cas_issue.src == soft_src)) begin
        fail("CAS from an unexpected source");
      end
      head = (cas_issue.src == SrcHard) ? fcfs_head(r, cycle) : p;
      if (cas_issue.src == SrcHard && u_props.wait_q[p] > max_cas_wait) begin
        max_cas_wait = u_props.wait_q[p];
      end
      if (head != p) begin
        fail($sformatf(
             "CAS of requestor %0d passes requestor %0d (entries %0d, %0d)",
             p,
             head,
             entry_at[p],
             (head >= 0) ? entry_at[head] : -1
             ));
      end
      if (ph.gap_check && rules.bus_end != Never && start > rules.bus_end + timing.rtr) begin
        gap_checks++;
        if (follow_seen) begin
          fail($sformatf(
               "burst at %0d leaves a gap after %0d although %s", start, rules.bus_end, follow_note
               ));
        end
      end
      if (cycle >= window_from && cycle < window_to) begin
        if (util_first == Never) util_first = start;
        util_last = start + 4;
        util_busy += 4;
      end
    end

    foreach (cmds[i]) begin
      issue_t c = cmds[i];
      int     err = rules.errors;
      rules.apply(4 * cycle + c.phase, c.cmd, c.rank, c.bg, c.ba);
      if (rules.errors != err) errors++;
    end
  endtask

  // Could any rank's queue head start its data within tRTR of the last burst?
  task automatic watch_follow();
    if (rules.bus_end == Never) return;
    for (int r = 0; r < NumRanks; r++) begin
      int p = fcfs_head(r, cycle);
      if (p >= 0) begin
        cand_t  c = cmd_q[p][0];
        longint e = rules.cas_earliest(c.cmd, r, {c.bg, c.ba});
        e = ddr4_rules::max2(e, own_earliest(p, c));
        e = ddr4_rules::max2(e, 4 * cycle);
        if (e + ((c.cmd == CmdRd) ? timing.cl : timing.cwl) <= rules.bus_end + timing.rtr) begin
          if (!follow_seen) begin
            follow_note = $sformatf("requestor %0d %s at cycle %0d could issue at nCK %0d", p,
                                    c.cmd.name(), cycle, e);
          end
          follow_seen = 1'b1;
        end
      end
    end
  endtask

  task automatic update_requestors();
    for (int p = 0; p < NumPorts; p++) begin
      bit popped = 1'b0;
      if (cas_issue.valid && cas_issue.src == SrcHard && cas_issue.id == p) begin
        cand_t c = cmd_q[p].pop_front();
        popped = 1'b1;
        if (c.cmd != cas_issue.cmd || c.bg != cas_issue.bg || c.ba != cas_issue.ba ||
            c.tag != cas_issue.tag)
          fail($sformatf("CAS of requestor %0d is not its head", p));
        own_cas_at[p] = 4 * cycle + cas_issue.phase;
        own_cas_wr[p] = (cas_issue.cmd == CmdWr);
        own_cas_bg[p] = cas_issue.bg;
        req_busy[p]   = 1'b0;
        if (cycle - req_start[p] > max_wait) max_wait = cycle - req_start[p];
        if (ph.release_mode == ReleaseHcmd) begin
          next_req_at[p] = cycle + 2;
        end else begin
          next_req_at[p] = cycle + 1;
        end
        if (ph.traffic == TrafficRandom && ph.think_max > 0) begin
          next_req_at[p] += $urandom_range(ph.think_max);
        end
        if (ph.traffic == TrafficPair) next_req_at[p] = Watchdog;
      end
      if (pa_issue.valid && pa_issue.src == SrcHard && pa_issue.id == p) begin
        cand_t c = cmd_q[p].pop_front();
        popped = 1'b1;
        if (c.cmd != pa_issue.cmd || c.bg != pa_issue.bg || c.ba != pa_issue.ba) begin
          fail($sformatf("PRE/ACT of requestor %0d is not its head", p));
        end
        open_row[rank_of(p)][{c.bg, c.ba}] = (c.cmd == CmdAct) ? int'(c.row) : -1;
        if (cmd_q[p].size() == 0) begin
          req_busy[p]    = 1'b0;
          next_req_at[p] = (setup_left[p] > 0) ? cycle + 1 : Watchdog;
        end
      end
      if (popped) begin
        issued_at[p]  = cycle;
        head_since[p] = cycle + 1;
        entry_at[p]   = Never;
      end
    end

    // Back-to-back service within one rank
    if (cas_issue.valid && cas_issue.src == SrcHard) begin
      if (prev_cas_cycle == cycle - 1 && prev_cas_req >= 0 && prev_cas_req != cas_issue.id &&
          rank_of(
              prev_cas_req
          ) == cas_issue.rank) begin
        b2b_rank_cas++;
      end
      prev_cas_req   = cas_issue.id;
      prev_cas_cycle = cycle;
    end
    if (pa_issue.valid && pa_issue.cmd == CmdAct && pa_issue.src == SrcHard) begin
      longint nck = 4 * cycle + pa_issue.phase;
      if (own_act_at[pa_issue.id] != Never) begin
        longint gap = nck - own_act_at[pa_issue.id];
        if (gap < longint'(timing.faw))
          fail($sformatf(
               "ACTs of requestor %0d only %0d nCK apart, tFAW %0d", pa_issue.id, gap, timing.faw));
        if (gap < longint'(timing.rcd) + longint'(timing.rp) + 9) own_act_near++;
      end
      own_act_at[pa_issue.id] = nck;
      if (prev_act_cycle == cycle - 1 && prev_act_req != pa_issue.id && rank_of(
              prev_act_req
          ) == pa_issue.rank)
        b2b_rank_act++;
      prev_act_req   = pa_issue.id;
      prev_act_cycle = cycle;
    end

    if (pa_issue.valid && pa_issue.cmd == CmdPrea) rows_closed(pa_issue.rank);

    // Every bank open: start all requestors together, or scattered
    if (ph.traffic inside {TrafficAlternate, TrafficPair} && sync_at == Never) begin
      bit ready = 1'b1;
      for (int p = 0; p < NumPorts; p++) begin
        if (setup_left[p] > 0 || req_busy[p]) ready = 1'b0;
      end
      if (ready) begin
        sync_at     = cycle + 8;
        window_from = sync_at;
        for (int p = 0; p < NumPorts; p++) begin
          next_req_at[p] = sync_at + (ph.in_phase ? 0 : $urandom_range(24));
        end
      end
    end

    // New requests show in the cycle after they are taken
    for (int p = 0; p < NumPorts; p++) begin
      if (port_on(
              p
          ) && !req_busy[p] && cmd_q[p].size() == 0 && cycle + 1 >= next_req_at[p] &&
              cycle < window_to) begin
        new_request(p);
        head_since[p] = cycle + 1;
      end
    end

    // Queue entry of new CAS heads, and the drive of every head
    for (int p = 0; p < NumPorts; p++) begin
      if (cmd_q[p].size() > 0 && cmd_q[p][0].cmd inside {CmdRd, CmdWr}) begin
        if (entry_at[p] == Never && head_since[p] == cycle + 1) begin
          entry_at[p] = entry_cycle(p, cmd_q[p][0]);
        end
      end else begin
        entry_at[p] = Never;
      end
      hard[p] <= (cmd_q[p].size() > 0) ? cmd_q[p][0] : '0;
    end
  endtask

  // ===========================================================================
  // Maintenance: power-down exit at start, then held sequences on one rank
  // ===========================================================================
  // Sequences: PREA REF, PREA ZQCS, PREA MRS, PDE PDX, PREA SRE SRX. As in
  // the power unit, the request comes from a register loaded from the next
  // state. The state takes each acknowledge from the issue register, and the
  // request is withdrawn while its acknowledge is held there.
  maint_req_t [NumRanks-1:0] maint_req_q;
  longint                    ack_at      [NumRanks];

  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      maint[r]       = maint_req_q[r];
      maint[r].valid = maint_req_q[r].valid && !issued[CopyPwr].ack[r];
    end
  end

  task automatic update_maint();
    // Read blocks after a loss of read synchronisation, in the same phases
    if (cas_issue.valid && cas_issue.cmd == CmdRd && rd_block)
      fail("read CAS while reads are blocked");
    if (rd_block_left > 0) rd_block_left--;
    else if (ph.maint_on && cycle < window_to && $urandom_range(999) < 5) begin
      rd_block_left = 10 + $urandom_range(30);
      rd_blocks++;
    end
    rd_block <= (rd_block_left > 0);

    // The next request of a rank reaches its slot three cycles after the
    // acknowledge at the earliest, so any earlier one repeats it
    for (int r = 0; r < NumRanks; r++) begin
      if (maint_ack[r]) begin
        if (cycle - ack_at[r] < 3) begin
          fail($sformatf(
               "maintenance request of rank %0d acknowledged again %0d cycles later",
               r,
               cycle - ack_at[r]
               ));
        end
        ack_at[r] = cycle;
      end
      if (issued[CopyPwr].ack[r]) begin
        maint_state[r]++;
        maint_next[r] = cycle + 1 + $urandom_range(3);
      end
    end

    for (int r = 0; r < NumRanks; r++) begin
      maint_req_t m = '0;
      if (maint_state[r] == 0) begin
        m = '{valid: 1'b1, cmd: CmdPdx, bg: '0, ba: '0, row: '0};
      end else if (ph.maint_on) begin
        cmd_e seq[$];
        unique case (maint_kind[r])
          0:       seq = '{CmdPrea, CmdRef};
          1:       seq = '{CmdPrea, CmdZqcs};
          2:       seq = '{CmdPrea, CmdMrs};
          3:       seq = '{CmdPde, CmdPdx};
          default: seq = '{CmdPrea, CmdSre, CmdSrx};
        endcase
        if (maint_state[r] == 1 && cycle + 1 >= maint_next[r] && hold == '0 &&
            cycle < window_to && $urandom_range(
                99
            ) < 2) begin
          maint_state[r] = 2;
        end
        if (maint_state[r] >= 2) begin
          int step = maint_state[r] - 2;
          if (step < seq.size()) begin
            if (cycle + 1 >= maint_next[r]) begin
              m = '{valid: 1'b1, cmd: seq[step], bg: '0, ba: '0, row: row_t'($urandom)};
            end
          end else begin
            maint_state[r] = 1;
            maint_kind[r]  = $urandom_range(4);
            maint_next[r]  = cycle + 40 + $urandom_range(200);
            maint_done++;
          end
        end
      end
      maint_req_q[r] <= m;
      hold[r]        <= (maint_state[r] >= 2) || (ph.soft_on && scrub_mode && r == SoftRank);
    end
  endtask

  // Debug trace of the decision stage over a cycle window of the first phase
  longint trace_from, trace_to;
  int phase_count, trace_phase;

  task automatic trace_decision();
    if (phase_count == trace_phase && cycle >= trace_from && cycle <= trace_to) begin
      $write("trace %0d: turn %0d has %b follow %b iss %b", cycle, u_dut.u_l2.turn_q,
             u_dut.cas_has, u_dut.cas_follow, u_dut.cas_iss);
      $write(" bus %0d/%0d/%0d/%0d last %0d", u_dut.bus[0][0], u_dut.bus[0][1], u_dut.bus[1][0],
             u_dut.bus[1][1], u_dut.last_rank);
      $display(" cas %b r%0d id%0d p%0d %s", cas_issue.valid, cas_issue.rank, cas_issue.id,
               cas_issue.phase, cas_issue.cmd.name());
      for (int r = 0; r < NumRanks; r++) begin
        $write("   rank %0d slot0 v%0d id%0d %s early %0d mask %b |", r,
               u_dut.cas_slot_q[r][0].valid, u_dut.cas_slot_q[r][0].id,
               u_dut.cas_slot_q[r][0].cmd.name(), u_dut.cas_slot_q[r][0].eval.early,
               u_dut.cas_slot_q[r][0].eval.mask);
        $display(" slot1 v%0d id%0d %s early %0d alt %0d", u_dut.cas_slot_q[r][1].valid,
                 u_dut.cas_slot_q[r][1].id, u_dut.cas_slot_q[r][1].cmd.name(),
                 u_dut.cas_slot_q[r][1].eval.early, u_dut.cas_alt[r]);
      end
    end
  endtask


  // A rank whose CAS is held by a rank exit time that the CAS wait does not
  // count has no candidate at level 2. The history is still that of the
  // previous cycles here.
  task automatic check_ready();
    for (int r = 0; r < NumRanks; r++) begin
      longint held;
      bit     write;
      bit     waiting;
      write = (u_dut.cas_pick_slot[r].cmd == CmdWr);
      held = ddr4_rules::max2(rules.ref_at[r] + longint'(timing.rfc),
                              rules.pdx_at[r] + longint'(timing.xp));
      held = ddr4_rules::max2(held, rules.mrs_at[r] + longint'(timing.mod));
      held = ddr4_rules::max2(held, rules.zq_at[r] + longint'(timing.zqcs));
      held = ddr4_rules::max2(held, rules.srx_at[r] + longint'(write ? timing.xs : timing.xsdll));
      if (u_dut.cas_has[r] && 4 * cycle + 3 < held) begin
        fail($sformatf(
             "rank %0d offers a %s at level 2 before nCK %0d", r, write ? "write" : "read", held));
      end
      waiting = 1'b0;
      for (int p = 0; p < NumPorts; p++) begin
        if (rank_of(
                p
            ) == r && cmd_q[p].size() > 0 && cmd_q[p][0].cmd == CmdRd &&
                4 * cycle + 3 < rules.srx_at[r] + longint'(timing.xsdll))
          waiting = 1'b1;
      end
      if (waiting) ready_cycles++;
    end
  endtask

  always @(posedge clk) begin
    if (running && rst_n) begin
      trace_decision();
      check_ready();
      check_decisions();
      if (ph.gap_check) begin
        if (cas_issue.valid) follow_seen = 1'b0;
      end
      update_requestors();
      update_soft();
      update_maint();
      cycle++;
      if (ph.gap_check) watch_follow();
    end
  end

  // ===========================================================================
  // Timing sets
  // ===========================================================================
  function automatic timing_t random_timing();
    timing_t t;
    t        = TimingSet;
    t.rtr    = 8'($urandom_range(1, 4));
    t.cl     = 8'($urandom_range(12, 24));
    t.cwl    = 8'($urandom_range((t.cl > t.rtr + 9) ? t.cl - t.rtr : 9, t.cl));
    t.rcd    = 8'($urandom_range(10, 24));
    t.rp     = 8'($urandom_range(10, 24));
    t.ras    = 8'($urandom_range(24, 56));
    t.rc     = 8'(t.ras + t.rp + $urandom_range(0, 4));
    t.rtp    = 8'($urandom_range(4, 12));
    t.wr     = 8'($urandom_range(10, 24));
    t.ccd_s  = 8'd4;
    t.ccd_l  = 8'($urandom_range(5, 8));
    t.rrd_s  = 8'($urandom_range(4, 7));
    t.rrd_l  = 8'($urandom_range(t.rrd_s, 9));
    t.faw    = 8'($urandom_range(4 * t.rrd_s, 40));
    t.wtr_s  = 8'($urandom_range(2, 5));
    t.wtr_l  = 8'($urandom_range(t.wtr_s + 2, 12));
    t.rtw    = 8'(t.cl + 4 + 2 - t.cwl + $urandom_range(0, 2));
    t.rfc    = 10'($urandom_range(40, 120));
    t.xp     = 8'($urandom_range(4, 12));
    t.cke    = 8'($urandom_range(3, 8));
    t.ckesr  = 8'(t.cke + 1);
    t.rdpden = 8'(t.cl + 5);
    t.wrpden = 8'(t.cwl + 4 + t.wr);
    t.xs     = 11'(t.rfc + $urandom_range(4, 16));
    t.xsdll  = 11'($urandom_range(200, 1024));
    t.mod    = 8'($urandom_range(12, 24));
    t.mrd    = 8'($urandom_range(4, 8));
    t.zqcs   = 8'($urandom_range(32, 128));
    return t;
  endfunction

  function automatic cfg_t make_cfg(timing_t t);
    cfg_t c;
    c           = '0;
    c.rank_hard = (ph.soft_on && !scrub_mode) ? 4'b0111 : 4'b1111;
    c.timing    = t;
    for (int p = 0; p < NumPorts; p++) begin
      c.port[p].enable = 1'b1;
      c.port[p].hard   = !(ph.soft_on && !scrub_mode && rank_of(p) == SoftRank);
      c.port[p].rank   = rank_t'(rank_of(p));
    end
    return c;
  endfunction

  // ===========================================================================
  // Phase runner
  // ===========================================================================
  task automatic run_phase(phase_t p, timing_t t, output real util);
    longint start_cycle;

    ph     = p;
    timing = t;
    phase_count++;
    cfg     = make_cfg(t);
    rules   = new(t);

    rst_n   = 1'b0;
    running = 1'b0;
    hard    = '0;
    hold    = '0;
    cycle   = 0;
    for (int i = 0; i < NumPorts; i++) begin
      cmd_q[i].delete();
      req_busy[i] = 1'b0;
      next_wr[i] = p.in_phase ? 1'b1 : 1'($urandom_range(1));
      bank_step[i] = p.in_phase ? i % 2 : $urandom_range(7);
      next_req_at[i] = p.in_phase ? 20 : 20 + $urandom_range(24);
      setup_left[i] = (p.traffic == TrafficAlternate) ? 8 :
                      (p.traffic == TrafficPair) ? int'(i < 2) : 0;
      requests[i] = 0;
      head_since[i] = Never;
      entry_at[i] = Never;
      own_cas_at[i] = Never;
      issued_at[i] = Never;
      own_act_at[i] = Never;
    end
    for (int b = 0; b < NumBanks; b++) soft_row[b] = -1;
    for (int r = 0; r < NumRanks; r++) begin
      for (int b = 0; b < NumBanks; b++) open_row[r][b] = -1;
      maint_state[r] = 0;
      maint_req_q[r] = '0;
      ack_at[r]      = Never;
      maint_next[r]  = 0;
      maint_kind[r]  = $urandom_range(4);
    end
    b2b_rank_cas  = 0;
    b2b_rank_act  = 0;
    own_act_near  = 0;
    ready_cycles  = 0;
    rd_block      = 1'b0;
    rd_block_left = 0;
    rd_blocks     = 0;
    soft_pool.delete();
    soft_slot_next = 0;
    soft_served    = 0;
    soft_b2b       = 0;
    soft_last_cas  = Never;
    soft_cas       = '0;
    soft_pa        = '0;
    prev_cas_req   = -1;
    prev_cas_cycle = Never;
    prev_act_req   = -1;
    prev_act_cycle = Never;
    follow_seen    = 1'b0;
    gap_checks     = 0;
    maint_done     = 0;
    max_wait       = 0;
    max_cas_wait   = 0;
    util_busy      = 0;
    util_first     = Never;
    util_last      = Never;
    window_from    = (p.traffic == TrafficAlternate) ? Watchdog : 0;
    sync_at        = Never;
    window_to      = p.cycles;

    repeat (3) @(posedge clk);
    #0.1 rst_n = 1'b1;
    running     = 1'b1;

    start_cycle = cycle;
    while (cycle < p.cycles + 400) begin
      @(posedge clk);
      if (cycle > Watchdog) begin
        fail("watchdog");
        break;
      end
    end
    running = 1'b0;

    // Drained: every request done
    for (int i = 0; i < NumPorts; i++) begin
      if (cmd_q[i].size() != 0)
        fail($sformatf("requestor %0d still holds %0d commands", i, cmd_q[i].size()));
    end
    if (soft_pool.size() != 0)
      fail($sformatf("soft pool still holds %0d requests", soft_pool.size()));
    util = (util_first == Never) ? 0.0 : real'(util_busy) / real'(util_last - util_first);
    $display("tb_arb: phase %s tCL %0d tCWL %0d tRTR %0d: %0d requests, longest wait %0d,", p.name,
             t.cl, t.cwl, t.rtr, total_requests(), max_wait);
    $display("tb_arb:   longest wait from CAS queue entry to issue %0d cycles", max_cas_wait);
    u_l2_ref.print_summary(p.name);
    if (p.soft_on) begin
      $display("tb_arb:   soft CAS %0d, in consecutive cycles %0d", soft_served, soft_b2b);
    end
    $display(
        "tb_arb:   same-rank CAS in consecutive cycles %0d, ACT %0d, gap checks %0d, maint %0d",
        b2b_rank_cas, b2b_rank_act, gap_checks, maint_done);
    $display("tb_arb:   own ACT pairs under tRCD + tRP + 9 apart %0d, reads held by tXSDLL %0d",
             own_act_near, ready_cycles);
  endtask

  function automatic int total_requests();
    int n = 0;
    foreach (requests[i]) n += requests[i];
    return n;
  endfunction

  // ===========================================================================
  // Test
  // ===========================================================================
  initial begin
    timing_t set_random;
    real util, target;
    phase_t p;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TRACE_FROM=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("TRACE_TO=%d", trace_to)) trace_to = -2;
    if (!$value$plusargs("TRACE_PHASE=%d", trace_phase)) trace_phase = 1;
    phase_count = 0;
    void'($urandom(seed));
    errors = 0;
    running = 1'b0;
    rst_n = 1'b0;
    rd_block = 1'b0;
    set_random = random_timing();

    // Random traffic on a random set, then with maintenance
    p = '{
        name: "random",
        cycles: 6000,
        traffic: TrafficRandom,
        release_mode: ReleaseHcmd,
        open_pct: 50,
        write_pct: 40,
        think_max: 6,
        in_phase: 0,
        maint_on: 0,
        gap_check: 1,
        soft_on: 0
    };
    run_phase(p, set_random, util);
    p = '{
        name: "random-at-issue",
        cycles: 6000,
        traffic: TrafficRandom,
        release_mode: ReleaseAtIssue,
        open_pct: 70,
        write_pct: 50,
        think_max: 0,
        in_phase: 0,
        maint_on: 0,
        gap_check: 1,
        soft_on: 0
    };
    run_phase(p, set_random, util);
    p = '{
        name: "maintenance",
        cycles: 8000,
        traffic: TrafficRandom,
        release_mode: ReleaseHcmd,
        open_pct: 50,
        write_pct: 40,
        think_max: 4,
        in_phase: 0,
        maint_on: 1,
        gap_check: 0,
        soft_on: 0
    };
    run_phase(p, set_random, util);
    if (maint_done == 0) fail("no maintenance sequence completed");
    if (rd_blocks == 0) fail("reads were never blocked");

    // Soft rank beside three hard ranks, then with maintenance, then the same
    // source as scrubber of held hard rank 3
    for (int m = 0; m < 3; m++) begin
      p = '{
          name: (m == 2) ? "scrub" : (m == 1) ? "soft-maintenance" : "soft",
          cycles: 6000,
          traffic: TrafficRandom,
          release_mode: ReleaseHcmd,
          open_pct: 50,
          write_pct: 40,
          think_max: 4,
          in_phase: 0,
          maint_on: (m == 1),
          gap_check: 0,
          soft_on: 1
      };
      scrub_mode = (m == 2);
      run_phase(p, set_random, util);
      scrub_mode = 1'b0;
      if (soft_served < 500) fail("soft rank served too few requests");
      if (soft_b2b == 0) fail("no back-to-back CAS from the soft rank");
    end


    // Two requestors of one rank in consecutive cycles
    p = '{
        name: "pair",
        cycles: 200,
        traffic: TrafficPair,
        release_mode: ReleaseAtIssue,
        open_pct: 0,
        write_pct: 0,
        think_max: 0,
        in_phase: 1,
        maint_on: 0,
        gap_check: 0,
        soft_on: 0
    };
    // Open banks first, so that only tCCD_S separates the two CAS. Two ACTs
    // fit consecutive cycles only when tRRD_S is one cycle.
    for (int i = 0; i < 4; i++) begin
      automatic timing_t t = (i % 2) ? set_random : TimingSet;
      run_phase(p, t, util);
      if (b2b_rank_cas == 0) fail("no back-to-back CAS from two requestors of one rank");
      if (b2b_rank_act == 0 && t.rrd_s == 4) begin
        fail("no back-to-back ACT from two requestors of one rank");
      end
    end

    // Data bus utilization with four backlogged ranks
    for (int s = 0; s < 2; s++) begin
      automatic timing_t t = s ? set_random : TimingSet;
      target = 0.95 * 4.0 / (4.0 + real'(t.rtr));
      for (int start = 0; start < 4; start++) begin
        for (int rel = 0; rel < 2; rel++) begin
          p = '{
              name: "",
              cycles: 4400,
              traffic: TrafficAlternate,
              release_mode: rel ? ReleaseHcmd : ReleaseAtIssue,
              open_pct: 100,
              write_pct: 50,
              think_max: 0,
              in_phase: (start == 0),
              maint_on: 0,
              gap_check: 1,
              soft_on: 0
          };
          p.name = $sformatf(
              "target2-%s-%s",
              start ? $sformatf(
                  "random%0d", start
              ) : "in-phase",
              rel ? "hcmd" : "issue"
          );
          run_phase(p, t, util);
          $display("tb_arb: TARGET2 set %s start %s release %s: utilization %0.4f, target %0.4f%s",
                   s ? "random" : "ddr4-3200", start ? "random" : "in-phase",
                   rel ? "hcmd" : "at-issue", util, target, (util >= target) ? "" : "  MISSED");
          if (util < target) begin
            fail($sformatf("target 2 missed with the %s front end", rel ? "hard" : "ideal"));
          end
        end
      end
    end

    if (u_l2_ref.total_checked == 0) fail("the level 2 reference compared no cycle");
    if (arb_fail_pkg::failures != 0) begin
      $display("tb_arb: %0d design assertions failed", arb_fail_pkg::failures);
      errors += arb_fail_pkg::failures;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "tb_arb: %0d errors", errors);
    end
    $finish;
  end

endmodule
