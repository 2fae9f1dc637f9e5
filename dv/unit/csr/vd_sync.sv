// =============================================================================
// vd_sync.sv : synchronizer model with random resolution
// =============================================================================

// Stands in for the library wrapper in the register bench. A bit whose input
// changed since the previous edge may keep its old value for one more cycle,
// as a first stage caught in its setup window would.
module vd_sync #(
  parameter int unsigned             Width      = 1,
  parameter int unsigned             Stages     = 2,
  parameter logic        [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  logic [Stages-1:0][Width-1:0] stage_q;
  logic [ Width-1:0]            last_q;

  function automatic logic [Width-1:0] resolve(logic [Width-1:0] now, logic [Width-1:0] last,
                                               logic [Width-1:0] held);
    logic [Width-1:0] value;
    value = now;
    for (int b = 0; b < Width; b++) begin
      if (tb_csr_pkg::sync_jitter && now[b] != last[b] && $urandom_range(0, 1) == 1) begin
        value[b] = held[b];
      end
    end
    return value;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= {Stages{ResetValue}};
    end else begin
      stage_q <= {stage_q[Stages-2:0], resolve(d_i, last_q, stage_q[0])};
    end
  end

  always_ff @(posedge clk_i) begin
    last_q <= d_i;
  end

  assign q_o = stage_q[Stages-1];

endmodule
