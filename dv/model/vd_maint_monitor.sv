// =============================================================================
// vd_maint_monitor.sv : refresh, update slot and power rules at the DFI
// =============================================================================

module vd_maint_monitor
  import vd_pkg::*;
  import vd_dfi_pkg::*;
  import vd_dfi_cmd_pkg::*;
  import vd_reg_pkg::*;
  import vd_ref_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  dfi_out_t                dfi_i,
    input  dfi_in_t                 phy_i,
    output logic     [NumRanks-1:0] scrub_o
);

  // ===========================================================================
  // Types and state
  // ===========================================================================
  localparam int NumKinds = 16;
  localparam int GrantCtrl = 0;
  localparam int GrantPhyUpd = 1;
  localparam int GrantPhyMstr = 2;
  localparam int CtrlupdNoAck = 9;  // cycles of a controller update without acknowledge
  localparam int GrantDrop = 3;  // request drop to grant fall, cycles
  localparam int LpQuietReq = 8;  // first cycle low of the request to a command
  localparam int LpQuietAck = 7;  // last acknowledge cycle to a command
  localparam int LpGrantReq = 5;  // first cycle low of the request to a grant
  localparam int LpGrantAck = 4;  // last acknowledge cycle to a grant
  localparam int MaxReport = 20;
  localparam int MaintGap = 3;  // maintenance decision to the next of its rank, cycles
  localparam int GrantLate = 2;  // last cycle after a drop in which a grant may rise
  localparam int SreCut = 2;  // latest drop before the last PREA that lets SREs out, cycles
  localparam int SreAfterDrop = 5;  // latest SRE of a dropped request after the drop, cycles

  typedef struct {
    int              kind;
    longint unsigned rise;
    longint unsigned fall;          // first cycle low, 0 while high
    bit              acked;         // controller update: acknowledge seen
    int              drop;          // request or acknowledge drop to grant fall, -1 if none
    bit              self_refresh;  // PHY master: state_sel asked for self-refresh
  } grant_t;

  typedef struct {
    longint unsigned rise;
    longint unsigned fall;
  } span_t;

  // Request at a PHY port, with dfi_phymstr_state_sel as it rose
  typedef struct {
    longint unsigned rise;
    longint unsigned fall;          // first cycle low, 0 while high
    bit              self_refresh;
  } req_span_t;

  // Configurations of the frame, each with the cycles of the commit that
  // copied it
  typedef struct {
    cfg_t   cfg;
    longint copy_lo;
    longint copy_hi;
  } layout_t;

  // Slots that the frame check places commands and grants in
  typedef enum int {
    SlotRefresh,  // REF of the rank
    SlotScrub,    // scrub command of the rank
    SlotUpdate    // rise of a DFI update grant
  } slot_e;

  // Runs of one window length: window 0 of frame 0 begins in a cycle of
  // [origin_lo, origin_hi]. Windows that begin in [win_from, win_to) and
  // commands of [ev_from, ev_to) belong to the run, and -1 leaves it open.
  // A run that follows a change of W begins with window first_n.
  typedef struct {
    longint window;
    longint origin_lo;
    longint origin_hi;
    longint win_from;
    longint win_to;
    longint ev_from;
    longint ev_to;
    int     first_n;
  } epoch_t;


  cfg_t cfg;
  cfg_t next_cfg;  // commit in progress, either may be active
  bit next_valid = 1'b0;
  bit have_cfg = 1'b0;
  bit ready = 1'b0;  // DRAM initialised, maintenance may run
  logic [NumRanks-1:0] cke_low = '0;  // ranks the init player left with CKE low
  longint unsigned ready_cycle = 0;
  longint unsigned cycle = 0;
  int unsigned errors = 0;

  // Frame layouts and runs of one window length
  layout_t layouts[$];
  epoch_t epochs[$];

  // DFI cycles of every command, per rank and kind
  longint unsigned events[NumRanks][NumKinds][$];
  longint unsigned ref_ncks[NumRanks][$];
  int unsigned ref_overlaps = 0;
  bit ref_seen[NumRanks];
  bit cke_q[NumRanks];
  bit in_sr[NumRanks];
  bit bank_open[NumRanks][NumBanks];
  longint unsigned last_normal[NumRanks];
  bit normal_seen[NumRanks];
  longint unsigned last_srx[NumRanks];
  bit srx_seen[NumRanks];
  longint unsigned last_ref_cycle[NumRanks];
  longint unsigned last_maint[NumRanks];
  cmd_e last_maint_kind[NumRanks];
  bit maint_seen[NumRanks];
  span_t sr_spans[NumRanks][$];
  longint unsigned sr_since[NumRanks];
  longint unsigned last_command;
  bit command_seen;
  longint unsigned last_lowpower_entry;
  bit lowpower_entry_seen;

  // Grants and PHY requests
  grant_t grants[$];
  int open_grant[3];
  logic grant_q[3];
  longint unsigned phyupd_low_since;
  longint unsigned phymstr_low_since;
  logic phyupd_req_q;
  logic phymstr_req_q;
  bit ctrl_ack_seen;
  bit ctrl_ack_fell;
  longint unsigned ctrl_ack_low_since;

  req_span_t mstr_req_spans[$];
  req_span_t upd_req_spans[$];
  longint unsigned mstr_sr_last;  // last cycle with a self-refresh PHY master request
  bit mstr_sr_seen;

  // DFI low power
  span_t lp_spans[$];
  logic lp_req_q;
  longint unsigned lp_fall;
  bit lp_fell = 1'b0;
  longint unsigned lp_ack_last;
  bit lp_ack_seen = 1'b0;

  // Counts for the tests
  int unsigned count[NumRanks][NumKinds];

  // Scrub phases: after the PREA of a refresh slot with scrubbing on, the
  // ACT, PRE, RD and WR of the rank up to its REF are the scrubber's
  dram_access_t accesses[NumRanks][$];
  longint unsigned scrub_events[NumRanks][NumKinds][$];
  row_t bank_row[NumRanks][NumBanks];
  bit in_scrub[NumRanks];
  longint unsigned walk[NumRanks];
  bit line_read[NumRanks];
  bit walk_held[NumRanks];
  bit lost_phase[int][longint];
  int phase_index[NumRanks];
  scrub_phase_t scrub_phases[$];

  function automatic void fail(string msg);
    /*verilator no_inline_task*/
    errors++;
    if (errors <= MaxReport) $error("maint monitor: cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void clear();
    foreach (events[r, k]) events[r][k].delete();
    foreach (scrub_events[r, k]) scrub_events[r][k].delete();
    scrub_phases.delete();
    lost_phase.delete();
    foreach (count[r, k]) count[r][k] = 0;
    for (int r = 0; r < NumRanks; r++) begin
      ref_seen[r]    = 1'b0;
      cke_q[r]       = 1'b0;
      in_sr[r]       = 1'b0;
      normal_seen[r] = 1'b0;
      srx_seen[r]    = 1'b0;
      maint_seen[r]  = 1'b0;
      sr_spans[r].delete();
      ref_ncks[r].delete();
      accesses[r].delete();
      in_scrub[r]    = 1'b0;
      phase_index[r] = -1;
      walk[r]        = 0;
      line_read[r]   = 1'b0;
      walk_held[r]   = 1'b0;
      for (int b = 0; b < NumBanks; b++) bank_open[r][b] = 1'b0;
    end
    grants.delete();
    lp_spans.delete();
    mstr_req_spans.delete();
    upd_req_spans.delete();
    mstr_sr_seen = 1'b0;
    foreach (open_grant[k]) open_grant[k] = -1;
    foreach (grant_q[k]) grant_q[k] = 1'b0;
    command_seen        = 1'b0;
    lowpower_entry_seen = 1'b0;
    phyupd_req_q        = 1'b0;
    phymstr_req_q       = 1'b0;
    phyupd_low_since    = 0;
    phymstr_low_since   = 0;
    ctrl_ack_seen       = 1'b0;
    ctrl_ack_fell       = 1'b0;
    lp_req_q            = 1'b0;
    lp_fell             = 1'b0;
    lp_ack_seen         = 1'b0;
    have_cfg            = 1'b0;
    ready               = 1'b0;
    cke_low             = '0;
    layouts.delete();
    epochs.delete();
  endfunction

  initial clear();

  // ===========================================================================
  // Test interface
  // ===========================================================================
  // A commit of this configuration starts. Until set_cfg, the rules of
  // single commands accept the old and the new configuration.
  function automatic void expect_cfg(cfg_t c);
    next_cfg   = c;
    next_valid = 1'b1;
  endfunction

  function automatic void cancel_cfg();
    next_valid = 1'b0;
  endfunction

  // A rule of the active configuration holds in the old or in the new one
  function automatic cfg_t other_cfg();
    return next_valid ? next_cfg : cfg;
  endfunction

  // Configuration just made active by a commit that ran between two cycles.
  // The first commit that gives the frame a window fixes its origin. A
  // commit that changes a nonzero window ends the window that holds its copy
  // W' after its start, but not before seven cycles after the copy, and the
  // frame runs on from there with the next window number.
  function automatic void set_cfg(cfg_t c, longint unsigned commit_lo, longint unsigned commit_hi);
    /*verilator no_inline_task*/
    longint old_window;
    longint new_window;
    longint lo;
    longint hi;
    old_window = have_cfg ? longint'(frame_window(cfg)) : 0;
    new_window = longint'(frame_window(c));
    lo         = longint'(commit_lo);
    hi         = longint'(commit_hi);
    layouts.push_back('{cfg: c, copy_lo: lo, copy_hi: hi});

    if (old_window == 0 && new_window != 0) begin
      epochs.push_back('{window: new_window, origin_lo: lo + 1 + new_window,
                       origin_hi: hi + 1 + new_window, win_from: lo + 1, win_to: -1,
                       ev_from: lo + 1, ev_to: -1, first_n: -1});
    end else if (old_window != 0 && new_window == 0 && epochs.size() != 0) begin
      epochs[$].win_to = lo + 1;
      epochs[$].ev_to  = hi + 1;
    end else if (old_window != 0 && new_window != old_window && epochs.size() != 0) begin
      longint start_lo;
      longint start_hi;
      longint middle;
      longint next;
      start_lo = -1;
      start_hi = -1;
      for (longint o = epochs[$].origin_lo; o <= epochs[$].origin_hi; o++) begin
        for (longint copy = lo; copy <= hi; copy++) begin
          longint start;
          start = copy - frame_pos(copy, o, old_window) + new_window;
          if (start < copy + 7) start = copy + 7;
          if (start_lo < 0 || start < start_lo) start_lo = start;
          if (start + 1 > start_hi) start_hi = start + 1;
        end
      end
      middle           = (epochs[$].origin_lo + epochs[$].origin_hi) / 2;
      next             = (frame_pos((lo + hi) / 2, middle, 8 * old_window) / old_window + 1) % 8;
      // The copy may fall anywhere in the commit, so the commands between
      // its start and the latest first window of the new run are left to
      // the slot checks of either run
      epochs[$].win_to = lo + 1;
      epochs[$].ev_to  = lo + 1;
      epochs.push_back('{window: new_window, origin_lo: start_lo - next * new_window,
                       origin_hi: start_hi - next * new_window, win_from: start_lo, win_to: -1,
                       ev_from: start_hi + 1, ev_to: -1, first_n: int'(next)});
    end
    cfg        = c;
    have_cfg   = 1'b1;
    next_valid = 1'b0;
  endfunction

  // STATUS.CKE_LOW as read after the init player: these ranks take no command
  function automatic void set_cke_low(logic [NumRanks-1:0] ranks);
    cke_low = ranks;
  endfunction

  // STATUS.INIT_DONE seen: refresh, update slot and power management run
  function automatic void set_ready();
    if (!ready) ready_cycle = cycle;
    ready = 1'b1;
  endfunction

  function automatic int unsigned commands(int unsigned rank, cmd_e kind);
    /*verilator no_inline_task*/
    return count[rank][int'(kind)];
  endfunction

  // DFI cycle of the last command of a kind, or -1
  function automatic longint last_of(int unsigned rank, cmd_e kind);
    if (events[rank][int'(kind)].size() == 0) return -1;
    return longint'(events[rank][int'(kind)][$]);
  endfunction

  // DFI cycle of the first command of a kind after a cycle, or -1
  function automatic longint first_after(int unsigned rank, cmd_e kind, longint after);
    /*verilator no_inline_task*/
    int i;
    i = lower_index(rank, int'(kind), after + 1);
    if (i >= events[rank][int'(kind)].size()) return -1;
    return longint'(events[rank][int'(kind)][i]);
  endfunction

  function automatic longint last_normal_of(int unsigned rank);
    return normal_seen[rank] ? longint'(last_normal[rank]) : -1;
  endfunction

  // First normal command of any rank in a cycle at or after a cycle, or -1
  function automatic longint first_normal_from(longint at);
    longint first;
    cmd_e   kinds [4];
    first = -1;
    kinds = '{CmdAct, CmdPre, CmdRd, CmdWr};
    for (int r = 0; r < NumRanks; r++) begin
      foreach (kinds[k]) begin
        int i;
        i = lower_index(r, int'(kinds[k]), at);
        if (i < events[r][int'(kinds[k])].size()) begin
          if (first < 0 || longint'(events[r][int'(kinds[k])][i]) < first) begin
            first = longint'(events[r][int'(kinds[k])][i]);
          end
        end
      end
    end
    return first;
  endfunction

  // ===========================================================================
  // DFI decode
  // ===========================================================================
  function automatic bit is_normal(cmd_e kind);
    return kind inside {CmdAct, CmdPre, CmdRd, CmdWr};
  endfunction

  function automatic void record(int rank, cmd_e kind, int phase);
    bit scrub;
    if (cke_low[rank])
      fail($sformatf("%s to rank %0d, which the init player left with CKE low", kind.name(), rank));
    scrub        = is_normal(kind) && in_scrub[rank];
    last_command = cycle;
    command_seen = 1'b1;
    if (scrub) begin
      scrub_events[rank][int'(kind)].push_back(cycle);
    end else begin
      events[rank][int'(kind)].push_back(cycle);
      count[rank][int'(kind)]++;
    end
    if (is_normal(kind) && !scrub) begin
      last_normal[rank] = cycle;
      normal_seen[rank] = 1'b1;
    end
    check_command(rank, kind, 4 * cycle + phase);
    if (!is_normal(kind)) check_maint_gap(rank, kind);

    if ((kind == CmdRef || kind == CmdSre) && in_scrub[rank]) close_scrub(rank, kind);
    if (kind == CmdPrea && scrub_armed()) open_scrub(rank);
  endfunction

  // ===========================================================================
  // Scrub phases
  // ===========================================================================
  function automatic bit scrub_on(cfg_t c);
    return ScrubEnable && c.refresh.ref_en && c.refresh.scrub_en && c.refresh.scrub_count != 0;
  endfunction

  // A commit in progress issues PREA of its own, and its configuration is
  // the one the test expects next
  function automatic bit scrub_armed();
    return ready && have_cfg && !next_valid && scrub_on(cfg);
  endfunction

  function automatic void open_scrub(int rank);
    if (in_scrub[rank]) close_scrub(rank, CmdPrea);
    in_scrub[rank]    = 1'b1;
    phase_index[rank] = scrub_phases.size();
    scrub_phases.push_back('{rank: rank, open: cycle, close: 0, close_kind: CmdNop, reads: 0,
                           writes: 0, lines: 0, count: cfg.refresh.scrub_count});
  endfunction

  function automatic void close_scrub(int rank, cmd_e kind);
    if (phase_index[rank] >= 0) begin
      scrub_phases[phase_index[rank]].close      = cycle;
      scrub_phases[phase_index[rank]].close_kind = kind;
    end
    in_scrub[rank]    = 1'b0;
    phase_index[rank] = -1;
  endfunction

  // The walk covers the 2^(28 - SCRUB_ROWS) lines of the device's rows
  function automatic longint unsigned walk_lines();
    return longint'(1) << (28 - int'(cfg.refresh.scrub_rows));
  endfunction

  // The test that makes a scrub read lost tells the monitor, so the walk
  // stays on that line
  function automatic void hold_walk(int rank);
    walk_held[rank] = 1'b1;
    if (phase_index[rank] >= 0)
      lost_phase[rank][longint'(scrub_phases[phase_index[rank]].open)] = 1'b1;
  endfunction

  // A lost read ends its phase, so the slot may have fewer lines
  function automatic bit phase_lost_in(int rank, longint lo, longint hi);
    if (!lost_phase.exists(rank)) return 1'b0;
    foreach (lost_phase[rank][open]) if (open >= lo && open <= hi) return 1'b1;
    return 1'b0;
  endfunction

  // Every line is an ACT, a RD, at most one WR of the line just read, and a
  // PRE of the bank, all inside the phase and at the rank's walk position.
  // The position moves with the PRE of a line whose read returned data.
  function automatic void scrub_access(int rank, dram_access_t a);
    int        k;
    dram_loc_t want;
    k          = phase_index[rank];
    walk[rank] = walk[rank] % walk_lines();
    want       = scrub_walk_line(rank, walk[rank]);
    if (a.bank != {want.bg, want.ba} || (a.kind != CmdPre && a.row != want.row)
        || (a.kind inside {CmdRd, CmdWr} && a.col != want.col)) begin
      fail($sformatf(
           "scrub %s of rank %0d to bank %0h row %0d column %0d, walk line %0d is bank %0h row %0d column %0d",
           a.kind.name(),
           rank,
           a.bank,
           a.row,
           a.col,
           walk[rank],
           {
             want.bg, want.ba
           },
           want.row,
           want.col
           ));
    end
    if (a.kind == CmdAct) line_read[rank] = 1'b0;
    if (a.kind == CmdRd) line_read[rank] = 1'b1;
    if (a.kind == CmdPre) begin
      if (line_read[rank] && !walk_held[rank]) walk[rank] = (walk[rank] + 1) % walk_lines();
      walk_held[rank] = 1'b0;
    end
    if (k < 0) return;
    case (a.kind)
      CmdAct:  scrub_phases[k].lines++;
      CmdRd:   scrub_phases[k].reads++;
      CmdWr: begin
        bit matched;
        matched = 1'b0;
        for (int i = accesses[rank].size() - 1; i >= 0; i--) begin
          if (accesses[rank][i].cycle < scrub_phases[k].open) break;
          if (accesses[rank][i].scrub && accesses[rank][i].bank == a.bank
              && accesses[rank][i].kind inside {CmdRd, CmdWr}) begin
            matched = accesses[rank][i].kind == CmdRd && accesses[rank][i].col == a.col;
            break;
          end
        end
        if (!matched) begin
          fail($sformatf(
               "scrub WR of rank %0d bank %0h row %0d column %0d is not the rewrite of the line just read",
               rank,
               a.bank,
               a.row,
               a.col
               ));
        end
        scrub_phases[k].writes++;
      end
      default: ;
    endcase
  endfunction

  function automatic int scrub_count_in(int rank, cmd_e kind, longint lo, longint hi);
    int n;
    n = 0;
    foreach (scrub_events[rank][int'(kind)][i]) begin
      if (longint'(scrub_events[rank][int'(kind)][i]) >= lo
          && longint'(scrub_events[rank][int'(kind)][i]) <= hi)
        n++;
    end
    return n;
  endfunction

  // Scrub reads and writes of a rank after a cycle, in order
  function automatic void scrub_accesses(int rank, longint after, output dram_access_t list[$]);
    list.delete();
    foreach (accesses[rank][i]) begin
      if (accesses[rank][i].scrub && longint'(accesses[rank][i].cycle) > after
          && accesses[rank][i].kind inside {CmdRd, CmdWr}) begin
        list.push_back(accesses[rank][i]);
      end
    end
  endfunction

  function automatic void decode_phase(int phase, dfi_cmd_t bus);
    cmd_e kind;
    kind = decode_cmd(bus);
    for (int r = 0; r < NumRanks; r++) begin
      bit selected;
      selected = !bus.cs_n[r];
      if (cke_q[r] && !bus.cke[r]) begin
        if (selected && kind == CmdRef) begin
          record(r, CmdSre, phase);
          selected = 1'b0;
        end else begin
          record(r, CmdPde, phase);
        end
      end else if (!cke_q[r] && bus.cke[r]) begin
        record(r, in_sr[r] ? CmdSrx : CmdPdx, phase);
      end
      cke_q[r] = bus.cke[r];
      if (selected && is_normal(kind)) begin
        dram_access_t a;
        a.cycle = cycle;
        a.phase = phase;
        a.kind  = kind;
        a.bank  = {bus.bg, bus.bank};
        a.row   = (kind == CmdAct) ? row_t'(bus.address) : bank_row[r][{bus.bg, bus.bank}];
        a.col   = lcol_t'(bus.address[9:3]);
        a.scrub = in_scrub[r];
        if (a.scrub) scrub_access(r, a);
        accesses[r].push_back(a);
      end
      if (selected && kind != CmdNop) record(r, kind, phase);
      if (selected) begin
        logic [3:0] bank;
        bank = {bus.bg, bus.bank};
        case (kind)
          CmdAct: begin
            bank_open[r][bank] = 1'b1;
            bank_row[r][bank]  = row_t'(bus.address);
          end
          CmdPre:       bank_open[r][bank] = 1'b0;
          CmdPrea:      for (int b = 0; b < NumBanks; b++) bank_open[r][b] = 1'b0;
          CmdRd, CmdWr: if (bus.address[10]) bank_open[r][bank] = 1'b0;
          default:      ;
        endcase
      end
    end
  endfunction

  // ===========================================================================
  // Rules of single commands
  // ===========================================================================
  // The next maintenance command of a rank is decided three cycles after the
  // previous one at the earliest, so a PDE follows a REF in cycle f no
  // earlier than f + 3. The init player's table is left out.
  function automatic void check_maint_gap(int rank, cmd_e kind);
    if (ready && maint_seen[rank] && cycle < last_maint[rank] + MaintGap) begin
      fail($sformatf(
           "%s of rank %0d %0d cycles after its %s, maintenance commands of a rank are %0d apart",
           kind.name(),
           rank,
           cycle - last_maint[rank],
           last_maint_kind[rank].name(),
           MaintGap
           ));
    end
    last_maint[rank]      = cycle;
    last_maint_kind[rank] = kind;
    maint_seen[rank]      = 1'b1;
  endfunction

  function automatic void check_command(int rank, cmd_e kind, longint unsigned nck);
    /*verilator no_inline_task*/
    cfg_t alt;
    bit   soft_rank;
    alt       = other_cfg();
    soft_rank = have_cfg && (!cfg.rank_hard[rank] || !alt.rank_hard[rank]);
    case (kind)
      CmdPde: begin
        longint unsigned idle;
        idle = (alt.pwr.pd_idle < cfg.pwr.pd_idle) ? alt.pwr.pd_idle : cfg.pwr.pd_idle;
        if (have_cfg && !cfg.pwr.pd_en[rank] && !alt.pwr.pd_en[rank]) begin
          fail($sformatf("PDE of rank %0d with PD_EN clear", rank));
        end
        if (have_cfg && normal_seen[rank] && cycle < last_normal[rank] + idle + 4) begin
          fail($sformatf(
               "PDE of rank %0d %0d cycles after its last command, PD_IDLE is %0d",
               rank,
               cycle - last_normal[rank],
               idle
               ));
        end
        last_lowpower_entry = cycle;
        lowpower_entry_seen = 1'b1;
      end

      CmdSre: begin
        bit requested;
        requested = phy_i.phymstr_req && phy_i.phymstr_state_sel;

        // SREs of a dropped request reach the DFI up to five cycles after
        // the drop. The frame check places them against the slot's PREAs.
        if (mstr_sr_seen && cycle <= mstr_sr_last + 1 + SreAfterDrop) requested = 1'b1;
        if (soft_rank && (cfg.pwr.sr_req[rank] || cfg.pwr.sr_en[rank] || alt.pwr.sr_req[rank]
                          || alt.pwr.sr_en[rank])) begin
          requested = 1'b1;
        end
        if (!SelfRefresh) fail($sformatf("SRE of rank %0d in a build without self-refresh", rank));
        else if (!requested) fail($sformatf("SRE of rank %0d that nothing asked for", rank));
        if (srx_seen[rank] && (!ref_seen[rank] || last_ref_cycle[rank] < last_srx[rank])) begin
          fail($sformatf("SRE of rank %0d with no REF since its self-refresh exit", rank));
        end
        in_sr[rank]         = 1'b1;
        sr_since[rank]      = cycle;
        last_lowpower_entry = cycle;
        lowpower_entry_seen = 1'b1;
      end

      CmdSrx: begin
        in_sr[rank]    = 1'b0;
        last_srx[rank] = cycle;
        srx_seen[rank] = 1'b1;
        sr_spans[rank].push_back('{sr_since[rank], cycle});
      end

      CmdRef: begin
        bit entry_possible;
        entry_possible = soft_rank && (cfg.pwr.sr_req[rank] || cfg.pwr.sr_en[rank]
                                  || alt.pwr.sr_req[rank] || alt.pwr.sr_en[rank]);
        if (ready && have_cfg && !cfg.refresh.ref_en && !alt.refresh.ref_en && !entry_possible) begin
          fail($sformatf("REF of rank %0d with REF_EN clear", rank));
        end
        ref_ncks[rank].push_back(nck);
        ref_seen[rank]       = 1'b1;
        last_ref_cycle[rank] = cycle;
      end

      default: ;
    endcase
  endfunction

  // ===========================================================================
  // Update grants and DFI low power, every cycle
  // ===========================================================================
  // An acknowledge rises two cycles after its request first rose at the
  // earliest, and may still rise in the two cycles after the request drops.
  // The spans hold the requests up to the previous cycle.
  function automatic bit ack_may_rise(input req_span_t spans[$]);
    if (spans.size() == 0) return 1'b0;
    if (spans[$].rise + 2 > cycle) return 1'b0;
    return spans[$].fall == 0 || cycle <= spans[$].fall + GrantLate;
  endfunction

  function automatic void check_grants(bit command_now, bit had_before, longint unsigned previous);
    /*verilator no_inline_task*/
    logic [2:0] high;
    high = {dfi_i.phymstr_ack, dfi_i.phyupd_ack, dfi_i.ctrlupd_req};
    if ($countones(high) > 1) fail($sformatf("%0d update grants high together", $countones(high)));
    if (high != '0 && command_now) fail("command on the DFI while an update grant is high");
    if (high != '0 && (dfi_i.lp_ctrl_req || phy_i.lp_ctrl_ack)) begin
      fail("update grant high during the DFI low-power handshake");
    end

    for (int k = 0; k < 3; k++) begin
      if (high[k] && !grant_q[k]) begin
        grant_t g;
        g = '{
            kind: k,
            rise: cycle,
            fall: 0,
            acked: 1'b0,
            drop: -1,
            self_refresh: (k == GrantPhyMstr) && phy_i.phymstr_state_sel
        };
        if (had_before && previous + 3 > cycle) begin
          fail($sformatf("update grant %0d rises %0d cycles after a command", k, cycle - previous));
        end
        if (lp_fell && cycle < lp_fall + LpGrantReq) begin
          fail($sformatf(
               "update grant %0d rises %0d cycles after dfi_lp_ctrl_req fell", k, cycle - lp_fall));
        end
        if (lp_ack_seen && cycle < lp_ack_last + LpGrantAck) begin
          fail($sformatf(
               "update grant %0d rises %0d cycles after dfi_lp_ctrl_ack was last high",
               k,
               cycle - lp_ack_last
               ));
        end
        if (k == GrantPhyUpd && !ack_may_rise(upd_req_spans)) begin
          fail("phyupd_ack rises without a PHY update request");
        end
        if (k == GrantPhyMstr && !ack_may_rise(mstr_req_spans)) begin
          fail("phymstr_ack rises without a PHY master request");
        end
        if (k == GrantPhyMstr) begin
          check_ranks_closed(g.self_refresh);
          for (int r = 0; r < NumRanks; r++) if (in_scrub[r]) close_scrub(r, CmdNop);
        end
        if (k == GrantCtrl) begin
          ctrl_ack_seen = 1'b0;
          ctrl_ack_fell = 1'b0;
        end
        open_grant[k] = grants.size();
        grants.push_back(g);
      end
      if (!high[k] && grant_q[k] && open_grant[k] >= 0) begin
        grants[open_grant[k]].fall = cycle;
        if (k == GrantPhyUpd && !phyupd_req_q)
          grants[open_grant[k]].drop = int'(cycle - phyupd_low_since);
        if (k == GrantPhyMstr && !phymstr_req_q) begin
          grants[open_grant[k]].drop = int'(cycle - phymstr_low_since);
        end
        if (k == GrantCtrl && ctrl_ack_fell)
          grants[open_grant[k]].drop = int'(cycle - ctrl_ack_low_since);
        if (k == GrantCtrl) begin
          grants[open_grant[k]].acked = ctrl_ack_seen;
          if (!ctrl_ack_seen && cycle - grants[open_grant[k]].rise > CtrlupdNoAck) begin
            fail($sformatf(
                 "ctrlupd_req high %0d cycles without an acknowledge",
                 cycle - grants[open_grant[k]].rise
                 ));
          end
        end
        open_grant[k] = -1;
      end
      grant_q[k] = high[k];
    end

    // Requests and acknowledges at the ports
    if (!phy_i.phyupd_req && phyupd_req_q) begin
      phyupd_low_since      = cycle;
      upd_req_spans[$].fall = cycle;
    end
    if (phy_i.phyupd_req && !phyupd_req_q) upd_req_spans.push_back('{cycle, 0, 1'b0});
    if (!phy_i.phymstr_req && phymstr_req_q) begin
      phymstr_low_since      = cycle;
      mstr_req_spans[$].fall = cycle;
    end
    if (phy_i.phymstr_req && !phymstr_req_q) begin
      mstr_req_spans.push_back('{cycle, 0, phy_i.phymstr_state_sel});
    end
    if (phy_i.phymstr_req && phy_i.phymstr_state_sel) begin
      mstr_sr_last = cycle;
      mstr_sr_seen = 1'b1;
    end
    if (dfi_i.phyupd_ack && !phy_i.phyupd_req && !phyupd_req_q
        && cycle >= phyupd_low_since + GrantDrop && phyupd_low_since != 0) begin
      fail("phyupd_ack held more than 3 cycles after the PHY dropped its request");
    end
    if (dfi_i.phymstr_ack && !phy_i.phymstr_req && !phymstr_req_q
        && cycle >= phymstr_low_since + GrantDrop && phymstr_low_since != 0) begin
      fail("phymstr_ack held more than 3 cycles after the PHY dropped its request");
    end
    phyupd_req_q  = phy_i.phyupd_req;
    phymstr_req_q = phy_i.phymstr_req;

    if (dfi_i.ctrlupd_req) begin
      if (phy_i.ctrlupd_ack) ctrl_ack_seen = 1'b1;
      else if (ctrl_ack_seen && !ctrl_ack_fell) begin
        ctrl_ack_fell      = 1'b1;
        ctrl_ack_low_since = cycle;
      end
      if (ctrl_ack_fell && !phy_i.ctrlupd_ack && cycle >= ctrl_ack_low_since + GrantDrop) begin
        fail("ctrlupd_req held more than 3 cycles after the acknowledge fell");
      end
      if (!ctrl_ack_seen && open_grant[GrantCtrl] >= 0
          && cycle - grants[open_grant[GrantCtrl]].rise >= CtrlupdNoAck) begin
        fail("ctrlupd_req high more than 9 cycles without an acknowledge");
      end
    end
  endfunction

  // Every row closed, and every rank in self-refresh when the PHY asked for it
  function automatic void check_ranks_closed(bit self_refresh);
    for (int r = 0; r < NumRanks; r++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (bank_open[r][b]) begin
          fail($sformatf("phymstr_ack with rank %0d bank %0h open", r, b));
          break;
        end
      end
      if (self_refresh && !in_sr[r])
        fail($sformatf("phymstr_ack with rank %0d out of self-refresh", r));
    end
  endfunction

  function automatic void check_low_power(bit command_now);
    /*verilator no_inline_task*/
    bit all_low;
    all_low = 1'b1;
    for (int r = 0; r < NumRanks; r++) if (cke_q[r]) all_low = 1'b0;

    if (dfi_i.lp_ctrl_req) begin
      cfg_t alt;
      alt = other_cfg();
      if (have_cfg && !cfg.pwr.lp_en && !alt.pwr.lp_en)
        fail("dfi_lp_ctrl_req high with LP_EN clear");
      if (!all_low) fail("dfi_lp_ctrl_req high with cke high on a rank");
      if (command_now) fail("command on the DFI while dfi_lp_ctrl_req is high");
      if (have_cfg && dfi_i.lp_ctrl_wakeup != cfg.pwr.lp_wakeup
          && dfi_i.lp_ctrl_wakeup != alt.pwr.lp_wakeup) begin
        fail($sformatf(
             "dfi_lp_ctrl_wakeup %0d, LP_WAKEUP is %0d", dfi_i.lp_ctrl_wakeup, cfg.pwr.lp_wakeup));
      end
      if (!lp_req_q) begin
        if (have_cfg && lowpower_entry_seen && cycle < last_lowpower_entry + longint'(lp_delay(
                cfg
            ))) begin
          fail($sformatf(
               "dfi_lp_ctrl_req rises %0d cycles after the last PDE or SRE, D_lp is %0d",
               cycle - last_lowpower_entry,
               lp_delay(
                   cfg
               )
               ));
        end
        lp_spans.push_back('{cycle, 0});
      end
    end else if (lp_req_q) begin
      lp_fall          = cycle;
      lp_fell          = 1'b1;
      lp_spans[$].fall = cycle;
    end
    lp_req_q = dfi_i.lp_ctrl_req;

    if (command_now && !dfi_i.lp_ctrl_req) begin
      if (lp_fell && cycle < lp_fall + LpQuietReq) begin
        fail($sformatf("command %0d cycles after dfi_lp_ctrl_req fell", cycle - lp_fall));
      end
      if (lp_ack_seen && cycle < lp_ack_last + LpQuietAck) begin
        fail($sformatf("command %0d cycles after dfi_lp_ctrl_ack was last high", cycle - lp_ack_last
             ));
      end
    end
    if (phy_i.lp_ctrl_ack) begin
      lp_ack_last = cycle;
      lp_ack_seen = 1'b1;
      if (command_now) fail("command on the DFI while dfi_lp_ctrl_ack is high");
    end
  endfunction

  // ===========================================================================
  // Per cycle
  // ===========================================================================
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear();
    end else begin
      bit              had_before;
      longint unsigned previous;
      bit              command_now;
      had_before = command_seen;
      previous   = last_command;
      for (int p = 0; p < NumPhases; p++) begin
        if ($isunknown(dfi_i.cmd[p].cs_n) || $isunknown(dfi_i.cmd[p].cke)) continue;
        decode_phase(p, dfi_i.cmd[p]);
      end
      command_now = command_seen && last_command == cycle;
      check_grants(command_now, had_before, previous);
      check_low_power(command_now);
    end
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  for (genvar r = 0; r < NumRanks; r++) begin : g_scrub
    assign scrub_o[r] = in_scrub[r];
  end

  // ===========================================================================
  // Frame rules, for one assumed origin
  // ===========================================================================
  // First index of events[rank][kind] at or after a cycle
  function automatic int lower_index(int rank, int kind, longint at);
    int lo;
    int hi;
    lo = 0;
    hi = events[rank][kind].size();
    while (lo < hi) begin
      int mid;
      mid = (lo + hi) / 2;
      if (longint'(events[rank][kind][mid]) < at) lo = mid + 1;
      else hi = mid;
    end
    return lo;
  endfunction

  // Commands of one rank and kind in cycles [lo, hi]
  function automatic int count_in(int rank, cmd_e kind, longint lo, longint hi);
    if (hi < lo) return 0;
    return lower_index(rank, int'(kind), hi + 1) - lower_index(rank, int'(kind), lo);
  endfunction

  // First such command, or -1
  function automatic longint first_in(int rank, cmd_e kind, longint lo, longint hi);
    int i;
    if (hi < lo) return -1;
    i = lower_index(rank, int'(kind), lo);
    if (i < events[rank][int'(kind)].size() && longint'(events[rank][int'(kind)][i]) <= hi) begin
      return longint'(events[rank][int'(kind)][i]);
    end
    return -1;
  endfunction

  function automatic int normal_in(int rank, longint lo, longint hi);
    return count_in(rank, CmdAct, lo, hi) + count_in(rank, CmdPre, lo, hi) +
        count_in(rank, CmdRd, lo, hi) + count_in(rank, CmdWr, lo, hi);
  endfunction

  function automatic bit in_self_refresh_during(int rank, longint lo, longint hi);
    foreach (sr_spans[rank][i]) begin
      if (longint'(sr_spans[rank][i].rise) <= hi && longint'(sr_spans[rank][i].fall) >= lo)
        return 1'b1;
    end
    if (in_sr[rank] && longint'(sr_since[rank]) <= hi) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit self_refresh_at(int rank, longint at);
    foreach (sr_spans[rank][i]) begin
      if (longint'(sr_spans[rank][i].rise) <= at && longint'(sr_spans[rank][i].fall) > at)
        return 1'b1;
    end
    return in_sr[rank] && longint'(sr_since[rank]) <= at;
  endfunction

  // Maintenance and normal commands of a rank in a range, for a failure
  function automatic string commands_in(int rank, longint lo, longint hi);
    string text;
    cmd_e  kinds[10];
    text  = "";
    kinds = '{CmdAct, CmdPre, CmdPrea, CmdRd, CmdWr, CmdRef, CmdZqcs, CmdPde, CmdPdx, CmdSre};
    foreach (kinds[k]) begin
      for (
          int i = lower_index(rank, int'(kinds[k]), lo);
          i < events[rank][int'(kinds[k])].size() && longint'(events[rank][int'(kinds[k])][i]) <= hi;
          i++
      ) begin
        text = {text, $sformatf(" %s@%0d", kinds[k].name(), events[rank][int'(kinds[k])][i])};
      end
    end
    return text;
  endfunction

  // dfi_phymstr_req high at the port in a cycle
  function automatic bit master_asked(longint at);
    foreach (mstr_req_spans[i]) begin
      if (longint'(mstr_req_spans[i].rise) <= at
          && (mstr_req_spans[i].fall == 0 || longint'(mstr_req_spans[i].fall) > at)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Index of the request span that covers a cycle, or -1
  function automatic int span_at(input req_span_t spans[$], longint at);
    for (int i = spans.size() - 1; i >= 0; i--) begin
      if (longint'(spans[i].rise) <= at && (spans[i].fall == 0 || longint'(spans[i].fall) > at)) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Last PREA of any rank in cycles [lo, hi], or -1
  function automatic longint last_prea_in(longint lo, longint hi);
    longint last;
    last = -1;
    for (int r = 0; r < NumRanks; r++) begin
      int i;
      i = lower_index(r, int'(CmdPrea), hi + 1) - 1;
      if (i >= 0 && longint'(events[r][int'(CmdPrea)][i]) >= lo
          && longint'(events[r][int'(CmdPrea)][i]) > last) begin
        last = longint'(events[r][int'(CmdPrea)][i]);
      end
    end
    return last;
  endfunction

  // A rank with CKE_LOW clear has had an SRX and no REF since, up to a cycle
  function automatic bit ref_owed(longint at);
    for (int r = 0; r < NumRanks; r++) begin
      int i;
      if (cke_low[r]) continue;
      i = lower_index(r, int'(CmdSrx), at + 1) - 1;
      if (i < 0) continue;
      if (count_in(r, CmdRef, longint'(events[r][int'(CmdSrx)][i]) + 1, at) == 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The update slot of window start w took a PHY master request: it
  // acknowledged one, or the request it took dropped before the slot's
  // first grant and either had no self-refresh, dropped SreCut + 1 or more
  // cycles before the last PREA or put a rank into self-refresh. A request
  // that stays high without an acknowledge, or a later self-refresh drop
  // without SRE, may have waited for a REF and is left out.
  function automatic bit master_taken(longint w, longint update);
    longint first_rise;
    longint drop_at;
    longint entry_end;
    longint prea_at;
    int     k;
    if (w <= longint'(ready_cycle)) return 1'b0;
    first_rise = -1;
    foreach (grants[i]) begin
      if (longint'(grants[i].rise) < w || longint'(grants[i].rise) > w + update) continue;
      if (grants[i].kind == GrantPhyMstr) return 1'b1;
      if (first_rise < 0) first_rise = longint'(grants[i].rise);
    end
    k = span_at(mstr_req_spans, w - 1);
    if (k < 0 || mstr_req_spans[k].fall == 0) return 1'b0;
    drop_at = longint'(mstr_req_spans[k].fall);
    if (drop_at > w + update || (first_rise >= 0 && drop_at > first_rise)) return 1'b0;
    if (!mstr_req_spans[k].self_refresh) return 1'b1;
    entry_end = (first_rise >= 0) ? first_rise : w + update + 3;
    prea_at   = last_prea_in(w + 4, entry_end);
    if (prea_at >= 0 && drop_at + SreCut < prea_at) return 1'b1;
    for (int r = 0; r < NumRanks; r++) if (count_in(r, CmdSre, w + 4, entry_end) != 0) return 1'b1;
    return 1'b0;
  endfunction

  // Position of a cycle within its frame, for window-relative checks
  function automatic longint frame_pos(longint at, longint origin, longint frame);
    longint d;
    d = at - origin;
    d = d % frame;
    if (d < 0) d += frame;
    return d;
  endfunction

  // Layouts that may be active in a window that begins in cycle w: the last
  // one copied before w, up to the last whose commit ran across w
  function automatic void layouts_at(longint w, output int first, output int last);
    first = 0;
    last  = 0;
    foreach (layouts[k]) begin
      if (layouts[k].copy_hi < w) first = k;
      if (layouts[k].copy_lo <= w) last = k;
    end
    if (last < first) last = first;
  endfunction

  // Refresh windows of a rank under a layout
  function automatic bit ref_window(cfg_t c, int rank, longint n);
    if (c.rank_hard[rank]) return n == 2 * rank;
    return (n % 2 == 1 && n != 1) || (n % 2 == 0 && !c.rank_hard[n/2]);
  endfunction

  // Slots of one window under one layout. The ZQCS count of each rank
  // restarts when the layout sets ZQ_EN after it was clear.
  function automatic int window_violations(cfg_t c, longint w, int n, longint upto,
                                           inout int zq_gap[NumRanks], inout bit zq_phase[NumRanks],
                                           inout bit zq_on[NumRanks], input bit verbose);
    /*verilator no_inline_task*/
    int     bad;
    longint update;
    longint drain;
    string  where;

    bad    = 0;
    update = update_slot_len(c);
    drain  = update_drain(c);

    // Refresh slot of a hard rank, none with CKE_LOW set
    if (n % 2 == 0 && c.refresh.ref_en && c.rank_hard[n/2] && !cke_low[n/2]) begin
      int     k;
      longint lo;
      longint hi;
      longint ref_at;
      longint prea_at;
      longint zq_at;
      int     refs;
      k  = n / 2;
      lo = w + 4;
      hi = w + refresh_slot_len(c, k) + 3;
      if (c.refresh.zq_en && !zq_on[k]) begin
        zq_gap[k]   = 0;
        zq_phase[k] = 1'b0;
      end
      zq_on[k] = c.refresh.zq_en;
      if (hi < upto) begin
        where   = $sformatf("rank %0d slot of cycles %0d to %0d", k, lo, hi);
        refs    = count_in(k, CmdRef, lo, hi);
        ref_at  = first_in(k, CmdRef, lo, hi);
        prea_at = first_in(k, CmdPrea, lo, hi);
        zq_at   = first_in(k, CmdZqcs, lo, hi);
        if (refs != 1) begin
          bad++;
          if (verbose) fail($sformatf("%s holds %0d REF", where, refs));
        end
        if (prea_at < 0 || (ref_at >= 0 && prea_at > ref_at)) begin
          bad++;
          if (verbose) fail($sformatf("%s has no PREA before its REF", where));
        end
        if (normal_in(k, lo, hi) != 0) begin
          bad++;
          if (verbose)
            fail($sformatf(
                 "%s holds %0d normal commands:%s",
                 where,
                 normal_in(
                     k, lo, hi
                 ),
                 commands_in(
                     k, lo, hi
                 )
                 ));
        end
        if (count_in(k, CmdPde, lo, hi) != 0) begin
          bad++;
          if (verbose)
            fail($sformatf(
                 "%s holds a PDE, commands from cycle %0d:%s",
                 where,
                 w - 40,
                 commands_in(
                     k, w - 40, hi
                 )
                 ));
        end
        // A slot whose PREA falls inside tXSDLL of an SRX has no scrub
        // phase, and the last two cycles of that count may go either way
        if (scrub_on(
                c
            ) && scrub_count_in(
                k, CmdRd, lo, hi
            ) != int'(c.refresh.scrub_count) && !phase_lost_in(
                k, lo - 4, hi
            ) && !(scrub_count_in(
                k, CmdRd, lo, hi
            ) == 0 && count_in(
                k, CmdSrx, lo - (int'(c.timing.xsdll) + 3) / 4 - 2, lo + 8
            ) != 0)) begin
          bad++;
          if (verbose)
            fail($sformatf(
                 "%s holds %0d scrub reads, SCRUB_COUNT is %0d",
                 where,
                 scrub_count_in(
                     k, CmdRd, lo, hi
                 ),
                 c.refresh.scrub_count
                 ));
        end
        if (count_in(k, CmdZqcs, lo, hi) > 1 || (zq_at >= 0 && zq_at < ref_at)) begin
          bad++;
          if (verbose) fail($sformatf("%s: ZQCS not once after the REF", where));
        end

        // ZQCS every ZQ_INTERVAL-th slot once the pattern has started
        if (c.refresh.zq_en) begin
          int interval;
          interval = (c.refresh.zq_interval == 0) ? 1 : int'(c.refresh.zq_interval);
          zq_gap[k]++;
          if (zq_at >= 0) begin
            if (zq_phase[k] && zq_gap[k] != interval) begin
              bad++;
              if (verbose)
                fail($sformatf(
                     "%s: ZQCS %0d slots after the last, interval %0d", where, zq_gap[k], interval
                     ));
            end
            zq_phase[k] = 1'b1;
            zq_gap[k]   = 0;
          end else if (zq_gap[k] >= interval && (zq_phase[k] || zq_gap[k] > interval)) begin
            bad++;
            if (verbose)
              fail($sformatf("%s: no ZQCS for %0d slots, interval %0d", where, zq_gap[k], interval
                   ));
            zq_gap[k] = 0;
          end
        end else if (zq_at >= 0) begin
          bad++;
          if (verbose) fail($sformatf("%s: ZQCS with ZQ_EN clear", where));
        end
      end
    end

    // Update slot
    if (n == 1 && update != 0 && w + update + 4 < upto) begin
      int     served;
      int     order;
      longint hold_end;
      longint mstr_rise;
      longint mstr_fall;
      bit     mstr_sr;
      longint first_rise;
      longint upd_rise;
      int     mstr_span;
      int     upd_span;
      bit     dropped_sr;
      bit     late_sr_drop;
      served       = 0;
      first_rise   = -1;
      upd_rise     = -1;
      dropped_sr   = 1'b0;
      late_sr_drop = 1'b0;
      order        = 3;  // PHY master, PHY update, controller update
      hold_end     = w + update + 3;
      mstr_rise    = -1;
      mstr_fall    = -1;
      mstr_sr      = 1'b0;
      where        = $sformatf("update slot of cycles %0d to %0d", w + 1, w + update);
      foreach (grants[i]) begin
        longint rise;
        longint fall;
        longint grant_end;
        rise = longint'(grants[i].rise);
        fall = (grants[i].fall == 0) ? upto : longint'(grants[i].fall);
        if (rise < w || rise > w + update) continue;
        served++;
        if (first_rise < 0) first_rise = rise;
        if (grants[i].kind == GrantPhyUpd && upd_rise < 0) upd_rise = rise;
        if (rise < w + drain + 3 || fall > w + update) begin
          bad++;
          if (verbose)
            fail($sformatf(
                 "%s: grant %0d high in cycles %0d to %0d", where, grants[i].kind, rise, fall - 1));
        end
        if (grants[i].kind >= order) begin
          bad++;
          if (verbose) fail($sformatf("%s: grant %0d out of order", where, grants[i].kind));
        end
        order     = grants[i].kind;

        // A self-refresh PHY master runs out X_upd cycles before the
        // slot, so that tXS after the SRX ends inside it
        grant_end = w + update;
        if (grants[i].kind == GrantPhyMstr && grants[i].self_refresh)
          grant_end = w + update - update_sr_exit(c);
        if (fall < grant_end && (grants[i].kind != GrantCtrl || grants[i].acked)
            && grants[i].drop != GrantDrop) begin
          bad++;
          if (verbose)
            fail($sformatf(
                 "%s: grant %0d falls %0d cycles after its request or acknowledge",
                 where,
                 grants[i].kind,
                 grants[i].drop
                 ));
        end
        if (grants[i].kind == GrantCtrl) begin
          if (fall < w + update) hold_end = fall + 4;
          if (!grants[i].acked && fall - rise != CtrlupdNoAck && fall != w + update) begin
            bad++;
            if (verbose)
              fail($sformatf("%s: unacknowledged ctrlupd_req high %0d cycles", where, fall - rise));
          end
        end
        if (grants[i].kind == GrantPhyMstr) begin
          mstr_rise = rise;
          mstr_fall = fall;
          mstr_sr   = grants[i].self_refresh;
        end
        if (mstr_sr && grants[i].kind != GrantPhyMstr) begin
          bad++;
          if (verbose)
            fail($sformatf("%s: grant %0d after a self-refresh PHY master", where, grants[i].kind));
        end
      end

      // A self-refresh PHY master request that drops before its
      // acknowledge gets no SRE when it drops more than SreCut cycles
      // before the last PREA, and none later than five cycles after the
      // drop. Ranks that did enter take SRX, and the slot then runs to its
      // full length without a grant.
      mstr_span = span_at(mstr_req_spans, w - 1);
      if (mstr_span >= 0 && mstr_rise < 0 && mstr_req_spans[mstr_span].fall != 0
          && longint'(mstr_req_spans[mstr_span].fall) <= w + update) begin
        longint drop_at;
        longint entry_end;
        drop_at   = longint'(mstr_req_spans[mstr_span].fall);
        entry_end = (first_rise >= 0) ? first_rise : w + update + 3;

        // A self-refresh drop from P - 2 on with no REF owed may leave every
        // SRE out and still runs the slot to its full length without a grant.
        if (mstr_req_spans[mstr_span].self_refresh) begin
          longint prea_at;
          prea_at      = last_prea_in(w + 4, w + update + 3);
          late_sr_drop = prea_at >= 0 && drop_at + SreCut >= prea_at && !ref_owed(prea_at);
        end
        for (int r = 0; r < NumRanks; r++) begin
          for (
              int i = lower_index(r, int'(CmdSre), w + 4);
              i < events[r][int'(CmdSre)].size()
              && longint'(events[r][int'(CmdSre)][i]) <= entry_end;
              i++
          ) begin
            longint sre_at;
            longint prea_at;
            sre_at     = longint'(events[r][int'(CmdSre)][i]);
            prea_at    = last_prea_in(w + 4, sre_at);
            dropped_sr = 1'b1;
            if (!mstr_req_spans[mstr_span].self_refresh || prea_at < 0
                || drop_at + SreCut < prea_at || sre_at > drop_at + SreAfterDrop) begin
              bad++;
              if (verbose)
                fail($sformatf(
                     "%s: SRE of rank %0d in cycle %0d, the PHY master request dropped in cycle %0d and the last PREA was in cycle %0d",
                     where,
                     r,
                     sre_at,
                     drop_at,
                     prea_at
                     ));
            end
            if (count_in(r, CmdSrx, sre_at + 1, w + update + 3) == 0) begin
              bad++;
              if (verbose)
                fail($sformatf(
                     "%s: no SRX of rank %0d after its SRE in cycle %0d for a dropped request",
                     where,
                     r,
                     sre_at
                     ));
            end
          end
        end
        if (dropped_sr && first_rise >= 0) begin
          bad++;
          if (verbose)
            fail($sformatf(
                 "%s: grant in cycle %0d after SREs for a dropped PHY master request",
                 where,
                 first_rise
                 ));
        end
      end
      if (served == 0 && !dropped_sr && !late_sr_drop) begin
        bad++;
        if (verbose) fail($sformatf("%s granted nothing", where));
      end

      // After a slot that took a PHY master request, a PHY update that is
      // also asked for at w - 1 goes first and the PHY master waits
      upd_span = span_at(upd_req_spans, w - 1);
      if (mstr_span >= 0 && upd_span >= 0 && master_taken(w - 8 * frame_window(c), update)) begin
        if (mstr_rise >= 0) begin
          bad++;
          if (verbose)
            fail($sformatf(
                 "%s: PHY master served ahead of the PHY update after a slot that took one", where
                 ));
        end
        if (upd_rise < 0 && (upd_req_spans[upd_span].fall == 0
                             || longint'(upd_req_spans[upd_span].fall) > w + drain + 3)) begin
          bad++;
          if (verbose)
            fail($sformatf("%s: no PHY update after a slot that took a PHY master", where));
        end
      end
      for (int r = 0; r < NumRanks; r++) begin
        if (normal_in(r, w + 4, hold_end) != 0) begin
          bad++;
          if (verbose)
            fail($sformatf(
                 "%s: rank %0d has %0d normal commands up to cycle %0d",
                 where,
                 r,
                 normal_in(
                     r, w + 4, hold_end
                 ),
                 hold_end
                 ));
        end
        if (count_in(r, CmdPde, w + 4, hold_end) != 0) begin
          bad++;
          if (verbose) fail($sformatf("%s: PDE of rank %0d", where, r));
        end
        if (!master_asked(w - 1) && count_in(r, CmdPdx, w + 4, hold_end) != 0) begin
          bad++;
          if (verbose) fail($sformatf("%s: PDX of rank %0d without a PHY master", where, r));
        end
      end
      foreach (lp_spans[i]) begin
        longint lp_fall_at;
        lp_fall_at = (lp_spans[i].fall == 0) ? upto : longint'(lp_spans[i].fall);
        if (longint'(lp_spans[i].rise) <= w + update && lp_fall_at > w + 4) begin
          bad++;
          if (verbose)
            fail($sformatf(
                 "%s: dfi_lp_ctrl_req high in cycles %0d to %0d",
                 where,
                 lp_spans[i].rise,
                 lp_fall_at - 1
                 ));
        end
      end

      // PHY master: PREA to every rank first, and in self-refresh SRE
      // before and SRX after the grant, with tXS inside the slot
      if (mstr_rise >= 0) begin
        for (int r = 0; r < NumRanks; r++) begin
          if (self_refresh_at(r, w)) continue;
          if (count_in(r, CmdPrea, w + 4, mstr_rise - 3) == 0) begin
            bad++;
            if (verbose) fail($sformatf("%s: no PREA of rank %0d before phymstr_ack", where, r));
          end
          if (mstr_sr && count_in(r, CmdSre, w + 4, mstr_rise - 3) == 0) begin
            bad++;
            if (verbose) fail($sformatf("%s: no SRE of rank %0d before phymstr_ack", where, r));
          end
          if (mstr_sr && count_in(r, CmdSrx, mstr_fall, w + update + 3) == 0) begin
            bad++;
            if (verbose) fail($sformatf("%s: no SRX of rank %0d after phymstr_ack", where, r));
          end
        end
        if (mstr_sr && mstr_fall > w + update - update_sr_exit(c)) begin
          bad++;
          if (verbose)
            fail($sformatf(
                 "%s: phymstr_ack falls in cycle %0d, after cycle %0d",
                 where,
                 mstr_fall,
                 w + update - update_sr_exit(
                     c
                 )
                 ));
        end
      end
    end
    return bad;
  endfunction

  // Window start, window number and offset of a cycle in an epoch
  function automatic void place(longint at, longint origin, longint window, output longint start,
                                output longint n, output longint offset);
    longint pos;
    pos    = frame_pos(at, origin, 8 * window);
    n      = pos / window;
    offset = pos - n * window;
    start  = at - offset;
  endfunction

  // Whether cycle at lies in a slot of the given kind under any layout that
  // may be active in its window, with its place in the frame
  function automatic bit in_slot(slot_e kind, int rank, longint at, longint origin, longint window,
                                 output longint start, output longint n, output longint offset);
    int first;
    int last;
    place(at, origin, window, start, n, offset);
    layouts_at(start, first, last);
    for (int k = first; k <= last; k++) begin
      cfg_t   c;
      longint update;
      bit     refresh;
      c = layouts[k].cfg;
      if (kind == SlotUpdate) begin
        update = update_slot_len(c);
        if (n == 1 && update != 0 && offset >= update_drain(c) + 3 && offset <= update - 1)
          return 1'b1;
      end else begin
        refresh = ref_window(c, rank, n) && offset >= 4 && offset <= refresh_slot_len(c, rank) + 3;
        if (refresh && (kind == SlotScrub || c.refresh.ref_en)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Violations of the frame rules of epoch e with window 0 of frame 0 at
  // origin. Only windows that begin after from and end before upto are
  // checked, and only commands of the epoch's own cycles.
  function automatic int frame_violations(int e, longint origin, longint from, longint upto,
                                          bit verbose);
    /*verilator no_inline_task*/
    int     bad;
    longint window;
    longint frame;
    longint first_frame;
    longint last_frame;
    longint win_from;
    longint win_to;
    longint ev_from;
    longint ev_to;
    int     zq_gap      [NumRanks];
    bit     zq_phase    [NumRanks];
    bit     zq_on       [NumRanks];

    bad      = 0;
    window   = epochs[e].window;
    frame    = 8 * window;
    win_from = (epochs[e].win_from > from) ? epochs[e].win_from : from;
    win_to   = (epochs[e].win_to >= 0 && epochs[e].win_to < upto) ? epochs[e].win_to : upto;
    ev_from  = (epochs[e].ev_from > from) ? epochs[e].ev_from : from;
    ev_to    = (epochs[e].ev_to >= 0 && epochs[e].ev_to < upto) ? epochs[e].ev_to : upto;
    if (epochs[e].first_n >= 0 && origin + epochs[e].first_n * window > win_from)
      win_from = origin + epochs[e].first_n * window;
    for (int r = 0; r < NumRanks; r++) begin
      zq_gap[r]   = 0;
      zq_phase[r] = 1'b0;
      zq_on[r]    = 1'b1;
    end
    first_frame = (win_from - origin) / frame - 1;
    last_frame  = (win_to - origin) / frame + 1;

    // Slots of every window, under the layout of its start. A window that
    // a commit ran across may have either layout, and the one with fewer
    // violations is taken.
    for (longint f = first_frame; f <= last_frame; f++) begin
      for (int n = 0; n < 8; n++) begin
        longint w;
        int     first;
        int     last;
        int     best;
        int     best_k;
        w = origin + f * frame + n * window;
        if (w < win_from || w >= win_to) continue;
        layouts_at(w, first, last);
        best   = -1;
        best_k = first;
        for (int k = first; k <= last; k++) begin
          int gap  [NumRanks];
          bit phase[NumRanks];
          bit on   [NumRanks];
          int v;
          gap   = zq_gap;
          phase = zq_phase;
          on    = zq_on;
          v     = window_violations(layouts[k].cfg, w, n, upto, gap, phase, on, 1'b0);
          if (best < 0 || v < best) begin
            best   = v;
            best_k = k;
          end
        end
        bad += window_violations(layouts[best_k].cfg, w, n, upto, zq_gap, zq_phase, zq_on, verbose);
      end
    end

    // Every REF inside a slot of its rank, at most one per window. A soft
    // rank's REF just previous its SRE belongs to the self-refresh entry.
    for (int r = 0; r < NumRanks; r++) begin
      longint last_window;
      last_window = -1;
      for (int i = 0; i < events[r][int'(CmdRef)].size(); i++) begin
        longint at;
        longint start;
        longint n;
        longint offset;
        at = longint'(events[r][int'(CmdRef)][i]);
        if (at < ev_from || at >= ev_to) continue;
        if (entry_ref(r, ref_ncks[r][i])) continue;
        if (!in_slot(SlotRefresh, r, at, origin, window, start, n, offset)) begin
          bad++;
          if (verbose)
            fail($sformatf("REF of rank %0d in cycle %0d, window %0d offset %0d", r, at, n, offset
                 ));
        end
        if (start == last_window) begin
          bad++;
          if (verbose) fail($sformatf("second REF of rank %0d in the window of cycle %0d", r, at));
        end
        last_window = start;
      end
    end

    // Every scrub command inside a refresh slot of its rank
    for (int r = 0; r < NumRanks; r++) begin
      cmd_e kinds[4];
      kinds = '{CmdAct, CmdPre, CmdRd, CmdWr};
      foreach (kinds[j]) begin
        foreach (scrub_events[r][int'(kinds[j])][i]) begin
          longint at;
          longint start;
          longint n;
          longint offset;
          at = longint'(scrub_events[r][int'(kinds[j])][i]);
          if (at < ev_from || at >= ev_to) continue;
          if (!in_slot(SlotScrub, r, at, origin, window, start, n, offset)) begin
            bad++;
            if (verbose)
              fail($sformatf(
                   "scrub %s of rank %0d in cycle %0d, window %0d offset %0d",
                   kinds[j].name(),
                   r,
                   at,
                   n,
                   offset
                   ));
          end
        end
      end
    end

    // A soft rank may postpone up to eight refreshes. Its credit rises at
    // the start of its own window outside self-refresh and falls with each
    // REF, and must never pass 8 at a window start. It is zero while REF_EN
    // is clear or the rank is hard.
    for (int r = 0; r < NumRanks; r++) begin
      int     credit;
      longint last;
      if (cke_low[r]) continue;
      credit = 0;
      last   = win_from;
      for (longint f = first_frame; f <= last_frame; f++) begin
        longint start;
        int     first;
        int     newest;
        cfg_t   c;
        cfg_t   d;
        start = origin + f * frame + 2 * r * window;
        if (start < win_from) continue;
        if (start + window + 4 >= win_to) break;
        layouts_at(start, first, newest);
        c = layouts[first].cfg;
        d = layouts[newest].cfg;
        if (!c.refresh.ref_en || c.rank_hard[r] || !d.refresh.ref_en || d.rank_hard[r]) begin
          credit = 0;
          last   = start;
          continue;
        end
        credit -= count_in(r, CmdRef, last, start - 1);
        last = start;
        if (credit < -8) begin
          bad++;
          if (verbose)
            fail($sformatf("soft rank %0d ran %0d refreshes ahead by cycle %0d", r, -credit, start
                 ));
        end
        // The credit stands still when the window starts in self-refresh.
        // An entry later in the window, after the slot's REF, keeps it.
        if (self_refresh_at(r, start + CmdDelay + 1)) continue;
        credit++;
        if (credit > 8) begin
          bad++;
          if (verbose)
            fail($sformatf(
                 "soft rank %0d owes %0d refreshes at its window in cycle %0d", r, credit, start));
        end
      end
    end

    // Grants only inside update slots
    foreach (grants[i]) begin
      longint rise;
      longint start;
      longint n;
      longint offset;
      rise = longint'(grants[i].rise);
      if (rise < ev_from || rise >= ev_to) continue;
      if (!in_slot(SlotUpdate, 0, rise, origin, window, start, n, offset)) begin
        bad++;
        if (verbose)
          fail($sformatf(
               "grant %0d rises in cycle %0d, frame position %0d",
               grants[i].kind,
               rise,
               frame_pos(
                   rise, origin, frame
               )
               ));
      end
    end
    return bad;
  endfunction

  // ===========================================================================
  // Frame check over every origin the commits allow
  // ===========================================================================
  // Origins of epoch e with no violation, from the first maintenance cycle
  // to upto
  function automatic void epoch_origins(int e, longint upto, output longint lo, output longint hi,
                                        output int best, output longint best_origin);
    longint from;
    lo          = -1;
    hi          = -1;
    best        = -1;
    best_origin = -1;
    if (e < 0 || e >= epochs.size() || !ready) return;
    from = longint'(ready_cycle);
    for (longint o = epochs[e].origin_lo; o <= epochs[e].origin_hi; o++) begin
      int bad;
      bad = frame_violations(e, o, from, upto, 1'b0);
      if (best < 0 || bad < best) begin
        best        = bad;
        best_origin = o;
      end
      if (bad == 0) begin
        if (lo < 0) lo = o;
        hi = o;
      end
    end
  endfunction

  // Origins of the frame that runs now
  function automatic void feasible_origins(longint upto, output longint lo, output longint hi,
                                           output int best, output longint best_origin);
    epoch_origins(epochs.size() - 1, upto, lo, hi, best, best_origin);
  endfunction

  // A soft rank's REF shortly before its SRE belongs to the self-refresh entry
  function automatic bit entry_ref(int rank, longint unsigned nck);
    longint at;
    at = longint'(nck / 4);
    return have_cfg && !cfg.rank_hard[rank] && count_in(
        rank, CmdSre, at, at + ceil4(cfg.timing.rfc) + 32
    ) != 0;
  endfunction

  // No two ranks refresh together, the REF of a self-refresh entry included
  function automatic void check_ref_overlap();
    if (!have_cfg) return;
    for (int r = 0; r < NumRanks; r++) begin
      for (int q = r + 1; q < NumRanks; q++) begin
        foreach (ref_ncks[r][i]) begin
          foreach (ref_ncks[q][j]) begin
            longint unsigned a;
            longint unsigned b;
            a = ref_ncks[r][i];
            b = ref_ncks[q][j];
            if ((a <= b && b < a + cfg.timing.rfc) || (b <= a && a < b + cfg.timing.rfc)) begin
              ref_overlaps++;
              fail($sformatf(
                   "REF of rank %0d at nCK %0d%s and of rank %0d at nCK %0d%s are less than tRFC apart",
                   r,
                   a,
                   entry_ref(
                       r, a
                   ) ? " (self-refresh entry)" : "",
                   q,
                   b,
                   entry_ref(
                       q, b
                   ) ? " (self-refresh entry)" : ""
                   ));
            end
          end
        end
      end
    end
  endfunction

  // A slot reads SCRUB_COUNT lines, one ACT and one RD each, and the PREA of
  // a PHY master or a self-refresh entry is followed by none
  function automatic void check_scrub_phases();
    foreach (scrub_phases[i]) begin
      scrub_phase_t ph;
      int unsigned  want;
      int           xsdll_cycles;
      bit           xsdll_edge;
      ph = scrub_phases[i];
      if (ph.close == 0) continue;
      want = ph.count;
      // With REF_EN set the REF of a self-refresh entry is the REF of the
      // rank's slot, so a slot followed by an entry keeps its scrub lines
      if (ph.close_kind != CmdRef) want = 0;

      // No scrub phase while tXSDLL of an SRX still runs in the cycle after
      // the PREA is decided. The controller counts ceil(tXSDLL / 4) + 1
      // cycles from the cycle after the SRX is decided, so the PREA is at
      // most that count less one after the SRX at the DFI. A PREA on the
      // next two cycles may go either way.
      xsdll_cycles = (int'(cfg.timing.xsdll) + 3) / 4 + 1;
      xsdll_edge   = 1'b0;
      if (count_in(ph.rank, CmdSrx, longint'(ph.open) - xsdll_cycles + 1, longint'(ph.open)) != 0)
        want = 0;
      else if (count_in(
              ph.rank, CmdSrx, longint'(ph.open) - xsdll_cycles - 1, longint'(ph.open)
          ) != 0)
        xsdll_edge = 1'b1;

      // A soft rank's slot can reach its stop point early, a hard rank's is
      // sized for every line unless a lost read ends its phase
      if (xsdll_edge && ph.reads == 0 && ph.lines == 0) continue;
      if ((cfg.rank_hard[ph.rank] && !phase_lost_in(
              ph.rank, longint'(ph.open), longint'(ph.open)
          ) ? ph.reads != want : ph.reads > want) || ph.lines != ph.reads) begin
        fail($sformatf(
             "rank %0d: %0d scrub reads and %0d ACT from the PREA in cycle %0d to the %s in cycle %0d, expected %0d",
             ph.rank,
             ph.reads,
             ph.lines,
             ph.open,
             ph.close_kind == CmdNop ? "PHY master grant" : ph.close_kind.name(),
             ph.close,
             want
             ));
      end
    end
  endfunction

  // Close the run: fail when no origin fits every frame rule of a run of
  // the frame
  function automatic void finish(longint upto);
    /*verilator no_inline_task*/
    bit maintained;
    check_ref_overlap();
    check_scrub_phases();
    if (!ready || !have_cfg) return;
    maintained = 1'b0;
    foreach (layouts[k]) begin
      if (layouts[k].cfg.refresh.ref_en || update_slot_len(layouts[k].cfg) != 0) maintained = 1'b1;
    end
    if (!maintained) return;
    foreach (epochs[e]) begin
      longint lo;
      longint hi;
      int     best;
      longint best_origin;
      if (epochs[e].win_to >= 0 && epochs[e].win_to <= longint'(ready_cycle)) continue;
      epoch_origins(e, upto, lo, hi, best, best_origin);
      if (lo < 0) begin
        fail($sformatf(
             "no frame origin in cycles %0d to %0d fits the refresh and update rules, the best has %0d violations:",
             epochs[e].origin_lo,
             epochs[e].origin_hi,
             best
             ));
        void'(frame_violations(e, best_origin, longint'(ready_cycle), upto, 1'b1));
      end else begin
        $display("maint monitor: frame origin in cycles %0d to %0d fits every rule", lo, hi);
      end
    end
  endfunction

  function automatic void print_counts();
    $display("");
    $display("Maintenance commands per rank");
    $display("rank   REF  PREA  ZQCS   PDE   PDX   SRE   SRX");
    for (int r = 0; r < NumRanks; r++) begin
      $display("%4d  %4d  %4d  %4d  %4d  %4d  %4d  %4d", r, count[r][int'(CmdRef)],
               count[r][int'(CmdPrea)], count[r][int'(CmdZqcs)], count[r][int'(CmdPde)],
               count[r][int'(CmdPdx)], count[r][int'(CmdSre)], count[r][int'(CmdSrx)]);
    end
    $display("");
    $display(
        "Update grants: kind, count, cycles high (fewest, most), falls after a drop, without acknowledge");
    for (int k = 2; k >= 0; k--) begin
      int     n;
      int     dropped;
      int     bare;
      longint low;
      longint high;
      n       = 0;
      dropped = 0;
      bare    = 0;
      low     = -1;
      high    = -1;
      foreach (grants[i]) begin
        longint length;
        if (grants[i].kind != k || grants[i].fall == 0) continue;
        length = longint'(grants[i].fall - grants[i].rise);
        n++;
        if (low < 0 || length < low) low = length;
        if (length > high) high = length;
        if (grants[i].drop >= 0) dropped++;
        if (k == GrantCtrl && !grants[i].acked) bare++;
      end
      $display("%-16s %4d  %4d %4d  %4d  %4d",
               k == GrantPhyMstr ? "phymstr_ack" : k == GrantPhyUpd ? "phyupd_ack" : "ctrlupd_req",
               n, low, high, dropped, bare);
    end
    $display("low-power requests %0d, REF overlaps between ranks %0d", lp_spans.size(),
             ref_overlaps);
  endfunction

endmodule
