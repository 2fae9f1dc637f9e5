// =============================================================================
// vd_bound_monitor.sv : hard request latency against the model bound
// =============================================================================

module vd_bound_monitor
  import vd_pkg::*;
  import vd_dfi_pkg::*;
  import vd_reg_pkg::*;
  import vd_ref_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic     [NumPorts-1:0] start_i,
    input dfi_out_t                dfi_i,
    input logic     [NumRanks-1:0] scrub_i
);

  // ===========================================================================
  // State
  // ===========================================================================

  typedef struct {
    longint unsigned cycle;
    int unsigned     phase;
    rank_t           rank;
    logic [3:0]      bank;
    bit              write;
  } cas_event_t;

  typedef struct {
    int unsigned     count;
    longint unsigned worst;
    longint          margin;
  } stat_t;

  cfg_t            cfg;
  bit              armed = 1'b0;
  bit              exempt_now = 1'b0;
  bit              log_cas = 1'b0;
  string           shown_settings = "";
  longint unsigned cycle = 0;
  bit              bank_open           [NumRanks] [       NumBanks];
  row_t            bank_row            [NumRanks] [       NumBanks];
  longint unsigned pending_start       [NumPorts] [              $];
  hard_request_t   req                 [NumPorts];
  stat_t           stats               [NumPorts] [NumBoundClasses];
  cas_event_t      cas_log             [       $];
  int unsigned     errors = 0;
  int unsigned     over = 0;
  int unsigned     checked = 0;
  int unsigned     exempted = 0;

  // CAS counts since the last core reset, for the performance counters
  int unsigned     port_cas            [NumPorts];
  int unsigned     rank_cas            [NumRanks];
  int unsigned     port_hits           [NumPorts];

  // Spans in which the first CAS of a hard request was surely active, DFI
  // cycles, kept while log_cas is set
  typedef struct {
    rank_t                 rank;
    longint unsigned from;
    longint unsigned       to;
  } cand_span_t;

  cand_span_t      cand_log      [       $];
  bit              act_seen      [NumPorts];
  longint unsigned act_cycle     [NumPorts];
  int unsigned     act_phase     [NumPorts];
  bit              prev_cas_seen [NumPorts];
  longint unsigned prev_cas_nck  [NumPorts];
  bit              prev_cas_write[NumPorts];

  // Last measured request of each port, for directed tests
  longint unsigned last_start    [NumPorts];
  longint unsigned last_end      [NumPorts];
  longint unsigned last_latency  [NumPorts];
  bound_class_e    last_class    [NumPorts];
  hard_request_t   last_req      [NumPorts];

  // Closed requests in closing order, kept while log_cas is set
  typedef struct {
    int unsigned   port;
    hard_request_t req;
  } closed_t;

  closed_t closed_log[$];

  function automatic void clear_counts();
    foreach (port_cas[p]) port_cas[p] = 0;
    foreach (port_hits[p]) port_hits[p] = 0;
    foreach (rank_cas[r]) rank_cas[r] = 0;
  endfunction

  initial begin
    clear_counts();
    foreach (bank_open[r, b]) bank_open[r][b] = 1'b0;
    foreach (req[p]) req[p].active = 1'b0;
    foreach (act_seen[p]) act_seen[p] = 1'b0;
    foreach (prev_cas_seen[p]) prev_cas_seen[p] = 1'b0;
    foreach (stats[p, k]) stats[p][k] = '{0, 0, 64'sh7FFF_FFFF_FFFF_FFFF};
  end

  function automatic void fail(string msg);
    /*verilator no_inline_task*/
    errors++;
    if (errors <= 20) $error("bound monitor: %s", msg);
  endfunction

  // ===========================================================================
  // Test interface
  // ===========================================================================
  // Arm with the configuration just committed, dropping requests in flight
  function automatic void arm(cfg_t c);
    cfg   = c;
    armed = 1'b1;
    show_settings();
    foreach (req[p]) begin
      req[p].active = 1'b0;
      pending_start[p].delete();
    end
  endfunction

  // A commit in mid-traffic drains the back end before its configuration
  // takes effect, so requests seen since then already run under it
  function automatic void reconfigure(cfg_t c);
    if (!armed) arm(c);
    else cfg = c;
    show_settings();
  endfunction

  // The bound checked is class_bound of these settings, which make bound
  // prints for the same timing set and map
  function automatic void show_settings();
    if (bound_settings(cfg) == shown_settings) return;
    shown_settings = bound_settings(cfg);
    $display("bound monitor: settings %s", shown_settings);
  endfunction

  // Requests in flight or started while set are measured but not checked,
  // for a read synchronisation recovery that the bound does not cover
  function automatic void exempt(bit on);
    exempt_now = on;
    if (on) foreach (req[p]) if (req[p].active) req[p].exempt = 1'b1;
  endfunction

  // Close the requests whose last data is over. Call it only for idle ports,
  // because an RMW write may still follow its read.
  function automatic void settle();
    /*verilator no_inline_task*/
    foreach (req[p]) begin
      if (req[p].active && req[p].cas_count > 0 && request_end(
              req[p].last_cycle, req[p].last_phase, req[p].last_write, cfg.timing
          ) < cycle) begin
        close_request(p);
      end
    end
  endfunction

  // The same for one idle port, while other ports carry traffic
  function automatic void settle_port(int unsigned p);
    /*verilator no_inline_task*/
    if (req[p].active && req[p].cas_count > 0 && request_end(
            req[p].last_cycle, req[p].last_phase, req[p].last_write, cfg.timing
        ) < cycle) begin
      close_request(p);
    end
  endfunction

  // Close every request still open at the end of a test
  function automatic void finish();
    /*verilator no_inline_task*/
    foreach (req[p]) begin
      if (req[p].active && req[p].cas_count > 0) close_request(p);
      else if (req[p].active && !req[p].exempt) begin
        fail($sformatf("port %0d request from cycle %0d issued no CAS", p, req[p].start));
      end
      req[p].active = 1'b0;
    end
  endfunction

  // ===========================================================================
  // Requests
  // ===========================================================================
  function automatic void open_request(int unsigned p, longint unsigned start);
    req[p]            = '{default: '0};
    req[p].active     = 1'b1;
    req[p].exempt     = exempt_now;
    req[p].start      = start;
    req[p].rank       = cfg.port[p].rank;
    req[p].pre_nck    = -1;
    req[p].act_nck    = -1;
    req[p].cas_nck    = -1;
    req[p].prev_nck   = prev_cas_seen[p] ? longint'(prev_cas_nck[p]) - 4 * CmdDelay : -1;
    req[p].prev_write = prev_cas_write[p];
    for (int b = 0; b < NumBanks; b++) begin
      req[p].snap_open[b] = bank_open[req[p].rank][b];
      req[p].snap_row[b]  = bank_row[req[p].rank][b];
    end
  endfunction

  function automatic void close_request(int unsigned p);
    /*verilator no_inline_task*/
    req_type_e       kind;
    bound_class_e    cls;
    longint unsigned done;
    longint unsigned latency;
    int unsigned     bound;
    longint          margin;

    if (!req[p].active) return;
    req[p].active = 1'b0;
    if (req[p].cas_count == 0) begin
      if (!req[p].exempt)
        fail($sformatf("port %0d request from cycle %0d issued no CAS", p, req[p].start));
      return;
    end

    // A read CAS alone is a read or a partial write whose write was
    // withdrawn, and the read bound covers both
    if (req[p].has_write) kind = req[p].first_open ? ReqOpenWr : ReqCloseWr;
    else kind = req[p].first_open ? ReqOpenRd : ReqCloseRd;
    cls = bound_class(kind, req[p].has_read && req[p].has_write);
    done = request_end(req[p].last_cycle, req[p].last_phase, req[p].last_write, cfg.timing);
    latency = done - req[p].start;
    bound = class_bound(cfg, p, cls);
    margin = longint'(bound) - longint'(latency);

    last_start[p] = req[p].start;
    last_end[p] = done;
    last_latency[p] = latency;
    last_class[p] = cls;
    last_req[p] = req[p];
    if (log_cas) closed_log.push_back('{p, req[p]});
    if (req[p].first_open) port_hits[p]++;
    if (req[p].exempt) begin
      exempted++;
      return;
    end

    checked++;
    stats[p][cls].count++;
    if (latency > stats[p][cls].worst) stats[p][cls].worst = latency;
    if (margin < stats[p][cls].margin) stats[p][cls].margin = margin;
    if (latency > bound) begin
      over++;
      fail($sformatf(
           "port %0d %s from cycle %0d ended in cycle %0d: %0d cycles, bound %0d",
           p,
           class_name(
               cls
           ),
           req[p].start,
           done,
           latency,
           bound
           ));
    end
  endfunction

  function automatic void on_cas(longint unsigned at, int unsigned phase, rank_t rank,
                                 logic [3:0] bank, bit write);
    /*verilator no_inline_task*/
    int owner;

    if (log_cas) cas_log.push_back('{at, phase, rank, bank, write});
    rank_cas[rank]++;
    if (!cfg.rank_hard[rank] || scrub_i[rank]) return;

    owner = bank_owner(cfg, rank, bank);
    if (owner < 0) begin
      fail($sformatf(
           "DFI cycle %0d: CAS to rank %0d bank %0h, which no hard port owns", at, rank, bank));
      return;
    end
    if (!req[owner].active) begin
      fail($sformatf("DFI cycle %0d: CAS of port %0d with no request started", at, owner));
      return;
    end

    // A request has one CAS, or an RMW read and then the write to its bank
    if (req[owner].cas_count == 0) begin
      req[owner].bank = bank;
      req[owner].cas_nck = 4 * (longint'(at) - CmdDelay) + phase;
      req[owner].cas_write = write;
      req[owner].first_open = req[owner].snap_open[bank]
          && req[owner].snap_row[bank] == bank_row[rank][bank];
      if (log_cas) log_span(owner, rank, at, write);
    end else if (req[owner].cas_count > 1 || req[owner].has_write || !write
                 || req[owner].bank != bank) begin
      fail($sformatf(
           "DFI cycle %0d: port %0d CAS %0d of one request (%s bank %0h)",
           at,
           owner,
           req[owner].cas_count + 1,
           write ? "WR" : "RD",
           bank
           ));
    end
    port_cas[owner]++;
    prev_cas_seen[owner]  = 1'b1;
    prev_cas_nck[owner]   = 4 * at + phase;
    prev_cas_write[owner] = write;
    req[owner].cas_count++;
    req[owner].has_read |= !write;
    req[owner].has_write |= write;
    req[owner].last_cycle = at;
    req[owner].last_phase = phase;
    req[owner].last_write = write;
  endfunction

  // ===========================================================================
  // DFI command stream
  // ===========================================================================
  // The type of a request follows the bank state after every command decided
  // before its start, which is the DFI state before cycle start + CmdDelay.
  always @(posedge clk_i) cycle <= cycle + 1;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_counts();
      foreach (bank_open[r, b]) bank_open[r][b] = 1'b0;
      foreach (req[p]) begin
        req[p].active = 1'b0;
        pending_start[p].delete();
      end
    end else begin
      if (armed) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (start_i[p] && (!cfg.port[p].enable || !cfg.port[p].hard)) begin
            fail($sformatf(
                 "cycle %0d: start on port %0d, which is not an enabled hard port", cycle, p));
          end else if (start_i[p]) begin
            pending_start[p].push_back(cycle);
          end
          if (pending_start[p].size() > 0 && pending_start[p][0] + CmdDelay == cycle) begin
            close_request(p);
            open_request(p, pending_start[p].pop_front());
          end
        end
      end

      for (int ph = 0; ph < NumPhases; ph++) begin
        for (int r = 0; r < NumRanks; r++) begin
          if (!dfi_i.cmd[ph].cs_n[r]) decode(cycle, ph, r, dfi_i.cmd[ph]);
        end
      end
    end
  end

  // Last PRE and ACT of a request before its first CAS, scrub commands left
  // out
  function automatic void note_command(int unsigned p, longint unsigned at, int unsigned phase,
                                       bit act);
    if (!req[p].active || req[p].cas_count != 0 || scrub_i[req[p].rank]) return;
    if (act) req[p].act_nck = 4 * (longint'(at) - CmdDelay) + phase;
    else req[p].pre_nck = 4 * (longint'(at) - CmdDelay) + phase;
  endfunction

  function automatic void decode(longint unsigned at, int unsigned phase, int unsigned rank,
                                 dfi_cmd_t cmd);
    /*verilator no_inline_task*/
    logic [3:0] bank;
    bank = {cmd.bg, cmd.bank};
    if (!cmd.act_n) begin
      bank_open[rank][bank] = 1'b1;
      bank_row[rank][bank]  = row_t'(cmd.address);
      if (armed && cfg.rank_hard[rank] && bank_owner(cfg, rank_t'(rank), bank) >= 0) begin
        act_seen[bank_owner(cfg, rank_t'(rank), bank)]  = 1'b1;
        act_cycle[bank_owner(cfg, rank_t'(rank), bank)] = at;
        act_phase[bank_owner(cfg, rank_t'(rank), bank)] = phase;
        note_command(bank_owner(cfg, rank_t'(rank), bank), at, phase, 1'b1);
      end
      return;
    end
    case ({
      cmd.ras_n, cmd.cas_n, cmd.we_n
    })
      3'b010: begin
        if (cmd.address[10]) begin
          for (int b = 0; b < NumBanks; b++) bank_open[rank][b] = 1'b0;
        end else begin
          bank_open[rank][bank] = 1'b0;
          if (armed && cfg.rank_hard[rank] && bank_owner(cfg, rank_t'(rank), bank) >= 0) begin
            note_command(bank_owner(cfg, rank_t'(rank), bank), at, phase, 1'b0);
          end
        end
      end
      3'b101, 3'b100: begin
        if (armed) on_cas(at, phase, rank_t'(rank), bank, !cmd.we_n);
        if (cmd.address[10]) bank_open[rank][bank] = 1'b0;
      end
      default: ;
    endcase
  endfunction

  // ===========================================================================
  // Reports
  // ===========================================================================
  function automatic string pad(string text, int unsigned width);
    string out;
    out = text;
    while (out.len() < width) out = {out, " "};
    return out;
  endfunction

  function automatic void print_table();
    $display("");
    $display("Hard request latency, cycles");
    $display("port  %s  count  worst  bound  margin", pad("class", 19));
    for (int p = 0; p < NumPorts; p++) begin
      if (!cfg.port[p].enable || !cfg.port[p].hard) continue;
      for (int k = 0; k < NumBoundClasses; k++) begin
        if (stats[p][k].count == 0) continue;
        $display("%4d  %s  %5d  %5d  %5d  %6d", p, pad(class_name(bound_class_e'(k)), 19),
                 stats[p][k].count, stats[p][k].worst, class_bound(cfg, p, bound_class_e'(k)),
                 stats[p][k].margin);
      end
    end
    $display("bound monitor: settings %s", bound_settings(cfg));
    $display("bound monitor: %0d hard requests checked, %0d over their bound, %0d exempt", checked,
             over, exempted);
  endfunction

  // ===========================================================================
  // Candidates and bus gaps of backlogged ranks
  // ===========================================================================
  // A first CAS counts as a level 2 candidate from the latest cycle the
  // pipeline may take to offer it: an event gap after the start, a command
  // gap and tRCD after the request's own ACT, and the end of the requestor's
  // previous burst. Earlier offers are possible, so the count is low rather
  // than high.
  function automatic void log_span(int unsigned p, rank_t rank, longint unsigned cas_at, bit write);
    longint ready;
    ready = longint'(req[p].start) + CmdDelay + EventGap;
    if (act_seen[p] && act_cycle[p] >= req[p].start + CmdDelay) begin
      ready = max_long(ready, longint'(act_cycle[p]) + CommandGap);
      ready =
          max_long(ready, first_cycle(4 * longint'(act_cycle[p]) + act_phase[p] + cfg.timing.rcd));
    end
    if (prev_cas_seen[p]) begin
      longint done;
      done = longint'(prev_cas_nck[p]) + (prev_cas_write[p] ? cfg.timing.cwl : cfg.timing.cl) + 4;
      if (prev_cas_write[p] && !write) done += cfg.timing.wtr_l;
      ready = max_long(ready, first_cycle(done));
    end
    if (ready <= longint'(cas_at)) cand_log.push_back('{rank, longint'(ready), cas_at});
  endfunction

  function automatic longint max_long(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // First cycle with a phase at or after an nCK
  function automatic longint first_cycle(longint nck);
    return (nck < 0) ? 0 : nck / 4;
  endfunction

  // Between two DFI cycles: cycles in which fewer than two hard ranks had a
  // candidate, and bursts that left more than tRTR idle while every hard
  // rank had one. The candidates of a soft rank are not seen at the DFI, so
  // such a gap fails the test only when every rank is hard.
  function automatic void backlog_gaps(longint unsigned from, longint unsigned to,
                                       output int unsigned few, output int unsigned gaps);
    logic [NumRanks-1:0] ranks      [];
    logic [NumRanks-1:0] hard_ranks;
    int                  prev;

    few  = 0;
    gaps = 0;
    if (to <= from) return;
    hard_ranks = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (cfg.port[p].enable && cfg.port[p].hard) hard_ranks[cfg.port[p].rank] = 1'b1;
    end
    ranks = new[to - from];
    foreach (ranks[i]) ranks[i] = '0;
    foreach (cand_log[i]) begin
      for (longint unsigned x = cand_log[i].from; x <= cand_log[i].to; x++) begin
        if (x >= from && x < to) ranks[x-from][cand_log[i].rank] = 1'b1;
      end
    end
    foreach (ranks[i]) if ($countones(ranks[i] & hard_ranks) < 2) few++;

    prev = -1;
    foreach (cas_log[i]) begin
      longint unsigned bus_free;
      longint unsigned start;
      bit              every;
      if (cas_log[i].cycle < from || cas_log[i].cycle >= to) continue;
      if (prev >= 0) begin
        bus_free = 4 * cas_log[prev].cycle + cas_log[prev].phase + 4 +
            (cas_log[prev].write ? cfg.timing.cwl : cfg.timing.cl) + cfg.timing.rtr;
        start = 4 * cas_log[i].cycle + cas_log[i].phase +
            (cas_log[i].write ? cfg.timing.cwl : cfg.timing.cl);
        every = 1'b1;
        for (longint unsigned x = cas_log[prev].cycle + 1; x <= cas_log[i].cycle; x++) begin
          if ((ranks[x-from] & hard_ranks) != hard_ranks) every = 1'b0;
        end
        if (start > bus_free && every) begin
          gaps++;
          if (hard_ranks == cfg.rank_hard && &cfg.rank_hard) begin
            fail($sformatf(
                 "DFI cycle %0d: burst starts %0d nCK after the previous one ends, while every rank had a CAS candidate",
                 cas_log[i].cycle,
                 start - bus_free + cfg.timing.rtr
                 ));
          end
        end
      end
      prev = i;
    end
  endfunction

  // Data bursts of one rank between two DFI cycles
  function automatic int unsigned rank_bursts(longint unsigned from, longint unsigned to,
                                              int unsigned rank);
    int unsigned bursts;
    bursts = 0;
    foreach (cas_log[i]) begin
      if (cas_log[i].cycle >= from && cas_log[i].cycle < to && cas_log[i].rank == rank) bursts++;
    end
    return bursts;
  endfunction

  // Data bursts per cycle between two DFI cycles
  function automatic real utilization(longint unsigned from, longint unsigned to);
    int unsigned bursts;
    bursts = 0;
    foreach (cas_log[i]) if (cas_log[i].cycle >= from && cas_log[i].cycle < to) bursts++;
    return (to > from) ? real'(bursts) / real'(to - from) : 0.0;
  endfunction

endmodule
