// =============================================================================
// vd_scoreboard.sv : AXI monitor checking responses against the model
// =============================================================================

module vd_scoreboard
  import vd_pkg::*;
  import vd_axi_pkg::*;
  import vd_ref_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input axi_req_t [NumPorts-1:0] axi_req_i,
    input axi_rsp_t [NumPorts-1:0] axi_rsp_i
);

  // Built at elaboration, so tests may call it from time zero
  vd_ref_model     model = new("scoreboard");
  longint unsigned cycle = 0;
  int unsigned     reset_errors = 0;

  // ---------------------------------------------------------------------------
  // Handshakes in a fixed order: requests before responses of the same cycle
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    model.now = cycle;
    if (rst_ni) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (axi_req_i[p].aw_valid && axi_rsp_i[p].aw_ready) model.on_aw(p, axi_req_i[p].aw, cycle);
        if (axi_req_i[p].w_valid && axi_rsp_i[p].w_ready) model.on_w(p, axi_req_i[p].w, cycle);
        if (axi_req_i[p].ar_valid && axi_rsp_i[p].ar_ready) model.on_ar(p, axi_req_i[p].ar, cycle);
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (axi_rsp_i[p].r_valid && axi_req_i[p].r_ready) model.on_r(p, axi_rsp_i[p].r, cycle);
        if (axi_rsp_i[p].b_valid && axi_req_i[p].b_ready) model.on_b(p, axi_rsp_i[p].b, cycle);
        model.check_limits(p);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // No transfer while the core is in reset
  // ---------------------------------------------------------------------------
  // The core leaves reset on the second clock edge after rst_ni rises, and
  // the address and data READYs stay low one cycle more. Outputs are sampled
  // mid-cycle, away from an asynchronous reset edge.
  int unsigned since_release = 0;

  always @(posedge clk_i) since_release <= rst_ni ? since_release + 1 : 0;

  always @(negedge clk_i) begin
    for (int p = 0; p < NumPorts; p++) begin
      logic [4:0] seen;
      seen = {
        axi_rsp_i[p].aw_ready,
        axi_rsp_i[p].w_ready,
        axi_rsp_i[p].ar_ready,
        axi_rsp_i[p].r_valid,
        axi_rsp_i[p].b_valid
      };
      if (rst_ni && since_release >= 2) seen[1:0] = '0;
      if ((!rst_ni || since_release <= 2) && seen != '0) begin
        reset_errors++;
        if (reset_errors <= 5) begin
          $error("scoreboard: port %0d AWREADY WREADY ARREADY RVALID BVALID %05b %s", p, seen,
                 rst_ni ? $sformatf("%0d cycles after the reset", since_release) : "in reset");
        end
      end
    end
  end

  // Core reset drops every transaction, and the DRAM content with it
  always @(negedge rst_ni) begin
    if (model != null) model.reset_state();
  end

  // ---------------------------------------------------------------------------
  // Test interface
  // ---------------------------------------------------------------------------
  function automatic int unsigned final_check();
    model.final_check();
    model.report();
    return model.errors + reset_errors;
  endfunction

endmodule
