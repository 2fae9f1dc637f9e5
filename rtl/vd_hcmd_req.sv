// =============================================================================
// vd_hcmd_req.sv : one hard requestor, open-row command sequence
// =============================================================================

`include "vd_assert.svh"

module vd_hcmd_req
  import vd_pkg::*;
#(
  parameter int unsigned PortId = 0
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [7:0] cl_i,
    input logic [7:0] cwl_i,

    // Request from the map
    input  dram_req_t req_i,
    input  logic      req_valid_i,
    output logic      req_ready_o,
    input  logic      lookup_open_i,
    input  row_t      lookup_row_i,

    // Head command and the issue register
    output cand_t     head_o,
    output cand_t     head_early_o,
    // The acknowledge, the CAS row and the PRE/ACT column and tag play no part here
    /* verilator lint_off UNUSEDSIGNAL */
    input  issued_t   issued_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  rmw_done_t rmw_done_i,

    // Completion and status
    output logic             done_o,
    output req_type_e        kind_o,
    output logic      [15:0] cycles_o,
    output logic             start_o,
    output logic             busy_o
);

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef enum logic [1:0] {
    StIdle,
    StCmd,
    StRmwWait
  } state_e;

  typedef enum logic [1:0] {
    BankClosed,
    BankMiss,
    BankHit
  } bank_e;

  localparam int unsigned RemainWidth = 8;
  localparam logic [15:0] CyclesMax = '1;

  state_e state_q, state_d;
  bank_e bank_q, bank_d;
  dram_req_t req_q, req_d;
  logic rmw_q, rmw_d;
  logic step_write_q, step_write_d;
  req_type_e kind_q, kind_d;
  logic [15:0] elapsed_q, elapsed_d;
  logic [RemainWidth-1:0] remain_q, remain_d;
  cand_t head_q, head_d;

  // ===========================================================================
  // Issue register
  // ===========================================================================
  // The register holds the decision of the previous cycle, which the request
  // state below has not taken yet. It is applied on top of that state, both
  // to the next state and to the head offered in this cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  issue_t issued_cas;
  issue_t issued_pa;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   cas_pop;
  logic   pa_pop;
  logic   prea_held;
  logic   rmw_done_own;

  assign issued_cas = issued_i.cas;
  assign issued_pa = issued_i.pa;
  assign cas_pop = issued_cas.valid && (issued_cas.src == SrcHard) &&
                   (issued_cas.id == PoolIdxWidth'(PortId));
  assign pa_pop = issued_pa.valid && (issued_pa.src == SrcHard) &&
                  (issued_pa.id == PoolIdxWidth'(PortId));
  assign prea_held = issued_pa.valid && (issued_pa.cmd == CmdPrea) &&
                     (issued_pa.rank == req_q.rank);
  assign rmw_done_own = rmw_done_i.valid && (rmw_done_i.idx == RmwIdxWidth'(PortId));

  // The scrubber may open and close rows in the port's bank during a refresh
  // slot, so a foreign PRE or ACT there moves the bank state like our own.
  logic foreign_hit;
  logic foreign_pre;
  logic foreign_act;

  assign foreign_hit = issued_pa.valid && !pa_pop && (issued_pa.rank == req_q.rank) &&
                       (issued_pa.bg == req_q.bg) && (issued_pa.ba == req_q.ba);
  assign foreign_pre = foreign_hit && (issued_pa.cmd == CmdPre);
  assign foreign_act = foreign_hit && (issued_pa.cmd == CmdAct);

  // Own CAS: the last one ends the request, an RMW read waits for its line
  state_e state_now;
  logic   cas_held;
  logic   rmw_read;
  logic   cas_last;

  assign cas_held  = cas_pop && (state_q == StCmd);
  assign rmw_read  = rmw_q && !step_write_q;
  assign cas_last  = cas_held && !rmw_read;
  assign state_now = !cas_held ? state_q : rmw_read ? StRmwWait : StIdle;

  // ===========================================================================
  // Data end after a CAS
  // ===========================================================================
  // The last beat of a CAS on phase p ends (p + CL|CWL + 4) nCK after the start
  // of its DFI cycle, which is CmdDelay cycles after the decision. The next
  // line is taken from the cycle after the last CAS decision, so the latency
  // is computed then from the phase in the issue register instead of counted
  // down to the end. The remaining count only keeps the port busy until its
  // data is over.
  logic [RemainWidth-1:0] remain_phase[NumPhases];
  logic [RemainWidth-1:0] remain_now;
  logic [            8:0] data_lat;
  logic [           16:0] latency_sum;

  assign data_lat    = {1'b0, step_write_q ? cwl_i : cl_i};
  assign remain_now  = remain_phase[issued_cas.phase];
  assign latency_sum = {1'b0, elapsed_q} + 17'(remain_now);

  for (genvar p = 0; p < NumPhases; p++) begin : g_remain
    assign remain_phase[p] = RemainWidth'((data_lat + 9'(p + 3)) >> 2) + RemainWidth'(CmdDelay - 1);
  end

  // ===========================================================================
  // Bank state of a new request
  // ===========================================================================
  // The lookup holds every PRE, ACT and PREA decided before this cycle. A PREA
  // decided in this cycle reaches the request from the issue register in the
  // next one.
  bank_e bank_new;
  logic  open_new;

  assign open_new = lookup_open_i && (lookup_row_i == req_i.row);

  always_comb begin
    if (!lookup_open_i) begin
      bank_new = BankClosed;
    end else if (open_new) begin
      bank_new = BankHit;
    end else begin
      bank_new = BankMiss;
    end
  end

  // ===========================================================================
  // Request state
  // ===========================================================================
  always_comb begin
    state_d      = state_now;
    bank_d       = bank_q;
    req_d        = req_q;
    rmw_d        = rmw_q;
    step_write_d = step_write_q;
    kind_d       = kind_q;
    remain_d     = cas_last ? remain_now : remain_q;
    if (!cas_last && remain_q != '0) begin
      remain_d = remain_q - 1'b1;
    end
    elapsed_d = (elapsed_q == CyclesMax) ? elapsed_q : elapsed_q + 16'd1;

    // scrub command, own PRE and ACT, PREA of the rank
    if (foreign_pre) begin
      bank_d = BankClosed;
    end
    if (foreign_act) begin
      bank_d = (issued_pa.row == req_q.row) ? BankHit : BankMiss;
    end
    if (pa_pop) begin
      bank_d = (head_q.cmd == CmdAct) ? BankHit : BankClosed;
    end
    if (prea_held) begin
      bank_d = BankClosed;
    end

    unique case (state_now)
      StIdle: begin
        elapsed_d = 16'd1;
        if (req_valid_i) begin
          state_d      = StCmd;
          bank_d       = bank_new;
          req_d        = req_i;
          rmw_d        = req_i.write && req_i.partial;
          step_write_d = req_i.write && !req_i.partial;
          kind_d       = req_type_e'({req_i.write, !open_new});
        end
      end

      StCmd: begin
      end

      StRmwWait: begin
        if (rmw_done_own) begin
          if (rmw_done_i.uncorrectable) begin
            state_d = StIdle;
          end else begin
            state_d      = StCmd;
            step_write_d = 1'b1;
          end
        end
      end

      default: state_d = StIdle;
    endcase
  end

  // ===========================================================================
  // Head command
  // ===========================================================================
  // The head after the next state and the head that follows it once its own
  // command issues. The second one is offered while that command sits in the
  // issue register, so the offered head costs one select.
  logic next_valid_q, next_valid_d;
  cmd_e next_cmd_q, next_cmd_d;

  always_comb begin
    head_d             = '0;
    head_d.valid       = (state_d == StCmd);
    head_d.rank        = req_d.rank;
    head_d.bg          = req_d.bg;
    head_d.ba          = req_d.ba;
    head_d.row         = req_d.row;
    head_d.col         = req_d.col;
    head_d.tag.port    = port_t'(PortId);
    head_d.tag.slot    = req_d.slot;
    head_d.tag.rmw     = rmw_d;
    head_d.tag.rmw_idx = RmwIdxWidth'(PortId);
    head_d.tag.scrub   = 1'b0;

    unique case (bank_d)
      BankClosed: head_d.cmd = CmdAct;
      BankMiss:   head_d.cmd = CmdPre;
      default:    head_d.cmd = step_write_d ? CmdWr : CmdRd;
    endcase

    // PRE is followed by ACT, ACT by the CAS, a CAS by nothing
    next_valid_d = head_d.valid && (bank_d != BankHit);
    next_cmd_d   = (bank_d == BankMiss) ? CmdAct : step_write_d ? CmdWr : CmdRd;
  end

  // The arbiter takes the register alone and applies the issue register
  // itself, which keeps the decode of the issue copy off its evaluation
  assign head_early_o = head_q;

  always_comb begin
    head_o = head_q;
    if (cas_pop || pa_pop) begin
      head_o.valid = next_valid_q;
      head_o.cmd   = next_cmd_q;
    end
    if (prea_held) begin
      head_o.cmd = CmdAct;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      bank_q       <= BankClosed;
      req_q        <= '0;
      rmw_q        <= 1'b0;
      step_write_q <= 1'b0;
      kind_q       <= ReqOpenRd;
      elapsed_q    <= '0;
      remain_q     <= '0;
      head_q       <= '0;
      next_valid_q <= 1'b0;
      next_cmd_q   <= CmdNop;
    end else begin
      state_q      <= state_d;
      bank_q       <= bank_d;
      req_q        <= req_d;
      rmw_q        <= rmw_d;
      step_write_q <= step_write_d;
      kind_q       <= kind_d;
      elapsed_q    <= elapsed_d;
      remain_q     <= remain_d;
      head_q       <= head_d;
      next_valid_q <= next_valid_d;
      next_cmd_q   <= next_cmd_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign req_ready_o = (state_q == StIdle) || cas_last;
  assign start_o     = req_valid_i && req_ready_o;
  assign busy_o      = (state_q != StIdle) || (remain_q != '0);
  assign done_o      = cas_last;
  assign kind_o      = kind_q;
  assign cycles_o    = (elapsed_q == CyclesMax || latency_sum[16]) ? CyclesMax : latency_sum[15:0];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic head_cas;
  logic head_pa;
  logic cas_matches_head;
  logic pa_matches_head;
  logic foreign_cmd;

  assign head_cas = head_q.valid && (head_q.cmd == CmdRd || head_q.cmd == CmdWr);
  assign head_pa = head_q.valid && (head_q.cmd == CmdAct || head_q.cmd == CmdPre);
  assign cas_matches_head = (issued_cas.cmd == head_q.cmd) && (issued_cas.rank == head_q.rank) &&
                            (issued_cas.bg == head_q.bg) && (issued_cas.ba == head_q.ba) &&
                            (issued_cas.col == head_q.col) && (issued_cas.tag == head_q.tag);
  assign pa_matches_head = (issued_pa.cmd == head_q.cmd) && (issued_pa.rank == head_q.rank) &&
                           (issued_pa.bg == head_q.bg) && (issued_pa.ba == head_q.ba) &&
                           (issued_pa.cmd != CmdAct || issued_pa.row == head_q.row);
  assign foreign_cmd = (foreign_pre || foreign_act) && (issued_pa.src != SrcScrub);

  `VD_ASSERT_KNOWN(a_head_valid_known, head_o.valid, clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_ready_known, req_ready_o, clk_i, rst_ni)
  `VD_ASSERT_HANDSHAKE(a_req, req_valid_i, req_ready_o, req_i, clk_i, rst_ni)
  `VD_ASSERT(a_req_port, !start_o || req_i.port == port_t'(PortId), clk_i, rst_ni)
  `VD_ASSERT(a_cas_pop_head, !cas_pop || (head_cas && cas_matches_head), clk_i, rst_ni)
  `VD_ASSERT(a_pa_pop_head, !pa_pop || (head_pa && pa_matches_head), clk_i, rst_ni)
  `VD_ASSERT(a_one_pop, !(cas_pop && pa_pop), clk_i, rst_ni)
  `VD_ASSERT(a_no_cas_with_prea, !(cas_pop && prea_held), clk_i, rst_ni)
  `VD_ASSERT(a_rmw_done_expected, !rmw_done_own || state_q == StRmwWait, clk_i, rst_ni)
  `VD_ASSERT(a_head_cas_bank_hit, !head_cas || bank_q == BankHit, clk_i, rst_ni)
  `VD_ASSERT(a_no_foreign_cmd, !(busy_o && foreign_cmd), clk_i, rst_ni)
  `VD_ASSERT(a_no_cas_in_scrub, !(cas_pop && (foreign_pre || foreign_act)), clk_i, rst_ni)

  // The offered head is never a command that the issue register already holds
  `VD_ASSERT(a_cas_not_offered, !(cas_pop && head_o.valid), clk_i, rst_ni)
  `VD_ASSERT(a_pa_not_offered, !(pa_pop && head_o.valid && head_o.cmd == issued_pa.cmd), clk_i,
             rst_ni)

endmodule
