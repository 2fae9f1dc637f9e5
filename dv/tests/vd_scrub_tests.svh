// =============================================================================
// vd_scrub_tests.svh : scrubber and maintenance corner tests
// =============================================================================

// ===========================================================================
// Dispatch
// ===========================================================================
task automatic scrub_tests(input string name, output bit found);
  found = 1'b1;
  case (name)
    "ctrlupd_timeout":       test_ctrlupd_timeout();
    "refresh_close_request": test_refresh_close_request();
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
    if (u_maint.grants[i].kind != 0 || u_maint.grants[i].fall == 0) continue;
    bare++;
    w    = window_start(longint'(u_maint.grants[i].rise));
    fall = longint'(u_maint.grants[i].fall);
    next = u_maint.first_normal_from(fall);
    $display("ctrlupd_timeout: slot from cycle %0d, ctrlupd_req in cycles %0d to %0d, next command %0d",
             w + 1, u_maint.grants[i].rise, fall - 1, next);
    test_check(!u_maint.grants[i].acked, "controller update acknowledged with the acknowledge withheld");
    test_check(fall - longint'(u_maint.grants[i].rise) == u_maint.CtrlupdNoAck, $sformatf(
               "unacknowledged ctrlupd_req high %0d cycles, expected %0d",
               fall - longint'(u_maint.grants[i].rise),
               u_maint.CtrlupdNoAck
               ));
    test_check(next < 0 || next >= fall + 5, $sformatf(
               "normal command in cycle %0d, %0d cycles after ctrlupd_req fell", next, next - fall));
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
  cfg_t        cfg;
  int unsigned delay     [2];
  int unsigned act_cut;
  int unsigned pre_cut;
  int unsigned held;
  logic  [3:0] bank;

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
        class_name(u_bound.last_class[0]), w - start, w, prea, refresh, cas, pre_before,
        act_before, act_after, u_bound.last_latency[0], class_bound(active_cfg, 0,
                                                                      u_bound.last_class[0]));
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
  $display("refresh_close_request: %0d requests held by the slot, %0d after their ACT, %0d after their PRE only",
           held, act_cut, pre_cut);
  test_check(act_cut > 0, "no slot closed the row a close request had just opened");
  test_check(pre_cut > 0, "no slot fell between the PRE and the ACT of a close request");
  stop_background();
  check_max_latency();
endtask
