// =============================================================================
// vd_pwr.sv : power-down, self-refresh and DFI low power
// =============================================================================

`include "vd_assert.svh"

module vd_pwr
  import vd_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    // Power settings, rank roles and DFI latencies are read
    /* verilator lint_off UNUSEDSIGNAL */
    input vd_reg_pkg::cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             ready_i,

    // Refresh and update slots
    input  maint_req_t [NumRanks-1:0] ref_maint_i,
    input  logic       [NumRanks-1:0] ref_hold_i,
    output logic       [NumRanks-1:0] ref_own_o,
    output logic       [NumRanks-1:0] ref_drop_o,
    input  logic                      upd_open_i,
    input  logic       [NumRanks-1:0] hold_next_i,
    input  logic       [NumRanks-1:0] scrub_i,
    input  logic                      self_block_i,

    // Init player, commit and skip-init
    input  maint_req_t [NumRanks-1:0] sys_maint_i,
    input  logic       [NumRanks-1:0] sys_hold_i,
    output logic       [NumRanks-1:0] sys_ack_o,

    // Arbiter and its issue register
    output maint_req_t [NumRanks-1:0] maint_o,
    output logic       [NumRanks-1:0] hold_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  issued_t                   issued_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [NumRanks-1:0] rank_pending_i,

    // DFI low power
    output logic       lp_ctrl_req_o,
    output logic [3:0] lp_ctrl_wakeup_o,
    input  logic       lp_ctrl_ack_i,
    output logic       lp_active_o,

    // CKE low per rank, ranks in their own self-refresh and ranks waiting
    // for tXSDLL, the last two also as they will be in the next cycle
    output logic [NumRanks-1:0] low_o,
    output logic [NumRanks-1:0] self_o,
    output logic [NumRanks-1:0] xsdll_o,
    output logic [NumRanks-1:0] self_next_o,
    output logic [NumRanks-1:0] xsdll_next_o
);

  // ===========================================================================
  // Activity per rank
  // ===========================================================================
  // Row, column and tag carry nothing for the power state
  /* verilator lint_off UNUSEDSIGNAL */
  issue_t                cas_issue;
  issue_t                pa_issue;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [NumRanks-1:0] maint_ack;
  logic   [NumRanks-1:0] pending_q;
  logic   [NumRanks-1:0] work;
  logic   [NumRanks-1:0] act;

  assign cas_issue = issued_i.cas;
  assign pa_issue  = issued_i.pa;
  assign maint_ack = issued_i.ack;

  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      logic cas_here;
      logic pa_here;
      cas_here = cas_issue.valid && (cas_issue.rank == rank_t'(r));
      pa_here = pa_issue.valid && (pa_issue.rank == rank_t'(r));
      work[r]  = (cas_here && cas_issue.src != SrcScrub)
              || (pa_here && !(pa_issue.src inside {SrcMaint, SrcScrub}));
      act[r] = pa_here && pa_issue.cmd == CmdAct;
    end
  end

  // The pending work of a rank is an OR over its requestors, so it is taken
  // a cycle late, as the decided commands are from the issue register. A
  // request that meets a power-down entry waits out the exit. Scrub commands
  // run inside a refresh slot and leave the idle count running.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= rank_pending_i;
    end
  end

  // ===========================================================================
  // Exit wait after a REF
  // ===========================================================================
  // A soft rank put down inside tRFC leaves for work only once tXP, taken as
  // at least 7 nCK, can still end before tRFC. Eight cycles cover the REF in
  // the issue register, the request register, the decision, up to three
  // cycles lost in level 2 and the phase. A commit that changes the wait
  // clears the counts, so no count outlives its tXP.
  logic [7:0] rfc_wait_d;
  logic [7:0] rfc_wait_q;
  logic       rfc_clear;

  always_comb begin
    logic [9:0] exit_nck;
    logic [7:0] span;
    exit_nck   = (cfg_i.timing.xp > 8'd7) ? 10'(cfg_i.timing.xp) : 10'd7;
    span       = (cfg_i.timing.rfc > exit_nck) ? 8'((cfg_i.timing.rfc - exit_nck) >> 2) : '0;
    rfc_wait_d = (span > 8'd8) ? span - 8'd8 : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rfc_wait_q <= '0;
    end else begin
      rfc_wait_q <= rfc_wait_d;
    end
  end

  assign rfc_clear = (rfc_wait_d != rfc_wait_q);

  // ===========================================================================
  // Ranks
  // ===========================================================================
  logic [NumRanks-1:0] want;
  logic                quiet;
  logic                slot_ref;

  // Refresh slots run whenever REF_EN is set and the window is not zero
  assign slot_ref = cfg_i.refresh.ref_en && (cfg_i.timing.refi[15:5] != '0);

  for (genvar r = 0; r < NumRanks; r++) begin : g_rank
    vd_pwr_rank u_rank (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ready_i     (ready_i),
      .pd_en_i     (cfg_i.pwr.pd_en[r]),
      .sr_allow_i  (SelfRefresh && !cfg_i.rank_hard[r] && !self_block_i),
      .sr_en_i     (cfg_i.pwr.sr_en[r]),
      .sr_req_i    (cfg_i.pwr.sr_req[r]),
      .pd_idle_i   (cfg_i.pwr.pd_idle),
      .sr_idle_i   (cfg_i.pwr.sr_idle),
      .xsdll_i     (cfg_i.timing.xsdll),
      .rfc_wait_i  (rfc_wait_q),
      .rfc_clear_i (rfc_clear),
      .soft_i      (!cfg_i.rank_hard[r]),
      .ref_maint_i (ref_maint_i[r]),
      .ref_hold_i  (ref_hold_i[r]),
      .ref_own_o   (ref_own_o[r]),
      .ref_drop_o  (ref_drop_o[r]),
      .sys_maint_i (sys_maint_i[r]),
      .sys_hold_i  (sys_hold_i[r]),
      .sys_ack_o   (sys_ack_o[r]),
      .upd_open_i  (upd_open_i),
      .hold_next_i (hold_next_i[r]),
      .slot_ref_i  (slot_ref),
      .scrub_i     (scrub_i[r]),
      .maint_o     (maint_o[r]),
      .hold_o      (hold_o[r]),
      .maint_ack_i (maint_ack[r]),
      .ack_cmd_i   (pa_issue.cmd),
      .enter_i     (issued_i.low_enter[r]),
      .exit_i      (issued_i.low_exit[r]),
      .act_i       (act[r]),
      .work_i      (work[r]),
      .pending_i   (pending_q[r]),
      .quiet_i     (quiet),
      .want_o      (want[r]),
      .low_o       (low_o[r]),
      .self_o      (self_o[r]),
      .xsdll_o     (xsdll_o[r]),
      .self_next_o (self_next_o[r]),
      .xsdll_next_o(xsdll_next_o[r])
    );
  end

  // ===========================================================================
  // DFI low power
  // ===========================================================================
  // Drain time before the request, in cycles: the last command through the
  // DFI pipeline, and the data of the last CAS on the DFI, plus a burst.
  logic [8:0] write_nck;
  logic [8:0] read_nck;
  logic [8:0] data_nck;
  logic [7:0] drain_d;
  logic [7:0] drain_q;

  always_comb begin
    write_nck = 9'(cfg_i.dfi.tphy_wrlat) + 9'(cfg_i.dfi.tphy_wrdata);
    read_nck  = 9'(cfg_i.dfi.trddata_en) + 9'(cfg_i.dfi.tphy_rdlat);
    data_nck  = ((write_nck > read_nck) ? write_nck : read_nck) + 9'(2 * BurstBeats);
    drain_d   = 8'(CmdDelay + 1) + 8'((data_nck + 9'(NumPhases - 1)) >> 2);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= '0;
    end else begin
      drain_q <= drain_d;
    end
  end

  vd_pwr_lp u_lp (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .ready_i    (ready_i),
    .lp_en_i    (cfg_i.pwr.lp_en),
    .lp_wakeup_i(cfg_i.pwr.lp_wakeup),
    .drain_i    (drain_q),
    .all_low_i  (&low_o),
    .want_i     (|want),
    .work_i     (|rank_pending_i),
    .upd_open_i (upd_open_i),
    .req_o      (lp_ctrl_req_o),
    .wakeup_o   (lp_ctrl_wakeup_o),
    .ack_i      (lp_ctrl_ack_i),
    .quiet_o    (quiet),
    .active_o   (lp_active_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  for (genvar r = 0; r < NumRanks; r++) begin : g_assert
    `VD_ASSERT(
        a_ack_is_maint,
        maint_ack[r] |-> pa_issue.valid && pa_issue.src == SrcMaint && pa_issue.rank == rank_t'(r),
        clk_i, rst_ni)
    // A request withdrawn in the two cycles before its decision may still be
    // acknowledged
    `VD_ASSERT(a_ref_ack_asked,
               maint_ack[r] && ref_own_o[r] || ref_drop_o[r] |-> $past(
                   ref_maint_i[r].valid
               ) || $past(
                   ref_maint_i[r].valid, 2
               ) || $past(
                   ref_maint_i[r].valid, 3
               ),
               clk_i, rst_ni)
    `VD_ASSERT(a_sys_ack_asked,
               sys_ack_o[r] |-> $past(
                   sys_maint_i[r].valid
               ) || $past(
                   sys_maint_i[r].valid, 2
               ) || $past(
                   sys_maint_i[r].valid, 3
               ),
               clk_i, rst_ni)
    `VD_ASSERT(a_no_command_in_lp, lp_ctrl_req_o |-> !maint_o[r].valid, clk_i, rst_ni)
  end

  `VD_ASSERT_ONEHOT0(a_maint_ack_onehot, maint_ack, clk_i, rst_ni)
  `VD_ASSERT(a_lp_when_ready, lp_ctrl_req_o |-> ready_i, clk_i, rst_ni)

  // ===========================================================================
  // Cover points
  // ===========================================================================
  `VD_COVER(c_pd_entry_rank0, maint_ack[0] && pa_issue.cmd == CmdPde, clk_i, rst_ni)
  `VD_COVER(c_pd_entry_rank1, maint_ack[1] && pa_issue.cmd == CmdPde, clk_i, rst_ni)
  `VD_COVER(c_pd_entry_rank2, maint_ack[2] && pa_issue.cmd == CmdPde, clk_i, rst_ni)
  `VD_COVER(c_pd_entry_rank3, maint_ack[3] && pa_issue.cmd == CmdPde, clk_i, rst_ni)
  `VD_COVER(c_pd_exit_rank0, maint_ack[0] && pa_issue.cmd == CmdPdx, clk_i, rst_ni)
  `VD_COVER(c_pd_exit_rank1, maint_ack[1] && pa_issue.cmd == CmdPdx, clk_i, rst_ni)
  `VD_COVER(c_pd_exit_rank2, maint_ack[2] && pa_issue.cmd == CmdPdx, clk_i, rst_ni)
  `VD_COVER(c_pd_exit_rank3, maint_ack[3] && pa_issue.cmd == CmdPdx, clk_i, rst_ni)
  `VD_COVER(c_pd_exit_for_cas, |(maint_ack & pending_q) && pa_issue.cmd == CmdPdx, clk_i, rst_ni)

endmodule
