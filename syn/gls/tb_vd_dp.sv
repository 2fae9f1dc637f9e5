// =============================================================================
// tb_vd_dp.sv : gate-level reset check of the data path
// =============================================================================

`timescale 1ns / 1ps

module tb_vd_dp;
  import vd_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned RunCycles = 64;

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  int unsigned                     errors = 0;

  vd_reg_pkg::cfg_t                cfg = '0;
  issue_t                          cas_issue = '0;
  wbuf_rd_t                        wbuf_rd;
  wbuf_data_t       [NumPorts-1:0] wbuf_data = '0;
  dfi_line_t                       wr_line;
  dfi_line_t                       rd_line = '0;
  rd_fill_t                        rd_fill;
  wr_cpl_t          [         1:0] wr_cpl;
  rmw_done_t                       rmw_done;
  ecc_log_t                        ecc_log;
  logic                            idle;

  // Netlist from synthesis, every register starting at X
  vd_dp u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .cas_issue_i   (cas_issue),
      .wbuf_rd_o     (wbuf_rd),
      .wbuf_data_i   (wbuf_data),
      .wr_line_o     (wr_line),
      .rd_line_i     (rd_line),
      .rd_sync_loss_i(1'b0),
      .rd_fill_o     (rd_fill),
      .wr_cpl_o      (wr_cpl),
      .rmw_done_o    (rmw_done),
      .ecc_log_o     (ecc_log),
      .idle_o        (idle)
  );

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  task automatic check_controls(input int unsigned cycle);
    logic [6:0] valid;
    valid = {
      wbuf_rd.valid,
      wr_line.valid,
      rd_fill.valid,
      wr_cpl[1].valid,
      wr_cpl[0].valid,
      rmw_done.valid,
      ecc_log.valid
    };
    if ($isunknown({valid, idle})) begin
      errors++;
      $error("cycle %0d: unknown control output: wbuf wr fill cpl1 cpl0 rmw ecc %b idle %b", cycle,
             valid, idle);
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
