// =============================================================================
// ref_tb_pkg.sv : slot arithmetic and event types of the refresh testbench
// =============================================================================

package ref_tb_pkg;

  import vd_pkg::*;
  import vd_reg_pkg::*;

  // State that the PHY master requests ask for
  typedef enum int {
    SelRandom,
    SelSelf,
    SelIdle
  } master_sel_e;

  // Level 2 wait of one maintenance command, nCK
  localparam int PaWait = 4 * NumRanks + 1;
  // Cycles between the last update handshake and the end of the slot
  localparam int TailCycles = 2;

  // Maintenance command decided by the stub arbiter
  typedef struct {
    bit     valid;
    int     rank;
    cmd_e   cmd;
    longint nck;
  } decision_t;

  function automatic int imax(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int imin(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int ceil4(input int value);
    return (value + 3) / 4;
  endfunction

  // ---------------------------------------------------------------------------
  // Slot arithmetic of the specification
  // ---------------------------------------------------------------------------
  // Time from the hold to the first legal PREA, plus three phases, and at
  // least the two cycles from the slot start to the first decision
  function automatic int close_nck(input timing_t t);
    return imax(imax(imax(int'(t.ras), int'(t.rtp)), int'(t.cwl) + 4 + int'(t.wr)) + 3, 8);
  endfunction

  // Shortest time between two decisions of one slot, three cycles
  localparam int NextGap = 12;

  function automatic int window_cycles(input cfg_t c);
    return int'(c.timing.refi) / 32;
  endfunction

  function automatic int frame_cycles(input cfg_t c);
    return 8 * window_cycles(c);
  endfunction

  // CAS turns of the bound, with R = NumRanks
  function automatic int bound_d(input timing_t t);
    return imax(int'(t.cl) - int'(t.cwl), 0);
  endfunction

  function automatic int turn_rd(input timing_t t);
    return imax(int'(t.ccd_l), 4 + int'(t.wtr_l) + int'(t.cl)) + int'(t.rtr) - 1;
  endfunction

  function automatic int turn_wr(input timing_t t);
    return imax(int'(t.ccd_l), imax(int'(t.rtw) - bound_d(t), 0)) + bound_d(t) + int'(t.rtr) - 1;
  endfunction

  // One scrub line, T_line, with the RMW delay T_rmw in cycles
  function automatic int line_nck(input cfg_t c);
    timing_t t;
    int g_2, turn, rmw;
    t = c.timing;
    g_2 =
        imax(imax(int'(t.ccd_l), imax(int'(t.rtw) - bound_d(t), 0)), int'(t.wtr_l) - int'(t.wtr_s));
    turn = imax(turn_rd(t), turn_wr(t)) + g_2 + bound_d(t) + int'(t.rtr) + 7;
    rmw  = CmdDelay + (6 + int'(c.dfi.trddata_en) + int'(c.dfi.tphy_rdlat)) / 4 + 3 + RmwStoreDelay + 2;
    return imax(
        int'(t.rp), 12
    ) + imax(
        int'(t.rcd), 8
    ) + int'(t.cl) + int'(t.wr) + 4 * rmw + 2 * PaWait + 2 * (NumRanks - 1) * turn + turn_rd(
        t
    ) + turn_wr(
        t
    ) + 10;
  endfunction

  function automatic bit scrub_on(input cfg_t c);
    return ScrubEnable && c.refresh.scrub_en && c.refresh.scrub_count != 0;
  endfunction

  // REF, tRFC and ZQCS after the last scrub line
  function automatic int tail_nck(input cfg_t c);
    int nck;
    nck = PaWait + imax(int'(c.timing.rfc), NextGap);
    if (c.refresh.zq_en) nck += int'(c.timing.zqcs) + PaWait;
    return nck;
  endfunction

  function automatic int slot_nck(input cfg_t c);
    int nck;
    nck = close_nck(c.timing) + PaWait + imax(int'(c.timing.rp), NextGap) + tail_nck(c);
    if (scrub_on(c)) nck += int'(c.refresh.scrub_count) * line_nck(c) + 24;
    return nck;
  endfunction

  // Cycles at the end of a slot in which no scrub line may start
  function automatic int stop_cycles(input cfg_t c);
    int nck;
    nck = line_nck(c) + imax(int'(c.timing.rfc), NextGap);
    if (c.refresh.zq_en) nck += int'(c.timing.zqcs) + PaWait;
    return ceil4(nck) + 3;
  endfunction

  // Power-down exit of the latency bound, in cycles
  function automatic int wake_cycles(input cfg_t c);
    int wake;
    wake = ceil4(int'(c.timing.cke) + int'(c.timing.xp)) + 11;
    if (c.pwr.lp_en) wake += int'(c.pwr.lp_wakeup_cycles);
    return wake;
  endfunction

  function automatic int slot_cycles(input cfg_t c, input int rank);
    int wake;
    wake = c.pwr.pd_en[rank] ? wake_cycles(c) : 0;
    return imin(ceil4(slot_nck(c)) + wake, window_cycles(c));
  endfunction

  function automatic int update_cycles(input cfg_t c);
    return imin(int'(c.refresh.upd_slot), window_cycles(c));
  endfunction

  function automatic int drain_cycles(input cfg_t c);
    int data;
    data = imax(
        int'(c.dfi.tphy_wrlat) + int'(c.dfi.tphy_wrdata),
        int'(c.dfi.trddata_en) + int'(c.dfi.tphy_rdlat)
    );
    return CmdDelay + ceil4(data + 8);
  endfunction

  function automatic int exit_cycles(input cfg_t c);
    return ceil4(PaWait + int'(c.timing.xs)) + 3;
  endfunction

endpackage
