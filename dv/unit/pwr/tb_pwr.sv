// =============================================================================
// tb_pwr.sv : unit testbench of power-down, self-refresh and DFI low power
// =============================================================================

`timescale 1ns / 1ps

module tb_pwr;

  import vd_pkg::*;
  import vd_reg_pkg::*;
  import pwr_tb_pkg::*;

  `include "tim/ddr4_3200.svh"

  localparam longint WatchdogCycles = 400_000;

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
  logic                      ready;
  maint_req_t [NumRanks-1:0] ref_maint;
  logic       [NumRanks-1:0] ref_hold;
  logic       [NumRanks-1:0] ref_hold_next;
  logic       [NumRanks-1:0] ref_ack;
  logic                      upd_open;
  logic                      upd_self;
  maint_req_t [NumRanks-1:0] sys_maint;
  logic       [NumRanks-1:0] sys_hold;
  logic       [NumRanks-1:0] sys_hold_next;
  logic       [NumRanks-1:0] sys_ack;
  maint_req_t [NumRanks-1:0] maint;
  logic       [NumRanks-1:0] hold;
  logic       [NumRanks-1:0] maint_ack;
  issue_t                    cas_issue;
  issue_t                    pa_issue;
  logic       [NumRanks-1:0] dec_ack;
  issue_t                    dec_cas;
  issue_t                    dec_pa;
  issued_t                   issued;
  maint_req_t [NumRanks-1:0] maint_seen;
  maint_req_t [NumRanks-1:0] maint_live;
  logic       [NumRanks-1:0] hold_seen;
  logic       [NumRanks-1:0] low_seen;
  logic       [NumRanks-1:0] ref_own;
  logic       [NumRanks-1:0] ref_drop;
  logic       [NumRanks-1:0] pending;
  logic                      lp_req;
  logic       [         3:0] lp_wakeup;
  logic                      lp_ack;
  logic                      lp_active;
  logic       [NumRanks-1:0] low;
  logic       [NumRanks-1:0] self_refresh;
  logic       [NumRanks-1:0] ref_issued;
  logic       [NumRanks-1:0] scrub;
  logic                      self_block;
  logic       [NumRanks-1:0] xsdll;
  logic       [NumRanks-1:0] self_next;
  logic       [NumRanks-1:0] xsdll_next;

  vd_pwr u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .cfg_i           (cfg),
    .ready_i         (ready),
    .ref_maint_i     (ref_maint),
    .ref_hold_i      (ref_hold),
    .ref_own_o       (ref_own),
    .ref_drop_o      (ref_drop),
    .upd_open_i      (upd_open),
    .hold_next_i     (ref_hold_next | sys_hold_next),
    .scrub_i         (scrub),
    .self_block_i    (self_block),
    .sys_maint_i     (sys_maint),
    .sys_hold_i      (sys_hold),
    .sys_ack_o       (sys_ack),
    .maint_o         (maint),
    .hold_o          (hold),
    .issued_i        (issued),
    .rank_pending_i  (pending),
    .lp_ctrl_req_o   (lp_req),
    .lp_ctrl_wakeup_o(lp_wakeup),
    .lp_ctrl_ack_i   (lp_ack),
    .lp_active_o     (lp_active),
    .low_o           (low),
    .self_o          (self_refresh),
    .xsdll_o         (xsdll),
    .self_next_o     (self_next),
    .xsdll_next_o    (xsdll_next)
  );

  // ===========================================================================
  // Issue register
  // ===========================================================================
  // The unit sees every decision and acknowledge a cycle late, from the
  // issue register. The checks below take the decision from there too, and
  // the request and hold that the arbiter decided it from a cycle earlier.
  logic [NumRanks-1:0] dec_bank_cmd;

  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      dec_bank_cmd[r] = dec_pa.valid && (dec_pa.cmd inside {CmdAct, CmdPre, CmdPrea}) &&
                        (dec_pa.rank == rank_t'(r));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued     <= '0;
      maint_seen <= '0;
      hold_seen  <= '0;
      low_seen   <= '1;
    end else begin
      issued <= '{
          cas: dec_cas,
          pa: dec_pa,
          ack: dec_ack,
          bank_cmd: dec_bank_cmd,
          low_enter: (dec_pa.cmd inside {CmdPde, CmdSre}) ? dec_ack : '0,
          low_exit: (dec_pa.cmd inside {CmdPdx, CmdSrx}) ? dec_ack : '0,
          soft_slot: '0
      };
      maint_seen <= maint;
      hold_seen <= hold;
      low_seen <= low;
    end
  end

  // A request that the arbiter holds in the cycle after its rank's
  // maintenance decision is the stale copy that it drops
  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      maint_live[r] = issued.ack[r] ? '0 : maint_seen[r];
    end
  end

  assign maint_ack  = issued.ack;
  assign cas_issue  = issued.cas;
  assign pa_issue   = issued.pa;
  assign ref_issued = issued.ack & ref_own;
  assign ref_ack    = ref_issued | ref_drop;

  // ===========================================================================
  // Arbiter, refresh unit, init and commit walks
  // ===========================================================================
  logic ref_on;
  logic update_on;
  int   ref_gap;
  logic direct;
  int   direct_rank;
  logic ref_idle;
  int ref_slots, ref_updates, ref_cuts;
  logic                sys_start;
  logic [NumRanks-1:0] sys_mask;
  cmd_e                sys_cmd;
  logic                sys_busy;

  pwr_arb_stub u_arb (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .cfg_i      (cfg),
    .cycle_i    (cycle),
    .maint_i    (maint),
    .hold_i     (hold),
    .work_i     (pending),
    .scrub_i    (scrub),
    .maint_ack_o(dec_ack),
    .cas_issue_o(dec_cas),
    .pa_issue_o (dec_pa)
  );

  pwr_ref_stub u_ref (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .enable_i     (ref_on && ready),
    .update_en_i  (update_on),
    .rank_hard_i  (cfg.rank_hard),
    .gap_i        (ref_gap),
    .direct_i     (direct),
    .direct_rank_i(direct_rank),
    .maint_o      (ref_maint),
    .hold_o       (ref_hold),
    .hold_next_o  (ref_hold_next),
    .upd_open_o   (upd_open),
    .upd_self_o   (upd_self),
    .scrub_o      (scrub),
    .ack_i        (ref_ack),
    .idle_o       (ref_idle),
    .slots_o      (ref_slots),
    .updates_o    (ref_updates),
    .cut_o        (ref_cuts)
  );

  pwr_sys_stub u_sys (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .start_i    (sys_start),
    .mask_i     (sys_mask),
    .cmd_i      (sys_cmd),
    .maint_o    (sys_maint),
    .hold_o     (sys_hold),
    .hold_next_o(sys_hold_next),
    .ack_i      (sys_ack),
    .busy_o     (sys_busy)
  );

  // ===========================================================================
  // PHY side of the low-power handshake
  // ===========================================================================
  // The request reaches the PHY through the DFI block's register. The PHY
  // acknowledges after a few cycles, refuses some requests, and drops the
  // acknowledge within its wakeup time after the request falls.
  logic req_dfi;
  int ack_wait, drop_wait, wake_max;
  bit refuse;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_dfi <= 1'b0;
      lp_ack  <= 1'b0;
      ack_wait  = 2;
      drop_wait = 0;
      refuse    = 1'b0;
    end else begin
      req_dfi <= lp_req;
      if (req_dfi) begin
        if (!lp_ack && !refuse) begin
          if (ack_wait == 0) lp_ack <= 1'b1;
          else ack_wait--;
        end
        drop_wait = $urandom_range(0, wake_max);
      end else begin
        if (lp_ack) begin
          if (drop_wait == 0) lp_ack <= 1'b0;
          else drop_wait--;
        end
        ack_wait = $urandom_range(0, 4);
        refuse   = ($urandom_range(0, 9) == 0);
      end
    end
  end

  // ===========================================================================
  // Work per rank
  // ===========================================================================
  int     work       [NumRanks];
  longint busy_cycles[NumRanks];
  int     work_gap   [NumRanks];
  bit     traffic_on;
  int     served     [NumRanks];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (work[r]) begin
        work[r]   = 0;
        served[r] = 0;
      end
      pending <= '0;
    end else begin
      for (int r = 0; r < NumRanks; r++) begin
        if (dec_cas.valid && dec_cas.src != SrcScrub && int'(dec_cas.rank) == r) begin
          if (work[r] == 0) fail($sformatf("rank %0d served without work", r));
          else work[r]--;
          served[r]++;
        end
        if (traffic_on && work_gap[r] > 0 && $urandom_range(0, work_gap[r]) == 0) begin
          work[r] += $urandom_range(1, 12);
        end
        pending[r] <= (work[r] > 0);
        if (pending[r]) busy_cycles[r]++;
      end
    end
  end

  // ===========================================================================
  // Scrub phase, tXSDLL and placed REF commands
  // ===========================================================================
  // The arbiter decides from the request of the previous cycle, so no
  // command of a rank may be decided in the cycle after one in which its
  // scrub phase was open. tXSDLL runs for ceil(tXSDLL / 4) + 1 cycles from
  // each SRX decision. The self-refresh and tXSDLL flags match the next
  // values shown a cycle earlier.
  logic [NumRanks-1:0] scrub_q;
  logic [NumRanks-1:0] self_next_q;
  logic [NumRanks-1:0] xsdll_next_q;
  int                  xsdll_left   [NumRanks];
  int                  scrub_cycles;
  int                  xsdll_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_q      <= '0;
      self_next_q  <= '0;
      xsdll_next_q <= '0;
      scrub_cycles = 0;
      xsdll_seen   = 0;
      foreach (xsdll_left[r]) xsdll_left[r] = 0;
    end else begin
      for (int r = 0; r < NumRanks; r++) begin
        if (maint_ack[r] && scrub_q[r]) begin
          fail($sformatf("%s of rank %0d decided in its scrub phase", pa_issue.cmd.name(), r));
        end
        if (ref_issued[r] && !(ref_ack[r] && maint_ack[r])) begin
          fail($sformatf("rank %0d reports a REF placed without a decision", r));
        end
        if (ref_ack[r] && !maint_ack[r] && ref_issued[r]) begin
          fail($sformatf("rank %0d reports a dropped request as placed", r));
        end
        if (xsdll[r] != (xsdll_left[r] > 0)) begin
          fail($sformatf("rank %0d tXSDLL flag %0b with %0d cycles left", r, xsdll[r], xsdll_left[r]
               ));
        end
        if (xsdll_left[r] > 0) xsdll_left[r]--;
        if (maint_ack[r] && pa_issue.cmd == CmdSrx) begin
          xsdll_left[r] = (int'(cfg.timing.xsdll) + 3) / 4 + 1;
          xsdll_seen++;
        end
        if (self_refresh[r] != self_next_q[r] || xsdll[r] != xsdll_next_q[r]) begin
          fail($sformatf("rank %0d power flags differ from their next values", r));
        end
        if (scrub[r]) scrub_cycles++;
      end
      scrub_q      <= scrub;
      self_next_q  <= self_next;
      xsdll_next_q <= xsdll_next;
    end
  end

  // ===========================================================================
  // Checker
  // ===========================================================================
  int pde_count, sre_count, lp_count, drop_count, exit_max, exit_lp_max;
  int own_ref_count, slot_sre_count, pde_scrub_count, pde_rfc_count, rfc_exit_count;
  longint low_cycles [NumRanks];
  longint self_cycles[NumRanks];

  pwr_checker u_check (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .cfg_i            (cfg),
    .cycle_i          (cycle),
    .ready_i          (ready),
    .maint_i          (maint_live),
    .hold_i           (hold_seen),
    .low_i            (low_seen),
    .ref_maint_i      (ref_maint),
    .ref_hold_i       (ref_hold),
    .ref_ack_i        (ref_ack),
    .sys_maint_i      (sys_maint),
    .sys_hold_i       (sys_hold),
    .sys_ack_i        (sys_ack),
    .upd_open_i       (upd_open),
    .hold_next_i      (ref_hold_next | sys_hold_next),
    .pending_i        (pending),
    .self_i           (self_refresh),
    .maint_ack_i      (maint_ack),
    .cas_issue_i      (cas_issue),
    .pa_issue_i       (pa_issue),
    .lp_req_i         (lp_req),
    .lp_wakeup_i      (lp_wakeup),
    .lp_ack_i         (lp_ack),
    .lp_wake_max_i    (wake_max),
    .pde_count_o      (pde_count),
    .sre_count_o      (sre_count),
    .lp_count_o       (lp_count),
    .drop_count_o     (drop_count),
    .exit_max_o       (exit_max),
    .exit_lp_max_o    (exit_lp_max),
    .own_ref_count_o  (own_ref_count),
    .slot_sre_count_o (slot_sre_count),
    .pde_scrub_count_o(pde_scrub_count),
    .pde_rfc_count_o  (pde_rfc_count),
    .rfc_exit_count_o (rfc_exit_count),
    .low_cycles_o     (low_cycles),
    .self_cycles_o    (self_cycles)
  );

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED");
      $fatal(1, "tb_pwr: watchdog at cycle %0d", cycle);
    end
  end

  // ===========================================================================
  // Configuration
  // ===========================================================================
  function automatic pwr_cfg_t random_pwr();
    pwr_cfg_t p;
    p = '0;
    for (int r = 0; r < NumRanks; r++) begin
      p.pd_en[r]  = ($urandom_range(0, 3) != 0);
      p.sr_en[r]  = ($urandom_range(0, 1) == 0);
      p.sr_req[r] = ($urandom_range(0, 7) == 0);
    end
    // Some idle times outlast a scrub phase and its REF, so that an
    // entry can show that scrub reads did not restart the count
    p.pd_idle = 16'(($urandom_range(0, 3) == 0) ? 0 : ($urandom_range(0, 3) == 0) ?
                    $urandom_range(200, 400) : $urandom_range(1, 60));
    p.sr_idle = 20'($urandom_range(80, 1500));
    p.lp_en = ($urandom_range(0, 3) != 0);
    p.lp_wakeup = 4'($urandom);
    return p;
  endfunction

  // A commit as the register file runs it: ports drained, PREA to every hard
  // rank and sometimes to a soft one, then the new values. Settings that the
  // clocked blocks read change by nonblocking assignment, and waits start at
  // a falling edge, to keep them out of a race with those blocks.
  task automatic commit(input pwr_cfg_t next, input logic [NumRanks-1:0] next_hard);
    logic [NumRanks-1:0] mask;
    bit                  was_on;
    was_on = traffic_on;
    traffic_on <= 1'b0;
    @(negedge clk);
    wait (pending == '0);
    mask = cfg.rank_hard;
    if ($urandom_range(0, 1) == 0) mask[$urandom_range(0, NumRanks-1)] = 1'b1;
    // Some walks meet the ranks in the update slot's self-refresh
    if (SelfRefresh && $urandom_range(0, 1) == 0) wait (upd_self);
    @(posedge clk);
    sys_mask  <= mask;
    sys_cmd   <= CmdPrea;
    sys_start <= 1'b1;
    @(posedge clk);
    sys_start <= 1'b0;
    @(posedge clk);
    wait (!sys_busy);
    @(posedge clk);
    cfg.pwr       <= next;
    cfg.rank_hard <= next_hard;
    traffic_on    <= was_on;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic set_gaps(input int hard_gap, input int soft_gap);
    for (int r = 0; r < NumRanks; r++) begin
      work_gap[r] <= cfg.rank_hard[r] ? hard_gap : soft_gap;
    end
  endtask

  // One refresh slot with a scrub phase on an idle rank whose PD_IDLE has
  // long passed. Its PDE follows the slot's REF inside tRFC and within
  // PD_IDLE cycles of the last scrub read, which shows that scrub reads do
  // not restart the idle count.
  task automatic scrub_entry();
    pwr_cfg_t next;
    int       rank;
    int       scrub_before;
    int       rfc_before;

    next         = random_pwr();
    next.pd_en   = '1;
    next.sr_en   = '0;
    next.sr_req  = '0;
    next.pd_idle = 16'($urandom_range(60, 120));
    commit(next, cfg.rank_hard);
    traffic_on <= 1'b0;
    ref_on     <= 1'b0;
    update_on  <= 1'b0;
    @(negedge clk);
    wait (pending == '0 && ref_idle);
    run(400);

    rank         = $urandom_range(0, NumRanks - 1);
    scrub_before = pde_scrub_count;
    rfc_before   = pde_rfc_count;
    @(negedge clk);
    direct      <= 1'b1;
    direct_rank <= rank;
    wait (ref_hold[rank]);
    direct <= 1'b0;
    wait (!ref_hold[rank]);
    run(200);
    if (pde_scrub_count == scrub_before) begin
      fail($sformatf("rank %0d: no PDE within PD_IDLE cycles of a scrub read", rank));
    end
    if (pde_rfc_count == rfc_before) begin
      fail($sformatf("rank %0d: no PDE inside tRFC of its REF", rank));
    end

    ref_on     <= 1'b1;
    update_on  <= 1'b1;
    traffic_on <= 1'b1;
  endtask

  // ===========================================================================
  // Power-down exit after a REF
  // ===========================================================================
  // Every rank may power down with PD_IDLE 0, and ranks get work after a
  // slot REF, before or after the wait that keeps tXP of a soft rank's PDX
  // inside tRFC. A hard rank leaves at once. The cases run with and without
  // DFI low power. Samples that a slot request or a late entry disturbs are
  // not counted.
  localparam int ExitSlack = 12;
  localparam int LpExitCycles = 8;

  int rfc_early_cases;
  int rfc_after_cases;
  int rfc_hard_cases;

  task automatic rfc_exit_cases(input bit lp);
    pwr_cfg_t                p;
    logic     [NumRanks-1:0] hard;
    int                      wait_cycles;
    int                      exit_nck;
    int                      gap_before;
    int                      early;
    int                      after;
    int                      hard_seen;
    p          = cfg.pwr;
    p.pd_en    = '1;
    p.pd_idle  = 16'd0;
    p.sr_en    = '0;
    p.sr_req   = '0;
    p.lp_en    = lp;
    gap_before = ref_gap;
    hard       = cfg.rank_hard;
    if (hard == '1) hard[$urandom_range(0, NumRanks-1)] = 1'b0;
    commit(p, hard);
    update_on <= 1'b0;
    ref_gap   <= 400;
    exit_nck    = (int'(cfg.timing.xp) > 7) ? int'(cfg.timing.xp) : 7;
    wait_cycles = (int'(cfg.timing.rfc) - exit_nck) / 4 - 6;
    early       = 0;
    after       = 0;
    hard_seen   = 0;

    for (int k = 0; k < 120 && (early < 4 || after < 2 || hard != '0 && hard_seen == 0); k++) begin
      int     r;
      bit     soft_rank;
      bit     before_end;
      int     delay;
      longint ref_at;
      int     ref_phase;
      longint work_at;
      longint pdx_at;
      int     pdx_phase;
      bit     disturbed;
      int     slack;

      // A slot REF of any rank
      r = -1;
      while (r < 0) begin
        @(negedge clk);
        if (pa_issue.valid && pa_issue.cmd == CmdRef && maint_ack[pa_issue.rank]) begin
          r         = int'(pa_issue.rank);
          ref_phase = int'(pa_issue.phase);
        end
      end
      ref_at = cycle;
      soft_rank = !cfg.rank_hard[r];
      before_end = !soft_rank || early < 4 && (k % 3 != 2 || after >= 2);
      // A hard rank is held to the end of its slot's tail, up to 30 cycles
      delay = !soft_rank ? $urandom_range(45, 70) :
          before_end ? $urandom_range(8, 40) : wait_cycles + $urandom_range(4, 30);
      disturbed = 1'b0;
      while (cycle < ref_at + delay) begin
        @(negedge clk);
        if (sys_maint[r].valid || pa_issue.valid && maint_ack[r] && pa_issue.cmd == CmdRef) begin
          disturbed = 1'b1;
        end
      end
      if (disturbed || !low[r] || self_refresh[r] || hold[r] !== 1'b1) continue;

      work[r] += 4;
      work_at   = cycle;
      disturbed = 1'b0;
      pdx_at    = -1;
      while (pdx_at < 0 && cycle < work_at + wait_cycles + 200) begin
        @(negedge clk);
        if (ref_maint[r].valid || sys_maint[r].valid || ref_hold[r] || sys_hold[r]) begin
          disturbed = 1'b1;
        end
        if (maint_ack[r] && pa_issue.cmd == CmdPdx) begin
          pdx_at    = cycle;
          pdx_phase = int'(pa_issue.phase);
        end
      end
      if (pdx_at < 0) begin
        fail($sformatf(
             "rank %0d: no PDX within %0d cycles of work after a REF", r, wait_cycles + 200));
        continue;
      end
      if (disturbed) continue;

      slack = ExitSlack + (lp ? LpExitCycles + wake_max : 0);
      if (!soft_rank) begin
        hard_seen++;
        rfc_hard_cases++;
        if (pdx_at > work_at + slack) begin
          fail($sformatf(
               "hard rank %0d: work %0d cycles after a REF, PDX %0d cycles after it",
               r,
               delay,
               pdx_at - work_at
               ));
        end
      end else if (before_end) begin
        early++;
        rfc_early_cases++;
        if (pdx_at < ref_at + wait_cycles + 2 || pdx_at > ref_at + wait_cycles + 1 + ExitSlack) begin
          fail($sformatf(
               "rank %0d: work %0d cycles after a REF, PDX after %0d cycles, wanted %0d to %0d",
               r,
               delay,
               pdx_at - ref_at,
               wait_cycles + 2,
               wait_cycles + 1 + ExitSlack
               ));
        end
        if (4 * pdx_at + pdx_phase + int'(cfg.timing.xp) >
            4 * ref_at + ref_phase + int'(cfg.timing.rfc)) begin
          fail($sformatf(
               "rank %0d: tXP of the deferred PDX ends %0d nCK after tRFC",
               r,
               4 * (pdx_at - ref_at) + pdx_phase - ref_phase + int'(cfg.timing.xp) -
                         int'(cfg.timing.rfc)
               ));
        end
      end else begin
        after++;
        rfc_after_cases++;
        if (pdx_at > work_at + slack) begin
          fail($sformatf(
               "rank %0d: work %0d cycles after a REF, PDX %0d cycles after the work",
               r,
               delay,
               pdx_at - work_at
               ));
        end
      end
      wait (pending[r] == 1'b0);
    end

    if (early < 4) fail($sformatf("only %0d soft exits with work inside tRFC", early));
    if (after < 2) fail($sformatf("only %0d soft exits with work after the REF wait", after));
    if (hard != '0 && hard_seen == 0) fail("no directed exit of a hard rank after a REF");
    @(negedge clk);
    ref_gap   <= gap_before;
    update_on <= 1'b1;
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================
  int unsigned seed;

  initial begin
    pwr_cfg_t                quiet;
    logic     [NumRanks-1:0] soft_ranks;
    longint                  low_before  [NumRanks];
    longint                  self_before [NumRanks];
    longint                  phase_start;
    int                      lp_before;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    cfg           = '0;
    cfg.timing    = TimingSet;
    cfg.dfi       = TimingDfi;
    cfg.rank_hard = NumRanks'($urandom);
    cfg.pwr       = random_pwr();
    ready         = 1'b0;
    self_block    = 1'b0;
    ref_on        = 1'b0;
    update_on     = 1'b1;
    ref_gap       = $urandom_range(300, 900);
    direct        = 1'b0;
    direct_rank   = 0;
    traffic_on    = 1'b0;
    wake_max      = $urandom_range(0, 8);
    sys_start     = 1'b0;
    sys_mask      = '0;
    sys_cmd       = CmdNop;
    set_gaps(0, 0);

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Skip-init: CKE high on every rank before the unit takes over
    sys_mask  <= '1;
    sys_cmd   <= CmdPdx;
    sys_start <= 1'b1;
    @(posedge clk);
    sys_start <= 1'b0;
    @(posedge clk);
    wait (!sys_busy);
    @(posedge clk);
    ready      <= 1'b1;

    // Random traffic, refresh, update slots and commits
    ref_on     <= 1'b1;
    traffic_on <= 1'b1;
    // The last rounds run with refresh slots, which then supply the REF
    // owed before a self-refresh entry
    for (int k = 0; k < 5; k++) begin
      cfg.refresh.ref_en <= (k >= 3);
      set_gaps($urandom_range(20, 400), $urandom_range(20, 2000));
      run($urandom_range(8000, 16000));
      commit(random_pwr(), ($urandom_range(0, 2) == 0) ? NumRanks'($urandom) : cfg.rank_hard);
    end

    // Scrub reads just before a power-down entry
    scrub_entry();

    // No work: every rank goes down, soft ranks into self-refresh, and the
    // low-power handshake runs between refresh slots
    quiet         = random_pwr();
    quiet.pd_en   = '1;
    quiet.sr_en   = '1;
    quiet.sr_req  = '0;
    quiet.sr_idle = 20'($urandom_range(100, 400));
    quiet.lp_en   = 1'b1;
    soft_ranks    = ~cfg.rank_hard;
    commit(quiet, cfg.rank_hard);
    traffic_on <= 1'b0;
    lp_before = lp_count;
    foreach (self_before[r]) self_before[r] = self_cycles[r];
    run(20000);
    if (lp_count == lp_before) fail("no low-power handshake with every rank idle");
    for (int r = 0; r < NumRanks; r++) begin
      if (SelfRefresh && soft_ranks[r] && self_cycles[r] == self_before[r]) begin
        fail($sformatf("idle soft rank %0d never in self-refresh", r));
      end
    end

    // Entries blocked, as while a PHY master in self-refresh waits for a REF.
    // Soft ranks must leave their own self-refresh and stay out of it.
    if (SelfRefresh && soft_ranks != '0) begin
      self_block <= 1'b1;
      run(4000);
      for (int r = 0; r < NumRanks; r++) begin
        if (self_refresh[r])
          fail($sformatf("rank %0d still in self-refresh with entries blocked", r));
      end
      for (int k = 0; k < 8000; k++) begin
        @(posedge clk);
        if (self_refresh != '0) begin
          fail($sformatf("own self-refresh of ranks %b with entries blocked", self_refresh));
          break;
        end
      end
      self_block <= 1'b0;
      foreach (self_before[r]) self_before[r] = self_cycles[r];
      run(8000);
      for (int r = 0; r < NumRanks; r++) begin
        if (soft_ranks[r] && self_cycles[r] == self_before[r]) begin
          fail($sformatf("idle soft rank %0d not back in self-refresh after the block", r));
        end
      end
    end

    // Soft ranks busy a tenth of the time with the settings the specification
    // gives for target 3, CKE-low residency per rank
    quiet.pd_idle = 16'd0;
    quiet.sr_idle = 20'd4096;
    commit(quiet, cfg.rank_hard);
    traffic_on <= 1'b1;
    set_gaps(0, 180);
    foreach (low_before[r]) low_before[r] = low_cycles[r];
    foreach (busy_cycles[r]) busy_cycles[r] = 0;
    phase_start = cycle;
    run(40000);
    for (int r = 0; r < NumRanks; r++) begin
      if (soft_ranks[r]) begin
        $display("tb_pwr: soft rank %0d CKE low %0.1f%%, work pending %0.1f%% of %0d cycles", r,
                 100.0 * real'(low_cycles[r] - low_before[r]) / real'(cycle - phase_start),
                 100.0 * real'(busy_cycles[r]) / real'(cycle - phase_start), cycle - phase_start);
      end
    end

    // Wind down
    traffic_on <= 1'b0;
    @(negedge clk);
    wait (pending == '0);
    run(3000);

    rfc_exit_cases(1'b0);
    rfc_exit_cases(1'b1);
    run(1000);

    if (pde_count == 0) fail("no power-down entry in the whole run");
    if (scrub_cycles == 0) fail("no scrub phase in the whole run");
    if (pde_scrub_count == 0) fail("no power-down entry within PD_IDLE cycles of a scrub read");
    if (pde_rfc_count == 0) fail("no power-down entry inside tRFC of a REF");
    if (rfc_exit_count == 0) fail("no power-down exit waited for tRFC of a REF");
    if (SelfRefresh && xsdll_seen == 0) fail("no self-refresh exit to time tXSDLL from");
    if (SelfRefresh && soft_ranks != '0 && slot_sre_count == 0) begin
      fail("no self-refresh entry after a REF of a refresh slot");
    end
    if (!SelfRefresh && sre_count != 0) fail("self-refresh in a build without it");
    if (SelfRefresh && drop_count == 0 && soft_ranks != '0) begin
      fail("no refresh request was dropped in self-refresh");
    end

    $display("tb_pwr: seed %0d, %0d cycles, hard ranks %b, PHY wakeup up to %0d cycles", seed,
             cycle, cfg.rank_hard, wake_max);
    $display("tb_pwr: %0d PDE, %0d SRE, %0d low-power requests, %0d dropped requests", pde_count,
             sre_count, lp_count, drop_count);
    $display("tb_pwr: %0d refresh slots (%0d cut), %0d update slots", ref_slots, ref_cuts,
             ref_updates);
    $display("tb_pwr: longest power-down exit %0d cycles, %0d with the DFI wakeup", exit_max,
             exit_lp_max);
    $display("tb_pwr: %0d REF of the unit itself, %0d entries after a slot REF", own_ref_count,
             slot_sre_count);
    $display(
        "tb_pwr: %0d power-down entries within PD_IDLE cycles of a scrub read, %0d inside tRFC",
        pde_scrub_count, pde_rfc_count);
    $display("tb_pwr: %0d exits waited for tRFC, directed %0d inside and %0d after the wait",
             rfc_exit_count, rfc_early_cases, rfc_after_cases);
    $display("tb_pwr: %0d directed exits of hard ranks after a REF", rfc_hard_cases);
    if (pwr_tb_pkg::failures != 0) begin
      $display("tb_pwr: %0d design assertions failed", pwr_tb_pkg::failures);
    end
    if (pwr_tb_pkg::failures == 0 && pwr_tb_pkg::errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "tb_pwr: %0d errors, %0d assertion failures", pwr_tb_pkg::errors,
             pwr_tb_pkg::failures);
    end
  end

endmodule
