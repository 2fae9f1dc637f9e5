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
localparam int SrxFirstLo = -1;  // SRX of rank 3 in the first cycles of the slot
localparam int SrxFirstHi = 6;
localparam int SrReturnSlack = 32;  // own SRE after its earliest cycle
localparam int PointLead = 40;
localparam int PointRelease = 60;  // release of an acknowledged request
localparam int PointReadBefore = 60;
localparam int PointReadAfter = 30;
localparam int SreCutCycles = 2;  // latest drop before the last PREA that lets SREs out
localparam int SreLastAfterDrop = 5;  // latest SRE of a dropped request after the drop

// First cycle by which an assertion had failed, or -1
longint assert_seen = -1;

always @(posedge clk) begin
  if (assert_seen < 0 && vd_assert_pkg::failures != 0) assert_seen = longint'(now_cycle);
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

function automatic int sre_ranks_in(longint lo, longint hi);
  int count;
  count = 0;
  for (int r = 0; r < NumRanks; r++) begin
    if (u_maint.first_after(r, CmdSre, lo - 1) inside {[lo : hi]}) count++;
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

// ===========================================================================
// phymstr_drop_ref_wait: self-refresh request dropped while a PREA waits tXS
// ===========================================================================
// Rank 3 is in its own self-refresh with its REF taken, and a soft read
// wakes it so that its SRX comes in the first cycles of the slot. The PREA
// of rank 3 then waits out tXS, and the PHY drops the request before that,
// in cycle w + 9 with seed 1 and anywhere in that wait with other seeds.
task automatic test_phymstr_drop_ref_wait();
  /*verilator no_inline_task*/
  cfg_t         cfg;
  soft_region_t region;
  int unsigned  frame;
  int unsigned  update;
  longint       w;
  longint       next;
  longint       sre;
  longint       srx;
  longint       prea;
  longint       ctrl_rise;
  longint       mstr_rise;
  longint       upd_rise;
  longint       fall;
  longint       ref_at;
  longint       last;
  longint       earliest;
  longint       ack_rise;
  longint       xs_cycles;
  longint       drop;
  longint       prea_last;
  bit           acked;
  bit           reached;
  bit           taken;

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

  // The case: request at w - 39, read at w - 10, drop at w + 9
  xs_cycles = (longint'(cfg.timing.xs) + 3) / 4;
  drop      = DropAt;
  if (seed != 1) drop += $urandom_range(int'(xs_cycles) - DropAt - 4);
  next_update_start(w);
  w += frame;
  drop += w;
  fork
    u_phy.drop_phy_master(4'hF, 1'b1, 2'd0, w - DropLead, drop, acked, ack_rise);
    begin
      at_cycle(w - DropReadLead - 1);
      test_check(
          u_phy.g_rank[3].u_dram.in_self_refresh(),
          "rank 3 is not in its own self-refresh before the slot, so the case is not reached");
      at_cycle(w - DropReadLead);
      soft_read_line(6, 8'h71, soft_cell(6, 0, 0, 0, 1, 2));
    end
  join
  wait_until(w + update + 8);

  // Reached: SRX in the first cycles, drop before tXS allows the PREA
  srx  = u_maint.first_after(3, CmdSrx, w - DropReadLead);
  prea = u_maint.first_after(3, CmdPrea, srx);
  $display("%s: window start %0d, SRX of rank 3 at %s, its next PREA at %s, drop at w + %0d",
           test_name, w, after_text(srx, w), after_text(prea, w), drop - w);
  $display("%s: PREA per rank at w +%s, SRE per rank at w +%s", test_name, offsets_of(
           CmdPrea, w, w + 4, w + update + 3), offsets_of(CmdSre, w, w + 4, w + update + 3));
  prea_last = -1;
  for (int r = 0; r < NumRanks; r++) begin
    longint at;
    at = u_maint.first_after(r, CmdPrea, w + 3);
    if (at >= 0 && at <= w + update + 3 && at > prea_last) prea_last = at;
  end
  taken = drop + SreCutCycles < prea_last;
  $display("%s: last PREA of the slot at %s, the drop %s", test_name, after_text(prea_last, w),
           taken ? "counts as taken" : "waits for a REF");
  reached = srx >= w + SrxFirstLo && srx <= w + SrxFirstHi && drop < srx + xs_cycles;
  test_check(reached, $sformatf(
             "case not reached: SRX of rank 3 at w + %0d, wanted w + %0d to w + %0d",
             srx - w,
             SrxFirstLo,
             SrxFirstHi
             ));
  test_check(prea < 0 || prea >= srx + xs_cycles, $sformatf(
             "PREA of rank 3 %0d cycles after its SRX, tXS is %0d cycles", prea - srx, xs_cycles));

  // Slot outcome
  ctrl_rise = grant_in(0, w, w + update - 1, fall);
  mstr_rise = grant_in(2, w, w + update + 3, fall);
  $display("%s: ctrlupd_req rises at %s, phymstr_ack at %s", test_name, after_text(ctrl_rise, w),
           after_text(ack_rise, w));
  test_check(ctrl_rise >= 0, "no controller update in the slot of the dropped request");
  test_check(!acked && mstr_rise < 0, "the dropped request was acknowledged");
  test_check(sre_ranks_in(w + 1, w + update + 3) == 0, "SRE in the slot of the dropped request");
  test_check(
      vd_assert_pkg::failures == 0, $sformatf(
      "%0d assertion failures, the first by %s", vd_assert_pkg::failures, after_text(assert_seen, w)
      ));
  axi_wait(6, 20000);

  // Rank 3 back in its own self-refresh once it has had its REF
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

  // Next slot. A drop by P - 3 counts as taken, so the PHY update goes
  // first and the PHY master follows in the slot after. A later drop counts
  // as high at the end of the PREAs and waits for the REF that rank 3 owes,
  // so the PHY master goes first.
  next = w + frame;
  at_cycle(next - PointLead - 1);
  fork
    u_phy.request_phy_update(2'd0, 4);
    u_phy.request_phy_master(4'hF, 1'b0, 2'd0, 4);
  join
  wait_until(next + frame + update + 8);
  upd_rise  = grant_in(1, next, next + update, fall);
  mstr_rise = grant_in(2, next, next + update, fall);
  last      = grant_in(2, next + frame, next + frame + update, fall);
  $display(
      "%s: next slot from w + %0d: phyupd_ack at %s, phymstr_ack at %s, in the slot after at %s",
      test_name, next - w, after_text(upd_rise, next), after_text(mstr_rise, next), after_text(
      last, next + frame));
  test_check(upd_rise >= 0, "no PHY update in the slot after the dropped request");
  if (taken) begin
    test_check(mstr_rise < 0,
               "the PHY master went ahead of the PHY update after a dropped request");
    test_check(last >= 0, "the PHY master was not served in the slot after the PHY update");
  end else begin
    test_check(mstr_rise >= 0 && mstr_rise < upd_rise,
               "the PHY master did not go first after a request that waited for a REF");
  end
  check_counters();
endtask

// ===========================================================================
// phymstr_drop_points: drops before the slot, in the PREAs, after the SREs
// and in the grant decision cycle
// ===========================================================================
// A reference slot without a drop gives the cycles of the PREAs, the SREs
// and the acknowledge, counted from the window start. Each later slot drops
// the same request at one point. Reads before and during every slot check
// the data around it, and the controller update is acknowledged by a short
// pulse so that a slot can end early.
typedef struct {
  longint prea_first;
  longint prea_last;
  longint sre_last;
  longint ack;
} drop_ref_t;

typedef enum int {
  DropNone,
  DropBefore,
  DropPrea,
  DropAfterEntry,
  DropDecision
} drop_point_e;

int unsigned drop_read_id = 0;

task automatic drop_reads(longint at);
  at_cycle(at);
  drop_read_id++;
  read_line(0, 8'(8'h80 + drop_read_id % 32), port_cell(0, 0, drop_read_id % 4, 0));
  soft_read_line(6, 8'(8'hA0 + drop_read_id % 32), soft_cell(
                 6, 0, drop_read_id % 2, 0, drop_read_id % 2, drop_read_id % 8));
endtask

task automatic drop_point_slot(longint w, bit sr, drop_point_e point, inout drop_ref_t ref_slot);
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
  int     entered;
  bit     acked;
  bit     late;

  update = longint'(update_slot_len(active_cfg));
  case (point)
    DropNone: drop = PointRelease;
    DropBefore: drop = $urandom_range(1);
    DropPrea:
    drop = ref_slot.prea_first + $urandom_range(int'(ref_slot.prea_last - ref_slot.prea_first));
    DropAfterEntry: begin
      longint lo;
      longint hi;
      lo   = (sr ? ref_slot.sre_last : ref_slot.prea_last) + 1;
      hi   = ref_slot.ack - 3;
      drop = (hi > lo) ? lo + $urandom_range(int'(hi - lo)) : lo;
    end
    default: drop = ref_slot.ack - 2 - $urandom_range(1);
  endcase
  drop += w;
  where = $sformatf("%s: %s request, %s", test_name, sr ? "self-refresh" : "plain", point.name());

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

  mstr_rise    = grant_in(2, w, w + update, mstr_fall);
  ctrl_rise    = grant_in(0, w, w + update - 1, fall);
  entered      = sre_ranks_in(w + 4, w + update + 3);
  first_normal = u_maint.first_normal_from(w + 4);
  $display("%s: w %0d, drop at w + %0d, PREA at w +%s, SRE at w +%s, SRX at w +%s", where, w,
           drop - w, offsets_of(CmdPrea, w, w + 4, w + update + 3), offsets_of(
           CmdSre, w, w + 4, w + update + 3), offsets_of(CmdSrx, w, w + 4, w + update + 3));
  $display("%s: phymstr_ack at %s, ctrlupd_req at %s, first normal command at %s", where,
           after_text(mstr_rise, w), after_text(ctrl_rise, w), after_text(first_normal, w));
  test_check(vd_assert_pkg::failures == 0, $sformatf(
             "%s: %0d assertion failures, the first by %s",
             where,
             vd_assert_pkg::failures,
             after_text(
                 assert_seen, w
             )
             ));

  // Reference slot
  if (point == DropNone) begin
    ref_slot.prea_first = -1;
    ref_slot.prea_last  = -1;
    ref_slot.sre_last   = -1;
    for (int r = 0; r < NumRanks; r++) begin
      longint prea;
      longint sre;
      prea = u_maint.first_after(r, CmdPrea, w + 3) - w;
      sre  = u_maint.first_after(r, CmdSre, w + 3) - w;
      if (prea >= 4 && prea <= update) begin
        if (ref_slot.prea_first < 0 || prea < ref_slot.prea_first) ref_slot.prea_first = prea;
        if (prea > ref_slot.prea_last) ref_slot.prea_last = prea;
      end
      if (sre >= 4 && sre <= update && sre > ref_slot.sre_last) ref_slot.sre_last = sre;
    end
    ref_slot.ack = ack_rise - w;
    test_check(acked && mstr_rise == ack_rise, $sformatf("%s: no acknowledge without a drop", where
               ));
    test_check(ref_slot.prea_first >= 0, $sformatf("%s: no PREA in the reference slot", where));
    $display("%s: PREAs at w + %0d to w + %0d, last SRE at w + %0d, acknowledge at w + %0d", where,
             ref_slot.prea_first, ref_slot.prea_last, ref_slot.sre_last, ref_slot.ack);
    test_check(!sr || entered == NumRanks, $sformatf(
               "%s: %0d ranks entered self-refresh", where, entered));
    return;
  end

  // Acknowledge: none when the request was low three cycles before it
  // would rise, else at most a late one that falls three cycles after the drop
  if (drop <= w + ref_slot.ack - 3) begin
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

  // A self-refresh request low from P - 2 on, with P the last PREA of the
  // slot, counts as high when the PREAs end. No rank owes a REF here, so
  // its SREs can follow up to five cycles after the drop, every rank that
  // entered takes SRX and the slot runs to its full length without a
  // further grant. Any other drop gets no SRE, the controller update and an
  // early end.
  prea_last = -1;
  for (int r = 0; r < NumRanks; r++) begin
    longint prea;
    prea = u_maint.first_after(r, CmdPrea, w + 3);
    if (prea >= 0 && prea <= w + update + 3 && prea > prea_last) prea_last = prea;
  end
  if (prea_last < 0) prea_last = w + ref_slot.prea_last;
  late = sr && drop >= prea_last - SreCutCycles;
  $display("%s: last PREA P at w + %0d, drop at P %s %0d, %s", where, prea_last - w,
           (drop < prea_last) ? "-" : "+", (drop < prea_last) ? prea_last - drop : drop - prea_last,
           late ? "SREs may follow" : "no SRE");
  if (sr && point inside {DropAfterEntry, DropDecision}) begin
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
          sre <= drop + SreLastAfterDrop, $sformatf(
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
  cfg_t         cfg;
  soft_region_t region;
  int unsigned  frame;
  longint       w;
  drop_ref_t    ref_slot;
  drop_point_e  points   [5];

  cfg                  = soft_cfg("h3s1");
  cfg.refresh.ref_en   = 1'b1;
  cfg.refresh.upd_slot = 10'(DropUpdSlot);
  frame                = 8 * frame_window(cfg);
  start_watchdog(16 * frame);
  ctrlupd_ack_mode   = CtrlupdAckPulse;
  ctrlupd_ack_cycles = 4;
  bring_up(cfg);
  region = '{selects: 1, banks: 2, rows: 2, cols: 8};
  soft_preload(6, region);
  preload(0, 1, 4);
  axi_wait_all(20000);

  points = '{DropNone, DropBefore, DropPrea, DropAfterEntry, DropDecision};
  next_update_start(w);
  for (int kind = SelfRefresh ? 1 : 0; kind >= 0; kind--) begin
    ref_slot = '{default: -1};
    foreach (points[k]) begin
      w += frame;
      drop_point_slot(w, kind == 1, points[k], ref_slot);
    end
  end
  wait_until(w + frame);
  test_check(u_sb.model.bytes_checked > 0, "no read data was checked");
  for (int r = 0; r < NumRanks; r++) check_ref_between_sr(r);
  check_counters();
endtask
