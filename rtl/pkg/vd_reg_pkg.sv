// =============================================================================
// vd_reg_pkg.sv : register map and active configuration
// =============================================================================

package vd_reg_pkg;

  import vd_pkg::*;

  // ---------------------------------------------------------------------------
  // Timing set, every value in nCK
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0]  cl;
    logic [7:0]  cwl;
    logic [7:0]  rcd;
    logic [7:0]  rp;
    logic [7:0]  ras;
    logic [7:0]  rc;
    logic [7:0]  rtp;
    logic [7:0]  wr;
    logic [7:0]  ccd_s;
    logic [7:0]  ccd_l;
    logic [7:0]  rrd_s;
    logic [7:0]  rrd_l;
    logic [7:0]  faw;
    logic [7:0]  wtr_s;
    logic [7:0]  wtr_l;
    logic [7:0]  rtw;     // RD to WR, same rank
    logic [7:0]  rtr;     // idle nCK on DQ between bursts of two ranks
    logic [9:0]  rfc;
    logic [15:0] refi;
    logic [7:0]  xp;
    logic [7:0]  cke;
    logic [7:0]  ckesr;
    logic [7:0]  rdpden;
    logic [7:0]  wrpden;
    logic [10:0] xs;
    logic [10:0] xsdll;
    logic [7:0]  mod;
    logic [7:0]  mrd;
    logic [7:0]  zqcs;
  } timing_t;

  // ---------------------------------------------------------------------------
  // DFI timing and ODT, in DFI PHY clocks (nCK)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [5:0]                        tphy_wrlat;
    logic [3:0]                        tphy_wrdata;
    logic [5:0]                        trddata_en;
    logic [6:0]                        tphy_rdlat;   // largest rddata_en to rddata_valid
    logic [NumRanks-1:0][NumRanks-1:0] odt_rd_map;   // [target rank] -> ODT of each rank
    logic [NumRanks-1:0][NumRanks-1:0] odt_wr_map;
  } dfi_cfg_t;

  // ---------------------------------------------------------------------------
  // Ports and address map
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                     enable;
    logic                     hard;
    rank_t                    rank;        // hard ports only
    logic [2:0]               banks_log2;  // 2: 4 banks, 3: 8, 4: 16
    logic [5:0]               size_log2;   // window of 2**size_log2 bytes
    logic [19:0]              base;        // window base, address bits 39:20
    logic [NumBanks-1:0][3:0] bank_tbl;    // private banks {bg, ba}
  } port_cfg_t;

  // Soft window: bit positions within the line offset
  typedef struct packed {
    logic [5:0]               col_pos;
    logic [5:0]               bg_pos;
    logic [5:0]               ba_pos;
    logic [5:0]               rank_pos;
    logic [5:0]               row_pos;
    logic [1:0]               rank_bits;
    logic [NumRanks-1:0][1:0] rank_tbl;   // select value -> soft rank
  } soft_map_t;

  // ---------------------------------------------------------------------------
  // Maintenance, power, ECC and soft scheduling
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic       ref_en;
    logic       zq_en;
    logic [7:0] zq_interval;  // refresh windows between ZQCS
    logic       scrub_en;
    logic [3:0] scrub_count;  // lines per refresh window
    logic [1:0] scrub_rows;   // device rows 2**(17 - scrub_rows)
    logic [9:0] upd_slot;     // update slot length, controller cycles
  } ref_cfg_t;

  typedef struct packed {
    logic [NumRanks-1:0]       pd_en;
    logic [NumRanks-1:0]       sr_en;
    logic [NumRanks-1:0]       sr_req;
    logic                      lp_en;
    logic [3:0]                lp_wakeup;
    logic [7:0]                lp_wakeup_cycles;
    logic [15:0]               pd_idle;
    logic [19:0]               sr_idle;
    logic [NumRanks-1:0][15:0] hard_bound;        // firmware's bound, cycles
    logic [NumRanks-1:0][15:0] hard_budget;
  } pwr_cfg_t;

  typedef struct packed {
    logic ecc_en;
    logic ce_irq_en;
    logic ue_irq_en;
  } ecc_cfg_t;

  typedef struct packed {
    logic [7:0] age_cap;
    logic [4:0] wr_high;
    logic [4:0] wr_low;
    logic [7:0] qos_age;
  } soft_cfg_t;

  // ---------------------------------------------------------------------------
  // Active configuration, copied from the shadow registers at commit
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [NumRanks-1:0]      rank_hard;
    port_cfg_t [NumPorts-1:0] port;
    soft_map_t                soft_map;
    timing_t                  timing;
    dfi_cfg_t                 dfi;
    ref_cfg_t                 refresh;
    pwr_cfg_t                 pwr;
    ecc_cfg_t                 ecc;
    soft_cfg_t                sched;
  } cfg_t;

  // ---------------------------------------------------------------------------
  // Commit refusal codes
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    CommitOk           = 4'd0,
    CommitOverlap      = 4'd1,  // two hard ports share a bank or windows overlap
    CommitBankGroups   = 4'd2,  // a hard port misses a bank group
    CommitRoleMismatch = 4'd3,  // a port points at a rank of the other role
    CommitTimingRel    = 4'd4,  // CL - CWL > tRTR, or another scheduler relation
    CommitScrubFit     = 4'd5,  // scrub count does not fit the refresh slot
    CommitPdBudget     = 4'd6,  // hard bound plus power-down exit over budget
    CommitBusy         = 4'd7,  // commit while one is running
    CommitCkeLow       = 4'd8   // a rank in use never had its CKE raised
  } commit_code_e;

  // ---------------------------------------------------------------------------
  // Ranks a configuration uses
  // ---------------------------------------------------------------------------
  // Hard ranks, ranks of enabled hard ports and, with a soft port enabled,
  // the soft ranks that the used RANK_TBL entries name. Only the role, port
  // and soft map fields are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [NumRanks-1:0] ranks_in_use(input cfg_t c);
    logic [NumRanks-1:0] used;
    logic                soft_any;
    used     = c.rank_hard;
    soft_any = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (c.port[p].enable && c.port[p].hard) used[c.port[p].rank] = 1'b1;
      if (c.port[p].enable && !c.port[p].hard) soft_any = 1'b1;
    end
    for (int k = 0; k < NumRanks; k++) begin
      if (soft_any && (3'(k) < (3'd1 << c.soft_map.rank_bits))) begin
        used[c.soft_map.rank_tbl[k]] = 1'b1;
      end
    end
    return used;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Refresh slot terms, nCK
  // ---------------------------------------------------------------------------
  // Shared by the refresh unit and the commit check, each of which registers
  // between the calls. Each term reads only its own fields of the set.
  /* verilator lint_off UNUSEDSIGNAL */
  localparam int unsigned SlotNckWidth = 20;

  typedef logic [SlotNckWidth-1:0] slot_nck_t;

  // Level 2 wait of one command of a rank, W_pa
  localparam slot_nck_t SlotPaWait = slot_nck_t'(4 * NumRanks + 1);

  // A request is decided three cycles after the decision of the previous
  // one at the earliest, because its acknowledge comes from the issue
  // register and the request from the power unit's register. tRP and tRFC
  // therefore count as at least 12 nCK in a slot.
  localparam slot_nck_t SlotNextGap = slot_nck_t'(12);

  function automatic slot_nck_t slot_max(input slot_nck_t a, input slot_nck_t b);
    return (a > b) ? a : b;
  endfunction

  // The scrub phase adds its lines and this much for the PREA to ACT and
  // PRE to REF hand-overs, whose request pipeline tRP does not always cover
  localparam slot_nck_t SlotScrubMargin = slot_nck_t'(24);

  // The first request of a slot reaches the arbiter two cycles after the
  // slot starts, so T_close is at least two cycles
  localparam slot_nck_t SlotCloseMin = slot_nck_t'(2 * NumPhases);

  // Q_rd, Q_wr, T_turn and their parts stay below 2^12 nCK for any timing set.
  // Their differences are taken at that width or at the field width, so that
  // synthesis sees no borrow into the upper bits of slot_nck_t.
  localparam int unsigned SlotTermWidth = 12;

  typedef logic [SlotTermWidth-1:0] slot_term_t;

  // One less, stopping at zero for an unset timing set. The argument must be
  // below 2^12, or the result is cut to SlotTermWidth bits.
  function automatic slot_nck_t slot_less(input slot_nck_t a);
    slot_term_t less;
    less = slot_term_t'(a) - slot_term_t'(1);
    return (a == '0) ? '0 : slot_nck_t'(less);
  endfunction

  // a - b of two fields, taken as zero below zero
  function automatic slot_nck_t slot_gap(input logic [7:0] a, input logic [7:0] b);
    logic [7:0] gap;
    gap = a - b;
    return (a > b) ? slot_nck_t'(gap) : '0;
  endfunction

  // d = CL - CWL, taken as zero below zero
  function automatic slot_nck_t slot_d(input timing_t t);
    return slot_gap(t.cl, t.cwl);
  endfunction

  // tRTW - d, taken as zero below zero
  function automatic slot_nck_t slot_rtw_d(input timing_t t);
    return slot_gap(t.rtw, 8'(slot_d(t)));
  endfunction

  // T_close, the limits of the rank's last command before the slot
  function automatic slot_nck_t slot_close_nck(input timing_t t);
    slot_nck_t close;
    close = slot_max(slot_nck_t'(t.ras), slot_nck_t'(t.rtp));
    close = slot_max(close, slot_nck_t'(t.cwl) + slot_nck_t'(BurstBeats / 2) + slot_nck_t'(t.wr));
    return slot_max(close + slot_nck_t'(3), SlotCloseMin);
  endfunction

  // N_slot without scrub lines
  function automatic slot_nck_t slot_base_nck(input timing_t t, input slot_nck_t close,
                                              input logic zq_en);
    return close + slot_nck_t'(2) * SlotPaWait + slot_max(slot_nck_t'(t.rp), SlotNextGap) +
        slot_max(slot_nck_t'(t.rfc), SlotNextGap) + (zq_en ? slot_nck_t'(t.zqcs) + SlotPaWait : '0);
  endfunction

  // Q_rd, a turn that ends with a read
  function automatic slot_nck_t slot_q_rd(input timing_t t);
    slot_nck_t g_rd;
    g_rd =
        slot_max(slot_nck_t'(t.ccd_l), slot_nck_t'(4) + slot_nck_t'(t.wtr_l) + slot_nck_t'(t.cl));
    return slot_less(g_rd + slot_nck_t'(t.rtr));
  endfunction

  // tWTR_L - tWTR_S, taken as zero below zero
  function automatic slot_nck_t slot_wtr_gap(input timing_t t);
    return slot_gap(t.wtr_l, t.wtr_s);
  endfunction

  // Q_wr, a turn that ends with a write, from d and rtw_d
  function automatic slot_nck_t slot_q_wr(input timing_t t, input slot_nck_t d,
                                          input slot_nck_t rtw_d);
    return slot_less(slot_max(slot_nck_t'(t.ccd_l), rtw_d) + d + slot_nck_t'(t.rtr));
  endfunction

  // T_turn less the longer of Q_rd and Q_wr, from d, rtw_d and the tWTR gap
  function automatic slot_nck_t slot_turn_gap(input timing_t t, input slot_nck_t d,
                                              input slot_nck_t rtw_d, input slot_nck_t wtr_gap);
    return slot_max(slot_max(slot_nck_t'(t.ccd_l), rtw_d), wtr_gap) + d + slot_nck_t'(t.rtr) +
        slot_nck_t'(7);
  endfunction

  // T_turn, the longest turn of another rank
  function automatic slot_nck_t slot_turn(input slot_nck_t q_rd, input slot_nck_t q_wr,
                                          input slot_nck_t gap);
    return slot_max(q_rd, q_wr) + gap;
  endfunction

  // T_line less its Q_rd, Q_wr and turns. T_line is one scrub line from the
  // command before it to its PRE, with a rewrite and the CAS waits of a
  // single requestor among NumRanks ranks. The rewrite follows the read by
  // T_rmw cycles, as an RMW write does.
  function automatic slot_nck_t slot_line_fixed(input timing_t t, input dfi_cfg_t dfi);
    slot_nck_t rmw_cycles;
    rmw_cycles = slot_nck_t'(CmdDelay) + ((slot_nck_t'(6) + slot_nck_t'(dfi.trddata_en)
               + slot_nck_t'(dfi.tphy_rdlat)) >> 2) + slot_nck_t'(3 + RmwStoreDelay + 2);
    return slot_max(
        slot_nck_t'(t.rp), slot_nck_t'(12)
    ) + slot_max(
        slot_nck_t'(t.rcd), slot_nck_t'(8)
    ) + slot_nck_t'(t.cl) + slot_nck_t'(t.wr) + slot_nck_t'(4) * rmw_cycles +
        slot_nck_t'(2) * SlotPaWait + slot_nck_t'(10);
  endfunction

  // T_line from its fixed part with Q_rd and Q_wr added, and T_turn
  function automatic slot_nck_t slot_line_nck(input slot_nck_t rest, input slot_nck_t turn);
    return rest + slot_nck_t'(2 * (NumRanks - 1)) * turn;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Scrub lines of one slot
  function automatic slot_nck_t slot_scrub_nck(input logic [3:0] count, input slot_nck_t line);
    return slot_nck_t'(count) * line + SlotScrubMargin;
  endfunction

  // ---------------------------------------------------------------------------
  // Register map, byte addresses on APB
  // ---------------------------------------------------------------------------
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegCtrl = 16'h0004;
  localparam logic [15:0] RegStatus = 16'h0008;
  localparam logic [15:0] RegIrqStatus = 16'h0010;
  localparam logic [15:0] RegIrqEnable = 16'h0014;
  localparam logic [15:0] RegRankRole = 16'h0020;
  localparam logic [15:0] RegSoftMap0 = 16'h0024;
  localparam logic [15:0] RegSoftMap1 = 16'h0028;

  // Per port, stride 0x20
  localparam logic [15:0] RegPortBase = 16'h0040;
  localparam logic [15:0] PortStride = 16'h0020;
  localparam logic [15:0] OffPortCfg = 16'h0000;
  localparam logic [15:0] OffPortWin = 16'h0004;
  localparam logic [15:0] OffPortBanks0 = 16'h0008;
  localparam logic [15:0] OffPortBanks1 = 16'h000C;

  // Timing set, one register per value in timing_t order
  localparam logic [15:0] RegTimingBase = 16'h0140;
  localparam int unsigned NumTimingRegs = 29;

  localparam logic [15:0] RegDfi0 = 16'h01C0;
  localparam logic [15:0] RegDfi1 = 16'h01C4;
  localparam logic [15:0] RegRef = 16'h01D0;
  localparam logic [15:0] RegPwr0 = 16'h01D4;
  localparam logic [15:0] RegPwr1 = 16'h01D8;
  localparam logic [15:0] RegPwr2 = 16'h01DC;
  localparam logic [15:0] RegHardBound = 16'h01E0;  // + 4 * rank
  localparam logic [15:0] RegEcc = 16'h01F0;
  localparam logic [15:0] RegSoft = 16'h01F4;

  // Logs
  localparam logic [15:0] RegDecerrLog0 = 16'h0200;
  localparam logic [15:0] RegDecerrLog1 = 16'h0204;
  localparam logic [15:0] RegDecerrLog2 = 16'h0208;
  localparam logic [15:0] RegCeLog0 = 16'h0210;
  localparam logic [15:0] RegCeLog1 = 16'h0214;
  localparam logic [15:0] RegCeCount = 16'h0218;
  localparam logic [15:0] RegUeLog0 = 16'h0220;
  localparam logic [15:0] RegUeLog1 = 16'h0224;
  localparam logic [15:0] RegUeCount = 16'h0228;
  localparam logic [15:0] RegRdSyncCount = 16'h0230;

  // Performance counters and maximum latency
  localparam logic [15:0] RegPerfLines = 16'h0300;  // + 8 * port
  localparam logic [15:0] RegPerfHits = 16'h0304;  // + 8 * port
  localparam logic [15:0] RegPerfBusy = 16'h0340;  // + 4 * rank
  localparam logic [15:0] RegPerfCycles = 16'h0350;
  localparam logic [15:0] RegMaxLat = 16'h0380;  // + 16 * port + 4 * type

  // Init table, two words per entry
  localparam logic [15:0] RegInitTable = 16'h0400;
  localparam int unsigned InitEntries = 64;

  // CTRL bits
  localparam int unsigned CtrlCommit = 0;
  localparam int unsigned CtrlInitStart = 1;
  localparam int unsigned CtrlSkipInit = 2;
  localparam int unsigned CtrlCntClear = 3;

  // IRQ bits
  localparam int unsigned IrqDecerr = 0;
  localparam int unsigned IrqEccCe = 1;
  localparam int unsigned IrqEccUe = 2;
  localparam int unsigned IrqRdSync = 3;
  localparam int unsigned IrqCommit = 4;
  localparam int unsigned IrqInit = 5;

  localparam logic [31:0] IdValue = 32'h5644_0100;

endpackage
