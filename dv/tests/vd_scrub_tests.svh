// =============================================================================
// vd_scrub_tests.svh : scrubber and maintenance corner tests
// =============================================================================

// ===========================================================================
// Dispatch
// ===========================================================================
task automatic scrub_tests(input string name, output bit found);
  found = 1'b1;
  case (name)
    "scrub_ce":              test_scrub_errors(1'b0);
    "scrub_ue":              test_scrub_errors(1'b1);
    "scrub_rewrite_hazard":  test_scrub_rewrite_hazard();
    "scrub_hard_bound":      test_scrub_hard_bound();
    "scrub_fit_boundary":    test_scrub_fit_boundary();
    "ctrlupd_timeout":       test_ctrlupd_timeout();
    "refresh_close_request": test_refresh_close_request();
    "target3_burst":         test_target3_burst(1'b0);
    "target3_burst_bg":      test_target3_burst(1'b1);
    "target3_single":        test_target3_single();
    "cke_low_traffic":       test_cke_low_traffic();
    "cke_low_commit_init":   test_cke_low_commit_init();
    "init_wake_order":       test_init_wake_order(4'b0010);
    "init_wake_order_02":    test_init_wake_order(4'b0101);
    "pd_refresh":            test_pd_refresh();
    "scrub_walk":            test_scrub_walk();
    "soft_scrub_busy":       test_soft_scrub_busy();
    default:                 found = 1'b0;
  endcase
endtask

// ===========================================================================
// Shared helpers
// ===========================================================================
// Start of the window that holds a cycle, from the frame origin the DFI fits
function automatic longint window_start(longint at);
  longint lo;
  longint hi;
  int     best;
  longint origin;
  longint window;
  longint offset;
  u_maint.feasible_origins(longint'(now_cycle), lo, hi, best, origin);
  if (lo >= 0) origin = lo;
  window = frame_window(active_cfg);
  offset = (at - origin) % window;
  if (offset < 0) offset += window;
  return at - offset;
endfunction

// ===========================================================================
// ctrlupd_timeout: the PHY never acknowledges a controller update
// ===========================================================================
// Each update slot then raises ctrlupd_req for exactly 9 cycles, and the slot
// ends early after it, so hard traffic resumes before the slot's full length.
task automatic test_ctrlupd_timeout();
  /*verilator no_inline_task*/
  cfg_t        cfg;
  int unsigned frame;
  int unsigned first_grant;
  int unsigned bare;
  int unsigned early;

  cfg   = maint_cfg("h3s1", 256, 1'b1, 256);
  frame = 8 * frame_window(cfg);
  start_watchdog(100000);
  check_frame_condition(cfg);
  bring_up(cfg);
  preload_all(1, 8);
  start_background(8'b0011_1111, 1, 8);
  wait_until(now_cycle + frame);

  ctrlupd_ack_mode = CtrlupdAckNone;
  first_grant      = u_maint.grants.size();
  wait_until(now_cycle + 6 * frame);
  ctrlupd_ack_mode = CtrlupdAckModel;
  stop_background();
  wait_until(now_cycle + 64);

  bare  = 0;
  early = 0;
  for (int i = first_grant; i < u_maint.grants.size(); i++) begin
    longint w;
    longint fall;
    longint next;
    if (u_maint.grants[i].kind != u_maint.GrantCtrl || u_maint.grants[i].fall == 0) continue;
    bare++;
    w    = window_start(longint'(u_maint.grants[i].rise));
    fall = longint'(u_maint.grants[i].fall);
    next = u_maint.first_normal_from(fall);
    $display(
        "ctrlupd_timeout: slot from cycle %0d, ctrlupd_req in cycles %0d to %0d, next command %0d",
        w + 1, u_maint.grants[i].rise, fall - 1, next);
    test_check(!u_maint.grants[i].acked,
               "controller update acknowledged with the acknowledge withheld");
    test_check(fall - longint'(u_maint.grants[i].rise) == u_maint.CtrlupdNoAck, $sformatf(
               "unacknowledged ctrlupd_req high %0d cycles, expected %0d",
               fall - longint'(u_maint.grants[i].rise),
               u_maint.CtrlupdNoAck
               ));
    test_check(next < 0 || next >= fall + 5, $sformatf(
               "normal command in cycle %0d, %0d cycles after ctrlupd_req fell", next, next - fall
               ));
    if (next >= 0 && next < w + update_slot_len(active_cfg) + 4) early++;
  end
  $display("ctrlupd_timeout: %0d unacknowledged updates, %0d slots ended early", bare, early);
  test_check(bare >= 5, $sformatf("%0d unacknowledged controller updates in six frames", bare));
  test_check(early > 0, "no update slot ended early after an unacknowledged controller update");
  check_max_latency();
endtask

// ===========================================================================
// refresh_close_request: the slot of rank 0 falls inside a close request
// ===========================================================================
// Each request starts a set number of cycles before the window of rank 0,
// so its PRE, or its PRE and ACT, are decided before the slot and the rest
// after it. The bank holds another row, opened well before the request.
task automatic test_refresh_close_request();
  /*verilator no_inline_task*/
  cfg_t              cfg;
  int unsigned       delay   [2];
  int unsigned       act_cut;
  int unsigned       pre_cut;
  int unsigned       held;
  logic        [3:0] bank;

  cfg = maint_cfg("h3s1", 208, 1'b1, 32);
  start_watchdog(150000);
  check_frame_condition(cfg);
  bring_up(cfg);
  preload_all(1, 8);
  bank = cfg.port[0].bank_tbl[0];
  start_background(8'b0011_1100, 1, 8);
  start_delay(0, 1'b0, port_cell(0, 1, 0, 0), delay[0]);
  start_delay(0, 1'b1, port_cell(0, 1, 1, 0), delay[1]);
  wait_until(now_cycle + 2 * 8 * frame_window(cfg));

  act_cut = 0;
  pre_cut = 0;
  held    = 0;
  for (int k = -1; k <= 24; k++) begin
    longint          w;
    longint          spread;
    longint          start;
    longint          prea;
    longint          refresh;
    bit              write;
    bit              pre_before;
    bit              act_before;
    bit              act_after;
    longint unsigned cas;
    row_t            row;

    // Open another row of the bank first
    write = (k % 2 == 0);
    row   = row_t'(40 + k);
    read_line(0, 8'h23, port_cell(0, 0, 0, 0));
    axi_wait(0, 20000);
    w = next_window(0, now_cycle + 64 + delay[write], spread);
    wait_until(w - longint'(k) - longint'(delay[write]));
    @(negedge clk);
    if (write) write_line(0, 8'h24, port_cell(0, 0, 0, row));
    else read_line(0, 8'h25, port_cell(0, 0, 0, row));
    axi_wait(0, 20000);
    repeat (CmdDelay + 16) @(posedge clk);
    u_bound.settle_port(0);

    // Commands of the bank at the DFI between the start and the CAS
    start      = longint'(u_bound.last_start[0]);
    prea       = u_maint.first_after(0, CmdPrea, start + CmdDelay - 1);
    refresh    = u_maint.first_after(0, CmdRef, prea);
    pre_before = 1'b0;
    act_before = 1'b0;
    act_after  = 1'b0;
    cas        = 0;
    foreach (u_maint.accesses[0][i]) begin
      dram_access_t a;
      a = u_maint.accesses[0][i];
      if (a.scrub || a.bank != bank || longint'(a.cycle) < start + CmdDelay) continue;
      if (a.kind inside {CmdRd, CmdWr} && a.row == row) begin
        cas = a.cycle;
        break;
      end
      if (longint'(a.cycle) < prea && a.kind == CmdPre) pre_before = 1'b1;
      if (longint'(a.cycle) < prea && a.kind == CmdAct && a.row == row) act_before = 1'b1;
      if (longint'(a.cycle) > refresh && a.kind == CmdAct && a.row == row) act_after = 1'b1;
    end
    $display(
        "refresh_close_request: %s %0d cycles before window %0d: PREA %0d, REF %0d, CAS %0d, PRE before %0b, ACT before %0b, ACT after %0b, latency %0d, bound %0d",
        class_name(u_bound.last_class[0]), w - start, w, prea, refresh, cas, pre_before, act_before,
        act_after, u_bound.last_latency[0], class_bound(active_cfg, 0, u_bound.last_class[0]));
    test_check(u_bound.last_class[0] inside {BndCloseRd, BndCloseWr}, $sformatf(
               "request %0d cycles before the window was not a close request", w - start));
    test_check(cas != 0, "no CAS of the placed request at the DFI");
    if (prea >= 0 && refresh > prea && longint'(cas) > refresh) begin
      held++;
      test_check(act_after, "no ACT of the request's row after the slot that held it");
      if (act_before) act_cut++;
      else if (pre_before) pre_cut++;
    end
  end
  $display(
      "refresh_close_request: %0d requests held by the slot, %0d after their ACT, %0d after their PRE only",
      held, act_cut, pre_cut);
  test_check(act_cut > 0, "no slot closed the row a close request had just opened");
  test_check(pre_cut > 0, "no slot fell between the PRE and the ACT of a close request");
  stop_background();
  check_max_latency();
endtask

// ===========================================================================
// Scrub set-up and DRAM access
// ===========================================================================
// Refresh and scrubbing with a window long enough for the scrub lines
function automatic cfg_t scrub_cfg(string map, int unsigned window, int unsigned count);
  cfg_t cfg;
  cfg                     = maint_cfg(map, window, 1'b1, 32);
  cfg.refresh.scrub_en    = 1'b1;
  cfg.refresh.scrub_count = 4'(count);
  return cfg;
endfunction

function automatic void dram_poke(dram_loc_t loc, dram_line_t line);
  case (loc.rank)
    0:       u_phy.g_rank[0].u_dram.poke_line(loc.bg, loc.ba, loc.row, loc.col, line);
    1:       u_phy.g_rank[1].u_dram.poke_line(loc.bg, loc.ba, loc.row, loc.col, line);
    2:       u_phy.g_rank[2].u_dram.poke_line(loc.bg, loc.ba, loc.row, loc.col, line);
    default: u_phy.g_rank[3].u_dram.poke_line(loc.bg, loc.ba, loc.row, loc.col, line);
  endcase
endfunction

// Byte address of a DRAM line through an enabled port that reaches it, with
// port -1 when none does
function automatic void port_of_loc(dram_loc_t loc, output int port, output addr_t addr);
  port = -1;
  addr = '0;
  for (int p = 0; p < NumPorts; p++) begin
    port_cfg_t       pc;
    longint unsigned line;
    pc = active_cfg.port[p];
    if (!pc.enable) continue;
    if (pc.hard) begin
      int unsigned n;
      if (pc.rank != loc.rank) continue;
      n = (pc.banks_log2 > 4) ? 4 : pc.banks_log2;
      for (int e = 0; e < (1 << n); e++) begin
        if (pc.bank_tbl[e] == {loc.bg, loc.ba}) begin
          line = (longint'(loc.row) << (n + LineColWidth)) | (longint'(loc.col) << n) | e;
          port = p;
          addr = window_base(pc) + addr_t'(line * LineBytes);
          return;
        end
      end
    end else begin
      soft_map_t m;
      m = active_cfg.soft_map;
      for (int n = 0; n < (1 << m.rank_bits) && n < NumRanks; n++) begin
        if (m.rank_tbl[n] != loc.rank) continue;
        line = (longint'(loc.col) << m.col_pos) | (longint'(loc.bg) << m.bg_pos)
            | (longint'(loc.ba) << m.ba_pos) | (longint'(loc.row) << m.row_pos)
            | (longint'(n) << m.rank_pos);
        port = p;
        addr = window_base(pc) + addr_t'(line * LineBytes);
        return;
      end
    end
  end
endfunction

// Good image of the first walk lines of each rank, written through the ports
dram_line_t scrub_good[int unsigned][longint unsigned];

// Lines a test leaves with errors in the DRAM are given their good data
// back before the image check at the end
dram_loc_t scrub_spoiled[$];

task automatic scrub_restore();
  foreach (scrub_spoiled[i]) begin
    dram_loc_t loc;
    loc = scrub_spoiled[i];
    for (longint unsigned n = 0; n < scrub_good[loc.rank].size(); n++) begin
      if (scrub_walk_line(loc.rank, n) == loc) dram_poke(loc, scrub_good[loc.rank][n]);
    end
  end
  scrub_spoiled.delete();
endtask

function automatic dram_line_t flip_bit(dram_line_t line, int beat, int bit_index);
  line[BeatWidth*beat+bit_index] = ~line[BeatWidth*beat+bit_index];
  return line;
endfunction

// The frame starts with the commit of the scrub configuration, after the
// first lines of every rank hold data written through the ports
task automatic scrub_bring_up(cfg_t cfg, int unsigned lines);
  cfg_t quiet;
  quiet                  = cfg;
  quiet.timing.refi      = '0;
  quiet.refresh.ref_en   = 1'b0;
  quiet.refresh.scrub_en = 1'b0;
  quiet.refresh.upd_slot = '0;
  test_check(frame_window(quiet) == 0, "the set-up configuration has a refresh frame");
  bring_up(quiet);
  reg_write(RegIrqEnable, 32'h3F);
  for (int r = 0; r < NumRanks; r++) begin
    for (int unsigned i = 0; i < lines; i++) begin
      int    port;
      addr_t addr;
      port_of_loc(scrub_walk_line(r, i), port, addr);
      if (port >= 0) write_line(port, 8'h40, addr);
    end
  end
  axi_wait_all(20000);
  repeat (64) @(posedge clk);
  for (int r = 0; r < NumRanks; r++) begin
    for (int unsigned i = 0; i < lines; i++) scrub_good[r][i] = dram_peek(scrub_walk_line(r, i));
  end
  recommit(cfg);
  reg_write(RegIrqStatus, 32'h3F);
endtask

// Wait until a scrub phase of a rank that opens after now has ended with its
// REF, and return its index in the monitor's list, or -1
task automatic wait_scrub_phase(int unsigned rank, int unsigned max_cycles, output int index);
  int first;
  first = u_maint.scrub_phases.size();
  index = -1;
  for (int unsigned n = 0; n < max_cycles; n++) begin
    for (int k = first; k < u_maint.scrub_phases.size(); k++) begin
      if (u_maint.scrub_phases[k].rank == rank && u_maint.scrub_phases[k].close != 0
          && u_maint.scrub_phases[k].close_kind == CmdRef) begin
        index = k;
        return;
      end
    end
    @(posedge clk);
  end
endtask

// Scrub WR of a line inside a phase
function automatic bit scrub_rewrote(int unsigned rank, dram_loc_t loc, longint unsigned lo,
                                     longint unsigned hi);
  foreach (u_maint.accesses[rank][i]) begin
    dram_access_t a;
    a = u_maint.accesses[rank][i];
    if (a.cycle < lo || a.cycle > hi) continue;
    if (a.scrub && a.kind == CmdWr && a.bank == {loc.bg, loc.ba} && a.row == loc.row
        && a.col == loc.col)
      return 1'b1;
  end
  return 1'b0;
endfunction

task automatic check_ecc_log(bit ue, dram_loc_t loc, int beat, logic [EccWidth-1:0] syndrome);
  logic [31:0] log0;
  logic [31:0] log1;
  reg_read(ue ? RegUeLog0 : RegCeLog0, log0);
  reg_read(ue ? RegUeLog1 : RegCeLog1, log1);
  test_check(
      log0[0] && log0[5:4] == loc.rank && log0[9:8] == loc.bg && log0[13:12] == loc.ba
               && log0[18:16] == beat && log0[31:24] == syndrome && log1[16:0] == loc.row
               && log1[26:20] == loc.col,
      $sformatf(
      "%s log %08h %08h, expected rank %0d bg %0d ba %0d beat %0d syndrome %02h row %0d column %0d",
      ue ? "UE" : "CE",
      log0,
      log1,
      loc.rank,
      loc.bg,
      loc.ba,
      beat,
      syndrome,
      loc.row,
      loc.col
      ));
  reg_write(ue ? RegUeLog0 : RegCeLog0, 32'h1);
endtask

// ===========================================================================
// scrub_ce and scrub_ue: planted errors found by the walk
// ===========================================================================
// Errors are planted in the lines the next slot of a rank will read, one
// rank after the other, and each slot is checked before the next plant.
typedef struct {
  int unsigned rank;
  int unsigned line;     // offset in the slot
  int unsigned beat;
  int          bits[2];  // bit indices in the 72-bit beat, -1 when unused
} plant_t;

task automatic scrub_slot_case(string what, int unsigned rank, plant_t plants[$]);
  cfg_t                           cfg;
  longint unsigned                first;
  int                             index;
  logic            [        31:0] ce_before;
  logic            [        31:0] ue_before;
  logic            [        31:0] value;
  int unsigned                    ce_lines;
  int unsigned                    ue_lines;
  int                             log_line  [2];
  int                             log_beat  [2];
  logic            [EccWidth-1:0] log_syn   [2];
  dram_line_t                     want      [int unsigned];
  bit                             rewrite   [int unsigned];
  scrub_phase_t                   ph;

  // The plant follows the walk position in the same time step, so that no
  // scrub read can come between
  cfg = active_cfg;
  reg_read(RegCeCount, ce_before);
  reg_read(RegUeCount, ue_before);
  while (u_maint.in_scrub[rank]) @(posedge clk);
  first    = u_maint.walk[rank];

  // Lines the slot reads, with their errors
  log_line = '{-1, -1};
  ce_lines = 0;
  ue_lines = 0;
  for (int unsigned i = 0; i < cfg.refresh.scrub_count; i++) begin
    dram_loc_t                  loc;
    dram_line_t                 line;
    int                         low_beat[         2];
    logic       [BeatWidth-1:0] mask    [BurstBeats];
    loc = scrub_walk_line(rank, first + i);
    test_check(scrub_good[rank].exists(first + i),
               "the slot reads a line the set-up did not write");
    line = scrub_good[rank][first+i];
    foreach (mask[b]) mask[b] = '0;
    foreach (plants[k]) begin
      if (plants[k].line != i) continue;
      foreach (plants[k].bits[j]) begin
        if (plants[k].bits[j] < 0) continue;
        line                                    = flip_bit(line, plants[k].beat, plants[k].bits[j]);
        mask[plants[k].beat][plants[k].bits[j]] = ~mask[plants[k].beat][plants[k].bits[j]];
      end
    end
    low_beat = '{-1, -1};
    foreach (mask[b]) begin
      int n;
      n = $countones(mask[b]);
      if (n == 1 && low_beat[0] < 0) low_beat[0] = b;
      if (n == 2 && low_beat[1] < 0) low_beat[1] = b;
    end
    dram_poke(loc, line);
    if (line != scrub_good[rank][first+i]) scrub_spoiled.push_back(loc);

    // Uncorrectable wins over corrected beats of the same line
    if (!EccEnable || !cfg.ecc.ecc_en || !ScrubEnable) begin
      want[i]    = line;
      rewrite[i] = 1'b0;
    end else if (low_beat[1] >= 0) begin
      want[i]    = line;
      rewrite[i] = 1'b0;
      ue_lines++;
      if (log_line[1] < 0) begin
        log_line[1] = i;
        log_beat[1] = low_beat[1];
        log_syn[1]  = ecc_syndrome(mask[low_beat[1]]);
      end
    end else if (low_beat[0] >= 0) begin
      want[i]    = scrub_good[rank][first+i];
      rewrite[i] = 1'b1;
      ce_lines++;
      if (log_line[0] < 0) begin
        log_line[0] = i;
        log_beat[0] = low_beat[0];
        log_syn[0]  = ecc_syndrome(mask[low_beat[0]]);
      end
    end else begin
      want[i]    = line;
      rewrite[i] = 1'b0;
    end
  end

  // Without the scrubber the slot reads nothing, so one frame is enough
  if (!ScrubEnable) begin
    wait_until(now_cycle + 8 * frame_window(cfg));
    test_check(u_maint.walk[rank] == first, $sformatf(
               "%s: rank %0d scrubbed in BUILD=min", what, rank));
    foreach (want[i]) begin
      test_check(dram_peek(scrub_walk_line(rank, first + i)) == want[i], $sformatf(
                 "%s: line %0d of rank %0d changed in BUILD=min", what, first + i, rank));
    end
    return;
  end

  wait_scrub_phase(rank, 3 * 8 * frame_window(cfg), index);
  test_check(index >= 0, $sformatf("%s: no scrub phase of rank %0d within three frames", what, rank
             ));
  if (index < 0) return;
  ph = u_maint.scrub_phases[index];
  repeat (16) @(posedge clk);
  $display("%s: rank %0d lines %0d to %0d scrubbed from cycle %0d to %0d, %0d reads, %0d rewrites",
           what, rank, first, first + cfg.refresh.scrub_count - 1, ph.open, ph.close, ph.reads,
           ph.writes);

  // The lines in the DRAM
  test_check(u_maint.walk[rank] == first + cfg.refresh.scrub_count, $sformatf(
             "%s: walk of rank %0d at line %0d after the slot, expected %0d",
             what,
             rank,
             u_maint.walk[rank],
             first + cfg.refresh.scrub_count
             ));
  foreach (want[i]) begin
    dram_loc_t loc;
    bit        wrote;
    loc   = scrub_walk_line(rank, first + i);
    wrote = scrub_rewrote(rank, loc, ph.open, ph.close);
    test_check(wrote == rewrite[i], $sformatf(
               "%s: line %0d of rank %0d %s, expected %s",
               what,
               first + i,
               rank,
               wrote ? "rewritten" : "not rewritten",
               rewrite[i] ? "a rewrite" : "none"
               ));
    test_check(dram_peek(loc) == want[i], $sformatf(
               "%s: line %0d of rank %0d holds %s after the slot",
               what,
               first + i,
               rank,
               dram_peek(
                   loc
               ) == scrub_good[rank][first+i] ? "its good data" : "other data"
               ));
  end

  // Counters, logs and interrupt
  reg_read(RegCeCount, value);
  test_check(value == ce_before + ce_lines, $sformatf(
             "%s: CE_COUNT %0d, expected %0d", what, value, ce_before + ce_lines));
  reg_read(RegUeCount, value);
  test_check(value == ue_before + ue_lines, $sformatf(
             "%s: UE_COUNT %0d, expected %0d", what, value, ue_before + ue_lines));
  reg_read(RegIrqStatus, value);
  test_check(value[IrqEccCe] == (ce_lines > 0) && value[IrqEccUe] == (ue_lines > 0), $sformatf(
             "%s: IRQ_STATUS %08h with %0d CE and %0d UE lines", what, value, ce_lines, ue_lines));
  test_check(irq == (ce_lines + ue_lines > 0), $sformatf("%s: irq_o %0b", what, irq));
  for (int u = 0; u < 2; u++) begin
    if (log_line[u] >= 0) begin
      check_ecc_log(u == 1, scrub_walk_line(rank, first + log_line[u]), log_beat[u], log_syn[u]);
    end else begin
      reg_read(u == 1 ? RegUeLog0 : RegCeLog0, value);
      test_check(!value[0], $sformatf(
                 "%s: %s log valid with no such line", what, u == 1 ? "UE" : "CE"));
    end
  end
  reg_write(RegIrqStatus, 32'h3F);
  repeat (4) @(posedge clk);
  test_check(!irq, "irq_o high after the status was cleared");
endtask

task automatic test_scrub_errors(bit uncorrectable);
  /*verilator no_inline_task*/
  cfg_t   cfg;
  plant_t plants[$];
  string  name;

  cfg  = scrub_cfg("h3s1", 1024, 4);
  name = uncorrectable ? "scrub_ue" : "scrub_ce";
  start_watchdog(300000);
  check_frame_condition(cfg);
  $display("%s: T_line %0d nCK, slot of rank 0 %0d cycles, window %0d", name, scrub_line_time(cfg),
           refresh_slot_len(cfg, 0), frame_window(cfg));
  if (ScrubEnable) begin
    test_check(scrub_line_time(cfg) == 612, $sformatf(
               "T_line %0d nCK, the specification gives 612 for DDR4-3200 with four ranks",
               scrub_line_time(
                   cfg
               )
               ));
  end
  test_check(expected_commit(cfg) == CommitOk, "the model refuses the scrub configuration");
  scrub_bring_up(cfg, 64);

  if (!uncorrectable) begin
    // A data bit, and a check bit alone, in one slot of hard rank 0
    plants = '{
        '{rank: 0, line: 1, beat: 3, bits: '{17, -1}},
        '{rank: 0, line: 2, beat: 0, bits: '{66, -1}}
    };
    scrub_slot_case(name, 0, plants);
    // Two beats of one line: one event, the lower beat logged
    plants = '{
        '{rank: 1, line: 0, beat: 5, bits: '{3, -1}},
        '{rank: 1, line: 0, beat: 1, bits: '{40, -1}}
    };
    scrub_slot_case(name, 1, plants);
    plants = '{'{rank: 2, line: 3, beat: 7, bits: '{63, -1}}};
    scrub_slot_case(name, 2, plants);
    // The soft rank
    plants = '{'{rank: 3, line: 2, beat: 4, bits: '{9, -1}}};
    scrub_slot_case(name, 3, plants);
    // A clean slot rewrites nothing
    plants.delete();
    scrub_slot_case(name, 0, plants);
  end else begin
    // Two bits in beat 6 and one in beat 1: uncorrectable, beat 6 logged
    plants = '{
        '{rank: 0, line: 2, beat: 6, bits: '{5, 50}},
        '{rank: 0, line: 2, beat: 1, bits: '{12, -1}}
    };
    scrub_slot_case(name, 0, plants);
    // A correctable and an uncorrectable line in one slot of the soft rank
    plants = '{
        '{rank: 3, line: 0, beat: 2, bits: '{30, -1}},
        '{rank: 3, line: 3, beat: 0, bits: '{1, 70}}
    };
    scrub_slot_case(name, 3, plants);
    plants = '{'{rank: 2, line: 1, beat: 4, bits: '{8, 9}}};
    scrub_slot_case(name, 2, plants);

    // A port read of the line left uncorrectable gets SLVERR
    if (ScrubEnable) begin
      int           port;
      addr_t        addr;
      logic  [31:0] value;
      port_of_loc(scrub_walk_line(0, 2), port, addr);
      u_sb.model.expect_line_error(port, line_of(addr), 1'b0, RespSlvErr);
      read_line(port, 8'h41, addr);
      axi_wait(port, 20000);
      reg_read(RegUeCount, value);
      test_check(value == 4, $sformatf("UE_COUNT %0d after the port read, expected 4", value));
    end
  end
  scrub_restore();
  check_max_latency();
endtask

// ===========================================================================
// scrub_rewrite_hazard: a port write to a line the next slot rewrites
// ===========================================================================
// The line carries a planted single-bit error, so the scrubber rewrites it
// with its old data corrected. A port write to the same line is posted just
// before the slot or while the slot runs, and the line must end with the
// port's data whichever comes first.
typedef enum int {
  HazardBeforeSlot,
  HazardInSlot
} hazard_e;

task automatic hazard_case(int unsigned rank, hazard_e kind, int offset, int unsigned delay,
                           output bit held);
  longint unsigned first;
  dram_loc_t       loc;
  int              port;
  addr_t           addr;
  data_t           data    [$];
  strb_t           strb    [$];
  dram_line_t      want;
  int              index;
  scrub_phase_t    ph;
  longint          port_wr;
  bit              ecc_on;
  bit              rewrote;

  // The second line of the next slot, with an error
  while (u_maint.in_scrub[rank]) @(posedge clk);
  first = u_maint.walk[rank];
  loc   = scrub_walk_line(rank, first + 1);
  port_of_loc(loc, port, addr);
  test_check(port >= 0 && scrub_good[rank].exists(first + 1), "no port reaches the scrubbed line");
  dram_poke(loc, flip_bit(dram_peek(loc), 2, 21));

  // The port's line and its image in the DRAM
  ecc_on = EccEnable && active_cfg.ecc.ecc_en;
  for (int b = 0; b < 2; b++) begin
    data_t beat;
    for (int w = 0; w < AxiDataWidth / 32; w++) beat[32*w+:32] = $urandom;
    data.push_back(beat);
    strb.push_back('1);
  end
  for (int k = 0; k < BurstBeats; k++) begin
    logic [DataWidth-1:0] word;
    word                         = data[k/4][DataWidth*(k%4)+:DataWidth];
    want[BeatWidth*k+:BeatWidth] = {ecc_on ? ecc_encode(word) : 8'h00, word};
  end

  // Post relative to the window of a hard rank or to the scrub phase
  if (kind == HazardBeforeSlot) begin
    longint w;
    longint spread;
    w = next_window(2 * rank, now_cycle + 64 + delay, spread);
    wait_until(w - longint'(offset) - longint'(delay));
  end else begin
    @(posedge clk iff scrub_phase[rank]);
    repeat (offset) @(posedge clk);
  end
  @(negedge clk);
  axi_write(port, 8'h50, addr, 8'd1, 3'd5, BurstIncr, data, strb);
  axi_wait(port, 20000);
  wait_scrub_phase_of(rank, first, 2 * 8 * frame_window(active_cfg), index);
  test_check(index >= 0, $sformatf("no scrub slot of rank %0d read line %0d", rank, first + 1));
  if (index < 0) return;
  ph = u_maint.scrub_phases[index];
  repeat (32) @(posedge clk);

  // The port's WR of the line is on the DFI before the slot or after its REF
  port_wr = -1;
  foreach (u_maint.accesses[rank][i]) begin
    dram_access_t a;
    a = u_maint.accesses[rank][i];
    if (!a.scrub && a.kind == CmdWr && a.bank == {loc.bg, loc.ba} && a.row == loc.row
        && a.col == loc.col && longint'(a.cycle) > longint'(ph.open) - 2000) begin
      port_wr = longint'(a.cycle);
    end
  end
  rewrote = scrub_rewrote(rank, loc, ph.open, ph.close);
  held    = port_wr > longint'(ph.close);
  $display(
      "scrub_rewrite_hazard: rank %0d %s %0d: scrub from cycle %0d to %0d, rewrite %0b, port WR in cycle %0d",
      rank, kind == HazardBeforeSlot ? "write before the window by" : "write after the PREA by",
      offset, ph.open, ph.close, rewrote, port_wr);
  test_check(port_wr >= 0 && (port_wr < longint'(ph.open) || held), $sformatf(
             "port WR of the scrubbed line in cycle %0d, scrub phase %0d to %0d",
             port_wr,
             ph.open,
             ph.close
             ));
  test_check(!held || rewrote,
             "a port write held by the slot, but no rewrite of the planted error");
  test_check(dram_peek(loc) == want, $sformatf(
             "line %0d of rank %0d does not hold the port's data after the slot (%s)",
             first + 1,
             rank,
             dram_peek(
                 loc
             ) == scrub_good[rank][first+1] ? "old data" : "other data"
             ));

  // A port read returns the port's data
  read_line(port, 8'h51, addr);
  axi_wait(port, 20000);
endtask

// First scrub phase of a rank that reads a walk line from a position on
task automatic wait_scrub_phase_of(int unsigned rank, longint unsigned first,
                                   int unsigned max_cycles, output int index);
  index = -1;
  for (int unsigned n = 0; n < max_cycles; n++) begin
    if (!u_maint.in_scrub[rank] && u_maint.walk[rank] > first + 1) begin
      for (int k = u_maint.scrub_phases.size() - 1; k >= 0; k--) begin
        if (u_maint.scrub_phases[k].rank == rank && u_maint.scrub_phases[k].close != 0) begin
          index = k;
          return;
        end
      end
    end
    @(posedge clk);
  end
endtask

task automatic test_scrub_rewrite_hazard();
  /*verilator no_inline_task*/
  cfg_t        cfg;
  int unsigned delay;
  int unsigned held        [NumRanks];
  int          hard_offsets[       $];
  int          soft_offsets[       $];

  cfg = scrub_cfg("h3s1", 1024, 4);
  start_watchdog(400000);
  check_frame_condition(cfg);
  scrub_bring_up(cfg, 64);
  if (!ScrubEnable) begin
    test_fail("scrub_rewrite_hazard needs the scrubber of the full build");
    return;
  end
  start_delay(0, 1'b1, port_cell(0, 7, 9, 3), delay);

  // Hard rank 0: just before the window, and after the slot's PREA
  held         = '{default: 0};
  hard_offsets = '{1, 0};
  foreach (hard_offsets[i]) begin
    bit h;
    hazard_case(0, HazardBeforeSlot, hard_offsets[i], delay, h);
    held[0] += h;
  end
  hard_offsets = '{0, 8, 40};
  foreach (hard_offsets[i]) begin
    bit h;
    hazard_case(0, HazardInSlot, hard_offsets[i], 0, h);
    held[0] += h;
  end

  // Soft rank 3: its slot depends on its refresh credit, so the write
  // follows the slot's PREA
  soft_offsets = '{0, 8, 40};
  foreach (soft_offsets[i]) begin
    bit h;
    hazard_case(3, HazardInSlot, soft_offsets[i], 0, h);
    held[3] += h;
  end
  $display("scrub_rewrite_hazard: %0d writes held by a hard slot, %0d by a soft slot", held[0],
           held[3]);
  test_check(held[0] > 0 && held[3] > 0,
             "no port write was held by the slot that rewrote its line");
  scrub_restore();
  check_max_latency();
endtask

// ===========================================================================
// scrub_hard_bound: refresh, scrub and power-down under hard random traffic
// ===========================================================================
typedef struct {
  dram_loc_t  loc;
  dram_line_t clean;
  dram_line_t spoiled;
} planted_t;

bit planting;
planted_t planted[$];

// A single-bit error in the second line of each next slot of the ranks
task automatic scrub_planter(logic [NumRanks-1:0] ranks);
  longint seen[NumRanks];
  seen = '{default: -1};
  while (planting) begin
    for (int r = 0; r < NumRanks; r++) begin
      planted_t p;
      if (!ranks[r] || u_maint.in_scrub[r] || longint'(u_maint.walk[r]) == seen[r]) continue;
      seen[r]   = longint'(u_maint.walk[r]);
      p.loc     = scrub_walk_line(r, u_maint.walk[r] + 1);
      p.clean   = dram_peek(p.loc);
      p.spoiled = flip_bit(p.clean, seen[r] % BurstBeats, 7 * (seen[r] % 10));
      dram_poke(p.loc, p.spoiled);
      planted.push_back(p);
    end
    @(posedge clk);
  end
endtask

// A planted error that neither the scrubber nor a port write removed is
// taken out before the image check
function automatic void unplant();
  foreach (planted[i]) begin
    if (dram_peek(planted[i].loc) == planted[i].spoiled)
      dram_poke(planted[i].loc, planted[i].clean);
  end
  planted.delete();
endfunction

task automatic test_scrub_hard_bound();
  /*verilator no_inline_task*/
  cfg_t        cfg;
  int unsigned phases;
  int unsigned reads    [NumRanks];
  int unsigned rewrites;
  int unsigned pde;

  cfg             = scrub_cfg("h3s1", 640, 2);
  cfg.pwr.pd_en   = 4'b0111;
  cfg.pwr.pd_idle = 16'd8;
  set_pd_budget(cfg);
  start_watchdog(500000);
  check_frame_condition(cfg);
  test_check(expected_commit(cfg) == CommitOk, "the model refuses the configuration");
  bring_up(cfg);

  // Single-bit errors ahead of the walk of every hard rank, while the ports
  // write the same rows
  preload_all(2, 9);
  random_knobs(30);
  planting = ScrubEnable && EccEnable;
  fork
    scrub_planter(3'b111);
  join_none
  traffic_all(200, 2, 8);
  planting = 1'b0;
  repeat (2) @(posedge clk);
  unplant();

  phases   = 0;
  rewrites = 0;
  reads    = '{default: 0};
  foreach (u_maint.scrub_phases[i]) begin
    if (u_maint.scrub_phases[i].reads == 0) continue;
    phases++;
    reads[u_maint.scrub_phases[i].rank] += u_maint.scrub_phases[i].reads;
    rewrites += u_maint.scrub_phases[i].writes;
  end
  pde = 0;
  for (int r = 0; r < 3; r++) pde += u_maint.commands(r, CmdPde);
  $display(
      "scrub_hard_bound: %0d scrub slots, lines read per rank %0d %0d %0d %0d, %0d rewrites, %0d PDE",
      phases, reads[0], reads[1], reads[2], reads[3], rewrites, pde);
  if (ScrubEnable) begin
    for (int r = 0; r < 3; r++) begin
      test_check(reads[r] >= 2 * cfg.refresh.scrub_count, $sformatf(
                 "hard rank %0d scrubbed %0d lines, fewer than two slots", r, reads[r]));
    end
    test_check(rewrites > 0, "no scrub rewrite under traffic");
  end
  test_check(pde > 0, "no power-down entry of a hard rank under the traffic");
  check_max_latency();
  check_counters();
endtask

// ===========================================================================
// scrub_fit_boundary: a refresh slot of W and of W + 1 cycles
// ===========================================================================
// The slot with one scrub line is made one cycle longer than the window,
// then exactly as long, with the budget of rank 1 short so that the second
// commit is refused either way and the active configuration stays.
task automatic test_scrub_fit_boundary();
  /*verilator no_inline_task*/
  cfg_t good;
  cfg_t bad;

  good = make_cfg("h4");
  start_watchdog(100000);
  bring_up(good);
  shadow_cfg = good;
  reg_write(RegIrqEnable, 32'(1) << IrqCommit);

  bad                     = good;
  bad.refresh.ref_en      = 1'b1;
  bad.refresh.scrub_en    = 1'b1;
  bad.refresh.scrub_count = 4'd1;
  bad.timing.refi         = 16'(32 * (refresh_slot_need(bad, 0) - 1));
  $display("scrub_fit_boundary: T_line %0d nCK, slot %0d cycles, W %0d", scrub_line_time(bad),
           refresh_slot_need(bad, 0), frame_window(bad));
  refuse("slot one cycle over the window", bad, ScrubEnable ? CommitScrubFit : CommitOk);

  bad                     = good;
  bad.refresh.ref_en      = 1'b1;
  bad.refresh.scrub_en    = 1'b1;
  bad.refresh.scrub_count = 4'd1;
  bad.pwr.pd_en[1]        = 1'b1;
  bad.pwr.hard_bound[1]   = 16'd100;
  bad.pwr.hard_budget[1]  = 16'd100;
  bad.timing.refi         = 16'(32 * refresh_slot_need(bad, 1));
  refuse("slot of exactly the window, budget short", bad, CommitPdBudget);
endtask

// ===========================================================================
// target3_burst and target3_single: target 3 under other idle patterns
// ===========================================================================
// Both keep the soft rank settings, the warm-up and the measurement of
// target3_idle. In target3_burst each soft port posts one 1 KiB INCR burst
// every 352 cycles, so its data channel carries a beat in 32 of 352 cycles.
// Map h3s1 places the 16 lines of such a burst in one bank. target3_burst_bg
// posts the same bursts on a soft map with the bank group in the lowest line
// offset bits, so a burst takes four lines in one bank of each bank group,
// and each burst starts at line column 0 of a random bank and row.
// In target3_single each soft port has one 64-byte access to a random line
// at a time, read or write, and then stays idle nine times as long as the
// access took from its post to its response.
localparam int unsigned T3Warmup = 10000;
localparam int unsigned T3Window = 30000;
localparam int unsigned T3BurstPeriod = 352;

function automatic cfg_t target3_cfg();
  cfg_t cfg;
  cfg = soft_refresh_cfg("h3s1");
  target_sched(cfg);
  cfg.pwr.pd_en   = 4'b1000;
  cfg.pwr.pd_idle = 16'd0;
  cfg.pwr.sr_en   = SelfRefresh ? 4'b1000 : 4'b0000;
  cfg.pwr.sr_idle = 20'd4096;
  return cfg;
endfunction

task automatic target3_report(string pattern, real open_share[2]);
  real residency;
  real load_share;
  residency  = u_pwr.residency(3);
  load_share = u_pwr.idle_load_share();
  for (int p = 0; p < 2; p++) begin
    $display("target 3 %s: port %0d: beats in %0.1f %% of %0d cycles, an access open in %0.1f %%",
             pattern, 6 + p, 100.0 * u_pwr.beat_share(6 + p), u_pwr.cycles_total,
             100.0 * open_share[p]);
  end
  $display("target 3 %s: CKE-low residency of rank 3 %0.1f %%, target at least 85 %%", pattern,
           100.0 * residency);
  $display("target 3 %s: %0d loads in %0d idle cycles (%0.1f %%), target at most 10 %%", pattern,
           u_pwr.idle_loads, u_pwr.idle_cycles, 100.0 * load_share);
  for (int unsigned k = 0; k < NumLoadNames; k++) begin
    if (u_pwr.idle_load_hits[k] != 0) begin
      $display("target 3 %s: %0d idle-cycle loads of %s", pattern, u_pwr.idle_load_hits[k],
               load_name(k));
    end
  end
  test_check(residency >= 0.85, $sformatf("CKE-low residency %0.3f below 0.85", residency));
  test_check(u_pwr.idle_cycles > 0, "no idle cycle in the measurement");
  test_check(u_pwr.loads_total > 0, "no load signal was seen high, so the count shows nothing");
  test_check(load_share <= 0.10, $sformatf("idle-cycle load share %0.3f above 0.10", load_share));
endtask

// Soft line offset of target3_burst_bg: bg, col[6:0], ba, row
function automatic void target3_spread_map(ref cfg_t cfg);
  cfg.soft_map.bg_pos  = 6'd0;
  cfg.soft_map.col_pos = 6'd2;
  cfg.soft_map.ba_pos  = 6'd9;
  cfg.soft_map.row_pos = 6'd11;
endfunction

// Burst start of a port: one bank of each bank group on the spread map
function automatic addr_t target3_burst_start(int unsigned port, bit spread, int unsigned bank,
                                              int unsigned row);
  if (spread) return soft_cell(port, 0, 0, bank, row, 0);
  return soft_cell(port, 0, bank % 4, bank / 4, row, 0);
endfunction

task automatic test_target3_burst(bit spread);
  /*verilator no_inline_task*/
  cfg_t            cfg;
  soft_region_t    region;
  longint unsigned busy      [2];
  longint unsigned start;
  real             open_share[2];
  string           pattern;

  cfg = target3_cfg();
  if (spread) target3_spread_map(cfg);
  pattern = spread ? "burst_bg" : "burst";
  start_watchdog(200000);
  bring_up(cfg);
  region = '{selects: 1, banks: 4, rows: 2, cols: 16};
  if (spread) begin
    for (int unsigned p = 6; p < 8; p++) begin
      for (int unsigned b = 0; b < region.banks; b++) begin
        for (int unsigned r = 0; r < region.rows; r++) begin
          soft_write(p, 8'hF0, target3_burst_start(p, 1'b1, b, r), 8'd31, 3'd5, BurstIncr, 1'b0,
                     4'd0);
        end
      end
      axi_wait(p, 200000);
    end
  end else begin
    soft_preload(6, region);
    soft_preload(7, region);
  end

  busy  = '{0, 0};
  start = now_cycle + T3Warmup;
  while (now_cycle < start + T3Window) begin
    longint unsigned from;
    bit              measure;
    measure = now_cycle >= start;
    if (measure && !u_pwr.measuring) u_pwr.start();
    from = now_cycle;
    for (int p = 0; p < 2; p++) begin
      int unsigned bank;
      addr_t       addr;
      bank = $urandom_range(region.banks - 1);
      addr = target3_burst_start(6 + p, spread, bank, $urandom_range(region.rows - 1));
      if ($urandom_range(1) == 0)
        soft_write(6 + p, 8'h61, addr, 8'd31, 3'd5, BurstIncr, 1'b0, 4'd0);
      else soft_read(6 + p, 8'h62, addr, 8'd31, 3'd5, BurstIncr, 4'd0);
    end
    fork
      begin
        axi_wait(6, 20000);
        if (measure) busy[0] += now_cycle - from;
      end
      begin
        axi_wait(7, 20000);
        if (measure) busy[1] += now_cycle - from;
      end
    join
    test_check(
        now_cycle < from + T3BurstPeriod, $sformatf(
        "bursts posted in cycle %0d took %0d cycles, longer than the period", from, now_cycle - from
        ));
    while (now_cycle < from + T3BurstPeriod) @(posedge clk);
  end
  u_pwr.stop();

  for (int p = 0; p < 2; p++) begin
    open_share[p] = real'(busy[p]) / real'(u_pwr.cycles_total);
    test_check(u_pwr.beat_share(6 + p) <= 0.10, $sformatf(
               "port %0d carried beats in %0.3f of the cycles, more than 10 %%",
               6 + p,
               u_pwr.beat_share(
                   6 + p
               )
               ));
  end
  target3_report(pattern, open_share);
  check_counters();
endtask

// One 64-byte access at a time, each followed by nine times its own time
bit t3_stop;
longint unsigned t3_open[2];
longint unsigned t3_from;

task automatic target3_single_port(int unsigned port, soft_region_t region);
  repeat ($urandom_range(200)) @(posedge clk);
  while (!t3_stop) begin
    longint unsigned from;
    longint unsigned took;
    int unsigned     bank;
    addr_t           addr;
    from = now_cycle;
    bank = $urandom_range(region.banks - 1);
    addr = soft_cell(
        port,
        0,
        bank % 4,
        bank / 4,
        $urandom_range(
            region.rows - 1
        ),
        $urandom_range(
            region.cols - 1)
    );
    if ($urandom_range(1) == 0) soft_write_line(port, 8'h63, addr);
    else soft_read_line(port, 8'h64, addr);
    axi_wait(port, 20000);
    took = now_cycle - from;
    if (from >= t3_from) t3_open[port-6] += took;
    while (now_cycle < from + 10 * took + 1) @(posedge clk);
  end
endtask

task automatic test_target3_single();
  /*verilator no_inline_task*/
  cfg_t         cfg;
  soft_region_t region;
  real          open_share[2];

  cfg = target3_cfg();
  start_watchdog(200000);
  bring_up(cfg);
  region = '{selects: 1, banks: 4, rows: 2, cols: 16};
  soft_preload(6, region);
  soft_preload(7, region);

  t3_stop = 1'b0;
  t3_open = '{0, 0};
  t3_from = now_cycle + T3Warmup;
  fork
    target3_single_port(6, region);
    target3_single_port(7, region);
    begin
      wait_until(t3_from);
      u_pwr.start();
      wait_until(t3_from + T3Window);
      t3_stop = 1'b1;
    end
  join
  u_pwr.stop();

  for (int p = 0; p < 2; p++) begin
    open_share[p] = real'(t3_open[p]) / real'(u_pwr.cycles_total);
    test_check(
        open_share[p] <= 0.10, $sformatf(
        "port %0d had an access open in %0.3f of the cycles, more than 10 %%", 6 + p, open_share[p]
        ));
  end
  target3_report("single", open_share);
  check_counters();
endtask

// ===========================================================================
// pd_refresh: power-down of the soft rank inside tRFC of its slot's REF
// ===========================================================================
// Rank 3 has PD_EN set with PD_IDLE 0 and no self-refresh, the ports are
// idle apart from a read of rank 3 now and then, and each slot of rank 3
// scrubs one line in the full build. A slot without a ZQCS must let the
// rank enter power-down after its REF once tREFPDEN allows, before tRFC has
// run out, and so right after the scrub phase. The device model checks the
// entry and the exit against tREFPDEN, tCKE, tRFC and tXP.
task automatic test_pd_refresh();
  /*verilator no_inline_task*/
  cfg_t        cfg;
  longint      frame;
  longint      from;
  int unsigned slots;
  int unsigned entered;
  int unsigned scrubbed;
  int unsigned model_entries;
  addr_t       line;

  cfg                     = scrub_cfg("h3s1", 1024, 1);
  cfg.refresh.zq_interval = 8'd2;
  cfg.pwr.pd_en           = 4'b1000;
  cfg.pwr.pd_idle         = 16'd0;
  cfg.pwr.sr_en           = 4'b0000;
  frame                   = 8 * frame_window(cfg);
  start_watchdog(300000);
  check_frame_condition(cfg);
  scrub_bring_up(cfg, 32);
  line = soft_cell(6, 0, 1, 1, 3, 2);
  soft_write_line(6, 8'h55, line);
  axi_wait(6, 20000);

  from          = longint'(now_cycle);
  model_entries = u_phy.g_rank[3].u_dram.refresh_pd_entries;
  for (int unsigned k = 0; k < 6; k++) begin
    repeat (int'(frame) / 2 + $urandom_range(400)) @(posedge clk);
    soft_read_line(6, 8'h56, line);
    axi_wait(6, 20000);
    repeat (int'(frame) / 2) @(posedge clk);
  end

  // Every REF of rank 3 without a ZQCS behind it inside tRFC
  slots    = 0;
  entered  = 0;
  scrubbed = 0;
  for (
      longint at = u_maint.first_after(3, CmdRef, from);
      at >= 0 && at + 400 < longint'(now_cycle);
      at = u_maint.first_after(3, CmdRef, at)
  ) begin
    longint rfc_end;
    longint pde;
    longint zq;
    longint act;
    longint rd;
    bit     phase;
    rfc_end = at + (longint'(active_cfg.timing.rfc) + 3) / 4;
    zq      = u_maint.first_after(3, CmdZqcs, at);
    if (zq >= 0 && zq <= rfc_end + 8) continue;
    if (u_maint.self_refresh_at(3, at)) continue;
    slots++;
    pde = u_maint.first_after(3, CmdPde, at);
    scrub_act_rd(3, at - frame_window(active_cfg), act, rd);
    phase = act >= 0 && act < at;
    test_check(
        pde < 0 || pde >= at + 2, $sformatf(
        "PDE of rank 3 in cycle %0d, less than two cycles after its REF in cycle %0d", pde, at));
    if (pde >= 0 && pde < rfc_end) begin
      entered++;
      if (phase) scrubbed++;
    end else begin
      test_fail($sformatf(
                "REF of rank 3 in cycle %0d: first PDE in cycle %0d, tRFC ends in cycle %0d",
                at,
                pde,
                rfc_end
                ));
    end
  end
  model_entries = u_phy.g_rank[3].u_dram.refresh_pd_entries - model_entries;
  $display(
      "pd_refresh: %0d slots of rank 3 without a ZQCS, %0d with a PDE inside tRFC, %0d of them after a scrub line, %0d entries inside tRFC at the device",
      slots, entered, scrubbed, model_entries);
  test_check(slots >= 4, $sformatf("only %0d slots of rank 3 without a ZQCS", slots));
  test_check(model_entries >= entered && entered > 0, $sformatf(
             "the device saw %0d entries inside tRFC, the DFI %0d", model_entries, entered));
  if (ScrubEnable) test_check(scrubbed > 0, "no power-down inside tRFC after a scrub line");
  scrub_restore();
  check_max_latency();
endtask

// ===========================================================================
// scrub_walk: device rows and a scrub read lost to read synchronisation
// ===========================================================================
// SCRUB_ROWS 3 limits the walk to the 2^14 rows of the device, which the
// monitor applies to every scrub command. Its wrap after 2^25 lines is out of
// reach of a top-level run. Rank 1 scrubs two lines a slot, and the first
// line of one slot carries a correctable error and loses its read, which the
// PHY drops. That line ends the phase unwritten, and the next slot reads it
// again and rewrites it.
task automatic test_scrub_walk();
  /*verilator no_inline_task*/
  cfg_t                   cfg;
  logic            [31:0] value;
  logic            [31:0] syncs;
  logic            [31:0] ces;
  longint unsigned        n;
  dram_loc_t              loc;
  int                     index;
  int                     acts;
  longint                 lost_act;

  cfg                    = scrub_cfg("h3s1", 1024, 2);
  cfg.refresh.scrub_rows = 2'd3;
  start_watchdog(300000);
  check_frame_condition(cfg);
  test_check(expected_commit(cfg) == CommitOk, "the model refuses the scrub configuration");
  scrub_bring_up(cfg, 32);
  reg_read(RegRef, value);
  test_check(value[27:26] == 2'd3, $sformatf("REF.SCRUB_ROWS reads %0d, written 3", value[27:26]));
  if (!ScrubEnable) begin
    wait_until(now_cycle + 2 * 8 * frame_window(cfg));
    test_check(u_maint.walk[1] == 0, "rank 1 scrubbed in BUILD=min");
    return;
  end

  // Correctable error in the next line of rank 1
  while (u_maint.in_scrub[1]) @(posedge clk);
  n   = u_maint.walk[1];
  loc = scrub_walk_line(1, n);
  test_check(scrub_good[1].exists(n), "the next scrub line of rank 1 was not written");
  dram_poke(loc, flip_bit(scrub_good[1][n], 2, 11));
  scrub_spoiled.push_back(loc);
  reg_read(RegRdSyncCount, syncs);
  reg_read(RegCeCount, ces);

  // Its read is dropped at the PHY
  acts = u_maint.scrub_events[1][int'(CmdAct)].size();
  while (u_maint.scrub_events[1][int'(CmdAct)].size() == acts) @(posedge clk);
  u_phy.drop_next_read();
  u_maint.hold_walk(1);
  lost_act = longint'(u_maint.scrub_events[1][int'(CmdAct)][$]);
  index    = u_maint.phase_index[1];
  for (int i = 0; i < 8 * frame_window(cfg) && u_maint.in_scrub[1]; i++) @(posedge clk);
  test_check(index >= 0 && !u_maint.in_scrub[1],
             "no end of the scrub phase of rank 1 with the lost read");
  if (index < 0 || u_maint.in_scrub[1]) return;
  repeat (16) @(posedge clk);
  $display(
      "scrub_walk: line %0d of rank 1, ACT in cycle %0d, lost read in the phase of cycles %0d to %0d, %0d lines, %0d reads, %0d writes",
      n, lost_act, u_maint.scrub_phases[index].open, u_maint.scrub_phases[index].close,
      u_maint.scrub_phases[index].lines, u_maint.scrub_phases[index].reads,
      u_maint.scrub_phases[index].writes);
  reg_read(RegRdSyncCount, value);
  test_check(value == syncs + 1, $sformatf("RD_SYNC_COUNT %0d, expected %0d", value, syncs + 1));
  test_check(u_maint.scrub_phases[index].lines == 1 && u_maint.scrub_phases[index].writes == 0,
             "the lost line did not end its scrub phase unwritten");
  test_check(dram_peek(loc) != scrub_good[1][n], "the line with the lost read was rewritten");
  test_check(u_maint.walk[1] == n, $sformatf(
             "walk of rank 1 at line %0d, expected %0d", u_maint.walk[1], n));

  // Read again and rewritten in the next slot
  wait_scrub_phase(1, 2 * 8 * frame_window(cfg), index);
  test_check(index >= 0, "no later scrub phase of rank 1");
  if (index < 0) return;
  repeat (16) @(posedge clk);
  $display(
      "scrub_walk: next phase of rank 1 from cycle %0d to %0d, %0d lines, %0d writes, walk at %0d",
      u_maint.scrub_phases[index].open, u_maint.scrub_phases[index].close,
      u_maint.scrub_phases[index].lines, u_maint.scrub_phases[index].writes, u_maint.walk[1]);
  test_check(scrub_rewrote(
             1, loc, u_maint.scrub_phases[index].open, u_maint.scrub_phases[index].close),
             "the line was not rewritten in the next slot");
  test_check(dram_peek(loc) == scrub_good[1][n], "the line does not hold its good data again");
  test_check(u_maint.walk[1] == n + 2, $sformatf(
             "walk of rank 1 at line %0d, expected %0d", u_maint.walk[1], n + 2));
  reg_read(RegCeCount, value);
  test_check(value == ces + 1, $sformatf("CE_COUNT %0d, expected %0d", value, ces + 1));
  scrub_restore();
  check_max_latency();
endtask

// ===========================================================================
// soft_scrub_busy: scrub lines in the forced slots of a busy soft rank
// ===========================================================================
// Both soft ports saturate rank 3 from the commit of the scrub configuration
// on, so rank 3 is busy before every window and takes only the slots that
// its credit forces, one a frame once the credit has reached 8. Every fourth
// forced slot carries its scrub line, counted from the core reset.
task automatic test_soft_scrub_busy();
  /*verilator no_inline_task*/
  cfg_t         cfg;
  soft_region_t region;
  longint       from;
  longint       upto;
  int           scrubbed[$];
  int           slots;

  cfg = scrub_cfg("h3s1", 512, 1);
  start_watchdog(400000);
  check_frame_condition(cfg);
  if (!ScrubEnable) begin
    test_fail("soft_scrub_busy needs the scrubber");
    return;
  end
  region = '{selects: 1, banks: 4, rows: 2, cols: 16};
  scrub_bring_up(cfg, 32);
  from = longint'(now_cycle);
  start_soft(region, 30);
  repeat (20 * 8 * frame_window(cfg)) @(posedge clk);
  upto = longint'(now_cycle);
  stop_soft();

  slots = 0;
  foreach (u_maint.scrub_phases[k]) begin
    scrub_phase_t ph;
    ph = u_maint.scrub_phases[k];
    if (ph.rank != 3 || ph.close_kind != CmdRef || longint'(ph.open) < from
        || longint'(ph.close) > upto) begin
      continue;
    end
    if (ph.lines != 0) scrubbed.push_back(slots);
    $display("soft_scrub_busy: slot %0d of rank 3 from cycle %0d, %0d scrub lines", slots, ph.open,
             ph.lines);
    slots++;
  end
  $display("soft_scrub_busy: %0d slots of rank 3 under saturation, %0d with a scrub line", slots,
           scrubbed.size());
  test_check(slots >= 8, $sformatf("only %0d slots of rank 3 under saturation", slots));
  test_check(scrubbed.size() >= 2, $sformatf(
             "%0d of %0d forced slots scrubbed", scrubbed.size(), slots));
  if (scrubbed.size() != 0)
    test_check(scrubbed[0] < 4, "the first four forced slots scrubbed nothing");
  for (int i = 1; i < scrubbed.size(); i++) begin
    test_check(scrubbed[i] - scrubbed[i-1] == 4, $sformatf(
               "forced slots %0d and %0d of rank 3 scrubbed, expected every fourth",
               scrubbed[i-1],
               scrubbed[i]
               ));
  end
  if (scrubbed.size() != 0)
    test_check(slots - 1 - scrubbed[$] < 4, "no scrub line in the last four slots");
  check_max_latency();
endtask
