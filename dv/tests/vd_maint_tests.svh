// =============================================================================
// vd_maint_tests.svh : refresh, power, update slot and init tests
// =============================================================================

// ===========================================================================
// Shared set-up
// ===========================================================================
// Refresh on with a short window, so several frames fit in one run. The
// window must hold both slots, and the complete bound must stay within
// 8 W - max(U, T_slot) for the maintenance terms to hold, which is checked
// before the run.
function automatic cfg_t maint_cfg(string map, int unsigned window, bit zq, int unsigned upd_slot);
  cfg_t cfg;
  cfg                     = make_cfg(map);
  cfg.timing.refi         = 16'(32 * window);
  cfg.refresh.ref_en      = 1'b1;
  cfg.refresh.zq_en       = zq;
  cfg.refresh.zq_interval = 8'd2;
  cfg.refresh.upd_slot    = 10'(upd_slot);
  return cfg;
endfunction

function automatic void check_frame_condition(cfg_t cfg);
  int worst;
  int limit;
  bit ok;
  ok = frame_condition(cfg, worst, limit);
  $display("frame: W %0d cycles, U %0d, largest complete bound %0d, limit %0d", frame_window(cfg),
           update_slot_len(cfg), worst, limit);
  for (int r = 0; r < NumRanks; r++) begin
    test_check(refresh_slot_len(cfg, r) < frame_window(cfg) || !cfg.refresh.ref_en, $sformatf(
               "refresh slot of rank %0d does not fit the window", r));
  end
  test_check(ok, "the configuration breaks the frame condition of the bound");
endfunction

task automatic wait_until(longint unsigned cycle);
  while (now_cycle < cycle) @(posedge clk);
endtask

// Start of the next window n of the frame after a cycle, from the origins
// that fit the DFI so far
function automatic longint next_window(int unsigned n, longint unsigned after,
                                       output longint spread);
  longint lo;
  longint hi;
  int     best;
  longint best_origin;
  longint frame;
  longint w;
  u_maint.feasible_origins(longint'(now_cycle), lo, hi, best, best_origin);
  if (lo < 0) begin
    test_fail("no frame origin fits the DFI so far");
    lo = best_origin;
    hi = best_origin;
  end
  spread = hi - lo;
  frame  = 8 * frame_window(active_cfg);
  w      = (lo + hi) / 2 + n * frame_window(active_cfg);
  while (w <= longint'(after)) w += frame;
  return w;
endfunction

// Random traffic on the given hard ports until stop is set
bit traffic_stop;

task automatic background_traffic(int unsigned port, int unsigned rows, int unsigned cols);
  /*verilator no_inline_task*/
  busy_ports++;
  while (!traffic_stop) begin
    for (int unsigned i = 0; i < 8 && !traffic_stop; i++) begin
      random_burst(port, $urandom_range(1), rows, 0, cols);
      if ($urandom_range(3) == 0) repeat ($urandom_range(20)) @(posedge clk);
    end
    axi_wait(port, 100000);
  end
  busy_ports--;
endtask

task automatic start_background(logic [NumPorts-1:0] ports, int unsigned rows, int unsigned cols);
  traffic_stop = 1'b0;
  for (int p = 0; p < NumPorts; p++) begin
    if (ports[p]) begin
      fork
        automatic int unsigned port = p;
        background_traffic(port, rows, cols);
      join_none
    end
  end
  #0;
endtask

task automatic stop_background();
  traffic_stop = 1'b1;
  wait (busy_ports == 0);
endtask

// Cycles from posting a line at a negative edge to its start, on an idle
// port. A write takes longer, because its data must arrive first.
task automatic start_delay(int unsigned port, bit write, addr_t line, output int unsigned cycles);
  longint unsigned posted;
  @(negedge clk);
  posted = now_cycle;
  if (write) write_line(port, 8'h0E, line);
  else read_line(port, 8'h0E, line);
  @(posedge clk iff trace_start[port]);
  cycles = int'(now_cycle - posted);
  axi_wait(port, 20000);
endtask

// ===========================================================================
// refresh_hard: refresh slots under hard traffic, close request at a slot
// ===========================================================================
task automatic test_refresh_hard(string map);
  /*verilator no_inline_task*/
  cfg_t                       cfg;
  int unsigned                delay  [2];
  int unsigned                offsets[$];
  int unsigned                hits;
  int unsigned                slot0;
  logic        [NumPorts-1:0] others;

  cfg = maint_cfg(map, 208, 1'b1, 32);
  start_watchdog(120000);
  check_frame_condition(cfg);
  bring_up(cfg);
  preload_all(1, 8);
  slot0  = refresh_slot_len(cfg, 0);

  // Port 0 is kept for the timed requests, the other hard ports stay busy
  others = '0;
  for (int p = 1; p < NumPorts; p++) others[p] = cfg.port[p].enable && cfg.port[p].hard;
  start_background(others, 1, 8);
  start_delay(0, 1'b0, port_cell(0, 0, 0, 0), delay[0]);
  start_delay(0, 1'b1, port_cell(0, 0, 1, 0), delay[1]);
  $display("refresh_hard: a read starts %0d and a write %0d cycles after it is posted", delay[0],
           delay[1]);

  // Let two slots of rank 0 pass so the frame origin is known
  wait_until(now_cycle + 2 * 8 * frame_window(cfg));

  // Close requests that start a few cycles before the slot of rank 0, so
  // its PREA closes the row the request has just opened or is opening
  offsets = '{1, 3, 5, 8, 12, 20};
  hits    = 0;
  foreach (offsets[i]) begin
    longint          w;
    longint          spread;
    longint unsigned post_at;
    bit              write;

    // Writes go to new rows, reads to a row written two requests before
    write   = (i % 2 == 0);
    w       = next_window(0, now_cycle + offsets[i] + delay[write] + 8, spread);
    post_at = longint'(w) - offsets[i] - delay[write];
    wait_until(post_at);
    @(negedge clk);
    if (write) write_line(0, 8'h21, port_cell(0, 0, 0, 10 + i));
    else read_line(0, 8'h22, port_cell(0, 0, 0, (i < 3) ? 0 : 10 + i - 3));
    axi_wait(0, 20000);
    repeat (CmdDelay + 16) @(posedge clk);
    u_bound.settle_port(0);
    $display(
        "refresh_hard: window from cycle %0d (+-%0d), %s from cycle %0d, latency %0d, bound %0d",
        w, spread, class_name(u_bound.last_class[0]), u_bound.last_start[0],
        u_bound.last_latency[0], class_bound(active_cfg, 0, u_bound.last_class[0]));
    if (u_bound.last_class[0] inside {BndCloseRd, BndCloseWr}
        && longint'(u_bound.last_start[0]) <= w
        && longint'(u_bound.last_end[0]) > w + slot0) begin
      hits++;
    end
  end
  test_check(hits > 0, "no close request was caught by the refresh slot of its rank");
  $display("refresh_hard: %0d of %0d close requests were held by the slot", hits, offsets.size());

  stop_background();
  check_max_latency();
endtask

// ===========================================================================
// commit_slot_len: commits that change the slot length just before a window
// ===========================================================================
// ZQ_EN is set and cleared by turns with ZQ_INTERVAL 1, which lengthens and
// shortens the refresh slot of every rank by tZQCS + W_pa. Each commit is
// written so that, at its measured length, it would end at a swept distance
// around the window of hard rank 0. The slot lengths follow a commit seven
// cycles late, so the commit may end only once no slot starts within that
// time. Every slot of rank 0 that begins after the commit must then hold the
// rank for the new length, carry a ZQCS exactly when the new set has ZQ_EN,
// and hand the rank back at its end. A slot that the commit overlaps holds
// the rank for the long length whenever it carries a ZQCS. The DRAM model
// checks tZQCS and tRFC throughout.
task automatic commit_written_at(cfg_t cfg, longint start);
  /*verilator no_inline_task*/
  reg_write_t now_list[$];
  reg_write_t new_list[$];
  cfg_writes(active_cfg, now_list);
  cfg_writes(cfg, new_list);
  foreach (new_list[i]) begin
    if (new_list[i].data != now_list[i].data) reg_write(new_list[i].addr, new_list[i].data);
  end
  wait_until(start);
  commit_expect(cfg, CommitOk);
endtask

// Checks of one slot of rank 0 against a set; returns whether normal
// traffic of the rank followed the slot within a few cycles
function automatic bit check_slot_of(cfg_t cfg, longint w, string what);
  int     len;
  int     zqs;
  longint lo;
  longint hi;
  len = refresh_slot_len(cfg, 0);
  lo  = w + 4;
  hi  = w + len + 3;
  zqs = u_maint.count_in(0, CmdZqcs, lo, hi);
  test_check(u_maint.count_in(0, CmdRef, lo, hi) == 1, $sformatf(
             "%s: slot of cycles %0d to %0d holds %0d REF",
             what,
             lo,
             hi,
             u_maint.count_in(
                 0, CmdRef, lo, hi
             )
             ));
  test_check(zqs == (cfg.refresh.zq_en ? 1 : 0), $sformatf(
             "%s: slot of cycles %0d to %0d holds %0d ZQCS with ZQ_EN %0b",
             what,
             lo,
             hi,
             zqs,
             cfg.refresh.zq_en
             ));
  test_check(u_maint.normal_in(0, lo, hi) == 0, $sformatf(
             "%s: slot of %0d cycles from cycle %0d holds normal commands:%s",
             what,
             len,
             lo,
             u_maint.commands_in(
                 0, lo, hi
             )
             ));
  return u_maint.normal_in(0, hi + 1, hi + 40) != 0;
endfunction

task automatic test_commit_slot_len();
  /*verilator no_inline_task*/
  cfg_t                       cfg         [2];
  logic        [NumPorts-1:0] ports;
  int                         len         [2];
  longint                     lead;
  longint                     spread;
  longint                     first;
  longint                     frame;
  int unsigned                after;
  int unsigned                overlapped;
  int unsigned                handed_back;

  cfg[0]                     = maint_cfg("h3s1", 208, 1'b0, 32);
  cfg[0].refresh.zq_interval = 8'd1;
  cfg[1]                     = cfg[0];
  cfg[1].refresh.zq_en       = 1'b1;
  start_watchdog(400000);
  check_frame_condition(cfg[1]);
  len[0] = refresh_slot_len(cfg[0], 0);
  len[1] = refresh_slot_len(cfg[1], 0);
  frame  = 8 * frame_window(cfg[0]);
  $display("commit_slot_len: slot of rank 0 %0d cycles without ZQ_EN, %0d with it", len[0], len[1]);
  test_check(len[1] > len[0] + 8, "ZQ_EN does not lengthen the slot");

  bring_up(cfg[0]);
  preload_all(1, 8);
  ports = '0;
  for (int p = 0; p < NumPorts; p++) ports[p] = cfg[0].port[p].enable && cfg[0].port[p].hard;
  start_background(ports, 1, 8);
  wait_until(now_cycle + 2 * frame);

  // Length of a commit that changes nothing, written after the update slot
  // of window 1, which no refresh slot follows. The frame origin is taken
  // once, before the first change of the slot length.
  begin
    longint w;
    w     = next_window(1, now_cycle + 100, spread);
    first = w - frame_window(cfg[0]);
    commit_written_at(cfg[0], w + update_slot_len(cfg[0]) + 8);
    lead = longint'(commit_hi) - longint'(commit_lo);
    $display("commit_slot_len: a commit takes %0d cycles under traffic, frame from cycle %0d",
             lead, first);
  end

  after       = 0;
  overlapped  = 0;
  handed_back = 0;
  for (int k = 0; k < 12; k++) begin
    cfg_t   next;
    longint w;
    next = cfg[(k+1)%2];
    w    = first;
    while (w <= longint'(now_cycle) + lead + 40) w += frame;
    commit_written_at(next, w - lead + k - 6);
    $display("commit_slot_len: ZQ_EN %0b, window %0d (+-%0d), commit %0d to %0d",
             next.refresh.zq_en, w, spread, commit_lo, commit_hi);

    // The slot of the window, and the next two of rank 0
    for (int f = 0; f < 3; f++) begin
      longint ww;
      ww = w + f * frame;
      wait_until(ww + len[1] + 48);
      if (ww > longint'(commit_hi)) begin
        after++;
        if (check_slot_of(next, ww, $sformatf("commit %0d, window %0d", k, ww))) handed_back++;
      end else if (u_maint.count_in(0, CmdZqcs, ww + 4, ww + len[1] + 3) != 0) begin
        overlapped++;
        test_check(u_maint.normal_in(0, ww + 4, ww + len[1] + 3) == 0, $sformatf(
                   "commit %0d: slot of window %0d carries a ZQCS and holds normal commands:%s",
                   k,
                   ww,
                   u_maint.commands_in(
                       0, ww + 4, ww + len[1] + 3
                   )
                   ));
      end
    end
  end
  $display("commit_slot_len: %0d slots after a commit checked, %0d handed the rank back at once",
           after, handed_back);
  $display("commit_slot_len: %0d slots with a ZQCS overlapped a commit", overlapped);
  test_check(after >= 24, $sformatf("only %0d slots after a commit checked", after));
  test_check(handed_back > 0, "no slot handed rank 0 back to its traffic at its end");

  stop_background();
  check_max_latency();
endtask

// ===========================================================================
// commit_window_len: commits that change a nonzero window under traffic
// ===========================================================================
// W alternates between two lengths, each commit written at a different
// distance into the frame. The window that holds the commit's copy takes the
// new length, its end is held until seven cycles after the copy, and the
// frame runs on from there. The maintenance monitor must find an origin for
// the frame after every change, and every hard rank keeps its refresh slots.
task automatic test_commit_window_len();
  /*verilator no_inline_task*/
  cfg_t                  cfg   [2];
  logic   [NumPorts-1:0] ports;
  longint                frame;

  cfg[0] = maint_cfg("h3s1", 240, 1'b0, 32);
  cfg[1] = maint_cfg("h3s1", 290, 1'b0, 32);
  start_watchdog(400000);
  check_frame_condition(cfg[0]);
  check_frame_condition(cfg[1]);

  bring_up(cfg[0]);
  preload_all(1, 8);
  ports = '0;
  for (int p = 0; p < NumPorts; p++) ports[p] = cfg[0].port[p].enable && cfg[0].port[p].hard;
  start_background(ports, 1, 8);
  frame = 8 * frame_window(cfg[0]);
  wait_until(now_cycle + 2 * frame);

  for (int k = 0; k < 6; k++) begin
    cfg_t        next;
    int unsigned refs        [NumRanks];
    longint      lo;
    longint      hi;
    int          best;
    longint      best_origin;
    next = cfg[(k+1)%2];
    commit_written_at(next, now_cycle + 40 + 211 * k);
    $display("commit_window_len: W %0d from a commit in cycles %0d to %0d", frame_window(next),
             commit_lo, commit_hi);
    for (int r = 0; r < NumRanks; r++) refs[r] = u_maint.commands(r, CmdRef);
    wait_until(now_cycle + 3 * 8 * frame_window(next));

    u_maint.feasible_origins(longint'(now_cycle), lo, hi, best, best_origin);
    test_check(lo >= 0, $sformatf(
               "commit %0d: no frame origin fits the window of %0d cycles, the best has %0d violations",
               k,
               frame_window(
                   next
               ),
               best
               ));
    for (int r = 0; r < NumRanks; r++) begin
      if (!next.rank_hard[r]) continue;
      test_check(u_maint.commands(r, CmdRef) >= refs[r] + 2, $sformatf(
                 "commit %0d: rank %0d took %0d REF in three frames",
                 k,
                 r,
                 u_maint.commands(
                     r, CmdRef
                 ) - refs[r]
                 ));
    end
  end

  stop_background();
  check_max_latency();
endtask

// ===========================================================================
// refresh_random: hard_random with refresh and the update slot on
// ===========================================================================
task automatic test_refresh_random();
  /*verilator no_inline_task*/
  cfg_t cfg;
  cfg = maint_cfg("h4", 208, 1'b1, 32);
  start_watchdog(400000);
  check_frame_condition(cfg);
  bring_up(cfg);
  preload_all(2, 9);
  random_knobs(30);
  traffic_all(200, 2, 8);
  check_max_latency();
  check_counters();
endtask

// ===========================================================================
// pd_exit_cas: power-down entry and exit on a hard rank
// ===========================================================================
// BOUND is the rank's largest bound without the power-down term and BUDGET
// adds exactly that term, so the commit passes with no slack.
function automatic void set_pd_budget(ref cfg_t cfg);
  for (int r = 0; r < NumRanks; r++) begin
    int unsigned largest;
    int unsigned exit_term;
    if (!cfg.rank_hard[r] || !cfg.pwr.pd_en[r]) continue;
    exit_term = power_term(cfg, bound_terms(cfg, r));
    largest   = 0;
    for (int p = 0; p < NumPorts; p++) begin
      if (!cfg.port[p].enable || !cfg.port[p].hard || cfg.port[p].rank != r) continue;
      for (int k = 0; k < NumBoundClasses; k++) begin
        if (class_bound(cfg, p, bound_class_e'(k)) - exit_term > largest) begin
          largest = class_bound(cfg, p, bound_class_e'(k)) - exit_term;
        end
      end
    end
    cfg.pwr.hard_bound[r]  = 16'(largest);
    cfg.pwr.hard_budget[r] = 16'(largest + exit_term);
  end
endfunction

// Only the registers that differ from the active configuration are written,
// to keep the commit short
task automatic recommit(cfg_t cfg);
  reg_write_t now_list[$];
  reg_write_t new_list[$];
  test_check(expected_commit(cfg) == CommitOk, "the model refuses the configuration");
  cfg_writes(active_cfg, now_list);
  cfg_writes(cfg, new_list);
  foreach (new_list[i]) begin
    if (new_list[i].data != now_list[i].data) reg_write(new_list[i].addr, new_list[i].data);
  end
  commit_expect(cfg, CommitOk);
endtask

// Wait for a power-down entry of a rank after a cycle, or give up
task automatic wait_pde(int unsigned rank, longint after, int unsigned max_cycles,
                        output longint at);
  for (int unsigned i = 0; i < max_cycles; i++) begin
    at = u_maint.last_of(rank, CmdPde);
    if (at > after) return;
    @(posedge clk);
  end
  at = -1;
endtask

task automatic test_pd_exit_cas();
  /*verilator no_inline_task*/
  cfg_t        cfg;
  int unsigned delay       [2];
  longint      gap;
  int          relation    [int];
  bit          after_entry;
  bit          lp_case;

  cfg             = make_cfg("h3s1");
  cfg.pwr.pd_en   = 4'b0001;
  cfg.pwr.pd_idle = 16'd0;
  set_pd_budget(cfg);
  start_watchdog(120000);
  test_check(expected_commit(cfg) == CommitOk, "the model refuses the power-down budget");
  bring_up(cfg);
  preload_all(1, 8);

  // Entry right after a read and after a write, with the shortest idle
  // timer. The device model checks tRDPDEN and tWRPDEN.
  for (int i = 0; i < 6; i++) begin
    bit     write;
    longint cas;
    longint pde;
    write = (i % 2 == 1);
    if (write) write_line(0, 8'h31, port_cell(0, i, 2, 0));
    else read_line(0, 8'h32, port_cell(0, i, 1, 0));
    axi_wait(0, 20000);
    cas = u_maint.last_of(0, write ? CmdWr : CmdRd);
    wait_pde(0, cas, 200, pde);
    test_check(pde > cas, $sformatf(
               "no power-down entry after the %s in cycle %0d", write ? "write" : "read", cas));
    $display("pd_exit_cas: PDE %0d cycles after a %s (tRDPDEN %0d nCK, tWRPDEN %0d nCK)",
             pde - cas, write ? "write" : "read", cfg.timing.rdpden, cfg.timing.wrpden);
  end

  // A longer idle timer makes the entry predictable, so requests can be
  // placed around it while ranks 1 and 2 carry traffic
  cfg.pwr.pd_idle = 16'd64;
  recommit(cfg);
  start_background(8'b0011_1100, 1, 8);
  start_delay(0, 1'b0, port_cell(0, 0, 3, 0), delay[0]);
  start_delay(0, 1'b1, port_cell(0, 1, 3, 0), delay[1]);
  begin
    longint last;
    longint pde;
    read_line(0, 8'h33, port_cell(0, 2, 3, 0));
    axi_wait(0, 20000);
    last = u_maint.last_normal_of(0);
    wait_pde(0, last, 400, pde);
    gap = pde - last;
    test_check(pde > last && gap >= 64 + 4, $sformatf("PDE %0d cycles after the last command", gap
               ));
  end
  $display(
      "pd_exit_cas: PDE %0d cycles after the last command, starts after %0d (read) and %0d (write) cycles",
      gap, delay[0], delay[1]);

  for (int k = -2; k <= 6; k++) begin
    for (int kind = 0; kind < 2; kind++) begin
      longint          last;
      longint          start;
      longint          pde;
      longint unsigned post_at;
      read_line(0, 8'h34, port_cell(0, 3, 3, 0));
      axi_wait(0, 20000);
      last    = u_maint.last_normal_of(0);
      start   = last + gap - longint'(CmdDelay) + longint'(k);
      post_at = start - longint'(delay[kind]);
      test_check(post_at > now_cycle,
                 "the power-down entry came before the request could be placed");
      wait_until(post_at);
      @(negedge clk);
      if (kind == 1) write_line(0, 8'h35, port_cell(0, 4 + k % 2, 4, 0));
      else read_line(0, 8'h36, port_cell(0, 3, 3, 0));
      axi_wait(0, 20000);
      repeat (CmdDelay + 16) @(posedge clk);
      u_bound.settle_port(0);
      pde = u_maint.first_after(0, CmdPde, last);
      if (pde > 0) relation[int'(u_bound.last_start[0])-int'(pde)+int'(CmdDelay)]++;
      $display("pd_exit_cas: %s from cycle %0d, PDE decided in cycle %0d, latency %0d, bound %0d",
               class_name(u_bound.last_class[0]), u_bound.last_start[0],
               pde > 0 ? pde - longint'(CmdDelay) : -1, u_bound.last_latency[0], class_bound(
               active_cfg, 0, u_bound.last_class[0]));
    end
  end
  after_entry = relation.exists(1);
  foreach (relation[d])
    $display("pd_exit_cas: %0d requests started %0d cycles after the PDE decision", relation[d], d);
  test_check(after_entry, "no request started in the cycle after a power-down entry");
  stop_background();

  // DFI low power: every rank in power-down, then a request on rank 0
  cfg.pwr.pd_en            = 4'b1111;
  cfg.pwr.pd_idle          = 16'd16;
  cfg.pwr.lp_en            = 1'b1;
  cfg.pwr.lp_wakeup        = 4'h5;
  cfg.pwr.lp_wakeup_cycles = 8'd4;
  set_pd_budget(cfg);
  recommit(cfg);
  lp_case = 1'b0;
  for (int i = 0; i < 4; i++) begin
    int unsigned spans;
    spans = u_maint.lp_spans.size();
    for (
        int unsigned n = 0;
        n < 2000 && !(dfi_out.lp_ctrl_req && u_maint.lp_spans.size() > spans);
        n++
    ) begin
      @(posedge clk);
    end
    test_check(dfi_out.lp_ctrl_req, "no DFI low-power request with every rank in power-down");
    repeat (3 * i) @(posedge clk);
    @(negedge clk);
    lp_case = lp_case || dfi_out.lp_ctrl_req;
    if (i % 2 == 0) read_line(0, 8'h37, port_cell(0, i, 5, 0));
    else write_line(0, 8'h38, port_cell(0, i, 5, 0));
    axi_wait(0, 20000);
    repeat (CmdDelay + 16) @(posedge clk);
    u_bound.settle_port(0);
    $display("pd_exit_cas: after low power, %s latency %0d, bound %0d", class_name(
             u_bound.last_class[0]), u_bound.last_latency[0], class_bound(active_cfg, 0,
                                                                          u_bound.last_class[0]));
  end
  test_check(lp_case, "no request arrived during the DFI low-power handshake");

  // Clearing PD_EN wakes a rank in power-down and keeps it up
  repeat (200) @(posedge clk);
  test_check(!u_phy.g_rank[3].u_dram.cke_high(), "rank 3 not in power-down while idle");
  cfg.pwr.pd_en = 4'b0000;
  set_pd_budget(cfg);
  recommit(cfg);
  repeat (100) @(posedge clk);
  test_check(u_maint.first_after(3, CmdPdx, longint'(commit_lo)
             ) >= 0 && u_phy.g_rank[3].u_dram.cke_high(),
             "rank 3 stayed in power-down after PD_EN was cleared");
  check_max_latency();
endtask

// ===========================================================================
// self_refresh: the soft rank on SR_REQ and on SR_IDLE
// ===========================================================================
// Wait up to max_cycles for a command of a rank after a cycle
task automatic wait_command(int unsigned rank, cmd_e kind, longint after, int unsigned max_cycles,
                            output longint at);
  for (int unsigned i = 0; i <= max_cycles; i++) begin
    at = u_maint.first_after(rank, kind, after);
    if (at >= 0) return;
    @(posedge clk);
  end
endtask

task automatic test_self_refresh();
  /*verilator no_inline_task*/
  cfg_t        cfg;
  int unsigned frame;
  longint      sre;
  longint      srx;
  int unsigned refs;

  cfg   = maint_cfg("h3s1", 208, 1'b1, 0);
  frame = 8 * frame_window(cfg);
  start_watchdog(100000);
  check_frame_condition(cfg);
  bring_up(cfg);
  preload_all(1, 8);
  start_background(8'b0011_1111, 1, 8);
  wait_until(now_cycle + frame);

  // SR_REQ: entry, no command in self-refresh, exit when it clears
  cfg.pwr.sr_req[3] = 1'b1;
  recommit(cfg);
  wait_command(3, CmdSre, longint'(commit_lo), 2 * frame_window(cfg), sre);
  if (!SelfRefresh) begin
    wait_until(now_cycle + 2 * frame);
    test_check(u_maint.commands(3, CmdSre) == 0, "self-refresh entry in a build without it");
    test_check(u_phy.g_rank[3].u_dram.cke_high(),
               "rank 3 left with cke low in a build without self-refresh");
    cfg.pwr.sr_req[3] = 1'b0;
    cfg.pwr.sr_en[3]  = 1'b1;
    cfg.pwr.sr_idle   = 20'd100;
    recommit(cfg);
    wait_until(now_cycle + 2 * frame);
    test_check(u_maint.commands(3, CmdSre) == 0,
               "self-refresh entry on SR_IDLE in a build without it");
    test_check(u_phy.g_rank[3].u_dram.cke_high(),
               "rank 3 left with cke low in a build without self-refresh");
    stop_background();
    check_max_latency();
    return;
  end
  test_check(sre >= 0, "no SRE on rank 3 after SR_REQ was set");
  $display("self_refresh: SRE of rank 3 in cycle %0d, commit in cycles %0d to %0d", sre, commit_lo,
           commit_hi);
  refs = u_maint.commands(3, CmdRef);
  wait_until(now_cycle + 3 * frame);
  test_check(u_phy.g_rank[3].u_dram.in_self_refresh(), "rank 3 left self-refresh with SR_REQ set");
  test_check(u_maint.commands(3, CmdSrx) == 0, "SRX of rank 3 with SR_REQ set");
  test_check(u_maint.commands(3, CmdRef) == refs, "REF on the DFI for rank 3 in self-refresh");

  cfg.pwr.sr_req[3] = 1'b0;
  recommit(cfg);
  wait_command(3, CmdSrx, sre, 64, srx);
  test_check(srx >= 0, "no SRX of rank 3 after SR_REQ was cleared");
  $display("self_refresh: SRX of rank 3 in cycle %0d, commit in cycles %0d to %0d", srx, commit_lo,
           commit_hi);

  // Entry again at once: DDR4 needs a REF between the exit and the entry.
  // The rank takes no slot for that REF while tXSDLL runs, and a rank that
  // ran eight refreshes ahead waits for its own window.
  cfg.pwr.sr_req[3] = 1'b1;
  recommit(cfg);
  wait_command(3, CmdSre, srx, (cfg.timing.xsdll + 3) / 4 + 1 + frame + 2 * frame_window(cfg), sre);
  test_check(sre >= 0, "no second SRE of rank 3");
  test_check(u_maint.first_after(3, CmdRef, srx) >= 0 && u_maint.first_after(3, CmdRef, srx) < sre,
             "no REF of rank 3 between its self-refresh exit and the next entry");
  $display("self_refresh: second SRE of rank 3 in cycle %0d, REF in cycle %0d", sre,
           u_maint.first_after(3, CmdRef, srx));
  cfg.pwr.sr_req[3] = 1'b0;
  recommit(cfg);
  wait_command(3, CmdSrx, sre, 64, srx);
  test_check(srx >= 0, "no SRX of rank 3 after SR_REQ was cleared again");

  // SR_EN: entry after SR_IDLE idle cycles, exit when it clears
  wait_until(now_cycle + frame);
  cfg.pwr.sr_en[3] = 1'b1;
  cfg.pwr.sr_idle  = 20'd100;
  recommit(cfg);
  wait_command(3, CmdSre, srx, cfg.pwr.sr_idle + 2 * frame_window(cfg), sre);
  test_check(sre >= 0, "no SRE of rank 3 with SR_EN set");
  $display("self_refresh: SRE of rank 3 in cycle %0d on SR_IDLE, commit in cycles %0d to %0d", sre,
           commit_lo, commit_hi);
  wait_until(now_cycle + frame);
  test_check(u_maint.first_after(3, CmdSrx, sre) < 0, "SRX of rank 3 with SR_EN set");
  cfg.pwr.sr_en[3] = 1'b0;
  recommit(cfg);
  wait_command(3, CmdSrx, sre, 64, srx);
  test_check(srx >= 0, "no SRX of rank 3 after SR_EN was cleared");
  wait_until(now_cycle + frame);

  stop_background();
  check_max_latency();
endtask

// ===========================================================================
// update_slot: PHY update and PHY master requests under hard traffic
// ===========================================================================
// One request through the PHY model, which must be acknowledged within two
// frames. The grants are checked by the maintenance monitor.
task automatic phy_request(bit master, logic [NumRanks-1:0] ranks, bit self_refresh,
                           int unsigned hold, output longint rise);
  bit              done;
  int unsigned     grants;
  longint unsigned limit;

  grants = u_maint.grants.size();
  done   = 1'b0;
  limit  = now_cycle + 2 * 8 * frame_window(active_cfg) + hold + 64;
  fork
    begin
      if (master) u_phy.request_phy_master(ranks, self_refresh, 2'd0, hold);
      else u_phy.request_phy_update(2'd0, hold);
      done = 1'b1;
    end
  join_none
  while (!done && now_cycle < limit) @(posedge clk);
  test_check(done, $sformatf(
             "PHY %s request not served within two frames", master ? "master" : "update"));
  rise = -1;
  for (int i = grants; i < u_maint.grants.size(); i++) begin
    if (u_maint.grants[i].kind == (master ? 2 : 1)) rise = longint'(u_maint.grants[i].rise);
  end
  $display("%s: PHY %s%s acknowledged in cycle %0d", test_name, master ? "master" : "update",
           master ? (self_refresh ? " with self-refresh" : " with PREA") : "", rise);
endtask

// With power set, every rank may also power down and the slots must end the
// DFI low-power handshake and wait for the PHY to wake up (pd_slot). BUILD=min runs with REF_EN clear,
// because the update slot opens whatever REF_EN says.
task automatic test_update_slot(bit power);
  /*verilator no_inline_task*/
  cfg_t        cfg;
  int unsigned frame;
  longint      rise_update;
  longint      rise_master;
  longint      sre;

  // With power, the window leaves room after the refresh slot of rank 0 for
  // every rank to power down before the update slot
  cfg                = maint_cfg("h3s1", power ? 512 : 256, 1'b1, 256);
  cfg.refresh.ref_en = SelfRefresh;
  if (power) begin
    cfg.pwr.pd_en            = 4'b1111;
    cfg.pwr.pd_idle          = 16'd64;
    cfg.pwr.lp_en            = 1'b1;
    cfg.pwr.lp_wakeup        = 4'h9;
    cfg.pwr.lp_wakeup_cycles = 8'd30;
    set_pd_budget(cfg);
  end
  frame = 8 * frame_window(cfg);
  start_watchdog(100000);
  check_frame_condition(cfg);
  bring_up(cfg);

  // The PHY keeps its low-power acknowledge for most of LP_WAKEUP_CYCLES,
  // longer than the drain D_upd of an update slot
  if (power) lp_ack_hold = cfg.pwr.lp_wakeup_cycles - 2;
  preload_all(1, 8);
  start_background(8'b0011_1111, 1, 8);
  wait_until(now_cycle + frame);

  // With rows open on every hard rank
  phy_request(1'b0, 4'hF, 1'b0, 6, rise_update);
  phy_request(1'b1, 4'hF, 1'b0, 8, rise_master);

  // After a slot that took a PHY master, an update raised with the next
  // master goes first, and the master waits one more slot
  fork
    phy_request(1'b0, 4'hF, 1'b0, 4, rise_update);
    phy_request(1'b1, 4'hF, 1'b0, 4, rise_master);
  join
  test_check(rise_update >= 0 && rise_master > rise_update + frame - update_slot_len(cfg),
             $sformatf(
             "PHY update acknowledged in cycle %0d and master in cycle %0d, expected the master a slot later",
             rise_update,
             rise_master
             ));

  // Self-refresh for the PHY master: the full build serves it, BUILD=min never
  if (SelfRefresh) begin
    phy_request(1'b1, 4'hF, 1'b1, 10, rise_master);
    test_check(rise_master >= 0, "PHY master with self-refresh not acknowledged");
  end else begin
    int unsigned grants;
    grants                  = u_maint.grants.size();
    u_phy.phymstr_cs_state  = 4'hF;
    u_phy.phymstr_state_sel = 1'b1;
    u_phy.phymstr_type      = 2'd0;
    u_phy.phymstr_req       = 1'b1;
    wait_until(now_cycle + 2 * frame);
    for (int i = grants; i < u_maint.grants.size(); i++) begin
      test_check(u_maint.grants[i].kind != 2,
                 "PHY master with self-refresh acknowledged in BUILD=min");
    end
    u_phy.phymstr_req = 1'b0;
    wait_until(now_cycle + 16);
  end

  // Controller update without an acknowledge, then with a short one
  ctrlupd_ack_mode = CtrlupdAckNone;
  wait_until(now_cycle + 2 * frame);
  ctrlupd_ack_mode   = CtrlupdAckPulse;
  ctrlupd_ack_cycles = 4;
  wait_until(now_cycle + 2 * frame);
  ctrlupd_ack_mode = CtrlupdAckModel;

  // Rank 3 in its own self-refresh does not stop a PHY update
  if (SelfRefresh) begin
    cfg.pwr.sr_req[3] = 1'b1;
    recommit(cfg);
    wait_command(3, CmdSre, longint'(commit_lo), 2 * frame_window(cfg), sre);
    test_check(sre >= 0, "no SRE of rank 3 after SR_REQ was set");
    phy_request(1'b0, 4'hF, 1'b0, 6, rise_update);
    test_check(rise_update > sre && u_phy.g_rank[3].u_dram.in_self_refresh(),
               "PHY update not acknowledged while rank 3 is in self-refresh");
    phy_request(1'b1, 4'hF, 1'b0, 6, rise_master);
    test_check(rise_master > sre && u_phy.g_rank[3].u_dram.in_self_refresh(),
               "PHY master not acknowledged while rank 3 is in self-refresh");
    cfg.pwr.sr_req[3] = 1'b0;
    recommit(cfg);
  end

  // Idle: every rank powers down, and each slot ends the handshake
  stop_background();
  if (power) begin
    int unsigned spans;
    int unsigned grants;
    int unsigned woken;
    spans  = u_maint.lp_spans.size();
    grants = u_maint.grants.size();
    wait_until(now_cycle + 3 * frame);
    $display("update_slot: %0d DFI low-power requests while idle", u_maint.lp_spans.size() - spans);
    test_check(u_maint.lp_spans.size() >= spans + 3,
               "no DFI low-power request after each update slot");

    // Grants that waited for the PHY to wake up beyond the slot's drain
    woken = 0;
    for (int i = grants; i < u_maint.grants.size(); i++) begin
      longint w;
      w = window_start(longint'(u_maint.grants[i].rise));
      foreach (u_maint.lp_spans[k]) begin
        if (u_maint.lp_spans[k].fall > w && u_maint.lp_spans[k].fall < u_maint.grants[i].rise
            && longint'(u_maint.grants[i].rise) > w + update_drain(
                cfg
            ) + 3) begin
          woken++;
        end
      end
    end
    $display("update_slot: %0d grants waited for the low-power exit", woken);
    test_check(woken > 0, "no update grant waited for the PHY to leave low power");
  end
  check_max_latency();
endtask

// ===========================================================================
// init_table: bring-up through the init player
// ===========================================================================
localparam int unsigned InitOpWait = 1;
localparam int unsigned InitOpMrs = 4;

`include "init_ddr4_3200.svh"

// Table of the DDR4-3200 case as a list of word pairs. The reset and CKE
// waits are shortened, which the device model allows because it does not
// time them.
function automatic void init_case(output logic [31:0] word0[$], output logic [31:0] word1[$]);
  word0.delete();
  word1.delete();
  for (int e = 0; e < InitLength; e++) begin
    logic [31:0] wait_value;
    wait_value = InitTable[e][1];
    if (InitTable[e][0][2:0] == InitOpWait && wait_value > 100_000) wait_value = 500;
    else if (InitTable[e][0][2:0] == InitOpWait && wait_value > 10_000) wait_value = 200;
    word0.push_back(InitTable[e][0]);
    word1.push_back(wait_value);
  end
endfunction

// The table of init_case with rank 3 left out of every command for all
// ranks, so the init leaves its CKE low
task automatic load_init_case_without_rank3();
  /*verilator no_inline_task*/
  logic [31:0] word0[$];
  logic [31:0] word1[$];
  init_case(word0, word1);
  foreach (word0[e]) begin
    if (word0[e][2:0] != 0 && word0[e][7:4] == 4'hF) word0[e][7:4] = 4'b0111;
    reg_write(RegInitTable + 16'(8 * e), word0[e]);
    reg_write(RegInitTable + 16'(8 * e + 4), word1[e]);
  end
endtask

// The DFI init handshake, the reset and CKE waits and the MRS order
typedef struct {
  int unsigned rank;
  int unsigned mr;
  logic [13:0] value;
} mrs_seen_t;

longint init_start_rise = -1;
longint init_start_fall = -1;
longint init_low_seen = -1;
longint init_high_again = -1;
longint reset_rise = -1;
longint cke_rise[NumRanks] = '{default: -1};
mrs_seen_t mrs_seen[$];
bit init_watching = 1'b0;

task automatic init_watch();
  logic                start_q;
  logic                reset_q;
  logic [NumRanks-1:0] cke_q;
  start_q       = 1'b0;
  reset_q       = 1'b0;
  cke_q         = '0;
  init_watching = 1'b1;
  while (init_watching) begin
    @(posedge clk);
    if (dfi_out.init_start && !start_q) begin
      init_start_rise = longint'(now_cycle);
      test_check(dfi_in.init_complete, "dfi_init_start raised before dfi_init_complete");
    end
    if (!dfi_out.init_start && start_q) begin
      init_start_fall = longint'(now_cycle);
      test_check(init_high_again >= 0,
                 "dfi_init_start dropped before dfi_init_complete fell and rose");
    end
    if (dfi_out.init_start && !dfi_in.init_complete && init_low_seen < 0)
      init_low_seen = longint'(now_cycle);
    if (dfi_out.init_start && dfi_in.init_complete && init_low_seen >= 0 && init_high_again < 0) begin
      init_high_again = longint'(now_cycle);
    end
    if (dfi_out.reset_n && !reset_q) reset_rise = longint'(now_cycle);
    for (int p = 0; p < NumPhases; p++) begin
      for (int r = 0; r < NumRanks; r++) begin
        if (dfi_out.cmd[p].cke[r] && !cke_q[r] && cke_rise[r] < 0)
          cke_rise[r] = longint'(now_cycle);
        cke_q[r] = dfi_out.cmd[p].cke[r];
        if (!dfi_out.cmd[p].cs_n[r] && dfi_out.cmd[p].act_n && dfi_out.cmd[p].address[16:14] == 3'b000) begin
          mrs_seen.push_back('{r, {dfi_out.cmd[p].bg[0], dfi_out.cmd[p].bank},
                             dfi_out.cmd[p].address[13:0]});
        end
      end
    end
    start_q = dfi_out.init_start;
    reset_q = dfi_out.reset_n;
  end
endtask

task automatic test_init_table();
  /*verilator no_inline_task*/
  cfg_t               cfg;
  logic        [31:0] word0       [$];
  logic        [31:0] word1       [$];
  logic        [31:0] value;
  logic        [13:0] mode_value  [8];
  int                 mode_order  [$];
  longint             master_rise;
  bit                 busy_seen;
  int unsigned        waits       [$];

  cfg = maint_cfg("h3s1", 208, 1'b1, 32);
  start_watchdog(60000);
  check_frame_condition(cfg);
  init_case(word0, word1);

  // Entry layout
  foreach (word0[e]) begin
    int unsigned op;
    op = word0[e][2:0];
    test_check(word0[e][3] == 1'b0 && word0[e][15:9] == '0 && word0[e][31:19] == '0, $sformatf(
               "init entry %0d word 0 %08h sets bits outside OP, RANKS, LEVEL and MR", e, word0[e]
               ));
    if (op == InitOpWait) waits.push_back(word1[e]);
    if (op == InitOpMrs) begin
      test_check(word0[e][18:16] <= 6 && word1[e][31:14] == '0, $sformatf(
                 "init entry %0d: MRS to MR%0d with value %08h", e, word0[e][18:16], word1[e]));
      mode_value[word0[e][18:16]] = word1[e][13:0];
      mode_order.push_back(word0[e][18:16]);
    end
    if (op != InitOpWait && op != 0 && op != 2) begin
      test_check(word0[e][7:4] == 4'hF, $sformatf("init entry %0d does not go to every rank", e));
    end
  end
  test_check(word0[$][2:0] == 0, "the init table does not end with an End entry");
  begin
    int order[7];
    order = '{3, 6, 5, 4, 2, 1, 0};
    test_check(mode_order.size() == 7, $sformatf("%0d MRS entries in the table", mode_order.size()
               ));
    foreach (order[i]) begin
      test_check(i < mode_order.size() && mode_order[i] == order[i],
                 "mode registers not in the order MR3, MR6, MR5, MR4, MR2, MR1, MR0");
    end
  end

  // A PREA entry with RANKS zero before the End issues nothing
  word0.insert(word0.size() - 1, 32'h0000_0006);
  word1.insert(word1.size() - 1, 32'h0);

  // Start with every rank in need of initialisation
  reset_both();
  u_phy.set_timing(cfg.timing);
  u_phy.set_dfi(cfg.dfi);
  for (int r = 0; r < NumRanks; r++) begin
    case (r)
      0:       u_phy.g_rank[0].u_dram.require_init();
      1:       u_phy.g_rank[1].u_dram.require_init();
      2:       u_phy.g_rank[2].u_dram.require_init();
      default: u_phy.g_rank[3].u_dram.require_init();
    endcase
  end
  program_cfg(cfg);
  commit_expect(cfg, CommitOk);
  foreach (word0[e]) begin
    reg_write(RegInitTable + 16'(8 * e), word0[e]);
    reg_write(RegInitTable + 16'(8 * e + 4), word1[e]);
  end
  reg_read(RegInitTable + 16'(8 * 5 + 4), value);
  test_check(value == word1[5], $sformatf("init entry 5 word 1 reads %08h", value));

  fork
    init_watch();
  join_none

  // PHY training handoff with self-refresh, raised during the last wait of
  // the table. BUILD=min never acknowledges it and ends the sequence.
  master_rise = -1;
  fork
    begin
      while (u_maint.commands(0, CmdZqcl) == 0) @(posedge clk);
      repeat (32) @(posedge clk);
      if (SelfRefresh) begin
        phy_request(1'b1, 4'hF, 1'b1, 12, master_rise);
      end else begin
        u_phy.phymstr_cs_state  = 4'hF;
        u_phy.phymstr_state_sel = 1'b1;
        u_phy.phymstr_req       = 1'b1;
      end
    end
  join_none

  reg_write(RegCtrl, 32'(1) << CtrlInitStart);
  reg_read(RegInitTable, value, 1'b1);
  reg_write(RegCtrl, 32'(1) << CtrlSkipInit);
  busy_seen = 1'b0;
  for (int i = 0; i < 2000; i++) begin
    reg_read(RegStatus, value);
    if (value[1]) busy_seen = 1'b1;
    if (value[2]) break;
  end
  test_check(busy_seen, "STATUS.INIT_BUSY never seen while the player ran");
  test_check(value[2] && !value[1], $sformatf("STATUS %08h at the end of the init", value));
  u_maint.set_ready();
  reg_read(RegIrqStatus, value);
  test_check(value[IrqInit], "IRQ_STATUS.INIT not set at the end of the init");
  reg_write(RegIrqStatus, 32'(1) << IrqInit);
  if (SelfRefresh) begin
    test_check(master_rise >= 0, "the PHY training handoff was not acknowledged");
    for (int r = 0; r < NumRanks; r++) begin
      test_check(u_maint.commands(r, CmdSre) == 1 && u_maint.commands(r, CmdSrx) == 1, $sformatf(
                 "rank %0d: %0d SRE and %0d SRX for the training handoff",
                 r,
                 u_maint.commands(
                     r, CmdSre
                 ),
                 u_maint.commands(
                     r, CmdSrx
                 )
                 ));
    end
  end else begin
    repeat (2 * 8 * frame_window(cfg)) @(posedge clk);
    foreach (u_maint.grants[i]) begin
      test_check(u_maint.grants[i].kind != 2,
                 "PHY master with self-refresh acknowledged in BUILD=min");
    end
    u_phy.phymstr_req = 1'b0;
  end
  test_check(u_maint.commands(0, CmdPrea) + u_maint.commands(1, CmdPrea) <= 2 * NumRanks,
             "the entry with no ranks issued a PREA");

  // Handshake and waits seen at the DFI
  $display("init_table: init_start from cycle %0d, complete low from %0d and high again from %0d",
           init_start_rise, init_low_seen, init_high_again);
  $display("init_table: reset_n high in cycle %0d, cke high in cycles %0d %0d %0d %0d", reset_rise,
           cke_rise[0], cke_rise[1], cke_rise[2], cke_rise[3]);
  test_check(init_start_rise >= 0 && init_high_again > init_start_rise,
             "no DFI init handshake before the table");
  test_check(reset_rise >= init_high_again + longint'(waits[0]), $sformatf(
             "reset_n rose %0d cycles after the init handshake, the table waits %0d",
             reset_rise - init_high_again,
             waits[0]
             ));
  for (int r = 0; r < NumRanks; r++) begin
    test_check(cke_rise[r] >= reset_rise + longint'(waits[1]) - longint'(CmdDelay), $sformatf(
               "cke of rank %0d rose %0d cycles after reset_n, the table waits %0d",
               r,
               cke_rise[r] - reset_rise,
               waits[1]
               ));
  end

  // Mode registers: every rank, table order, entry by entry
  test_check(mrs_seen.size() == 7 * NumRanks, $sformatf(
             "%0d MRS on the DFI, expected %0d", mrs_seen.size(), 7 * NumRanks));
  foreach (mrs_seen[i]) begin
    if (i / NumRanks < mode_order.size()) begin
      test_check(
          mrs_seen[i].mr == mode_order[i/NumRanks]
                 && mrs_seen[i].value == mode_value[mrs_seen[i].mr],
          $sformatf(
          "MRS %0d: rank %0d MR%0d %04h, expected MR%0d %04h",
          i,
          mrs_seen[i].rank,
          mrs_seen[i].mr,
          mrs_seen[i].value,
          mode_order[i/NumRanks],
          mode_value[mode_order[i/NumRanks]]
          ));
    end
  end
  for (int r = 0; r < NumRanks; r++) begin
    for (int m = 0; m < 7; m++) begin
      logic [16:0] held;
      case (r)
        0:       held = u_phy.g_rank[0].u_dram.mode_register(m);
        1:       held = u_phy.g_rank[1].u_dram.mode_register(m);
        2:       held = u_phy.g_rank[2].u_dram.mode_register(m);
        default: held = u_phy.g_rank[3].u_dram.mode_register(m);
      endcase
      test_check(held[13:0] == mode_value[m], $sformatf(
                 "rank %0d MR%0d holds %04h, the table gives %04h", r, m, held[13:0], mode_value[m]
                 ));
    end
  end

  // A second INIT_START is ignored once the DRAM is initialised
  reg_write(RegCtrl, 32'(1) << CtrlInitStart);
  repeat (200) @(posedge clk);
  reg_read(RegStatus, value);
  test_check(!value[1] && value[2], $sformatf(
             "STATUS %08h after INIT_START with INIT_DONE set", value));
  test_check(dfi_out.reset_n && !dfi_out.init_start, "a second INIT_START reached the DFI");
  init_watching = 1'b0;

  // Traffic and refresh on the initialised DRAM
  preload_all(1, 8);
  traffic_all(24, 1, 8);
  check_max_latency();
endtask

// ===========================================================================
// init_wake_order: PDX to the ranks that the table leaves with cke low
// ===========================================================================
// Map h3s1 uses every rank. The table raises cke on the given ranks only and
// brings up only those, and the PHY asks for no training. The player must
// then wake the other ranks one at a time in rank order.
localparam int unsigned InitOpReset = 2;
localparam int unsigned InitOpCke = 3;
localparam int unsigned InitOpZqcl = 5;

// The table of init_case for some ranks, with RESET_n driven low first and a
// last wait of 300 cycles
function automatic void init_case_for(logic [NumRanks-1:0] ranks, output logic [31:0] word0[$],
                                      output logic [31:0] word1[$]);
  init_case(word0, word1);
  foreach (word0[e]) begin
    if (word0[e][2:0] inside {InitOpCke, InitOpMrs, InitOpZqcl}) word0[e][7:4] = ranks;
  end
  word1[word1.size()-2] = 32'd300;
  word0.push_front(32'(InitOpReset));
  word1.push_front(32'd0);
endfunction

// Ranks in the order in which their cke rose on the DFI
int unsigned wake_order[$];
longint unsigned wake_cycle[$];
bit wake_watching;

task automatic wake_watch();
  logic [NumRanks-1:0] cke_q;
  cke_q         = '0;
  wake_watching = 1'b1;
  while (wake_watching) begin
    @(posedge clk);
    for (int p = 0; p < NumPhases; p++) begin
      for (int r = 0; r < NumRanks; r++) begin
        if (dfi_out.cmd[p].cke[r] && !cke_q[r]) begin
          wake_order.push_back(r);
          wake_cycle.push_back(now_cycle);
        end
        cke_q[r] = dfi_out.cmd[p].cke[r];
      end
    end
  end
endtask

task automatic test_init_wake_order(logic [NumRanks-1:0] raised);
  /*verilator no_inline_task*/
  cfg_t               cfg;
  logic        [31:0] word0   [$];
  logic        [31:0] word1   [$];
  logic        [31:0] value;
  int unsigned        expected[$];
  int unsigned        woken   [$];
  string              seen;
  string              want;

  cfg = make_cfg("h3s1");
  start_watchdog(60000);
  init_case_for(raised, word0, word1);

  // Ranks outside the table keep the state of an earlier bring-up
  reset_both();
  u_phy.set_timing(cfg.timing);
  u_phy.set_dfi(cfg.dfi);
  if (raised[0]) u_phy.g_rank[0].u_dram.require_init();
  else u_phy.g_rank[0].u_dram.start_initialised();
  if (raised[1]) u_phy.g_rank[1].u_dram.require_init();
  else u_phy.g_rank[1].u_dram.start_initialised();
  if (raised[2]) u_phy.g_rank[2].u_dram.require_init();
  else u_phy.g_rank[2].u_dram.start_initialised();
  if (raised[3]) u_phy.g_rank[3].u_dram.require_init();
  else u_phy.g_rank[3].u_dram.start_initialised();
  program_cfg(cfg);
  commit_expect(cfg, CommitOk);
  foreach (word0[e]) begin
    reg_write(RegInitTable + 16'(8 * e), word0[e]);
    reg_write(RegInitTable + 16'(8 * e + 4), word1[e]);
  end

  wake_order.delete();
  wake_cycle.delete();
  fork
    wake_watch();
  join_none
  reg_write(RegCtrl, 32'(1) << CtrlInitStart);
  for (int i = 0; i < 2000; i++) begin
    reg_read(RegStatus, value);
    if (value[2]) break;
  end
  repeat (16) @(posedge clk);
  wake_watching = 1'b0;
  test_check(value[2] && !value[1], $sformatf("STATUS %08h at the end of the init", value));
  test_check(value[11:8] == 4'b0000, $sformatf(
             "STATUS.CKE_LOW %04b with every rank used, expected 0000", value[11:8]));
  u_maint.set_cke_low(value[11:8]);
  u_maint.set_ready();
  reg_write(RegIrqStatus, 32'h3F);

  // The Cke entry first, then one PDX a rank in rank order
  for (int r = 0; r < NumRanks; r++) if (!raised[r]) expected.push_back(r);
  seen = "";
  foreach (wake_order[i]) begin
    if (i >= $countones(raised)) begin
      woken.push_back(wake_order[i]);
      seen = {seen, $sformatf(" %0d (cycle %0d)", wake_order[i], wake_cycle[i])};
    end else begin
      test_check(raised[wake_order[i]], $sformatf(
                 "cke of rank %0d rose before the Cke entry was done", wake_order[i]));
    end
  end
  want = "";
  foreach (expected[i]) want = {want, $sformatf(" %0d", expected[i])};
  $display("%s: Cke entry on ranks %04b, then PDX to ranks%s", test_name, raised, seen);
  test_check(woken == expected, $sformatf("PDX to ranks%s, expected%s", seen, want));
  for (int r = 0; r < NumRanks; r++) begin
    test_check(u_maint.commands(r, CmdPdx) == 1, $sformatf(
               "rank %0d: %0d PDX during the init", r, u_maint.commands(r, CmdPdx)));
  end
  check_max_latency();
endtask

// ===========================================================================
// cke_low_traffic: hard rank left with CKE low, then used
// ===========================================================================
// Map h4 with refresh is committed before the init player runs a table that
// raises CKE on ranks 0 to 2 only and spares rank 3 in every command entry.
// The active configuration uses rank 3, so the player wakes it with a PDX at
// the end of its sequence, and lines written and read back through ports 6
// and 7 of rank 3 complete.
function automatic bit port_drained(int unsigned port);
  if (port == FirstSoftPort) begin
    return g_port[FirstSoftPort].u_axi.writes_done == g_port[FirstSoftPort].u_axi.writes_posted
        && g_port[FirstSoftPort].u_axi.reads_done == g_port[FirstSoftPort].u_axi.reads_posted;
  end
  return g_port[SecondSoftPort].u_axi.writes_done == g_port[SecondSoftPort].u_axi.writes_posted
      && g_port[SecondSoftPort].u_axi.reads_done == g_port[SecondSoftPort].u_axi.reads_posted;
endfunction

task automatic test_cke_low_traffic();
  /*verilator no_inline_task*/
  cfg_t          cfg;
  logic   [31:0] value;
  longint        init_end;
  longint        pdx;
  longint        first;

  cfg                     = make_cfg("h4");
  cfg.refresh.ref_en      = 1'b1;
  cfg.refresh.zq_en       = 1'b1;
  cfg.refresh.zq_interval = 8'd2;
  start_watchdog(200000);

  reset_both();
  u_phy.set_timing(cfg.timing);
  u_phy.set_dfi(cfg.dfi);
  u_phy.g_rank[0].u_dram.require_init();
  u_phy.g_rank[1].u_dram.require_init();
  u_phy.g_rank[2].u_dram.require_init();
  u_phy.g_rank[3].u_dram.start_initialised();
  program_cfg(cfg);
  commit_expect(cfg, CommitOk);

  load_init_case_without_rank3();
  reg_write(RegCtrl, 32'(1) << CtrlInitStart);
  for (int i = 0; i < 2000; i++) begin
    reg_read(RegStatus, value);
    if (value[2]) break;
  end
  init_end = longint'(now_cycle);
  test_check(value[2] && !value[1], $sformatf("STATUS %08h at the end of the init", value));
  test_check(
      value[11:8] == 4'b0000, $sformatf(
      "STATUS.CKE_LOW %04b with rank 3 in the active configuration, expected 0000", value[11:8]));
  u_maint.set_cke_low(value[11:8]);
  u_maint.set_ready();
  reg_write(RegIrqStatus, 32'h3F);

  // Lines of rank 3, written and read back
  for (int p = 6; p < 8; p++) begin
    for (int unsigned c = 0; c < 4; c++) begin
      write_line(p, 8'h70, port_cell(p, c % 4, c, 0));
      read_line(p, 8'h71, port_cell(p, c % 4, c, 0));
    end
  end
  for (int i = 0; i < 20000 && !(port_drained(FirstSoftPort) && port_drained(SecondSoftPort)); i++)
    @(posedge clk);
  test_check(port_drained(FirstSoftPort) && port_drained(SecondSoftPort), $sformatf(
             "lines of rank 3 still open %0d cycles after the init", longint'(now_cycle) - init_end
             ));
  if (!(port_drained(FirstSoftPort) && port_drained(SecondSoftPort))) return;

  pdx   = u_maint.last_of(3, CmdPdx);
  first = u_maint.first_after(3, CmdWr, -1);
  $display("cke_low_traffic: init done by cycle %0d, rank 3 PDX in cycle %0d, first WR %0d",
           init_end, pdx, first);
  test_check(pdx >= 0 && (first < 0 || pdx < first), "no PDX of rank 3 before its first write");
  test_check(u_phy.g_rank[3].u_dram.cke_high(), "rank 3 has cke low after its traffic");

  // Rank 3 now counts as raised, so the configuration commits again
  cfg.sched.qos_age = cfg.sched.qos_age + 1;
  recommit(cfg);
  preload_all(1, 4);
  traffic_all(8, 1, 4);
  check_max_latency();
endtask

// ===========================================================================
// cke_low_commit_init: commit written while the init player runs
// ===========================================================================
// The active configuration leaves rank 3 out, and the table spares it. A
// commit of map h4, which uses rank 3, is written while the player runs. It
// waits for the player and ends with CkeLow, the active configuration stays,
// and the player wakes no rank.
task automatic test_cke_low_commit_init();
  /*verilator no_inline_task*/
  cfg_t                spare;
  cfg_t                bad;
  logic         [31:0] value;
  commit_code_e        code;
  bit                  busy_at_commit;

  spare                     = make_cfg("h4");
  spare.rank_hard[3]        = 1'b0;
  spare.port[6].enable      = 1'b0;
  spare.port[7].enable      = 1'b0;
  spare.refresh.ref_en      = 1'b1;
  spare.refresh.zq_en       = 1'b1;
  spare.refresh.zq_interval = 8'd2;
  start_watchdog(200000);

  reset_both();
  u_phy.set_timing(spare.timing);
  u_phy.set_dfi(spare.dfi);
  u_phy.g_rank[0].u_dram.require_init();
  u_phy.g_rank[1].u_dram.require_init();
  u_phy.g_rank[2].u_dram.require_init();
  u_phy.g_rank[3].u_dram.start_initialised();
  program_cfg(spare);
  commit_expect(spare, CommitOk);
  load_init_case_without_rank3();

  // The shadow copy is written first, so the commit goes in while INIT_BUSY
  // is set
  bad         = make_cfg("h4");
  bad.refresh = spare.refresh;
  program_cfg(bad);
  reg_write(RegCtrl, 32'(1) << CtrlInitStart);
  reg_read(RegStatus, value);
  busy_at_commit = value[1];
  test_check(busy_at_commit, $sformatf("STATUS %08h: the player ended before the commit", value));
  commit(code, 20000);
  reg_read(RegStatus, value);
  $display("cke_low_commit_init: commit during init returned code %0d, STATUS %08h", code, value);
  test_check(code == CommitCkeLow, $sformatf(
             "commit during init returned code %0d, expected %0d", code, CommitCkeLow));
  test_check(value[2] && !value[1], $sformatf("STATUS %08h after the commit", value));
  test_check(value[11:8] == 4'b1000, $sformatf("STATUS.CKE_LOW %04b, expected 1000", value[11:8]));
  test_check(u_maint.commands(3, CmdPdx) == 0, "the player woke rank 3 for a refused commit");
  u_maint.set_cke_low(value[11:8]);
  u_maint.set_ready();
  reg_write(RegIrqStatus, 32'h3F);

  // The active configuration still runs on ranks 0 to 2
  preload_all(1, 4);
  traffic_all(8, 1, 4);
  check_max_latency();
endtask
