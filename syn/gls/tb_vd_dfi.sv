// =============================================================================
// tb_vd_dfi.sv : gate-level reset check of the DFI interface
// =============================================================================

`timescale 1ns / 1ps

module tb_vd_dfi;
  import vd_pkg::*;
  import vd_dfi_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned RunCycles = 64;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  int unsigned      errors = 0;

  vd_reg_pkg::cfg_t cfg = '0;
  issue_t           cas_issue = '0;
  issue_t           pa_issue = '0;
  dfi_line_t        wr_line = '0;
  dfi_line_t        rd_line;
  logic             rd_sync_loss;
  logic             rd_block;
  dfi_ctl_t         ctl = '0;
  dfi_out_t         dfi_out;
  dfi_in_t          dfi_in = '0;

  // Netlist from synthesis, every register starting at X
  vd_dfi u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .cas_issue_i   (cas_issue),
      .pa_issue_i    (pa_issue),
      .wr_line_i     (wr_line),
      .rd_line_o     (rd_line),
      .rd_sync_loss_o(rd_sync_loss),
      .rd_block_o    (rd_block),
      .dram_reset_n_i(1'b0),
      .ctl_i         (ctl),
      .dfi_o         (dfi_out),
      .dfi_i         (dfi_in)
  );

  // ---------------------------------------------------------------------------
  // Control outputs: command strobes, chip selects, CKE, ODT and enables
  // ---------------------------------------------------------------------------
  task automatic check_controls(input int unsigned cycle);
    logic unknown;
    unknown = $isunknown(
        {
          rd_line.valid,
          rd_sync_loss,
          rd_block,
          dfi_out.reset_n,
          dfi_out.init_start,
          dfi_out.ctrlupd_req,
          dfi_out.phyupd_ack,
          dfi_out.phymstr_ack,
          dfi_out.lp_ctrl_req,
          dfi_out.dram_clk_disable
        }
    );
    for (int phase = 0; phase < NumPhases; phase++) begin
      unknown |= $isunknown(
          {
            dfi_out.cmd[phase].act_n,
            dfi_out.cmd[phase].ras_n,
            dfi_out.cmd[phase].cas_n,
            dfi_out.cmd[phase].we_n,
            dfi_out.cmd[phase].cs_n,
            dfi_out.cmd[phase].cke,
            dfi_out.cmd[phase].odt,
            dfi_out.wr[phase].wrdata_en,
            dfi_out.rden[phase].rddata_en
          }
      );
    end
    if (unknown) begin
      errors++;
      $error("cycle %0d: unknown control output on the DFI or read side", cycle);
    end
  endtask

  always #1.25 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reset, then idle inputs
  // ---------------------------------------------------------------------------
  initial begin
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    check_controls(0);
    rst_n = 1'b1;

    for (int unsigned cycle = 1; cycle <= RunCycles; cycle++) begin
      @(negedge clk);
      check_controls(cycle);
    end

    if (errors != 0) begin
      $display("TEST FAILED");
      $fatal(1, "%0d cycles with unknown control outputs", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
