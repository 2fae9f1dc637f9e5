// =============================================================================
// vd_dp_scrub.sv : patrol scrubber in the refresh slot
// =============================================================================

`include "vd_assert.svh"

module vd_dp_scrub
  import vd_pkg::*;
  import vd_dp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the timing set and the scrub count are read
    input vd_reg_pkg::cfg_t cfg_i,
    // Decision of the previous cycle, of which only the commands, sources,
    // ranks and the ACT phase are read
    input issued_t          issued_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Refresh slot
    input  logic [NumRanks-1:0] start_i,
    input  logic [NumRanks-1:0] stop_i,
    output logic [NumRanks-1:0] busy_o,
    output logic [NumRanks-1:0] mode_o,

    // Candidates of the rank in scrub
    output cand_t cas_o,
    output cand_t pa_o,

    // Read outcome and the corrected line
    input  scrub_result_t                 result_i,
    input  logic          [LineWidth-1:0] line_i,
    output logic          [LineWidth-1:0] line_o,
    output logic                          idle_o
);

  localparam int unsigned WaitWidth = 7;
  localparam int unsigned CountWidth = $bits(cfg_i.refresh.scrub_count);

  // ===========================================================================
  // Own commands
  // ===========================================================================
  // The sequence acts on its own command in the issue register, and the
  // candidate just taken is hidden in that cycle, so the arbiter never takes
  // it twice.
  logic   own_pa;
  logic   own_cas;
  logic   act_issued;
  logic   pre_issued;
  logic   rd_issued;
  logic   wr_issued;
  phase_t act_phase;

  assign own_pa     = issued_i.pa.valid && issued_i.pa.src == SrcScrub;
  assign own_cas    = issued_i.cas.valid && issued_i.cas.src == SrcScrub;
  assign act_issued = own_pa && issued_i.pa.cmd == CmdAct;
  assign pre_issued = own_pa && issued_i.pa.cmd == CmdPre;
  assign rd_issued  = own_cas && issued_i.cas.cmd == CmdRd;
  assign wr_issued  = own_cas && issued_i.cas.cmd == CmdWr;
  assign act_phase  = issued_i.pa.phase;

  // ===========================================================================
  // Slot start
  // ===========================================================================
  rank_t start_rank;

  always_comb begin
    start_rank = '0;
    for (int r = 0; r < NumRanks; r++) begin
      if (start_i[r]) begin
        start_rank = rank_t'(r);
      end
    end
  end

  // ===========================================================================
  // Read outcome
  // ===========================================================================
  // The corrected line is kept until its rewrite. One line is in flight at a
  // time, so a single register serves and the RMW entries are never used.
  logic                 line_load;
  logic                 result_valid_q;
  logic                 rewrite_q;
  logic                 lost_q;
  logic [LineWidth-1:0] line_q;

  assign line_load = result_i.valid && result_i.corrected && !result_i.uncorrectable
                     && !result_i.lost;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      rewrite_q      <= 1'b0;
      lost_q         <= 1'b0;
    end else begin
      result_valid_q <= result_i.valid;
      rewrite_q      <= line_load;
      lost_q         <= result_i.valid && result_i.lost;
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_load) begin
      line_q <= line_i;
    end
  end

  assign line_o = line_q;

  // ===========================================================================
  // Abort point
  // ===========================================================================
  // A read still undecided this many cycles after scrub_stop rises is
  // dropped. The delay is the tRCD and level 2 wait of a read that T_line
  // holds, so a read decided by then still has its data, rewrite, PRE, REF,
  // tRFC and ZQCS inside the slot.
  typedef vd_reg_pkg::slot_nck_t slot_nck_t;

  slot_nck_t                 d_q;
  slot_nck_t                 rtw_d_q;
  slot_nck_t                 wtr_gap_q;
  slot_nck_t                 q_rd_q;
  slot_nck_t                 q_wr_q;
  slot_nck_t                 turn_gap_q;
  slot_nck_t                 turn_q;
  slot_nck_t                 read_nck_q;
  logic      [WaitWidth-1:0] abort_delay_q;
  logic      [WaitWidth-1:0] stop_run_q;
  logic                      aborting;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_q           <= '0;
      rtw_d_q       <= '0;
      wtr_gap_q     <= '0;
      q_rd_q        <= '0;
      q_wr_q        <= '0;
      turn_gap_q    <= '0;
      turn_q        <= '0;
      read_nck_q    <= '0;
      abort_delay_q <= '0;
    end else begin
      d_q <= vd_reg_pkg::slot_d(cfg_i.timing);
      rtw_d_q <= vd_reg_pkg::slot_rtw_d(cfg_i.timing);
      wtr_gap_q <= vd_reg_pkg::slot_wtr_gap(cfg_i.timing);
      q_rd_q <= vd_reg_pkg::slot_q_rd(cfg_i.timing);
      q_wr_q <= vd_reg_pkg::slot_q_wr(cfg_i.timing, d_q, rtw_d_q);
      turn_gap_q <= vd_reg_pkg::slot_turn_gap(cfg_i.timing, d_q, rtw_d_q, wtr_gap_q);
      turn_q <= vd_reg_pkg::slot_turn(q_rd_q, q_wr_q, turn_gap_q);
      read_nck_q <= vd_reg_pkg::slot_max(
          slot_nck_t'(cfg_i.timing.rcd), slot_nck_t'(8)
      ) + slot_nck_t'(NumRanks - 1) * turn_q + q_rd_q;
      abort_delay_q <= ((read_nck_q >> 2) > slot_nck_t'({WaitWidth{1'b1}})) ? '1
                       : WaitWidth'(read_nck_q >> 2);
    end
  end

  // ===========================================================================
  // Line sequence
  // ===========================================================================
  scrub_state_e                      state_q;
  scrub_state_e                      state_d;
  rank_t                             rank_q;
  rank_t                             rank_d;
  logic         [    CountWidth-1:0] left_q;
  logic         [    CountWidth-1:0] left_d;
  logic         [     WaitWidth-1:0] wait_q;
  logic         [     WaitWidth-1:0] wait_d;
  scrub_walk_t  [      NumRanks-1:0] walk_q;
  logic                              walk_step;
  scrub_walk_t                       walk_d;
  logic         [     WaitWidth-1:0] rcd_cycles;
  logic                              stopping;
  logic                              stop_q;
  logic                              act_shown_q;
  logic                              rd_shown_q;
  logic                              drop_q;
  logic                              drop_d;
  logic                              last_pre;
  logic         [ScrubWalkWidth-1:0] walk_mask_q;
  logic         [ScrubWalkWidth-1:0] walk_here;

  // Whole cycles from the ACT's own phase to tRCD. The read is offered one
  // cycle before that, because the arbiter registers candidates.
  assign rcd_cycles = WaitWidth'((9'(act_phase) + 9'(cfg_i.timing.rcd)) >> 2);
  assign stopping = stop_i[rank_q];
  assign aborting = stopping && (stop_run_q >= abort_delay_q);

  // The PRE decided in the previous cycle ends the slot's scrub
  assign last_pre   = (state_q == ScrubPre) && pre_issued
                      && (left_q == CountWidth'(1) || stop_q || drop_q);

  always_comb begin
    state_d   = state_q;
    rank_d    = rank_q;
    left_d    = left_q;
    wait_d    = wait_q;
    drop_d    = drop_q;
    walk_step = 1'b0;

    unique case (state_q)
      ScrubIdle: begin
        if (|start_i && cfg_i.refresh.scrub_count != '0) begin
          state_d = ScrubAct;
          rank_d  = start_rank;
          left_d  = cfg_i.refresh.scrub_count;
          drop_d  = 1'b0;
        end
      end

      // An ACT shown in the previous cycle may have been decided in this one,
      // so the scrub ends on a stop only once no ACT was shown.
      ScrubAct: begin
        if (act_issued) begin
          state_d = (rcd_cycles > WaitWidth'(3)) ? ScrubRcd : ScrubRead;
          wait_d  = rcd_cycles - WaitWidth'(3);
        end else if (stopping && !act_shown_q) begin
          state_d = ScrubIdle;
        end
      end
      // Past the abort point the line closes without its read, and the walk
      // stays on it for the next slot
      ScrubRcd: begin
        wait_d = wait_q - WaitWidth'(1);
        if (aborting) begin
          state_d = ScrubPre;
          drop_d  = 1'b1;
        end else if (wait_q <= WaitWidth'(1)) begin
          state_d = ScrubRead;
        end
      end
      ScrubRead: begin
        if (rd_issued) begin
          state_d = ScrubData;
        end else if (aborting && !rd_shown_q) begin
          state_d = ScrubPre;
          drop_d  = 1'b1;
        end
      end
      // A lost read is read again, so the walk stays on its line
      ScrubData: begin
        if (result_valid_q) begin
          state_d = rewrite_q ? ScrubWrite : ScrubPre;
          drop_d  = lost_q;
        end
      end
      ScrubWrite: begin
        if (wr_issued) begin
          state_d = ScrubPre;
        end
      end
      ScrubPre: begin
        if (pre_issued) begin
          walk_step = !drop_q;
          left_d    = left_q - CountWidth'(1);
          state_d   = last_pre ? ScrubIdle : ScrubAct;
        end
      end
      default: begin
        state_d = ScrubIdle;
      end
    endcase
  end

  // Next line of the rank, bank group first. The walk ends at the last row
  // of the device, and a position left beyond it by a commit folds back.
  // The row count is taken only between scrub phases, so a commit that
  // lands inside a phase cannot change the row of a line in flight.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_mask_q <= '1;
    end else if (state_q == ScrubIdle && start_i == '0) begin
      walk_mask_q <= {ScrubWalkWidth{1'b1}} >> cfg_i.refresh.scrub_rows;
    end
  end

  assign walk_here = ScrubWalkWidth'(walk_q[walk_step?rank_q : rank_d]) & walk_mask_q;
  assign walk_d    = walk_step ? scrub_walk_t'((walk_here + ScrubWalkWidth'(1)) & walk_mask_q)
                               : scrub_walk_t'(walk_here);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= ScrubIdle;
      rank_q      <= '0;
      left_q      <= '0;
      wait_q      <= '0;
      walk_q      <= '0;
      stop_q      <= 1'b0;
      act_shown_q <= 1'b0;
      rd_shown_q  <= 1'b0;
      drop_q      <= 1'b0;
      stop_run_q  <= '0;
    end else begin
      state_q     <= state_d;
      rank_q      <= rank_d;
      left_q      <= left_d;
      wait_q      <= wait_d;
      stop_q      <= stopping;
      act_shown_q <= pa_o.valid && pa_o.cmd == CmdAct;
      rd_shown_q  <= cas_o.valid && cas_o.cmd == CmdRd;
      drop_q      <= drop_d;
      if (|start_i || !stopping) begin
        stop_run_q <= '0;
      end else if (stop_run_q != '1) begin
        stop_run_q <= stop_run_q + WaitWidth'(1);
      end
      if (walk_step) begin
        walk_q[rank_q] <= walk_d;
      end
    end
  end

  // ===========================================================================
  // Candidates
  // ===========================================================================
  cand_t pa_d;
  cand_t pa_q;
  cand_t cas_d;
  cand_t cas_q;

  always_comb begin
    pa_d           = '0;
    pa_d.rank      = rank_d;
    pa_d.bg        = walk_d.bg;
    pa_d.ba        = walk_d.ba;
    pa_d.row       = walk_d.row;
    pa_d.col       = walk_d.col;
    pa_d.tag.scrub = 1'b1;
    cas_d          = pa_d;

    pa_d.valid     = (state_d == ScrubAct) || (state_d == ScrubPre);
    pa_d.cmd       = (state_d == ScrubAct) ? CmdAct : (state_d == ScrubPre) ? CmdPre : CmdNop;
    cas_d.valid    = (state_d == ScrubRead) || (state_d == ScrubWrite);
    cas_d.cmd      = (state_d == ScrubRead) ? CmdRd : (state_d == ScrubWrite) ? CmdWr : CmdNop;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pa_q  <= '0;
      cas_q <= '0;
    end else begin
      pa_q  <= pa_d;
      cas_q <= cas_d;
    end
  end

  // An ACT is withdrawn as soon as scrub_stop rises, so the last line can
  // start no later than the first cycle of scrub_stop.
  always_comb begin
    pa_o  = pa_q;
    cas_o = cas_q;
    if (pre_issued || act_issued || (pa_q.cmd == CmdAct && stop_i[pa_q.rank])) begin
      pa_o.valid = 1'b0;
    end
    if (rd_issued || wr_issued || (cas_q.cmd == CmdRd && aborting)) begin
      cas_o.valid = 1'b0;
    end
  end

  // ===========================================================================
  // Slot outputs
  // ===========================================================================
  always_comb begin
    busy_o = '0;
    if (state_q != ScrubIdle && !last_pre) begin
      busy_o[rank_q] = 1'b1;
    end
  end

  assign mode_o = busy_o;
  assign idle_o = (state_q == ScrubIdle) && !result_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `VD_ASSERT_ONEHOT0(a_start_onehot, start_i, clk_i, rst_ni)
  `VD_ASSERT(a_start_when_idle, |start_i |-> state_q == ScrubIdle, clk_i, rst_ni)
  `VD_ASSERT(a_result_expected, result_i.valid |-> state_q == ScrubData, clk_i, rst_ni)
  `VD_ASSERT(a_act_expected, act_issued |-> state_q == ScrubAct && issued_i.pa.rank == rank_q,
             clk_i, rst_ni)
  `VD_ASSERT(a_pre_expected, pre_issued |-> state_q == ScrubPre && issued_i.pa.rank == rank_q,
             clk_i, rst_ni)
  `VD_ASSERT(a_rd_expected, rd_issued |-> state_q == ScrubRead && issued_i.cas.rank == rank_q,
             clk_i, rst_ni)
  `VD_ASSERT(a_wr_expected, wr_issued |-> state_q == ScrubWrite && issued_i.cas.rank == rank_q,
             clk_i, rst_ni)
  `VD_ASSERT(
      a_ends_precharged,
      state_q != ScrubIdle && state_d == ScrubIdle |-> state_q == ScrubAct || state_q == ScrubPre,
      clk_i, rst_ni)
  `VD_ASSERT(a_no_act_after_stop, act_issued |-> !$past(stopping, 2), clk_i, rst_ni)

  // While the scrubber works on a rank, the rank's own traffic and its
  // maintenance commands are held, so no port write can fall between a scrub
  // read and its rewrite. The decision in the issue register is checked
  // against the busy ranks of its own cycle.
`ifndef VD_NO_ASSERT
  logic [NumRanks-1:0] busy_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_past_q <= '0;
    end else begin
      busy_past_q <= busy_o;
    end
  end
`endif

  `VD_ASSERT(
      a_rank_quiet_cas,
      !(issued_i.cas.valid && issued_i.cas.src != SrcScrub && busy_past_q[issued_i.cas.rank]),
      clk_i, rst_ni)
  `VD_ASSERT(a_rank_quiet_pa,
             !(issued_i.pa.valid && issued_i.pa.src != SrcScrub && busy_past_q[issued_i.pa.rank]),
             clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_slot_known, {start_i, stop_i, result_i.valid}, clk_i, rst_ni)

  `VD_ASSERT(a_no_read_after_abort, rd_issued |-> !$past(aborting, 2), clk_i, rst_ni)
  `VD_ASSERT(a_mask_held_in_phase, state_q != ScrubIdle |=> $stable(walk_mask_q), clk_i, rst_ni)
  `VD_ASSERT(a_drop_keeps_walk, drop_q && pre_issued |-> !walk_step, clk_i, rst_ni)

  `VD_COVER(c_rewrite, wr_issued, clk_i, rst_ni)
  `VD_COVER(c_abort, state_q == ScrubRead && state_d == ScrubPre, clk_i, rst_ni)
  `VD_COVER(c_stop_early, state_q == ScrubAct && stopping && left_q != '0, clk_i, rst_ni)

  `VD_COVER(c_scrub_ce,
            result_i.valid && result_i.corrected && !result_i.uncorrectable && !result_i.lost,
            clk_i, rst_ni)
  `VD_COVER(c_scrub_ue, result_i.valid && result_i.uncorrectable && !result_i.lost, clk_i, rst_ni)

endmodule
