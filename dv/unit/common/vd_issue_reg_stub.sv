// =============================================================================
// vd_issue_reg_stub.sv : arbiter issue register for the unit benches
// =============================================================================

// A bench that decides commands in place of the arbiter feeds its unit the
// decisions one cycle later, as the arbiter's issue register does
module vd_issue_reg_stub
  import vd_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  issue_t  cas_i,
    input  issue_t  pa_i,
    output issued_t issued_o
);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_o <= '0;
    end else begin
      issued_o <= '{cas: cas_i, pa: pa_i, ack: '0};
    end
  end

endmodule
