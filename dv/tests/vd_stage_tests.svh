// =============================================================================
// vd_stage_tests.svh : command hazards around PRE, PREA and CAS pairs
// =============================================================================

// ===========================================================================
// Dispatch
// ===========================================================================
task automatic stage_tests(input string name, output bit found);
  found = 1'b1;
  if (name.substr(0, 5) == "stage_" && NumPorts != 8) begin
    test_fail("the stage tests need the map h3s1 of the eight-port build");
    return;
  end
  case (name)
    "stage_soft_pre_reopen":  test_stage_soft_pre_reopen();
    "stage_upd_prea":         test_stage_upd_prea();
    "stage_ref_prea":         test_stage_ref_prea();
    "stage_hard_prea_accept": test_stage_hard_prea_accept();
    "stage_b2b_cas":          test_stage_b2b_cas();
    default:                  found = 1'b0;
  endcase
endtask

// ===========================================================================
// Fixed delays
// ===========================================================================
// Decision of a command to its cycle on the DFI (CmdDelay, section 11.8).
// Every decision cycle of these tests is a DFI cycle minus this value.
localparam int StageCmdDelay = int'(CmdDelay);

// A line taken into the pool in cycle e offers its first candidate in cycle
// e + 1, which can be decided in cycle e + 2 (section 16.2)
localparam int SoftPickDelay = 2;

// ===========================================================================
// Port events
// ===========================================================================
// Cycles of every AR handshake, last W beat and hard start pulse, in the
// cycle numbering of the maintenance monitor
longint unsigned stage_ar    [NumPorts][$];
longint unsigned stage_wlast [NumPorts][$];
longint unsigned stage_accept[NumPorts][$];

always @(posedge clk) begin
  if (rst_n) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (axi_req[p].ar_valid && axi_rsp[p].ar_ready) stage_ar[p].push_back(now_cycle);
      if (axi_req[p].w_valid && axi_rsp[p].w_ready && axi_req[p].w.last) begin
        stage_wlast[p].push_back(now_cycle);
      end
      if (trace_start[p]) stage_accept[p].push_back(now_cycle);
    end
  end
end

// Cycle in which a line of a port had its address, for a read, or all its
// data, for a write, counted back from the latest line
function automatic longint line_arrival(int unsigned port, bit write, int unsigned back);
  if (write) return longint'(stage_wlast[port][stage_wlast[port].size()-1-back]);
  return longint'(stage_ar[port][stage_ar[port].size()-1-back]);
endfunction

function automatic int unsigned ar_count(int unsigned port, longint lo, longint hi);
  int unsigned n;
  n = 0;
  foreach (stage_ar[port][i]) begin
    if (longint'(stage_ar[port][i]) >= lo && longint'(stage_ar[port][i]) <= hi) n++;
  end
  return n;
endfunction

function automatic int unsigned accept_count(int unsigned port, longint lo, longint hi);
  int unsigned n;
  n = 0;
  foreach (stage_accept[port][i]) begin
    if (longint'(stage_accept[port][i]) >= lo && longint'(stage_accept[port][i]) <= hi) n++;
  end
  return n;
endfunction

// First start pulse of a port after a cycle, or -1
function automatic longint accept_after(int unsigned port, longint after);
  foreach (stage_accept[port][i]) begin
    if (longint'(stage_accept[port][i]) > after) return longint'(stage_accept[port][i]);
  end
  return -1;
endfunction

// ===========================================================================
// DFI views
// ===========================================================================
// Normal CAS of a rank decided in [lo, hi]
function automatic int unsigned cas_decided_in(int unsigned rank, longint lo, longint hi);
  return rank_cas_in(rank, lo + StageCmdDelay, hi + StageCmdDelay);
endfunction

// First normal command of a kind to one bank of a rank on the DFI after a
// cycle, or -1
function automatic longint bank_command_after(int unsigned rank, cmd_e kind, logic [3:0] bank,
                                              longint after);
  foreach (u_maint.accesses[rank][i]) begin
    dram_access_t a;
    a = u_maint.accesses[rank][i];
    if (longint'(a.cycle) > after && a.kind == kind && a.bank == bank && !a.scrub) begin
      return longint'(a.cycle);
    end
  end
  return -1;
endfunction

// Normal CAS of one line on the DFI in [lo, hi]
function automatic int unsigned line_cas_in(dram_loc_t loc, longint lo, longint hi);
  int unsigned n;
  n = 0;
  foreach (u_maint.accesses[loc.rank][i]) begin
    dram_access_t a;
    a = u_maint.accesses[loc.rank][i];
    if (a.scrub || !(a.kind inside {CmdRd, CmdWr})) continue;
    if (longint'(a.cycle) < lo || longint'(a.cycle) > hi) continue;
    if (a.bank == {loc.bg, loc.ba} && a.row == loc.row && a.col == loc.col) n++;
  end
  return n;
endfunction

// First normal CAS of one line on the DFI after a cycle, or -1
function automatic longint line_cas_after(dram_loc_t loc, longint after);
  foreach (u_maint.accesses[loc.rank][i]) begin
    dram_access_t a;
    a = u_maint.accesses[loc.rank][i];
    if (a.scrub || !(a.kind inside {CmdRd, CmdWr}) || longint'(a.cycle) <= after) continue;
    if (a.bank == {loc.bg, loc.ba} && a.row == loc.row && a.col == loc.col)
      return longint'(a.cycle);
  end
  return -1;
endfunction

// An ACT of a row in one bank on the DFI strictly between two cycles
function automatic bit row_opened_between(int unsigned rank, logic [3:0] bank, row_t row,
                                          longint lo, longint hi);
  foreach (u_maint.accesses[rank][i]) begin
    dram_access_t a;
    a = u_maint.accesses[rank][i];
    if (a.kind != CmdAct || a.bank != bank || a.row != row) continue;
    if (longint'(a.cycle) > lo && longint'(a.cycle) < hi) return 1'b1;
  end
  return 1'b0;
endfunction

// CAS pairs of a rank in consecutive cycles on the DFI in [lo, hi]. For a
// hard rank, distinct counts the pairs whose CAS belong to two requestors.
function automatic void cas_pairs(int unsigned rank, longint lo, longint hi,
                                  output int unsigned pairs, output int unsigned distinct,
                                  output int unsigned cas);
  longint last_cycle;
  int     last_owner;
  pairs      = 0;
  distinct   = 0;
  cas        = 0;
  last_cycle = -10;
  last_owner = -1;
  foreach (u_maint.accesses[rank][i]) begin
    dram_access_t a;
    int           owner;
    a = u_maint.accesses[rank][i];
    if (a.scrub || !(a.kind inside {CmdRd, CmdWr})) continue;
    if (longint'(a.cycle) < lo || longint'(a.cycle) > hi) continue;
    owner = bank_owner(active_cfg, rank_t'(rank), a.bank);
    cas++;
    if (longint'(a.cycle) == last_cycle + 1) begin
      pairs++;
      if (owner != last_owner) distinct++;
    end
    last_cycle = longint'(a.cycle);
    last_owner = owner;
  end
endfunction

// ===========================================================================
// Soft line timing
// ===========================================================================
task automatic stage_soft_line(int unsigned port, bit write, id_t id, addr_t line);
  if (write) soft_write_line(port, id, line);
  else soft_read_line(port, id, line);
endtask

// Cycles from the arrival of a row hit on an idle soft rank (line_arrival)
// to its CAS on the DFI. The line is read once to open its row, then timed.
task automatic soft_hit_delay(int unsigned port, addr_t line, bit write, output int unsigned delay);
  /*verilator no_inline_task*/
  int unsigned cycles;
  longint      arrival;
  longint      cas;
  dram_loc_t   loc;

  loc = soft_loc(port, line);
  soft_read_line(port, 8'h3A, line);
  wait_port_answered(port, 5000, "soft read opening its row", cycles);
  repeat (40) @(posedge clk);
  @(negedge clk);
  stage_soft_line(port, write, 8'h3B, line);
  wait_port_answered(port, 5000, "soft row hit", cycles);
  arrival = line_arrival(port, write, 0);
  cas     = u_maint.first_after(loc.rank, write ? CmdWr : CmdRd, arrival);
  test_check(cas > arrival, "no CAS for the timed soft row hit");
  delay = (cas > arrival) ? int'(cas - arrival) : 0;
  $display("%s: a soft row hit %s reaches the DFI %0d cycles after its %s", test_name,
           write ? "write" : "read", delay, write ? "last W beat" : "AR");
endtask

// Cycles from the arrival of a line to its pool entry on an idle port. A
// pool offset against a decision taken from the DFI does not depend on
// CmdDelay, which cancels.
function automatic int pool_lag(int unsigned hit_delay);
  return int'(hit_delay) - StageCmdDelay - SoftPickDelay;
endfunction

// ===========================================================================
// stage_soft_pre_reopen: a line to the row that a PRE has just closed
// ===========================================================================
// Bank b of rank 3 has row 1 open. A miss to row 2 asks for a PRE, and a
// line back to row 1 follows it at a swept distance, or goes ahead of it
// for a negative gap. The offset is the cycle in which the line back enters
// the pool, less the decision cycle of the PRE. At offsets 0 and 1 the line
// is in the pool while the PRE takes effect, and its CAS must wait for a new
// ACT of row 1. Ahead of the miss, its CAS comes a few cycles before the
// PRE, which waits for tRTP. Each run checks that each of the two lines has
// exactly one CAS.
//
// Two passes read both lines and a third writes them. The miss comes from
// port 6 and the line back from port 7, so the write data of the line back
// does not queue behind that of the miss.
localparam int StageSweepLo = -4;
localparam int StageSweepHi = 12;

task automatic test_stage_soft_pre_reopen();
  /*verilator no_inline_task*/
  cfg_t        cfg;
  int unsigned hit_delay [2];
  int unsigned cycles;
  int unsigned read_runs [int];
  int unsigned write_runs[int];
  int unsigned reopened;
  int unsigned run;

  cfg = soft_cfg("h3s1");
  start_watchdog(300000);
  bring_up(cfg);

  // Rows 1 and 2 of every bank
  for (int b = 0; b < NumBanks; b++) begin
    soft_write_line(6, 8'h40, soft_cell(6, 0, b % 4, b / 4, 1, 0));
    soft_write_line(6, 8'h40, soft_cell(6, 0, b % 4, b / 4, 1, 1));
    soft_write_line(6, 8'h40, soft_cell(6, 0, b % 4, b / 4, 2, 0));
  end
  axi_wait(6, 20000);
  soft_hit_delay(7, soft_cell(7, 0, 0, 0, 1, 0), 1'b0, hit_delay[0]);
  soft_hit_delay(7, soft_cell(7, 0, 0, 0, 1, 0), 1'b1, hit_delay[1]);

  reopened = 0;
  run      = 0;
  for (int pass = 0; pass < 3; pass++) begin
    bit write;
    write = (pass == 2);
    for (int gap = StageSweepLo; gap <= StageSweepHi; gap++) begin
      int unsigned       bank;
      logic        [3:0] dram_bank;
      addr_t             open_line;
      addr_t             miss_line;
      addr_t             back_line;
      dram_loc_t         miss_loc;
      dram_loc_t         back_loc;
      longint            lo;
      longint            hi;
      longint            miss_at;
      longint            back_at;
      longint            pre;
      longint            back_cas;
      longint            offset;
      int unsigned       miss_count;
      int unsigned       back_count;
      int unsigned       rank_count;

      bank = run % NumBanks;
      run++;
      open_line = soft_cell(6, 0, bank % 4, bank / 4, 1, 0);
      miss_line = soft_cell(6, 0, bank % 4, bank / 4, 2, 0);
      back_line = soft_cell(7, 0, bank % 4, bank / 4, 1, 1);
      miss_loc  = soft_loc(6, miss_line);
      back_loc  = soft_loc(7, back_line);
      dram_bank = {miss_loc.bg, miss_loc.ba};

      // Row 1 open and past tRAS
      soft_read_line(6, 8'h41, open_line);
      wait_port_answered(6, 5000, "read opening row 1", cycles);
      repeat (40) @(posedge clk);

      // The miss and the line back, gap cycles apart
      @(negedge clk);
      lo = longint'(now_cycle);
      if (gap < 0) begin
        stage_soft_line(7, write, 8'h43, back_line);
        repeat (-gap) @(negedge clk);
        stage_soft_line(6, write, 8'h42, miss_line);
      end else begin
        stage_soft_line(6, write, 8'h42, miss_line);
        repeat (gap) @(negedge clk);
        stage_soft_line(7, write, 8'h43, back_line);
      end
      wait_port_answered(6, 5000, "row miss", cycles);
      wait_port_answered(7, 5000, "line back to row 1", cycles);
      repeat (16) @(posedge clk);
      hi       = longint'(now_cycle);

      miss_at  = line_arrival(6, write, 0);
      back_at  = line_arrival(7, write, 0);
      pre      = bank_command_after(3, CmdPre, dram_bank, lo);
      back_cas = line_cas_after(back_loc, lo);
      test_check(pre >= 0, $sformatf("gap %0d: no PRE of bank %0h", gap, dram_bank));
      if (pre < 0) continue;
      offset = back_at + pool_lag(hit_delay[write]) - (pre - StageCmdDelay);
      if (write) write_runs[int'(offset)]++;
      else read_runs[int'(offset)]++;
      $display(
          "stage_soft_pre_reopen: %s gap %0d: miss in %0d, line back in %0d, PRE %0d, offset %0d, rank 3: %s",
          write ? "write" : "read", gap, miss_at, back_at, pre, offset, u_maint.commands_in(3, lo,
                                                                                            hi));

      // One CAS per line, and the line back after the PRE needs a new ACT
      miss_count = line_cas_in(miss_loc, lo, hi);
      back_count = line_cas_in(back_loc, lo, hi);
      rank_count = rank_cas_in(3, lo, hi);
      test_check(miss_count == 1 && back_count == 1 && rank_count == 2, $sformatf(
                 "gap %0d: %0d CAS of the miss, %0d of the line back, %0d of rank 3",
                 gap,
                 miss_count,
                 back_count,
                 rank_count
                 ));
      if (back_cas > pre) begin
        bit reopen;
        reopen = row_opened_between(3, dram_bank, back_loc.row, pre, back_cas);
        test_check(reopen, $sformatf(
                   "gap %0d: CAS of row 1 in cycle %0d after the PRE of bank %0h in cycle %0d without an ACT",
                   gap,
                   back_cas,
                   dram_bank,
                   pre
                   ));
        if (reopen && offset >= 0) reopened++;
      end
    end
  end

  foreach (read_runs[offset]) begin
    $display("stage_soft_pre_reopen: reads: offset %0d reached in %0d runs", offset,
             read_runs[offset]);
  end
  foreach (write_runs[offset]) begin
    $display("stage_soft_pre_reopen: writes: offset %0d reached in %0d runs", offset,
             write_runs[offset]);
  end
  test_check(read_runs.exists(0) && read_runs.exists(1), "the read sweep missed offset 0 or 1");
  test_check(write_runs.exists(0) && write_runs.exists(1), "the write sweep missed offset 0 or 1");
  test_check(reopened > 0, "no line went back to a row closed by the PRE before it");
  check_counters();
endtask

// ===========================================================================
// Row hit traffic for the slot cases
// ===========================================================================
// Reads of row 0 only, so every line of these threads hits the row that its
// bank had open before a PREA
bit          stage_quit;
int unsigned stage_threads;

task automatic stage_hard_hits(int unsigned port);
  /*verilator no_inline_task*/
  stage_threads++;
  while (!stage_quit) begin
    if (port_pending(port) < 4) begin
      read_line(port, 8'h61, port_cell(port, $urandom_range(7), $urandom_range(7), 0));
    end else begin
      @(posedge clk);
    end
  end
  stage_threads--;
endtask

// Single-line reads keep one line per AR, which the pending count needs
task automatic stage_soft_hits(int unsigned port);
  /*verilator no_inline_task*/
  stage_threads++;
  while (!stage_quit) begin
    if (port_pending(port) < 8) begin
      soft_read_line(port, id_t'($urandom_range(3)), soft_cell(
                     port, 0, $urandom_range(3), 0, 0, $urandom_range(63)));
    end else begin
      @(posedge clk);
    end
  end
  stage_threads--;
endtask

task automatic start_stage_hits();
  stage_quit = 1'b0;
  for (int p = 0; p < 2; p++) begin
    fork
      automatic int unsigned port = p;
      stage_hard_hits(port);
    join_none
  end
  for (int p = 6; p < 8; p++) begin
    fork
      automatic int unsigned port = p;
      stage_soft_hits(port);
    join_none
  end
  #0;
endtask

task automatic stop_stage_hits();
  stage_quit = 1'b1;
  wait (stage_threads == 0);
  axi_wait_all(40000);
  repeat (32) @(posedge clk);
endtask

// Row 0 of every hard port and of four banks of rank 3 written, and the
// soft hit delay measured on the idle rank
task automatic stage_slot_setup(output int unsigned hit_delay);
  /*verilator no_inline_task*/
  soft_region_t region;
  preload_all(1, 8);
  region = '{selects: 1, banks: 4, rows: 1, cols: 64};
  soft_preload(6, region);
  soft_hit_delay(6, soft_cell(6, 0, 0, 0, 0, 5), 1'b0, hit_delay);
endtask

// Lines of hard rank 0 and soft rank 3 in the controller when a PREA is
// decided in cycle decided, counted from a cycle at which both were idle.
// A hard request is pending from its start pulse to the decision of its
// CAS. A soft line counts only when its AR came early enough for the line
// to be in the pool at the start of that cycle, so the soft count is a
// lower bound.
function automatic void pending_at(longint from, longint decided, int unsigned hit_delay,
                                   output int hard_lines, output int soft_lines);
  longint cut;
  hard_lines = int'(accept_count(0, from, decided) + accept_count(1, from, decided)) -
      int'(cas_decided_in(0, from, decided));
  cut = decided - longint'(pool_lag(hit_delay)) - 1;
  soft_lines = int'(ar_count(6, from, cut) + ar_count(7, from, cut)) -
      int'(cas_decided_in(3, from, decided));
endfunction

// Every line of the row hit threads has exactly one CAS, and each hard line
// exactly one start pulse
task automatic check_stage_lines(longint from, longint to);
  int unsigned hard_ar;
  int unsigned hard_accept;
  int unsigned hard_cas;
  int unsigned soft_ar;
  int unsigned soft_cas;
  hard_ar     = ar_count(0, from, to) + ar_count(1, from, to);
  hard_accept = accept_count(0, from, to) + accept_count(1, from, to);
  hard_cas    = rank_cas_in(0, from, to);
  soft_ar     = ar_count(6, from, to) + ar_count(7, from, to);
  soft_cas    = rank_cas_in(3, from, to);
  $display("%s: rank 0: %0d lines, %0d starts, %0d CAS; rank 3: %0d lines, %0d CAS", test_name,
           hard_ar, hard_accept, hard_cas, soft_ar, soft_cas);
  test_check(hard_accept == hard_ar && hard_cas == hard_ar, $sformatf(
             "rank 0: %0d lines, %0d starts, %0d CAS", hard_ar, hard_accept, hard_cas));
  test_check(soft_cas == soft_ar, $sformatf("rank 3: %0d lines gave %0d CAS", soft_ar, soft_cas));
endtask

// ===========================================================================
// stage_upd_prea: PREA of a PHY master update slot with row hits waiting
// ===========================================================================
// The PHY master request closes every row with a PREA per rank. Hard rank 0
// and soft rank 3 run row hits throughout, so lines to open rows are queued
// when the slot starts and wait through its PREAs. The last PREA of the
// slot is the one after which the ranks are released. Refresh is off, so
// every PREA of the run belongs to an update slot.
task automatic test_stage_upd_prea();
  /*verilator no_inline_task*/
  cfg_t        cfg;
  int unsigned hit_delay;
  longint      from;
  longint      rise;
  int unsigned slots;
  int unsigned hard_cases;
  int unsigned soft_cases;
  int unsigned soft_last;

  cfg                = maint_cfg("h3s1", 256, 1'b0, 256);
  cfg.refresh.ref_en = 1'b0;
  start_watchdog(200000);
  check_frame_condition(cfg);
  bring_up(cfg);
  stage_slot_setup(hit_delay);
  repeat (32) @(posedge clk);

  from = longint'(now_cycle);
  start_stage_hits();
  repeat (400) @(posedge clk);
  slots      = 0;
  hard_cases = 0;
  soft_cases = 0;
  soft_last  = 0;
  for (int k = 0; k < 6; k++) begin
    longint lo;
    longint prea       [NumRanks];
    longint last;
    int     last_rank;
    int     hard_lines;
    int     soft_lines;

    lo = longint'(now_cycle);
    phy_request(1'b1, 4'hF, 1'b0, 2 + k, rise);
    if (rise < 0) continue;
    last      = -1;
    last_rank = -1;
    for (int r = 0; r < NumRanks; r++) begin
      prea[r] = u_maint.first_after(r, CmdPrea, lo);
      test_check(prea[r] >= 0 && prea[r] < rise, $sformatf(
                 "update slot %0d: no PREA of rank %0d before the grant in cycle %0d", k, r, rise));
      if (prea[r] > last) begin
        last      = prea[r];
        last_rank = r;
      end
    end
    if (last < 0) continue;
    slots++;
    if (!active_cfg.rank_hard[last_rank]) soft_last++;

    // Waiting lines at the last PREA and at each rank's own
    pending_at(from, last - StageCmdDelay, hit_delay, hard_lines, soft_lines);
    $display(
        "stage_upd_prea: slot %0d: PREA of ranks 0 to 3 in cycles %0d %0d %0d %0d, last of rank %0d; waiting at it: %0d lines of rank 0, at least %0d of rank 3",
        k, prea[0], prea[1], prea[2], prea[3], last_rank, hard_lines, soft_lines);
    if (hard_lines > 0) hard_cases++;
    if (soft_lines > 0) soft_cases++;
    pending_at(from, prea[0] - StageCmdDelay, hit_delay, hard_lines, soft_lines);
    $display("stage_upd_prea: slot %0d: waiting at the PREA of rank 0: %0d lines of rank 0", k,
             hard_lines);
    pending_at(from, prea[3] - StageCmdDelay, hit_delay, hard_lines, soft_lines);
    $display(
        "stage_upd_prea: slot %0d: waiting at the PREA of rank 3: at least %0d lines of rank 3", k,
        soft_lines);
    repeat ($urandom_range(300)) @(posedge clk);
  end
  stop_stage_hits();

  $display(
      "stage_upd_prea: %0d slots, %0d with the last PREA on the soft rank, %0d with rank 0 lines and %0d with rank 3 lines waiting at the last PREA",
      slots, soft_last, hard_cases, soft_cases);
  test_check(slots > 0, "no update slot with a PREA per rank");
  test_check(hard_cases > 0, "no update slot had lines of hard rank 0 waiting at its last PREA");
  test_check(soft_cases > 0, "no update slot had lines of soft rank 3 waiting at its last PREA");
  check_stage_lines(from, longint'(now_cycle));
  check_counters();
endtask

// ===========================================================================
// stage_ref_prea: PREA of a refresh slot with row hits waiting
// ===========================================================================
// As stage_upd_prea, for the slot PREAs of hard rank 0 and soft rank 3. The
// soft rank stays busy, so its credit must reach 8 before it takes a slot,
// which happens in its own window after eight frames.
task automatic test_stage_ref_prea();
  /*verilator no_inline_task*/
  cfg_t        cfg;
  int unsigned hit_delay;
  int unsigned frame;
  longint      from;
  int unsigned hard_slots;
  int unsigned soft_slots;
  int unsigned hard_cases;
  int unsigned soft_cases;

  cfg   = maint_cfg("h3s1", 208, 1'b0, 0);
  frame = 8 * frame_window(cfg);
  start_watchdog(300000);
  check_frame_condition(cfg);
  bring_up(cfg);
  stage_slot_setup(hit_delay);
  repeat (32) @(posedge clk);

  from = longint'(now_cycle);
  start_stage_hits();
  wait_until(now_cycle + 11 * frame);
  stop_stage_hits();

  hard_slots = 0;
  soft_slots = 0;
  hard_cases = 0;
  soft_cases = 0;
  for (int r = 0; r < NumRanks; r += 3) begin
    for (
        longint prea = u_maint.first_after(r, CmdPrea, from);
        prea >= 0;
        prea = u_maint.first_after(r, CmdPrea, prea)
    ) begin
      int hard_lines;
      int soft_lines;
      pending_at(from, prea - StageCmdDelay, hit_delay, hard_lines, soft_lines);
      if (r == 0) begin
        hard_slots++;
        if (hard_lines > 0) hard_cases++;
        $display("stage_ref_prea: PREA of rank 0 in cycle %0d with %0d lines of rank 0 waiting",
                 prea, hard_lines);
      end else begin
        soft_slots++;
        if (soft_lines > 0) soft_cases++;
        $display(
            "stage_ref_prea: PREA of rank 3 in cycle %0d with at least %0d lines of rank 3 waiting",
            prea, soft_lines);
      end
    end
  end
  $display(
      "stage_ref_prea: %0d slot PREAs of rank 0, %0d with lines waiting; %0d of rank 3, %0d with lines waiting",
      hard_slots, hard_cases, soft_slots, soft_cases);
  test_check(hard_cases > 0, "no refresh slot PREA of rank 0 had lines of rank 0 waiting");
  test_check(soft_cases > 0, "no refresh slot PREA of rank 3 had lines of rank 3 waiting");
  check_stage_lines(from, longint'(now_cycle));
  check_counters();
endtask

// ===========================================================================
// stage_hard_prea_accept: a hard line accepted beside a PREA of its rank
// ===========================================================================
// Ports 0 and 1 of rank 0 each post a line to a row they opened shortly
// before, timed so that the start pulse falls near the slot PREA of rank 0.
// The offset is the start cycle less the PREA's decision cycle. A line
// accepted in that cycle or the next must take an ACT before its CAS
// (section 11.1). The first slot PREA gives the lead from the window start,
// and each run corrects it.
task automatic test_stage_hard_prea_accept();
  /*verilator no_inline_task*/
  cfg_t        cfg;
  int unsigned frame;
  int unsigned delay   [2];
  longint      lead;
  longint      spread;
  int unsigned runs    [int];
  int unsigned checked;

  cfg   = maint_cfg("h3s1", 208, 1'b0, 0);
  frame = 8 * frame_window(cfg);
  start_watchdog(400000);
  check_frame_condition(cfg);
  bring_up(cfg);
  preload_all(1, 8);
  start_delay(0, 1'b0, port_cell(0, 0, 0, 0), delay[0]);
  start_delay(0, 1'b1, port_cell(0, 0, 1, 0), delay[1]);
  $display("stage_hard_prea_accept: a read starts %0d and a write %0d cycles after it is posted",
           delay[0], delay[1]);
  wait_until(now_cycle + 2 * frame);
  lead    = 1 + StageCmdDelay;
  checked = 0;

  for (int write = 0; write < 2; write++) begin
    for (int shift = -3; shift <= 4; shift++) begin
      longint window;
      longint target;
      longint prea;
      longint decided;
      longint lo;

      window = next_window(0, now_cycle + 400, spread);

      // Rows of the timed lines open well before the slot
      wait_until(window - 300);
      read_line(0, 8'h70, port_cell(0, 2, 0, 0));
      read_line(1, 8'h70, port_cell(1, 3, 0, 0));
      axi_wait(0, 2000);
      axi_wait(1, 2000);

      target = window + lead - StageCmdDelay + shift;
      while (longint'(now_cycle) < target - longint'(delay[write])) @(negedge clk);
      lo = longint'(now_cycle);
      if (write != 0) begin
        write_line(0, 8'h71, port_cell(0, 2, shift + 3, 0));
        write_line(1, 8'h71, port_cell(1, 3, shift + 3, 0));
      end else begin
        read_line(0, 8'h71, port_cell(0, 2, shift + 3, 0));
        read_line(1, 8'h71, port_cell(1, 3, shift + 3, 0));
      end
      axi_wait(0, 4000);
      axi_wait(1, 4000);
      repeat (16) @(posedge clk);

      prea = u_maint.first_after(0, CmdPrea, window + 3);
      test_check(prea >= 0 && prea < window + frame_window(cfg), $sformatf(
                 "no slot PREA of rank 0 in the window of cycle %0d", window));
      if (prea < 0) continue;
      decided = prea - StageCmdDelay;
      lead    = prea - window;
      for (int p = 0; p < 2; p++) begin
        longint    start;
        longint    cas;
        dram_loc_t loc;
        loc   = hard_decode(active_cfg.port[p], port_cell(p, 2 + p, shift + 3, 0));
        start = accept_after(p, lo - 1);
        test_check(start >= 0, $sformatf("no start pulse of port %0d", p));
        if (start < 0) continue;
        runs[int'(start-decided)]++;
        cas = bank_command_after(0, write ? CmdWr : CmdRd, {loc.bg, loc.ba}, start);
        $display(
            "stage_hard_prea_accept: %s of port %0d started in cycle %0d, PREA decided in %0d, offset %0d, CAS %0d, rank 0: %s",
            write ? "write" : "read", p, start, decided, start - decided, cas, u_maint.commands_in(
            0, lo, longint'(now_cycle)));
        test_check(line_cas_in(loc, lo, longint'(now_cycle)) == 1, $sformatf(
                   "port %0d: %0d CAS of one line", p, line_cas_in(loc, lo, longint'(now_cycle))));
        if (cas > prea) begin
          test_check(row_opened_between(0, {loc.bg, loc.ba}, loc.row, prea, cas), $sformatf(
                     "port %0d: CAS in cycle %0d after the PREA in %0d without an ACT", p, cas, prea
                     ));
          if (start >= decided) checked++;
        end
      end
    end
  end

  foreach (runs[offset]) begin
    $display("stage_hard_prea_accept: offset %0d reached by %0d lines", offset, runs[offset]);
  end
  test_check(runs.exists(0) && runs.exists(1), "the sweep missed offset 0 or offset 1");
  test_check(checked > 0, "no line started at or after a PREA of its rank");
  check_max_latency();
  check_counters();
endtask

// ===========================================================================
// stage_b2b_cas: CAS commands of one rank in consecutive cycles
// ===========================================================================
// Soft rank 3 gets rounds of six row hits in six banks from ports 6 and 7.
// Hard ranks 0 and 1 get streams of row hits from both of their ports, one
// port to bank groups 0 and 2 and the other to 1 and 3. Each rank runs
// alone, and then all three run together, where level 2 must let a rank
// keep its turn for its second CAS (section 11.4). Every rank must show CAS
// pairs in consecutive cycles, from two requestors on a hard rank, and one
// CAS per line.
localparam int unsigned StageStreamLines = 24;
localparam int unsigned StageSoftRounds = 16;
localparam int unsigned StageRoundLines = 6;

task automatic stage_stream(int unsigned port, int unsigned first_slot);
  /*verilator no_inline_task*/
  for (int unsigned n = 0; n < StageStreamLines; n++) begin
    read_line(port, 8'h50, port_cell(port, (first_slot + 2 * n) % 4, n % 8, 0));
  end
endtask

task automatic stage_soft_rounds();
  /*verilator no_inline_task*/
  for (int unsigned round = 0; round < StageSoftRounds; round++) begin
    @(negedge clk);
    for (int b = 0; b < 4; b++) soft_read_line(6, 8'(b), soft_cell(6, 0, b, 0, 0, round % 15));
    for (int b = 0; b < 2; b++) soft_read_line(7, 8'(b), soft_cell(7, 0, b, 1, 0, round % 15));
    axi_wait(6, 20000);
    axi_wait(7, 20000);
  end
endtask

task automatic stage_b2b_case(string what, bit with_soft, logic [1:0] hard_ranks);
  /*verilator no_inline_task*/
  longint      lo;
  longint      hi;
  int unsigned pairs;
  int unsigned distinct;
  int unsigned cas;
  int unsigned lines;

  @(negedge clk);
  lo = longint'(now_cycle);
  fork
    if (with_soft) stage_soft_rounds();
    if (hard_ranks[0]) stage_stream(0, 0);
    if (hard_ranks[0]) stage_stream(1, 1);
    if (hard_ranks[1]) stage_stream(2, 0);
    if (hard_ranks[1]) stage_stream(3, 1);
  join
  axi_wait_all(40000);
  repeat (16) @(posedge clk);
  hi = longint'(now_cycle);

  for (int r = 0; r < NumRanks; r++) begin
    bit active;
    active = (r < 2) ? hard_ranks[r] : (r == 3 && with_soft);
    if (!active) continue;
    cas_pairs(r, lo, hi, pairs, distinct, cas);
    lines = (r == 3) ? StageSoftRounds * StageRoundLines : 2 * StageStreamLines;
    $display(
        "stage_b2b_cas: %s: rank %0d: %0d CAS for %0d lines, %0d pairs in consecutive cycles%s",
        what, r, cas, lines, pairs, (r == 3) ? "" : $sformatf(", %0d of two requestors", distinct));
    test_check(cas == lines, $sformatf("%s: %0d CAS for %0d lines", what, cas, lines));
    if (r == 3) begin
      test_check(pairs > 0, $sformatf("%s: no soft CAS pair in consecutive cycles", what));
    end else begin
      test_check(distinct > 0, $sformatf(
                 "%s: no CAS pair of two requestors of rank %0d in consecutive cycles", what, r));
    end
  end
endtask

task automatic test_stage_b2b_cas();
  /*verilator no_inline_task*/
  cfg_t         cfg;
  soft_region_t region;

  cfg = soft_cfg("h3s1");
  start_watchdog(200000);
  bring_up(cfg);
  preload_all(1, 8);
  region = '{selects: 1, banks: 8, rows: 1, cols: 16};
  soft_preload(6, region);

  // Rows open
  for (int b = 0; b < 8; b++) soft_read_line(6, 8'h51, soft_cell(6, 0, b % 4, b / 4, 0, 15));
  for (int p = 0; p < 4; p++) read_line(p, 8'h52, port_cell(p, 0, 7, 0));
  axi_wait_all(20000);
  repeat (32) @(posedge clk);

  stage_b2b_case("soft rank alone", 1'b1, 2'b00);
  stage_b2b_case("hard rank 0 alone", 1'b0, 2'b01);
  stage_b2b_case("ranks 0, 1 and 3", 1'b1, 2'b11);
  check_max_latency();
  check_counters();
endtask
