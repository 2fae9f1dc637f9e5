// =============================================================================
// tb_vd_csr.sv : gate-level reset check of the register file
// =============================================================================

`timescale 1ns / 1ps

module tb_vd_csr;
  import vd_pkg::*;
  import vd_reg_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned RunCycles = 64;

  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;

  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  cfg_t cfg;
  logic stop;
  maint_req_t [NumRanks-1:0] maint;
  logic [NumRanks-1:0] hold;
  logic dram_reset_n;
  logic dram_ready;
  logic init_start;
  logic [31:0] init_rd_data;
  logic irq;

  // Netlist from synthesis, every register starting at X
  vd_csr u_dut (
      .pclk_i        (pclk),
      .presetn_i     (rst_n),
      .psel_i        (1'b0),
      .penable_i     (1'b0),
      .pwrite_i      (1'b0),
      .paddr_i       ('0),
      .pwdata_i      ('0),
      .pstrb_i       ('0),
      .pprot_i       ('0),
      .pready_o      (pready),
      .prdata_o      (prdata),
      .pslverr_o     (pslverr),
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_o         (cfg),
      .stop_o        (stop),
      .drained_i     (1'b0),
      .maint_o       (maint),
      .maint_ack_i   ('0),
      .hold_o        (hold),
      .dram_reset_n_o(dram_reset_n),
      .dram_ready_o  (dram_ready),
      .init_start_o  (init_start),
      .init_busy_i   (1'b0),
      .init_done_i   (1'b0),
      .init_rd_addr_i('0),
      .init_rd_data_o(init_rd_data),
      .decerr_i      ('0),
      .ecc_i         ('0),
      .rd_sync_loss_i(1'b0),
      .lat_i         ('0),
      .cas_issue_i   ('0),
      .irq_o         (irq)
  );

  always #1.25 clk = ~clk;
  always #5 pclk = ~pclk;

  // ---------------------------------------------------------------------------
  // Control outputs: the whole active configuration and every request
  // ---------------------------------------------------------------------------
  task automatic check_controls(input int unsigned cycle);
    logic [NumRanks-1:0] maint_valid;
    for (int rank = 0; rank < NumRanks; rank++) begin
      maint_valid[rank] = maint[rank].valid;
    end
    if ($isunknown(
            {
              pready,
              pslverr,
              cfg,
              stop,
              maint_valid,
              hold,
              dram_reset_n,
              dram_ready,
              init_start,
              irq
            }
        )) begin
      errors++;
      $error("cycle %0d: unknown control output: pready %b stop %b maint %b hold %b irq %b", cycle,
             pready, stop, maint_valid, hold, irq);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset both domains, then idle inputs
  // ---------------------------------------------------------------------------
  initial begin
    repeat (ResetCycles) @(posedge pclk);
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
