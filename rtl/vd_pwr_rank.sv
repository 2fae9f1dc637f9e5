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
    output logic       ref_own_o,
    output logic       ref_drop_o,
    input  maint_req_t sys_maint_i,
    input  logic       sys_hold_i,
    output logic       sys_ack_o,
    input  logic       upd_open_i,
    input  logic       hold_next_i,
    input  logic       slot_ref_i,
    input  logic       scrub_i,

    // Arbiter, and the acknowledge and command of its issue register
    output maint_req_t maint_o,
    output logic       hold_o,
    input  logic       maint_ack_i,
    input  cmd_e       ack_cmd_i,
    input  logic       enter_i,      // the acknowledge is of a PDE or SRE
    input  logic       exit_i,       // the acknowledge is of a PDX or SRX
    input  logic       act_i,
    input  logic       work_i,
    input  logic       pending_i,

    // Low-power handshake
    input  logic quiet_i,
    output logic want_o,
    output logic low_o,
    output logic self_o,
    output logic xsdll_o,
    output logic self_next_o,
    output logic xsdll_next_o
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

  // Source of a request, followed from the request register through the
  // arbiter's slot to the acknowledge in the issue register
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
  shown_e            req_src_q;
  shown_e            slot_src_q;
  shown_e            ack_src_q;
  maint_req_t        req_q;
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
  logic              low_now;

  assign ref_exit  = ready_i && ref_maint_i.valid && is_exit(ref_maint_i.cmd) && low_now;
  // Commit and init requests wait out an update slot, so nothing but the
  // slot's own commands reaches the DFI while a grant may be up. They also
  // wait from the start of a scrub slot to the end of its scrub phase,
  // because a PREA there would close the scrubbed row between its ACT and
  // its RD. A request taken into the register is decided two cycles later at
  // the earliest, so both waits start two cycles ahead of the slot.
  assign fwd_sys   = sys_maint_i.valid && !ref_exit && !upd_open_i && !scrub_i && !hold_next_i;
  assign fwd       = fwd_sys ? sys_maint_i : ref_maint_i;
  assign fwd_valid = fwd_sys || (ready_i && ref_maint_i.valid);
  assign own_low   = own_d && low_now;
  assign foreign   = !ready_i || (!own_d && low_now);

  // A rank in its own self-refresh refreshes itself and has every bank
  // closed, so these requests are acknowledged without a command.
  assign droppable = ready_i && own_low && (power_d == PowerSelf) && self_covers(fwd.cmd);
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
  assign rfc_wait   = soft_i && own_low && (power_d == PowerDown) && (rfc_left_q != '0);
  assign rfc_held   = rfc_wait && pending_i && !held;
  assign wake_other = !ready_i || need || (!stay && !held);
  assign wake       = wake_other || (pending_i && !rfc_wait && !held);

  // Work seen in the cycle in which the rank's own PDE reaches the issue
  // register counts as work in power-down. Only the target takes this.
  assign entering   = maint_ack_i && (ack_cmd_i == CmdPde) && (ack_src_q == ShownOwn);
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

  // The request is shown from the state with the acknowledge of the issue
  // register applied, so the register takes the next request in the cycle
  // after the decision. No entry is taken while another unit holds the
  // rank, nor in the two cycles before a hold starts, because the arbiter
  // would decide it in the hold's first cycle. With refresh slots running,
  // the REF owed before a self-refresh entry comes from the rank's next
  // slot, which keeps it apart from the REF of every other rank.
  logic entry_free;
  logic slot_owed;

  assign entry_free = !foreign && !wake && !held && !hold_next_i;
  assign slot_owed  = owed_d && slot_ref_i;

  always_comb begin
    show     = '0;
    show_src = ShownNone;

    if (foreign || power_d == PowerUp) begin
      if (fwd_valid) begin
        show     = fwd;
        show_src = fwd_sys ? ShownSys : ShownRef;
      end else if (entry_free && target_q == TargetDown) begin
        show     = own_req(CmdPde);
        show_src = ShownOwn;
      end else if (entry_free && target_q == TargetSelf && !slot_owed) begin
        show     = own_req(!closed_d ? CmdPrea : owed_d ? CmdRef : CmdSre);
        show_src = ShownOwn;
      end
    end else if (power_d == PowerDown) begin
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
  assign want_o = show.valid || rfc_held;

  // The register still holds the acknowledged request in the cycle its ack
  // reaches the issue register, so the ack masks it there.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q      <= '0;
      req_src_q  <= ShownNone;
      slot_src_q <= ShownNone;
      ack_src_q  <= ShownNone;
    end else begin
      req_q      <= quiet_i ? show : '0;
      req_src_q  <= quiet_i ? show_src : ShownNone;
      slot_src_q <= maint_o.valid ? req_src_q : ShownNone;
      ack_src_q  <= slot_src_q;
    end
  end

  assign maint_o = maint_ack_i ? '0 : req_q;

  // ===========================================================================
  // Holds and acknowledges
  // ===========================================================================
  // The hold reaches the arbiter's decision, so it comes from registers
  // alone, the issue register among them. It drops a cycle after a wake that
  // meets an entry not yet issued. A rank with CKE low is held whoever
  // lowered it, which also keeps normal commands from a rank that init never
  // woke. CKE is taken from the issue register's decoded entry and exit, as
  // low_now has it, without the decode of the acknowledged command.
  logic low_hold;
  logic own_hold;

  assign low_hold   = enter_i || (!exit_i && (power_q != PowerUp));
  assign own_hold   = ready_i && (low_hold || target_q != TargetUp);
  assign hold_o     = own_hold || ref_hold_i || sys_hold_i;
  // The refresh unit reads the acknowledge from its own issue register copy
  assign ref_own_o  = (ack_src_q == ShownRef);
  assign ref_drop_o = drop_ref_q;
  assign sys_ack_o  = (maint_ack_i && ack_src_q == ShownSys) || drop_sys_q;
  assign low_o      = low_now;
  assign self_o     = own_q && (power_q == PowerSelf);

  // ===========================================================================
  // Next state
  // ===========================================================================
  logic entry_ok;
  logic down_due;
  logic self_due;
  logic idle;

  assign idle = !pending_i && !work_i;
  assign entry_ok = ready_i && idle && !fwd_valid && !held && (power_d == PowerUp || own_low);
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
          own_d   = (ack_src_q == ShownOwn);
        end
        CmdSre: begin
          power_d = PowerSelf;
          own_d   = (ack_src_q == ShownOwn);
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
  end

  assign low_now = (power_d != PowerUp);

  always_comb begin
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
      closed_q   <= closed_d;
      owed_q     <= owed_d;
      // Every source shows its next request in the cycle of its ack
      drop_sys_q <= droppable && fwd_sys;
      drop_ref_q <= droppable && !fwd_sys && ref_maint_i.valid;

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
  // Counted from the SRX in the issue register, one cycle longer than tXSDLL
  // rounds up to, so the refresh slot can tell that a scrub read would wait
  // for the DLL. The refresh slot sees its PREA from the same register.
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

  // Both flags as they will be in the next cycle, for the refresh unit's
  // registered slot start
  assign self_next_o = own_d && (power_d == PowerSelf);
  assign xsdll_next_o = (maint_ack_i && ack_cmd_i == CmdSrx) ? (xsdll_cycles != '0)
                                                             : (xsdll_q > XsdllWidth'(1));

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic own_shown;
  logic exit_shown;

  assign own_shown  = quiet_i && show.valid && show_src == ShownOwn;
  assign exit_shown = quiet_i && show.valid && is_exit(show.cmd);

  `VD_ASSERT(a_ack_was_shown, maint_ack_i |-> ack_src_q != ShownNone, clk_i, rst_ni)
  `VD_ASSERT(a_low_hold_is_low, low_hold == low_now, clk_i, rst_ni)
  `VD_ASSERT(a_ack_masks_request, maint_ack_i |-> !maint_o.valid, clk_i, rst_ni)
  `VD_ASSERT(a_one_ack, !((maint_ack_i && ref_own_o || ref_drop_o) && sys_ack_o), clk_i, rst_ni)
  `VD_ASSERT(a_drop_in_self, drop_ref_q || drop_sys_q |-> $past(power_d == PowerSelf && own_d),
             clk_i, rst_ni)
  `VD_ASSERT(a_hold_while_low, ready_i && low_o |-> hold_o, clk_i, rst_ni)
  `VD_ASSERT(a_own_only_low, own_q |-> power_q != PowerUp, clk_i, rst_ni)
  `VD_ASSERT(a_own_exit_when_low, own_shown && exit_shown |-> power_d != PowerUp, clk_i, rst_ni)
  `VD_ASSERT(a_command_when_up,
             quiet_i && show.valid && !exit_shown && !foreign |-> power_d == PowerUp, clk_i, rst_ni)
  `VD_ASSERT(a_ref_before_self, own_shown && show.cmd == CmdSre |-> !owed_d, clk_i, rst_ni)
  `VD_ASSERT(a_no_entry_before_slot, own_shown && hold_next_i |-> exit_shown, clk_i, rst_ni)
  `VD_ASSERT(a_no_entry_when_held, own_shown && held |-> exit_shown, clk_i, rst_ni)
  `VD_ASSERT(a_own_ref_without_slots, own_shown && show.cmd == CmdRef |-> !slot_ref_i, clk_i,
             rst_ni)
  `VD_ASSERT(a_self_entry_allowed, own_shown && show.cmd == CmdSre |-> sr_allow_i, clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_maint_known, maint_o.valid, clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_hold_known, hold_o, clk_i, rst_ni)
  `VD_ASSERT(a_drop_not_issued, !(ref_drop_o && maint_ack_i && ref_own_o), clk_i, rst_ni)
  `VD_ASSERT(a_no_sys_in_scrub, scrub_i |-> show_src != ShownSys, clk_i, rst_ni)
  // tREFPDEN is met only by the cycles a maintenance request waits after a
  // command of its rank, so a PDE never follows a REF in the next cycle
  `VD_ASSERT(a_pde_after_ref, maint_ack_i && ack_cmd_i == CmdPde |-> !$past
                              (maint_ack_i && ack_cmd_i == CmdRef), clk_i, rst_ni)
  `VD_ASSERT(a_no_entry_in_scrub, scrub_i && own_shown |-> exit_shown, clk_i, rst_ni)
  `VD_ASSERT(a_no_exit_for_work_in_rfc,
             rfc_wait && ready_i && !need && stay && target_q == TargetDown |-> !exit_shown, clk_i,
             rst_ni)
  `VD_ASSERT(
      a_exit_for_work_after_rfc,
      ready_i && quiet_i && own_low && power_d == PowerDown && pending_i && !held && rfc_left_q == '0 |-> exit_shown,
      clk_i, rst_ni)
  `VD_ASSERT(a_rfc_wait_only_down, rfc_wait |-> low_o && !self_o, clk_i, rst_ni)
  `VD_ASSERT(a_rfc_wait_soft, rfc_wait |-> soft_i, clk_i, rst_ni)
  `VD_ASSERT(a_rfc_held_wants, rfc_held |-> want_o, clk_i, rst_ni)

  // ===========================================================================
  // Cover points
  // ===========================================================================
  logic own_ack;

  assign own_ack = maint_ack_i && ack_src_q == ShownOwn;

  `VD_COVER(c_sr_entry_request, own_ack && ack_cmd_i == CmdSre && sr_req_i, clk_i, rst_ni)
  `VD_COVER(c_sr_entry_idle, own_ack && ack_cmd_i == CmdSre && !sr_req_i && sr_en_i, clk_i, rst_ni)
  `VD_COVER(c_sr_exit_request, own_ack && ack_cmd_i == CmdSrx && !sr_req_i && !sr_en_i, clk_i,
            rst_ni)
  `VD_COVER(c_sr_exit_idle, own_ack && ack_cmd_i == CmdSrx && !sr_req_i && sr_en_i, clk_i, rst_ni)
  `VD_COVER(c_exit_held_for_rfc, rfc_held, clk_i, rst_ni)
  `VD_COVER(c_exit_after_rfc_wait, own_ack && ack_cmd_i == CmdPdx && $past(rfc_wait && pending_i),
            clk_i, rst_ni)

endmodule
