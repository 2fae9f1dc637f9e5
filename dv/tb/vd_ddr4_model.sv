// =============================================================================
// vd_ddr4_model.sv : DDR4 rank model with timing checks
// =============================================================================

// The model has no ports. The PHY model calls command() for every DRAM clock
// in which the rank's chip select is low or its CKE changes, with the command
// already decoded and the absolute nCK of that clock. CKE edges arrive as
// CmdPde, CmdSre (REF on the falling edge) and CmdPdx, which also ends a
// self-refresh. Write data follows through write_burst() in write order.

module vd_ddr4_model
  import vd_pkg::*;
#(
  parameter int unsigned RankId = 0
) ();

  // ===========================================================================
  // Constants and storage
  // ===========================================================================
  localparam longint Never = -64'sd1_000_000_000;
  localparam longint ZqOperNck = 512;  // ZQCL in normal operation
  localparam longint ZqInitNck = 1024;  // first ZQCL after reset, covers tDLLK

  // tREFPDEN is not in the timing set. DDR4 SDRAM standard (JESD79-4), power-
  // down entry definitions, gives 1 nCK up to DDR4-2666 and 2 nCK above, and
  // the larger value holds at every speed.
  localparam longint RefPdenNck = 2;
  localparam int KeyWidth = $bits(bank_t) + RowWidth + LineColWidth;
  localparam int NumModeRegs = 8;

  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [LineEccWidth-1:0] line_t;

  line_t memory[key_t];

  // ===========================================================================
  // State
  // ===========================================================================
  vd_reg_pkg::timing_t timing;
  bit timing_loaded;
  bit skip_init;

  // Rank state
  bit in_reset = 1'b1;
  bit initialised;
  bit cke;
  bit self_refresh;
  bit refresh_owed;
  logic [NumModeRegs-1:0] modes_written;
  logic [vd_dfi_pkg::DfiAddrWidth-1:0] mode_reg[NumModeRegs];

  // Bank state
  bit bank_open[NumBanks];
  row_t bank_row[NumBanks];
  longint last_act[NumBanks];
  longint last_pre[NumBanks];  // may lie ahead after auto precharge
  longint last_rd[NumBanks];
  longint last_wr_end[NumBanks];

  // Bank group and rank history
  longint group_act[NumBankGroups];
  longint group_cas[NumBankGroups];
  longint group_wr_end[NumBankGroups];
  longint act_window[$];
  longint rank_rd;
  longint rank_wr;
  longint last_ref;
  longint last_mrs;
  longint last_zq;
  longint zq_busy;
  string zq_rule;
  longint last_pde;
  longint last_pdx;
  longint last_sre;
  longint last_srx;
  longint last_cke_rise;
  longint last_xpr;

  // Power-down entered while tRFC runs
  bit refresh_pd;
  int unsigned refresh_pd_entries;
  int unsigned refresh_pd_exits;

  // A write to a closed bank keeps its place in the queue but stores nothing
  typedef struct packed {
    logic keep;
    key_t key;
  } write_slot_t;

  write_slot_t write_keys       [$];

  // Violations
  int unsigned violations;
  bit          expect_violation;
  string       violation_log    [$];

  // ===========================================================================
  // Reporting
  // ===========================================================================
  function automatic void flag(input longint nck, input string command_name, input string rule,
                               input string detail);
    /*verilator no_inline_task*/
    violations++;
    if (expect_violation) begin
      violation_log.push_back(rule);
      $display("%m: expected violation: rank %0d nCK %0d %s: %s %s", RankId, nck, command_name,
               rule, detail);
    end else begin
      $error("%m: rank %0d nCK %0d %s: %s %s", RankId, nck, command_name, rule, detail);
    end
  endfunction

  function automatic void check_gap(input longint nck, input cmd_e cmd, input string rule,
                                    input string since_name, input longint since,
                                    input longint need);
    /*verilator no_inline_task*/
    if (nck - since < need) begin
      flag(nck, cmd.name(), rule, $sformatf(
           "needs %0d nCK after %s, got %0d", need, since_name, nck - since));
    end
  endfunction

  function automatic void clear_violation_log();
    violation_log.delete();
  endfunction

  // ===========================================================================
  // Set-up
  // ===========================================================================
  function automatic void set_timing(input vd_reg_pkg::timing_t value);
    timing        = value;
    timing_loaded = 1'b1;
  endfunction

  function automatic void clear_history();
    for (int b = 0; b < NumBanks; b++) begin
      bank_open[b]   = 1'b0;
      bank_row[b]    = '0;
      last_act[b]    = Never;
      last_pre[b]    = Never;
      last_rd[b]     = Never;
      last_wr_end[b] = Never;
    end
    for (int g = 0; g < NumBankGroups; g++) begin
      group_act[g]    = Never;
      group_cas[g]    = Never;
      group_wr_end[g] = Never;
    end
    act_window.delete();
    write_keys.delete();
    rank_rd       = Never;
    rank_wr       = Never;
    last_ref      = Never;
    last_mrs      = Never;
    last_zq       = Never;
    zq_busy       = 0;
    zq_rule       = "tZQCS";
    last_pde      = Never;
    last_pdx      = Never;
    last_sre      = Never;
    last_srx      = Never;
    last_cke_rise = Never;
    last_xpr      = Never;
    self_refresh  = 1'b0;
    refresh_owed  = 1'b0;
    refresh_pd    = 1'b0;
  endfunction

  // Skip-init: the rank leaves its next RESET_n release, or the present one,
  // initialised with every bank idle and CKE still low.
  function automatic void start_initialised();
    skip_init = 1'b1;
    if (!in_reset) begin
      clear_history();
      initialised   = 1'b1;
      modes_written = '1;
    end
  endfunction

  // The next RESET_n release then needs MR0 to MR6 and a ZQCL
  function automatic void require_init();
    skip_init = 1'b0;
  endfunction

  function automatic void set_reset(input longint nck, input logic reset_n);
    if (!reset_n) begin
      in_reset    = 1'b1;
      initialised = 1'b0;
      clear_history();
    end else if (in_reset) begin
      in_reset = 1'b0;
      if (cke) flag(nck, "RESET_n", "CKE", "CKE high when RESET_n is released");
      clear_history();
      initialised   = skip_init;
      modes_written = skip_init ? '1 : '0;
    end
  endfunction

  initial begin
    if (!initialised) clear_history();
  end

  // ===========================================================================
  // Queries and backdoor
  // ===========================================================================
  function automatic bit row_is_open(input bank_t bank);
    return bank_open[bank];
  endfunction

  function automatic row_t open_row(input bank_t bank);
    return bank_row[bank];
  endfunction

  function automatic bit all_banks_idle();
    for (int b = 0; b < NumBanks; b++) if (bank_open[b]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit in_self_refresh();
    return self_refresh;
  endfunction

  function automatic logic [vd_dfi_pkg::DfiAddrWidth-1:0] mode_register(input int index);
    return mode_reg[index];
  endfunction

  function automatic bit cke_high();
    return cke;
  endfunction

  function automatic key_t make_key(input bg_t bg, input ba_t ba, input row_t row,
                                    input lcol_t col);
    return {bg, ba, row, col};
  endfunction

  function automatic line_t peek_line(input bg_t bg, input ba_t ba, input row_t row,
                                      input lcol_t col);
    key_t key = make_key(bg, ba, row, col);
    return memory.exists(key) ? memory[key] : '0;
  endfunction

  function automatic void poke_line(input bg_t bg, input ba_t ba, input row_t row, input lcol_t col,
                                    input line_t line);
    memory[make_key(bg, ba, row, col)] = line;
  endfunction

  function automatic bit line_written(input bg_t bg, input ba_t ba, input row_t row,
                                      input lcol_t col);
    return memory.exists(make_key(bg, ba, row, col));
  endfunction

  // ===========================================================================
  // Shared history checks
  // ===========================================================================
  function automatic longint latest_other_group(input longint history[NumBankGroups],
                                                input bg_t bg);
    longint latest = Never;
    for (int g = 0; g < NumBankGroups; g++) begin
      if (g != int'(bg) && history[g] > latest) latest = history[g];
    end
    return latest;
  endfunction

  // Constraints that hold for every command with chip select low
  function automatic void check_common(input longint nck, input cmd_e cmd);
    /*verilator no_inline_task*/
    check_gap(nck, cmd, "tRFC", "REF", last_ref, longint'(timing.rfc));
    check_gap(nck, cmd, "tXP", "power-down exit", last_pdx, longint'(timing.xp));
    if (cmd != CmdRd)
      check_gap(nck, cmd, "tXS", "self-refresh exit", last_srx, longint'(timing.xs));
    check_gap(nck, cmd, "tXPR", "CKE high after reset", last_xpr, longint'(timing.xs));
    check_gap(nck, cmd, zq_rule, "ZQ", last_zq, zq_busy);
    if (cmd == CmdMrs) check_gap(nck, cmd, "tMRD", "MRS", last_mrs, longint'(timing.mrd));
    else check_gap(nck, cmd, "tMOD", "MRS", last_mrs, longint'(timing.mod));
  endfunction

  // REF, MRS, ZQ and self-refresh entry need every bank precharged
  function automatic void check_all_idle(input longint nck, input cmd_e cmd);
    /*verilator no_inline_task*/
    longint latest_pre = Never;
    for (int b = 0; b < NumBanks; b++) begin
      if (bank_open[b]) begin
        flag(nck, cmd.name(), "BANK_OPEN", $sformatf("bank %0d is open", b));
        return;
      end
      if (last_pre[b] > latest_pre) latest_pre = last_pre[b];
    end
    check_gap(nck, cmd, "tRP", "PRE", latest_pre, longint'(timing.rp));
  endfunction

  function automatic void check_precharge(input longint nck, input cmd_e cmd, input int bank);
    /*verilator no_inline_task*/
    check_gap(nck, cmd, "tRAS", "ACT", last_act[bank], longint'(timing.ras));
    check_gap(nck, cmd, "tRTP", "RD", last_rd[bank], longint'(timing.rtp));
    check_gap(nck, cmd, "tWR", "write data end", last_wr_end[bank], longint'(timing.wr));
    bank_open[bank] = 1'b0;
    last_pre[bank]  = nck;
  endfunction

  // ===========================================================================
  // CKE edges
  // ===========================================================================
  function automatic void cke_fall(input longint nck, input cmd_e cmd);
    /*verilator no_inline_task*/
    if (in_reset || !cke) begin
      cke = 1'b0;
      return;
    end
    check_gap(nck, cmd, "tCKE", "CKE high", last_cke_rise, longint'(timing.cke));
    check_gap(nck, cmd, "tRDPDEN", "RD", rank_rd, longint'(timing.rdpden));
    check_gap(nck, cmd, "tWRPDEN", "WR", rank_wr, longint'(timing.wrpden));
    if (cmd == CmdSre) begin
      if (!initialised) flag(nck, cmd.name(), "INIT", "self-refresh before initialisation");
      check_common(nck, cmd);
      check_all_idle(nck, cmd);
      if (refresh_owed) begin
        flag(nck, cmd.name(), "REF_SRX", $sformatf(
             "no REF since the self-refresh exit at nCK %0d", last_srx));
      end
      self_refresh = 1'b1;
      last_sre     = nck;
    end else if (nck - last_ref < longint'(timing.rfc)) begin
      check_refresh_entry(nck);
    end
    cke      = 1'b0;
    last_pde = nck;
  endfunction

  function automatic void cke_rise(input longint nck);
    /*verilator no_inline_task*/
    if (in_reset) begin
      flag(nck, "CKE", "CKE", "CKE high while RESET_n is low");
      cke = 1'b1;
      return;
    end
    if (cke) return;
    if (self_refresh) begin
      check_gap(nck, CmdSrx, "tCKESR", "self-refresh entry", last_sre, longint'(timing.ckesr));
      self_refresh = 1'b0;
      refresh_owed = 1'b1;
      last_srx     = nck;
    end else begin
      check_gap(nck, CmdPdx, "tCKE", "CKE low", last_pde, longint'(timing.cke));
      if (initialised) last_pdx = nck;
      else last_xpr = nck;
      if (refresh_pd) refresh_pd_exits++;
      refresh_pd = 1'b0;
    end
    cke           = 1'b1;
    last_cke_rise = nck;
  endfunction

  // ===========================================================================
  // Power-down during refresh
  // ===========================================================================
  // The refresh goes on under CKE low, and the entry must wait tREFPDEN
  // after the REF. CKE pulses inside tRFC keep tCKE like any other, and a
  // self-refresh entry must wait for tRFC (check_common). A command after the
  // exit needs both tRFC from the REF and tXP from the PDX, which
  // check_common() also applies.
  function automatic void check_refresh_entry(input longint nck);
    /*verilator no_inline_task*/
    check_gap(nck, CmdPde, "tREFPDEN", "REF", last_ref, RefPdenNck);
    refresh_pd = 1'b1;
    refresh_pd_entries++;
  endfunction

  // ===========================================================================
  // Commands
  // ===========================================================================
  function automatic void command(input longint nck, input cmd_e cmd, input bg_t bg, input ba_t ba,
                                  input logic [vd_dfi_pkg::DfiAddrWidth-1:0] address,
                                  output line_t read_line);
    /*verilator no_inline_task*/
    bank_t bank = {bg, ba};
    read_line = 'x;

    if (!timing_loaded) begin
      flag(nck, cmd.name(), "SETUP", "command before the timing set was loaded");
      timing_loaded = 1'b1;
    end

    // CKE edges
    case (cmd)
      CmdPde, CmdSre: begin
        cke_fall(nck, cmd);
        return;
      end
      CmdPdx, CmdSrx: begin
        cke_rise(nck);
        return;
      end
      default: ;
    endcase

    // Refused commands; a refused write still takes its data later
    if (in_reset || !cke || (!initialised && !(cmd inside {CmdMrs, CmdZqcl}))) begin
      if (in_reset) flag(nck, cmd.name(), "RESET_n", "command while RESET_n is low");
      else if (!cke)
        flag(nck, cmd.name(), "CKE",
             self_refresh ? "command in self-refresh" : "command in power-down");
      else flag(nck, cmd.name(), "INIT", "command before initialisation");
      if (cmd == CmdWr) write_keys.push_back('{keep: 1'b0, key: '0});
      return;
    end
    check_common(nck, cmd);

    case (cmd)
      CmdAct: begin
        if (bank_open[bank]) begin
          flag(nck, cmd.name(), "ACT_OPEN", $sformatf("bank %0d already open", bank));
        end
        check_gap(nck, cmd, "tRP", "PRE", last_pre[bank], longint'(timing.rp));
        check_gap(nck, cmd, "tRC", "ACT", last_act[bank], longint'(timing.rc));
        check_gap(nck, cmd, "tRRD_L", "ACT", group_act[bg], longint'(timing.rrd_l));
        check_gap(nck, cmd, "tRRD_S", "ACT", latest_other_group(group_act, bg),
                  longint'(timing.rrd_s));
        if (act_window.size() == 4) begin
          check_gap(nck, cmd, "tFAW", "fourth ACT back", act_window[0], longint'(timing.faw));
          void'(act_window.pop_front());
        end
        act_window.push_back(nck);
        bank_open[bank] = 1'b1;
        bank_row[bank]  = row_t'(address);
        last_act[bank]  = nck;
        group_act[bg]   = nck;
      end

      CmdPre: begin
        if (bank_open[bank]) check_precharge(nck, cmd, int'(bank));
      end

      CmdPrea: begin
        for (int b = 0; b < NumBanks; b++) begin
          if (bank_open[b]) check_precharge(nck, cmd, b);
        end
      end

      CmdRd, CmdWr: begin
        logic [ColWidth-1:0] column = address[ColWidth-1:0];
        if (!bank_open[bank]) begin
          flag(nck, cmd.name(), "CAS_CLOSED", $sformatf("bank %0d is closed", bank));
          if (cmd == CmdWr) write_keys.push_back('{keep: 1'b0, key: '0});
          return;
        end
        if (column[2:0] != '0) begin
          flag(nck, cmd.name(), "BURST", $sformatf("column %0d is not burst aligned", column));
        end
        if (!address[12]) flag(nck, cmd.name(), "BURST", "BC4 requested, BL8 expected");
        check_gap(nck, cmd, "tRCD", "ACT", last_act[bank], longint'(timing.rcd));
        check_gap(nck, cmd, "tCCD_L", "CAS", group_cas[bg], longint'(timing.ccd_l));
        check_gap(nck, cmd, "tCCD_S", "CAS", latest_other_group(group_cas, bg),
                  longint'(timing.ccd_s));
        group_cas[bg] = nck;

        if (cmd == CmdRd) begin
          key_t key = make_key(bg, ba, bank_row[bank], column[ColWidth-1:3]);
          check_gap(nck, cmd, "tWTR_L", "write data end", group_wr_end[bg], longint'(timing.wtr_l));
          check_gap(nck, cmd, "tWTR_S", "write data end", latest_other_group(group_wr_end, bg),
                    longint'(timing.wtr_s));
          check_gap(nck, cmd, "tXSDLL", "self-refresh exit", last_srx, longint'(timing.xsdll));
          last_rd[bank] = nck;
          rank_rd       = nck;
          read_line     = memory.exists(key) ? memory[key] : '0;
          if (address[10]) begin
            bank_open[bank] = 1'b0;
            last_pre[bank]  = nck + longint'(timing.rtp);
            if (last_act[bank] + longint'(timing.ras) > last_pre[bank]) begin
              last_pre[bank] = last_act[bank] + longint'(timing.ras);
            end
          end
        end else begin
          longint data_end = nck + longint'(timing.cwl) + longint'(BurstBeats / 2);
          check_gap(nck, cmd, "tRTW", "RD", rank_rd, longint'(timing.rtw));
          write_keys.push_back('{keep: 1'b1,
                               key: make_key(bg, ba, bank_row[bank], column[ColWidth-1:3])});
          last_wr_end[bank] = data_end;
          group_wr_end[bg]  = data_end;
          rank_wr           = nck;
          if (address[10]) begin
            bank_open[bank] = 1'b0;
            last_pre[bank]  = data_end + longint'(timing.wr);
          end
        end
      end

      CmdRef: begin
        check_all_idle(nck, cmd);
        last_ref     = nck;
        refresh_owed = 1'b0;
      end

      CmdMrs: begin
        int unsigned index = int'({bg[0], ba});
        check_all_idle(nck, cmd);
        mode_reg[index]      = address;
        modes_written[index] = 1'b1;
        last_mrs             = nck;
      end

      CmdZqcs, CmdZqcl: begin
        check_all_idle(nck, cmd);
        last_zq = nck;
        if (cmd == CmdZqcs) begin
          zq_busy = longint'(timing.zqcs);
          zq_rule = "tZQCS";
        end else if (!initialised) begin
          if (modes_written[NumModeRegs-2:0] != '1) begin
            flag(nck, cmd.name(), "INIT", "ZQCL before MR0 to MR6 were written");
          end
          zq_busy     = ZqInitNck;
          zq_rule     = "tZQinit";
          initialised = 1'b1;
        end else begin
          zq_busy = ZqOperNck;
          zq_rule = "tZQCL";
        end
      end

      default: flag(nck, cmd.name(), "ENCODING", "reserved or NOP command with CS_n low");
    endcase
  endfunction

  // ===========================================================================
  // Write data, in the order of the write commands
  // ===========================================================================
  function automatic void write_burst(input longint nck, input line_t line);
    write_slot_t slot;
    if (write_keys.size() == 0) begin
      flag(nck, "DATA", "WRITE_DATA", "write data with no write outstanding");
      return;
    end
    slot = write_keys.pop_front();
    if (slot.keep) memory[slot.key] = line;
  endfunction

endmodule
