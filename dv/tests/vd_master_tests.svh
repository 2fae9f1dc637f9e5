// =============================================================================
// vd_master_tests.svh : PHY master requests dropped before the acknowledge
// =============================================================================

// ===========================================================================
// Shared steps
// ===========================================================================
localparam int unsigned DropUpdSlot = 382;
localparam int unsigned DropSrIdle = 27;
localparam int DropLead = 39;  // request rise before the window start
localparam int DropReadLead = 10;  // soft read before the window start
localparam int DropAt = 9;  // drop after the window start, seed 1
localparam int LateDropFirst = -2;  // late drop against the PREA of rank 3
localparam int LateDropLast = 1;
localparam int SrxFirstLo = -1;  // SRX of rank 3 in the first cycles of the slot
localparam int SrxFirstHi = 6;
// The SRE of a rank's own entry has no upper bound. The slack allows the
// level-2 decision, the maintenance gap and the command delay, with margin.
localparam int SrReturnSlack = 32;
localparam int PointLead = 40;
localparam int PointRelease = 60;  // release of an acknowledged request
localparam int PointReadBefore = 60;
localparam int PointReadAfter = 30;

// Last cycle by which the assertion failure count rose, or -1
longint assert_seen = -1;
int     assert_count = 0;

always @(posedge clk) begin
  if (vd_assert_pkg::failures != assert_count) begin
    assert_seen  = longint'(now_cycle);
    assert_count = vd_assert_pkg::failures;
  end
end

function automatic string after_text(longint at, longint base);
  return (at < 0) ? "none" : $sformatf("w + %0d", at - base);
endfunction

// Wait for the negative edge in cycle at
task automatic at_cycle(longint at);
  @(negedge clk);
  while (longint'(now_cycle) < at) @(negedge clk);
  test_check(longint'(now_cycle) == at, $sformatf(
             "stimulus meant for cycle %0d came in cycle %0d", at, now_cycle));
endtask

// First grant of a kind that rises in cycles [lo, hi], or -1, and its fall
function automatic longint grant_in(int kind, longint lo, longint hi, output longint fall);
  fall = -1;
  foreach (u_maint.grants[i]) begin
    longint rise;
    rise = longint'(u_maint.grants[i].rise);
    if (u_maint.grants[i].kind != kind || rise < lo || rise > hi) continue;
    fall = (u_maint.grants[i].fall == 0) ? -1 : longint'(u_maint.grants[i].fall);
    return rise;
  end
  return -1;
endfunction

function automatic int grants_in(longint lo, longint hi);
  int count;
  count = 0;
  foreach (u_maint.grants[i]) begin
    if (longint'(u_maint.grants[i].rise) >= lo && longint'(u_maint.grants[i].rise) <= hi) count++;
  end
  return count;
endfunction

function automatic string offsets_of(cmd_e kind, longint w, longint lo, longint hi);
  string text;
  text = "";
  for (int r = 0; r < NumRanks; r++) begin
    longint at;
    at   = u_maint.first_after(r, kind, lo - 1);
    text = {text, (at >= 0 && at <= hi) ? $sformatf(" %0d", at - w) : " -"};
  end
  return text;
endfunction

// Ranks with a command of a kind in cycles [lo, hi], and the last such
// command or -1
function automatic int ranks_with(cmd_e kind, longint lo, longint hi, output longint last);
  int count;
  count = 0;
  last  = -1;
  for (int r = 0; r < NumRanks; r++) begin
    longint at;
    at = u_maint.first_after(r, kind, lo - 1);
    if (at < 0 || at > hi) continue;
    count++;
    if (at > last) last = at;
  end
  return count;
endfunction

// PHY update and plain PHY master request, both high at w - 1
task automatic drop_order_slot(longint w, bit taken, string where);
  /*verilator no_inline_task*/
  longint frame;
  longint update;
  longint upd_rise;
  longint mstr_rise;
  longint after;
  longint fall;

  frame  = longint'(8 * frame_window(active_cfg));
  update = longint'(update_slot_len(active_cfg));
  at_cycle(w - PointLead - 1);
  fork
    u_phy.request_phy_update(2'd0, 4);
    u_phy.request_phy_master(4'hF, 1'b0, 2'd0, 4);
  join
  wait_until(w + frame + update + 8);

  upd_rise  = grant_in(u_maint.GrantPhyUpd, w, w + update, fall);
  mstr_rise = grant_in(u_maint.GrantPhyMstr, w, w + update, fall);
  after     = grant_in(u_maint.GrantPhyMstr, w + frame, w + frame + update, fall);
  $display("%s: next slot at w %0d: phyupd_ack at %s, phymstr_ack at %s, in the slot after at %s",
           where, w, after_text(upd_rise, w), after_text(mstr_rise, w), after_text(after, w + frame
           ));
  test_check(upd_rise >= 0, $sformatf("%s: no PHY update in the next slot", where));
  if (taken) begin
    test_check(mstr_rise < 0, $sformatf(
               "%s: the PHY master went ahead of the PHY update after a taken request", where));
    test_check(after >= 0, $sformatf(
               "%s: the PHY master was not served in the slot after the PHY update", where));
  end else begin
    test_check(mstr_rise >= 0 && mstr_rise < upd_rise, $sformatf(
               "%s: the PHY master did not go first after a request that was not taken", where));
  end
endtask

// ===========================================================================
// phymstr_drop_ref_wait: self-refresh request dropped while a PREA waits tXS
// ===========================================================================
// Seeds that are a multiple of three drop from P - 2 on, P being the PREA of
// rank 3. It is placed from the SRX on the DFI, because tXS holds the PREA.
task automatic test_phymstr_drop_ref_wait();
  /*verilator no_inline_task*/
  cfg_t         cfg;
  soft_region_t region;
  int unsigned  frame;
  int unsigned  update;
  longint       w;
  longint       sre;
  longint       srx;
  longint       srx_seen;
  longint       prea;
  longint       ctrl_rise;
  longint       mstr_rise;
  longint       fall;
  longint       ref_at;
  longint       last;
  longint       earliest;
  longint       ack_rise;
  longint       xs_cycles;
  longint       drop;
  longint       prea_last;
  longint       sre_at;
  int           aim;
  int           preas;
  int           failures_start;
  bit           acked;
  bit           late;
  bit           reached;

  late                 = (seed % 3 == 0);
  cfg                  = soft_cfg("h3s1");
  cfg.refresh.ref_en   = 1'b1;
  cfg.refresh.upd_slot = 10'(DropUpdSlot);
  frame                = 8 * frame_window(cfg);
  update               = update_slot_len(cfg);
  start_watchdog(12 * frame);
  bring_up(cfg);
  if (!SelfRefresh) begin
    test_fail($sformatf("%s needs self-refresh, which this build does not have", test_name));
    return;
  end

  region = '{selects: 1, banks: 2, rows: 2, cols: 8};
  soft_preload(6, region);
  cfg.pwr.sr_en[3] = 1'b1;
  cfg.pwr.sr_idle  = 20'(DropSrIdle);
  recommit(cfg);
  wait_command(3, CmdSre, longint'(commit_lo), 4000, sre);
  test_check(sre >= 0, "no SRE of rank 3 with SR_EN set");

  // Drop point
  xs_cycles = (longint'(cfg.timing.xs) + 3) / 4;
  next_update_start(w);
  w += frame;
  aim = LateDropFirst;
  if (late && seed != 3) aim += $urandom_range(LateDropLast - LateDropFirst);
  if (late) begin
    drop = w + update;
  end else begin
    drop = w + DropAt;
    if (seed != 1) drop += $urandom_range(int'(xs_cycles) - DropAt - 4);
  end
  failures_start = vd_assert_pkg::failures;

  // Request, wake-up read and late drop placement
  srx_seen       = -1;
  fork
    u_phy.drop_phy_master(4'hF, 1'b1, 2'd0, w - DropLead, drop, acked, ack_rise);
    begin
      at_cycle(w - DropReadLead - 1);
      test_check(
          u_phy.g_rank[3].u_dram.in_self_refresh(),
          "rank 3 is not in its own self-refresh before the slot, so the case is not reached");
      at_cycle(w - DropReadLead);
      soft_read_line(6, 8'h71, soft_cell(6, 0, 0, 0, 1, 2));
      if (late) begin
        wait_command(3, CmdSrx, w - DropReadLead, DropReadLead + SrxFirstHi + 4, srx_seen);
        if (srx_seen >= 0) drop = srx_seen + xs_cycles + aim;
      end
    end
  join
  wait_until(w + update + 8);

  // Reached
  srx   = u_maint.first_after(3, CmdSrx, w - DropReadLead);
  prea  = u_maint.first_after(3, CmdPrea, srx);
  preas = ranks_with(CmdPrea, w + 4, w + update + 3, prea_last);
  $display("%s: window start %0d, SRX of rank 3 at %s, its next PREA at %s, drop at w + %0d",
           test_name, w, after_text(srx, w), after_text(prea, w), drop - w);
  $display("%s: PREA per rank at w +%s, SRE per rank at w +%s", test_name, offsets_of(
           CmdPrea, w, w + 4, w + update + 3), offsets_of(CmdSre, w, w + 4, w + update + 3));
  $display("%s: last PREA P of the slot at %s, drop at P %s%0d, meant to %s", test_name,
           after_text(prea_last, w), (drop < prea_last) ? "- " : "+ ",
           (drop < prea_last) ? prea_last - drop : drop - prea_last,
           late ? "wait for a REF" : "count as taken");
  test_check(preas == NumRanks, $sformatf("PREA of %0d of %0d ranks in the slot", preas, NumRanks));
  test_check(srx >= w + SrxFirstLo && srx <= w + SrxFirstHi, $sformatf(
             "case not reached: SRX of rank 3 at w + %0d, wanted w + %0d to w + %0d",
             srx - w,
             SrxFirstLo,
             SrxFirstHi
             ));
  test_check(prea < 0 || prea >= srx + xs_cycles, $sformatf(
             "PREA of rank 3 %0d cycles after its SRX, tXS is %0d cycles", prea - srx, xs_cycles));
  if (late) begin
    ref_at = u_maint.first_after(3, CmdRef, srx);
    reached = prea_last == prea && (ref_at < 0 || ref_at > prea_last)
        && drop - prea_last >= LateDropFirst
        && drop - prea_last <= LateDropLast && (seed != 3 || drop - prea_last == LateDropFirst);
  end else begin
    reached = prea_last >= 0 && drop + u_maint.SreCut < prea_last;
  end
  test_check(reached, $sformatf(
             "case not reached: drop at w + %0d, P at %s", drop - w, after_text(prea_last, w)));

  // Slot outcome
  ctrl_rise = grant_in(u_maint.GrantCtrl, w, w + update - 1, fall);
  mstr_rise = grant_in(u_maint.GrantPhyMstr, w, w + update + 3, fall);
  $display("%s: ctrlupd_req rises at %s, phymstr_ack at %s", test_name, after_text(ctrl_rise, w),
           after_text(ack_rise, w));
  test_check(ctrl_rise >= 0, "no controller update in the slot of the dropped request");
  test_check(!acked && mstr_rise < 0, "the dropped request was acknowledged");
  test_check(ranks_with(CmdSre, w + 1, w + update + 3, sre_at) == 0,
             "SRE in the slot of the dropped request");
  test_check(vd_assert_pkg::failures == failures_start, $sformatf(
             "%0d assertion failures, the last by %s",
             vd_assert_pkg::failures - failures_start,
             after_text(
                 assert_seen, w
             )
             ));
  axi_wait(6, 20000);

  // Rank 3 back in its own self-refresh
  // The SRE waits for the REF and tRFC, which hides the hold, so its timing
  // is left to a_held_on_request and the vd_ref unit bench.
  wait_command(3, CmdSre, srx, 2 * frame, sre);
  ref_at = u_maint.first_after(3, CmdRef, srx);
  last   = u_maint.last_normal_of(3);
  $display("%s: rank 3 REF at %s, last command at %s, SRE at %s", test_name, after_text(ref_at, w),
           after_text(last, w), after_text(sre, w));
  test_check(sre > srx, "rank 3 did not return to its own self-refresh after the drop");
  test_check(ref_at > srx && (sre < 0 || ref_at < sre), "no REF of rank 3 between its SRX and SRE");
  if (sre > srx && ref_at > srx) begin
    earliest = ref_at + (longint'(cfg.timing.rfc) + 3) / 4;
    if (last + longint'(DropSrIdle) > earliest) earliest = last + longint'(DropSrIdle);
    test_check(
        sre - last >= longint'(DropSrIdle), $sformatf(
        "SRE of rank 3 %0d cycles after its last command, SR_IDLE is %0d", sre - last, DropSrIdle));
    test_check(sre <= earliest + SrReturnSlack, $sformatf(
               "SRE of rank 3 at w + %0d, %0d cycles after REF, tRFC and SR_IDLE allow it",
               sre - w,
               sre - earliest
               ));
  end

  // Next slot
  drop_order_slot(w + frame, !late, test_name);
  check_counters();
endtask

// ===========================================================================
// phymstr_drop_points: drops before the slot, in the PREAs, after the SREs
// and around the acknowledge
// ===========================================================================
typedef struct {
  longint prea_first;
  longint prea_last;
  longint sre_last;
  longint ack;
} drop_reference_t;

typedef enum int {
  DropNone,
  DropBefore,
  DropPrea,
  DropAfterEntry,
  DropThreeBeforeAck,
  DropTwoBeforeAck,
  DropOneBeforeAck
} drop_point_e;

int unsigned drop_read_id = 0;

task automatic drop_reads(longint at);
  at_cycle(at);
  drop_read_id++;
  read_line(0, 8'(8'h80 + drop_read_id % 32), port_cell(0, 0, drop_read_id % 4, 0));
  soft_read_line(6, 8'(8'hA0 + drop_read_id % 32), soft_cell(
                 6, 0, drop_read_id % 2, 0, drop_read_id % 2, drop_read_id % 8));
endtask

task automatic drop_point_slot(longint w, bit sr, drop_point_e point,
                               inout drop_reference_t reference);
  /*verilator no_inline_task*/
  string  where;
  longint drop;
  longint ack_rise;
  longint mstr_rise;
  longint mstr_fall;
  longint ctrl_rise;
  longint fall;
  longint first_normal;
  longint update;
  longint prea_last;
  longint sre_last;
  int     preas;
  int     entered;
  int     failures_start;
  bit     acked;
  bit     late;

  update = longint'(update_slot_len(active_cfg));
  failures_start = vd_assert_pkg::failures;
  where = $sformatf("%s: %s request, %s", test_name, sr ? "self-refresh" : "plain", point.name());

  case (point)
    DropNone: drop = PointRelease;
    DropBefore: drop = $urandom_range(1);
    DropPrea:
    drop = reference.prea_first + $urandom_range(int'(reference.prea_last - reference.prea_first));
    DropAfterEntry: begin
      longint lo;
      longint hi;
      lo   = (sr ? reference.sre_last : reference.prea_last) + 1;
      hi   = reference.ack - 3;
      drop = (hi > lo) ? lo + $urandom_range(int'(hi - lo)) : lo;
    end
    DropThreeBeforeAck: drop = reference.ack - 3;
    DropTwoBeforeAck: drop = reference.ack - 2;
    default: drop = reference.ack - 1;
  endcase
  drop += w;

  fork
    u_phy.drop_phy_master(4'hF, sr, 2'd0, w - PointLead, drop, acked, ack_rise);
    begin
      drop_reads(w - PointReadBefore);
      drop_reads(w + PointReadAfter);
    end
  join
  wait_until(w + update + 8);
  axi_wait(0, 20000);
  axi_wait(6, 20000);

  mstr_rise    = grant_in(u_maint.GrantPhyMstr, w, w + update, mstr_fall);
  ctrl_rise    = grant_in(u_maint.GrantCtrl, w, w + update - 1, fall);
  entered      = ranks_with(CmdSre, w + 4, w + update + 3, sre_last);
  first_normal = u_maint.first_normal_from(w + 4);
  preas        = ranks_with(CmdPrea, w + 4, w + update + 3, prea_last);
  $display("%s: w %0d, drop at w + %0d, PREA at w +%s, SRE at w +%s, SRX at w +%s", where, w,
           drop - w, offsets_of(CmdPrea, w, w + 4, w + update + 3), offsets_of(
           CmdSre, w, w + 4, w + update + 3), offsets_of(CmdSrx, w, w + 4, w + update + 3));
  $display("%s: phymstr_ack at %s, ctrlupd_req at %s, first normal command at %s", where,
           after_text(mstr_rise, w), after_text(ctrl_rise, w), after_text(first_normal, w));
  test_check(vd_assert_pkg::failures == failures_start, $sformatf(
             "%s: %0d assertion failures in the slot, the last by %s",
             where,
             vd_assert_pkg::failures - failures_start,
             after_text(
                 assert_seen, w
             )
             ));
  test_check(preas == NumRanks, $sformatf(
             "%s: PREA of %0d of %0d ranks in the slot", where, preas, NumRanks));

  // Reference slot
  // Its cycles place the drops of the later slots and are no expected values.
  if (point == DropNone) begin
    longint entry_last;
    reference.prea_first = -1;
    reference.prea_last  = (prea_last < 0) ? -1 : prea_last - w;
    reference.sre_last   = (sre_last < 0) ? -1 : sre_last - w;
    for (int r = 0; r < NumRanks; r++) begin
      longint prea;
      prea = u_maint.first_after(r, CmdPrea, w + 3);
      if (prea < 0 || prea > w + update + 3) continue;
      if (reference.prea_first < 0 || prea - w < reference.prea_first) begin
        reference.prea_first = prea - w;
      end
    end
    reference.ack = ack_rise - w;
    entry_last    = (sre_last > prea_last) ? sre_last : prea_last;
    $display("%s: PREAs at w + %0d to w + %0d, last SRE at w + %0d, acknowledge at w + %0d", where,
             reference.prea_first, reference.prea_last, reference.sre_last, reference.ack);
    test_check(acked && mstr_rise == ack_rise, $sformatf("%s: no acknowledge without a drop", where
               ));
    test_check(reference.prea_first >= 0, $sformatf("%s: no PREA in the reference slot", where));
    test_check(ack_rise >= w + longint'(update_drain(active_cfg)) + 3, $sformatf(
               "%s: acknowledge at w + %0d, before w + D_upd + 3", where, ack_rise - w));
    test_check(entry_last >= 0 && ack_rise >= entry_last + 3, $sformatf(
               "%s: acknowledge at w + %0d, %0d cycles after the last PREA or SRE",
               where,
               ack_rise - w,
               ack_rise - entry_last
               ));
    test_check(!sr || entered == NumRanks, $sformatf(
               "%s: %0d ranks entered self-refresh", where, entered));
    return;
  end

  // Around the acknowledge
  if (point inside {DropThreeBeforeAck, DropTwoBeforeAck, DropOneBeforeAck}) begin
    test_check(
        prea_last - w == reference.prea_last
        && (sre_last < 0 ? -1 : sre_last - w) == reference.sre_last
        && drop > prea_last && drop > sre_last,
        $sformatf(
        "%s: case not reached: last PREA at %s and SRE at %s against w + %0d and w + %0d",
        where,
        after_text(
            prea_last, w
        ),
        after_text(
            sre_last, w
        ),
        reference.prea_last,
        reference.sre_last
        ));
  end
  if (point inside {DropTwoBeforeAck, DropOneBeforeAck}) begin
    test_check(
        acked && mstr_rise == ack_rise && ack_rise >= drop + 1 && ack_rise <= drop + 2
        && mstr_fall == drop + 3,
        $sformatf(
        "%s: acknowledge at %s to %s after a drop at w + %0d, wanted a rise at w + %0d or w + %0d and a fall at w + %0d",
        where,
        after_text(
            mstr_rise, w
        ),
        after_text(
            mstr_fall, w
        ),
        drop - w,
        drop - w + 1,
        drop - w + 2,
        drop - w + 3
        ));
  end else if (drop <= w + reference.ack - 3) begin
    test_check(!acked && mstr_rise < 0, $sformatf(
               "%s: acknowledged at w + %0d after a drop at w + %0d", where, mstr_rise - w, drop - w
               ));
  end else if (acked) begin
    test_check(ack_rise <= drop + 2 && mstr_fall == drop + 3, $sformatf(
               "%s: acknowledge in cycles w + %0d to w + %0d after a drop at w + %0d",
               where,
               mstr_rise - w,
               mstr_fall - w - 1,
               drop - w
               ));
  end

  // Self-refresh drop from P - 2 on
  late = sr && prea_last >= 0 && drop >= prea_last - u_maint.SreCut;
  $display("%s: last PREA P at w + %0d, drop at P %s %0d, %s", where, prea_last - w,
           (drop < prea_last) ? "-" : "+", (drop < prea_last) ? prea_last - drop : drop - prea_last,
           late ? "SREs may follow" : "no SRE");
  if (sr && point inside {DropAfterEntry, DropThreeBeforeAck, DropTwoBeforeAck, DropOneBeforeAck})
  begin
    test_check(
        entered == NumRanks, $sformatf(
        "%s: %0d ranks entered self-refresh before the drop, case not reached", where, entered));
  end

  if (late) begin
    for (int r = 0; r < NumRanks; r++) begin
      longint sre;
      sre = u_maint.first_after(r, CmdSre, w + 3);
      if (sre < 0 || sre > w + update + 3) continue;
      test_check(
          sre <= drop + u_maint.SreAfterDrop, $sformatf(
          "%s: SRE of rank %0d at w + %0d, %0d cycles after the drop", where, r, sre - w, sre - drop
          ));
      test_check(u_maint.first_after(r, CmdSrx, sre) inside {[sre + 1 : w + update + 3]}, $sformatf(
                 "%s: no SRX of rank %0d in the slot", where, r));
      test_check(!u_phy.rank_self_refresh(r), $sformatf(
                 "%s: rank %0d still in self-refresh after the slot", where, r));
    end
    test_check(
        grants_in(w, w + update) == (acked ? 1 : 0), $sformatf(
        "%s: %0d grants in a slot that serves no further request", where, grants_in(w, w + update)
        ));
    test_check(first_normal >= w + update + 4, $sformatf(
               "%s: normal command at w + %0d, before the end of the slot", where, first_normal - w
               ));
  end else begin
    test_check(entered == 0, $sformatf(
               "%s: %0d ranks entered self-refresh after a drop at w + %0d, last PREA at w + %0d",
               where,
               entered,
               drop - w,
               prea_last - w
               ));
    test_check(ctrl_rise >= 0, $sformatf("%s: no controller update", where));
    test_check(
        first_normal >= 0 && first_normal < w + update, $sformatf(
        "%s: the slot did not end early, first normal command at w + %0d", where, first_normal - w
        ));
  end
endtask

task automatic test_phymstr_drop_points();
  /*verilator no_inline_task*/
  cfg_t            cfg;
  soft_region_t    region;
  int unsigned     frame;
  longint          w;
  drop_reference_t reference;
  drop_point_e     points    [7];

  cfg                  = soft_cfg("h3s1");
  cfg.refresh.ref_en   = 1'b1;
  cfg.refresh.upd_slot = 10'(DropUpdSlot);
  frame                = 8 * frame_window(cfg);
  start_watchdog(48 * frame);
  ctrlupd_ack_mode   = CtrlupdAckPulse;
  ctrlupd_ack_cycles = 4;
  bring_up(cfg);

  region = '{selects: 1, banks: 2, rows: 2, cols: 8};
  soft_preload(6, region);
  preload(0, 1, 4);
  axi_wait_all(20000);

  // Drop slot, order slot and the PHY master after it
  // No rank owes a REF at a drop slot, so every request counts as taken.
  points = '{
      DropNone,
      DropBefore,
      DropPrea,
      DropAfterEntry,
      DropThreeBeforeAck,
      DropTwoBeforeAck,
      DropOneBeforeAck
  };
  next_update_start(w);
  for (int kind = SelfRefresh ? 1 : 0; kind >= 0; kind--) begin
    reference = '{default: -1};
    foreach (points[k]) begin
      string where;
      w += frame;
      drop_point_slot(w, kind == 1, points[k], reference);
      where = $sformatf("%s: %s request, %s", test_name, (kind == 1) ? "self-refresh" : "plain",
                        points[k].name());
      w += frame;
      drop_order_slot(w, 1'b1, where);
      w += frame;
    end
  end

  wait_until(w + frame);
  test_check(u_sb.model.bytes_checked > 0, "no read data was checked");
  for (int r = 0; r < NumRanks; r++) check_ref_between_sr(r);
  check_counters();
endtask
