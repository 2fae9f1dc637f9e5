// =============================================================================
// vd_rst_sync_dual.sv : reset synchronizer asserted by either of two resets
// =============================================================================

module vd_rst_sync_dual #(
  parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_a_ni,
    input  logic rst_b_ni,
    output logic rst_no
);

  // The two resets are joined here, inside the synchronizer, and the joined
  // reset reaches only its own flops. A target library maps the join onto its
  // reset combining cell.
  logic rst_n;

  assign rst_n = rst_a_ni && rst_b_ni;

  vd_rst_sync #(
    .Stages(Stages)
  ) u_sync (
    .clk_i (clk_i),
    .rst_ni(rst_n),
    .rst_no(rst_no)
  );

endmodule
