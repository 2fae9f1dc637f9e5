// =============================================================================
// vd_dp.sv : data path, SECDED, RMW and patrol scrub
// =============================================================================

`include "vd_assert.svh"

module vd_dp
  import vd_pkg::*;
  import vd_dp_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // The ECC enable, tRCD and the scrub count are read here
    input vd_reg_pkg::cfg_t cfg_i,
    // Decision of the previous cycle, whose PRE and ACT only the scrubber
    // reads
    input issued_t          issued_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Refresh slot and scrub candidates
    /* verilator lint_off UNUSEDSIGNAL */
    // Not read in the build without the scrubber
    input  logic  [NumRanks-1:0] scrub_start_i,
    input  logic  [NumRanks-1:0] scrub_stop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic  [NumRanks-1:0] scrub_busy_o,
    output logic  [NumRanks-1:0] scrub_mode_o,
    output cand_t                scrub_cas_o,
    output cand_t                scrub_pa_o,

    // Port write buffers
    output wbuf_rd_t                  wbuf_rd_o,
    input  wbuf_data_t [NumPorts-1:0] wbuf_data_i,

    // DFI lines
    output dfi_line_t wr_line_o,
    input  dfi_line_t rd_line_i,
    input  logic      rd_sync_loss_i,

    // Completions and events
    output rd_fill_t        rd_fill_o,
    output wr_cpl_t   [1:0] wr_cpl_o,
    output rmw_done_t       rmw_done_o,
    output ecc_log_t        ecc_log_o,
    output logic            idle_o
);

  // Reads in flight are at most 1 + CmdDelay + ceil((3 + trddata_en +
  // tphy_rdlat + 4) / 4) plus the DFI line delay, 56 with every field at its
  // largest value and a two-cycle DFI delay, so 64 entries leave a margin.
  localparam int unsigned RtnDepth = 64;

  // ===========================================================================
  // Issue register
  // ===========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  // Phase, source and id are not read here
  issue_t     cas;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       wr_issued;
  logic       rd_issued;
  rtn_entry_t entry;
  logic       ecc_on;

  assign cas = issued_i.cas;
  assign wr_issued = cas.valid && cas.cmd == CmdWr;
  assign rd_issued = cas.valid && cas.cmd == CmdRd;
  assign ecc_on = EccEnable && cfg_i.ecc.ecc_en;
  assign entry = '{
          tag: cas.tag,
          rank: cas.rank,
          bg: cas.bg,
          ba: cas.ba,
          row: cas.row,
          col: cas.col
      };

  // ===========================================================================
  // RMW store
  // ===========================================================================
  logic                     rmw_wr_en;
  rmw_idx_t                 rmw_wr_idx;
  logic     [LineWidth-1:0] rmw_wr_line;
  logic                     rmw_rd_en;
  rmw_idx_t                 rmw_rd_idx;
  logic     [LineWidth-1:0] rmw_rd_line;

  vd_dp_rmw u_rmw (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .wr_en_i  (rmw_wr_en),
    .wr_idx_i (rmw_wr_idx),
    .wr_line_i(rmw_wr_line),
    .rd_en_i  (rmw_rd_en),
    .rd_idx_i (rmw_rd_idx),
    .rd_line_o(rmw_rd_line)
  );

  // ===========================================================================
  // Write path
  // ===========================================================================
  logic                 wr_idle;
  logic [LineWidth-1:0] scrub_line;

  vd_dp_wr u_wr (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .ecc_on_i    (ecc_on),
    .wr_i        (wr_issued),
    .tag_i       (cas.tag),
    .wbuf_rd_o   (wbuf_rd_o),
    .wbuf_data_i (wbuf_data_i),
    .wr_cpl_o    (wr_cpl_o[0]),
    .rmw_rd_en_o (rmw_rd_en),
    .rmw_rd_idx_o(rmw_rd_idx),
    .rmw_line_i  (rmw_rd_line),
    .scrub_line_i(scrub_line),
    .wr_line_o   (wr_line_o),
    .idle_o      (wr_idle)
  );

  // ===========================================================================
  // Read path
  // ===========================================================================
  logic                          rd_idle;
  logic                          rtn_idle;
  logic                          scrub_idle;
  /* verilator lint_off UNUSEDSIGNAL */
  // Taken by the scrubber only, which BUILD=min leaves out
  scrub_result_t                 scrub_result;
  logic          [LineWidth-1:0] scrub_fixed;
  /* verilator lint_on UNUSEDSIGNAL */

  vd_dp_rd #(
    .RtnDepth(RtnDepth)
  ) u_rd (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ecc_on_i      (ecc_on),
    .rd_i          (rd_issued),
    .entry_i       (entry),
    .rd_line_i     (rd_line_i),
    .rd_sync_loss_i(rd_sync_loss_i),
    .rd_fill_o     (rd_fill_o),
    .wr_cpl_o      (wr_cpl_o[1]),
    .rmw_done_o    (rmw_done_o),
    .ecc_log_o     (ecc_log_o),
    .scrub_o       (scrub_result),
    .scrub_line_o  (scrub_fixed),
    .rmw_wr_en_o   (rmw_wr_en),
    .rmw_wr_idx_o  (rmw_wr_idx),
    .rmw_wr_line_o (rmw_wr_line),
    .idle_o        (rtn_idle)
  );

  // ===========================================================================
  // Patrol scrubber
  // ===========================================================================
  if (ScrubEnable) begin : g_scrub
    vd_dp_scrub u_scrub (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .cfg_i   (cfg_i),
      .issued_i(issued_i),
      .start_i (scrub_start_i),
      .stop_i  (scrub_stop_i),
      .busy_o  (scrub_busy_o),
      .mode_o  (scrub_mode_o),
      .cas_o   (scrub_cas_o),
      .pa_o    (scrub_pa_o),
      .result_i(scrub_result),
      .line_i  (scrub_fixed),
      .line_o  (scrub_line),
      .idle_o  (scrub_idle)
    );
  end else begin : g_no_scrub
    assign scrub_busy_o = '0;
    assign scrub_mode_o = '0;
    assign scrub_cas_o  = '0;
    assign scrub_pa_o   = '0;
    assign scrub_line   = '0;
    assign scrub_idle   = 1'b1;
  end

  // A scrub line in progress keeps the read side busy
  assign rd_idle = rtn_idle && scrub_idle;

  assign idle_o  = !wr_issued && !rd_issued && wr_idle && rd_idle;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `VD_ASSERT_KNOWN(a_cas_valid_known, cas.valid, clk_i, rst_ni)
  `VD_ASSERT(a_cas_tag_known, !(wr_issued || rd_issued) || !$isunknown(cas.tag), clk_i, rst_ni)
  `VD_ASSERT(a_scrub_not_rmw, !(wr_issued || rd_issued) || !(cas.tag.scrub && cas.tag.rmw), clk_i,
             rst_ni)
  `VD_ASSERT(a_scrub_built, !(wr_issued || rd_issued) || !cas.tag.scrub || ScrubEnable, clk_i,
             rst_ni)
  `VD_ASSERT(a_wr_cpl_per_write,
             wr_issued && !cas.tag.scrub |-> wr_cpl_o[0].valid && wbuf_rd_o.valid, clk_i, rst_ni)
  `VD_ASSERT(a_wr_cpl_has_write, wr_cpl_o[0].valid |-> wr_issued, clk_i, rst_ni)
  `VD_ASSERT(a_wr_line_delay, wr_issued |-> ##(WrLineDelay-1) wr_line_o.valid, clk_i, rst_ni)
  `VD_ASSERT(a_wr_line_has_write, wr_line_o.valid |-> $past(wr_issued, WrLineDelay - 1), clk_i,
             rst_ni)

`ifndef VD_NO_ASSERT
  // An RMW write must find its old line stored and not yet merged
  logic [NumRmw-1:0] rmw_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_ready_q <= '0;
    end else begin
      if (rmw_rd_en) begin
        rmw_ready_q[rmw_rd_idx] <= 1'b0;
      end
      if (rmw_wr_en) begin
        rmw_ready_q[rmw_wr_idx] <= 1'b1;
      end
    end
  end

  `VD_ASSERT(a_rmw_write_after_store, !rmw_rd_en || rmw_ready_q[rmw_rd_idx], clk_i, rst_ni)
`endif

endmodule
