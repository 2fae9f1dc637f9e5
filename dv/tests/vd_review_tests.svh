// =============================================================================
// vd_review_tests.svh : directed tests of design review cases
// =============================================================================

// ===========================================================================
// Dispatch
// ===========================================================================
task automatic review_tests(input string name, output bit found);
  found = 1'b1;
  case (name)
    "act_faw_m4":      test_act_faw_m4();
    "soft_srx_starve": test_soft_srx_starve();
    "soft_hold_dep":   test_soft_hold_dep();
    "scrub_sr_entry":  test_scrub_sr_entry();
    "commit_scrub":    test_commit_scrub();
    "scrub_xsdll":     test_scrub_xsdll();
    default:           found = 1'b0;
  endcase
endtask

// ===========================================================================
// Shared helpers
// ===========================================================================
// Wait until every burst posted to a port is answered, or give up after
// max_cycles. A port left waiting is a failure, which names the case.
task automatic wait_port_answered(int unsigned port, int unsigned max_cycles, string what,
                                  output int unsigned cycles);
  cycles = 0;
  while (port_pending(
      port
  ) != 0 && cycles < max_cycles) begin
    @(posedge clk);
    cycles++;
  end
  test_check(port_pending(port) == 0, $sformatf(
             "%s: port %0d still waits for %0d bursts after %0d cycles",
             what,
             port,
             port_pending(
                 port
             ),
             max_cycles
             ));
endtask

// Hard and soft CAS of a rank decided in [lo, hi]
function automatic int unsigned rank_cas_in(int unsigned rank, longint lo, longint hi);
  return u_maint.count_in(rank, CmdRd, lo, hi) + u_maint.count_in(rank, CmdWr, lo, hi);
endfunction

// ===========================================================================
// act_faw_m4: four requestors of one rank open their banks back to back
// ===========================================================================
// Ports 0 to 3 share hard rank 0, each with one bank in every bank group,
// and ports 4 to 7 are disabled. Every PREA leaves all banks precharged, so
// a port streaming over its bank groups issues ACT without PRE.
function automatic cfg_t faw_cfg();
  cfg_t cfg;
  cfg = make_cfg("h4");
  for (int p = 0; p < NumPorts; p++) begin
    cfg.port[p].enable = (p < 4);
    if (p >= 4) continue;
    cfg.port[p].rank       = 2'd0;
    cfg.port[p].banks_log2 = 3'd2;
    cfg.port[p].size_log2  = 6'd32;
    cfg.port[p].base       = 20'(p * 20'h01000);
    cfg.port[p].bank_tbl   = '0;
    for (int g = 0; g < 4; g++) cfg.port[p].bank_tbl[g] = 4'(4 * g + p);
  end
  return cfg;
endfunction

// One burst of lines per port, all ports posted in the same cycle
task automatic faw_round(int unsigned round, bit write, int unsigned lines);
  @(negedge clk);
  for (int p = 0; p < 4; p++) begin
    for (int unsigned n = 0; n < lines; n++) begin
      addr_t line;
      line = port_line(p, longint'(round) * 512 + n);
      if (write) write_line(p, 8'(p), line);
      else read_line(p, 8'(p), line);
    end
  end
  axi_wait_all(20000);
endtask

// Section 12.3 keeps two ACTs of one requestor at least tFAW apart, so no
// hard ACT is held by the tFAW of other requestors. An ACT that issues
// within a cycle of the end of tFAW from the fourth ACT before it, none of
// the four being its own requestor's, is taken as held by tFAW.
task automatic check_act_spacing(int unsigned rank);
  longint      acts        [NumPorts] [$];
  longint      rank_acts   [       $];
  int          rank_owner  [       $];
  longint      min_gap     [NumPorts];
  int unsigned faw;
  int unsigned spacing;
  int unsigned close_pairs;
  int unsigned held;

  faw     = active_cfg.timing.faw;
  spacing = faw;
  foreach (u_maint.accesses[rank][i]) begin
    dram_access_t a;
    int           owner;
    a = u_maint.accesses[rank][i];
    if (a.kind != CmdAct || a.scrub) continue;
    owner = bank_owner(active_cfg, rank_t'(rank), a.bank);
    rank_acts.push_back(4 * longint'(a.cycle) + a.phase);
    rank_owner.push_back(owner);
    if (owner >= 0) acts[owner].push_back(4 * longint'(a.cycle) + a.phase);
  end

  // Per requestor
  close_pairs = 0;
  for (int p = 0; p < NumPorts; p++) begin
    min_gap[p] = -1;
    for (int i = 1; i < acts[p].size(); i++) begin
      longint gap;
      gap = acts[p][i] - acts[p][i-1];
      if (min_gap[p] < 0 || gap < min_gap[p]) min_gap[p] = gap;
      if (gap < longint'(spacing)) begin
        close_pairs++;
        if (close_pairs <= 4) begin
          test_fail($sformatf(
                    "ACTs of port %0d at nCK %0d and %0d are %0d nCK apart, expected at least %0d",
                    p,
                    acts[p][i-1],
                    acts[p][i],
                    gap,
                    spacing
                    ));
        end
      end
    end
    if (active_cfg.port[p].enable && active_cfg.port[p].hard && active_cfg.port[p].rank == rank)
    begin
      $display("act_faw_m4: port %0d: %0d ACTs, closest %0d nCK apart (tFAW %0d)", p,
               acts[p].size(), min_gap[p], faw);
      test_check(acts[p].size() >= 8, $sformatf(
                 "port %0d issued %0d ACTs, too few to exercise tFAW", p, acts[p].size()));
    end
  end

  // Rank
  held = 0;
  for (int i = 4; i < rank_acts.size(); i++) begin
    longint gap;
    gap = rank_acts[i] - rank_acts[i-4];
    if (gap < longint'(faw) + 4 && rank_owner[i] >= 0 &&
        !(rank_owner[i] inside {rank_owner[i-4], rank_owner[i-3], rank_owner[i-2], rank_owner[i-1]}))
    begin
      held++;
      if (held <= 4) begin
        test_fail($sformatf(
                  "ACT at nCK %0d held by tFAW: the fourth ACT before it is at nCK %0d",
                  rank_acts[i],
                  rank_acts[i-4]
                  ));
      end
    end
  end
  $display(
      "act_faw_m4: rank %0d: %0d ACTs, %0d pairs of one port closer than %0d nCK, %0d held by tFAW",
      rank, rank_acts.size(), close_pairs, spacing, held);
endtask

task automatic test_act_faw_m4();
  /*verilator no_inline_task*/
  cfg_t cfg;

  cfg = faw_cfg();
  start_watchdog(200000);
  bring_up(cfg);

  // Each commit closes every row, so every round opens its banks again
  for (int unsigned round = 0; round < 6; round++) begin
    if (round != 0) recommit(cfg);
    faw_round(round, round < 2 || round[0], 12);
  end

  check_act_spacing(0);
  check_max_latency();
  check_counters();
endtask

// ===========================================================================
// soft_srx_starve: a read waking a soft rank while the other is saturated
// ===========================================================================
// Map h2s2: rank 2 is select 0 and rank 3 select 1 of the soft window
bit review_soft_quit;
int unsigned review_soft_threads;

// Row hits on row 0 of rank 3, one bank group a burst
task automatic rank3_hits(int unsigned port);
  /*verilator no_inline_task*/
  review_soft_threads++;
  while (!review_soft_quit) begin
    if (port_pending(port) < PortOutstanding) begin
      soft_read(port, id_t'($urandom_range(3)), soft_cell(port, 1, $urandom_range(3), 0, 0, 0),
                8'd15, 3'd5, BurstIncr, 4'd0);
    end else begin
      @(posedge clk);
    end
  end
  review_soft_threads--;
endtask

// Reads of the preloaded row 0 of a hard port, four lines at a time
task automatic hard_hits(int unsigned port);
  /*verilator no_inline_task*/
  review_soft_threads++;
  while (!review_soft_quit) begin
    if (port_pending(port) < 4)
      read_line(port, 8'h11, port_cell(port, $urandom_range(7), $urandom_range(7), 0));
    else @(posedge clk);
  end
  review_soft_threads--;
endtask

task automatic test_soft_srx_starve();
  /*verilator no_inline_task*/
  cfg_t        cfg;
  longint      sre;
  longint      srx;
  longint      rd;
  addr_t       wake;
  int unsigned cycles;
  int unsigned hard_cas;
  int unsigned rank3_cas;

  cfg = soft_cfg("h2s2");
  start_watchdog(200000);
  bring_up(cfg);

  // Contents
  for (int bg = 0; bg < 4; bg++) begin
    soft_write(6, 8'hF0, soft_cell(6, 1, bg, 0, 0, 0), 8'd15, 3'd5, BurstIncr, 1'b0, 4'd0);
  end
  wake = soft_cell(4, 0, 2, 1, 5, 3);
  soft_write_line(4, 8'hF1, wake);
  preload_all(1, 8);
  axi_wait_all(20000);
  if (!SelfRefresh) begin
    test_fail("soft_srx_starve needs self-refresh, which this build does not have");
    return;
  end

  // Rank 2 into self-refresh
  cfg.pwr.sr_en[2] = 1'b1;
  cfg.pwr.sr_idle  = 20'd64;
  recommit(cfg);
  wait_command(2, CmdSre, longint'(commit_lo), 4000, sre);
  test_check(sre >= 0, "no SRE of rank 2 with SR_EN set and the rank idle");
  if (sre < 0) return;

  // Open hard reads and rank 3 saturated with row hits
  review_soft_quit = 1'b0;
  for (int p = 0; p < 4; p++) begin
    fork
      automatic int unsigned port = p;
      hard_hits(port);
    join_none
  end
  for (int p = 5; p < 8; p++) begin
    fork
      automatic int unsigned port = p;
      rank3_hits(port);
    join_none
  end
  repeat (1000) @(posedge clk);

  // One line wakes rank 2, several times
  for (int unsigned k = 0; k < 4; k++) begin
    if (k != 0) begin
      wait_command(2, CmdSre, srx, 4000, sre);
      test_check(sre > srx, "no SRE of rank 2 after the last wake-up");
      if (sre <= srx) break;
    end
    soft_read_line(4, 8'h31, wake);
    wait_port_answered(4, 5000, "read waking rank 2", cycles);
    srx = u_maint.first_after(2, CmdSrx, sre);
    rd  = (srx >= 0) ? u_maint.first_after(2, CmdRd, srx) : -1;
    test_check(srx >= 0 && rd >= 0, "no SRX and RD of rank 2 for the waking read");
    if (srx < 0 || rd < 0) break;
    hard_cas  = rank_cas_in(0, srx, rd) + rank_cas_in(1, srx, rd);
    rank3_cas = rank_cas_in(3, srx, rd);
    $display(
        "soft_srx_starve: read answered after %0d cycles, SRX in cycle %0d, RD %0d cycles later",
        cycles, srx, rd - srx);
    $display("soft_srx_starve: between SRX and RD, %0d CAS of hard ranks and %0d of rank 3",
             hard_cas, rank3_cas);
  end
  repeat (500) @(posedge clk);

  review_soft_quit = 1'b1;
  wait (review_soft_threads == 0);
  axi_wait_all(20000);
  check_max_latency();
endtask

// ===========================================================================
// soft_hold_dep: same-line hazards under the target scheduler settings
// ===========================================================================
// A soft request must be answered within this many cycles. It is far above
// AGE_CAP and tXSDLL, so only a request that never issues can reach it.
localparam int unsigned HoldLimit = 5000;

// The write has all its data in the controller once the last W beat is
// accepted, so a read posted after that is younger in the pool
task automatic wait_w_last(int unsigned port);
  case (port)
    6:       @(posedge clk iff (axi_req[6].w_valid && axi_rsp[6].w_ready && axi_req[6].w.last));
    default: @(posedge clk iff (axi_req[7].w_valid && axi_rsp[7].w_ready && axi_req[7].w.last));
  endcase
  repeat (2) @(posedge clk);
endtask

// Write of a line and, before its B, a read of the same line. The case is
// reached when the write's CAS comes after the read was accepted.
task automatic write_then_read(addr_t line, string what, inout int unsigned worst,
                               inout int unsigned reached);
  int unsigned cycles;
  longint      posted;
  longint      read_at;
  longint      write_cas;
  posted = longint'(now_cycle);
  soft_write_line(6, 8'h21, line);
  wait_w_last(6);
  soft_read_line(6, 8'h22, line);
  @(posedge clk iff (axi_req[6].ar_valid && axi_rsp[6].ar_ready));
  read_at = longint'(now_cycle);
  wait_port_answered(6, HoldLimit, what, cycles);
  write_cas = u_maint.first_after(3, CmdWr, posted);
  $display(
      "soft_hold_dep: %s answered after %0d cycles, write CAS %0d cycles after the read arrived",
      what, cycles, write_cas - read_at);
  if (write_cas > read_at) reached++;
  if (cycles > worst) worst = cycles;
endtask

task automatic test_soft_hold_dep();
  /*verilator no_inline_task*/
  cfg_t        cfg;
  longint      sre;
  int unsigned cycles;
  int unsigned worst;
  int unsigned reached;

  cfg = soft_cfg("h3s1");
  target_sched(cfg);
  start_watchdog(200000);
  bring_up(cfg);

  // Write, then a read of the same line before the B
  worst   = 0;
  reached = 0;
  for (int unsigned k = 0; k < 2; k++) begin
    write_then_read(soft_cell(6, 0, k, k, k, 3 * k), $sformatf("write then read, awake %0d", k),
                    worst, reached);
  end

  // The same while rank 3 sleeps, so both wait for its exit
  if (SelfRefresh) begin
    cfg.pwr.sr_en[3] = 1'b1;
    cfg.pwr.sr_idle  = 20'd32;
    recommit(cfg);
    for (int unsigned k = 0; k < 2; k++) begin
      longint last;
      last = u_maint.last_of(3, CmdSrx);
      wait_command(3, CmdSre, last, 4000, sre);
      test_check(sre > last, "no SRE of rank 3 before the write and read");
      write_then_read(soft_cell(6, 0, k + 2, k, k + 4, 5 * k), $sformatf(
                      "write then read, asleep %0d", k), worst, reached);
    end
  end
  $display(
      "soft_hold_dep: write then read of one line answered within %0d cycles, %0d writes still waiting when the read arrived",
      worst, reached);
  test_check(reached > 0, "no write was still waiting when the read of its line arrived");

  // Drain: reads of seven lines, then writes of the same lines and seven
  // more, all while rank 3 waits for its self-refresh exit
  if (SelfRefresh) begin
    longint last;
    last = u_maint.last_of(3, CmdSrx);
    wait_command(3, CmdSre, last, 4000, sre);
    test_check(sre > last, "no SRE of rank 3 before the drain case");
    @(negedge clk);
    for (int unsigned k = 0; k < 7; k++) soft_read_line(6, 8'h23, soft_cell(6, 0, k % 4, 1, 7, k));
    for (int unsigned k = 0; k < 7; k++) soft_write_line(6, 8'h24, soft_cell(6, 0, k % 4, 1, 7, k));
    for (int unsigned k = 0; k < 7; k++) soft_write_line(7, 8'h25, soft_cell(7, 0, k % 4, 2, 9, k));
    wait_port_answered(6, HoldLimit, "reads and writes of seven lines in a drain", cycles);
    $display("soft_hold_dep: drain case of port 6 answered after %0d cycles", cycles);
    wait_port_answered(7, HoldLimit, "other writes of the drain", cycles);
  end

  axi_wait_all(20000);
  check_counters();
endtask
// ===========================================================================
// Scrub phase against other entries to a rank
// ===========================================================================
// Scrub ACT and RD of the latest scrub phase of a rank opened after a cycle
function automatic void scrub_act_rd(int unsigned rank, longint after, output longint act,
                                     output longint rd);
  act = -1;
  rd  = -1;
  foreach (u_maint.scrub_events[rank][int'(CmdAct)][i]) begin
    if (longint'(u_maint.scrub_events[rank][int'(CmdAct)][i]) > after) begin
      act = longint'(u_maint.scrub_events[rank][int'(CmdAct)][i]);
      break;
    end
  end
  if (act < 0) return;
  foreach (u_maint.scrub_events[rank][int'(CmdRd)][i]) begin
    if (longint'(u_maint.scrub_events[rank][int'(CmdRd)][i]) > act) begin
      rd = longint'(u_maint.scrub_events[rank][int'(CmdRd)][i]);
      break;
    end
  end
endfunction

// Last scrub command of a rank in cycles [lo, hi], or -1
function automatic longint scrub_last_command(int unsigned rank, longint lo, longint hi);
  cmd_e   kinds[4];
  longint last;
  kinds = '{CmdAct, CmdPre, CmdRd, CmdWr};
  last  = -1;
  foreach (kinds[k]) begin
    foreach (u_maint.scrub_events[rank][int'(kinds[k])][i]) begin
      longint at;
      at = longint'(u_maint.scrub_events[rank][int'(kinds[k])][i]);
      if (at >= lo && at <= hi && at > last) last = at;
    end
  end
  return last;
endfunction

// Every scrub ACT of a rank must be followed by its scrub RD before any
// PREA, REF or SRE of the rank
function automatic int unsigned scrub_rows_closed(int unsigned rank);
  int unsigned closed;
  closed = 0;
  foreach (u_maint.scrub_events[rank][int'(CmdAct)][i]) begin
    longint act;
    longint rd;
    longint prea;
    act = longint'(u_maint.scrub_events[rank][int'(CmdAct)][i]);
    scrub_act_rd(rank, act - 1, act, rd);
    prea = u_maint.first_after(rank, CmdPrea, act - 1);
    if (prea >= 0 && (rd < 0 || prea < rd)) begin
      closed++;
      if (closed <= 4) begin
        test_fail($sformatf(
                  "rank %0d: PREA in cycle %0d closes the scrub row of the ACT in cycle %0d before its read",
                  rank,
                  prea,
                  act
                  ));
      end
    end
  end
  return closed;
endfunction

// ===========================================================================
// scrub_sr_entry: self-refresh entry due during a scrub line
// ===========================================================================
// Rank 3 must have had a REF since its last exit, or the entry waits for the
// REF of a slot anyway. Reads every KeepAlive cycles keep the rank from
// entering until a last read, timed so that SR_IDLE, counted from the last
// command that is not the scrubber's, ends near the scrub ACT of the next
// slot, with an offset swept over a few cycles around it. The entry itself
// is only reported, because idle time may also restart at scrub commands.
localparam int SrIdleCase = 1000;
localparam int KeepAlive = 200;

task automatic keep_rank3_awake(addr_t line, longint stop_at, inout longint delay);
  while (longint'(now_cycle) + KeepAlive + delay < stop_at) begin
    longint posted;
    longint last;
    @(negedge clk);
    posted = longint'(now_cycle);
    soft_read_line(6, 8'h51, line);
    axi_wait(6, 20000);
    last = u_maint.last_normal_of(3);
    if (last > posted) delay = last - posted;
    repeat (KeepAlive) @(posedge clk);
  end
endtask

task automatic test_scrub_sr_entry();
  /*verilator no_inline_task*/
  cfg_t        cfg;
  longint      frame;
  longint      act;
  longint      rd;
  longint      last;
  longint      sre;
  longint      delay;
  longint      last_delay;
  int          index;
  int unsigned reached;
  addr_t       line;

  cfg              = scrub_cfg("h3s1", 1024, 1);
  cfg.pwr.pd_en[3] = 1'b1;
  cfg.pwr.pd_idle  = 16'd0;
  cfg.pwr.sr_en[3] = 1'b0;
  cfg.pwr.sr_idle  = 20'(SrIdleCase);
  frame            = 8 * frame_window(cfg);
  start_watchdog(600000);
  if (!SelfRefresh || !ScrubEnable) begin
    test_fail("scrub_sr_entry needs self-refresh and the scrubber");
    return;
  end
  scrub_bring_up(cfg, 32);
  line = soft_cell(6, 0, 1, 1, 3, 2);
  soft_write_line(6, 8'h50, line);
  axi_wait(6, 20000);
  delay      = 0;
  last_delay = -1;
  reached    = 0;
  for (int offset = -3; offset <= 3; offset++) begin
    longint target;
    longint expiry;
    longint posted;

    // Awake, with a REF after the last exit. A slot inside tXSDLL of the
    // exit has no scrub line, so the next one is taken.
    cfg.pwr.sr_en[3] = 1'b0;
    recommit(cfg);
    act = -1;
    for (int tries = 0; tries < 4 && act < 0; tries++) begin
      wait_scrub_phase(3, 2 * frame, index);
      if (index < 0) break;
      scrub_act_rd(3, longint'(u_maint.scrub_phases[index].open) - 1, act, rd);
    end
    test_check(index >= 0, "no scrub phase of rank 3");
    if (index < 0) break;
    $display("scrub_sr_entry: offset %0d: scrub phase of rank 3 from cycle %0d, ACT %0d", offset,
             u_maint.scrub_phases[index].open, act);
    if (act < 0) break;
    target = act;
    while (target < longint'(now_cycle) + 3 * SrIdleCase) target += frame;

    // Entry allowed, the rank kept busy up to the last read
    cfg.pwr.sr_en[3] = 1'b1;
    fork
      recommit(cfg);
      keep_rank3_awake(line, target - SrIdleCase - 100, delay);
    join
    // The last read finds the rank in another power state than the reads
    // that keep it awake, so the delay of an earlier last read that met no
    // slot is the better estimate once there is one
    if (last_delay >= 0) delay = last_delay;
    $display("scrub_sr_entry: offset %0d: target ACT %0d, read delay %0d, now %0d", offset, target,
             delay, now_cycle);
    wait_until(target + 1 + offset - SrIdleCase - 4 - delay);
    @(negedge clk);
    posted = longint'(now_cycle);
    soft_read_line(6, 8'h52, line);
    axi_wait(6, 20000);
    last = u_maint.last_normal_of(3);
    test_check(last > posted, "no command of rank 3 for the last read");
    if (last > posted && last - posted < 64) last_delay = last - posted;
    expiry = last + SrIdleCase + 4;
    wait_until(target + SrIdleCase + 800);
    scrub_act_rd(3, target - 200, act, rd);
    sre = u_maint.first_after(3, CmdSre, last);
    if (act >= 0 && expiry > act && (rd < 0 || expiry <= rd)) reached++;
  end
  $display("scrub_sr_entry: %0d runs with the idle time ending between a scrub ACT and its RD",
           reached);
  test_check(reached > 0, "no run had the idle time end between a scrub ACT and its RD");
  cfg.pwr.sr_en[3] = 1'b0;
  recommit(cfg);
  void'(scrub_rows_closed(3));
  scrub_restore();
endtask

// Set while the watcher of commit_beside_scrub runs. It is kept outside the
// task because Verilator cannot wait on an automatic variable that a forked
// process shares.
bit commit_watching;

// ===========================================================================
// commit_scrub: a commit whose quiesce ends inside a scrub line
// ===========================================================================
// A first commit away from the slots gives the time from the commit write to
// its PREA on rank 0. Later commits start so that this PREA falls at a swept
// distance from the scrub ACT of rank 0. The ports are idle, which keeps that
// time fixed.
//
// The maintenance monitor opens no scrub phase while it expects a commit, so
// it is told of the commit only outside the cycles from the start of the
// slot in window 0 to the opening of the phase. The commits change QOS_AGE
// alone, which no maintenance rule depends on.
task automatic commit_beside_scrub(cfg_t cfg, longint window, longint start,
                                   output longint phase_open);
  logic       [31:0] status;
  logic       [31:0] irq_status;
  bit                done;
  longint            opened;
  reg_write_t        now_list   [$];
  reg_write_t        new_list   [$];

  cfg_writes(active_cfg, now_list);
  cfg_writes(cfg, new_list);
  foreach (new_list[i]) begin
    if (new_list[i].data != now_list[i].data) reg_write(new_list[i].addr, new_list[i].data);
  end
  wait_until(start);
  u_maint.expect_cfg(cfg);
  commit_lo       = now_cycle;
  done            = 1'b0;
  commit_watching = 1'b1;
  opened          = -1;
  fork
    begin
      while (longint'(now_cycle) < window + 1 && !done) @(posedge clk);
      if (!done) begin
        u_maint.cancel_cfg();
        while (!(u_maint.in_scrub[0] && u_maint.phase_index[0] >= 0
                 && longint'(u_maint.scrub_phases[u_maint.phase_index[0]].open) >= window)
               && longint'(now_cycle) < window + 80) begin
          @(posedge clk);
        end
        if (u_maint.in_scrub[0]) begin
          opened = longint'(u_maint.scrub_phases[u_maint.phase_index[0]].open);
        end
        if (!done) u_maint.expect_cfg(cfg);
      end
      commit_watching = 1'b0;
    end
  join_none
  reg_write(RegCtrl, 32'(1) << CtrlCommit);
  for (int unsigned i = 0; i < 2000; i++) begin
    reg_read(RegStatus, status);
    if (!status[0]) break;
    if (i == 1999) test_fail("commit still busy");
  end
  done      = 1'b1;
  commit_hi = now_cycle;
  wait (!commit_watching);
  phase_open = opened;
  active_cfg = cfg;
  u_sb.model.set_cfg(cfg);
  u_bound.reconfigure(cfg);
  u_maint.set_cfg(cfg, commit_lo, commit_hi);
  u_pwr.set_cfg(cfg);
  test_check(commit_code_e'(status[7:4]) == CommitOk, $sformatf(
             "commit beside a scrub line returned code %0d", status[7:4]));
  reg_read(RegIrqStatus, irq_status);
  test_check(irq_status[IrqCommit], "IRQ_STATUS.COMMIT not set at the end of a commit");
  reg_write(RegIrqStatus, 32'(1) << IrqCommit);
endtask

// The commit's PREA steps go in rank order, each after the previous one has
// issued, and ranks 1 and 2 are idle, so their PREAs give the step spacing.
// The commit's PREA of rank 0 is the one that spacing before that of rank 1.
// The slot's own PREA of rank 0 is the other one of the window.
function automatic longint commit_prea_of_rank0(longint after);
  longint rank1;
  longint rank2;
  longint want;
  rank1 = u_maint.first_after(1, CmdPrea, after);
  rank2 = u_maint.first_after(2, CmdPrea, after);
  if (rank1 < 0 || rank2 < rank1) return -1;
  want = rank1 - (rank2 - rank1);
  return u_maint.count_in(0, CmdPrea, want, want) == 1 ? want : -1;
endfunction

// The scrub phase runs from the slot's PREA until scrub_busy falls, after
// the last scrub command. A commit PREA may come before the slot or after the
// phase.
function automatic void check_commit_outside_phase(longint window, longint commit_prea);
  longint slot_prea;
  longint last;
  longint ref_at;
  slot_prea = -1;
  for (
      longint at = u_maint.first_after(0, CmdPrea, window);
      at >= 0 && at <= window + longint'(frame_window(active_cfg));
      at = u_maint.first_after(0, CmdPrea, at)
  ) begin
    if (at != commit_prea) begin
      slot_prea = at;
      break;
    end
  end
  test_check(slot_prea >= 0, $sformatf("no slot PREA of rank 0 after cycle %0d", window));
  if (slot_prea < 0) return;
  ref_at = u_maint.first_after(0, CmdRef, slot_prea);
  last   = scrub_last_command(0, slot_prea, ref_at < 0 ? slot_prea + 1000 : ref_at);
  $display("commit_scrub: slot PREA %0d, commit PREA %0d, last scrub command %0d, REF %0d",
           slot_prea, commit_prea, last, ref_at);
  if (last < 0) return;

  // Commit requests wait from the first cycle of the slot, so the only PREA
  // from w + 4 to the end of the phase is the slot's own
  test_check(u_maint.count_in(0, CmdPrea, window + 4, last) == 1, $sformatf(
             "%0d PREA of rank 0 from cycle %0d to the end of its scrub phase in cycle %0d",
             u_maint.count_in(
                 0, CmdPrea, window + 4, last
             ),
             window + 4,
             last
             ));
  if (commit_prea < 0) return;
  test_check(!(commit_prea >= window + 4 && commit_prea <= last), $sformatf(
             "commit PREA of rank 0 in cycle %0d, inside the slot of cycle %0d before its scrub phase ends in cycle %0d",
             commit_prea,
             window,
             last
             ));
endfunction

task automatic test_commit_scrub();
  /*verilator no_inline_task*/
  cfg_t        cfg;
  longint      act;
  longint      rd;
  longint      lead;
  longint      spread;
  longint      window;
  longint      phase_open;
  int unsigned reached;
  int unsigned phases;

  cfg = scrub_cfg("h3s1", 1024, 1);
  start_watchdog(400000);
  if (!ScrubEnable) begin
    test_fail("commit_scrub needs the scrubber");
    return;
  end
  scrub_bring_up(cfg, 32);

  // Lead of the commit's PREA, after the update slot of window 1
  window            = next_window(1, now_cycle + 200, spread);
  cfg.sched.qos_age = cfg.sched.qos_age + 1;
  commit_beside_scrub(cfg, window + frame_window(cfg), window + 500, phase_open);
  lead = u_maint.first_after(0, CmdPrea, longint'(commit_lo) - 1) - longint'(commit_lo);
  $display("commit_scrub: PREA of rank 0 %0d cycles after the commit write", lead);
  test_check(lead > 0 && lead < frame_window(cfg), "no PREA of rank 0 for the commit");
  if (lead <= 0 || lead >= frame_window(cfg)) return;

  // The scrub ACT of rank 0 comes a few cycles after its slot's PREA
  reached = 0;
  phases  = 0;
  for (int offset = 0; offset <= 12; offset++) begin
    longint start;
    longint prea;
    longint commit_prea;
    window            = next_window(0, now_cycle + lead + 200, spread);
    start             = window + offset - lead;
    cfg.sched.qos_age = cfg.sched.qos_age + 1;
    commit_beside_scrub(cfg, window, start, phase_open);
    scrub_act_rd(0, window - 1, act, rd);
    prea        = u_maint.first_after(0, CmdPrea, longint'(commit_lo) - 1);
    commit_prea = commit_prea_of_rank0(longint'(commit_lo) - 1);
    $display(
        "commit_scrub: offset %0d: window %0d, commit %0d to %0d, scrub ACT %0d, RD %0d, first PREA %0d",
        offset, window, commit_lo, commit_hi, act, rd, prea);
    $display("commit_scrub: rank 0 commands: %s, rank 1 commands: %s", u_maint.commands_in(
             0, window - 20, window + 60), u_maint.commands_in(1, window - 20, window + 60));
    test_check(commit_prea >= 0, $sformatf("no commit PREA of rank 0 after cycle %0d", commit_lo));
    if (act >= 0) begin
      phases++;
      check_commit_outside_phase(window, commit_prea);
    end
    if (act >= 0 && longint'(commit_lo) + lead > act && (rd < 0 || longint'(commit_lo) + lead <= rd))
      reached++;
    if (prea >= 0 && prea < window) lead = prea - longint'(commit_lo);
  end
  $display(
      "commit_scrub: %0d commits timed to end their quiesce between a scrub ACT and its RD, %0d scrub phases checked",
      reached, phases);
  test_check(reached > 0, "no commit was timed between a scrub ACT and its RD");
  test_check(phases == 13, $sformatf("%0d of 13 slots of rank 0 had a scrub line", phases));
  void'(scrub_rows_closed(0));
  scrub_restore();
endtask

// ===========================================================================
// scrub_xsdll: scrub slot right after a self-refresh PHY master slot
// ===========================================================================
// With UPD_SLOT at W the update slot fills window 1, and the refresh slot of
// rank 1 in window 2 follows it at once. The PHY drops its request a few
// cycles before the slot must withdraw the acknowledge, about 24 cycles
// after the slot opens, so the SRX comes just over X_upd cycles before the
// slot ends and tXSDLL runs on into the refresh slot of rank 1.
task automatic test_scrub_xsdll();
  /*verilator no_inline_task*/
  cfg_t        cfg;
  longint      frame;
  longint      rise;
  int          index;
  int unsigned refs;
  int unsigned zqcs;
  int unsigned hold;
  int unsigned reached;

  reached              = 0;
  cfg                  = scrub_cfg("h3s1", 1000, 1);
  cfg.refresh.upd_slot = 10'(frame_window(cfg));
  hold                 = update_slot_len(cfg) - update_sr_exit(cfg) - 24;
  frame                = 8 * frame_window(cfg);
  start_watchdog(400000);
  check_frame_condition(cfg);
  if (!SelfRefresh || !ScrubEnable) begin
    test_fail("scrub_xsdll needs self-refresh and the scrubber");
    return;
  end
  scrub_bring_up(cfg, 32);
  for (int p = 0; p < 6; p++) if (active_cfg.port[p].rank != 1) preload(p, 1, 8);
  axi_wait_all(20000);
  start_background(8'b0011_0011, 1, 8);
  wait_until(now_cycle + frame);

  for (int unsigned k = 0; k < 3; k++) begin
    longint unsigned n;
    dram_loc_t       loc;

    // Correctable error in the next scrub line of rank 1
    while (u_maint.in_scrub[1]) @(posedge clk);
    n = u_maint.walk[1];
    test_check(scrub_good[1].exists(n), "the next scrub line of rank 1 was not written");
    if (!scrub_good[1].exists(n)) break;
    loc = scrub_walk_line(1, n);
    dram_poke(loc, flip_bit(dram_peek(loc), 1, 5));
    scrub_spoiled.push_back(loc);

    phy_request(1'b1, 4'hF, 1'b1, hold, rise);
    test_check(rise >= 0, "PHY master with self-refresh not acknowledged");
    wait_scrub_phase(1, 2 * frame, index);
    test_check(index >= 0, "no scrub phase of rank 1 after the PHY master");
    if (index >= 0) begin
      longint srx;
      longint act;
      longint rd;
      srx = u_maint.last_of(1, CmdSrx);
      scrub_act_rd(1, longint'(u_maint.scrub_phases[index].open) - 1, act, rd);
      $display(
          "scrub_xsdll: grant in cycle %0d, SRX %0d, rank 1 scrub phase %0d to %0d, ACT %0d, RD %0d, %0d writes",
          rise, srx, u_maint.scrub_phases[index].open, u_maint.scrub_phases[index].close, act, rd,
          u_maint.scrub_phases[index].writes);
      // Section 15 gives a slot whose PREA falls inside tXSDLL no scrub phase
      if (srx >= 0 && 4 * (longint'(u_maint.scrub_phases[index].open) - srx)
          < longint'(active_cfg.timing.xsdll)) begin
        reached++;
        test_check(act < 0 || act > longint'(u_maint.scrub_phases[index].close), $sformatf(
                   "scrub ACT of rank 1 in cycle %0d, in a slot whose PREA fell inside tXSDLL", act
                   ));
      end
    end
    wait_until(now_cycle + frame);
  end

  $display("scrub_xsdll: %0d slots of rank 1 with their PREA inside tXSDLL of an SRX", reached);
  test_check(reached > 0, "no slot of rank 1 had its PREA inside tXSDLL of an SRX");

  // ZQCS in every second slot of each hard rank
  wait_until(now_cycle + 2 * frame);
  stop_background();
  for (int r = 0; r < 3; r++) begin
    refs = u_maint.commands(r, CmdRef);
    zqcs = u_maint.commands(r, CmdZqcs);
    $display("scrub_xsdll: rank %0d: %0d REF, %0d ZQCS", r, refs, zqcs);
    test_check(
        zqcs + 1 >= refs / cfg.refresh.zq_interval, $sformatf(
        "rank %0d has %0d ZQCS for %0d REF, interval %0d", r, zqcs, refs, cfg.refresh.zq_interval));
  end
  void'(scrub_rows_closed(1));
  scrub_restore();
  check_max_latency();
endtask
