// =============================================================================
// ref_tb_pkg.sv : slot arithmetic and event types of the refresh testbench
// =============================================================================

package ref_tb_pkg;

  import vd_pkg::*;
  import vd_reg_pkg::*;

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
  // Time from the hold to the first legal PREA, plus three phases
  function automatic int close_nck(input timing_t t);
    return imax(imax(imax(int'(t.ras), int'(t.rtp)), int'(t.cwl) + 4 + int'(t.wr)) + 3, 4);
  endfunction

  function automatic int window_cycles(input cfg_t c);
    return int'(c.timing.refi) / 32;
  endfunction

  function automatic int frame_cycles(input cfg_t c);
    return 8 * window_cycles(c);
  endfunction

  function automatic int slot_nck(input cfg_t c);
    int nck;
    nck = close_nck(c.timing) + 2 * PaWait + imax(int'(c.timing.rp), 8) +
        imax(int'(c.timing.rfc), 8);
    if (c.refresh.zq_en) nck += int'(c.timing.zqcs) + PaWait;
    return nck;
  endfunction

  // Power-down exit of the latency bound, in cycles
  function automatic int wake_cycles(input cfg_t c);
    int wake;
    wake = ceil4(int'(c.timing.cke) + int'(c.timing.xp)) + 8;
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
    return ceil4(PaWait + int'(c.timing.xs)) + 2;
  endfunction

endpackage
