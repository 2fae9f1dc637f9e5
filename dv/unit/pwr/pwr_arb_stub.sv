// =============================================================================
// pwr_arb_stub.sv : arbiter and front end model with random delays
// =============================================================================

module pwr_arb_stub
  import vd_pkg::*;
  import vd_reg_pkg::*;
  import pwr_tb_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  cfg_t                      cfg_i,
    input  longint                    cycle_i,
    input  maint_req_t [NumRanks-1:0] maint_i,
    input  logic       [NumRanks-1:0] hold_i,
    input  logic       [NumRanks-1:0] work_i,
    input  logic       [NumRanks-1:0] scrub_i,
    output logic       [NumRanks-1:0] maint_ack_o,
    output issue_t                    cas_issue_o,
    output issue_t                    pa_issue_o
);

  // Longest random wait of a maintenance request before it may be decided
  localparam int MaxLate = 3;

  // ===========================================================================
  // Rank state, in nCK
  // ===========================================================================
  // The rules are those the timing tracker applies to maintenance and to
  // the first commands after an exit. Bank timing does not matter here.
  // The state changes by nonblocking assignment only, so every process that
  // reads this cycle's decision at the clock edge sees the same one.
  cke_e                      cke        [NumRanks];
  longint                    last_pde   [NumRanks];
  longint                    last_pdx   [NumRanks];
  longint                    last_sre   [NumRanks];
  longint                    last_srx   [NumRanks];
  longint                    last_rise  [NumRanks];
  longint                    last_rd    [NumRanks];
  longint                    last_wr    [NumRanks];
  longint                    last_ref   [NumRanks];
  longint                    last_zqcs  [NumRanks];
  longint                    last_prea  [NumRanks];
  logic       [NumBanks-1:0] open_q     [NumRanks];

  // Request registered one cycle, as in the arbiter
  maint_req_t [NumRanks-1:0] slot_q;
  logic       [NumRanks-1:0] touched_q;
  logic       [NumRanks-1:0] touched_qq;
  int                        late_q     [NumRanks];
  int                        pick_q;
  int                        pa_ptr_q;
  bit                        write_q;
  int                        bank_q;
  bit                        pre_q;

  // A PDE may fall inside tRFC, every other command waits for it
  function automatic longint exit_gap(input int r, input bit read, input bit refresh);
    timing_t t;
    longint  at;
    t  = cfg_i.timing;
    at = lmax(last_pdx[r] + longint'(t.xp), last_srx[r] + (read ? t.xsdll : t.xs));
    at = lmax(at, last_zqcs[r] + longint'(t.zqcs));
    return refresh ? lmax(at, last_ref[r] + longint'(t.rfc)) : at;
  endfunction

  // Earliest nCK of a command, or Never when the state forbids it
  function automatic longint earliest(input int r, input cmd_e cmd);
    timing_t t;
    longint  at;
    t  = cfg_i.timing;
    at = exit_gap(r, cmd == CmdRd, cmd != CmdPde);
    unique case (cmd)
      CmdPde: begin
        if (cke[r] != CkeUp) return Never;
        at = lmax(at, lmax(last_rd[r] + longint'(t.rdpden), last_wr[r] + longint'(t.wrpden)));
        at = lmax(at, last_rise[r] + longint'(t.cke));
      end
      CmdSre: begin
        if (cke[r] != CkeUp || open_q[r] != '0) return Never;
        at = lmax(at, lmax(last_prea[r] + longint'(t.rp), last_rise[r] + longint'(t.cke)));
        at = lmax(at, lmax(last_rd[r] + longint'(t.rdpden), last_wr[r] + longint'(t.wrpden)));
      end
      CmdPdx: begin
        if (cke[r] != CkeDown) return Never;
        at = last_pde[r] + longint'(t.cke);
      end
      CmdSrx: begin
        if (cke[r] != CkeSelf) return Never;
        at = last_sre[r] + longint'(t.ckesr);
      end
      CmdRef, CmdZqcs, CmdZqcl, CmdMrs: begin
        if (cke[r] != CkeUp || open_q[r] != '0) return Never;
        at = lmax(at, last_prea[r] + longint'(t.rp));
      end
      CmdAct: begin
        if (cke[r] != CkeUp) return Never;
        at = lmax(at, last_prea[r] + longint'(t.rp));
      end
      default: begin
        if (cke[r] != CkeUp) return Never;
      end
    endcase
    return at;
  endfunction

  // First phase of this cycle at or after an nCK, 4 when none
  function automatic int phase_at(input longint at, input int taken);
    for (int p = 0; p < NumPhases; p++) begin
      if (at != Never && 4 * cycle_i + p >= at && p != taken) return p;
    end
    return NumPhases;
  endfunction

  // ===========================================================================
  // Decision of the current cycle
  // ===========================================================================
  always_comb begin
    int cas_phase;
    int cas_rank;

    cas_issue_o = '0;
    pa_issue_o  = '0;
    maint_ack_o = '0;
    cas_phase   = NumPhases;
    cas_rank    = -1;

    // CAS of a rank with work, an open bank and no hold
    for (int i = 0; i < NumRanks && cas_rank < 0; i++) begin
      int   r;
      cmd_e cmd;
      r   = (pick_q + i) % NumRanks;
      cmd = write_q ? CmdWr : CmdRd;
      if (work_i[r] && !hold_i[r] && open_q[r] != '0) begin
        cas_phase = phase_at(earliest(r, cmd), NumPhases);
        if (cas_phase < NumPhases) begin
          cas_rank          = r;
          cas_issue_o.valid = 1'b1;
          cas_issue_o.cmd   = cmd;
          cas_issue_o.phase = phase_t'(cas_phase);
          cas_issue_o.rank  = rank_t'(r);
          cas_issue_o.src   = SrcHard;
          for (int b = 0; b < NumBanks; b++) begin
            if (open_q[r][b]) {cas_issue_o.bg, cas_issue_o.ba} = bank_t'(b);
          end
        end
      end
    end

    // Scrub reads of a rank in its scrub phase, now and then, while the
    // rank is held
    for (int r = 0; r < NumRanks && cas_rank < 0; r++) begin
      if (scrub_i[r] && cke[r] == CkeUp && (cycle_i % 7) == 0) begin
        cas_phase = phase_at(earliest(r, CmdRd), NumPhases);
        if (cas_phase < NumPhases) begin
          cas_rank          = r;
          cas_issue_o.valid = 1'b1;
          cas_issue_o.cmd   = CmdRd;
          cas_issue_o.phase = phase_t'(cas_phase);
          cas_issue_o.rank  = rank_t'(r);
          cas_issue_o.src   = SrcScrub;
        end
      end
    end

    // One PRE, ACT or maintenance command, round-robin over the ranks. A
    // maintenance request takes its rank's place, waits out two cycles after
    // any command of its rank and never meets a CAS of it.
    for (int i = 0; i < NumRanks && !pa_issue_o.valid; i++) begin
      int   r;
      int   p;
      cmd_e cmd;
      r = (pa_ptr_q + i) % NumRanks;
      if (slot_q[r].valid) begin
        if (late_q[r] == 0 && !touched_q[r] && !touched_qq[r] && r != cas_rank) begin
          p = phase_at(earliest(r, slot_q[r].cmd), cas_phase);
          if (p < NumPhases) begin
            pa_issue_o.valid = 1'b1;
            pa_issue_o.cmd   = slot_q[r].cmd;
            pa_issue_o.phase = phase_t'(p);
            pa_issue_o.rank  = rank_t'(r);
            pa_issue_o.bg    = slot_q[r].bg;
            pa_issue_o.ba    = slot_q[r].ba;
            pa_issue_o.row   = slot_q[r].row;
            pa_issue_o.src   = SrcMaint;
            maint_ack_o[r]   = 1'b1;
          end
        end
      end else if (work_i[r] && !hold_i[r] && r != cas_rank) begin
        cmd = (open_q[r] == '0) ? CmdAct : (pre_q ? CmdPre : CmdNop);
        if (cmd != CmdNop) begin
          p = phase_at(earliest(r, cmd), cas_phase);
          if (p < NumPhases) begin
            pa_issue_o.valid = 1'b1;
            pa_issue_o.cmd   = cmd;
            pa_issue_o.phase = phase_t'(p);
            pa_issue_o.rank  = rank_t'(r);
            pa_issue_o.src   = SrcSoft;
            if (cmd == CmdAct) begin
              {pa_issue_o.bg, pa_issue_o.ba} = bank_t'(bank_q);
            end else begin
              for (int b = 0; b < NumBanks; b++) begin
                if (open_q[r][b]) {pa_issue_o.bg, pa_issue_o.ba} = bank_t'(b);
              end
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // State update
  // ===========================================================================
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NumRanks; r++) begin
        cke[r]       <= CkeDown;
        last_pde[r]  <= Never;
        last_pdx[r]  <= Never;
        last_sre[r]  <= Never;
        last_srx[r]  <= Never;
        last_rise[r] <= Never;
        last_rd[r]   <= Never;
        last_wr[r]   <= Never;
        last_ref[r]  <= Never;
        last_zqcs[r] <= Never;
        last_prea[r] <= Never;
        open_q[r]    <= '0;
        late_q[r]    <= 0;
      end
      slot_q     <= '0;
      touched_q  <= '0;
      touched_qq <= '0;
      pick_q     <= 0;
      pa_ptr_q   <= 0;
      write_q    <= 1'b0;
      bank_q     <= 0;
      pre_q      <= 1'b0;
    end else begin
      longint nck;

      if (cas_issue_o.valid) begin
        nck = 4 * cycle_i + cas_issue_o.phase;
        if (cas_issue_o.cmd == CmdRd) last_rd[cas_issue_o.rank] <= nck;
        else last_wr[cas_issue_o.rank] <= nck;
      end

      if (pa_issue_o.valid) begin
        int r;
        r   = int'(pa_issue_o.rank);
        nck = 4 * cycle_i + pa_issue_o.phase;
        unique case (pa_issue_o.cmd)
          CmdPde: begin
            cke[r]      <= CkeDown;
            last_pde[r] <= nck;
          end
          CmdSre: begin
            cke[r]      <= CkeSelf;
            last_sre[r] <= nck;
            last_ref[r] <= nck;
          end
          CmdPdx: begin
            cke[r]       <= CkeUp;
            last_pdx[r]  <= nck;
            last_rise[r] <= nck;
          end
          CmdSrx: begin
            cke[r]       <= CkeUp;
            last_srx[r]  <= nck;
            last_rise[r] <= nck;
          end
          CmdPrea: begin
            open_q[r]    <= '0;
            last_prea[r] <= nck;
          end
          CmdPre:  open_q[r][{pa_issue_o.bg, pa_issue_o.ba}] <= 1'b0;
          CmdAct:  open_q[r][{pa_issue_o.bg, pa_issue_o.ba}] <= 1'b1;
          CmdRef:  last_ref[r] <= nck;
          CmdZqcs: last_zqcs[r] <= nck;
          default: ;
        endcase
      end

      // A new request waits a random time, a held one keeps its count
      for (int r = 0; r < NumRanks; r++) begin
        if (maint_i[r] != slot_q[r]) late_q[r] <= $urandom_range(0, MaxLate);
        else if (late_q[r] > 0) late_q[r] <= late_q[r] - 1;
        touched_q[r] <= (cas_issue_o.valid && int'(cas_issue_o.rank) == r) ||
                        (pa_issue_o.valid && int'(pa_issue_o.rank) == r);
      end
      slot_q     <= maint_i;
      touched_qq <= touched_q;
      pick_q     <= $urandom_range(0, NumRanks - 1);
      if (pa_issue_o.valid) pa_ptr_q <= (int'(pa_issue_o.rank) + 1) % NumRanks;
      write_q <= $urandom_range(0, 1);
      bank_q  <= $urandom_range(0, NumBanks - 1);
      pre_q   <= ($urandom_range(0, 15) == 0);
    end
  end

endmodule
