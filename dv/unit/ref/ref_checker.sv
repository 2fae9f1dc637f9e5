// =============================================================================
// ref_checker.sv : refresh, ZQ and update slot rules seen at the ports
// =============================================================================

module ref_checker
  import vd_pkg::*;
  import vd_reg_pkg::*;
  import ref_tb_pkg::*;
  import ref_fail_pkg::fail;
(
    input logic   clk_i,
    input logic   rst_ni,
    input longint cycle_i,
    input cfg_t   cfg_i,

    // Design outputs and the stub arbiter's decisions
    input     maint_req_t [NumRanks-1:0] maint_i,
    input     logic       [NumRanks-1:0] hold_i,
    input     logic       [  NumRanks:0] slot_i,
    input var decision_t                 decision_i,
    input     logic       [NumRanks-1:0] down_i,
    input     logic       [NumRanks-1:0] busy_i,
    input     logic       [NumRanks-1:0] hold_next_i,
    input     logic       [NumRanks-1:0] self_i,
    input     logic                      lp_active_i,
    input     logic       [NumRanks-1:0] cke_low_i,
    input     logic       [NumRanks-1:0] scrub_start_i,
    input     logic       [NumRanks-1:0] scrub_stop_i,
    input     logic       [NumRanks-1:0] scrub_busy_i,
    input     logic       [NumRanks-1:0] scrub_hold_i,
    input     logic       [NumRanks-1:0] xsdll_i,
    input     logic       [NumRanks-1:0] issued_i,

    // DFI handshakes
    input logic ctrlupd_req_i,
    input logic ctrlupd_ack_i,
    input logic phyupd_req_i,
    input logic phyupd_ack_i,
    input logic phymstr_req_i,
    input logic phymstr_sel_i,
    input logic phymstr_ack_i,

    // Hold of soft self-refresh entry for a waiting PHY master
    input logic self_block_i
);

  localparam int Upd = NumRanks;

  // The PHY request reaches the unit in its DFI cycle, and a command decided
  // in cycle d is on the DFI in cycle d + CmdDelay. With the drop c and the
  // last PREA P counted at the DFI, c <= P - 3 becomes a drop no later than
  // the decision of the last PREA, and an SRE on the DFI by c + 5 one
  // decided by c + 5 - CmdDelay.
  localparam int SreAfterDrop = 5 - CmdDelay;
  // A grant driven in cycle g is on the DFI in cycle g + 1, so the three
  // cycles after a PREA or SRE on the DFI, and the five after the low-power
  // handshake ends, become these lags from the decision and from the last
  // cycle of lp_active.
  localparam int GrantAfterCommand = CmdDelay + 3 - 1;
  localparam int GrantAfterLowPower = 1 + 5 - 1;

  // PHY master request in cycle w - 1 of an update slot
  typedef enum int {
    MasterNone,      // low, nothing to take
    MasterDeferred,  // the PHY update goes first
    MasterTaken,
    MasterEither     // the order of the previous slot is not known
  } master_e;

  // What the slot's PHY master request counts as for the next slot
  typedef enum int {
    OrderFree,
    OrderTaken,
    OrderUnknown
  } order_e;

  // ===========================================================================
  // Expected values
  // ===========================================================================
  longint window, frame, upd_len, exit_len, drain_len;
  longint slot_len[NumRanks];

  always_comb begin
    window = longint'(window_cycles(cfg_i));
    frame  = longint'(frame_cycles(cfg_i));
    for (int r = 0; r < NumRanks; r++) slot_len[r] = longint'(slot_cycles(cfg_i, r));
    upd_len   = longint'(update_cycles(cfg_i));
    exit_len  = longint'(exit_cycles(cfg_i));
    drain_len = longint'(drain_cycles(cfg_i));
  end

  function automatic int zq_every();
    return (cfg_i.refresh.zq_interval == 0) ? 1 : int'(cfg_i.refresh.zq_interval);
  endfunction

  // Busy time of a command on its rank, nCK
  function automatic longint busy_nck(input cmd_e cmd);
    unique case (cmd)
      CmdRef:  return longint'(cfg_i.timing.rfc);
      CmdZqcs: return longint'(cfg_i.timing.zqcs);
      default: return longint'(cfg_i.timing.rp);
    endcase
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================
  bit                                      anchored;
  longint                                  anchor;

  // Refresh slots
  bit                                      ref_open         [NumRanks];
  longint                                  ref_start        [NumRanks];
  bit                                      ref_hard         [NumRanks];
  bit                                      ref_down         [NumRanks];
  int                                      ref_count        [NumRanks];
  bit                                      zq_expect        [NumRanks];
  bit                                      got_prea         [NumRanks];
  bit                                      got_ref          [NumRanks];
  bit                                      got_zq           [NumRanks];
  longint                                  busy_until       [NumRanks];
  bit                                      hold_dropped     [NumRanks];
  bit                                      hard_seen        [NumRanks];
  longint                                  hard_last        [NumRanks];

  // Soft credit: refreshes owed, and whether the count still follows the
  // design after a rank was down
  int                                      owed             [NumRanks];
  bit                                      owed_exact       [NumRanks];

  // An SRX placed on the DFI and no REF placed since
  bit                                      srx_owed         [NumRanks];

  // Update slot
  bit                                      upd_open;
  bit                                      upd_seen;
  longint                                  upd_start;
  longint                                  upd_last;
  longint                                  upd_end;
  bit                                      upd_prea         [NumRanks];
  bit                                      upd_sre          [NumRanks];
  bit                                      upd_srx          [NumRanks];
  longint                                  upd_srx_nck      [NumRanks];
  bit                                      upd_down;
  bit                                      upd_sr;
  bit                                      upd_granted;
  bit                                      upd_ctrl;
  longint                                  forced_at;
  longint                                  forced_room;
  longint                                  upd_withdrawn;

  // PHY master of the update slot
  master_e                                 master_state;
  order_e                                  master_order;
  bit                                      upd_master_sr;
  bit                                      upd_phyupd;
  bit                                      upd_acked;
  longint                                  master_low;
  longint                                  last_prea;
  longint                                  last_sre;
  bit                                      owed_start;
  bit                                      owed_prea;
  logic                                    sr_low_q;
  logic                                    sr_low_prev;
  longint                                  sr_low_at;
  longint                                  lp_last;

  // Handshake history
  logic       [         2:0]               grant_q;
  logic       [         1:0]               ctrlupd_ack_h;
  logic       [         1:0]               phyupd_req_h;
  logic       [         1:0]               phymstr_req_h;
  logic       [         1:0]               phymstr_sel_h;
  logic       [         1:0][NumRanks-1:0] busy_h;
  logic       [  NumRanks:0]               slot_q;
  logic       [NumRanks-1:0]               hold_q;
  maint_req_t [NumRanks-1:0]               maint_q;
  logic       [NumRanks-1:0]               acked_q;
  longint                                  last_decision;
  longint                                  withdraw_at      [NumRanks];
  longint                                  phyupd_asked;
  longint                                  phymstr_asked;
  bit                                      down_since_ask;

  // Scrub phase of each refresh slot
  bit                                      scrub_started    [NumRanks];
  bit                                      scrub_done       [NumRanks];
  longint                                  prea_at          [NumRanks];
  bit                                      prea_xsdll       [NumRanks];
  bit                                      prea_self        [NumRanks];
  int                                      scrub_skips;
  int                                      scrub_busy_skips;
  bit                                      scrub_expect     [NumRanks];
  int                                      busy_slots       [NumRanks];
  logic       [NumRanks-1:0]               scrub_hold_q;
  logic       [         1:0][NumRanks-1:0] self_h;
  logic       [         1:0][NumRanks-1:0] low_h;
  logic       [NumRanks-1:0]               hold_next_q;
  logic       [NumRanks-1:0]               scrub_busy_q;
  logic                                    lp_active_q;

  // Counts for the summary and for coverage of the run
  int hard_slots, soft_slots, refs, zqs, upd_slots, withdrawals, scrubs, lp_delayed;
  int ctrl_grants, phy_grants, master_grants, master_sr_grants, forced_drops;
  int soft_postponed, soft_pulled;
  int deferred_slots, master_drops, drop_sres, early_drops;

  // A rank with CKE raised that owes the REF of an SRX
  function automatic bit owed_any();
    for (int r = 0; r < NumRanks; r++) begin
      if (srx_owed[r] && !cke_low_i[r]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit any_sre();
    for (int r = 0; r < NumRanks; r++) begin
      if (upd_sre[r]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit any_prea();
    for (int r = 0; r < NumRanks; r++) begin
      if (upd_prea[r]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit every_prea();
    for (int r = 0; r < NumRanks; r++) begin
      if (!upd_prea[r]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Last unit cycle for the last PREA of a self-refresh PHY master, X_upd + 3
  // before the slot ends
  function automatic longint sr_prea_deadline();
    return upd_start - 1 + upd_len - exit_len - 3;
  endfunction

  function automatic longint longest(input longint a, input longint b);
    return (a > b) ? a : b;
  endfunction

  // ===========================================================================
  // Per cycle
  // ===========================================================================
  task automatic on_decision(input longint c);
    int   r;
    cmd_e cmd;
    r             = decision_i.rank;
    cmd           = decision_i.cmd;
    last_decision = c;
    if (grant_q != '0 || ctrlupd_req_i || phyupd_ack_i || phymstr_ack_i) begin
      fail($sformatf("%s of rank %0d decided during an update handshake", cmd.name(), r));
    end
    if (!hold_i[r]) fail($sformatf("%s of rank %0d decided without its hold", cmd.name(), r));

    // One REF between a self-refresh exit and the next entry
    if (issued_i[r]) begin
      if (cmd == CmdSre && srx_owed[r] && cfg_i.refresh.ref_en && !cke_low_i[r] && !low_h[0][r])
        fail($sformatf("SRE of rank %0d without a REF since its last SRX", r));
      if (cmd == CmdSrx) srx_owed[r] = 1'b1;
      if (cmd == CmdRef) srx_owed[r] = 1'b0;
    end

    if (slot_i[r]) begin
      unique case (cmd)
        CmdPrea: begin
          if (got_prea[r]) fail($sformatf("second PREA in a slot of rank %0d", r));
          prea_at[r]    = c;
          prea_xsdll[r] = 1'b0;
          prea_self[r]  = 1'b0;
        end
        CmdRef: begin
          if (!got_prea[r] || got_ref[r]) fail($sformatf("REF of rank %0d out of order", r));
          if (scrub_expect[r] && !ref_down[r] && !scrub_done[r] && !prea_xsdll[r] && !prea_self[r])
            fail($sformatf("REF of rank %0d without its scrub phase", r));
          if (scrub_busy_i[r] || scrub_busy_q[r])
            fail($sformatf("REF of rank %0d decided while the scrubber is busy", r));
          refs++;
          // Only a REF placed on the DFI pays off the credit
          if (!ref_hard[r] && issued_i[r]) owed[r]--;
        end
        CmdZqcs: begin
          if (!got_ref[r] || got_zq[r]) fail($sformatf("ZQCS of rank %0d out of order", r));
          if (!zq_expect[r]) fail($sformatf("ZQCS of rank %0d off its interval", r));
          zqs++;
        end
        default: fail($sformatf("%s in a refresh slot of rank %0d", cmd.name(), r));
      endcase
      got_prea[r] |= (cmd == CmdPrea);
      got_ref[r] |= (cmd == CmdRef);
      got_zq[r] |= (cmd == CmdZqcs);
      busy_until[r] = decision_i.nck + busy_nck(cmd);
    end else if (slot_i[Upd]) begin
      if ((cmd == CmdPrea || cmd == CmdSre)
          && (master_state == MasterNone || master_state == MasterDeferred))
        fail($sformatf("%s of rank %0d in an update slot that took no PHY master", cmd.name(), r));
      if (cmd == CmdPrea && upd_master_sr && !SelfRefresh)
        fail("PREA for a self-refresh PHY master in a build without it");
      if (cmd == CmdPrea) begin
        last_prea = c;
        owed_prea = owed_any();
      end

      // A request that drops before the slot asks for its SRE gets none, and
      // a later drop stops the SREs not yet decided
      if (cmd == CmdSre) begin
        if (master_low >= 0 && master_low <= last_prea) begin
          fail($sformatf(
               "SRE of rank %0d after the PHY master request dropped in cycle %0d, last PREA in cycle %0d",
               r,
               master_low,
               last_prea
               ));
        end
        if (master_low >= 0 && c > master_low + SreAfterDrop) begin
          fail($sformatf(
               "SRE of rank %0d decided %0d cycles after the PHY master request dropped",
               r,
               c - master_low
               ));
        end
        if (master_low >= 0) drop_sres++;
        last_sre = c;
      end

      unique case (cmd)
        CmdPrea: if (upd_prea[r]) fail($sformatf("second PREA of rank %0d in an update slot", r));
        CmdSre:  if (!upd_prea[r] || upd_sre[r]) fail($sformatf("SRE of rank %0d out of order", r));
        CmdSrx:  if (!upd_sre[r] || upd_srx[r]) fail($sformatf("SRX of rank %0d out of order", r));
        default: fail($sformatf("%s in an update slot", cmd.name()));
      endcase
      upd_prea[r] |= (cmd == CmdPrea);
      upd_sre[r] |= (cmd == CmdSre);
      if (cmd == CmdSrx) begin
        upd_srx[r]     = 1'b1;
        upd_srx_nck[r] = decision_i.nck;
      end
    end else begin
      fail($sformatf("%s of rank %0d decided outside every slot", cmd.name(), r));
    end
  endtask

  // Soft dues at the start of each rank's own window
  task automatic on_due(input longint c);
    longint offset;
    int     w;
    if (!anchored || !cfg_i.refresh.ref_en) return;
    offset = (c - anchor + window) % frame;
    if (offset % window != 0) return;
    w = int'(offset / window);
    if (w % 2 != 0 || cfg_i.rank_hard[w/2]) return;
    if (self_h[0][w/2] || low_h[1][w/2]) return;
    owed[w/2]++;
    if (owed_exact[w/2] && owed[w/2] > 8)
      fail($sformatf("rank %0d owes %0d refreshes", w / 2, owed[w/2]));
  endtask

  task automatic on_ref_start(input longint c, input int r);
    ref_open[r]  = 1'b1;
    ref_start[r] = c;
    ref_hard[r]  = cfg_i.rank_hard[r];
    ref_down[r]  = down_i[r];
    ref_count[r]++;
    zq_expect[r] = cfg_i.refresh.zq_en && (ref_count[r] % zq_every() == 0);
    got_prea[r] = 1'b0;
    got_ref[r] = 1'b0;
    got_zq[r] = 1'b0;
    hold_dropped[r] = 1'b0;
    scrub_started[r] = 1'b0;
    scrub_done[r] = 1'b0;

    // Of the forced slots of a soft rank busy before its window, only every
    // fourth has a scrub phase
    scrub_expect[r] = scrub_on(cfg_i) &&
        (cfg_i.rank_hard[r] || !busy_h[1][r] || busy_slots[r] % 4 == 3);
    if (scrub_on(cfg_i) && !cfg_i.rank_hard[r] && busy_h[1][r]) busy_slots[r]++;
    if (scrub_on(cfg_i) && !scrub_expect[r]) scrub_busy_skips++;
    if (scrub_hold_q[r] != scrub_expect[r])
      fail($sformatf(
           "scrub hold of rank %0d is %0d in the cycle before its slot", r, scrub_hold_q[r]));
    prea_at[r]    = -10;
    prea_xsdll[r] = 1'b0;
    prea_self[r]  = 1'b0;
    if (!hold_i[r]) fail($sformatf("slot of rank %0d starts without its hold", r));
    if (!hold_next_q[r]) fail($sformatf("slot of rank %0d starts without hold_next", r));
    if (low_h[1][r]) fail($sformatf("slot of rank %0d whose CKE init never raised", r));
    if (!cfg_i.rank_hard[r] && self_h[0][r])
      fail($sformatf("slot of soft rank %0d in self-refresh", r));

    if (ref_hard[r]) begin
      hard_slots++;
      if (hard_seen[r] && c - hard_last[r] != frame) begin
        fail($sformatf(
             "hard slots of rank %0d %0d cycles apart, frame %0d", r, c - hard_last[r], frame));
      end
      if (anchored && ((c - anchor - longint'(2 * r - 1) * window) % frame) != 0) begin
        fail($sformatf("hard slot of rank %0d off its window", r));
      end
      hard_seen[r] = 1'b1;
      hard_last[r] = c;
    end else begin
      soft_slots++;
      if (anchored) begin
        longint offset;
        int     w;
        offset = (c - anchor + window) % frame;
        w      = int'(offset / window);
        if (offset % window != 0 || w == 1 || (w % 2 == 0 && cfg_i.rank_hard[w/2])) begin
          fail($sformatf("soft slot of rank %0d outside a free window", r));
        end
      end
      if (owed_exact[r]) begin
        if (owed[r] <= -8) fail($sformatf("rank %0d pulls in a ninth refresh", r));
        if (busy_h[1][r] && owed[r] < 8 && !srx_owed[r]) begin
          fail($sformatf("busy rank %0d refreshed while owing only %0d", r, owed[r]));
        end
      end
      if (owed[r] <= 0) soft_pulled++;
      if (owed[r] > 1) soft_postponed++;
    end
  endtask

  task automatic on_ref_end(input longint c, input int r);
    ref_open[r] = 1'b0;
    if (scrub_started[r] && !scrub_done[r])
      fail($sformatf("scrub phase of rank %0d still running at its slot end", r));
    if (maint_q[r].valid)
      fail($sformatf("request of rank %0d still out in its last slot cycle", r));
    if (c - ref_start[r] != slot_len[r]) begin
      fail($sformatf(
           "slot of rank %0d lasted %0d cycles, expected %0d", r, c - ref_start[r], slot_len[r]));
    end
    if (!ref_down[r]) begin
      if (!got_prea[r] || !got_ref[r]) fail($sformatf("slot of rank %0d without PREA and REF", r));
      if (got_zq[r] != zq_expect[r])
        fail($sformatf("slot of rank %0d: ZQCS %0d, expected %0d", r, got_zq[r], zq_expect[r]));
      if (ref_hard[r] && busy_until[r] > 4 * c) begin
        fail($sformatf(
             "hard slot of rank %0d ends %0d nCK before its REF or ZQCS completes",
             r,
             busy_until[r] - 4 * c
             ));
      end
    end
  endtask

  // Scrub start two cycles after the PREA, stop in the last cycles of the
  // slot, and busy from the cycle after the start
  task automatic on_scrub(input longint c);
    for (int r = 0; r < NumRanks; r++) begin
      // The unit sees the PREA a cycle after its decision, from the issue
      // register, and judges tXSDLL and its own self-refresh there
      if (prea_at[r] == c - 1 && xsdll_i[r]) begin
        prea_xsdll[r] = 1'b1;
        if (scrub_on(cfg_i) && !self_i[r]) scrub_skips++;
      end
      if (prea_at[r] == c - 1 && self_i[r]) prea_self[r] = 1'b1;
      if (scrub_start_i[r]) begin
        if (!scrub_on(cfg_i)) fail($sformatf("scrub start on rank %0d without scrubbing", r));
        if (!scrub_expect[r])
          fail($sformatf("scrub start on soft rank %0d in a skipped slot forced while busy", r));
        if (!slot_i[r] || prea_at[r] != c - 2 || scrub_started[r])
          fail($sformatf("scrub start of rank %0d not two cycles after its PREA", r));
        if (prea_xsdll[r]) fail($sformatf("scrub start of rank %0d while tXSDLL runs", r));
        if (prea_self[r]) fail($sformatf("scrub start of rank %0d in its own self-refresh", r));
        scrub_started[r] = 1'b1;
        scrubs++;
      end
      if (scrub_started[r] && !scrub_done[r] && slot_i[r]) begin
        bit late;
        late = (c >= ref_start[r] + slot_len[r] - longint'(stop_cycles(cfg_i)));
        if (scrub_stop_i[r] != late) begin
          fail($sformatf(
               "scrub stop of rank %0d is %0d, %0d cycles into a slot of %0d",
               r,
               scrub_stop_i[r],
               c - ref_start[r],
               slot_len[r]
               ));
        end
        if (!scrub_start_i[r] && !scrub_busy_i[r]) scrub_done[r] = 1'b1;
      end
      if (!cfg_i.rank_hard[r] && slot_i[r] && scrub_started[r] && !scrub_done[r] && !hold_i[r])
        fail($sformatf("soft rank %0d released during its scrub phase", r));

      // Init and commit requests are kept out from the slot's first cycle to
      // the end of the scrub phase
      if (slot_i[r] && scrub_expect[r] && maint_i[r].valid && maint_i[r].cmd == CmdPrea
          && !scrub_hold_i[r])
        fail($sformatf("no scrub hold of rank %0d before the PREA of a scrub slot", r));
      // A phase that reaches the cut loses the slot's hold in the last two
      // cycles. The busy flag that the power unit also takes covers it then.
      if (scrub_started[r] && !scrub_done[r] && !scrub_hold_i[r]
          && !(scrub_busy_i[r] && c >= ref_start[r] + slot_len[r] - 2))
        fail($sformatf("no scrub hold of rank %0d in its scrub phase", r));
      if (scrub_hold_i[r] && !hold_next_i[r] && !(slot_i[r] && scrub_expect[r]
          && (!got_prea[r] || (scrub_started[r] && !scrub_done[r]) || prea_at[r] >= c - 1
              || scrub_busy_q[r])))
        fail($sformatf("scrub hold of rank %0d outside a scrub slot's PREA and phase", r));
    end
  endtask

  task automatic on_upd_start(input longint c);
    upd_open = 1'b1;
    if (!hold_next_q[0]) fail("update slot starts without hold_next");
    if (lp_active_i) lp_delayed++;
    upd_start     = c;
    upd_down      = (down_i != '0);
    upd_sr        = 1'b0;
    upd_granted   = 1'b0;
    upd_ctrl      = 1'b0;
    forced_at     = -1;
    upd_withdrawn = -1;
    upd_slots++;
    for (int r = 0; r < NumRanks; r++) begin
      upd_prea[r] = 1'b0;
      upd_sre[r]  = 1'b0;
      upd_srx[r]  = 1'b0;
    end

    // Requests of cycle w - 1, the cycle before the one before the start
    upd_phyupd    = phyupd_req_h[1];
    upd_master_sr = phymstr_sel_h[1];
    upd_acked     = 1'b0;
    last_prea     = -1;
    last_sre      = -1;
    owed_start    = owed_any();
    owed_prea     = 1'b0;
    if (!phymstr_req_h[1]) master_low = c - 2;
    else if (!phymstr_req_h[0]) master_low = c - 1;
    else master_low = -1;
    if (!phymstr_req_h[1]) master_state = MasterNone;
    else if (!upd_phyupd || master_order == OrderFree) master_state = MasterTaken;
    else if (master_order == OrderTaken) master_state = MasterDeferred;
    else master_state = MasterEither;
    if (master_state == MasterDeferred) deferred_slots++;
    if (master_state != MasterNone && master_low >= 0) master_drops++;
    if (!anchored) begin
      // Window 0 came first, with the due of rank 0
      anchored = 1'b1;
      anchor   = c;
      if (cfg_i.refresh.ref_en && !cfg_i.rank_hard[0]) owed[0]++;
    end else if (c - upd_last != frame) begin
      fail($sformatf("update slots %0d cycles apart, frame %0d", c - upd_last, frame));
    end
    upd_seen = 1'b1;
    upd_last = c;
  endtask

  task automatic on_upd_end(input longint c);
    bit self_entered, late_drop;
    upd_open     = 1'b0;
    upd_end      = c;
    self_entered = 1'b0;
    if (maint_q != '0) fail("request still out in the last update slot cycle");
    if (c - upd_start > upd_len)
      fail($sformatf("update slot lasted %0d cycles, at most %0d", c - upd_start, upd_len));
    for (int r = 0; r < NumRanks; r++) begin
      self_entered |= upd_sre[r];
      if (upd_sre[r] && !upd_srx[r]) fail($sformatf("rank %0d left in self-refresh", r));
      if (upd_srx[r] && upd_srx_nck[r] + longint'(cfg_i.timing.xs) > 4 * c) begin
        fail($sformatf("update slot ends inside tXS of rank %0d", r));
      end
    end
    if (forced_at >= 0 && c - forced_at > longint'(TailCycles) + forced_room) begin
      fail($sformatf("handshake cut %0d cycles before the slot end", c - forced_at));
    end
    if (upd_withdrawn >= 0 && !upd_down && c - upd_withdrawn > longint'(TailCycles) + exit_len + 2) begin
      fail("update slot request withdrawn early");
    end
    // A self-refresh request that drops after its PREA commands, with no REF
    // owed, ends the slot's requests even when none of its SREs fit
    late_drop = late_sr_drop();
    if (!upd_granted && !upd_down && !self_entered && !late_drop && !sr_prea_late()
        && upd_len > drain_len + 4 && !upd_ctrl) begin
      fail("update slot without a controller update");
    end
    if ((self_entered || late_drop) && c - upd_start != upd_len) begin
      fail($sformatf(
           "update slot with %s lasted %0d cycles, expected its full %0d",
           self_entered ? "an SRE" : "a late self-refresh drop",
           c - upd_start,
           upd_len
           ));
    end
    if (late_drop && (upd_ctrl || upd_granted))
      fail("update served after a self-refresh request dropped late");

    // Every rank closed for a PHY master taken at the slot start
    if (master_served() && c - upd_start != upd_len) begin
      for (int r = 0; r < NumRanks; r++) begin
        if (!upd_prea[r]) fail($sformatf("no PREA of rank %0d for the PHY master request", r));
      end
    end
    if (upd_master_sr && master_state == MasterTaken && master_low >= 0 && last_prea >= 0
        && master_low <= last_prea && !owed_prea)
      early_drops++;
    check_master_grant();
    master_order = order_of_slot();
  endtask

  // PHY master taken in cycle w - 1 that the slot must close every rank for
  function automatic bit master_served();
    if (master_state != MasterTaken || upd_down) return 1'b0;
    if (upd_master_sr && !SelfRefresh) return 1'b0;
    if (upd_master_sr && cfg_i.refresh.ref_en && owed_start) return 1'b0;
    return 1'b1;
  endfunction

  // A self-refresh request keeps its deadline of X_upd + 3 while its PREA
  // commands are pending, also after it drops
  function automatic bit sr_prea_late();
    if (!master_served() || !upd_master_sr) return 1'b0;
    return !every_prea() || last_prea >= sr_prea_deadline();
  endfunction

  // Self-refresh request dropped at P - 2 or later with no REF owed
  function automatic bit late_sr_drop();
    if (!master_served() || !upd_master_sr || upd_acked || master_low < 0) return 1'b0;
    return every_prea() && master_low > last_prea && !owed_prea;
  endfunction

  // First unit cycle in which a grant may be driven after the last PREA or
  // SRE decided in cycle last
  function automatic longint grant_earliest(input longint last);
    longint earliest;
    earliest = longest(last + longint'(GrantAfterCommand), upd_start + drain_len + 1);
    return longest(earliest, lp_last + longint'(GrantAfterLowPower));
  endfunction

  function automatic bit grant_by_command(input longint last);
    return last + longint'(GrantAfterCommand) >= grant_earliest(last);
  endfunction

  // A request still high in the last cycle its grant can rise in, with room
  // for the grant, must have been acknowledged. The grant falls at the DFI at
  // w + U, or w + U - X_upd in self-refresh, so it rises by the unit cycle
  // two before.
  task automatic check_master_grant();
    longint last, earliest, deadline;
    bit all;
    if (master_state != MasterTaken && master_state != MasterEither) return;
    if (upd_acked || upd_down) return;
    all = 1'b1;
    for (int r = 0; r < NumRanks; r++) all &= upd_master_sr ? upd_sre[r] : upd_prea[r];
    if (!all) return;
    last     = upd_master_sr ? last_sre : last_prea;
    deadline = upd_start - 3 + upd_len - (upd_master_sr ? exit_len : 0);
    earliest = grant_earliest(last);
    if (earliest <= deadline && (master_low < 0 || master_low > deadline)) begin
      fail($sformatf(
           "no phymstr_ack in the slot from cycle %0d, grant allowed from cycle %0d, last %s in cycle %0d",
           upd_start,
           earliest,
           upd_master_sr ? "SRE" : "PREA",
           last
           ));
    end
  endtask

  // A PHY master request taken in the slot counts for the order of the next
  // one when it is acknowledged, dropped or left without room. A
  // self-refresh request held back for a REF does not count, and one that
  // drops after the decision of the last PREA is held back as if still high.
  function automatic order_e order_of_slot();
    if (master_state == MasterNone || master_state == MasterDeferred) return OrderFree;
    if (upd_acked) return OrderTaken;
    if (master_state == MasterEither || upd_down) return OrderUnknown;
    if (upd_master_sr && !SelfRefresh) return OrderFree;
    if (!upd_master_sr || !cfg_i.refresh.ref_en) return OrderTaken;
    if (master_low >= 0) begin
      if (owed_start && !any_prea()) return OrderUnknown;
      if (!every_prea() || master_low <= last_prea || !owed_prea) return OrderTaken;
    end else if (owed_start && !any_prea()) begin
      return OrderFree;
    end
    if (every_prea() && owed_prea && !any_sre() && last_prea < sr_prea_deadline()) return OrderFree;
    return OrderUnknown;
  endfunction

  // Rise and fall of the three handshakes
  task automatic on_grants(input longint c);
    logic [2:0] grant;
    grant = {phymstr_ack_i, phyupd_ack_i, ctrlupd_req_i};
    if (grant != '0 && !slot_i[Upd]) fail("update handshake outside the update slot");
    if (!$onehot0(grant)) fail("two update handshakes at once");

    for (int g = 0; g < 3; g++) begin
      if (grant[g] && !grant_q[g]) begin
        int data;
        if (lp_active_q) fail("update handshake while the DFI low-power handshake runs");
        data = imax(
            int'(cfg_i.dfi.tphy_wrlat) + int'(cfg_i.dfi.tphy_wrdata),
            int'(cfg_i.dfi.trddata_en) + int'(cfg_i.dfi.tphy_rdlat)
        );
        // A CAS decided in the cycle before the hold is on the DFI in phase
        // 3 of cycle start + 2, and its burst must end before the handshake
        // reaches the DFI a cycle after it is driven.
        if (4 * (c + 1) < 4 * (upd_start + longint'(CmdDelay) - 1) + longint'(data) + 8) begin
          fail($sformatf(
               "update handshake %0d cycles into the slot, data still in flight", c - upd_start));
        end
        if (c - last_decision < longint'(CmdDelay))
          fail("handshake before the last command reached the DFI");
        for (int r = 0; r < NumRanks; r++) begin
          if (maint_i[r].valid) fail("handshake while a maintenance request is out");
        end
      end
    end

    // Controller update
    if (ctrlupd_req_i && !grant_q[0]) begin
      if (upd_ctrl) fail("second controller update in one slot");
      if (any_sre()) fail("controller update in a slot with an SRE");
      upd_ctrl = 1'b1;
      ctrl_grants++;
    end
    if (!ctrlupd_req_i && grant_q[0] && ctrlupd_ack_h[1]) begin
      forced_at   = c;
      forced_room = 0;
      forced_drops++;
    end

    // PHY update
    if (phyupd_ack_i && !grant_q[1]) begin
      if (c - phyupd_asked > 3 * frame)
        fail($sformatf("phyupd waited %0d cycles", c - phyupd_asked));
      if (any_sre()) fail("PHY update in a slot with an SRE");
      if (master_state == MasterTaken && !upd_master_sr && master_low < 0 && last_prea < 0
          && !upd_down)
        fail("phyupd_ack ahead of the PHY master that the slot took");
      upd_granted = 1'b1;
      phy_grants++;
    end
    if (!phyupd_ack_i && grant_q[1] && phyupd_req_h[1]) begin
      forced_at   = c;
      forced_room = 0;
      forced_drops++;
    end

    // An acknowledge follows the request down two cycles later
    if (phyupd_ack_i && !phyupd_req_h[1]) fail("phyupd_ack held after the request dropped");
    if (phymstr_ack_i && !phymstr_req_h[1]) fail("phymstr_ack held after the request dropped");

    // PHY master
    if (phymstr_ack_i && !grant_q[2]) begin
      if (!down_since_ask && c - phymstr_asked > 3 * frame) begin
        fail($sformatf("phymstr waited %0d cycles", c - phymstr_asked));
      end
      if (master_state == MasterNone) fail("phymstr_ack for a request low in cycle w - 1");
      if (master_state == MasterDeferred) fail("phymstr_ack ahead of the waiting PHY update");
      // The acknowledge reaches the DFI a cycle later, where it may rise at
      // most two cycles after the drop
      if (master_low >= 0 && c >= master_low + 2) begin
        fail($sformatf(
             "phymstr_ack %0d cycles after the request dropped in cycle %0d",
             c - master_low,
             master_low
             ));
      end
      upd_acked = 1'b1;
      upd_sr    = phymstr_sel_h[1];
      if (upd_sr && !SelfRefresh) fail("phymstr_ack for self-refresh in a build without it");
      for (int r = 0; r < NumRanks; r++) begin
        if (!upd_prea[r]) fail($sformatf("phymstr_ack before the PREA of rank %0d", r));
        if (upd_sr && !upd_sre[r]) fail($sformatf("phymstr_ack before the SRE of rank %0d", r));
      end
      upd_granted = 1'b1;
      master_grants++;
      if (upd_sr) master_sr_grants++;
    end
    if (!phymstr_ack_i && grant_q[2] && phymstr_req_h[1]) begin
      forced_at   = c;
      forced_room = upd_sr ? exit_len : 0;
      forced_drops++;
    end
  endtask

  // A request stays until the cycle of its ack, and is withdrawn only at the
  // end of its slot
  task automatic on_requests(input longint c);
    for (int r = 0; r < NumRanks; r++) begin
      bit acked;
      acked = decision_i.valid && decision_i.rank == r;
      if (withdraw_at[r] == c - 2 && slot_i[r]) begin
        fail($sformatf("request of rank %0d withdrawn before the last slot cycle", r));
      end
      if (maint_i[r].valid && !hold_i[r])
        fail($sformatf("request of rank %0d without its hold", r));
      if (maint_i[r].valid && !slot_i[r] && !slot_i[Upd]) begin
        fail($sformatf("request of rank %0d outside a slot", r));
      end
      if (acked && !maint_q[r].valid) fail($sformatf("rank %0d decided without a request", r));
      if (maint_q[r].valid && !acked_q[r]) begin
        if (!maint_i[r].valid) begin
          withdrawals++;
          if (slot_i[r]) withdraw_at[r] = c;
          // A drop withdraws the SRE requests not yet decided
          else if (!down_i[r] && upd_withdrawn < 0
                   && !(master_low >= 0 && c > master_low && maint_q[r].cmd == CmdSre))
            upd_withdrawn = c;
        end else if (maint_i[r].cmd != maint_q[r].cmd) begin
          fail($sformatf("request of rank %0d changed before its ack", r));
        end
      end
    end
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      anchored       = 1'b0;
      upd_open       = 1'b0;
      upd_seen       = 1'b0;
      upd_end        = 0;
      grant_q        = '0;
      ctrlupd_ack_h  = '0;
      phyupd_req_h   = '0;
      phymstr_req_h  = '0;
      phymstr_sel_h  = '0;
      busy_h         = '0;
      slot_q         = '0;
      hold_q         = '0;
      maint_q        = '0;
      acked_q        = '0;
      last_decision  = -100;
      phyupd_asked   = 0;
      phymstr_asked  = 0;
      down_since_ask = 1'b0;
      master_state   = MasterNone;
      master_order   = OrderFree;
      master_low     = -1;
      last_prea      = -1;
      last_sre       = -1;
      upd_acked      = 1'b0;
      sr_low_q       = 1'b1;
      sr_low_prev    = 1'b1;
      sr_low_at      = 0;
      lp_last        = -100;
      deferred_slots = 0;
      master_drops   = 0;
      drop_sres      = 0;
      early_drops    = 0;
      for (int r = 0; r < NumRanks; r++) begin
        ref_open[r]    = 1'b0;
        busy_slots[r]  = 0;
        ref_count[r]   = 0;
        hard_seen[r]   = 1'b0;
        owed[r]        = 0;
        owed_exact[r]  = 1'b1;
        srx_owed[r]    = 1'b0;
        withdraw_at[r] = -10;
      end
      {hard_slots, soft_slots, refs, zqs, upd_slots, withdrawals}              = '0;
      {scrubs, lp_delayed}                                                     = '0;
      scrub_skips                                                              = 0;
      scrub_busy_skips                                                         = 0;
      scrub_hold_q                                                             = '0;
      self_h                                                                   = '0;
      low_h                                                                    = '0;
      hold_next_q                                                              = '0;
      scrub_busy_q                                                             = '0;
      lp_active_q                                                              = 1'b0;
      {ctrl_grants, phy_grants, master_grants, master_sr_grants, forced_drops} = '0;
      {soft_postponed, soft_pulled}                                            = '0;
    end else begin
      longint c;
      c = cycle_i;

      if (!$onehot0(slot_i)) fail($sformatf("slots overlap: %b", slot_i));
      for (int r = 0; r < NumRanks; r++) begin
        if (down_i[r]) owed_exact[r] = 1'b0;
        if (ref_open[r] && down_i[r]) ref_down[r] = 1'b1;
        if (low_h[1][r]) begin
          owed[r]      = 0;
          hard_seen[r] = 1'b0;
        end
      end
      if (upd_open && down_i != '0) upd_down = 1'b1;
      if (phyupd_req_i && !phyupd_req_h[0]) phyupd_asked = c;
      if (phymstr_req_i && !phymstr_req_h[0]) begin
        phymstr_asked  = c;
        down_since_ask = 1'b0;
      end
      if (down_i != '0) down_since_ask = 1'b1;

      // Slot edges, dues first so that a soft slot sees its own due
      on_due(c);
      if (slot_i[Upd] && !slot_q[Upd]) on_upd_start(c);
      if (!slot_i[Upd] && slot_q[Upd]) on_upd_end(c);
      for (int r = 0; r < NumRanks; r++) begin
        if (slot_i[r] && !slot_q[r]) on_ref_start(c, r);
        if (!slot_i[r] && slot_q[r]) on_ref_end(c, r);
      end

      // Holds
      if (slot_i[Upd] && hold_i != '1) fail("update slot without every rank held");
      for (int r = 0; r < NumRanks; r++) begin
        if (hold_i[r] && !slot_i[r] && !slot_i[Upd])
          fail($sformatf("rank %0d held outside a slot", r));
        if (slot_i[r] && ref_hard[r] && !hold_i[r])
          fail($sformatf("hard rank %0d released inside its slot", r));
        if (slot_i[r] && !hold_i[r]) hold_dropped[r] = 1'b1;
        if (slot_i[r] && hold_i[r] && hold_dropped[r])
          fail($sformatf("hold of rank %0d rises again in its slot", r));
        if (slot_i[r] && !ref_hard[r] && !hold_i[r] && hold_q[r] && !ref_down[r] &&
            !(got_ref[r] && (got_zq[r] || !zq_expect[r]))) begin
          fail($sformatf("soft rank %0d released before its REF", r));
        end
      end

      // Soft credit bounds
      for (int r = 0; r < NumRanks; r++) begin
        if (owed_exact[r] && owed[r] < -8)
          fail($sformatf("rank %0d is %0d refreshes ahead", r, -owed[r]));
      end

      // Anchored frame: nothing may go missing
      if (upd_seen && upd_len > 0 && c > upd_last + frame) begin
        fail("update slot missing from a frame");
        upd_last = c;
      end
      for (int r = 0; r < NumRanks; r++) begin
        if (hard_seen[r] && cfg_i.refresh.ref_en && c > hard_last[r] + frame) begin
          fail($sformatf("hard slot of rank %0d missing from a frame", r));
          hard_last[r] = c;
        end
      end

      // Commands after the slot reach the DFI CmdDelay cycles after it
      if (upd_seen && !slot_i[Upd] && c >= upd_end + longint'(CmdDelay) - 1 && ctrlupd_ack_i) begin
        fail("ranks released while the PHY still acknowledges the controller update");
      end

      // First cycle of the slot with the PHY master request low
      if (upd_open && !phymstr_req_i && master_low < 0) begin
        master_low = c;
        if (master_state != MasterNone && !upd_acked) master_drops++;
      end

      // Soft self-refresh entry is held only for a live self-refresh
      // request. The unit registers the request and then the hold, so the
      // hold may stay up in the cycle of a drop and the one after it.
      if (self_block_i && (!SelfRefresh || (sr_low_q && sr_low_prev))) begin
        fail($sformatf(
             "soft self-refresh entry held in cycle %0d, self-refresh PHY master request low from cycle %0d",
             c,
             sr_low_at
             ));
      end

      on_requests(c);
      if (decision_i.valid) on_decision(c);
      on_scrub(c);
      on_grants(c);

      // hold_next announces exactly the slots that start in the next cycle
      for (int r = 0; r < NumRanks; r++) begin
        if (hold_next_q[r] && !((slot_i[r] && !slot_q[r]) || (slot_i[Upd] && !slot_q[Upd])))
          fail($sformatf("hold_next of rank %0d without a slot start", r));
      end

      if (!sr_low_q && !(phymstr_req_i && phymstr_sel_i)) sr_low_at = c;

      grant_q       = {phymstr_ack_i, phyupd_ack_i, ctrlupd_req_i};
      ctrlupd_ack_h = {ctrlupd_ack_h[0], ctrlupd_ack_i};
      phyupd_req_h  = {phyupd_req_h[0], phyupd_req_i};
      phymstr_req_h = {phymstr_req_h[0], phymstr_req_i};
      phymstr_sel_h = {phymstr_sel_h[0], phymstr_sel_i};
      sr_low_prev   = sr_low_q;
      sr_low_q      = !(phymstr_req_i && phymstr_sel_i);
      busy_h        = {busy_h[0], busy_i};
      self_h        = {self_h[0], self_i};
      low_h         = {low_h[0], cke_low_i};
      hold_next_q   = hold_next_i;
      scrub_busy_q  = scrub_busy_i;
      scrub_hold_q  = scrub_hold_i;
      lp_active_q   = lp_active_i;
      slot_q        = slot_i;
      hold_q        = hold_i;
      maint_q       = maint_i;
      for (int r = 0; r < NumRanks; r++) acked_q[r] = decision_i.valid && decision_i.rank == r;
      if (lp_active_i) lp_last = c;
    end
  end

  // ===========================================================================
  // Queries of the test phases
  // ===========================================================================
  function automatic int owed_of(input int r);
    return owed[r];
  endfunction

  // SRX of another unit
  function automatic void note_srx(input int r);
    srx_owed[r] = 1'b1;
  endfunction

  function automatic logic [NumRanks-1:0] srx_owed_mask();
    logic [NumRanks-1:0] mask;
    for (int r = 0; r < NumRanks; r++) mask[r] = srx_owed[r];
    return mask;
  endfunction

  function automatic bit owed_known(input int r);
    return owed_exact[r];
  endfunction

  function automatic void summary();
    $display(
        "tb_ref: hard slots %0d, soft slots %0d (%0d postponed, %0d pulled in), REF %0d, ZQCS %0d",
        hard_slots, soft_slots, soft_postponed, soft_pulled, refs, zqs);
    $display(
        "tb_ref: update slots %0d, ctrlupd %0d, phyupd %0d, phymstr %0d (%0d self-refresh), cut %0d, withdrawn %0d",
        upd_slots, ctrl_grants, phy_grants, master_grants, master_sr_grants, forced_drops,
        withdrawals);
    $display(
        "tb_ref: PHY master requests dropped before their grant %0d (%0d by the last PREA), SREs after a drop %0d, deferred behind a PHY update %0d",
        master_drops, early_drops, drop_sres, deferred_slots);
    $display("tb_ref: scrub phases %0d, update slots opened in DFI low power %0d", scrubs,
             lp_delayed);
    $display("tb_ref: slots of busy soft ranks without scrub lines %0d, skipped for tXSDLL %0d",
             scrub_busy_skips, scrub_skips);
  endfunction

endmodule
