// =============================================================================
// vd_ddrc.sv : DDR4 controller top level
// =============================================================================

`include "vd_assert.svh"

module vd_ddrc
  import vd_pkg::*;
  import vd_axi_pkg::axi_req_t;
  import vd_axi_pkg::axi_rsp_t;
  import vd_dfi_pkg::dfi_out_t;
  import vd_dfi_pkg::dfi_in_t;
(
    // Core clock domain
    input logic clk_i,
    input logic rst_ni,

    // AXI4 host ports
    input  axi_req_t [NumPorts-1:0] axi_req_i,
    output axi_rsp_t [NumPorts-1:0] axi_rsp_o,

    // APB4 register port
    input  logic        pclk_i,
    input  logic        presetn_i,
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [15:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,

    // DFI 1:4
    output dfi_out_t dfi_o,
    input  dfi_in_t  dfi_i,

    // Interrupt and latency trace
    output logic                irq_o,
    output logic [NumPorts-1:0] trace_hard_start_o
);

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic rst_core_n;

  vd_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_core_n)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================
  vd_reg_pkg::cfg_t                                           cfg;
  logic                                                       ports_stop;
  logic                                                       drained;
  maint_req_t       [                           NumRanks-1:0] csr_maint;
  logic             [                           NumRanks-1:0] csr_hold;
  logic             [                           NumRanks-1:0] csr_hold_next;
  logic             [                           NumRanks-1:0] csr_ack;
  logic                                                       dram_reset_n;
  logic                                                       csr_reset_n;
  logic                                                       dram_ready;
  logic                                                       init_start;
  logic                                                       init_busy;
  logic                                                       init_done;
  logic             [                           NumRanks-1:0] init_cke_up;
  logic             [                           NumRanks-1:0] rank_down;
  logic             [$clog2(2 * vd_reg_pkg::InitEntries)-1:0] init_rd_addr;
  logic             [                                   31:0] init_rd_data;
  decerr_log_t      [                           NumPorts-1:0] decerr_log;
  ecc_log_t                                                   ecc_log;
  logic                                                       rd_sync_loss;
  lat_event_t                                                 lat_event;
  issue_t                                                     cas_count;
  issued_t          [                     NumIssueCopies-1:0] issued;

  vd_csr u_csr (
    .pclk_i        (pclk_i),
    .presetn_i     (presetn_i),
    .psel_i        (psel_i),
    .penable_i     (penable_i),
    .pwrite_i      (pwrite_i),
    .paddr_i       (paddr_i),
    .pwdata_i      (pwdata_i),
    .pstrb_i       (pstrb_i),
    .pprot_i       (pprot_i),
    .pready_o      (pready_o),
    .prdata_o      (prdata_o),
    .pslverr_o     (pslverr_o),
    .clk_i         (clk_i),
    .rst_ni        (rst_core_n),
    .cfg_o         (cfg),
    .stop_o        (ports_stop),
    .drained_i     (drained),
    .maint_o       (csr_maint),
    .maint_ack_i   (csr_ack),
    .hold_o        (csr_hold),
    .hold_next_o   (csr_hold_next),
    .dram_reset_n_o(csr_reset_n),
    .dram_ready_o  (dram_ready),
    .init_start_o  (init_start),
    .init_busy_i   (init_busy),
    .init_done_i   (init_done),
    .init_cke_up_i (init_cke_up),
    .rank_down_o   (rank_down),
    .init_rd_addr_i(init_rd_addr),
    .init_rd_data_o(init_rd_data),
    .decerr_i      (decerr_log),
    .ecc_i         (ecc_log),
    .rd_sync_loss_i(rd_sync_loss),
    .lat_i         (lat_event),
    .cas_issue_i   (cas_count),
    .irq_o         (irq_o)
  );

  // ===========================================================================
  // Host ports and address maps
  // ===========================================================================
  line_req_t  [NumPorts-1:0] line;
  logic       [NumPorts-1:0] line_valid;
  logic       [NumPorts-1:0] line_ready;
  line_rej_t  [NumPorts-1:0] line_rej;
  logic       [NumPorts-1:0] port_idle;
  dram_req_t  [NumPorts-1:0] dram_req;
  logic       [NumPorts-1:0] dram_req_valid;
  logic       [NumPorts-1:0] dram_req_ready;
  logic       [NumPorts-1:0] hard_req_valid;
  logic       [NumPorts-1:0] hard_req_ready;
  logic       [NumPorts-1:0] soft_req_valid;
  logic       [NumPorts-1:0] soft_req_ready;
  wbuf_rd_t                  wbuf_rd;
  wbuf_data_t [NumPorts-1:0] wbuf_data;
  rd_fill_t                  rd_fill;
  wr_cpl_t    [         1:0] wr_cpl;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    vd_axi_port #(
      .PortId(p)
    ) u_axi_port (
      .clk_i       (clk_i),
      .rst_ni      (rst_core_n),
      .axi_req_i   (axi_req_i[p]),
      .axi_rsp_o   (axi_rsp_o[p]),
      .enable_i    (cfg.port[p].enable),
      .stop_i      (ports_stop),
      .idle_o      (port_idle[p]),
      .line_o      (line[p]),
      .line_valid_o(line_valid[p]),
      .line_ready_i(line_ready[p]),
      .line_rej_i  (line_rej[p]),
      .wbuf_rd_i   (wbuf_rd),
      .wbuf_data_o (wbuf_data[p]),
      .rd_fill_i   (rd_fill),
      .wr_cpl_i    (wr_cpl)
    );

    vd_map #(
      .PortId(p)
    ) u_map (
      .clk_i       (clk_i),
      .rst_ni      (rst_core_n),
      .cfg_i       (cfg),
      .line_i      (line[p]),
      .line_valid_i(line_valid[p]),
      .line_ready_o(line_ready[p]),
      .req_o       (dram_req[p]),
      .req_valid_o (dram_req_valid[p]),
      .req_ready_i (dram_req_ready[p]),
      .rej_o       (line_rej[p]),
      .decerr_o    (decerr_log[p])
    );

    // Hard ports feed the hard front end, soft ports the soft scheduler
    assign hard_req_valid[p] = dram_req_valid[p] && cfg.port[p].hard;
    assign soft_req_valid[p] = dram_req_valid[p] && !cfg.port[p].hard;
    assign dram_req_ready[p] = cfg.port[p].hard ? hard_req_ready[p] : soft_req_ready[p];
  end

  // ===========================================================================
  // Hard front end
  // ===========================================================================
  // The heads as the requestors see them are read only by the cover bind
  /* verilator lint_off UNUSEDSIGNAL */
  cand_t     [NumPorts-1:0] hard_head;
  /* verilator lint_on UNUSEDSIGNAL */
  cand_t     [NumPorts-1:0] hard_head_early;
  rmw_done_t                rmw_done;
  logic      [NumPorts-1:0] hard_busy;

  vd_hcmd u_hcmd (
    .clk_i       (clk_i),
    .rst_ni      (rst_core_n),
    .cfg_i       (cfg),
    .req_i       (dram_req),
    .req_valid_i (hard_req_valid),
    .req_ready_o (hard_req_ready),
    .head_o      (hard_head),
    .head_early_o(hard_head_early),
    .issued_i    (issued[CopyHcmd]),
    .rmw_done_i  (rmw_done),
    .lat_o       (lat_event),
    .start_o     (trace_hard_start_o),
    .busy_o      (hard_busy)
  );

  // ===========================================================================
  // Soft scheduler
  // ===========================================================================
  cand_t [NumRanks-1:0][1:0] pool_cas;
  cand_t [NumRanks-1:0][1:0] pool_pa;
  logic  [NumRanks-1:0]      soft_busy;

  vd_soft u_soft (
    .clk_i        (clk_i),
    .rst_ni       (rst_core_n),
    .cfg_i        (cfg),
    .req_i        (dram_req),
    .req_valid_i  (soft_req_valid),
    .req_ready_o  (soft_req_ready),
    .soft_cas_o   (pool_cas),
    .soft_pa_o    (pool_pa),
    .issued_i     (issued[CopySoft]),
    .pool_issued_i(issued[CopyPool]),
    .rmw_done_i   (rmw_done),
    .busy_o       (soft_busy)
  );

  // Soft lines waiting at a map, by rank
  logic [NumRanks-1:0] soft_waiting;

  always_comb begin
    soft_waiting = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (soft_req_valid[p]) soft_waiting[dram_req[p].rank] = 1'b1;
    end
  end

  // ===========================================================================
  // Scrub and soft candidates
  // ===========================================================================
  // A rank in its scrub phase takes the scrubber's candidates at index 0,
  // whatever its role, and offers nothing at index 1.
  logic  [NumRanks-1:0]      scrub_mode;
  cand_t                     scrub_cas;
  cand_t                     scrub_pa;
  cand_t [NumRanks-1:0][1:0] soft_cas;
  cand_t [NumRanks-1:0][1:0] soft_pa;
  logic  [NumRanks-1:0]      scrub_start;
  logic  [NumRanks-1:0]      scrub_stop;
  logic  [NumRanks-1:0]      scrub_busy;

  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      if (scrub_mode[r]) begin
        soft_cas[r][0] = scrub_cas;
        soft_pa[r][0]  = scrub_pa;
        soft_cas[r][1] = '0;
        soft_pa[r][1]  = '0;
      end else begin
        soft_cas[r] = pool_cas[r];
        soft_pa[r]  = pool_pa[r];
      end
    end
  end

  // ===========================================================================
  // Arbiter and timing state
  // ===========================================================================
  logic                      rd_block;

  // ===========================================================================
  // Init player
  // ===========================================================================
  maint_req_t [NumRanks-1:0] init_maint;
  logic       [NumRanks-1:0] init_hold;
  logic       [NumRanks-1:0] init_ack;
  logic                      init_reset_n;
  logic                      init_dfi_start;
  logic                      init_phymstr_ack;

  vd_init u_init (
    .clk_i         (clk_i),
    .rst_ni        (rst_core_n),
    .start_i       (init_start),
    .used_i        (vd_reg_pkg::ranks_in_use(cfg)),
    .busy_o        (init_busy),
    .done_o        (init_done),
    .cke_up_o      (init_cke_up),
    .table_addr_o  (init_rd_addr),
    .table_data_i  (init_rd_data),
    .maint_o       (init_maint),
    .maint_ack_i   (init_ack),
    .hold_o        (init_hold),
    .dram_reset_n_o(init_reset_n),
    .dfi_i         (dfi_i),
    .init_start_o  (init_dfi_start),
    .phymstr_ack_o (init_phymstr_ack)
  );

  // Only one of skip-init and the player runs, and a commit PREA waits for
  // either, so the register file and the player never ask together. The
  // requests drop in the cycle of their acknowledge, so the acknowledge goes
  // by the player's busy flag.
  maint_req_t [NumRanks-1:0] sys_maint;
  logic       [NumRanks-1:0] sys_hold;
  logic       [NumRanks-1:0] sys_ack;

  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      sys_maint[r] = init_maint[r].valid ? init_maint[r] : csr_maint[r];
      init_ack[r]  = sys_ack[r] && init_busy;
      csr_ack[r]   = sys_ack[r] && !init_busy;
    end
  end

  assign sys_hold     = init_hold | csr_hold;
  assign dram_reset_n = csr_reset_n || init_reset_n;

  // ===========================================================================
  // Refresh and update slots
  // ===========================================================================
  // Refresh and the update slot start once the DRAM is initialised
  vd_reg_pkg::cfg_t                ref_cfg;
  maint_req_t       [NumRanks-1:0] ref_maint;
  logic             [NumRanks-1:0] ref_hold;
  logic             [NumRanks-1:0] ref_ack_own;
  logic             [NumRanks-1:0] ref_ack_drop;
  logic             [  NumRanks:0] ref_slot;
  logic                            ref_idle;
  logic                            ref_ctrlupd_req;
  logic                            ref_phyupd_ack;
  logic                            ref_phymstr_ack;
  logic                            ref_self_block;
  logic             [NumRanks-1:0] ref_hold_next;
  logic             [NumRanks-1:0] ref_hold_soon;
  logic             [NumRanks-1:0] ref_scrub_hold;
  logic             [NumRanks-1:0] rank_self;
  logic             [NumRanks-1:0] rank_xsdll;
  logic             [NumRanks-1:0] rank_self_next;
  logic             [NumRanks-1:0] rank_xsdll_next;
  logic                            lp_active;

  always_comb begin
    ref_cfg = cfg;
    if (!dram_ready) begin
      ref_cfg.refresh.ref_en   = 1'b0;
      ref_cfg.refresh.upd_slot = '0;
    end
  end

  vd_ref u_ref (
    .clk_i        (clk_i),
    .rst_ni       (rst_core_n),
    .cfg_i        (ref_cfg),
    .maint_o      (ref_maint),
    .issued_i     (issued[CopyRef]),
    .ack_own_i    (ref_ack_own),
    .ack_drop_i   (ref_ack_drop),
    .hold_o       (ref_hold),
    .hold_next_o  (ref_hold_next),
    .hold_soon_o  (ref_hold_soon),
    .soft_busy_i  (soft_busy),
    .self_i       (rank_self),
    .xsdll_i      (rank_xsdll),
    .self_next_i  (rank_self_next),
    .xsdll_next_i (rank_xsdll_next),
    .lp_active_i  (lp_active),
    .rank_down_i  (rank_down),
    .scrub_start_o(scrub_start),
    .scrub_stop_o (scrub_stop),
    .scrub_hold_o (ref_scrub_hold),
    .scrub_busy_i (scrub_busy),
    .dfi_i        (dfi_i),
    .ctrlupd_req_o(ref_ctrlupd_req),
    .phyupd_ack_o (ref_phyupd_ack),
    .phymstr_ack_o(ref_phymstr_ack),
    .self_block_o (ref_self_block),
    .slot_o       (ref_slot),
    .idle_o       (ref_idle)
  );

  // ===========================================================================
  // Power
  // ===========================================================================
  maint_req_t [NumRanks-1:0] pwr_maint;
  logic       [NumRanks-1:0] pwr_hold;
  logic       [NumRanks-1:0] rank_pending;
  // Power state for observation only, nothing in the core acts on it
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [NumRanks-1:0] rank_low;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      lp_req;
  logic       [         3:0] lp_wakeup;

  // Work of a rank: a line at a port's map, a request in the hard front end
  // or an entry in the pool
  always_comb begin
    rank_pending = soft_busy | soft_waiting;
    for (int p = 0; p < NumPorts; p++) begin
      if (cfg.port[p].enable && cfg.port[p].hard && (hard_busy[p] || hard_req_valid[p])) begin
        rank_pending[cfg.port[p].rank] = 1'b1;
      end
    end
  end

  vd_pwr u_pwr (
    .clk_i           (clk_i),
    .rst_ni          (rst_core_n),
    .cfg_i           (cfg),
    .ready_i         (dram_ready),
    .ref_maint_i     (ref_maint),
    .ref_hold_i      (ref_hold),
    .ref_own_o       (ref_ack_own),
    .ref_drop_o      (ref_ack_drop),
    .upd_open_i      (ref_slot[NumRanks]),
    .hold_next_i     (ref_hold_next | ref_hold_soon | csr_hold_next),
    .scrub_i         (ref_scrub_hold | scrub_start | scrub_busy),
    .self_block_i    (ref_self_block),
    .sys_maint_i     (sys_maint),
    .sys_hold_i      (sys_hold),
    .sys_ack_o       (sys_ack),
    .maint_o         (pwr_maint),
    .hold_o          (pwr_hold),
    .issued_i        (issued[CopyPwr]),
    .rank_pending_i  (rank_pending),
    .lp_ctrl_req_o   (lp_req),
    .lp_ctrl_wakeup_o(lp_wakeup),
    .lp_ctrl_ack_i   (dfi_i.lp_ctrl_ack),
    .lp_active_o     (lp_active),
    .low_o           (rank_low),
    .self_o          (rank_self),
    .xsdll_o         (rank_xsdll),
    .self_next_o     (rank_self_next),
    .xsdll_next_o    (rank_xsdll_next)
  );

  vd_arb u_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_core_n),
    .cfg_i      (cfg),
    .hard_i     (hard_head_early),
    .soft_cas_i (soft_cas),
    .soft_pa_i  (soft_pa),
    .maint_i    (pwr_maint),
    .hold_i     (pwr_hold),
    .scrub_i    (scrub_mode),
    .rd_block_i (rd_block),
    .cas_count_o(cas_count),
    .issued_o   (issued)
  );

  // ===========================================================================
  // Data path
  // ===========================================================================
  vd_pkg::dfi_line_t wr_line;
  vd_pkg::dfi_line_t rd_line;
  logic              dp_idle;

  vd_dp u_dp (
    .clk_i         (clk_i),
    .rst_ni        (rst_core_n),
    .cfg_i         (cfg),
    .issued_i      (issued[CopyDp]),
    .scrub_start_i (scrub_start),
    .scrub_stop_i  (scrub_stop),
    .scrub_busy_o  (scrub_busy),
    .scrub_mode_o  (scrub_mode),
    .scrub_cas_o   (scrub_cas),
    .scrub_pa_o    (scrub_pa),
    .wbuf_rd_o     (wbuf_rd),
    .wbuf_data_i   (wbuf_data),
    .wr_line_o     (wr_line),
    .rd_line_i     (rd_line),
    .rd_sync_loss_i(rd_sync_loss),
    .rd_fill_o     (rd_fill),
    .wr_cpl_o      (wr_cpl),
    .rmw_done_o    (rmw_done),
    .ecc_log_o     (ecc_log),
    .idle_o        (dp_idle)
  );

  // ===========================================================================
  // DFI
  // ===========================================================================
  vd_dfi_pkg::dfi_ctl_t dfi_ctl;

  assign dfi_ctl = '{
          init_start: init_dfi_start,
          ctrlupd_req: ref_ctrlupd_req,
          phyupd_ack: ref_phyupd_ack,
          phymstr_ack: ref_phymstr_ack || init_phymstr_ack,
          lp_ctrl_req: lp_req,
          lp_ctrl_wakeup: lp_wakeup,
          dram_clk_disable: 1'b0
      };

  vd_dfi u_dfi (
    .clk_i         (clk_i),
    .rst_ni        (rst_core_n),
    .cfg_i         (cfg),
    .issued_i      (issued[CopyDfi]),
    .wr_line_i     (wr_line),
    .rd_line_o     (rd_line),
    .rd_sync_loss_o(rd_sync_loss),
    .rd_block_o    (rd_block),
    .dram_reset_n_i(dram_reset_n),
    .ctl_i         (dfi_ctl),
    .dfi_o         (dfi_o),
    .dfi_i         (dfi_i)
  );

  // ===========================================================================
  // Quiesce
  // ===========================================================================
  assign drained = (&port_idle) && !(|hard_busy) && !(|soft_busy) && dp_idle && ref_idle;

  `VD_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_core_n)
  `VD_ASSERT(
      a_hard_cas_on_hard_rank,
      !(issued[CopyHcmd].cas.valid && issued[CopyHcmd].cas.src == SrcHard) || cfg.rank_hard[issued[CopyHcmd].cas.rank],
      clk_i, rst_core_n)

endmodule
