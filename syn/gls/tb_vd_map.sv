// =============================================================================
// tb_vd_map.sv : gate-level reset check of one address map
// =============================================================================

`timescale 1ns / 1ps

module tb_vd_map;
  import vd_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned RunCycles = 64;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  int unsigned      errors = 0;

  vd_reg_pkg::cfg_t cfg = '0;
  line_req_t        line = '0;
  logic             line_ready;
  dram_req_t        req;
  logic             req_valid;
  line_rej_t        rej;
  decerr_log_t      decerr;

  // Netlist from synthesis, every register starting at X
  vd_map u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .line_i      (line),
      .line_valid_i(1'b0),
      .line_ready_o(line_ready),
      .req_o       (req),
      .req_valid_o (req_valid),
      .req_ready_i (1'b0),
      .rej_o       (rej),
      .decerr_o    (decerr)
  );

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  task automatic check_controls(input int unsigned cycle);
    if ($isunknown({line_ready, req_valid, rej.valid, decerr.valid})) begin
      errors++;
      $error("cycle %0d: unknown control output: ready %b req %b rej %b decerr %b", cycle,
             line_ready, req_valid, rej.valid, decerr.valid);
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
