// =============================================================================
// vd_dp_rmw.sv : RMW old-line store
// =============================================================================

`include "vd_assert.svh"

module vd_dp_rmw
  import vd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Store from the read decode
    input logic                     wr_en_i,
    input rmw_idx_t                 wr_idx_i,
    input logic     [LineWidth-1:0] wr_line_i,

    // Fetch for the write merge, registered
    input  logic                     rd_en_i,
    input  rmw_idx_t                 rd_idx_i,
    output logic     [LineWidth-1:0] rd_line_o
);

  // One write and one read port in the same cycle, so the entries are kept as
  // flops rather than behind the one-port RAM wrapper.
  logic [   NumRmw-1:0][LineWidth-1:0] line_q;
  logic [LineWidth-1:0]                rd_line_q;

  logic                                store_load;
  logic                                fetch_load;

  assign store_load = wr_en_i;
  assign fetch_load = rd_en_i;

  for (genvar e = 0; e < NumRmw; e++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (store_load && wr_idx_i == rmw_idx_t'(e)) begin
        line_q[e] <= wr_line_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_load) begin
      rd_line_q <= line_q[rd_idx_i];
    end
  end

  assign rd_line_o = rd_line_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // A fetch of the entry being stored would return the stale line.
  `VD_ASSERT(a_no_fetch_while_store, !(wr_en_i && rd_en_i && wr_idx_i == rd_idx_i), clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_enables_known, {wr_en_i, rd_en_i}, clk_i, rst_ni)

endmodule
