// =============================================================================
// ref_arb_stub.sv : maintenance side of the arbiter, with random delays
// =============================================================================

module ref_arb_stub
  import vd_pkg::*;
  import vd_reg_pkg::*;
  import ref_tb_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  cfg_t                      cfg_i,
    input  maint_req_t [NumRanks-1:0] maint_i,
    input  logic       [NumRanks-1:0] hold_i,
    input  logic       [NumRanks-1:0] down_i,
    input  logic                      update_i,
    input  logic       [NumRanks-1:0] srx_i,
    input  logic       [NumRanks-1:0] late_prea_i,
    input  int                        late_pct_i,
    input  longint                    cycle_i,
    output logic       [NumRanks-1:0] maint_ack_o,
    output decision_t                 decision_o
);

  // ===========================================================================
  // Request seen by the arbiter
  // ===========================================================================
  // A rank that is down answers nothing but SRX, which raises CKE itself.
  // Every other command waits tXS after an SRX, whether it was decided here
  // or placed in the issue register by another unit (srx_i).
  // As in the arbiter, a request is registered for one cycle before it can be
  // decided, is skipped in the cycle after a command of its rank, and at most
  // one maintenance command is decided per cycle. Each request gets a
  // decision time between its earliest legal nCK and the latest nCK that the
  // slot length allows for it.
  maint_req_t [NumRanks-1:0] seen_q;
  logic       [NumRanks-1:0] hold_q;
  longint                    hold_start   [NumRanks];
  longint                    last_nck     [NumRanks] [16];
  bit                        tracked      [NumRanks];
  cmd_e                      tracked_cmd  [NumRanks];
  longint                    target       [NumRanks];
  int                        decided_prev;

  function automatic longint earliest_nck(input int r, input cmd_e cmd, input longint now);
    timing_t t;
    longint  at;
    t  = cfg_i.timing;
    at = 4 * now;
    unique case (cmd)
      CmdRef, CmdSre:
      at = (last_nck[r][int'(CmdPrea)] + t.rp > at) ? last_nck[r][int'(CmdPrea)] + t.rp : at;
      CmdZqcs:
      at = (last_nck[r][int'(CmdRef)] + t.rfc > at) ? last_nck[r][int'(CmdRef)] + t.rfc : at;
      CmdSrx:
      at = (last_nck[r][int'(CmdSre)] + t.ckesr > at) ? last_nck[r][int'(CmdSre)] + t.ckesr : at;
      default: ;
    endcase
    if (cmd != CmdSrx && last_nck[r][int'(CmdSrx)] + t.xs > at)
      at = last_nck[r][int'(CmdSrx)] + t.xs;
    return at;
  endfunction

  // Latest decision the slot arithmetic allows. In the update slot every
  // rank is held, so the arbiter takes each command at its first legal phase
  // and only the other ranks' maintenance commands come first. A rank in
  // late_prea_i takes its PREA there as late as T_close allows, as after a
  // write decided just before the slot.
  function automatic longint latest_nck(input int r, input cmd_e cmd, input longint early);
    timing_t t;
    longint  at;
    t = cfg_i.timing;
    if (update_i) begin
      if (cmd != CmdPrea || !late_prea_i[r]) return early;
      at = 4 * hold_start[r] + close_nck(t) - 4;
      return (at < early) ? early : at;
    end
    unique case (cmd)
      CmdPrea: begin
        at = 4 * hold_start[r] + close_nck(t) - 4 + PaWait;
        if (cfg_i.pwr.pd_en[r]) at += 4 * wake_cycles(cfg_i);
      end
      CmdRef, CmdSre: at = last_nck[r][int'(CmdPrea)] + imax(int'(t.rp), NextGap) + PaWait;
      CmdZqcs:        at = last_nck[r][int'(CmdRef)] + imax(int'(t.rfc), NextGap) + PaWait;
      default:        at = early + PaWait;
    endcase
    return (at < early) ? early : at;
  endfunction

  // State moves at the clock edge
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
      hold_q <= '0;
      decided_prev = -1;
      for (int r = 0; r < NumRanks; r++) begin
        tracked[r]    = 1'b0;
        hold_start[r] = 0;
        for (int k = 0; k < 16; k++) last_nck[r][k] = 0;
      end
    end else begin
      seen_q <= maint_i;
      hold_q <= hold_i;
      for (int r = 0; r < NumRanks; r++) begin
        if (hold_i[r] && !hold_q[r]) hold_start[r] = cycle_i;
        if (srx_i[r]) last_nck[r][int'(CmdSrx)] = 4 * cycle_i;
      end
      if (decision_o.valid) begin
        last_nck[decision_o.rank][int'(decision_o.cmd)] = decision_o.nck;
        tracked[decision_o.rank]                        = 1'b0;
      end
      decided_prev = decision_o.valid ? decision_o.rank : -1;
    end
  end

  // Decisions change only at the falling edge, so the design samples stable
  // acknowledges
  always @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_ack_o = '0;
      decision_o  = '{valid: 1'b0, rank: 0, cmd: CmdNop, nck: 0};
    end else begin
      int     pick;
      longint best;

      for (int r = 0; r < NumRanks; r++) begin
        if (!seen_q[r].valid) begin
          tracked[r] = 1'b0;
        end else if (r != decided_prev && (!tracked[r] || tracked_cmd[r] != seen_q[r].cmd)) begin
          longint early, late;
          early          = earliest_nck(r, seen_q[r].cmd, cycle_i);
          late           = latest_nck(r, seen_q[r].cmd, early);
          tracked[r]     = 1'b1;
          tracked_cmd[r] = seen_q[r].cmd;
          if (update_i && late_prea_i[r] && seen_q[r].cmd == CmdPrea) target[r] = late;
          else if ($urandom_range(99) < late_pct_i) target[r] = late;
          else target[r] = early + longint'($urandom_range(int'(late - early)));
        end
      end

      pick        = -1;
      best        = 0;
      maint_ack_o = '0;
      decision_o  = '{valid: 1'b0, rank: 0, cmd: CmdNop, nck: 0};
      for (int r = 0; r < NumRanks; r++) begin
        if (seen_q[r].valid && tracked[r] && (!down_i[r] || seen_q[r].cmd == CmdSrx) &&
            r != decided_prev &&
            target[r] / 4 <= cycle_i && (pick < 0 || target[r] < best)) begin
          pick = r;
          best = target[r];
        end
      end
      if (pick >= 0) begin
        maint_ack_o[pick] = 1'b1;
        decision_o.valid  = 1'b1;
        decision_o.rank   = pick;
        decision_o.cmd    = seen_q[pick].cmd;
        decision_o.nck    = (best / 4 == cycle_i) ? best : 4 * cycle_i;
      end
    end
  end

endmodule
