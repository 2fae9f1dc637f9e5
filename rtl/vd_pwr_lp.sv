// =============================================================================
// vd_pwr_lp.sv : DFI low-power handshake
// =============================================================================

`include "vd_assert.svh"

module vd_pwr_lp (
    input logic clk_i,
    input logic rst_ni,

    // Settings
    input logic       ready_i,
    input logic       lp_en_i,
    input logic [3:0] lp_wakeup_i,
    input logic [7:0] drain_i,

    // Ranks and the update slot
    input logic all_low_i,
    input logic want_i,
    input logic work_i,
    input logic upd_open_i,

    // DFI
    output logic       req_o,
    output logic [3:0] wakeup_o,
    input  logic       ack_i,

    // Commands may go to the arbiter
    output logic quiet_o,
    output logic active_o
);

  typedef enum logic [1:0] {
    LpOff  = 2'd0,
    LpReq  = 2'd1,
    LpExit = 2'd2
  } lp_state_e;

  // The acknowledge is registered here and the request in the DFI block, so
  // a PHY answering the last cycle of a request is seen within this time.
  localparam logic [2:0] SettleCycles = 3'd4;

  lp_state_e       state_q;
  lp_state_e       state_d;
  logic            ack_q;
  logic      [7:0] low_count_q;
  logic      [2:0] settle_q;
  logic      [3:0] wakeup_q;
  logic            drained;
  logic            start_ok;
  logic            go;
  logic            stop;

  // New work is seen here a cycle before the ranks see it, so a request
  // never starts in the cycle that work arrives.
  assign drained  = all_low_i && (low_count_q >= drain_i);
  assign start_ok = ready_i && lp_en_i && !upd_open_i && drained && !work_i && !ack_q;
  assign go       = start_ok && !want_i;
  assign stop     = !ready_i || !lp_en_i || upd_open_i || !all_low_i;

  // The want of the ranks comes last, through their requests, so it only
  // overrides the next state taken without it.
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      LpOff:   if (start_ok) state_d = LpReq;
      LpReq:   if (stop) state_d = LpExit;
      LpExit:  if (!ack_q && settle_q >= SettleCycles) state_d = LpOff;
      default: state_d = LpOff;
    endcase

    if (want_i && state_q == LpOff) state_d = LpOff;
    if (want_i && state_q == LpReq) state_d = LpExit;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= LpOff;
      ack_q       <= 1'b0;
      low_count_q <= '0;
      settle_q    <= '0;
      wakeup_q    <= '0;
    end else begin
      state_q <= state_d;
      ack_q   <= ack_i;

      // Commands still in the DFI pipeline and read data still returning
      // must be through before the request.
      if (!all_low_i || want_i) begin
        low_count_q <= '0;
      end else if (low_count_q != '1) begin
        low_count_q <= low_count_q + 8'd1;
      end

      if (state_q != LpExit) begin
        settle_q <= '0;
      end else if (settle_q != '1) begin
        settle_q <= settle_q + 3'd1;
      end

      // The wakeup time stays fixed while the request is up
      if (state_q == LpOff && go) wakeup_q <= lp_wakeup_i;
    end
  end

  assign req_o    = (state_q == LpReq);
  assign wakeup_o = wakeup_q;
  assign quiet_o  = (state_q == LpOff);
  assign active_o = (state_q != LpOff);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `VD_ASSERT(a_req_all_low, req_o |-> all_low_i, clk_i, rst_ni)
  `VD_ASSERT(a_wakeup_stable, req_o && $past(req_o) |-> $stable(wakeup_o), clk_i, rst_ni)
  `VD_ASSERT(a_req_after_drain, $rose(req_o) |-> $past(low_count_q >= drain_i), clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_req_known, req_o, clk_i, rst_ni)

endmodule
