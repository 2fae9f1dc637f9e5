// =============================================================================
// vd_dfi.sv : DFI 1:4 command, data and control groups
// =============================================================================

`include "vd_assert.svh"

module vd_dfi
  import vd_pkg::*;
  import vd_dfi_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    // Only the CAS latencies and the DFI timing are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input vd_reg_pkg::cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Decision of the previous cycle and write lines
    // Tags, sources, ids and acknowledges are for other consumers only
    /* verilator lint_off UNUSEDSIGNAL */
    input issued_t   issued_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input dfi_line_t wr_line_i,

    // Read lines to the data path
    output dfi_line_t rd_line_o,
    output logic      rd_sync_loss_o,
    output logic      rd_block_o,

    // Control groups
    input logic     dram_reset_n_i,
    input dfi_ctl_t ctl_i,

    // DFI
    output dfi_out_t dfi_o,
    // Status, update, PHY-master and low-power inputs belong to units not in
    // this build
    /* verilator lint_off UNUSEDSIGNAL */
    input  dfi_in_t  dfi_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ===========================================================================
  // Parameters
  // ===========================================================================
  // The issue register is the first stage. Schedules are filled from it in
  // the cycle after the decision and read in the cycle before the DFI cycle,
  // which needs three cycles of command delay.
  localparam int unsigned OutBase = CmdDelay - 3;
  localparam int unsigned OdtLength = 6;
  localparam int unsigned OdtRdMax = 15;
  localparam int unsigned OdtSpan = (NumPhases - 1 + OdtRdMax + OdtLength - 1) >> 2;
  localparam int unsigned OdtSlots = OutBase + OdtSpan + 1;

  typedef struct packed {
    logic   valid;
    cmd_e   cmd;
    phase_t phase;
    rank_t  rank;
    bg_t    bg;
    ba_t    ba;
    row_t   row;
    lcol_t  col;
  } stage_cmd_t;

  typedef logic [NumPhases-1:0][NumRanks-1:0] odt_slot_t;

  // ===========================================================================
  // Command pipeline
  // ===========================================================================
  localparam int unsigned PipeStages = CmdDelay - 2;

  stage_cmd_t cas_pipe_q[PipeStages];
  stage_cmd_t pa_pipe_q [PipeStages];
  stage_cmd_t cas_in;
  stage_cmd_t pa_in;

  assign cas_in = '{
          valid: issued_i.cas.valid,
          cmd: issued_i.cas.cmd,
          phase: issued_i.cas.phase,
          rank: issued_i.cas.rank,
          bg: issued_i.cas.bg,
          ba: issued_i.cas.ba,
          row: issued_i.cas.row,
          col: issued_i.cas.col
      };
  assign pa_in = '{
          valid: issued_i.pa.valid,
          cmd: issued_i.pa.cmd,
          phase: issued_i.pa.phase,
          rank: issued_i.pa.rank,
          bg: issued_i.pa.bg,
          ba: issued_i.pa.ba,
          row: issued_i.pa.row,
          col: issued_i.pa.col
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < PipeStages; s++) begin
        cas_pipe_q[s] <= '0;
        pa_pipe_q[s]  <= '0;
      end
    end else begin
      cas_pipe_q[0] <= cas_in;
      pa_pipe_q[0]  <= pa_in;
      for (int s = 1; s < PipeStages; s++) begin
        cas_pipe_q[s] <= cas_pipe_q[s-1];
        pa_pipe_q[s]  <= pa_pipe_q[s-1];
      end
    end
  end

  // ===========================================================================
  // Write and read data
  // ===========================================================================
  logic                      first_valid;
  cmd_e                      first_cmd;
  phase_t                    first_phase;
  rank_t                     first_rank;
  dfi_wr_t   [NumPhases-1:0] wr_group;
  dfi_rden_t [NumPhases-1:0] rden_group;

  assign first_valid = cas_in.valid;
  assign first_cmd   = cas_in.cmd;
  assign first_phase = cas_in.phase;
  assign first_rank  = cas_in.rank;

  vd_dfi_wr u_wr (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .tphy_wrlat_i (cfg_i.dfi.tphy_wrlat),
    .tphy_wrdata_i(cfg_i.dfi.tphy_wrdata),
    .wr_valid_i   (first_valid && first_cmd == CmdWr),
    .wr_phase_i   (first_phase),
    .wr_line_i    (wr_line_i),
    .wr_o         (wr_group)
  );

  vd_dfi_rd u_rd (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .trddata_en_i  (cfg_i.dfi.trddata_en),
    .tphy_rdlat_i  (cfg_i.dfi.tphy_rdlat),
    .rd_valid_i    (first_valid && first_cmd == CmdRd),
    .rd_phase_i    (first_phase),
    .dfi_rd_i      (dfi_i.rd),
    .rden_o        (rden_group),
    .rd_line_o     (rd_line_o),
    .rd_sync_loss_o(rd_sync_loss_o),
    .rd_block_o    (rd_block_o)
  );

  // ===========================================================================
  // ODT schedule
  // ===========================================================================
  // The ODT pins follow DDR4 ODTLon = ODTLoff = CWL - 2 with six nCK high
  // (ODTH8). A write raises the pins of odt_wr_map[rank] from its command
  // nCK, a read raises odt_rd_map[rank] from CL - CWL after its command, so
  // the termination covers preamble, burst and postamble in both cases.
  odt_slot_t                odt_q         [OdtSlots];
  odt_slot_t                odt_d         [OdtSlots];
  logic      [         7:0] odt_rd_offset;
  logic      [         5:0] odt_start;
  logic      [NumRanks-1:0] odt_ranks;
  logic      [        11:0] odt_window;
  logic                     odt_insert;

  assign odt_rd_offset = (cfg_i.timing.cl > cfg_i.timing.cwl) ?
                         cfg_i.timing.cl - cfg_i.timing.cwl : 8'd0;

  always_comb begin
    odt_insert = first_valid && (first_cmd == CmdWr || first_cmd == CmdRd);
    odt_ranks  = (first_cmd == CmdWr) ? cfg_i.dfi.odt_wr_map[first_rank] :
                                            cfg_i.dfi.odt_rd_map[first_rank];
    odt_start = 6'(first_phase);
    if (first_cmd == CmdRd) begin
      odt_start = 6'(first_phase) +
                  6'((odt_rd_offset > 8'(OdtRdMax)) ? 8'(OdtRdMax) : odt_rd_offset);
    end
    odt_window = 12'((1 << OdtLength) - 1) << odt_start[1:0];

    for (int i = 0; i < OdtSlots; i++) begin
      odt_d[i] = (i + 1 < OdtSlots) ? odt_q[i+1] : '0;
      for (int w = 0; w < 3; w++) begin
        if (odt_insert && (i == OutBase + int'(odt_start[5:2]) + w)) begin
          for (int q = 0; q < NumPhases; q++) begin
            if (odt_window[4*w+q]) begin
              odt_d[i][q] = odt_d[i][q] | odt_ranks;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < OdtSlots; i++) begin
        odt_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < OdtSlots; i++) begin
        odt_q[i] <= odt_d[i];
      end
    end
  end

  // ===========================================================================
  // Command encoding
  // ===========================================================================
  // Valid and phase are settled by the caller
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic dfi_cmd_t encode(stage_cmd_t c);
    /* verilator lint_on UNUSEDSIGNAL */
    dfi_cmd_t       pins;
    logic     [2:0] rcw;
    logic           chip_select;

    pins                = '0;
    pins.cs_n           = '1;
    pins.act_n          = 1'b1;
    pins.address[16:14] = 3'b111;
    rcw                 = 3'b111;
    chip_select         = 1'b1;

    unique case (c.cmd)
      CmdAct: begin
        pins.act_n   = 1'b0;
        pins.address = c.row;
      end
      CmdPre:         rcw = 3'b010;
      CmdPrea: begin
        rcw              = 3'b010;
        pins.address[10] = 1'b1;
      end
      CmdRd, CmdWr: begin
        rcw               = (c.cmd == CmdRd) ? 3'b101 : 3'b100;
        pins.address[12]  = 1'b1;
        pins.address[9:0] = {c.col, 3'b000};
      end
      CmdRef, CmdSre: rcw = 3'b001;
      CmdZqcs:        rcw = 3'b110;
      CmdZqcl: begin
        rcw              = 3'b110;
        pins.address[10] = 1'b1;
      end
      CmdMrs: begin
        rcw                = 3'b000;
        pins.address[13:0] = c.row[13:0];
      end
      default:        chip_select = 1'b0;
    endcase

    if (c.cmd != CmdAct) begin
      pins.address[16:14] = rcw;
    end
    {pins.ras_n, pins.cas_n, pins.we_n} = pins.address[16:14];

    if (chip_select && (c.cmd == CmdAct || c.cmd == CmdPre || c.cmd == CmdRd ||
                        c.cmd == CmdWr || c.cmd == CmdMrs)) begin
      pins.bg   = c.bg;
      pins.bank = c.ba;
    end
    if (chip_select) begin
      pins.cs_n[c.rank] = 1'b0;
    end
    return pins;
  endfunction

  // ===========================================================================
  // Command group and CKE
  // ===========================================================================
  stage_cmd_t                 cas_last;
  stage_cmd_t                 pa_last;
  logic       [ NumRanks-1:0] cke_q;
  logic       [ NumRanks-1:0] cke_d;
  dfi_cmd_t   [NumPhases-1:0] cmd_q;
  dfi_cmd_t   [NumPhases-1:0] cmd_d;
  logic                       reset_n_q;
  dfi_ctl_t                   ctl_q;

  assign cas_last = cas_pipe_q[PipeStages-1];
  assign pa_last  = pa_pipe_q[PipeStages-1];

  always_comb begin
    cke_d = cke_q;

    for (int q = 0; q < NumPhases; q++) begin
      if (pa_last.valid && pa_last.phase == phase_t'(q)) begin
        unique case (pa_last.cmd)
          CmdPdx, CmdSrx: cke_d[pa_last.rank] = 1'b1;
          CmdPde, CmdSre: cke_d[pa_last.rank] = 1'b0;
          default:        ;
        endcase
      end

      if (cas_last.valid && cas_last.phase == phase_t'(q)) begin
        cmd_d[q] = encode(cas_last);
      end else if (pa_last.valid && pa_last.phase == phase_t'(q)) begin
        cmd_d[q] = encode(pa_last);
      end else begin
        cmd_d[q] = encode('0);
      end
      cmd_d[q].cke = cke_d;
      cmd_d[q].odt = odt_q[0][q];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cke_q     <= '0;
      reset_n_q <= 1'b0;
      ctl_q     <= '0;
      for (int q = 0; q < NumPhases; q++) begin
        cmd_q[q] <= encode('0);
      end
    end else begin
      cke_q     <= cke_d;
      reset_n_q <= dram_reset_n_i;
      ctl_q     <= ctl_i;
      cmd_q     <= cmd_d;
    end
  end

  // ===========================================================================
  // DFI outputs
  // ===========================================================================
  assign dfi_o.cmd              = cmd_q;
  assign dfi_o.reset_n          = reset_n_q;
  assign dfi_o.wr               = wr_group;
  assign dfi_o.rden             = rden_group;
  assign dfi_o.init_start       = ctl_q.init_start;
  assign dfi_o.ctrlupd_req      = ctl_q.ctrlupd_req;
  assign dfi_o.phyupd_ack       = ctl_q.phyupd_ack;
  assign dfi_o.phymstr_ack      = ctl_q.phymstr_ack;
  assign dfi_o.lp_ctrl_req      = ctl_q.lp_ctrl_req;
  assign dfi_o.lp_ctrl_wakeup   = ctl_q.lp_ctrl_wakeup;
  assign dfi_o.dram_clk_disable = ctl_q.dram_clk_disable;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic [NumPhases-1:0] phase_used_cas;
  logic [NumPhases-1:0] phase_used_pa;

  always_comb begin
    phase_used_cas = '0;
    phase_used_pa  = '0;
    if (cas_last.valid) phase_used_cas[cas_last.phase] = 1'b1;
    if (pa_last.valid) phase_used_pa[pa_last.phase] = 1'b1;
  end

  `VD_ASSERT(a_one_cmd_per_phase, (phase_used_cas & phase_used_pa) == '0, clk_i, rst_ni)
  `VD_ASSERT(a_cas_is_cas, !cas_in.valid || cas_in.cmd == CmdRd || cas_in.cmd == CmdWr, clk_i,
             rst_ni)
  `VD_ASSERT(a_pa_not_cas, !pa_in.valid || !(pa_in.cmd == CmdRd || pa_in.cmd == CmdWr), clk_i,
             rst_ni)
  `VD_ASSERT(a_odt_offset_range,
             !odt_insert || first_cmd != CmdRd || odt_rd_offset <= 8'(OdtRdMax), clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_issue_known, {issued_i.cas.valid, issued_i.pa.valid}, clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_reset_known, dram_reset_n_i, clk_i, rst_ni)

  for (genvar q = 0; q < NumPhases; q++) begin : g_phase_check
    `VD_ASSERT_ONEHOT0(a_cs_onehot, ~cmd_q[q].cs_n, clk_i, rst_ni)
  end

endmodule
