// =============================================================================
// vd_scrub_tests.svh : scrubber and maintenance corner tests
// =============================================================================

// ===========================================================================
// Dispatch
// ===========================================================================
task automatic scrub_tests(input string name, output bit found);
  found = 1'b1;
  case (name)
    "ctrlupd_timeout": test_ctrlupd_timeout();
    default:           found = 1'b0;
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
