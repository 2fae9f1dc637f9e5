// =============================================================================
// vd_ref.sv : refresh, ZQ calibration and DFI update slots
// =============================================================================

`include "vd_assert.svh"

module vd_ref
  import vd_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    // Refresh settings, rank roles, the timing set and DFI timing are read
    /* verilator lint_off UNUSEDSIGNAL */
    input vd_reg_pkg::cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Maintenance commands and holds to the arbiter, through the power unit.
    // The acknowledge of a rank in the issue register is the refresh unit's
    // when the power unit owns it to this unit. Only the command and the
    // acknowledges of the decision are read.
    output maint_req_t [NumRanks-1:0] maint_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  issued_t                   issued_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [NumRanks-1:0] ack_own_i,
    input  logic       [NumRanks-1:0] ack_drop_i,
    output logic       [NumRanks-1:0] hold_o,
    output logic       [NumRanks-1:0] hold_next_o,
    output logic       [NumRanks-1:0] hold_soon_o,
    input  logic       [NumRanks-1:0] soft_busy_i,

    // Power state, also as it will be in the next cycle, and ranks that
    // init never woke
    input logic [NumRanks-1:0] self_i,
    input logic [NumRanks-1:0] xsdll_i,
    input logic [NumRanks-1:0] self_next_i,
    input logic [NumRanks-1:0] xsdll_next_i,
    input logic                lp_active_i,
    input logic [NumRanks-1:0] rank_down_i,

    // Patrol scrub phase of a refresh slot
    output logic [NumRanks-1:0] scrub_start_o,
    output logic [NumRanks-1:0] scrub_stop_o,
    output logic [NumRanks-1:0] scrub_hold_o,
    input  logic [NumRanks-1:0] scrub_busy_i,

    // DFI update and PHY master handshakes. Read data, init and low-power
    // fields belong to other units.
    /* verilator lint_off UNUSEDSIGNAL */
    input  vd_dfi_pkg::dfi_in_t dfi_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                ctrlupd_req_o,
    output logic                phyupd_ack_o,
    output logic                phymstr_ack_o,
    output logic                self_block_o,

    // Refresh slot per rank and the update slot on top, and quiesce
    output logic [NumRanks:0] slot_o,
    output logic              idle_o
);

  localparam int unsigned CycWidth = 11;
  localparam int unsigned CountWidth = 4;

  typedef vd_reg_pkg::slot_nck_t slot_nck_t;
  typedef logic [CycWidth-1:0] cyc_t;
  typedef logic signed [4:0] credit_t;

  // Last phase of a command and its burst after the DFI latencies, nCK
  localparam slot_nck_t DrainMargin = slot_nck_t'(8);
  // The last line's ACT may still be decided in the first stop cycle, its
  // data phases round up by one more cycle, and the scrubber sees its last
  // PRE from its issue register copy
  localparam cyc_t StopMargin = cyc_t'(2);
  // Request and acknowledge pipeline of a self-refresh exit in the update
  // slot, and of the power-down exit that a refresh slot may start with
  localparam cyc_t ExitMargin = cyc_t'(3);
  localparam cyc_t WakeMargin = cyc_t'(11);
  // Cycles from a change of the active set until every slot length follows it
  localparam int unsigned SettleCycles = 7;
  localparam credit_t CreditMax = 5'sd8;
  localparam credit_t CreditMin = -5'sd8;
  localparam credit_t CreditTop = 5'sd15;

  // The frame is eight windows, and window 2k belongs to rank k
  if (NumRanks != 4) begin : g_bad_ranks
    $error("vd_ref: the refresh frame is laid out for four ranks");
  end

  function automatic cyc_t cyc_min(input cyc_t a, input cyc_t b);
    return (a < b) ? a : b;
  endfunction

  // Cycles of an nCK count, saturated to the cycle width
  function automatic cyc_t to_cycles(input slot_nck_t value);
    slot_nck_t rounded;
    rounded = (value + slot_nck_t'(NumPhases - 1)) >> 2;
    return (rounded > slot_nck_t'({CycWidth{1'b1}})) ? '1 : cyc_t'(rounded);
  endfunction

  // Slot of nck plus extra cycles, cut to the window
  function automatic cyc_t fit_window(input slot_nck_t nck, input cyc_t extra, input cyc_t window);
    slot_nck_t cycles;
    cycles = ((nck + slot_nck_t'(NumPhases - 1)) >> 2) + slot_nck_t'(extra);
    return (cycles < slot_nck_t'(window)) ? cyc_t'(cycles) : window;
  endfunction

  // ===========================================================================
  // Slot lengths from the active configuration
  // ===========================================================================
  // A hard slot covers, in nCK from its first cycle: the limits of the
  // rank's last command before the hold (T_close), the PREA, tRP, the scrub
  // lines, the REF, tRFC and, with ZQ enabled, the ZQCS and tZQCS. A rank
  // that may be in power-down is woken first.
  //
  // The update slot drains the data of the last commands before the hold,
  // and in self-refresh it leaves tXS after the SRX before its end.
  //
  // The terms are registered between the package functions, so the lengths
  // follow the active set seven cycles late. No slot starts in that time: a
  // commit copies the set only while no window begins within it (idle_o),
  // and a new window length holds back the next window start.
  slot_nck_t d_q, rtw_d_q, wtr_gap_q, close_q, q_rd_q, line_fixed_q;
  slot_nck_t q_wr_q, turn_gap_q, base_q;
  slot_nck_t turn_q, line_rest_q, line_q, scrub_nck_q, ref_nck_q;
  slot_nck_t tail_nck_q, rfc_zq_d, rfc_zq_q;
  cyc_t window_d, window_q, xs_q, upd_len_q, drain_q, exit_d, stop_q;
  cyc_t wake_d, wake_q;
  cyc_t [  NumRanks-1:0] ref_len_q;
  logic [  NumRanks-1:0] pd_en_q;
  logic [           9:0] upd_slot_q;
  logic [CountWidth-1:0] scrub_count_q;
  logic [7:0] data_d, data_q;
  logic scrub_on_d, scrub_on_q;

  always_comb begin
    slot_nck_t write_data, read_data, exit_nck;

    window_d   = cyc_t'(cfg_i.timing.refi >> 5);
    write_data = slot_nck_t'(cfg_i.dfi.tphy_wrlat) + slot_nck_t'(cfg_i.dfi.tphy_wrdata);
    read_data  = slot_nck_t'(cfg_i.dfi.trddata_en) + slot_nck_t'(cfg_i.dfi.tphy_rdlat);
    data_d     = 8'(vd_reg_pkg::slot_max(write_data, read_data));
    exit_nck   = slot_nck_t'(cfg_i.timing.cke) + slot_nck_t'(cfg_i.timing.xp);
    wake_d     = to_cycles(exit_nck) + WakeMargin;
    if (cfg_i.pwr.lp_en) wake_d = wake_d + cyc_t'(cfg_i.pwr.lp_wakeup_cycles);
    scrub_on_d = ScrubEnable && cfg_i.refresh.scrub_en && (cfg_i.refresh.scrub_count != '0);
    rfc_zq_d = vd_reg_pkg::slot_max(slot_nck_t'(cfg_i.timing.rfc), vd_reg_pkg::SlotNextGap) +
        (cfg_i.refresh.zq_en ? slot_nck_t'(cfg_i.timing.zqcs) + vd_reg_pkg::SlotPaWait : '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_q           <= '0;
      rtw_d_q       <= '0;
      wtr_gap_q     <= '0;
      close_q       <= '0;
      base_q        <= '0;
      q_rd_q        <= '0;
      q_wr_q        <= '0;
      turn_gap_q    <= '0;
      line_fixed_q  <= '0;
      turn_q        <= '0;
      line_rest_q   <= '0;
      line_q        <= '0;
      scrub_nck_q   <= '0;
      rfc_zq_q      <= '0;
      tail_nck_q    <= '0;
      scrub_on_q    <= 1'b0;
      scrub_count_q <= '0;
      window_q      <= '0;
      wake_q        <= '0;
      pd_en_q       <= '0;
      xs_q          <= '0;
      upd_slot_q    <= '0;
      data_q        <= '0;
      ref_nck_q     <= '0;
      ref_len_q     <= '0;
      upd_len_q     <= '0;
      drain_q       <= '0;
      stop_q        <= '0;
    end else begin
      // Terms straight from the set
      d_q           <= vd_reg_pkg::slot_d(cfg_i.timing);
      rtw_d_q       <= vd_reg_pkg::slot_rtw_d(cfg_i.timing);
      wtr_gap_q     <= vd_reg_pkg::slot_wtr_gap(cfg_i.timing);
      close_q       <= vd_reg_pkg::slot_close_nck(cfg_i.timing);
      q_rd_q        <= vd_reg_pkg::slot_q_rd(cfg_i.timing);
      line_fixed_q  <= vd_reg_pkg::slot_line_fixed(cfg_i.timing, cfg_i.dfi);
      rfc_zq_q      <= rfc_zq_d;
      scrub_on_q    <= scrub_on_d;
      scrub_count_q <= cfg_i.refresh.scrub_count;
      window_q      <= window_d;
      wake_q        <= wake_d;
      pd_en_q       <= cfg_i.pwr.pd_en;
      xs_q          <= cyc_t'(cfg_i.timing.xs);
      upd_slot_q    <= cfg_i.refresh.upd_slot;
      data_q        <= data_d;

      // Slot without scrub, and the scrub line in three steps
      q_wr_q        <= vd_reg_pkg::slot_q_wr(cfg_i.timing, d_q, rtw_d_q);
      turn_gap_q    <= vd_reg_pkg::slot_turn_gap(cfg_i.timing, d_q, rtw_d_q, wtr_gap_q);
      base_q        <= vd_reg_pkg::slot_base_nck(cfg_i.timing, close_q, cfg_i.refresh.zq_en);
      turn_q        <= vd_reg_pkg::slot_turn(q_rd_q, q_wr_q, turn_gap_q);
      line_rest_q   <= line_fixed_q + q_rd_q + q_wr_q;
      line_q        <= vd_reg_pkg::slot_line_nck(line_rest_q, turn_q);

      // Every scrub line of the slot, and the time after the ACT of a line
      // that starts at the stop point. The tRP and level 2 wait that T_line
      // holds ahead of its ACT stand in for those of the REF.
      scrub_nck_q   <= scrub_on_q ? vd_reg_pkg::slot_scrub_nck(scrub_count_q, line_q) : '0;
      tail_nck_q    <= line_q + rfc_zq_q;
      ref_nck_q     <= base_q + scrub_nck_q;

      for (int r = 0; r < NumRanks; r++) begin
        ref_len_q[r] <= fit_window(ref_nck_q, pd_en_q[r] ? wake_q : '0, window_q);
      end
      stop_q    <= to_cycles(tail_nck_q) + StopMargin;
      upd_len_q <= cyc_min(cyc_t'(upd_slot_q), window_q);
      drain_q   <= cyc_t'(CmdDelay) + to_cycles(slot_nck_t'(data_q) + DrainMargin);
    end
  end

  // The update sequencer registers the exit time inside its late flag
  assign exit_d = to_cycles(vd_reg_pkg::SlotPaWait + slot_nck_t'(xs_q)) + ExitMargin;

  // ===========================================================================
  // Refresh frame
  // ===========================================================================
  // The frame is eight windows of floor(tREFI / 32) cycles, so it never
  // exceeds tREFI. Rank k refreshes at the start of window 2k, which offsets
  // the ranks by a quarter of the frame. Window 1 holds the update slot, and
  // windows 3, 5 and 7 take postponed and pulled-in refreshes of soft ranks.
  // A commit that changes a nonzero W holds the next window start until the
  // slot lengths of the new set have settled.
  localparam cyc_t SettleLead = cyc_t'(SettleCycles + 3);

  cyc_t pos_q, pos_d;
  logic [2:0] win_q, win_d;
  logic [2:0] settle_q, settle_d;
  logic start_q, tick_q, tick_d;
  logic frame_on, tick, near;

  assign frame_on = (window_q != '0);
  assign tick     = tick_q;
  assign win_d    = tick ? win_q + 3'd1 : win_q;
  assign near     = frame_on && ({1'b0, pos_q} + {1'b0, SettleLead} >= {1'b0, window_q});

  always_comb begin
    // A held window start keeps its position until it is taken
    pos_d = pos_q;
    if (tick || !frame_on) begin
      pos_d = '0;
    end else if (pos_q < window_q - cyc_t'(1)) begin
      pos_d = pos_q + cyc_t'(1);
    end

    settle_d = settle_q;
    if (frame_on && window_d != window_q) begin
      settle_d = 3'(SettleCycles);
    end else if (settle_q != '0) begin
      settle_d = settle_q - 3'd1;
    end
  end

  // The window start is registered from the next position, because it
  // reaches the announced holds of the power unit in the same cycle
  assign tick_d = (window_d != '0) && (pos_d >= window_d - cyc_t'(1)) && (settle_d == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q    <= '0;
      win_q    <= 3'd7;
      start_q  <= 1'b0;
      tick_q   <= 1'b0;
      settle_q <= '0;
    end else begin
      pos_q    <= pos_d;
      win_q    <= win_d;
      start_q  <= tick;
      tick_q   <= tick_d;
      settle_q <= settle_d;
    end
  end

  // ===========================================================================
  // Window owner
  // ===========================================================================
  logic [NumRanks-1:0] hard_q, busy_q, down_q;
  logic ref_en_q, zq_en_q;
  logic [7:0] zq_interval_q;

  // The decode of the window is registered beside win_q and hard_q, from
  // their next values, because the slot start feeds the power unit and the
  // arbiter's maintenance slots in the same cycle.
  logic upd_window_q, hard_window_q, hard_up_q;
  logic  [NumRanks-1:0] even_owner_q;
  rank_t                win_owner;

  assign win_owner = rank_t'(win_d[2:1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hard_q        <= '0;
      busy_q        <= '0;
      down_q        <= '0;
      ref_en_q      <= 1'b0;
      zq_en_q       <= 1'b0;
      zq_interval_q <= '0;
      upd_window_q  <= 1'b0;
      hard_window_q <= 1'b0;
      hard_up_q     <= 1'b1;
      even_owner_q  <= '0;
    end else begin
      hard_q        <= cfg_i.rank_hard;
      busy_q        <= soft_busy_i;
      down_q        <= rank_down_i;
      ref_en_q      <= cfg_i.refresh.ref_en;
      zq_en_q       <= cfg_i.refresh.zq_en;
      zq_interval_q <= cfg_i.refresh.zq_interval;
      upd_window_q  <= (win_d == 3'd1);
      hard_window_q <= !win_d[0] && cfg_i.rank_hard[win_owner];
      hard_up_q     <= !rank_down_i[win_owner];
      for (int r = 0; r < NumRanks; r++) begin
        even_owner_q[r] <= !win_d[0] && (win_owner == rank_t'(r));
      end
    end
  end

  function automatic rank_t first_from(input logic [NumRanks-1:0] vec, input rank_t start);
    rank_t index;
    logic  found;
    index = start;
    found = 1'b0;
    for (int i = 0; i < NumRanks; i++) begin
      rank_t r;
      r = start + rank_t'(i);
      if (vec[r] && !found) begin
        index = r;
        found = 1'b1;
      end
    end
    return index;
  endfunction

  // Soft ranks that must take a slot, else those that owe the REF of an SRX,
  // else those that want one. Both credit sums are compared before due
  // selects one, because due arrives late.
  function automatic logic [NumRanks-1:0] soft_pick(
      input logic [NumRanks-1:0] ready, input logic [NumRanks-1:0] due,
      input logic [NumRanks-1:0] busy, input credit_t [NumRanks-1:0] owed,
      input logic [NumRanks-1:0] srx);
    logic [NumRanks-1:0] urgent;
    logic [NumRanks-1:0] after_exit;
    logic [NumRanks-1:0] want;
    for (int r = 0; r < NumRanks; r++) begin
      credit_t owed_due;
      logic    above_min;
      owed_due      = owed[r] + credit_t'(1);
      above_min     = due[r] ? (owed_due > CreditMin) : (owed[r] > CreditMin);
      urgent[r]     = ready[r] && (due[r] ? (owed_due >= CreditMax) : (owed[r] >= CreditMax));
      after_exit[r] = ready[r] && srx[r] && above_min;
      want[r]       = urgent[r] || after_exit[r] || (ready[r] && !busy[r] && above_min);
    end
    if (urgent != '0) return urgent;
    return (after_exit != '0) ? after_exit : want;
  endfunction

  localparam logic [1:0] BusySkipLast = 2'd3;

  credit_t [NumRanks-1:0] owed_q, owed_d;
  logic [NumRanks-1:0][1:0] busy_skip_q;
  logic [NumRanks-1:0]      due;
  rank_t owner, ref_rank, ref_rank_d, ref_rank_q;
  logic upd_window, hard_window, ref_go, ref_go_d, ref_go_q, upd_go, slot_scrub;
  logic [NumRanks-1:0] ref_done;
  logic [NumRanks-1:0] ref_placed;
  logic [NumRanks-1:0] ref_issued;
  logic [NumRanks-1:0] maint_ack;

  assign ref_issued = issued_i.ack & ack_own_i;
  assign maint_ack  = ref_issued | ack_drop_i;

  // A rank needs one REF between a self-refresh exit and the next entry. The
  // flag follows every SRX and REF on the DFI, whichever unit asked for it.
  logic [NumRanks-1:0] srx_owed_d, srx_owed_q;

  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      logic placed;
      placed        = issued_i.ack[r] && issued_i.pa.valid;
      srx_owed_d[r] = srx_owed_q[r];
      if (placed && issued_i.pa.cmd == CmdSrx) srx_owed_d[r] = 1'b1;
      if (placed && issued_i.pa.cmd == CmdRef) srx_owed_d[r] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      srx_owed_q <= '0;
    end else begin
      srx_owed_q <= srx_owed_d;
    end
  end

  // Only a REF that reaches the DFI pays off the credit. One that a rank in
  // its own self-refresh completes without a command does not.
  assign ref_placed = ref_done & ref_issued;

  // A soft rank owes one refresh at the start of its own window. It must
  // refresh once eight are owed, may postpone while busy, and pulls refreshes
  // in while idle until eight are done ahead. The DRAM refreshes itself in
  // self-refresh, so the credit stands still there and the rank takes no
  // slot. A rank that init never woke takes no refresh at all.
  always_comb begin
    owner       = rank_t'(win_q[2:1]);
    upd_window  = upd_window_q;
    hard_window = hard_window_q;

    for (int r = 0; r < NumRanks; r++) begin
      due[r] = start_q && !hard_q[r] && ref_en_q && !down_q[r] && !self_i[r] && even_owner_q[r];
    end

    ref_rank = ref_rank_q;
    ref_go = ref_go_q;
    upd_go = start_q && upd_window && (upd_len_q != '0);

    // A slot that the credit forces on a busy soft rank carries its scrub
    // lines only every fourth time, so scrub reads seldom hold soft port
    // traffic and the walk still moves while the rank stays busy.
    slot_scrub = scrub_on_q && (hard_window || !busy_q[ref_rank]
                                || (busy_skip_q[ref_rank] == BusySkipLast));

    // A request that the power unit registers is decided two cycles later
    // at the earliest, so a hold that may start in two cycles is announced
    // too. The owner of a soft window is not known then.
    for (int r = 0; r < NumRanks; r++) begin
      hold_next_o[r] = upd_go || (ref_go && (ref_rank == rank_t'(r)));
      hold_soon_o[r] = tick && (win_d == 3'd1 || !hard_q[r] || (win_owner == rank_t'(r)));
    end

    for (int r = 0; r < NumRanks; r++) begin
      owed_d[r] = owed_q[r];
      if (hard_q[r] || !ref_en_q || down_q[r]) begin
        owed_d[r] = '0;
      end else if (due[r] && !ref_placed[r]) begin
        owed_d[r] = (owed_q[r] == CreditTop) ? owed_q[r] : owed_q[r] + credit_t'(1);
      end else if (ref_placed[r] && !due[r]) begin
        owed_d[r] = owed_q[r] - credit_t'(1);
      end
    end
  end

  // ===========================================================================
  // Slot start
  // ===========================================================================
  // The start and rank of a refresh slot are registered from the next values
  // of their inputs, because they reach the holds and requests of the power
  // unit and its DFI low-power state in the same cycle. The slot has no room
  // for tXS after an SRX, so a rank whose DLL is still locking takes no slot.
  // Its credit keeps counting. Once the DLL has locked, a rank that owes the
  // REF of an SRX wants a slot even while busy, so that the REF comes before
  // the next update slot can put it back into self-refresh.
  always_comb begin
    logic [NumRanks-1:0] ready;
    logic [NumRanks-1:0] due_next;
    logic [NumRanks-1:0] soft_go;
    logic                hard_next;

    for (int r = 0; r < NumRanks; r++) begin
      logic counts;
      counts = !cfg_i.rank_hard[r] && cfg_i.refresh.ref_en && !rank_down_i[r] && !self_next_i[r];
      ready[r] = counts && !xsdll_next_i[r];
      due_next[r] = tick && counts && !win_d[0] && (win_owner == rank_t'(r));
    end

    soft_go = soft_pick(ready, due_next, soft_busy_i, owed_d, srx_owed_d);
    hard_next = !win_d[0] && cfg_i.rank_hard[win_owner];
    ref_rank_d = hard_next ? win_owner : first_from(soft_go, win_owner);
    ref_go_d   = tick && cfg_i.refresh.ref_en && (win_d != 3'd1)
              && (hard_next ? !rank_down_i[win_owner] : (soft_go != '0));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // The frame leaves reset in window 7, which rank 3 owns
      ref_go_q   <= 1'b0;
      ref_rank_q <= '1;
    end else begin
      ref_go_q   <= ref_go_d;
      ref_rank_q <= ref_rank_d;
    end
  end

  // Slots of each soft rank that began while it was busy, modulo four
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_skip_q <= '0;
    end else if (ref_go && scrub_on_q && !hard_window && busy_q[ref_rank]) begin
      busy_skip_q[ref_rank] <= busy_skip_q[ref_rank] + 2'd1;
    end
  end

  // ZQCS in every ZQ_INTERVAL-th slot of a rank, 0 counting as 1
  logic [NumRanks-1:0][7:0] zq_count_q;
  logic                     zq_now;

  assign zq_now = zq_en_q && ((zq_count_q[ref_rank] + 8'd1) >= zq_interval_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q     <= '0;
      zq_count_q <= '0;
    end else begin
      owed_q <= owed_d;
      if (!zq_en_q) begin
        zq_count_q <= '0;
      end else if (ref_go) begin
        zq_count_q[ref_rank] <= zq_now ? 8'd0 : zq_count_q[ref_rank] + 8'd1;
      end
    end
  end

  // ===========================================================================
  // Sequencers
  // ===========================================================================
  maint_req_t [NumRanks-1:0] ref_maint, upd_maint;
  logic [NumRanks-1:0] ref_hold, ref_open, slot_scrub_hold;
  logic upd_hold, upd_open;

  vd_ref_slot #(
    .CycWidth(CycWidth)
  ) u_slot (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (ref_go),
    .rank_i       (ref_rank),
    .hard_i       (hard_window),
    .zq_i         (zq_now),
    .scrub_i      (slot_scrub),
    .len_i        (ref_len_q[ref_rank]),
    .stop_i       (stop_q),
    .self_i       (self_i),
    .xsdll_i      (xsdll_i),
    .maint_o      (ref_maint),
    .maint_ack_i  (maint_ack),
    .hold_o       (ref_hold),
    .open_o       (ref_open),
    .ref_done_o   (ref_done),
    .scrub_start_o(scrub_start_o),
    .scrub_stop_o (scrub_stop_o),
    .scrub_hold_o (slot_scrub_hold),
    .scrub_busy_i (scrub_busy_i)
  );

  // A PHY master that asks for self-refresh waits for a later slot while a
  // rank owes the REF of an SRX. The refresh slots give that REF, but with
  // REF_EN clear there is none to wait for. While the request waits, soft
  // ranks leave their own self-refresh and take no new entry, so no rank can
  // owe the REF at the next slot but one.
  logic sre_wait;

  assign sre_wait = ref_en_q && ((srx_owed_q & ~down_q) != '0);

  vd_ref_upd #(
    .CycWidth(CycWidth)
  ) u_upd (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (upd_go),
    .len_i        (upd_len_q),
    .drain_i      (drain_q),
    .exit_i       (exit_d),
    .lp_active_i  (lp_active_i),
    .sre_wait_i   (sre_wait),
    .ctrlupd_ack_i(dfi_i.ctrlupd_ack),
    .phyupd_req_i (dfi_i.phyupd_req),
    .phymstr_req_i(dfi_i.phymstr_req),
    .phymstr_sr_i (dfi_i.phymstr_state_sel),
    .maint_o      (upd_maint),
    .maint_ack_i  (maint_ack),
    .hold_o       (upd_hold),
    .open_o       (upd_open),
    .ctrlupd_req_o(ctrlupd_req_o),
    .phyupd_ack_o (phyupd_ack_o),
    .phymstr_ack_o(phymstr_ack_o),
    .master_held_o(self_block_o)
  );

  // The two slots never overlap, so their requests merge by valid
  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      maint_o[r] = ref_maint[r].valid ? ref_maint[r] : upd_maint[r];
      hold_o[r]  = ref_hold[r] || upd_hold;
    end
  end

  // Init and commit requests wait from the cycle before a scrub slot until
  // its scrub phase ends. A PREA decided ahead of the slot's own PREA would
  // otherwise look like the start of the phase at the DFI.
  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      scrub_hold_o[r] = slot_scrub_hold[r] || (ref_go && slot_scrub && (ref_rank == rank_t'(r)));
    end
  end

  // Quiet for a commit: no slot open, and none starts before the slot
  // lengths can follow a set copied now
  assign slot_o = {upd_open, ref_open};
  assign idle_o = !upd_open && (ref_open == '0) && !start_q && !near && (settle_q == '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `VD_ASSERT_ONEHOT0(a_one_slot, slot_o, clk_i, rst_ni)
  `VD_ASSERT(a_update_holds_all, !upd_open || (hold_o == '1), clk_i, rst_ni)
  `VD_ASSERT(a_update_in_window_1, !$rose(upd_open) || (win_q == 3'd1), clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_maint_known, maint_o, clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_hold_known, hold_o, clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_dfi_known, {ctrlupd_req_o, phyupd_ack_o, phymstr_ack_o}, clk_i, rst_ni)

  for (genvar r = 0; r < NumRanks; r++) begin : g_assert
    `VD_ASSERT(a_request_in_slot, !maint_o[r].valid || slot_o[r] || upd_open || upd_go, clk_i,
               rst_ni)
    `VD_ASSERT(a_hold_in_slot, !hold_o[r] || slot_o[r] || upd_open, clk_i, rst_ni)
    `VD_ASSERT(a_ack_after_request,
               maint_ack[r] |-> $past(
                   maint_o[r].valid
               ) || $past(
                   maint_o[r].valid, 2
               ) || $past(
                   maint_o[r].valid, 3
               ),
               clk_i, rst_ni)
    `VD_ASSERT(a_credit_floor, owed_q[r] >= CreditMin, clk_i, rst_ni)
    `VD_ASSERT(a_no_slot_in_self, !(ref_go && ref_rank == rank_t'(r) && !hard_window) || !self_i[r],
               clk_i, rst_ni)
    `VD_ASSERT(a_no_slot_down, !(ref_go && ref_rank == rank_t'(r)) || !down_q[r], clk_i, rst_ni)
    `VD_ASSERT(a_ref_before_update_sre,
               !(upd_maint[r].valid && upd_maint[r].cmd == CmdSre && ref_en_q && !down_q[r])
               || !srx_owed_q[r],
               clk_i, rst_ni)
    `VD_ASSERT(a_scrub_in_slot, !scrub_start_o[r] || (ref_open[r] && ref_hold[r]), clk_i, rst_ni)
  end

  `VD_ASSERT(a_power_next, self_i == $past(self_next_i) && xsdll_i == $past(xsdll_next_i), clk_i,
             rst_ni)

`ifndef VD_NO_ASSERT
  // A hard slot holds its rank for exactly the length it started with, and
  // the refresh slot fits its window once a new timing set has settled
  cyc_t                       run_q;
  cyc_t                       len_seen_q;
  logic                       hard_seen_q;
  logic                       hold_any;
  logic                       hold_any_q;
  logic                       hard_end;
  logic                       slot_fits;
  logic                 [5:0] same_q;
  vd_reg_pkg::timing_t        timing_q;
  vd_reg_pkg::ref_cfg_t       refresh_q;
  slot_nck_t                  slot_cycles;

  assign hold_any = (ref_hold != '0);
  assign hard_end = hard_seen_q && hold_any_q && !hold_any;
  assign slot_cycles = ((ref_nck_q + slot_nck_t'(NumPhases - 1)) >> 2)
                     + (pd_en_q != '0 ? slot_nck_t'(wake_q) : '0);
  assign slot_fits = (slot_cycles <= slot_nck_t'(window_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q       <= '0;
      len_seen_q  <= '0;
      hard_seen_q <= 1'b0;
      hold_any_q  <= 1'b0;
      timing_q    <= '0;
      refresh_q   <= '0;
      same_q      <= '0;
    end else begin
      hold_any_q <= hold_any;
      timing_q   <= cfg_i.timing;
      refresh_q  <= cfg_i.refresh;
      same_q     <= {same_q[4:0], (timing_q == cfg_i.timing) && (refresh_q == cfg_i.refresh)};
      if (ref_go) begin
        run_q       <= '0;
        len_seen_q  <= ref_len_q[ref_rank];
        hard_seen_q <= hard_window;
      end else if (hold_any) begin
        run_q <= run_q + cyc_t'(1);
      end
    end
  end

  `VD_ASSERT(a_hard_hold_length, hard_end |-> run_q == len_seen_q, clk_i, rst_ni)
  `VD_ASSERT(a_slot_fits_window, !(ref_en_q && frame_on && &same_q) || slot_fits, clk_i, rst_ni)

  // The registered slot start matches the start taken from this cycle's
  // registers
  logic  [NumRanks-1:0] ready_now;
  logic  [NumRanks-1:0] soft_now;
  logic                 go_now;
  rank_t                rank_now;

  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      ready_now[r] = !hard_q[r] && ref_en_q && !down_q[r] && !self_i[r] && !xsdll_i[r];
    end
    soft_now = soft_pick(ready_now, due, busy_q, owed_q, srx_owed_q);
    rank_now = hard_window ? owner : first_from(soft_now, owner);
    go_now   = start_q && ref_en_q && !upd_window && (hard_window ? hard_up_q : (soft_now != '0));
  end

  `VD_ASSERT(a_start_in_step, ref_go == go_now && ref_rank == rank_now, clk_i, rst_ni)
  `VD_ASSERT(a_tick_in_step,
             tick == (frame_on && (pos_q >= window_q - cyc_t'(1)) && (settle_q == '0)), clk_i,
             rst_ni)
`endif

endmodule
