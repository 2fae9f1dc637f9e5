// =============================================================================
// fakeram7_64x256.sv : simulation model of the 64x256 ASAP7 macro
// =============================================================================

`timescale 1ns / 1ps

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] mem[64];

  // Read data is registered and holds through writes. An access with unknown
  // controls loses the output, and the whole array if it may have written, so
  // that unknown values out of reset are not hidden.
  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      rd_out <= 'x;
      if (we_in !== 1'b0) begin
        for (int row = 0; row < 64; row++) begin
          mem[row] <= 'x;
        end
      end
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
