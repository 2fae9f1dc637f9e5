// =============================================================================
// vd_issue_reg_stub.sv : arbiter issue register for the unit benches
// =============================================================================

// A bench that decides commands in place of the arbiter feeds its unit the
// decisions one cycle later, as the arbiter's issue register does. The
// bench names the soft CAS slot its CAS came from, the rank of a PRE, ACT
// or PREA is decoded from the command, and the bench decides no
// maintenance request, so no acknowledge, entry or exit is set.
module vd_issue_reg_stub
  import vd_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  issue_t                      cas_i,
    input  issue_t                      pa_i,
    input  logic    [NumRanks-1:0][1:0] soft_slot_i,
    output issued_t                     issued_o
);

  logic [NumRanks-1:0] bank_cmd;

  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      bank_cmd[r] = pa_i.valid && (pa_i.cmd inside {CmdAct, CmdPre, CmdPrea}) &&
                    (pa_i.rank == rank_t'(r));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_o <= '0;
    end else begin
      issued_o <= '{
          cas: cas_i,
          pa: pa_i,
          ack: '0,
          bank_cmd: bank_cmd,
          low_enter: '0,
          low_exit: '0,
          soft_slot: soft_slot_i
      };
    end
  end

endmodule
