// =============================================================================
// vd_dp_enc.sv : SECDED check bits of one beat
// =============================================================================

`include "vd_assert.svh"

module vd_dp_enc
  import vd_pkg::*;
  import vd_dp_pkg::*;
(
    input  logic [DataWidth-1:0] data_i,
    output logic [ EccWidth-1:0] check_o
);

  localparam int unsigned RowWeight = 26;

  for (genvar i = 0; i < EccWidth; i++) begin : g_check
    assign check_o[i] = ^(data_i & HsiaoRow[i]);

`ifndef VD_NO_ASSERT
    initial begin
      `VD_CHECK(a_row_weight, $countones(HsiaoRow[i]) == RowWeight)
    end
`endif
  end

endmodule
