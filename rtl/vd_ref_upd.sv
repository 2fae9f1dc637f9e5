// =============================================================================
// vd_ref_upd.sv : DFI update and PHY master slot sequencer
// =============================================================================

`include "vd_assert.svh"

module vd_ref_upd
  import vd_pkg::*;
#(
  parameter int unsigned CycWidth = 11
) (
    input logic clk_i,
    input logic rst_ni,

    // Slot start and lengths, in cycles. The exit time is the value for the
    // next cycle.
    input logic                start_i,
    input logic [CycWidth-1:0] len_i,
    input logic [CycWidth-1:0] drain_i,
    input logic [CycWidth-1:0] exit_i,

    // DFI low-power handshake still running or settling
    input logic lp_active_i,

    // A rank still owes the REF of its last self-refresh exit
    input logic sre_wait_i,

    // PHY requests and the controller update acknowledge
    input logic ctrlupd_ack_i,
    input logic phyupd_req_i,
    input logic phymstr_req_i,
    input logic phymstr_sr_i,

    // Request register of the power unit, and the acknowledge of the issue
    // register
    output maint_req_t [NumRanks-1:0] maint_o,
    input  logic       [NumRanks-1:0] maint_ack_i,
    output logic                      hold_o,
    output logic                      open_o,

    // DFI handshakes
    output logic ctrlupd_req_o,
    output logic phyupd_ack_o,
    output logic phymstr_ack_o,

    // A PHY master request in self-refresh waits for a REF
    output logic master_held_o
);

  typedef logic [CycWidth-1:0] cyc_t;
  typedef logic [4:0] count_t;

  // Requests and acknowledges drop this many cycles before the hold, so the
  // PHY has seen them low before the first command after the slot.
  localparam cyc_t TailCycles = cyc_t'(2);
  // A request shown in a cycle is acknowledged three cycles later at the
  // latest, so requests end this many cycles before the slot does.
  localparam cyc_t CutLeft = cyc_t'(2);
  // Shortest controller update request when the PHY does not acknowledge
  localparam count_t CtrlupdMin = count_t'(8);

  typedef enum logic [3:0] {
    UpdIdle   = 4'd0,
    UpdPrea   = 4'd1,
    UpdSre    = 4'd2,
    UpdDrain  = 4'd3,
    UpdMaster = 4'd4,
    UpdSrx    = 4'd5,
    UpdPhy    = 4'd6,
    UpdCtrl   = 4'd7,
    UpdTail   = 4'd8,
    UpdWait   = 4'd9
  } upd_state_e;

  // ===========================================================================
  // PHY inputs
  // ===========================================================================
  logic cu_ack_q, pu_req_q, pm_req_q, pm_sr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cu_ack_q <= 1'b0;
      pu_req_q <= 1'b0;
      pm_req_q <= 1'b0;
      pm_sr_q  <= 1'b0;
    end else begin
      cu_ack_q <= ctrlupd_ack_i;
      pu_req_q <= phyupd_req_i;
      pm_req_q <= phymstr_req_i;
      pm_sr_q  <= phymstr_sr_i;
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  upd_state_e state_q, state_d;
  cyc_t left_q, left_d;
  cyc_t quiet_q, quiet_d;
  count_t count_q, count_d;
  logic [NumRanks-1:0] mask_q, mask_d;
  cmd_e cmd_q, cmd_d;
  logic [NumRanks-1:0] in_sr_q, in_sr_d;
  logic [NumRanks-1:0] closed_q, closed_d;
  logic master_q, master_d;
  logic master_last_q, master_last_d;
  logic sr_q, sr_d;
  logic seen_q, seen_d;
  logic flight_q, flight_d;
  logic ctrlupd_q, ctrlupd_d;
  logic phyupd_q, phyupd_d;
  logic phymstr_q, phymstr_d;
  logic held_q, held_d;

  logic late_q, late_d;
  logic busy, last, cut, late, settled, sre_ok, master_live;
  logic [NumRanks-1:0] acked, pending;
  cyc_t stop_d;

  assign busy        = (state_q != UpdIdle);
  assign last        = busy && (left_q == '0);
  assign cut         = busy && (left_q <= CutLeft);
  assign late        = late_q;
  assign acked       = busy ? maint_ack_i : '0;
  assign pending     = mask_q & ~acked;
  // No grant before the DFI low-power handshake has ended, because the PHY
  // may still be waking up.
  assign settled     = (quiet_q == '0) && !lp_active_i;

  // A PHY master in self-refresh waits while a rank owes a REF
  assign sre_ok      = SelfRefresh && !sre_wait_i;

  // The PHY may drop its request at any point of the slot. SRE and the hold
  // of soft self-refresh entry follow only a request that is still up.
  assign master_live = master_q && pm_req_q;

  always_comb begin
    state_d       = state_q;
    left_d        = busy ? left_q - cyc_t'(1) : left_q;
    quiet_d       = (quiet_q == '0) ? quiet_q : quiet_q - cyc_t'(1);
    count_d       = count_q;
    mask_d        = pending;
    cmd_d         = cmd_q;
    in_sr_d       = in_sr_q;
    closed_d      = closed_q;
    master_d      = master_q;
    master_last_d = master_last_q;
    sr_d          = sr_q;
    seen_d        = seen_q;
    flight_d      = 1'b0;
    ctrlupd_d     = ctrlupd_q;
    phyupd_d      = phyupd_q;
    phymstr_d     = phymstr_q;
    held_d        = held_q && pm_req_q && pm_sr_q;

    // A request that the PHY drops before its grant is not granted in this
    // slot, even when the PHY raises it again.
    if (!pm_req_q) master_d = 1'b0;

    // Every maintenance command must be on the DFI before an acknowledge
    if (acked != '0 && quiet_d < cyc_t'(CmdDelay)) quiet_d = cyc_t'(CmdDelay);
    unique case (cmd_q)
      CmdPrea: closed_d = closed_q | acked;
      CmdSre:  in_sr_d = in_sr_q | acked;
      CmdSrx:  in_sr_d = in_sr_q & ~acked;
      default: ;
    endcase

    unique case (state_q)
      // All ranks precharged, then into self-refresh if the PHY asks for it
      UpdPrea: begin
        if (pending == '0 && sr_q && !master_live) begin
          state_d = UpdDrain;
          sr_d    = 1'b0;
        end else if (pending == '0 && sr_q && sre_wait_i) begin
          // An SRX decided in the first cycles of the slot is missed by the
          // check at its start. Its rank's PREA waits for tXS, so the check
          // is repeated here, and the slot goes on without the PHY master.
          state_d       = UpdDrain;
          master_d      = 1'b0;
          master_last_d = 1'b0;
          sr_d          = 1'b0;
          held_d        = 1'b1;
        end else if (pending == '0 && sr_q) begin
          state_d = UpdSre;
          mask_d  = '1;
          cmd_d   = CmdSre;
        end else if (pending == '0) begin
          state_d = UpdDrain;
        end else if (late) begin
          state_d = UpdTail;
          mask_d  = '0;
        end
      end
      UpdSre: begin
        if (pending == '0) begin
          state_d = UpdDrain;
        end else if (late || !master_live) begin
          state_d = UpdSrx;
          mask_d  = '0;
        end
      end

      // Data of earlier commands off the DFI
      UpdDrain: begin
        if (late) begin
          state_d = (in_sr_d != '0) ? UpdSrx : UpdTail;
        end else if (settled && master_q && pm_req_q) begin
          state_d   = UpdMaster;
          phymstr_d = 1'b1;
        end else if (settled && in_sr_d != '0) begin
          state_d = UpdSrx;
        end else if (settled && pu_req_q) begin
          state_d  = UpdPhy;
          phyupd_d = 1'b1;
        end else if (settled) begin
          state_d   = UpdCtrl;
          ctrlupd_d = 1'b1;
          count_d   = '0;
          seen_d    = 1'b0;
        end
      end

      // PHY master, then self-refresh exit or the PHY update
      UpdMaster: begin
        if (!pm_req_q || late) begin
          phymstr_d = 1'b0;
          if (in_sr_q != '0) begin
            state_d = UpdSrx;
          end else if (late) begin
            state_d = UpdTail;
          end else if (pu_req_q) begin
            state_d  = UpdPhy;
            phyupd_d = 1'b1;
          end else begin
            state_d   = UpdCtrl;
            ctrlupd_d = 1'b1;
            count_d   = '0;
            seen_d    = 1'b0;
          end
        end
      end

      // A withdrawn request may still be acked in the first two cycles
      // here, so SRX goes out only once nothing is outstanding. The slot then
      // runs to its end, which covers tXS.
      UpdSrx: begin
        if (mask_q == '0 && !flight_q) begin
          flight_d = 1'b1;
        end else if (mask_q == '0 && in_sr_d != '0) begin
          mask_d = in_sr_d;
          cmd_d  = CmdSrx;
        end else if (mask_q == '0) begin
          state_d = UpdWait;
        end
      end

      UpdPhy: begin
        if (!pu_req_q || late) begin
          phyupd_d = 1'b0;
          if (late) begin
            state_d = UpdTail;
          end else begin
            state_d   = UpdCtrl;
            ctrlupd_d = 1'b1;
            count_d   = '0;
            seen_d    = 1'b0;
          end
        end
      end

      // The request stays up while the PHY acknowledges, until the slot
      // runs out. Without an acknowledge it drops after CtrlupdMin cycles.
      UpdCtrl: begin
        seen_d  = seen_q || cu_ack_q;
        count_d = (count_q == '1) ? count_q : count_q + count_t'(1);
        if (late || (seen_q && !cu_ack_q) || (!seen_q && !cu_ack_q && count_q >= CtrlupdMin)) begin
          state_d   = UpdTail;
          ctrlupd_d = 1'b0;
          count_d   = '0;
        end
      end

      UpdTail: begin
        count_d = (count_q == '1) ? count_q : count_q + count_t'(1);
        if (count_q >= count_t'(TailCycles) && !cu_ack_q) begin
          state_d = UpdIdle;
        end
      end

      default: ;
    endcase

    // Slot end, whatever was reached
    if (cut) mask_d = '0;
    if (last || (state_d == UpdIdle)) begin
      state_d   = UpdIdle;
      mask_d    = '0;
      ctrlupd_d = 1'b0;
      phyupd_d  = 1'b0;
      phymstr_d = 1'b0;
    end

    // A PHY update pending behind a PHY master served in the previous slot
    // goes first, so neither can hold the other off for long.
    if (start_i) begin
      state_d       = UpdDrain;
      left_d        = len_i - cyc_t'(1);
      quiet_d       = drain_i;
      count_d       = '0;
      cmd_d         = CmdPrea;
      closed_d      = '0;
      master_d      = pm_req_q && (sre_ok || !pm_sr_q) && !(pu_req_q && master_last_q);
      master_last_d = master_d;
      sr_d          = master_d && pm_sr_q;
      seen_d        = 1'b0;
      if (SelfRefresh && pm_req_q && pm_sr_q && sre_wait_i) held_d = 1'b1;
      if (master_d) begin
        state_d = UpdPrea;
        mask_d  = (len_i > CutLeft + cyc_t'(1)) ? '1 : '0;
      end
    end
  end

  // The late flag is registered from the next count and stop point, because
  // it reaches the requests to the power unit and its DFI low-power state.
  assign stop_d = sr_d ? exit_i + TailCycles : TailCycles;
  assign late_d = (left_d <= stop_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= UpdIdle;
      left_q        <= '0;
      quiet_q       <= '0;
      count_q       <= '0;
      mask_q        <= '0;
      cmd_q         <= CmdNop;
      in_sr_q       <= '0;
      closed_q      <= '0;
      master_q      <= 1'b0;
      master_last_q <= 1'b0;
      sr_q          <= 1'b0;
      seen_q        <= 1'b0;
      flight_q      <= 1'b0;
      ctrlupd_q     <= 1'b0;
      phyupd_q      <= 1'b0;
      phymstr_q     <= 1'b0;
      held_q        <= 1'b0;
      late_q        <= 1'b1;
    end else begin
      state_q       <= state_d;
      left_q        <= left_d;
      quiet_q       <= quiet_d;
      count_q       <= count_d;
      mask_q        <= mask_d;
      cmd_q         <= cmd_d;
      in_sr_q       <= in_sr_d;
      closed_q      <= closed_d;
      master_q      <= master_d;
      master_last_q <= master_last_d;
      sr_q          <= sr_d;
      seen_q        <= seen_d;
      flight_q      <= flight_d;
      ctrlupd_q     <= ctrlupd_d;
      phyupd_q      <= phyupd_d;
      phymstr_q     <= phymstr_d;
      held_q        <= held_d;
      late_q        <= late_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  // The power unit registers the next state, acknowledge applied
  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      maint_o[r]       = '0;
      maint_o[r].valid = mask_d[r];
      maint_o[r].cmd   = mask_d[r] ? cmd_d : CmdNop;
    end
  end

  assign hold_o        = busy;
  assign open_o        = busy;
  assign ctrlupd_req_o = ctrlupd_q;
  assign phyupd_ack_o  = phyupd_q;
  assign phymstr_ack_o = phymstr_q;
  assign master_held_o = held_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic grant;

  assign grant = ctrlupd_q || phyupd_q || phymstr_q;

  `VD_ASSERT(a_ack_after_request, acked != '0 |-> (acked & ~(mask_q | $past(mask_q) | $past
                                  (mask_q, 2))) == '0, clk_i, rst_ni)
  `VD_ASSERT(a_start_when_idle, !start_i || !busy, clk_i, rst_ni)
  `VD_ASSERT(a_start_len, !start_i || (len_i != '0), clk_i, rst_ni)
  `VD_ASSERT_ONEHOT0(a_one_grant, {ctrlupd_q, phyupd_q, phymstr_q}, clk_i, rst_ni)
  `VD_ASSERT(a_grant_quiet, !grant || (mask_q == '0 && settled), clk_i, rst_ni)
  `VD_ASSERT(a_master_precharged, !$rose(phymstr_q) || closed_q == '1, clk_i, rst_ni)
  `VD_ASSERT(a_master_self_refresh, !$rose(phymstr_q) || !sr_q || in_sr_q == '1, clk_i, rst_ni)
  // A grant decided in the cycle in which the PHY drops its request still
  // rises, and falls in the next cycle.
  `VD_ASSERT(a_phyupd_on_request, !$rose(phyupd_q) || $past(pu_req_q), clk_i, rst_ni)
  `VD_ASSERT(a_phymstr_on_request, !$rose(phymstr_q) || $past(pm_req_q), clk_i, rst_ni)
  `VD_ASSERT(a_ctrlupd_held, ctrlupd_q && cu_ack_q && !late |=> ctrlupd_q, clk_i, rst_ni)
  `VD_ASSERT(a_self_refresh_left, !last || in_sr_q == '0, clk_i, rst_ni)
  `VD_ASSERT(a_sre_after_ref, !(mask_d != '0 && cmd_d == CmdSre) || !sre_wait_i, clk_i, rst_ni)
  `VD_ASSERT(a_sre_on_request, !(mask_d != '0 && cmd_d == CmdSre) || master_live, clk_i, rst_ni)
  `VD_ASSERT(a_held_on_request, held_q |-> $past(pm_req_q && pm_sr_q), clk_i, rst_ni)
  `VD_ASSERT(a_grants_end_early, !last || !grant, clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_state_known, state_q, clk_i, rst_ni)

`ifndef VD_NO_ASSERT
  // The late flag matches the compare against this cycle's exit time
  cyc_t exit_seen_q;
  cyc_t stop_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exit_seen_q <= '0;
    end else begin
      exit_seen_q <= exit_i;
    end
  end

  assign stop_now = sr_q ? exit_seen_q + TailCycles : TailCycles;

  `VD_ASSERT(a_late_in_step, late_q == (left_q <= stop_now), clk_i, rst_ni)
`endif

  // A request is withdrawn only once the slot is running out, or an SRE once
  // the PHY master has dropped
  logic request_kept;

  assign request_kept = !late && (cmd_q != CmdSre || master_live);

  for (genvar r = 0; r < NumRanks; r++) begin : g_held
    `VD_ASSERT(a_request_held,
               mask_q[r] && !acked[r] && request_kept |=> mask_q[r] && $stable(cmd_q), clk_i,
               rst_ni)
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================
  `VD_COVER(c_slot_without_master, start_i && !phymstr_req_i && !pm_req_q, clk_i, rst_ni)
  `VD_COVER(c_slot_master, $rose(phymstr_q), clk_i, rst_ni)
  `VD_COVER(c_slot_master_self, $rose(phymstr_q) && sr_q, clk_i, rst_ni)
  `VD_COVER(c_master_self_waits, start_i && pm_req_q && pm_sr_q && sre_wait_i, clk_i, rst_ni)
  `VD_COVER(c_master_self_late_wait, state_q == UpdPrea && pending == '0 && sr_q && sre_wait_i,
            clk_i, rst_ni)
  `VD_COVER(c_slot_phy_update, $rose(phyupd_q), clk_i, rst_ni)
  `VD_COVER(c_master_drop_before_sre, state_q == UpdPrea && pending == '0 && sr_q && !master_live,
            clk_i, rst_ni)
  `VD_COVER(c_master_drop_in_sre, state_q == UpdSre && pending != '0 && !late && !master_live,
            clk_i, rst_ni)

endmodule
