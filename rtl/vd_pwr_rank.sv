// =============================================================================
// vd_pwr_rank.sv : power state and maintenance request of one rank
// =============================================================================

`include "vd_assert.svh"

module vd_pwr_rank
  import vd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Settings of the rank
    input logic        ready_i,
    input logic        pd_en_i,
    input logic        sr_allow_i,
    input logic        sr_en_i,
    input logic        sr_req_i,
    input logic [15:0] pd_idle_i,
    input logic [19:0] sr_idle_i,
    input logic [10:0] xsdll_i,
    input logic [ 7:0] rfc_wait_i,
    input logic        rfc_clear_i,
    input logic        soft_i,

    // Requests passed on to the arbiter
    input  maint_req_t ref_maint_i,
    input  logic       ref_hold_i,
    output logic       ref_ack_o,
    output logic       ref_issued_o,
    input  maint_req_t sys_maint_i,
    input  logic       sys_hold_i,
    output logic       sys_ack_o,
    input  logic       upd_open_i,
    input  logic       hold_next_i,
    input  logic       slot_ref_i,
    input  logic       scrub_i,

    // Arbiter
    output maint_req_t maint_o,
    output logic       hold_o,
    input  logic       maint_ack_i,
    input  cmd_e       ack_cmd_i,
    input  logic       act_i,
    input  logic       work_i,
    input  logic       pending_i,

    // Low-power handshake
    input  logic quiet_i,
    output logic want_o,
    output logic low_o,
    output logic self_o,
    output logic xsdll_o
);

  typedef enum logic [1:0] {
    PowerUp   = 2'd0,
    PowerDown = 2'd1,
    PowerSelf = 2'd2
  } power_e;

  typedef enum logic [1:0] {
    TargetUp   = 2'd0,
    TargetDown = 2'd1,
    TargetSelf = 2'd2
  } target_e;

  // Source of the request shown to the arbiter, whose ack comes a cycle later
  typedef enum logic [1:0] {
    ShownNone = 2'd0,
    ShownOwn  = 2'd1,
    ShownRef  = 2'd2,
    ShownSys  = 2'd3
  } shown_e;

  function automatic logic is_exit(input cmd_e cmd);
    return (cmd == CmdPdx) || (cmd == CmdSrx);
  endfunction

  // Requests that a rank in self-refresh has no use for
  function automatic logic self_covers(input cmd_e cmd);
    return cmd inside {CmdPrea, CmdRef, CmdZqcs, CmdSre, CmdSrx};
  endfunction

  localparam logic [15:0] PdCountMax = '1;
  localparam logic [19:0] SrCountMax = '1;

  power_e            power_q;
  power_e            power_d;
  logic              own_q;
  logic              own_d;
  target_e           target_q;
  target_e           target_d;
  shown_e            shown_q;
  shown_e            shown_d;
  logic              closed_q;
  logic              closed_d;
  logic              owed_q;
  logic              owed_d;
  logic              drop_ref_q;
  logic              drop_sys_q;
  logic       [15:0] pd_count_q;
  logic       [19:0] sr_count_q;
  logic       [ 7:0] rfc_left_q;

  // ===========================================================================
  // Forwarded request
  // ===========================================================================
  // Init and commit requests come first, but an exit from a low state that
  // the refresh unit entered goes ahead of them, because a commit PREA can
  // only follow it. Refresh requests wait until the DRAM is initialised.
  maint_req_t        fwd;
  logic              ref_exit;
  logic              fwd_sys;
  logic              fwd_valid;
  logic              own_low;
  logic              foreign;
  logic              droppable;
  logic              need;
  logic              stay;
  logic              rfc_wait;
  logic              rfc_held;
  logic              entering;
  logic              rfc_enter;
  logic              wake_other;
  logic              wake_next;
  logic              wake;
  logic              held;

  assign ref_exit  = ready_i && ref_maint_i.valid && is_exit(ref_maint_i.cmd) && low_o;
  // Commit and init requests wait out an update slot, so nothing but the
  // slot's own commands reaches the DFI while a grant may be up. They also
  // wait from the start of a scrub slot to the end of its scrub phase,
  // because a PREA there would close the scrubbed row between its ACT and
  // its RD.
  assign fwd_sys   = sys_maint_i.valid && !ref_exit && !upd_open_i && !scrub_i;
  assign fwd       = fwd_sys ? sys_maint_i : ref_maint_i;
  assign fwd_valid = fwd_sys || (ready_i && ref_maint_i.valid);
  assign own_low   = own_q && low_o;
  assign foreign   = !ready_i || (!own_q && low_o);

  // A rank in its own self-refresh refreshes itself and has every bank
  // closed, so these requests are acknowledged without a command.
  assign droppable = ready_i && own_low && (power_q == PowerSelf) && self_covers(fwd.cmd);
  assign need      = fwd_valid && !droppable;

  always_comb begin
    unique case (target_q)
      TargetDown: stay = pd_en_i;
      TargetSelf: stay = sr_allow_i && (sr_en_i || sr_req_i);
      default:    stay = 1'b1;
    endcase
  end

  // Work and settings do not end a low state while another unit holds the
  // rank. The update slot may have handed the DFI to the PHY, and the rank
  // could not be served before the hold ends anyway.
  assign held       = ref_hold_i || sys_hold_i;

  // Work alone does not end a soft rank's own power-down while tRFC of the
  // rank's last REF still has more than tXP to run. The PDX then lands
  // just before tRFC ends, so the rank stays down for nothing it could use.
  // Hard ranks keep their exit as the latency bound assumes it.
  assign rfc_wait   = soft_i && own_low && (power_q == PowerDown) && (rfc_left_q != '0);
  assign rfc_held   = rfc_wait && pending_i && !held;
  assign wake_other = !ready_i || need || (!stay && !held);
  assign wake       = wake_other || (pending_i && !rfc_wait && !held);

  // Work seen in the cycle in which the rank's own PDE is decided counts as
  // work in power-down. Only the target takes this, because the decision
  // comes late in the cycle.
  assign entering   = maint_ack_i && (ack_cmd_i == CmdPde) && (shown_q == ShownOwn);
  assign rfc_enter  = entering && soft_i && (rfc_left_q != '0);
  assign wake_next  = wake_other || (pending_i && !rfc_wait && !rfc_enter && !held);

  // ===========================================================================
  // Request shown to the arbiter
  // ===========================================================================
  maint_req_t show;
  shown_e     show_src;

  function automatic maint_req_t own_req(input cmd_e cmd);
    maint_req_t req;
    req       = '0;
    req.valid = 1'b1;
    req.cmd   = cmd;
    return req;
  endfunction

  // No entry is shown while another unit holds the rank, nor in the cycle
  // before a hold starts, because the arbiter would decide it in the hold's
  // first cycle. With refresh slots running, the REF owed before a
  // self-refresh entry comes from the rank's next slot, which keeps it apart
  // from the REF of every other rank.
  logic entry_free;
  logic slot_owed;

  assign entry_free = !foreign && !wake && !held && !hold_next_i;
  assign slot_owed  = owed_q && slot_ref_i;

  always_comb begin
    show     = '0;
    show_src = ShownNone;

    if (foreign || power_q == PowerUp) begin
      if (fwd_valid) begin
        show     = fwd;
        show_src = fwd_sys ? ShownSys : ShownRef;
      end else if (entry_free && target_q == TargetDown) begin
        show     = own_req(CmdPde);
        show_src = ShownOwn;
      end else if (entry_free && target_q == TargetSelf && !slot_owed) begin
        show     = own_req(!closed_q ? CmdPrea : owed_q ? CmdRef : CmdSre);
        show_src = ShownOwn;
      end
    end else if (power_q == PowerDown) begin
      if (wake || target_q != TargetDown) begin
        show     = own_req(CmdPdx);
        show_src = ShownOwn;
      end
    end else if (wake || target_q != TargetSelf) begin
      show     = own_req(CmdSrx);
      show_src = ShownOwn;
    end
  end

  // Nothing goes to the arbiter while the low-power handshake runs. Work
  // held back after a REF still ends the handshake, so the PHY is awake by
  // the time the PDX may go.
  assign want_o  = show.valid || rfc_held;
  assign maint_o = quiet_i ? show : '0;
  assign shown_d = quiet_i ? show_src : ShownNone;

  // ===========================================================================
  // Holds and acknowledges
  // ===========================================================================
  // The hold reaches the arbiter's decision, so it comes from state alone. It
  // drops a cycle after a wake that meets an entry not yet issued. A rank
  // with CKE low is held whoever lowered it, which also keeps normal commands
  // from a rank that init never woke.
  logic own_hold;

  assign own_hold     = ready_i && (low_o || (power_q == PowerUp && target_q != TargetUp));
  assign hold_o       = own_hold || ref_hold_i || sys_hold_i;
  assign ref_ack_o    = (maint_ack_i && shown_q == ShownRef) || drop_ref_q;
  assign ref_issued_o = maint_ack_i && shown_q == ShownRef;
  assign sys_ack_o    = (maint_ack_i && shown_q == ShownSys) || drop_sys_q;
  assign low_o        = (power_q != PowerUp);
  assign self_o       = own_q && (power_q == PowerSelf);

  // ===========================================================================
  // Next state
  // ===========================================================================
  logic entry_ok;
  logic down_due;
  logic self_due;
  logic idle;

  assign idle = !pending_i && !work_i;
  assign entry_ok = ready_i && idle && !fwd_valid && !held && (power_q == PowerUp || own_low);
  assign down_due = pd_en_i && (pd_count_q >= pd_idle_i);
  // While the REF owed after an exit waits for a slot, the rank may take
  // power-down instead.
  assign self_due = sr_allow_i && !slot_owed
                 && (sr_req_i || (sr_en_i && (sr_count_q >= sr_idle_i)));

  always_comb begin
    power_d  = power_q;
    own_d    = own_q;
    closed_d = closed_q;
    owed_d   = owed_q;

    // CKE follows every issued command of the rank, whoever asked for it
    if (maint_ack_i) begin
      unique case (ack_cmd_i)
        CmdPde: begin
          power_d = PowerDown;
          own_d   = (shown_q == ShownOwn);
        end
        CmdSre: begin
          power_d = PowerSelf;
          own_d   = (shown_q == ShownOwn);
        end
        CmdPdx, CmdSrx: begin
          power_d = PowerUp;
          own_d   = 1'b0;
        end
        default: ;
      endcase
      if (ack_cmd_i inside {CmdPrea, CmdRef, CmdSre}) closed_d = 1'b1;

      // A rank needs one REF between a self-refresh exit and the next entry
      if (ack_cmd_i == CmdSrx) owed_d = 1'b1;
      if (ack_cmd_i == CmdRef) owed_d = 1'b0;
    end
    if (act_i) closed_d = 1'b0;

    target_d = target_q;
    if (wake_next) begin
      target_d = TargetUp;
    end else if (entry_ok && self_due) begin
      target_d = TargetSelf;
    end else if (entry_ok && down_due && target_q == TargetUp && power_q == PowerUp) begin
      target_d = TargetDown;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // CKE is low out of reset and belongs to the init sequence
      power_q    <= PowerDown;
      own_q      <= 1'b0;
      target_q   <= TargetUp;
      shown_q    <= ShownNone;
      closed_q   <= 1'b1;
      owed_q     <= 1'b0;
      drop_ref_q <= 1'b0;
      drop_sys_q <= 1'b0;
      pd_count_q <= '0;
      sr_count_q <= '0;
    end else begin
      power_q    <= power_d;
      own_q      <= own_d;
      target_q   <= target_d;
      shown_q    <= shown_d;
      closed_q   <= closed_d;
      owed_q     <= owed_d;
      // A request seen in the cycle of its ack is stale
      drop_sys_q <= droppable && fwd_sys && !sys_ack_o;
      drop_ref_q <= droppable && !fwd_sys && ref_maint_i.valid && !ref_ack_o;

      if (!idle) begin
        pd_count_q <= '0;
        sr_count_q <= '0;
      end else begin
        if (pd_count_q != PdCountMax) pd_count_q <= pd_count_q + 16'd1;
        if (sr_count_q != SrCountMax) sr_count_q <= sr_count_q + 20'd1;
      end
    end
  end

  // ===========================================================================
  // tRFC left after a REF
  // ===========================================================================
  // Loaded at every REF of the rank, whoever asked for it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rfc_left_q <= '0;
    end else if (rfc_clear_i) begin
      rfc_left_q <= '0;
    end else if (maint_ack_i && ack_cmd_i == CmdRef) begin
      rfc_left_q <= rfc_wait_i;
    end else if (rfc_left_q != '0) begin
      rfc_left_q <= rfc_left_q - 8'd1;
    end
  end

  // ===========================================================================
  // DLL lock after a self-refresh exit
  // ===========================================================================
  // Counted from the SRX decision, one cycle longer than tXSDLL rounds up to,
  // so the refresh slot can tell that a scrub read would wait for the DLL.
  localparam int unsigned XsdllWidth = 10;

  logic [XsdllWidth-1:0] xsdll_q;
  logic [XsdllWidth-1:0] xsdll_cycles;

  assign xsdll_cycles = XsdllWidth'((12'(xsdll_i) + 12'(NumPhases - 1)) >> 2) + XsdllWidth'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xsdll_q <= '0;
    end else if (maint_ack_i && ack_cmd_i == CmdSrx) begin
      xsdll_q <= xsdll_cycles;
    end else if (xsdll_q != '0) begin
      xsdll_q <= xsdll_q - XsdllWidth'(1);
    end
  end

  assign xsdll_o = (xsdll_q != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic own_shown;
  logic exit_shown;

  assign own_shown  = maint_o.valid && shown_d == ShownOwn;
  assign exit_shown = maint_o.valid && is_exit(maint_o.cmd);

  `VD_ASSERT(a_ack_was_shown, maint_ack_i |-> shown_q != ShownNone, clk_i, rst_ni)
  `VD_ASSERT(a_one_ack, !(ref_ack_o && sys_ack_o), clk_i, rst_ni)
  `VD_ASSERT(a_drop_in_self, drop_ref_q || drop_sys_q |-> $past(power_q == PowerSelf && own_q),
             clk_i, rst_ni)
  `VD_ASSERT(a_hold_while_low, ready_i && low_o |-> hold_o, clk_i, rst_ni)
  `VD_ASSERT(a_own_only_low, own_q |-> power_q != PowerUp, clk_i, rst_ni)
  `VD_ASSERT(a_own_exit_when_low, own_shown && exit_shown |-> power_q != PowerUp, clk_i, rst_ni)
  `VD_ASSERT(a_command_when_up, maint_o.valid && !exit_shown && !foreign |-> power_q == PowerUp,
             clk_i, rst_ni)
  `VD_ASSERT(a_ref_before_self, own_shown && maint_o.cmd == CmdSre |-> !owed_q, clk_i, rst_ni)
  `VD_ASSERT(a_no_entry_before_slot, own_shown && hold_next_i |-> exit_shown, clk_i, rst_ni)
  `VD_ASSERT(a_no_entry_when_held, own_shown && held |-> exit_shown, clk_i, rst_ni)
  `VD_ASSERT(a_own_ref_without_slots, own_shown && maint_o.cmd == CmdRef |-> !slot_ref_i, clk_i,
             rst_ni)
  `VD_ASSERT(a_self_entry_allowed, own_shown && maint_o.cmd == CmdSre |-> sr_allow_i, clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_maint_known, maint_o.valid, clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_hold_known, hold_o, clk_i, rst_ni)
  `VD_ASSERT(a_issued_is_ack, ref_issued_o |-> ref_ack_o, clk_i, rst_ni)
  `VD_ASSERT(a_no_sys_in_scrub, scrub_i |-> shown_d != ShownSys, clk_i, rst_ni)
  // tREFPDEN is met only by the cycle a maintenance request waits after a
  // command of its rank, so a PDE never follows a REF in the next cycle
  `VD_ASSERT(a_pde_after_ref, maint_ack_i && ack_cmd_i == CmdPde |-> !$past
                              (maint_ack_i && ack_cmd_i == CmdRef), clk_i, rst_ni)
  `VD_ASSERT(a_no_entry_in_scrub, scrub_i && own_shown |-> exit_shown, clk_i, rst_ni)
  `VD_ASSERT(a_no_exit_for_work_in_rfc,
             rfc_wait && ready_i && !need && stay && target_q == TargetDown |-> !exit_shown, clk_i,
             rst_ni)
  `VD_ASSERT(
      a_exit_for_work_after_rfc,
      ready_i && quiet_i && own_low && power_q == PowerDown && pending_i && !held && rfc_left_q == '0 |-> exit_shown,
      clk_i, rst_ni)
  `VD_ASSERT(a_rfc_wait_only_down, rfc_wait |-> low_o && !self_o, clk_i, rst_ni)
  `VD_ASSERT(a_rfc_wait_soft, rfc_wait |-> soft_i, clk_i, rst_ni)
  `VD_ASSERT(a_rfc_held_wants, rfc_held |-> want_o, clk_i, rst_ni)

  // ===========================================================================
  // Cover points
  // ===========================================================================
  logic own_ack;

  assign own_ack = maint_ack_i && shown_q == ShownOwn;

  `VD_COVER(c_sr_entry_request, own_ack && ack_cmd_i == CmdSre && sr_req_i, clk_i, rst_ni)
  `VD_COVER(c_sr_entry_idle, own_ack && ack_cmd_i == CmdSre && !sr_req_i && sr_en_i, clk_i, rst_ni)
  `VD_COVER(c_sr_exit_request, own_ack && ack_cmd_i == CmdSrx && !sr_req_i && !sr_en_i, clk_i,
            rst_ni)
  `VD_COVER(c_sr_exit_idle, own_ack && ack_cmd_i == CmdSrx && !sr_req_i && sr_en_i, clk_i, rst_ni)
  `VD_COVER(c_exit_held_for_rfc, rfc_held, clk_i, rst_ni)
  `VD_COVER(c_exit_after_rfc_wait, own_ack && ack_cmd_i == CmdPdx && $past(rfc_wait && pending_i),
            clk_i, rst_ni)

endmodule
