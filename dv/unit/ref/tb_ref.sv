// =============================================================================
// tb_ref.sv : unit testbench of refresh, ZQ and update slots
// =============================================================================

`timescale 1ns / 1ps

module tb_ref;

  import vd_pkg::*;
  import vd_reg_pkg::*;
  import vd_dfi_pkg::*;
  import ref_tb_pkg::*;
  import ref_fail_pkg::fail;

  localparam longint WatchdogCycles = 2_000_000;

  // ===========================================================================
  // Clock, reset and the unit
  // ===========================================================================
  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle;

  always #1.25 clk = ~clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  cfg_t                      cfg;
  maint_req_t [NumRanks-1:0] maint;
  logic       [NumRanks-1:0] maint_ack;
  logic       [NumRanks-1:0] hold;
  logic       [NumRanks-1:0] hold_next;
  logic       [NumRanks-1:0] hold_soon;
  logic       [NumRanks-1:0] soft_busy;
  logic       [NumRanks-1:0] self_refresh;
  logic       [NumRanks-1:0] self_next;
  logic                      lp_active;
  logic       [NumRanks-1:0] cke_low;
  logic       [NumRanks-1:0] scrub_start;
  logic       [NumRanks-1:0] scrub_stop;
  logic       [NumRanks-1:0] scrub_busy;
  logic       [NumRanks-1:0] scrub_hold;
  logic       [NumRanks-1:0] xsdll;
  logic       [NumRanks-1:0] xsdll_next;
  logic       [NumRanks-1:0] ref_drop;
  logic       [NumRanks-1:0] ref_issued;
  maint_req_t [NumRanks-1:0] pwr_q;
  maint_req_t [NumRanks-1:0] arb_maint;
  issued_t                   issued;
  logic       [NumRanks-1:0] drop_q;
  logic                      handoff_valid;
  int                        handoff_rank;
  logic       [NumRanks-1:0] handoff_mask;
  logic       [NumRanks-1:0] handoff_q;
  dfi_in_t                   dfi_in;
  logic                      ctrlupd_req;
  logic                      phyupd_ack;
  logic                      phymstr_ack;
  logic                      self_block;
  logic       [  NumRanks:0] slot;
  logic                      idle;

  vd_ref u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .cfg_i        (cfg),
    .maint_o      (maint),
    .issued_i     (issued),
    .ack_own_i    (~drop_q & ~handoff_q),
    .ack_drop_i   (issued.ack & drop_q & ~handoff_q),
    .hold_o       (hold),
    .hold_next_o  (hold_next),
    .hold_soon_o  (hold_soon),
    .soft_busy_i  (soft_busy),
    .self_i       (self_refresh),
    .xsdll_i      (xsdll),
    .self_next_i  (self_next),
    .xsdll_next_i (xsdll_next),
    .lp_active_i  (lp_active),
    .rank_down_i  (cke_low),
    .scrub_start_o(scrub_start),
    .scrub_stop_o (scrub_stop),
    .scrub_hold_o (scrub_hold),
    .scrub_busy_i (scrub_busy),
    .dfi_i        (dfi_in),
    .ctrlupd_req_o(ctrlupd_req),
    .phyupd_ack_o (phyupd_ack),
    .phymstr_ack_o(phymstr_ack),
    .self_block_o (self_block),
    .slot_o       (slot),
    .idle_o       (idle)
  );

  // ===========================================================================
  // Request register of the power unit and the issue register
  // ===========================================================================
  // The unit's requests reach the arbiter through the power unit's register,
  // which the acknowledge in the issue register masks. The checks read the
  // requests on the arbiter's side. A request completed without a command
  // is acknowledged with no command in the issue register. An SRX of the
  // init player's training handoff is placed while no slot is open, or in
  // the first cycle of an update slot, where it leaves the slot's request in
  // the register.
  assign handoff_mask = handoff_valid ? NumRanks'(1) << handoff_rank : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_q     <= '0;
      issued    <= '0;
      drop_q    <= '0;
      handoff_q <= '0;
    end else begin
      pwr_q           <= maint;
      issued          <= '0;
      issued.ack      <= maint_ack | handoff_mask;
      issued.pa.valid <= (decision.valid && !ref_drop[decision.rank]) || handoff_valid;
      issued.pa.cmd   <= handoff_valid ? CmdSrx : decision.cmd;
      issued.pa.rank  <= rank_t'(handoff_valid ? handoff_rank : decision.rank);
      issued.pa.src   <= SrcMaint;
      drop_q          <= ref_drop;
      handoff_q       <= handoff_mask;
    end
  end

  // Slots that hold back a PHY master in self-refresh for a REF
  int held_back;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_back = 0;
    end else if (u_dut.u_upd.start_i && u_dut.u_upd.pm_req_q && u_dut.u_upd.pm_sr_q
                 && u_dut.sre_wait) begin
      held_back++;
    end
  end

  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      arb_maint[r] = (issued.ack[r] && !handoff_q[r]) ? '0 : pwr_q[r];
    end
  end

  // ===========================================================================
  // Quiet for a commit
  // ===========================================================================
  // A set copied in the cycle after idle_o must reach every slot length
  // before the next slot starts, seven stages later.
  localparam int SettleLead = 10;

  logic [8:0] idle_h;
  int         quiet_starts;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_h <= '0;
      quiet_starts = 0;
    end else begin
      if ((slot & ~u_check.slot_q) != '0) begin
        if (idle_h != '0) fail("slot starts within nine cycles of a quiet cycle");
        quiet_starts++;
      end
      idle_h <= {idle_h[7:0], idle};
    end
  end

  // ===========================================================================
  // Arbiter, PHY and checker
  // ===========================================================================
  logic      [NumRanks-1:0] down;
  int                       late_pct;
  decision_t                decision;
  logic      [NumRanks-1:0] late_prea;
  bit update_on, master_on;
  master_sel_e master_sel;
  int gap_max, timeout;
  bit phy_busy;
  int phy_requests, phy_timeouts;

  ref_arb_stub u_arb (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .cfg_i      (cfg),
    .maint_i    (arb_maint),
    .hold_i     (hold),
    .down_i     (down),
    .update_i   (slot[NumRanks]),
    .srx_i      (handoff_mask),
    .late_prea_i(late_prea),
    .late_pct_i (late_pct),
    .cycle_i    (cycle),
    .maint_ack_o(maint_ack),
    .decision_o (decision)
  );

  ref_phy_stub u_phy (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .cycle_i      (cycle),
    .update_on_i  (update_on),
    .master_on_i  (master_on),
    .master_sel_i (master_sel),
    .gap_max_i    (gap_max),
    .timeout_i    (timeout),
    .ctrlupd_req_i(ctrlupd_req),
    .phyupd_ack_i (phyupd_ack),
    .phymstr_ack_i(phymstr_ack),
    .dfi_o        (dfi_phy),
    .busy_o       (phy_busy),
    .requests_o   (phy_requests),
    .timeouts_o   (phy_timeouts)
  );

  ref_checker u_check (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .cycle_i      (cycle),
    .cfg_i        (cfg),
    .maint_i      (arb_maint),
    .hold_i       (hold),
    .slot_i       (slot),
    .decision_i   (decision),
    .down_i       (down),
    .busy_i       (soft_busy),
    .hold_next_i  (hold_next),
    .self_i       (self_refresh),
    .lp_active_i  (lp_active),
    .cke_low_i    (cke_low),
    .scrub_start_i(scrub_start),
    .scrub_stop_i (scrub_stop),
    .scrub_busy_i (scrub_busy),
    .scrub_hold_i (scrub_hold),
    .xsdll_i      (xsdll),
    .issued_i     (ref_issued),
    .ctrlupd_req_i(ctrlupd_req),
    .ctrlupd_ack_i(dfi_in.ctrlupd_ack),
    .phyupd_req_i (dfi_in.phyupd_req),
    .phyupd_ack_i (phyupd_ack),
    .phymstr_req_i(dfi_in.phymstr_req),
    .phymstr_sel_i(dfi_in.phymstr_state_sel),
    .phymstr_ack_i(phymstr_ack),
    .self_block_i (self_block)
  );

  // ===========================================================================
  // PHY requests driven by the test
  // ===========================================================================
  dfi_in_t dfi_phy;
  bit      phy_direct;
  logic    direct_master;
  logic    direct_sel;
  logic    direct_update;

  always_comb begin
    dfi_in = dfi_phy;
    if (phy_direct) begin
      dfi_in.phymstr_req       = direct_master;
      dfi_in.phymstr_state_sel = direct_sel;
      dfi_in.phymstr_cs_state  = '0;
      dfi_in.phymstr_type      = '0;
      dfi_in.phyupd_req        = direct_update;
      dfi_in.phyupd_type       = '0;
    end
  end

  // ===========================================================================
  // DFI low-power handshake
  // ===========================================================================
  // It starts only outside an update slot, and an opening slot ends it after
  // a short wakeup.
  int lp_left;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_active <= 1'b0;
      lp_left = 0;
    end else if (lp_active) begin
      if (slot[NumRanks] && lp_left > 12) lp_left = $urandom_range(1, 12);
      lp_left--;
      if (lp_left <= 0) lp_active <= 1'b0;
    end else if (cfg.pwr.lp_en && !slot[NumRanks] && $urandom_range(99) == 0) begin
      lp_active <= 1'b1;
      lp_left = $urandom_range(1, 2 * window_cycles(cfg));
    end
  end

  // ===========================================================================
  // Patrol scrubber
  // ===========================================================================
  // Lines of random length, each at most T_line. A line, the first one
  // included, starts only while the stop level is low and the programmed
  // count is not reached. A phase that starts with the stop up, after a PREA
  // held by a rank that did not answer, is busy for one cycle with no line.
  int scrub_left    [NumRanks];
  int scrub_lines   [NumRanks];
  int scrub_windows;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_busy <= '0;
      scrub_windows = 0;
      for (int r = 0; r < NumRanks; r++) begin
        scrub_left[r]  = 0;
        scrub_lines[r] = 0;
      end
    end else begin
      for (int r = 0; r < NumRanks; r++) begin
        if (scrub_start[r]) begin
          scrub_busy[r] <= 1'b1;
          scrub_lines[r] = scrub_stop[r] ? 0 : 1;
          scrub_left[r]  = scrub_stop[r] ? 0 : $urandom_range(4, imax(4, line_nck(cfg) / 4));
          scrub_windows++;
        end else if (scrub_busy[r]) begin
          if (scrub_left[r] > 0) begin
            scrub_left[r]--;
          end else if (!scrub_stop[r] && scrub_lines[r] < int'(cfg.refresh.scrub_count)) begin
            scrub_lines[r]++;
            scrub_left[r] = $urandom_range(4, imax(4, line_nck(cfg) / 4));
          end else begin
            scrub_busy[r] <= 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // tXSDLL and REF commands completed without a command
  // ===========================================================================
  // tXSDLL runs for its full length after every SRX placed on the DFI, and
  // on a soft rank after it leaves self-refresh. It also runs now and then
  // on a random hard rank. A hard rank in xsdll_direct starts it as its slot
  // is announced and keeps it for the whole slot. Every acknowledge of a
  // rank in its own self-refresh stands for a request that was completed
  // without a command, and so do some others while ref_drop_on is set. A
  // rank that owes the REF of an SRX is never in its own self-refresh, so
  // none of its acknowledges is dropped.
  int                  xsdll_left     [NumRanks];
  logic [NumRanks-1:0] xsdll_direct;
  logic [NumRanks-1:0] self_refresh_q;
  bit                  ref_drop_on;
  int                  ref_drops;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xsdll_next     <= '0;
      ref_drop       <= '0;
      self_refresh_q <= '0;
      ref_drops = 0;
      foreach (xsdll_left[r]) xsdll_left[r] = 0;
    end else begin
      for (int r = 0; r < NumRanks; r++) begin
        if ((decision.valid && decision.rank == r && decision.cmd == CmdSrx && !ref_drop[r])
            || handoff_mask[r])
          xsdll_left[r] = imax(xsdll_left[r], (int'(cfg.timing.xsdll) + 3) / 4 + 1);
        else if (xsdll_direct[r] && cfg.rank_hard[r] && hold_next[r])
          xsdll_left[r] = imax(xsdll_left[r], slot_cycles(cfg, r) + 2);
        else if (xsdll_left[r] > 0) xsdll_left[r]--;
        else if (cfg.rank_hard[r] && $urandom_range(window_cycles(cfg)) == 0)
          xsdll_left[r] = $urandom_range(20, 300);
        else if (!cfg.rank_hard[r] && self_refresh_q[r] && !self_refresh[r])
          xsdll_left[r] = (int'(cfg.timing.xsdll) + 3) / 4 + 1;
        xsdll_next[r] <= (xsdll_left[r] > 0);
      end
      self_refresh_q <= self_refresh;
      ref_drop <= (ref_drop_on ? NumRanks'($urandom) & ~u_check.srx_owed_mask() : '0) | self_next;
      ref_drops += $countones(maint_ack & ref_drop);
    end
  end

  assign ref_issued = maint_ack & ~ref_drop;

  // The power unit shows both flags a cycle ahead as well
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      self_refresh <= '0;
      xsdll        <= '0;
    end else begin
      self_refresh <= self_next;
      xsdll        <= xsdll_next;
    end
  end

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED");
      $fatal(1, "tb_ref: watchdog at cycle %0d", cycle);
    end
  end

  // ===========================================================================
  // Configuration
  // ===========================================================================
  // Seeds 1000 to 1999 run the directed drops of a PHY master request
  bit drop_mode;

  // A long tXS in drop cases leaves room for a drop while a PREA waits
  function automatic int drop_xs();
    return drop_mode ? $urandom_range(60, 240) : 0;
  endfunction

  // Drop cases take a tRAS of 40 or more, so the late PREA of rank 0 stays
  // clear of the slot start
  function automatic timing_t random_timing();
    timing_t t;
    t       = '0;
    t.cl    = 8'($urandom_range(12, 22));
    t.cwl   = 8'($urandom_range(9, 20));
    t.ras   = 8'($urandom_range(drop_mode ? 40 : 16, 52));
    t.rtp   = 8'($urandom_range(4, 12));
    t.wr    = 8'($urandom_range(8, 24));
    t.rp    = 8'($urandom_range(0, 3) == 0 ? $urandom_range(4, 7) : $urandom_range(8, 22));
    t.rfc   = 10'($urandom_range(0, 7) == 0 ? $urandom_range(4, 7) : $urandom_range(16, 140));
    t.zqcs  = 8'($urandom_range(16, 64));
    t.xs    = 11'(int'(t.rfc) + $urandom_range(8, 16) + drop_xs());
    t.ckesr = 8'($urandom_range(4, 10));
    t.cke   = 8'($urandom_range(3, 8));
    t.xp    = 8'($urandom_range(4, 10));
    t.rcd   = 8'($urandom_range(8, 22));
    t.ccd_l = 8'($urandom_range(5, 8));
    t.wtr_s = 8'($urandom_range(2, 4));
    t.wtr_l = 8'($urandom_range(4, 12));
    t.rtw   = 8'(imax(int'(t.cl) - int'(t.cwl), 0) + 6);
    t.rtr   = 8'($urandom_range(1, 3));
    return t;
  endfunction

  // Small random timing sets keep tREFI short. The window is sized for the
  // refresh slot and for an update slot with a self-refresh PHY master.
  function automatic cfg_t random_cfg();
    cfg_t    c;
    timing_t t;
    int close, window, update_min;

    c                      = '0;
    t                      = random_timing();
    c.timing               = t;

    c.dfi.tphy_wrlat       = 6'(int'(t.cwl) - 2);
    c.dfi.tphy_wrdata      = 4'($urandom_range(1, 4));
    c.dfi.trddata_en       = 6'(int'(t.cl) - 2);
    c.dfi.tphy_rdlat       = 7'($urandom_range(4, 20));

    c.rank_hard            = NumRanks'($urandom);
    c.refresh.ref_en       = 1'b1;
    c.refresh.zq_en        = ($urandom_range(3) != 0);
    c.refresh.zq_interval  = 8'($urandom_range(0, 4));
    c.pwr.pd_en            = NumRanks'($urandom);
    c.pwr.lp_en            = 1'($urandom_range(1));
    c.pwr.lp_wakeup_cycles = 8'($urandom_range(0, 20));
    if (drop_mode) begin
      c.rank_hard[NumRanks-1] = 1'b0;
      c.pwr.lp_en             = 1'b0;
    end
    c.refresh.scrub_en = ($urandom_range(3) != 0);
    c.refresh.scrub_count = 4'($urandom_range(0, 2));

    close = close_nck(t);
    update_min = drain_cycles(c) + ceil4(close + PaWait) + ceil4(imax(t.rp, 8) + PaWait) + 16 + 24 +
        exit_cycles(c) + TailCycles + 4;
    window = imax(ceil4(slot_nck(c)) + wake_cycles(c) + 1, update_min) + $urandom_range(0, 30);
    t.refi = 16'(32 * window + $urandom_range(0, 31));
    c.timing = t;
    c.refresh.upd_slot = 10'($urandom_range(3) == 0 ? window : $urandom_range(update_min, window));
    c.timing.xsdll = 11'(imin(4 * $urandom_range(window / 4, window), 2047));
    return c;
  endfunction

  // ===========================================================================
  // Test phases
  // ===========================================================================
  int unsigned seed;
  int          frame;
  bit          sre_refused;
  int          skips_before;

  task automatic run_frames(input int frames);
    repeat (frames * frame) @(posedge clk);
  endtask

  // Soft busy inputs, random ones change every few hundred cycles
  typedef enum int {
    BusyNone,
    BusyAll,
    BusyRandom
  } busy_e;

  busy_e busy_mode;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_busy <= '0;
    end else begin
      unique case (busy_mode)
        BusyAll:    soft_busy <= '1;
        BusyRandom: if ($urandom_range(199) == 0) soft_busy <= NumRanks'($urandom);
        default:    soft_busy <= '0;
      endcase
    end
  end

  task automatic check_owed(input string phase, input int low, input int high);
    for (int r = 0; r < NumRanks; r++) begin
      if (!cfg.rank_hard[r] && u_check.owed_known(
              r
          ) && (u_check.owed_of(
              r
          ) < low || u_check.owed_of(
              r
          ) > high)) begin
        fail($sformatf(
             "%s: rank %0d owes %0d refreshes, expected %0d to %0d",
             phase,
             r,
             u_check.owed_of(
                 r
             ),
             low,
             high
             ));
      end
    end
  endtask

  task automatic wait_phy_idle();
    int waited = 0;
    while (phy_busy && waited < 16 * frame) begin
      @(posedge clk);
      waited++;
    end
    if (phy_busy) fail("PHY request still open after sixteen frames");
  endtask

  // ===========================================================================
  // Drops of a PHY master request
  // ===========================================================================
  // Each case drops one PHY master request at a set point of its slot, then
  // raises it again beside a PHY update to check the order of the next slot.
  typedef enum int {
    DropNone,
    DropBeforeSlot,
    DropInPrea,
    DropInExit,      // while the PREA of a rank waits out tXS after its SRX
    DropAtLastPrea,  // offset cycles after the decision of the last PREA
    DropAfterSre,
    DropAtGrant
  } drop_e;

  // Reference grant, by state_sel: cycles from the earliest allowed cycle to
  // phymstr_ack, and whether the last PREA or SRE set the earliest cycle
  int grant_lead[2];
  bit grant_timed[2], grant_command_bound[2];
  int exit_drops, sre_drops, grant_drops, drop_cases;
  int edge_drops[2][3];  // by REF owed and by cycles after the last PREA

  task automatic wait_cycle(input longint target);
    while (cycle < target) @(negedge clk);
  endtask

  function automatic bit all_prea_except(input int skip);
    for (int r = 0; r < NumRanks; r++) begin
      if (r != skip && !u_check.upd_prea[r]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Returns in the decision cycle of the slot's last PREA, after the
  // arbiter's falling edge, so that a drop still counts for that cycle
  task automatic wait_last_prea(input longint limit, output longint decided);
    decided = -1;
    while (cycle < limit) begin
      @(negedge clk);
      #0.1;
      if (decision.valid && decision.cmd == CmdPrea && slot[NumRanks]) begin
        decided = all_prea_except(decision.rank) ? cycle : -1;
        if (decided >= 0) break;
      end
    end
  endtask

  function automatic bit entry_done(input bit sel);
    for (int r = 0; r < NumRanks; r++) begin
      if (sel ? !u_check.upd_sre[r] : !u_check.upd_prea[r]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Acknowledged requests are dropped after a few cycles of work
  task automatic serve_phy(input longint end_at);
    int master_left, update_left;
    master_left = $urandom_range(0, 6);
    update_left = $urandom_range(0, 6);
    while ((direct_master || direct_update || phymstr_ack || phyupd_ack) && cycle < end_at) begin
      @(negedge clk);
      if (direct_master && phymstr_ack) begin
        if (master_left == 0) direct_master = 1'b0;
        else master_left--;
      end
      if (direct_update && phyupd_ack) begin
        if (update_left == 0) direct_update = 1'b0;
        else update_left--;
      end
    end
    // Both requests are served within the next two slots
    if (direct_master || direct_update) begin
      fail($sformatf(
           "cycle %0d, PHY requests still up, master %0d update %0d",
           cycle,
           direct_master,
           direct_update
           ));
    end
    direct_master = 1'b0;
    direct_update = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  task automatic drop_case(input drop_e point, input bit sel, input int offset);
    longint start, limit, drop_at, exit_at, last, prea_at, grant_at;
    int rank, waited;
    bit dropped, owed, timed;

    // No REF of an SRX owed, no grant high, and the soft rank out of its
    // refresh slot
    waited = 0;
    while ((u_check.srx_owed_mask() != '0 || phymstr_ack || phyupd_ack || slot[NumRanks]
            || slot[NumRanks-1]) && waited < 16 * frame) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 16 * frame) begin
      fail("REF of an SRX still owed after sixteen frames");
      return;
    end

    // Soft rank in its own self-refresh from well before the slot
    rank  = NumRanks - 1;
    start = u_check.upd_last + frame;
    while (start - cycle < 60) start += frame;
    limit = start + longint'(update_cycles(cfg)) + 4;
    if (point == DropInExit) self_next[rank] = 1'b1;
    prea_at  = -1;
    grant_at = -1;
    drop_cases++;
    $display("tb_ref: cycle %0d, drop case %s, state_sel %0d, offset %0d, slot from cycle %0d",
             cycle, point.name(), sel, offset, start);

    // Rank 0 takes its PREA as late as T_close allows, so that a drop at the
    // slot start comes well before the last PREA
    late_prea[0] = (point == DropBeforeSlot || point == DropInPrea);

    wait_cycle(start - 40);
    direct_sel    = sel;
    direct_master = 1'b1;
    dropped       = 1'b1;
    drop_at       = -1;

    unique case (point)
      DropBeforeSlot: begin
        wait_cycle(start - 1 + offset);
      end
      DropInPrea: begin
        wait_cycle(start);
        while (!u_check.any_prea() && cycle < limit) @(negedge clk);
        repeat (offset) @(negedge clk);
      end
      DropInExit: begin
        // SRX in the first slot cycle, as the power unit places it for work
        // that reached the rank just before the slot
        wait_cycle(start);
        self_next[rank] = 1'b0;
        handoff_valid   = 1'b1;
        handoff_rank    = rank;
        u_check.note_srx(rank);
        @(negedge clk);
        handoff_valid = 1'b0;

        // Offsets 0 to 3 drop before the PREA can be decided, 4 to 6 in the
        // cycles from its decision on
        exit_at       = start + longint'(cfg.timing.xs) / 4;
        while (!all_prea_except(rank) && cycle < limit) @(negedge clk);
        if (offset < 4) begin
          last = exit_at - 1;
          if (last > cycle) wait_cycle(cycle + (last - cycle) * offset / 3);
          if (!u_check.upd_prea[rank] && cycle <= last) exit_drops++;
          else
            $display(
                "tb_ref: cycle %0d, drop outside the tXS wait, PREA due in cycle %0d",
                cycle,
                exit_at
            );
        end else begin
          wait_last_prea(limit, prea_at);
          repeat (offset - 4) @(negedge clk);
        end
      end
      DropAtLastPrea: begin
        wait_cycle(start);
        wait_last_prea(limit, prea_at);
        repeat (offset) @(negedge clk);
      end
      DropAfterSre: begin
        while (!u_check.any_sre() && cycle < limit) @(negedge clk);
        repeat (offset) @(negedge clk);
        if (u_check.any_sre() && !phymstr_ack) sre_drops++;
      end
      DropAtGrant: begin
        wait_cycle(start + 1);
        while (!entry_done(sel) && cycle < limit) @(negedge clk);
        last  = sel ? u_check.last_sre : u_check.last_prea;
        timed = grant_timed[sel] && cycle < limit;
        timed &= u_check.grant_by_command(last) == grant_command_bound[sel];
        if (timed) begin
          grant_at = u_check.grant_earliest(last) + longint'(grant_lead[sel]);
          wait_cycle(grant_at + longint'(offset));
        end else begin
          $display("tb_ref: cycle %0d, grant not timed like the reference", cycle);
        end
      end
      default: begin
        dropped = 1'b0;
        while (!phymstr_ack && cycle < limit) @(negedge clk);
        last = sel ? u_check.last_sre : u_check.last_prea;
        if (phymstr_ack && last >= start) begin
          grant_lead[sel]          = int'(cycle - u_check.grant_earliest(last));
          grant_command_bound[sel] = u_check.grant_by_command(last);
          grant_timed[sel]         = 1'b1;
        end
        repeat ($urandom_range(0, 6)) @(negedge clk);
      end
    endcase

    if (dropped && phymstr_ack) dropped = 1'b0;
    drop_at       = cycle;
    direct_master = 1'b0;
    if (dropped) $display("tb_ref: cycle %0d, PHY master request dropped", drop_at);
    else $display("tb_ref: cycle %0d, PHY master request released", drop_at);
    owed = (point == DropInExit);
    if (dropped && prea_at >= 0 && drop_at - prea_at <= 2) edge_drops[owed][drop_at-prea_at]++;

    // A request low for fewer than three cycles at the DFI when its grant
    // would rise is still acknowledged
    if (dropped && grant_at >= 0 && drop_at == grant_at - 1) begin
      @(negedge clk);
      if (phymstr_ack) grant_drops++;
      else
        fail($sformatf("no phymstr_ack in cycle %0d for a drop in its decision cycle", grant_at));
    end

    // Raised again, acknowledged in this slot at the latest at the drop
    wait_cycle(drop_at + 3 + $urandom_range(0, 4));
    while (phymstr_ack) @(negedge clk);
    direct_sel    = 1'b0;
    direct_master = 1'b1;
    wait_cycle(start + frame - 20);
    direct_update = 1'b1;
    serve_phy(start + 3 * frame);
    late_prea = '0;
  endtask

  task automatic run_drops();
    int waited;
    run_frames(2);

    // The first two cases time the acknowledge for the drops in its
    // decision cycle
    drop_case(DropNone, 1'b0, 0);
    drop_case(DropBeforeSlot, 1'b0, 0);
    drop_case(DropBeforeSlot, 1'b0, 1);
    drop_case(DropInPrea, 1'b0, $urandom_range(0, 1));
    for (int k = -3; k <= 0; k++) drop_case(DropAtGrant, 1'b0, k);

    // A self-refresh request is never taken in BUILD=min
    drop_case(DropNone, 1'b1, 0);
    if (SelfRefresh) begin
      drop_case(DropBeforeSlot, 1'b1, 0);
      drop_case(DropBeforeSlot, 1'b1, 1);
      drop_case(DropInPrea, 1'b1, $urandom_range(0, 1));
      for (int k = 0; k < 7; k++) drop_case(DropInExit, 1'b1, k);
      for (int k = 0; k < 3; k++) drop_case(DropAtLastPrea, 1'b1, k);
      drop_case(DropAfterSre, 1'b1, 0);
      drop_case(DropAfterSre, 1'b1, $urandom_range(1, 3));
      for (int k = -3; k <= 0; k++) drop_case(DropAtGrant, 1'b1, k);
    end
    run_frames(2);

    u_check.summary();
    $display("tb_ref: drop cases %0d, in a tXS wait %0d, after an SRE %0d, at the grant %0d",
             drop_cases, exit_drops, sre_drops, grant_drops);
    if (!grant_timed[0]) fail("no PHY master acknowledged to time the grant");
    if (SelfRefresh && !grant_timed[1]) fail("no PHY master in self-refresh acknowledged");
    if (grant_drops == 0) fail("no drop in the grant decision cycle");
    if (SelfRefresh && exit_drops == 0) fail("no drop while a PREA waited out tXS");
    if (SelfRefresh && sre_drops == 0) fail("no drop after an SRE");
    for (int owed = 0; owed < 2; owed++) begin
      $display("tb_ref: drops 0, 1 and 2 cycles after the last PREA, REF owed %0d: %0d %0d %0d",
               owed, edge_drops[owed][0], edge_drops[owed][1], edge_drops[owed][2]);
      for (int k = 0; k < 3; k++) begin
        if (SelfRefresh && edge_drops[owed][k] == 0)
          fail($sformatf("no drop %0d cycles after the last PREA, REF owed %0d", k, owed));
      end
    end
    if (SelfRefresh && u_check.early_drops == 0)
      fail("no self-refresh request dropped by the decision of the last PREA");
    if (u_check.deferred_slots == 0) fail("no PHY master waited behind a PHY update");
    if (u_check.master_drops == 0) fail("no PHY master request dropped before its grant");
  endtask

  // ===========================================================================
  // Verdict
  // ===========================================================================
  task automatic finish_run();
    if (ref_fail_pkg::failures != 0) begin
      $display("tb_ref: %0d design assertions failed", ref_fail_pkg::failures);
    end
    if (ref_fail_pkg::failures == 0 && ref_fail_pkg::errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "tb_ref: %0d errors, %0d assertion failures", ref_fail_pkg::errors,
             ref_fail_pkg::failures);
    end
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    drop_mode     = (seed >= 1000 && seed < 2000);

    cfg           = random_cfg();
    frame         = frame_cycles(cfg);
    rst_n         = 1'b0;
    handoff_valid = 1'b0;
    handoff_rank  = 0;
    down          = '0;
    self_next     = '0;
    cke_low       = '0;
    busy_mode     = BusyNone;
    sre_refused   = 1'b0;
    ref_drop_on   = 1'b0;
    xsdll_direct  = '0;
    late_pct      = 40;
    update_on     = !drop_mode;
    master_on     = !drop_mode;
    phy_direct    = drop_mode;
    direct_master = 1'b0;
    direct_sel    = 1'b0;
    direct_update = 1'b0;
    late_prea     = '0;
    master_sel    = SelRandom;
    gap_max       = 2 * frame;
    timeout       = SelfRefresh ? 12 * frame : 3 * frame;

    $display(
        "tb_ref: seed %0d, hard ranks %b, ZQ %0d every %0d, window %0d, slot %0d, update %0d, drain %0d",
        seed, cfg.rank_hard, cfg.refresh.zq_en, cfg.refresh.zq_interval, window_cycles(cfg),
        slot_cycles(cfg, 0), update_cycles(cfg), drain_cycles(cfg));
    $display("tb_ref: power-down ranks %b, wake %0d cycles", cfg.pwr.pd_en, wake_cycles(cfg));
    $display("tb_ref: scrub %0d lines of %0d nCK, stop %0d cycles before the slot end", scrub_on(
             cfg) ? cfg.refresh.scrub_count : 0, line_nck(cfg), stop_cycles(cfg));
    $display("tb_ref: tRAS %0d tRTP %0d CWL %0d tWR %0d tRP %0d tRFC %0d tZQCS %0d tXS %0d",
             cfg.timing.ras, cfg.timing.rtp, cfg.timing.cwl, cfg.timing.wr, cfg.timing.rp,
             cfg.timing.rfc, cfg.timing.zqcs, cfg.timing.xs);

    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    if (drop_mode) begin
      run_drops();
      finish_run();
    end

    // Every rank leaves self-refresh right after reset, as after the init
    // player's training handoff in self-refresh. A PHY master in self-refresh
    // must then wait until each rank has had its REF.
    if (SelfRefresh) begin
      master_sel <= SelSelf;
      for (int r = 0; r < NumRanks; r++) begin
        @(negedge clk);
        handoff_valid = 1'b1;
        handoff_rank  = r;
        u_check.note_srx(r);
      end
      @(negedge clk);
      handoff_valid = 1'b0;
      run_frames(2);
      master_sel <= SelRandom;
    end

    // An SRX decided in the cycles around an update slot start, with a PHY
    // master in self-refresh up. The slot must see it before its SRE.
    if (SelfRefresh) begin
      master_sel <= SelSelf;
      gap_max    <= 1;
      for (int offset = 0; offset < 2; offset++) begin
        automatic int waited = 0;
        @(negedge clk);
        while (!(u_dut.tick && u_dut.win_d == 3'd1 && dfi_in.phymstr_req
                 && dfi_in.phymstr_state_sel && u_dut.srx_owed_q == '0 && !phymstr_ack)
               && waited < 16 * frame) begin
          @(negedge clk);
          waited++;
        end
        if (waited >= 16 * frame) fail("no update slot with a PHY master in self-refresh up");
        repeat (offset) @(negedge clk);
        handoff_valid = 1'b1;
        handoff_rank  = NumRanks - 1;
        u_check.note_srx(NumRanks - 1);
        @(negedge clk);
        handoff_valid = 1'b0;
        run_frames(2);
      end
      master_sel <= SelRandom;
      gap_max    <= 2 * frame;
    end

    // Random busy inputs and PHY requests, with some acknowledges that
    // place no REF
    busy_mode   <= BusyRandom;
    ref_drop_on <= 1'b1;
    run_frames(8);
    ref_drop_on <= 1'b0;

    // Soft ranks busy, and a PHY master request in self-refresh up before
    // nearly every update slot. Each rank must take a REF between its SRX and
    // its next SRE.
    if (SelfRefresh) begin
      automatic int grants_before = u_check.master_sr_grants;
      busy_mode  <= BusyAll;
      master_sel <= SelSelf;
      gap_max    <= window_cycles(cfg) / 2;
      run_frames(12);
      if (u_check.master_sr_grants < grants_before + 4) begin
        fail("too few PHY masters in self-refresh while busy");
      end
      master_sel <= SelRandom;
      gap_max    <= 2 * frame;
    end

    // Every soft rank busy: refreshes postponed up to eight. A PHY master in
    // self-refresh would add a REF after its SRX.
    busy_mode  <= BusyAll;
    master_sel <= SelIdle;
    late_pct   <= 70;
    run_frames(20);
    check_owed("busy", 7, 8);
    master_sel <= SelRandom;

    // Every soft rank idle: refreshes pulled in up to eight
    busy_mode  <= BusyNone;
    late_pct   <= 40;
    run_frames(26);
    check_owed("idle", -8, -8);

    // A rank that stops answering between its PREA and its SRE. The other
    // ranks must leave self-refresh again before the slot ends.
    if (SelfRefresh) begin
      automatic int waited = 0;
      while (!(maint[0].valid && maint[0].cmd == CmdSre) && waited < 16 * frame) begin
        @(posedge clk);
        waited++;
      end
      if (waited < 16 * frame) begin
        down[$urandom_range(NumRanks-1)] <= 1'b1;
        run_frames(2);
        down <= '0;
        sre_refused = 1'b1;
      end
    end

    // Ranks that stop answering at random times, as with CKE low. Slots must
    // still end on time, and a PHY master waits until every rank answers.
    busy_mode <= BusyRandom;
    for (int k = 0; k < 6; k++) begin
      repeat ($urandom_range(frame / 2, frame)) @(posedge clk);
      down                             <= '0;
      down[$urandom_range(NumRanks-1)] <= 1'b1;
      if ($urandom_range(1) != 0) down[$urandom_range(NumRanks-1)] <= 1'b1;
    end
    down <= '0;
    run_frames(6);

    // Soft ranks in self-refresh: their credit stands still and they take
    // no slot. The settings change only between frames of the checker. As in
    // the power unit, a rank that owes the REF of an SRX does not enter.
    busy_mode <= BusyNone;
    for (int k = 0; k < 4; k++) begin
      self_next <= NumRanks'($urandom) & ~cfg.rank_hard & ~u_check.srx_owed_mask();
      run_frames(3);
    end
    self_next <= '0;
    run_frames(2);

    // A rank whose CKE init never raised takes no refresh
    for (int k = 0; k < 2; k++) begin
      cke_low                             <= '0;
      cke_low[$urandom_range(NumRanks-1)] <= 1'b1;
      run_frames(3);
    end
    cke_low <= '0;
    run_frames(2);

    // A hard rank whose DLL still locks when its PREA is decided skips the
    // scrub phase. Soft ranks take no slot then, so with every rank soft one
    // becomes hard. The roles change in an update slot, when no refresh slot
    // is open or announced.
    if (scrub_on(cfg)) begin
      if (cfg.rank_hard == '0) begin
        wait (slot[NumRanks]);
        @(negedge clk);
        cfg.rank_hard[$urandom_range(NumRanks-1)] = 1'b1;
      end
      skips_before = u_check.scrub_skips;
      xsdll_direct <= cfg.rank_hard;
      run_frames(2);
      xsdll_direct <= '0;
      if (u_check.scrub_skips == skips_before) fail("directed tXSDLL skipped no scrub phase");
    end

    // Commits timed to the last quiet cycle before a window. The set changes
    // a cycle after the unit last reports itself quiet, as a commit's copy
    // does, and the checker expects the next slot at the new length.
    begin
      int unsigned base_rfc;
      int unsigned timed;
      base_rfc = int'(cfg.timing.rfc);
      $display("tb_ref: timed commits from cycle %0d", cycle);
      timed = 0;
      for (int k = 0; k < 8; k++) begin
        cfg_t next;
        int   waited;
        bit   fits;
        next            = cfg;
        next.timing.rfc = 8'(base_rfc + ((k % 2 == 0) ? 16 : 0));
        // The slot must fit the window for every rank, with the wake of
        // the ranks that may be in power-down
        fits            = 1'b1;
        for (int r = 0; r < NumRanks; r++) begin
          if (slot_cycles(next, r) >= window_cycles(next)) fits = 1'b0;
        end
        if (!fits) continue;
        waited = 0;
        @(negedge clk);
        while (!(idle && u_dut.pos_q + SettleLead + 1 == u_dut.window_q) && waited < 2 * frame) begin
          @(negedge clk);
          waited++;
        end
        if (waited >= 2 * frame) continue;
        @(negedge clk);
        cfg = next;
        timed++;
        run_frames(1);
      end
      if (timed == 0) fail("no commit timed to the last quiet cycle before a window");
      $display("tb_ref: timed commits end in cycle %0d", cycle);
      $display("tb_ref: %0d commits timed to the last quiet cycle before a window", timed);
    end

    // Drain the PHY and finish
    update_on <= 1'b0;
    master_on <= 1'b0;
    wait_phy_idle();
    run_frames(2);

    u_check.summary();
    $display("tb_ref: PHY requests %0d, given up %0d", phy_requests, phy_timeouts);
    $display("tb_ref: PHY masters in self-refresh held back for a REF %0d", held_back);

    // Every part of the run must have happened
    if (u_check.upd_slots < 60) fail("too few update slots");
    if (u_check.ctrl_grants == 0) fail("no controller update");
    if (u_check.phy_grants == 0) fail("no PHY update granted");
    if (u_check.master_grants == 0) fail("no PHY master granted");
    if (SelfRefresh && u_check.master_sr_grants == 0 && phy_requests > 20) begin
      fail("no PHY master granted in self-refresh");
    end
    if (!SelfRefresh && phy_timeouts == 0 && phy_requests > 20) begin
      fail("no self-refresh PHY master refused");
    end
    if (SelfRefresh && phy_timeouts != 0) fail("a PHY request was never acknowledged");
    if (SelfRefresh && held_back == 0) fail("no PHY master in self-refresh held back for a REF");
    if (cfg.rank_hard != '0 && u_check.hard_slots == 0) fail("no hard slot");
    if (cfg.rank_hard != '1 && (u_check.soft_postponed == 0 || u_check.soft_pulled == 0)) begin
      fail("soft refreshes were neither postponed nor pulled in");
    end
    if (cfg.refresh.zq_en && u_check.zqs == 0) fail("no ZQCS");
    if (SelfRefresh && !sre_refused) fail("no self-refresh entry to refuse");
    if (scrub_on(cfg) && scrub_windows == 0) fail("no scrub phase");
    if (scrub_on(cfg) && u_check.scrub_skips == 0) fail("no scrub phase skipped for tXSDLL");
    if (scrub_on(cfg) && cfg.rank_hard != '1 && u_check.scrub_busy_skips == 0)
      fail("no forced slot of a busy soft rank");
    if (ref_drops == 0) fail("no REF acknowledged without a command");
    if (!scrub_on(cfg) && scrub_windows != 0) fail("scrub phase without scrubbing enabled");
    if (u_check.lp_delayed == 0 && cfg.pwr.lp_en) fail("no update grant delayed by DFI low power");

    finish_run();
  end

endmodule
