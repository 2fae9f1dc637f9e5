// =============================================================================
// vd_axi_port_rr.sv : round-robin pick among trackers
// =============================================================================

`include "vd_assert.svh"

module vd_axi_port_rr
  import vd_axi_port_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic     [NumTrackers-1:0] request_i,
    input  logic                       advance_i,
    output logic                       valid_o,
    output tracker_t                   grant_o
);

  // Trackers above the last grant go first
  logic [NumTrackers-1:0] above_q;
  logic [NumTrackers-1:0] masked;

  assign masked = request_i & above_q;
  assign valid_o = |request_i;
  assign grant_o = (|masked) ? tracker_t'(lowest_set(
      64'(masked)
  )) : tracker_t'(lowest_set(
      64'(request_i)
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '1;
    end else if (advance_i) begin
      above_q <= ~((NumTrackers'(2) << grant_o) - NumTrackers'(1));
    end
  end

  `VD_ASSERT(a_advance_valid, advance_i |-> valid_o, clk_i, rst_ni)
  `VD_ASSERT(a_grant_requested, valid_o |-> request_i[grant_o], clk_i, rst_ni)

endmodule
