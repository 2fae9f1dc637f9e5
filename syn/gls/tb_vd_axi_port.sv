// =============================================================================
// tb_vd_axi_port.sv : gate-level reset check of one host port
// =============================================================================

`timescale 1ns / 1ps

module tb_vd_axi_port;
  import vd_pkg::*;
  import vd_axi_pkg::axi_req_t;
  import vd_axi_pkg::axi_rsp_t;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned RunCycles = 64;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  axi_req_t          axi_req = '0;
  axi_rsp_t          axi_rsp;
  logic              idle;
  line_req_t         line;
  logic              line_valid;
  line_rej_t         line_rej = '0;
  wbuf_rd_t          wbuf_rd = '0;
  wbuf_data_t        wbuf_data;
  rd_fill_t          rd_fill = '0;
  wr_cpl_t     [1:0] wr_cpl = '0;
  int unsigned       errors = 0;

  // Netlist from synthesis with the macro models, every register at X
  vd_axi_port u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .axi_req_i   (axi_req),
      .axi_rsp_o   (axi_rsp),
      .enable_i    (1'b0),
      .stop_i      (1'b0),
      .idle_o      (idle),
      .line_o      (line),
      .line_valid_o(line_valid),
      .line_ready_i(1'b0),
      .line_rej_i  (line_rej),
      .wbuf_rd_i   (wbuf_rd),
      .wbuf_data_o (wbuf_data),
      .rd_fill_i   (rd_fill),
      .wr_cpl_i    (wr_cpl)
  );

  always #1.25 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  task automatic check_controls(input int unsigned cycle);
    logic [4:0] handshake;
    handshake = {
      axi_rsp.aw_ready, axi_rsp.w_ready, axi_rsp.b_valid, axi_rsp.ar_ready, axi_rsp.r_valid
    };
    if ($isunknown({handshake, idle, line_valid})) begin
      errors++;
      $error("cycle %0d: unknown control output: aw w b ar r %b idle %b line %b", cycle, handshake,
             idle, line_valid);
    end
  endtask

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
