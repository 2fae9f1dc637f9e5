// =============================================================================
// vd_csr_commit.sv : commit checks, quiesce and skip-init sequences
// =============================================================================

`include "vd_assert.svh"

module vd_csr_commit
  import vd_pkg::*;
  import vd_reg_pkg::*;
  import vd_csr_pkg::port_facts_t;
  import vd_csr_pkg::rank_facts_t;
(
    input logic clk_i,
    input logic rst_ni,

    // Configuration copies. The checks read only some fields of the shadow.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                shadow_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [NumRanks-1:0] rank_hard_i,
    output logic                copy_o,

    // Requests from CTRL, and the state of the init player
    input logic                commit_i,
    input logic                skip_init_i,
    input logic                player_busy_i,
    input logic                player_done_i,
    input logic [NumRanks-1:0] player_up_i,

    // Quiesce and maintenance
    output logic                      stop_o,
    input  logic                      drained_i,
    output maint_req_t [NumRanks-1:0] maint_o,
    input  logic       [NumRanks-1:0] maint_ack_i,
    output logic       [NumRanks-1:0] hold_o,
    output logic       [NumRanks-1:0] hold_next_o,
    output logic                      dram_reset_n_o,

    // Status
    output logic                        busy_o,
    output commit_code_e                code_o,
    output logic                        init_busy_o,
    output logic                        init_done_o,
    output logic                        commit_end_o,
    output logic                        init_end_o,
    output logic         [NumRanks-1:0] rank_down_o
);

  // Write data latency limits, tphy_wrlat + tphy_wrdata in nCK. The encoded
  // line reaches the DFI block one cycle after the write command, so its
  // first beat can leave 8 clocks after a command on phase 0. The upper limit
  // is set by the depth of the DFI write line queue.
  localparam int unsigned MinWrDataLat = 4 * (WrLineDelay - CmdDelay + 1);
  localparam int unsigned MaxWrDataLat = 37;

  localparam int unsigned MaxBanksLog2 = $clog2(NumBanks);
  localparam int unsigned MinBanksLog2 = $clog2(NumBankGroups);
  localparam int unsigned NumCodes = 2 ** $bits(commit_code_e);

  // ===========================================================================
  // Check facts
  // ===========================================================================
  function automatic port_facts_t port_facts(port_cfg_t port, logic [NumRanks-1:0] rank_hard);
    port_facts_t                  facts;
    logic        [MaxBanksLog2:0] used;
    logic        [MaxBanksLog2:0] count;

    used = (port.banks_log2 >= 3'(MaxBanksLog2)) ? (MaxBanksLog2 + 1)'(NumBanks)
         : (MaxBanksLog2 + 1)'(1) << port.banks_log2;

    facts.banks = '0;
    for (int unsigned k = 0; k < NumBanks; k++) begin
      if (k < used) begin
        facts.banks[port.bank_tbl[k]] = 1'b1;
      end
    end
    count = (MaxBanksLog2 + 1)'($countones(facts.banks));

    facts.hard_port = port.enable && port.hard;
    facts.soft_port = port.enable && !port.hard;
    facts.rank = port.rank;
    facts.rank_hard = rank_hard[port.rank];
    facts.repeats = (count != used);
    facts.groups_ok = (port.banks_log2 >= 3'(MinBanksLog2)) && (port.banks_log2 <= 3'(MaxBanksLog2));
    for (int unsigned g = 0; g < NumBankGroups; g++) begin
      if (facts.banks[g*BanksPerGroup+:BanksPerGroup] == '0) begin
        facts.groups_ok = 1'b0;
      end
    end

    facts.base      = port.base;
    facts.size_log2 = port.size_log2;
    return facts;
  endfunction

  // ===========================================================================
  // Commit sequence
  // ===========================================================================
  typedef enum logic [3:0] {
    CommitIdle,
    CommitPorts,
    CommitRanks,
    CommitFlush,
    CommitDecide,
    CommitStop,
    CommitDrain,
    CommitPreaStart,
    CommitPreaWait,
    CommitCopy,
    CommitLate
  } commit_state_e;

  commit_state_e                state_d;
  commit_state_e                state_q;
  port_t                        first_d;
  port_t                        first_q;
  port_t                        second_d;
  port_t                        second_q;
  rank_t                        rank_d;
  rank_t                        rank_q;
  logic                         start;
  logic                         prea_free;
  logic                         walk_busy;
  logic                         walk_start;
  logic          [NumRanks-1:0] walk_mask;
  cmd_e                         walk_cmd;
  logic                         init_busy_q;
  logic                         init_done_q;
  logic          [NumCodes-1:0] fail_q;
  commit_code_e                 first_fail;
  commit_code_e                 code_q;
  logic                         stop_q;
  logic                         late_low;

  assign start     = commit_i && (state_q == CommitIdle);

  // Neither init sequence may be issuing commands during the PREA walk
  assign prea_free = !walk_busy && !init_busy_q && !player_busy_i;

  always_comb begin
    first_fail = CommitOk;
    for (int c = NumCodes - 1; c > 0; c--) begin
      if (fail_q[c]) begin
        first_fail = commit_code_e'(c);
      end
    end
  end

  always_comb begin
    state_d  = state_q;
    first_d  = first_q;
    second_d = second_q;
    rank_d   = rank_q;

    unique case (state_q)
      CommitIdle: begin
        if (start) begin
          first_d  = '0;
          second_d = '0;
          state_d  = CommitPorts;
        end
      end

      // Every port with itself, then every pair once
      CommitPorts: begin
        if (second_q == port_t'(NumPorts - 1)) begin
          if (first_q == port_t'(NumPorts - 1)) begin
            rank_d  = '0;
            state_d = CommitRanks;
          end else begin
            first_d  = first_q + 1'b1;
            second_d = first_q + 1'b1;
          end
        end else begin
          second_d = second_q + 1'b1;
        end
      end

      CommitRanks: begin
        rank_d = rank_q + 1'b1;
        if (rank_q == rank_t'(NumRanks - 1)) begin
          state_d = CommitFlush;
        end
      end

      CommitFlush:    state_d = CommitDecide;
      CommitDecide:   state_d = (first_fail != CommitOk) ? CommitIdle : CommitStop;
      CommitStop:     state_d = CommitDrain;
      CommitDrain:    state_d = drained_i ? CommitPreaStart : CommitDrain;
      // A commit written while the player ran was checked before the player
      // reported its CKE-low ranks, so CkeLow is checked again here
      CommitPreaStart: begin
        if (prea_free && late_low) begin
          state_d = CommitLate;
        end else if (prea_free) begin
          state_d = CommitPreaWait;
        end
      end
      CommitLate:     state_d = CommitIdle;
      // The slot lengths follow the copied set seven cycles late, so the copy
      // waits until the refresh unit reports no slot open and none starting
      // within that time
      CommitPreaWait: state_d = (walk_busy || !drained_i) ? CommitPreaWait : CommitCopy;
      CommitCopy:     state_d = CommitIdle;
      default:        state_d = CommitIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= CommitIdle;
      first_q  <= '0;
      second_q <= '0;
      rank_q   <= '0;
    end else begin
      state_q  <= state_d;
      first_q  <= first_d;
      second_q <= second_d;
      rank_q   <= rank_d;
    end
  end

  // ===========================================================================
  // Checks, facts registered in one cycle and judged in the next
  // ===========================================================================
  logic              pair_valid_q;
  logic              pair_self_q;
  port_facts_t       first_facts_q;
  // Only the pair checks read the second port, and they need part of it
  /* verilator lint_off UNUSEDSIGNAL */
  port_facts_t       second_facts_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              rank_valid_q;
  rank_facts_t       rank_facts_q;
  logic              soft_seen_q;
  logic              timing_fail;

  logic        [6:0] wr_data_lat;

  assign wr_data_lat = 7'(shadow_i.dfi.tphy_wrlat) + 7'(shadow_i.dfi.tphy_wrdata);
  assign timing_fail = (9'(shadow_i.timing.cl) > 9'(shadow_i.timing.cwl) + 9'(shadow_i.timing.rtr))
                    || (wr_data_lat < 7'(MinWrDataLat))
                    || (wr_data_lat > 7'(MaxWrDataLat));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
      pair_self_q  <= 1'b0;
      rank_valid_q <= 1'b0;
    end else begin
      pair_valid_q <= (state_q == CommitPorts);
      pair_self_q  <= (first_q == second_q);
      rank_valid_q <= (state_q == CommitRanks);
    end
  end

  // ===========================================================================
  // Refresh slot of the shadow set, as the refresh unit computes it
  // ===========================================================================
  // Free-running stages. The shadow stands still from the start of a commit,
  // and slot_cycles_q, seven stages from it, is first read in CommitRanks.
  slot_nck_t d_q, rtw_d_q, wtr_gap_q, close_q, q_rd_q, line_fixed_q;
  slot_nck_t q_wr_q, turn_gap_q, base_q;
  slot_nck_t turn_q, line_rest_q, line_q, scrub_nck_q, slot_nck_q;
  slot_nck_t       slot_cycles_q;
  slot_nck_t       wake_q;
  logic            scrub_on_q;
  logic      [3:0] scrub_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_q           <= '0;
      rtw_d_q       <= '0;
      wtr_gap_q     <= '0;
      close_q       <= '0;
      q_rd_q        <= '0;
      line_fixed_q  <= '0;
      q_wr_q        <= '0;
      turn_gap_q    <= '0;
      base_q        <= '0;
      turn_q        <= '0;
      line_rest_q   <= '0;
      line_q        <= '0;
      scrub_nck_q   <= '0;
      slot_nck_q    <= '0;
      slot_cycles_q <= '0;
      wake_q        <= '0;
      scrub_on_q    <= 1'b0;
      scrub_count_q <= '0;
    end else begin
      // Stage 1, terms of the shadow
      d_q <= slot_d(shadow_i.timing);
      rtw_d_q <= slot_rtw_d(shadow_i.timing);
      wtr_gap_q <= slot_wtr_gap(shadow_i.timing);
      close_q <= slot_close_nck(shadow_i.timing);
      q_rd_q <= slot_q_rd(shadow_i.timing);
      line_fixed_q <= slot_line_fixed(shadow_i.timing, shadow_i.dfi);
      scrub_on_q    <= ScrubEnable && shadow_i.refresh.scrub_en
                    && (shadow_i.refresh.scrub_count != '0);
      scrub_count_q <= shadow_i.refresh.scrub_count;
      wake_q        <= ((slot_nck_t'(shadow_i.timing.cke) + slot_nck_t'(shadow_i.timing.xp)
                       + slot_nck_t'(NumPhases - 1)) >> 2) + slot_nck_t'(11)
                    + (shadow_i.pwr.lp_en ? slot_nck_t'(shadow_i.pwr.lp_wakeup_cycles) : '0);

      // Stage 2
      q_wr_q <= slot_q_wr(shadow_i.timing, d_q, rtw_d_q);
      turn_gap_q <= slot_turn_gap(shadow_i.timing, d_q, rtw_d_q, wtr_gap_q);
      base_q <= slot_base_nck(shadow_i.timing, close_q, shadow_i.refresh.zq_en);

      // Stage 3
      turn_q <= slot_turn(q_rd_q, q_wr_q, turn_gap_q);
      line_rest_q <= line_fixed_q + q_rd_q + q_wr_q;

      // Stages 4 to 7
      line_q <= slot_line_nck(line_rest_q, turn_q);
      scrub_nck_q <= scrub_on_q ? slot_scrub_nck(scrub_count_q, line_q) : '0;
      slot_nck_q <= base_q + scrub_nck_q;
      slot_cycles_q <= (slot_nck_q + slot_nck_t'(NumPhases - 1)) >> 2;
    end
  end

  // ===========================================================================
  // Ranks in use and ranks that init never woke
  // ===========================================================================
  // The player reports the ranks it raised CKE on, and skip-init raises
  // every rank.
  logic [NumRanks-1:0] down;
  logic [NumRanks-1:0] use_d;
  logic [NumRanks-1:0] use_q;

  assign down  = init_done_q ? '0 : (player_done_i ? ~player_up_i : '0);

  assign use_d = ranks_in_use(shadow_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_q <= '0;
    end else begin
      use_q <= use_d;
    end
  end

  assign rank_down_o = down;
  assign late_low    = (use_q & down) != '0;

  // Power-down exit time in cycles, common to every rank
  logic [8:0] exit_nck;
  logic [8:0] exit_cycles;

  // The PDX is decided three cycles after the PDE at the earliest, and the
  // first command three cycles after the PDX, so tCKE counts at least 9 nCK
  // and tXP at least 11. One level 2 turn of 17 nCK for the PDX and the
  // request register's cycle before the PDE give the constant.
  localparam logic [8:0] ExitTurnNck = 9'd20;
  localparam logic [8:0] CkeLeast = 9'd9;
  localparam logic [8:0] XpLeast = 9'd11;
  localparam logic [8:0] LpSettle = 9'd2;
  localparam logic [8:0] LpLeast = 9'd4;

  logic [8:0] cke_nck;
  logic [8:0] xp_nck;
  logic [8:0] lp_cycles;

  always_comb begin
    cke_nck     = (9'(shadow_i.timing.cke) < CkeLeast) ? CkeLeast : 9'(shadow_i.timing.cke);
    xp_nck      = (9'(shadow_i.timing.xp) < XpLeast) ? XpLeast : 9'(shadow_i.timing.xp);
    exit_nck    = cke_nck + xp_nck + ExitTurnNck;
    exit_cycles = (exit_nck + 9'd3) >> 2;
    lp_cycles   = 9'(shadow_i.pwr.lp_wakeup_cycles) + LpSettle;
    if (shadow_i.pwr.lp_en) begin
      exit_cycles = exit_cycles + ((lp_cycles < LpLeast) ? LpLeast : lp_cycles);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == CommitPorts) begin
      first_facts_q  <= port_facts(shadow_i.port[first_q], shadow_i.rank_hard);
      second_facts_q <= port_facts(shadow_i.port[second_q], shadow_i.rank_hard);
    end
    if (state_q == CommitRanks) begin
      rank_facts_q.budget_used <= shadow_i.rank_hard[rank_q] && shadow_i.pwr.pd_en[rank_q];
      rank_facts_q.need <= 17'(shadow_i.pwr.hard_bound[rank_q]) + 17'(exit_cycles);
      rank_facts_q.budget <= shadow_i.pwr.hard_budget[rank_q];
      rank_facts_q.table_used <= 3'(rank_q) < (3'd1 << shadow_i.soft_map.rank_bits);
      rank_facts_q.table_hard <= shadow_i.rank_hard[shadow_i.soft_map.rank_tbl[rank_q]];
      rank_facts_q.slot_over   <= shadow_i.refresh.ref_en
                               && (slot_cycles_q + (shadow_i.pwr.pd_en[rank_q] ? wake_q : '0)
                                   > (slot_nck_t'(shadow_i.timing.refi) >> 5));
      rank_facts_q.cke_low <= use_q[rank_q] && down[rank_q];
    end
  end

  logic [NumCodes-1:0] fail_d;
  logic                soft_seen_d;
  logic                both_hard;
  logic [         5:0] pair_size;
  logic [        19:0] pair_mask;
  logic                windows_meet;

  assign both_hard = first_facts_q.hard_port && second_facts_q.hard_port;

  // Windows are aligned blocks, so two of them overlap exactly when their
  // bases agree above the larger size. Base bit k is address bit k + 20.
  always_comb begin
    pair_size = (first_facts_q.size_log2 > second_facts_q.size_log2) ? first_facts_q.size_log2
              : second_facts_q.size_log2;
    if (pair_size >= 6'(AddrWidth)) begin
      pair_mask = '0;
    end else if (pair_size <= 6'd20) begin
      pair_mask = '1;
    end else begin
      pair_mask = 20'hF_FFFF << (pair_size - 6'd20);
    end
    windows_meet = ((first_facts_q.base ^ second_facts_q.base) & pair_mask) == '0;
  end

  always_comb begin
    fail_d      = fail_q;
    soft_seen_d = soft_seen_q;

    if (start) begin
      fail_d                  = '0;
      fail_d[CommitTimingRel] = timing_fail;
      soft_seen_d             = 1'b0;
    end

    if (pair_valid_q && pair_self_q) begin
      if (first_facts_q.hard_port) begin
        if (first_facts_q.repeats) begin
          fail_d[CommitOverlap] = 1'b1;
        end
        if (!first_facts_q.groups_ok) begin
          fail_d[CommitBankGroups] = 1'b1;
        end
        if (!first_facts_q.rank_hard) begin
          fail_d[CommitRoleMismatch] = 1'b1;
        end
      end
      if (first_facts_q.soft_port) begin
        soft_seen_d = 1'b1;
      end
    end

    if (pair_valid_q && !pair_self_q && both_hard) begin
      if (first_facts_q.rank == second_facts_q.rank
          && (first_facts_q.banks & second_facts_q.banks) != '0) begin
        fail_d[CommitOverlap] = 1'b1;
      end
      if (windows_meet) begin
        fail_d[CommitOverlap] = 1'b1;
      end
    end

    if (rank_valid_q) begin
      if (rank_facts_q.budget_used && rank_facts_q.need > 17'(rank_facts_q.budget)) begin
        fail_d[CommitPdBudget] = 1'b1;
      end
      if (rank_facts_q.slot_over) begin
        fail_d[CommitScrubFit] = 1'b1;
      end
      if (rank_facts_q.cke_low) begin
        fail_d[CommitCkeLow] = 1'b1;
      end
      if (soft_seen_q && (shadow_i.soft_map.rank_bits == 2'd3
                          || (rank_facts_q.table_used && rank_facts_q.table_hard))) begin
        fail_d[CommitRoleMismatch] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q      <= '0;
      soft_seen_q <= 1'b0;
    end else begin
      fail_q      <= fail_d;
      soft_seen_q <= soft_seen_d;
    end
  end

  // ===========================================================================
  // Result, stop and status
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_q <= CommitOk;
      stop_q <= 1'b0;
    end else begin
      if (state_q == CommitDecide) begin
        code_q <= first_fail;
      end else if (state_q == CommitLate) begin
        code_q <= CommitCkeLow;
      end
      if (state_q == CommitStop) begin
        stop_q <= 1'b1;
      end else if (state_q == CommitCopy || state_q == CommitLate) begin
        stop_q <= 1'b0;
      end
    end
  end

  assign copy_o = (state_q == CommitCopy);
  assign stop_o = stop_q;
  assign busy_o = (state_q != CommitIdle);
  assign code_o = busy_o ? CommitBusy : code_q;
  assign commit_end_o = copy_o || (state_q == CommitLate)
                     || (state_q == CommitDecide && first_fail != CommitOk);

  // ===========================================================================
  // Skip-init
  // ===========================================================================
  logic init_start;
  logic dram_reset_n_q;

  assign init_start = skip_init_i && !busy_o && !init_busy_q && !init_done_q && !walk_busy
                   && !player_busy_i && !player_done_i;
  assign init_end_o = init_busy_q && !walk_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q    <= 1'b0;
      init_done_q    <= 1'b0;
      dram_reset_n_q <= 1'b0;
    end else begin
      if (init_start) begin
        init_busy_q    <= 1'b1;
        dram_reset_n_q <= 1'b1;
      end else if (init_end_o) begin
        init_busy_q <= 1'b0;
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_busy_o    = init_busy_q;
  assign init_done_o    = init_done_q;
  assign dram_reset_n_o = dram_reset_n_q;

  // ===========================================================================
  // Maintenance walker, one rank at a time in rank order
  // ===========================================================================
  logic  [NumRanks-1:0] walk_mask_q;
  cmd_e                 walk_cmd_q;
  rank_t                walk_rank_q;
  logic                 walk_valid_q;
  logic                 walk_armed_q;
  rank_t                walk_next;
  logic                 walk_ack;

  // Precharge the ranks the old configuration may have left rows open in.
  // Nothing can be open before the DRAM has been initialised, nor in a rank
  // whose CKE stayed low, which would never take the PREA.
  assign walk_start = init_start || (state_q == CommitPreaStart && state_d == CommitPreaWait);
  assign walk_mask  = init_start ? '1
                    : (rank_hard_i & ~down & {NumRanks{init_done_q || player_done_i}});
  assign walk_cmd = init_start ? CmdPdx : CmdPrea;
  assign walk_busy = (walk_mask_q != '0);

  always_comb begin
    walk_next = '0;
    for (int r = NumRanks - 1; r >= 0; r--) begin
      if (walk_mask_q[r]) begin
        walk_next = rank_t'(r);
      end
    end
  end

  // The walker picks a rank, arms a cycle later and asks in the cycle after
  // that, because the power unit's request register puts two cycles between
  // a request and its decision and the hold must be announced for both.
  assign walk_ack = walk_valid_q && maint_ack_i[walk_rank_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_mask_q  <= '0;
      walk_cmd_q   <= CmdNop;
      walk_rank_q  <= '0;
      walk_valid_q <= 1'b0;
      walk_armed_q <= 1'b0;
    end else begin
      if (walk_start) begin
        walk_mask_q  <= walk_mask;
        walk_cmd_q   <= walk_cmd;
        walk_valid_q <= 1'b0;
        walk_armed_q <= 1'b0;
      end else if (walk_valid_q) begin
        if (walk_ack) begin
          walk_valid_q             <= 1'b0;
          walk_mask_q[walk_rank_q] <= 1'b0;
        end
      end else if (walk_armed_q) begin
        walk_valid_q <= 1'b1;
        walk_armed_q <= 1'b0;
      end else if (walk_busy) begin
        walk_rank_q  <= walk_next;
        walk_armed_q <= 1'b1;
      end
    end
  end

  logic [NumRanks-1:0] maint_valid;
  logic [NumRanks-1:0] maint_shown;

  // The acknowledge from the issue register takes the request away in its
  // own cycle, and the hold a cycle later
  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      maint_valid[r]   = walk_valid_q && walk_rank_q == rank_t'(r);
      maint_shown[r]   = maint_valid[r] && !walk_ack;
      maint_o[r]       = '0;
      maint_o[r].cmd   = maint_shown[r] ? walk_cmd_q : CmdNop;
      maint_o[r].valid = maint_shown[r];
    end
  end

  assign hold_o = maint_valid;

  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      hold_next_o[r] = walk_busy && !walk_valid_q && (walk_next == rank_t'(r));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  for (genvar r = 0; r < NumRanks; r++) begin : g_assert
    `VD_ASSERT_HANDSHAKE(a_maint, maint_valid[r], maint_ack_i[r], walk_cmd_q, clk_i, rst_ni)
    `VD_ASSERT(a_ack_when_asked, maint_ack_i[r] |-> maint_valid[r], clk_i, rst_ni)
  end

  `VD_ASSERT_ONEHOT0(a_one_rank_at_a_time, maint_valid, clk_i, rst_ni)
  `VD_ASSERT(a_hold_announced, (maint_valid & ~$past(maint_valid) & ~($past(hold_next_o) & $past
             (hold_next_o, 2))) == '0, clk_i, rst_ni)
  `VD_ASSERT(a_copy_while_stopped, copy_o |-> stop_q, clk_i, rst_ni)
  `VD_ASSERT(a_no_copy_of_low_rank, copy_o |-> !late_low, clk_i, rst_ni)
  `VD_ASSERT(a_stop_inside_commit, stop_q |-> busy_o, clk_i, rst_ni)
  `VD_ASSERT(a_shadow_frozen, busy_o && $past(busy_o) |-> $stable(shadow_i), clk_i, rst_ni)
  `VD_ASSERT(a_prea_only_when_drained, walk_start && !init_start |-> stop_q, clk_i, rst_ni)
  `VD_ASSERT(a_walker_free_at_start, walk_start |-> !walk_busy, clk_i, rst_ni)
  `VD_ASSERT(a_pdx_after_reset_release,
             maint_o[0].valid && maint_o[0].cmd == CmdPdx |-> dram_reset_n_q, clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_stop_known, stop_o, clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_maint_known, maint_valid, clk_i, rst_ni)

  // ===========================================================================
  // Cover points
  // ===========================================================================
  logic refused;

  assign refused = (state_q == CommitDecide);

  `VD_COVER(c_refuse_overlap, refused && first_fail == CommitOverlap, clk_i, rst_ni)
  `VD_COVER(c_refuse_bank_groups, refused && first_fail == CommitBankGroups, clk_i, rst_ni)
  `VD_COVER(c_refuse_role, refused && first_fail == CommitRoleMismatch, clk_i, rst_ni)
  `VD_COVER(c_refuse_timing, refused && first_fail == CommitTimingRel, clk_i, rst_ni)
  `VD_COVER(c_refuse_scrub_fit, refused && first_fail == CommitScrubFit, clk_i, rst_ni)
  `VD_COVER(c_refuse_pd_budget, refused && first_fail == CommitPdBudget, clk_i, rst_ni)
  `VD_COVER(c_refuse_cke_low, refused && first_fail == CommitCkeLow, clk_i, rst_ni)
  `VD_COVER(c_refuse_busy, commit_i && busy_o, clk_i, rst_ni)

endmodule
