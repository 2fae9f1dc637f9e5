// =============================================================================
// vd_bound_tests.svh : worst-case bound and back-end tests
// =============================================================================

// ===========================================================================
// Dispatch
// ===========================================================================
task automatic bound_tests(input string name, output bit found);
  found = 1'b1;
  case (name)
    "target2_h3s1_inphase": test_target2(1'b1, "h3s1");
    "target2_h3s1_random":  test_target2(1'b0, "h3s1");
    "bound_open_rd":        test_bound_worst(BndOpenRd);
    "bound_close_rd":       test_bound_worst(BndCloseRd);
    "bound_open_wr":        test_bound_worst(BndOpenWr);
    "bound_close_wr":       test_bound_worst(BndCloseWr);
    "bound_open_pw":        test_bound_worst(BndOpenPw);
    "bound_close_pw":       test_bound_worst(BndClosePw);
    "bound_refresh_scrub":  test_bound_refresh();
    "bound_update_slot":    test_bound_update();
    "bound_pd_exit":        test_bound_pd_exit();
    "bound_cas_wait_rd":    test_cas_wait(1'b0);
    "bound_cas_wait_wr":    test_cas_wait(1'b1);
    default:                found = 1'b0;
  endcase
endtask

// ===========================================================================
// Observed terms against the terms of the bound
// ===========================================================================
string term_order[$];
longint term_seen[string];
longint term_limit[string];

function automatic void note_term(string name, longint seen, longint limit);
  if (!term_seen.exists(name)) begin
    term_order.push_back(name);
    term_seen[name] = seen;
  end else if (seen > term_seen[name]) begin
    term_seen[name] = seen;
  end
  term_limit[name] = limit;
  test_check(seen <= limit, $sformatf("%s: %0d over its term of %0d", name, seen, limit));
endfunction

function automatic void print_terms(string what);
  $display("");
  $display("%s: observed worst over bound, per term", what);
  $display("  %s  %8s  %8s  %6s", u_bound.pad("term", 50), "observed", "bound", "ratio");
  foreach (term_order[i]) begin
    string name;
    name = term_order[i];
    $display("  %s  %8d  %8d  %6.3f", u_bound.pad(name, 50), term_seen[name], term_limit[name],
             real'(term_seen[name]) / real'(term_limit[name]));
  end
endfunction

// Start of the cycle that holds a clock
function automatic longint cycle_nck(longint nck);
  return 4 * (nck / 4);
endfunction

// Spacing of a requestor's CAS after its own previous CAS in one bank group
function automatic longint own_spacing(bit previous_write, bit write);
  timing_t t;
  t = active_cfg.timing;
  if (previous_write && !write) return t.cwl + 4 + t.wtr_l;
  if (previous_write) return t.cwl + 4;
  if (write) return (t.cl + 4 > t.rtw) ? t.cl + 4 : t.rtw;
  return t.cl + 4;
endfunction

// Latest cycle start at which the first CAS of the last request of a port
// was offered, by the pipeline and spacing rules of sections 11.2 and 11.8,
// where a CAS legal at some clock is offered in the cycle that holds it. The
// CAS may have been offered earlier, so a wait counted from here is low
// rather than high.
function automatic longint cas_offer_nck(int unsigned p);
  hard_request_t r;
  longint        offer;
  r     = u_bound.last_req[p];
  offer = 4 * (longint'(r.start) + EventGap);
  if (r.act_nck >= 4 * longint'(r.start)) begin
    offer = max_nck(offer, cycle_nck(r.act_nck + active_cfg.timing.rcd));
    offer = max_nck(offer, 4 * (r.act_nck / 4 + CommandGap));
  end else if (r.prev_nck >= 0) begin
    offer = max_nck(offer, cycle_nck(r.prev_nck + own_spacing(r.prev_write, r.cas_write)));
  end
  return offer;
endfunction

function automatic longint max_nck(longint a, longint b);
  return (a > b) ? a : b;
endfunction

// Bursts of the port's own rank and of other ranks decided from cycle from
// up to the port's first CAS, from the CAS log
function automatic void bursts_between(int unsigned p, longint from, output int unsigned own,
                                       output int unsigned others);
  hard_request_t r;
  r      = u_bound.last_req[p];
  own    = 0;
  others = 0;
  foreach (u_bound.cas_log[i]) begin
    longint at;
    at = longint'(u_bound.cas_log[i].cycle) - CmdDelay;
    if (at < from || 4 * at + u_bound.cas_log[i].phase >= r.cas_nck) continue;
    if (u_bound.cas_log[i].rank == r.rank) own++;
    else others++;
  end
endfunction

// Terms of section 12.4 for the last request of a port. While the read
// latency is learned the CAS wait may also hold T_learn, which the bound
// adds apart, so such a request is listed under terms of its own.
function automatic void request_terms(int unsigned p, bit learning);
  hard_request_t r;
  bound_terms_t  b;
  timing_t       t;
  bound_class_e  kind;
  bit            close;
  bit            partial;
  longint        s4;
  longint        offer;
  longint        data;
  longint        a_x;
  longint        c_x;
  int unsigned   own;
  int unsigned   others;
  longint        learn;
  string         note;

  r = u_bound.last_req[p];
  kind = u_bound.last_class[p];
  b = bound_terms(active_cfg, r.rank);
  t = active_cfg.timing;
  close = kind inside {BndCloseRd, BndCloseWr, BndClosePw};
  partial = kind inside {BndOpenPw, BndClosePw};
  s4 = 4 * longint'(r.start);
  offer = cas_offer_nck(p);
  data = r.cas_nck + (r.cas_write ? t.cwl : t.cl);
  a_x = r.cas_write ? (close ? b.a_close_wr : b.a_open_wr) : (close ? b.a_close_rd : b.a_open_rd);
  c_x = r.cas_write ? b.c_wr : b.c_rd;
  learn = learning ? 4 * b.t_learn : 0;
  note = learning ? " with T_learn" : "";

  if (close && r.pre_nck >= s4 && r.act_nck > r.pre_nck) begin
    note_term("PRE decision after start, nCK", r.pre_nck - s4, max_nck(4 * EventGap, b.a_pre
              ) + b.w_pre);
    note_term("PRE to ACT, nCK", r.act_nck - r.pre_nck, max_nck(b.p_act, 4 * CommandGap) + b.w_act);
  end
  if (!close) note_term("CAS offered after start, nCK", offer - s4, a_x);
  note_term({"CAS wait, offer to data start", note, ", nCK"}, data - offer, t.cl + 3 + c_x + learn);
  note_term({"first data start after start", note, ", nCK"}, data - s4,
            a_x + t.cl + 3 + c_x + learn);
  bursts_between(p, offer / 4, own, others);
  note_term("own-rank bursts in the CAS wait (FCFS)", own, b.requestors - 1);

  // The RMW write is offered T_rmw cycles after its read
  if (partial && r.cas_count == 2) begin
    longint write_data;
    write_data = 4 * (longint'(r.last_cycle) - CmdDelay) + r.last_phase + t.cwl;
    note_term("RMW read decision to write data, nCK", write_data - 4 * (r.cas_nck / 4),
              4 * b.t_rmw + t.cl + 3 + b.c_wr);
  end
endfunction

// ===========================================================================
// bound_*: the alignment of section 12.3 for one request type
// ===========================================================================
// Every rank has two hard ports (map h4) and maintenance is off, so each
// request is checked against the bound of section 12.4 alone. In each trial
// every port posts a pair of lines in banks of one bank group: a line that
// sets the worst spacing for the request (a write before a read, a read
// before an open write, a write to another row before a close request),
// then the request, which is waiting at the port when the first line's CAS
// is decided. Ports 0 and 1 post the request type under test, port 0 up to
// three cycles first, so the request of port 1 meets the request of port 0
// ahead of it in FCFS order. Ports 2 to 7 post a write and then a read at
// random offsets of up to eight cycles, so ranks 1 to 3 each hold reads
// behind their own writes while the requests of rank 0 wait, which gives
// the write-to-read turns of the CAS wait. In the second half of the trials
// only ports 0 and 1 post pairs, while on ranks 1 to 3 the even port writes
// and the odd port reads in one bank group, so that every read of these
// ranks waits for tWTR_L behind a write of the other requestor. The first
// trial holds the first read after reset, which learns the read latency.

task automatic chain_traffic(int unsigned port, bit write_first, bit close = 1'b0);
  /*verilator no_inline_task*/
  while (!traffic_stop) backlog(port, 16, write_first, close, 0);
endtask

task automatic start_chains(bit close);
  traffic_stop = 1'b0;
  for (int p = 2; p < NumPorts; p++) begin
    fork
      automatic int unsigned port = p;
      chain_traffic(port, port % 2 == 1, close);
    join_none
  end
  #0;
endtask

// One bank group of a rank: the even port writes and the odd port reads, so
// each read of the rank can wait for tWTR_L behind a write of the other
// requestor, which activeness does not count (section 11.2)
task automatic split_chain(int unsigned port);
  /*verilator no_inline_task*/
  busy_ports++;
  while (!traffic_stop) begin
    for (int unsigned i = 0; i < 16 && !traffic_stop; i++) begin
      if (port % 2 == 0) write_line(port, 8'h3D, port_cell(port, 4 * (i % 2), i % 16, 0));
      else read_line(port, 8'h3E, port_cell(port, 4 * (i % 2), i % 16, 0));
    end
    axi_wait(port, 100000);
  end
  busy_ports--;
endtask

task automatic start_split_chains();
  traffic_stop = 1'b0;
  for (int p = 2; p < NumPorts; p++) begin
    fork
      automatic int unsigned port = p;
      split_chain(port);
    join_none
  end
  #0;
endtask

task automatic post_request(int unsigned port, bound_class_e kind, id_t id, addr_t line);
  case (kind)
    BndOpenRd, BndCloseRd: read_line(port, id, line);
    BndOpenWr, BndCloseWr: write_line(port, id, line);
    default: begin
      write_random(port, id, line + addr_t'(8 * $urandom_range(3)), 8'd1, 3'($urandom_range(3)),
                   BurstIncr, 1'b1);
    end
  endcase
endtask

// The line before the request and the request of one trial
task automatic request_pair(int unsigned port, bound_class_e kind, int unsigned trial);
  /*verilator no_inline_task*/
  int unsigned slot;
  int unsigned row;
  int unsigned col;
  bit          close;
  slot  = trial % 8;
  row   = 2 * ((trial / 8) % 2);
  col   = (trial / 8) % 8;
  close = kind inside {BndCloseRd, BndCloseWr, BndClosePw};
  @(negedge clk);
  if (kind == BndOpenWr) read_line(port, 8'h30, port_cell(port, slot, col, row));
  else write_line(port, 8'h30, port_cell(port, slot, col, row));
  @(posedge clk iff trace_start[port]);
  @(negedge clk);
  post_request(port, kind, 8'h31, port_cell(port, slot, col + 8, close ? row + 1 : row));
  axi_wait(port, 20000);
endtask

// Pairs on every port, those of ports 2 to 7 from cycle base on
int unsigned pairs_running;

task automatic aligned_pairs(bound_class_e kind, int unsigned trial, int unsigned lead,
                             int unsigned base);
  pairs_running = NumPorts;
  for (int p = 0; p < NumPorts; p++) begin
    fork
      automatic int unsigned port = p;
      automatic int unsigned delay = (p == 0) ? 0 : (p == 1) ? lead : base + $urandom_range(8);
      begin
        repeat (delay) @(posedge clk);
        request_pair(port, (port < 2) ? kind : BndOpenRd, trial);
        pairs_running--;
      end
    join_none
  end
  wait (pairs_running == 0);
endtask

// Write and read pairs on ports 2 to 7 from cycle at on, each up to eight
// cycles late
task automatic other_pairs(int unsigned trial, longint at);
  wait_until(at);
  pairs_running = NumPorts - 2;
  for (int p = 2; p < NumPorts; p++) begin
    fork
      automatic int unsigned port = p;
      automatic int unsigned delay = $urandom_range(8);
      begin
        repeat (delay) @(posedge clk);
        request_pair(port, BndOpenRd, trial);
        pairs_running--;
      end
    join_none
  end
  wait (pairs_running == 0);
endtask

task automatic test_bound_worst(bound_class_e kind);
  /*verilator no_inline_task*/
  cfg_t        cfg;
  int unsigned built;
  int unsigned behind;
  int unsigned trials;

  cfg = make_cfg("h4");
  start_watchdog(200000);
  bring_up(cfg);
  preload_all(4, 16);

  // Pairs on every port first, then pairs on ports 0 and 1 among split
  // chains on the other ranks
  trials = 32;
  built  = 0;
  behind = 0;
  for (int unsigned i = 0; i < trials; i++) begin
    if (i == trials / 2) begin
      start_split_chains();
      repeat (500) @(posedge clk);
    end
    u_bound.cas_log.delete();
    u_bound.log_cas = 1'b1;
    if (i < trials / 2) begin
      aligned_pairs(kind, i, i % 4, (i / 4) % 8);
    end else begin
      repeat ($urandom_range(15)) @(posedge clk);
      fork
        request_pair(0, kind, i);
        begin
          repeat (i % 4) @(posedge clk);
          request_pair(1, kind, i);
        end
      join
    end

    // An RMW write may follow after the write response
    for (int n = 0; n < 1000 && kind inside {BndOpenPw, BndClosePw}; n++) begin
      if ((!u_bound.req[0].active || u_bound.req[0].cas_count == 2)
          && (!u_bound.req[1].active || u_bound.req[1].cas_count == 2))
        break;
      @(posedge clk);
    end
    repeat (CmdDelay + 16) @(posedge clk);
    u_bound.settle_port(0);
    u_bound.settle_port(1);
    u_bound.log_cas = 1'b0;

    for (int p = 0; p < 2; p++) begin
      int unsigned own;
      int unsigned others;
      bursts_between(p, cas_offer_nck(p) / 4, own, others);
      $display(
          "%s: trial %0d port %0d: %s from cycle %0d, latency %0d, bound %0d, %0d own-rank and %0d other-rank bursts in the CAS wait",
          class_name(kind), i, p, class_name(u_bound.last_class[p]), u_bound.last_start[p],
          u_bound.last_latency[p], class_bound(cfg, p, u_bound.last_class[p]), own, others);
      if (u_bound.last_class[p] != kind) continue;
      built++;
      if (own > 0) behind++;
      request_terms(p, i == 0);
      note_term("latency, cycles", u_bound.last_latency[p], class_bound(cfg, p, kind));
    end
  end

  traffic_stop = 1'b1;
  wait (busy_ports == 0);
  print_terms(class_name(kind));
  test_check(built >= trials, $sformatf(
             "only %0d of %0d requests were of type %s", built, 2 * trials, class_name(kind)));
  test_check(behind > 0, "no request waited behind the other requestor of its rank");
  check_max_latency();
endtask

// ===========================================================================
// bound_refresh_scrub: a request that arrives as the refresh slot begins
// ===========================================================================
// Every slot of rank 0 carries a ZQCS and, in the full build, one scrub line,
// and its length includes both terms. Ports 0 and 1 post open
// requests that start in the cycles around the start of the window. The
// slot's PREA closes their rows, so after the slot both need an ACT, port 0
// ahead of port 1 in FCFS. Ranks 1 to 3 run split write and read chains, so
// their reads wait for tWTR_L behind writes of the other requestor while the
// requests of rank 0 wait for their CAS.
task automatic test_bound_refresh();
  /*verilator no_inline_task*/
  cfg_t         cfg;
  int unsigned  delay  [2];
  int unsigned  slot;
  int unsigned  caught;
  bound_terms_t b;

  cfg                     = maint_cfg("h4", 390, 1'b1, 0);
  cfg.refresh.zq_interval = 8'd1;
  cfg.refresh.scrub_en    = ScrubEnable;
  cfg.refresh.scrub_count = ScrubEnable ? 4'd1 : 4'd0;
  start_watchdog(200000);
  check_frame_condition(cfg);
  bring_up(cfg);
  preload_all(2, 16);
  slot = refresh_slot_len(cfg, 0);
  b    = bound_terms(cfg, 0);
  start_delay(0, 1'b0, port_cell(0, 0, 0, 0), delay[0]);
  start_delay(0, 1'b1, port_cell(0, 0, 1, 0), delay[1]);
  start_split_chains();
  wait_until(now_cycle + 2 * 8 * frame_window(cfg));

  caught = 0;
  for (int unsigned i = 0; i < 8; i++) begin
    longint w;
    longint spread;
    longint target;
    bit     write;

    // Open the rows first, so the requests are open until the PREA
    write = (i % 2 == 1);
    fork
      read_line(0, 8'h32, port_cell(0, i, 2, 0));
      read_line(1, 8'h32, port_cell(1, i, 2, 0));
    join
    axi_wait(0, 20000);
    axi_wait(1, 20000);

    w      = next_window(0, now_cycle + delay[write] + 16, spread);
    target = w - 2 + longint'(i % 4);
    wait_until(target - delay[write]);
    @(negedge clk);
    fork
      begin
        for (int p = 0; p < 2; p++) begin
          if (write) write_line(p, 8'h33, port_cell(p, i, 3, 0));
          else read_line(p, 8'h34, port_cell(p, i, 3, 0));
        end
        axi_wait(0, 20000);
        axi_wait(1, 20000);
      end
    join
    repeat (CmdDelay + 16) @(posedge clk);
    u_bound.settle_port(0);
    u_bound.settle_port(1);

    for (int p = 0; p < 2; p++) begin
      longint start;
      longint done;
      start = longint'(u_bound.last_start[p]);
      done  = longint'(u_bound.last_end[p]);
      $display(
          "refresh: trial %0d port %0d: window from cycle %0d (+-%0d), %s from cycle %0d, end %0d, latency %0d, bound %0d",
          i, p, w, spread, class_name(u_bound.last_class[p]), start, done, u_bound.last_latency[p],
          class_bound(cfg, p, u_bound.last_class[p]));
      if (spread != 0 || start + EventGap > w + slot || done <= w + slot) continue;
      caught++;
      note_term("slot hold from the first decision, cycles", w + slot - max_nck(
                start + EventGap - 1, w), slot);
      note_term("after the slot to the end, cycles (T_r2d)", done - (w + slot), refresh_restart(
                cfg, b, 0));
      note_term("latency, cycles", u_bound.last_latency[p], class_bound(
                cfg, p, u_bound.last_class[p]));
    end
  end

  traffic_stop = 1'b1;
  wait (busy_ports == 0);
  print_terms("refresh slot with ZQCS and scrub line");
  test_check(caught >= 4, $sformatf("only %0d requests were held by the whole slot", caught));
  check_max_latency();
endtask

// ===========================================================================
// bound_update_slot: a read that arrives as a self-refresh PHY master slot
// begins
// ===========================================================================
// The PHY asks for a master slot with self-refresh and holds it as long as
// the slot allows, so the SRX comes as late as it can and reads after the
// slot wait for tXSDLL. Ports 0 and 1 post reads that start around the start
// of window 1, and ports 2 to 7 post write and read pairs timed to the end
// of the slot, so every rank offers a read when tXSDLL ends.
task automatic test_bound_update();
  /*verilator no_inline_task*/
  cfg_t         cfg;
  int unsigned  delay;
  int unsigned  upd;
  int unsigned  caught;
  longint       rise;
  longint       lead;
  bound_terms_t b;

  cfg = maint_cfg("h4", 390, 1'b1, 256);
  start_watchdog(200000);
  check_frame_condition(cfg);
  bring_up(cfg);
  preload_all(2, 16);
  upd = update_slot_len(cfg);
  b   = bound_terms(cfg, 0);
  start_delay(0, 1'b0, port_cell(0, 0, 0, 0), delay);
  start_chains(1'b0);
  wait_until(now_cycle + 2 * 8 * frame_window(cfg));
  traffic_stop = 1'b1;
  wait (busy_ports == 0);

  // Cycles from the window start to the acknowledge, for the hold below
  phy_request(1'b1, 4'hF, SelfRefresh, 4, rise);
  lead = rise - window_start(rise);
  $display("update: PHY master acknowledged %0d cycles into its window", lead);

  caught = 0;
  for (int unsigned i = 0; i < 4; i++) begin
    longint      w;
    longint      spread;
    longint      target;
    longint      srx;
    int unsigned hold;

    w      = next_window(1, now_cycle + 64, spread);
    target = w - 2 + longint'(i % 4);
    hold   = (upd > update_sr_exit(cfg) + lead + 8) ? upd - update_sr_exit(cfg) - lead - 8 : 4;
    fork
      begin
        wait_until(w - 16);
        u_phy.request_phy_master(4'hF, SelfRefresh, 2'd0, hold);
      end
      begin
        fork
          read_line(0, 8'h35, port_cell(0, i, 4, 0));
          read_line(1, 8'h35, port_cell(1, i, 4, 0));
        join
        axi_wait(0, 20000);
        axi_wait(1, 20000);
        wait_until(target - delay);
        @(negedge clk);
        read_line(0, 8'h36, port_cell(0, i, 5, 0));
        read_line(1, 8'h36, port_cell(1, i, 5, 0));
        axi_wait(0, 20000);
        axi_wait(1, 20000);
      end
      other_pairs(i, w + upd - 14);
    join
    repeat (CmdDelay + 16) @(posedge clk);
    u_bound.settle();
    srx = SelfRefresh ? u_maint.first_after(0, CmdSrx, w) : -1;

    for (int p = 0; p < 2; p++) begin
      longint start;
      longint done;
      start = longint'(u_bound.last_start[p]);
      done  = longint'(u_bound.last_end[p]);
      $display(
          "update: trial %0d port %0d: window from cycle %0d (+-%0d), SRX decided in cycle %0d, %s from cycle %0d, end %0d, latency %0d, bound %0d",
          i, p, w, spread, srx >= 0 ? srx - longint'(CmdDelay) : -1, class_name(
          u_bound.last_class[p]), start, done, u_bound.last_latency[p], class_bound(
          cfg, p, u_bound.last_class[p]));
      if (spread != 0 || start + EventGap > w + upd || done <= w + upd) continue;
      caught++;
      note_term("slot hold from the first decision, cycles", w + upd - max_nck(
                start + EventGap - 1, w), upd);
      if (srx >= 0) begin
        note_term("tXSDLL after the slot, cycles (X_sr)",
                  (4 * (srx - longint'(CmdDelay)) + 3 + cfg.timing.xsdll + 3) / 4 - (w + upd),
                  sr_exit_term(cfg));
      end
      note_term("after the slot to the end, cycles (T_a2d + X_sr)", done - (w + upd), act_to_data(
                cfg, b) + sr_exit_term(cfg));
      note_term("latency, cycles", u_bound.last_latency[p], class_bound(
                cfg, p, u_bound.last_class[p]));
    end
  end

  traffic_stop = 1'b1;
  wait (busy_ports == 0);
  print_terms(
      SelfRefresh ? "update slot with a self-refresh PHY master" : "update slot with a PHY master");
  test_check(caught >= 4, $sformatf("only %0d requests were held by the whole slot", caught));
  check_max_latency();
endtask

// ===========================================================================
// bound_pd_exit: a request that arrives as its rank enters power-down
// ===========================================================================
// Rank 0 powers down PD_IDLE cycles after its last command, and ranks 1 to 3
// keep level 2 busy with PRE and ACT commands. Requests of port 1 start from
// three cycles before to two cycles after the PDE decision. In the second
// part every rank powers down, the DFI low-power handshake runs with a PHY
// that keeps its acknowledge for most of LP_WAKEUP_CYCLES, and the request
// arrives while the low-power request is up.
task automatic test_bound_pd_exit();
  /*verilator no_inline_task*/
  cfg_t         cfg;
  int unsigned  delay[2];
  longint       gap;
  int unsigned  met;
  bound_terms_t b;

  cfg             = make_cfg("h4");
  cfg.pwr.pd_en   = 4'b0001;
  cfg.pwr.pd_idle = 16'd64;
  set_pd_budget(cfg);
  start_watchdog(200000);
  test_check(expected_commit(cfg) == CommitOk, "the model refuses the power-down budget");
  bring_up(cfg);
  preload_all(2, 16);
  b = bound_terms(cfg, 0);
  start_delay(1, 1'b0, port_cell(1, 0, 0, 0), delay[0]);
  start_delay(1, 1'b1, port_cell(1, 0, 1, 0), delay[1]);
  start_chains(1'b1);

  // Idle time from the last command to the PDE under this load
  begin
    longint last;
    longint pde;
    read_line(1, 8'h37, port_cell(1, 1, 1, 0));
    axi_wait(1, 20000);
    last = u_maint.last_normal_of(0);
    wait_pde(0, last, 400, pde);
    gap = pde - last;
    test_check(pde > last, "no power-down entry of rank 0");
  end

  met = 0;
  for (int unsigned i = 0; i < 24; i++) begin
    longint        last;
    longint        start;
    longint        pde;
    longint        pdx;
    longint        first;
    bit            write;
    int            k;
    hard_request_t r;

    write = (i % 2 == 1);
    k     = int'((i / 2) % 6) - 3;
    read_line(1, 8'h38, port_cell(1, i % 8, 6, 0));
    axi_wait(1, 20000);
    last  = u_maint.last_normal_of(0);
    start = last + gap - longint'(CmdDelay) + k;
    test_check(start - longint'(delay[write]) > longint'(now_cycle),
               "the power-down entry came before the request could be placed");
    wait_until(start - delay[write]);
    @(negedge clk);
    if (write) write_line(1, 8'h39, port_cell(1, i % 8, 7, 0));
    else read_line(1, 8'h3A, port_cell(1, i % 8, 7, 0));
    axi_wait(1, 20000);
    repeat (CmdDelay + 16) @(posedge clk);
    u_bound.settle_port(1);

    r     = u_bound.last_req[1];
    pde   = u_maint.first_after(0, CmdPde, last);
    pdx   = u_maint.first_after(0, CmdPdx, last);
    first = r.cas_nck / 4;
    if (r.act_nck >= 0 && r.act_nck / 4 < first) first = r.act_nck / 4;
    if (r.pre_nck >= 0 && r.pre_nck / 4 < first) first = r.pre_nck / 4;
    $display(
        "power-down: %s from cycle %0d, PDE decided in cycle %0d, PDX in cycle %0d, first command in cycle %0d, latency %0d, bound %0d",
        class_name(u_bound.last_class[1]), r.start, pde > 0 ? pde - longint'(CmdDelay) : -1,
        pdx > 0 ? pdx - longint'(CmdDelay) : -1, first, u_bound.last_latency[1], class_bound(
        cfg, 1, u_bound.last_class[1]));
    if (pde < 0 || pdx < pde || pde - longint'(CmdDelay) >= first) continue;
    met++;
    note_term("PDE decision after start, cycles", pde - longint'(CmdDelay) - longint'(r.start), 2);
    note_term("first command after start + V, cycles (T_pd)",
              first - (longint'(r.start) + EventGap), power_term(cfg, b));
    note_term("latency, cycles", u_bound.last_latency[1], class_bound(cfg, 1, u_bound.last_class[1]
              ));
  end
  traffic_stop = 1'b1;
  wait (busy_ports == 0);
  print_terms("power-down exit of one rank");
  test_check(met >= 4, $sformatf("only %0d requests met a power-down exit", met));

  // Every rank down and the DFI low-power request up
  term_order.delete();
  term_seen.delete();
  term_limit.delete();
  cfg.pwr.pd_en            = 4'b1111;
  cfg.pwr.pd_idle          = 16'd16;
  cfg.pwr.lp_en            = 1'b1;
  cfg.pwr.lp_wakeup        = 4'h7;
  cfg.pwr.lp_wakeup_cycles = 8'd12;
  set_pd_budget(cfg);
  recommit(cfg);
  lp_ack_hold = cfg.pwr.lp_wakeup_cycles - 2;
  met         = 0;
  for (int unsigned i = 0; i < 8; i++) begin
    int unsigned   spans;
    int            span;
    bit            up;
    longint        first;
    longint        fall;
    hard_request_t r;
    spans = u_maint.lp_spans.size();
    for (
        int unsigned n = 0;
        n < 4000 && !(dfi_out.lp_ctrl_req && u_maint.lp_spans.size() > spans);
        n++
    ) begin
      @(posedge clk);
    end
    test_check(dfi_out.lp_ctrl_req, "no DFI low-power request with every rank in power-down");
    repeat (i % 4) @(posedge clk);
    @(negedge clk);
    span = u_maint.lp_spans.size() - 1;
    up   = dfi_out.lp_ctrl_req && u_maint.lp_spans[span].fall == 0;
    if (i % 2 == 0) read_line(1, 8'h3B, port_cell(1, i, 8, 0));
    else write_line(1, 8'h3C, port_cell(1, i, 8, 0));
    axi_wait(1, 20000);
    repeat (CmdDelay + 16) @(posedge clk);
    u_bound.settle_port(1);
    r     = u_bound.last_req[1];
    first = r.cas_nck / 4;
    if (r.act_nck >= 0 && r.act_nck / 4 < first) first = r.act_nck / 4;
    if (r.pre_nck >= 0 && r.pre_nck / 4 < first) first = r.pre_nck / 4;
    fall = up ? longint'(u_maint.lp_spans[span].fall) : -1;
    $display(
        "low power: %s from cycle %0d, low-power request falls in cycle %0d, first command in cycle %0d, latency %0d, bound %0d",
        class_name(u_bound.last_class[1]), r.start, fall, first, u_bound.last_latency[1],
        class_bound(cfg, 1, u_bound.last_class[1]));
    if (fall <= 0) continue;
    met++;
    note_term("low-power request fall after start, cycles", fall - longint'(r.start), 3);
    note_term("first command after start + V, cycles (T_pd)",
              first - (longint'(r.start) + EventGap), power_term(cfg, b));
    note_term("latency, cycles", u_bound.last_latency[1], class_bound(cfg, 1, u_bound.last_class[1]
              ));
  end
  lp_ack_hold = 0;
  print_terms("power-down exit with DFI low power");
  test_check(met >= 4, $sformatf("only %0d requests met the low-power handshake", met));
  check_max_latency();
endtask

// ===========================================================================
// bound_cas_wait_rd, bound_cas_wait_wr: the CAS wait term at its worst
// ===========================================================================
// Every port runs a stream of open lines, so each rank's requestors stay
// backlogged with reads and writes that hold each other by tWTR, tRTW and
// tCCD. Every hard request is a victim whose wait from its latest offer to
// its data start is compared with CL + 3 + C_x. The first trial is the
// placement of section 12.3: on ranks 1 to 3 the even port writes and the
// odd port reads in one bank group, so each read turn starts behind the
// rank's own write and keeps the turn for the write after it, and on rank 0
// port 0 writes in the bank group that port 1 reads (reads where port 1
// writes, for a write victim). Later trials change up to three lines or
// start delays of the best trial so far and keep the change when the worst
// wait of the test's type does not drop.

localparam int unsigned CasStreamLines = 12;

// Lines of one port in a trial, each a read or write to a bank group
typedef struct {
  logic [CasStreamLines-1:0]      write;
  logic [CasStreamLines-1:0][1:0] group;
  int unsigned                    delay;
} cas_stream_t;

typedef struct {
  bit          valid;
  longint      wait_nck;
  int unsigned port;
  bit          write;
  longint      offer;
  longint      data;
  int unsigned own;
  int unsigned others[NumRanks];
  bit          kept;
  bit          turnaround;
  bit          older_fits;
  bit          aligned;
  string       bursts;
} cas_victim_t;

function automatic cas_stream_t uniform_stream(bit write, int unsigned group, int unsigned delay);
  cas_stream_t s;
  s.write = write ? '1 : '0;
  for (int i = 0; i < CasStreamLines; i++) s.group[i] = 2'(group);
  s.delay = delay;
  return s;
endfunction

function automatic string stream_name(cas_stream_t s);
  string text;
  text = $sformatf("+%0d:", s.delay);
  for (int i = 0; i < CasStreamLines; i++) begin
    text = {text, $sformatf(" %s%0d", s.write[i] ? "W" : "R", s.group[i])};
  end
  return text;
endfunction

// A line is posted only once the one before it has started, because a port
// may pass a write with a read. The start pulse is polled rather than waited
// for with iff, because Verilator 5.052 then shares the port argument among
// the concurrent calls.
task automatic cas_stream(int unsigned port, cas_stream_t s);
  busy_ports++;
  repeat (s.delay) @(posedge clk);
  for (int unsigned i = 0; i < CasStreamLines; i++) begin
    addr_t line;
    line = port_cell(port, s.group[i] + 4 * (i % 2), i % 16, 0);
    @(negedge clk);
    if (s.write[i]) write_line(port, 8'h3F, line);
    else read_line(port, 8'h3F, line);
    do @(posedge clk); while (!trace_start[port]);
  end
  axi_wait(port, 20000);
  busy_ports--;
endtask

// Requestor spacing of section 11.2 with the bank group of the previous CAS
function automatic longint group_spacing(bit previous_write, bit write, bit same_group);
  timing_t t;
  t = active_cfg.timing;
  if (previous_write && !write) return t.cwl + 4 + (same_group ? t.wtr_l : t.wtr_s);
  return own_spacing(previous_write, write);
endfunction

// Wait of one open request from the latest cycle that can offer its CAS to
// its data start, and the bursts decided in between. An unknown bank group
// of the previous CAS counts as the same group, which gives the later offer.
function automatic cas_victim_t cas_victim(int unsigned port, hard_request_t r, int previous_group,
                                           int unsigned requestors);
  cas_victim_t v;
  timing_t     t;
  longint      offer;
  bit          last_write[NumRanks];
  int          last_group[NumRanks];
  int          previous;

  t = active_cfg.timing;
  v = '{default: 0, bursts: ""};
  if (!r.first_open || r.cas_nck < 0) return v;

  offer = 4 * (longint'(r.start) + EventGap);
  if (r.prev_nck >= 0) begin
    offer = max_nck(
        offer,
        cycle_nck(
            r.prev_nck + group_spacing(
                r.prev_write, r.cas_write, previous_group < 0 || previous_group == r.bank[3:2]))
    );
  end
  v.valid    = 1'b1;
  v.port     = port;
  v.write    = r.cas_write;
  v.offer    = offer;
  v.data     = r.cas_nck + (r.cas_write ? t.cwl : t.cl);
  v.wait_nck = v.data - offer;

  // Bursts ahead of the victim
  foreach (last_group[q]) last_group[q] = -1;
  previous = -1;
  foreach (u_bound.cas_log[i]) begin
    longint      at;
    int unsigned q;
    int          group;
    bit          write;
    at    = 4 * (longint'(u_bound.cas_log[i].cycle) - CmdDelay) + u_bound.cas_log[i].phase;
    q     = u_bound.cas_log[i].rank;
    group = u_bound.cas_log[i].bank[3:2];
    write = u_bound.cas_log[i].write;
    if (at >= offer && at < r.cas_nck) begin
      v.bursts = {
        v.bursts,
        $sformatf(
            " r%0d:%s:bg%0d@%0d", q, write ? "WR" : "RD", group, at + (write ? t.cwl : t.cl) - offer
        )
      };
      if (q == r.rank) begin
        v.own++;
        if (r.cas_write ? (!write || group == r.bank[3:2]) : (write && group == r.bank[3:2]))
          v.older_fits = 1'b1;
      end else begin
        v.others[q]++;
        if (previous == int'(q)) v.kept = 1'b1;
        if (!write && last_write[q] && last_group[q] == group) v.turnaround = 1'b1;
      end
      previous = q;
    end
    last_write[q] = write;
    last_group[q] = group;
  end

  v.aligned = v.own == requestors - 1 && v.kept && v.turnaround && v.older_fits;
  for (int q = 0; q < NumRanks; q++) begin
    if (q != r.rank && v.others[q] < requestors) v.aligned = 1'b0;
  end
  return v;
endfunction

task automatic test_cas_wait(bit write);
  /*verilator no_inline_task*/
  cfg_t         cfg;
  bound_terms_t b;
  cas_stream_t  best      [NumPorts];
  cas_stream_t  trial     [NumPorts];
  longint       best_wait;
  cas_victim_t  worst     [       2];
  cas_stream_t  worst_at  [       2] [NumPorts];
  int unsigned  aligned   [       2];
  int unsigned  trials;

  cfg = make_cfg("h4");
  start_watchdog(400000);
  bring_up(cfg);
  preload_all(1, 16);
  b = bound_terms(cfg, 0);

  // The read latency is learned before the trials
  for (int p = 0; p < NumPorts; p++) read_line(p, 8'h3F, port_cell(p, 0, 0, 0));
  axi_wait_all(20000);
  repeat (CmdDelay + 16) @(posedge clk);
  u_bound.settle();

  // Placement of section 12.3
  for (int q = 1; q < NumRanks; q++) begin
    trial[2*q]   = uniform_stream(1'b1, q, 2 * q);
    trial[2*q+1] = uniform_stream(1'b0, q, 2 * q + 1);
  end
  trial[0]  = uniform_stream(!write, 0, 8);
  trial[1]  = uniform_stream(write, 0, 8);
  best      = trial;
  best_wait = -1;
  aligned   = '{0, 0};
  worst     = '{'{default: 0, bursts: ""}, '{default: 0, bursts: ""}};
  trials    = 128;

  for (int unsigned i = 0; i < trials; i++) begin
    longint      trial_wait;
    longint      first;
    int          previous_group[NumPorts];
    cas_victim_t trial_worst   [       2];

    if (i > 0) begin
      trial = best;
      for (int n = $urandom_range(1, 3); n > 0; n--) begin
        int unsigned p;
        int unsigned change;
        p      = $urandom_range(NumPorts - 1);
        change = $urandom_range(2);
        case (change)
          0:       trial[p].write[$urandom_range(CasStreamLines-1)] ^= 1'b1;
          1:       trial[p].group[$urandom_range(CasStreamLines-1)] = 2'($urandom_range(3));
          default: trial[p].delay = $urandom_range(15);
        endcase
      end
    end

    u_bound.cas_log.delete();
    u_bound.closed_log.delete();
    u_bound.log_cas = 1'b1;
    first           = now_cycle;
    for (int p = 0; p < NumPorts; p++) begin
      fork
        automatic int unsigned port = p;
        cas_stream(port, trial[port]);
      join_none
    end
    #0;
    wait (busy_ports == 0);
    repeat (CmdDelay + 16) @(posedge clk);
    u_bound.settle();
    u_bound.log_cas = 1'b0;

    // Every closed request is a victim
    trial_wait      = -1;
    trial_worst     = '{'{default: 0, bursts: ""}, '{default: 0, bursts: ""}};
    foreach (previous_group[p]) previous_group[p] = -1;
    foreach (u_bound.closed_log[k]) begin
      cas_victim_t v;
      int unsigned p;
      p                 = u_bound.closed_log[k].port;
      v                 = cas_victim(p, u_bound.closed_log[k].req, previous_group[p], b.requestors);
      previous_group[p] = u_bound.closed_log[k].req.bank[3:2];
      if (!v.valid || u_bound.closed_log[k].req.start < first) continue;
      note_term("own-rank bursts in the CAS wait (FCFS)", v.own, b.requestors - 1);
      if (v.aligned) aligned[v.write]++;
      if (!trial_worst[v.write].valid || v.wait_nck > trial_worst[v.write].wait_nck)
        trial_worst[v.write] = v;
    end

    for (int k = 0; k < 2; k++) begin
      if (!trial_worst[k].valid) continue;
      if (!worst[k].valid || trial_worst[k].wait_nck > worst[k].wait_nck) begin
        worst[k]    = trial_worst[k];
        worst_at[k] = trial;
      end
    end
    if (trial_worst[write].valid) trial_wait = trial_worst[write].wait_nck;
    $display("cas wait: trial %0d: worst read %0d nCK, worst write %0d nCK%s", i,
             trial_worst[0].valid ? trial_worst[0].wait_nck : -1,
             trial_worst[1].valid ? trial_worst[1].wait_nck : -1,
             (trial_wait >= best_wait) ? ", kept" : "");
    if (i == 0 && trial_worst[write].valid) begin
      $display("  worst %s of the placement: port %0d, bursts:%s", write ? "write" : "read",
               trial_worst[write].port, trial_worst[write].bursts);
    end
    if (trial_wait >= best_wait) begin
      best      = trial;
      best_wait = trial_wait;
    end
  end

  // Worst victims, their bursts and the streams that built them
  for (int k = 0; k < 2; k++) begin
    if (!worst[k].valid) continue;
    $display("");
    $display(
        "cas wait: worst %s: port %0d, offered at nCK %0d, data at %0d, %0d nCK, %0d own-rank bursts, aligned %0b",
        k ? "write" : "read", worst[k].port, worst[k].offer, worst[k].data, worst[k].wait_nck,
        worst[k].own, worst[k].aligned);
    $display("  bursts (rank:type:group@data start after the offer):%s", worst[k].bursts);
    for (int p = 0; p < NumPorts; p++) $display("  port %0d %s", p, stream_name(worst_at[k][p]));
  end

  note_term("C_rd: read CAS wait after CL + 3, nCK", worst[0].wait_nck - (cfg.timing.cl + 3),
            b.c_rd);
  note_term("C_wr: write CAS wait after CL + 3, nCK", worst[1].wait_nck - (cfg.timing.cl + 3),
            b.c_wr);
  note_term("read CAS wait, offer to data start, nCK", worst[0].wait_nck,
            cfg.timing.cl + 3 + b.c_rd);
  note_term("write CAS wait, offer to data start, nCK", worst[1].wait_nck,
            cfg.timing.cl + 3 + b.c_wr);
  print_terms(write ? "write CAS wait" : "read CAS wait");
  $display("cas wait: %0d read and %0d write victims in the placement of section 12.3", aligned[0],
           aligned[1]);

  // Reach: a victim of the test's type waited behind the older requestor of
  // its rank, with a kept second CAS, a write-to-read turnaround and M
  // bursts of every other rank ahead of it
  test_check(worst[0].valid && worst[1].valid, "no open read or write was measured");
  test_check(aligned[write] > 0, $sformatf(
             "no %s waited in the placement of section 12.3", write ? "write" : "read"));
  check_max_latency();
endtask
