// =============================================================================
// pwr_sys_stub.sv : skip-init and commit PREA walks, one rank at a time
// =============================================================================

module pwr_sys_stub
  import vd_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      start_i,
    input  logic       [NumRanks-1:0] mask_i,
    input  cmd_e                      cmd_i,
    output maint_req_t [NumRanks-1:0] maint_o,
    output logic       [NumRanks-1:0] hold_o,
    output logic       [NumRanks-1:0] hold_next_o,
    input  logic       [NumRanks-1:0] ack_i,
    output logic                      busy_o
);

  logic       [NumRanks-1:0] left;
  cmd_e                      cmd;
  int                        rank;
  bit                        asking;
  int                        arming;
  maint_req_t [NumRanks-1:0] req_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left   = '0;
      cmd    = CmdNop;
      rank   = 0;
      asking = 1'b0;
      arming = 0;
      req_q       <= '0;
      hold_o      <= '0;
      hold_next_o <= '0;
      busy_o      <= 1'b0;
    end else begin
      if (start_i && left == '0 && !asking) begin
        left = mask_i;
        cmd  = cmd_i;
      end
      // A rank is announced on hold_next two cycles before it is asked
      if (asking && ack_i[rank]) begin
        asking     = 1'b0;
        left[rank] = 1'b0;
      end else if (arming == 1) begin
        arming = 0;
        asking = 1'b1;
      end else if (arming > 1) begin
        arming--;
      end else if (!asking && left != '0) begin
        for (int r = NumRanks - 1; r >= 0; r--) begin
          if (left[r]) rank = r;
        end
        arming = 2;
      end

      for (int r = 0; r < NumRanks; r++) begin
        req_q[r]       <= '0;
        req_q[r].valid <= asking && rank == r;
        req_q[r].cmd   <= (asking && rank == r) ? cmd : CmdNop;
        hold_o[r]      <= asking && rank == r;
        hold_next_o[r] <= arming > 0 && rank == r;
      end
      busy_o <= asking || left != '0 || start_i;
    end
  end

  // The request goes away in the cycle of its acknowledge
  always_comb begin
    for (int r = 0; r < NumRanks; r++) maint_o[r] = ack_i[r] ? '0 : req_q[r];
  end

endmodule
