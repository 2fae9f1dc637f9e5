// =============================================================================
// tb_vd_hcmd.sv : gate-level reset check of the hard front end
// =============================================================================

`timescale 1ns / 1ps

module tb_vd_hcmd;
  import vd_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned RunCycles = 64;

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  vd_reg_pkg::cfg_t                cfg = '0;
  dram_req_t        [NumPorts-1:0] req = '0;
  logic             [NumPorts-1:0] req_valid = '0;
  issue_t                          cas_issue = '0;
  issue_t                          pa_issue = '0;
  rmw_done_t                       rmw_done = '0;
  logic             [NumPorts-1:0] req_ready;
  cand_t            [NumPorts-1:0] head;
  lat_event_t                      lat;
  logic             [NumPorts-1:0] start;
  logic             [NumPorts-1:0] busy;
  int unsigned                     errors = 0;

  // Netlist from synthesis, every register starting at X
  vd_hcmd u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg_i      (cfg),
      .req_i      (req),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .head_o     (head),
      .cas_issue_i(cas_issue),
      .pa_issue_i (pa_issue),
      .rmw_done_i (rmw_done),
      .lat_o      (lat),
      .start_o    (start),
      .busy_o     (busy)
  );

  always #1.25 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  task automatic check_controls(input int unsigned cycle);
    logic [NumPorts-1:0] head_valid;
    for (int p = 0; p < NumPorts; p++) begin
      head_valid[p] = head[p].valid;
    end
    if ($isunknown({req_ready, head_valid, lat.valid, start, busy})) begin
      errors++;
      $error("cycle %0d: unknown control output: ready %b head %b lat %b start %b busy %b", cycle,
             req_ready, head_valid, lat.valid, start, busy);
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
