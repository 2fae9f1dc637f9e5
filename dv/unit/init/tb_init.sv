// =============================================================================
// tb_init.sv : unit testbench of the init table player
// =============================================================================

`timescale 1ns / 1ps

module tb_init;

  import vd_pkg::*;
  import vd_reg_pkg::*;
  import vd_dfi_pkg::*;
  import init_tb_pkg::*;

  `include "dv/tests/cases/init_ddr4_3200.svh"

  localparam longint WatchdogCycles = 2_000_000;
  localparam int TableWords = 2 * InitEntries;

  // ===========================================================================
  // Clock, reset and the unit
  // ===========================================================================
  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle;

  always #1.25 clk = ~clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  logic                      start;
  logic                      busy;
  logic                      done;
  logic       [         6:0] table_addr;
  logic       [        31:0] table_data;
  maint_req_t [NumRanks-1:0] maint;
  logic       [NumRanks-1:0] maint_ack;
  logic       [NumRanks-1:0] hold;
  logic                      dram_reset_n;
  dfi_in_t                   dfi_in;
  logic                      init_start;
  logic                      phymstr_ack;

  logic       [NumRanks-1:0] cke_up_out;
  logic       [NumRanks-1:0] used;

  vd_init u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .start_i       (start),
    .used_i        (used),
    .busy_o        (busy),
    .done_o        (done),
    .cke_up_o      (cke_up_out),
    .table_addr_o  (table_addr),
    .table_data_i  (table_data),
    .maint_o       (maint),
    .maint_ack_i   (issued_ack),
    .hold_o        (hold),
    .dram_reset_n_o(dram_reset_n),
    .dfi_i         (dfi_in),
    .init_start_o  (init_start),
    .phymstr_ack_o (phymstr_ack)
  );

  // ===========================================================================
  // Table RAM, read data one cycle after the address
  // ===========================================================================
  logic [31:0] table_mem[TableWords];

  always @(posedge clk) table_data <= table_mem[table_addr];

  // ===========================================================================
  // Arbiter: each request registered in the power unit and again in the
  // arbiter, then decided after a random wait, one rank a cycle in turn,
  // never in the cycle after a command of its rank. The acknowledge reaches
  // the player from the issue register, which masks the power unit's copy.
  // ===========================================================================
  maint_req_t [NumRanks-1:0] pwr_q;
  maint_req_t [NumRanks-1:0] pwr_view;
  logic       [NumRanks-1:0] issued_ack;
  maint_req_t [NumRanks-1:0] slot_q;
  int                        late_q     [NumRanks];
  logic       [NumRanks-1:0] touched_q;
  int                        ptr_q;
  issue_t                    issue;

  always_comb begin
    issue     = '0;
    maint_ack = '0;
    for (int i = 0; i < NumRanks && !issue.valid; i++) begin
      int r;
      r = (ptr_q + i) % NumRanks;
      if (slot_q[r].valid && late_q[r] == 0 && !touched_q[r]) begin
        issue.valid  = 1'b1;
        issue.cmd    = slot_q[r].cmd;
        issue.rank   = rank_t'(r);
        issue.bg     = slot_q[r].bg;
        issue.ba     = slot_q[r].ba;
        issue.row    = slot_q[r].row;
        issue.src    = SrcMaint;
        maint_ack[r] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NumRanks; r++) pwr_view[r] = issued_ack[r] ? '0 : pwr_q[r];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_q      <= '0;
      issued_ack <= '0;
      slot_q     <= '0;
      touched_q  <= '0;
      ptr_q      <= 0;
      foreach (late_q[r]) late_q[r] = 0;
    end else begin
      for (int r = 0; r < NumRanks; r++) begin
        if (pwr_view[r] != slot_q[r]) late_q[r] = $urandom_range(0, 3);
        else if (late_q[r] > 0) late_q[r]--;
      end
      pwr_q      <= maint;
      issued_ack <= maint_ack;
      slot_q     <= pwr_view;
      touched_q  <= maint_ack;
      if (issue.valid) ptr_q <= (int'(issue.rank) + 1) % NumRanks;
    end
  end

  // ===========================================================================
  // PHY: init_complete and the PHY master request
  // ===========================================================================
  int drop_after, rise_after;
  int boot_left;
  bit start_seen;
  bit master_want;
  bit master_sel;
  int master_hold;
  bit master_granted;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfi_in <= '0;
      boot_left      = -1;
      start_seen     = 1'b0;
      drop_after     = 0;
      rise_after     = 0;
      master_granted = 1'b0;
    end else begin
      dfi_in.phymstr_state_sel <= master_sel;
      dfi_in.phymstr_cs_state  <= '1;

      // Power-up initialisation of the PHY, unless init_start restarts it
      if (boot_left == 0 && !start_seen) dfi_in.init_complete <= 1'b1;
      if (boot_left >= 0) boot_left--;

      // The PHY drops init_complete in answer to init_start and raises it
      // again when its own initialisation is done
      if (init_start && !start_seen) begin
        start_seen = 1'b1;
        drop_after = $urandom_range(0, 3);
        rise_after = $urandom_range(4, 40);
      end
      if (start_seen && drop_after >= 0) begin
        if (drop_after == 0) dfi_in.init_complete <= 1'b0;
        drop_after--;
      end else if (start_seen && rise_after > 0) begin
        rise_after--;
        if (rise_after == 0) dfi_in.init_complete <= 1'b1;
      end
      if (!init_start) start_seen = 1'b0;

      // PHY master: the request stays up until the grant, and drops after
      // the training time
      if (master_want && !dfi_in.phymstr_req && !master_granted) dfi_in.phymstr_req <= 1'b1;
      if (phymstr_ack) master_granted = 1'b1;
      if (master_granted && dfi_in.phymstr_req) begin
        if (master_hold > 0) master_hold--;
        else dfi_in.phymstr_req <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Checker
  // ===========================================================================
  typedef struct {
    op_e                 op;
    logic [NumRanks-1:0] ranks;
    logic                level;
    logic [2:0]          mr;
    logic [31:0]         arg;
  } step_t;

  step_t                 steps             [$];
  logic   [NumRanks-1:0] left;
  longint                step_from;
  bit                    step_open;
  logic   [NumRanks-1:0] cke_up;
  logic   [NumRanks-1:0] table_up;
  logic   [NumRanks-1:0] woken;
  logic   [NumRanks-1:0] wake_open;
  int                    wake_order        [$];
  logic   [NumRanks-1:0] in_self;
  logic   [NumRanks-1:0] closed;
  longint                last_cmd;
  bit                    reset_q;
  bit                    complete_seen_low;
  bit                    table_over;
  bit                    master_expected;
  bit                    master_self;
  int                    played;
  int                    commands;
  int                    mrs_seen;
  int                    handoffs;
  bit                    ack_q;
  bit                    busy_q;
  bit                    start_q;
  bit                    phy_ready;
  logic   [NumRanks-1:0] prea_after;
  int                    ack_late;

  function automatic void expect_table(input logic [31:0] words[TableWords]);
    steps.delete();
    for (int e = 0; e < InitEntries; e++) begin
      step_t s;
      s.op    = op_e'(words[2*e][2:0]);
      s.ranks = words[2*e][7:4];
      s.level = words[2*e][8];
      s.mr    = words[2*e][18:16];
      s.arg   = words[2*e+1];
      if (s.op == OpEnd) break;
      steps.push_back(s);
    end
  endfunction

  function automatic cmd_e step_cmd(input op_e op);
    unique case (op)
      OpCke:   return CmdPdx;
      OpMrs:   return CmdMrs;
      OpZqcl:  return CmdZqcl;
      OpPrea:  return CmdPrea;
      OpRef:   return CmdRef;
      default: return CmdNop;
    endcase
  endfunction

  // Start the next step once the previous one is complete
  function automatic void next_step();
    step_open = 1'b0;
    while (steps.size() != 0 && !step_open) begin
      if (steps[0].op inside {OpWait, OpReset}) begin
        step_open = 1'b1;
        left      = '0;
      end else if (steps[0].ranks == '0) begin
        void'(steps.pop_front());
        played++;
      end else begin
        step_open = 1'b1;
        left      = steps[0].ranks;
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cke_up            = '0;
      woken             = '0;
      wake_open         = '0;
      in_self           = '0;
      closed            = '1;
      last_cmd          = -1000;
      reset_q           = 1'b0;
      complete_seen_low = 1'b0;
      table_over        = 1'b0;
      ack_q             = 1'b0;
      busy_q            = 1'b0;
      start_q           = 1'b0;
      phy_ready         = 1'b0;
      prea_after        = '0;
      ack_late          = 0;
    end else begin
      // Init handshake before any table entry. The request starts once the
      // PHY is out of its power-up initialisation.
      if (init_start && !start_q && !dfi_in.init_complete) begin
        fail("init_start raised during the PHY power-up initialisation");
      end
      if (init_start && start_q && !dfi_in.init_complete) complete_seen_low = 1'b1;
      if (start_q && !init_start) begin
        if (!complete_seen_low || !dfi_in.init_complete) begin
          fail("init_start dropped before the PHY completed");
        end
        phy_ready = 1'b1;
        step_from = cycle;
      end
      if (table_addr != '0 && !phy_ready && busy) fail("table read before the DFI handshake");
      if (busy && hold != '1) fail("ranks not held while the player runs");
      if (!busy && hold != '0) fail("ranks held outside the player");
      if (busy && done) fail("busy and done together");
      if (busy_q && !busy && !done) fail("player stopped without done");

      // Wait and reset steps
      if (steps.size() != 0 && step_open && steps[0].op == OpWait) begin
        if (cycle - step_from >= longint'(steps[0].arg[23:0])) begin
          void'(steps.pop_front());
          played++;
          step_from = cycle;
          next_step();
        end
      end
      if (dram_reset_n !== reset_q) begin
        if (steps.size() == 0 || steps[0].op != OpReset || steps[0].level != dram_reset_n) begin
          fail($sformatf("RESET_n went to %0d outside its entry", dram_reset_n));
        end else begin
          void'(steps.pop_front());
          played++;
          step_from = cycle;
          next_step();
        end
        reset_q = dram_reset_n;
      end else if (steps.size() != 0 && step_open && steps[0].op == OpReset &&
                   steps[0].level == reset_q) begin
        void'(steps.pop_front());
        played++;
        step_from = cycle;
        next_step();
      end

      // Wake requests, one rank at a time, each after the previous PDX was
      // decided
      if (table_over) begin
        for (int r = 0; r < NumRanks; r++) begin
          if (maint[r].valid && maint[r].cmd == CmdPdx) begin
            if ((wake_open & ~(NumRanks'(1) << r)) != '0) begin
              fail($sformatf("PDX to rank %0d offered while ranks %b wait", r, wake_open));
            end
            wake_open[r] = 1'b1;
          end
        end
      end

      // Commands
      if (issue.valid) begin
        int r;
        r = int'(issue.rank);
        commands++;
        if (ack_q || phymstr_ack) fail("command while the PHY master is acknowledged");
        if (!reset_q) fail($sformatf("%s with RESET_n low", issue.cmd.name()));
        if (!table_over) begin
          if (steps.size() == 0 || !step_open || !left[r]) begin
            fail($sformatf("%s to rank %0d not expected now", issue.cmd.name(), r));
          end else begin
            if (issue.cmd != step_cmd(steps[0].op)) begin
              fail($sformatf(
                   "%s to rank %0d, table gives %s",
                   issue.cmd.name(),
                   r,
                   step_cmd(
                       steps[0].op
                   ).name()
                   ));
            end
            if (issue.cmd == CmdMrs) begin
              mrs_seen++;
              if ({issue.bg, issue.ba} != {1'b0, steps[0].mr}) begin
                fail($sformatf(
                     "MRS to MR%0d, table gives MR%0d", {issue.bg[0], issue.ba}, steps[0].mr));
              end
              if (issue.row != row_t'(steps[0].arg[13:0])) begin
                fail($sformatf(
                     "MR%0d value 0x%05h, table gives 0x%04h",
                     steps[0].mr,
                     issue.row,
                     steps[0].arg[13:0]
                     ));
              end
            end
            left[r] = 1'b0;
            if (left == '0) begin
              void'(steps.pop_front());
              played++;
              step_from = cycle;
              next_step();
            end
          end
        end else if (issue.cmd == CmdPdx) begin
          // Wake of a used rank that the table left with CKE low, after the
          // handoff
          if (!used[r] || table_up[r] || woken[r]) begin
            fail($sformatf("PDX to rank %0d after the table", r));
          end
          if (master_expected && (handoffs == 0 || phymstr_ack || in_self != '0)) begin
            fail($sformatf("PDX to rank %0d before the handoff has ended", r));
          end
          if ((woken >> (r + 1)) != '0) begin
            fail($sformatf("PDX to rank %0d after the wake of ranks %b", r, woken));
          end
          woken[r]     = 1'b1;
          wake_open[r] = 1'b0;
          wake_order.push_back(r);
        end else begin
          // Handoff: PREA, SRE and SRX to the ranks with CKE up
          if (!(issue.cmd inside {CmdPrea, CmdSre, CmdSrx})) begin
            fail($sformatf("%s after the table", issue.cmd.name()));
          end
          if (!master_expected) fail("handoff command without a PHY master request");
          if (woken != '0) fail($sformatf("%s after a wake", issue.cmd.name()));
        end
        unique case (issue.cmd)
          CmdPdx: cke_up[r] = 1'b1;
          CmdSre: begin
            if (!cke_up[r] || !closed[r]) fail("SRE with CKE low or a bank open");
            in_self[r] = 1'b1;
          end
          CmdSrx: begin
            if (!in_self[r]) fail("SRX outside self-refresh");
            in_self[r] = 1'b0;
          end
          CmdPrea: begin
            if (!cke_up[r] || in_self[r]) fail("PREA with CKE low");
            closed[r] = 1'b1;
            if (table_over) prea_after[r] = 1'b1;
          end
          default:
          if (!cke_up[r] || in_self[r]) fail($sformatf("%s with CKE low", issue.cmd.name()));
        endcase
        last_cmd = cycle;
      end

      // Table end and the PHY master
      if (busy && !table_over && steps.size() == 0 && !step_open) table_over = 1'b1;
      if (phymstr_ack && !ack_q) begin
        handoffs++;
        if (!dfi_in.phymstr_req) fail("phymstr_ack without a request");
        if (!table_over) fail("phymstr_ack before the end of the table");
        if (cycle - last_cmd <= CmdDelay) fail("phymstr_ack with a command still in the pipeline");
        if (master_self && in_self != cke_up) fail("phymstr_ack with a rank out of self-refresh");
        if (!master_self && in_self != '0) fail("phymstr_ack with a rank in self-refresh");
        if ((prea_after & cke_up) != cke_up) fail("phymstr_ack before a PREA to every rank");
      end

      // The request is registered in the player, so the ack follows its fall
      if (phymstr_ack && !dfi_in.phymstr_req) ack_late++;
      else ack_late = 0;
      if (ack_late > 2) fail("phymstr_ack held after the request");
      if (done && !busy_q && busy) fail("done before busy fell");
      ack_q   = phymstr_ack;
      busy_q  = busy;
      start_q = init_start;
    end
  end

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED");
      $fatal(1, "tb_init: watchdog at cycle %0d", cycle);
    end
  end

  // ===========================================================================
  // Tables
  // ===========================================================================
  logic [31:0] words[TableWords];

  function automatic void load_ddr4_3200();
    foreach (words[w]) words[w] = $urandom;
    for (int e = 0; e < InitLength; e++) begin
      words[2*e]   = InitTable[e][0];
      words[2*e+1] = InitTable[e][1];
    end
  endfunction

  // Power-up of the ranks in up alone, with the mode register values of the
  // DDR4-3200 table, so that every other used rank is left for the wake
  function automatic void load_wake(input logic [NumRanks-1:0] up);
    logic [31:0]       ranks;
    logic [ 1:0][31:0] entries[$];
    ranks = 32'(up) << 4;
    entries.push_back({32'(OpReset), 32'd0});
    entries.push_back({32'(OpWait), 32'd20});
    entries.push_back({32'h100 | 32'(OpReset), 32'd0});
    entries.push_back({32'(OpWait), 32'd50});
    entries.push_back({ranks | 32'(OpCke), 32'd0});

    // MR3, MR6, MR5, MR4, MR2, MR1 and MR0
    for (int e = 5; e <= 11; e++) begin
      entries.push_back({(InitTable[e][0] & ~32'h0000_00F0) | ranks, InitTable[e][1]});
    end

    entries.push_back({ranks | 32'(OpZqcl), 32'd0});
    entries.push_back({32'(OpWait), 32'd300});
    entries.push_back({32'(OpEnd), 32'd0});
    foreach (words[w]) words[w] = $urandom;
    foreach (entries[e]) begin
      words[2*e]   = entries[e][1];
      words[2*e+1] = entries[e][0];
    end
  endfunction

  // Reset, CKE on some ranks and random commands to those ranks. Reserved
  // bits are random, and the table ends early or runs to its last entry.
  function automatic void load_random(output logic [NumRanks-1:0] up);
    int          length;
    logic [31:0] reserved0;
    up     = NumRanks'($urandom_range(1, 15));
    length = ($urandom_range(0, 3) == 0) ? InitEntries : $urandom_range(5, InitEntries - 1);
    foreach (words[w]) words[w] = $urandom;
    for (int e = 0; e < InitEntries; e++) begin
      logic [31:0] w0, w1;
      op_e op;
      reserved0 = $urandom & 32'hFFF8_FE08;
      w1        = $urandom;
      if (e == 0) begin
        op = OpWait;
        w1 = {8'($urandom), 24'($urandom_range(0, 30))};
      end else if (e == 1) begin
        op           = OpReset;
        reserved0[8] = 1'b1;
      end else if (e == 2) begin
        op             = OpCke;
        reserved0[7:4] = up;
      end else if (e == length) begin
        op = OpEnd;
      end else begin
        op = op_e'($urandom_range(1, 7));
        if (op == OpCke) op = OpPrea;
        if (op == OpReset) reserved0[8] = 1'b1;
        if (op == OpWait) w1 = {8'($urandom), 24'($urandom_range(0, 40))};
        reserved0[7:4] = NumRanks'($urandom) & up;
        if (op == OpMrs) reserved0[18:16] = 3'($urandom_range(0, 6));
      end
      w0 = reserved0 | 32'(op);
      if (e < length || length == InitEntries) begin
        words[2*e]   = w0;
        words[2*e+1] = w1;
      end else if (e == length) begin
        words[2*e] = w0;
      end
    end
  endfunction

  // ===========================================================================
  // Runs
  // ===========================================================================
  int unsigned seed;
  longint      total_cycles = 0;
  int          wakes = 0;

  // A negative used_ranks draws the used ranks at random
  task automatic play(input string name, input logic [NumRanks-1:0] up, input bit master,
                      input bit self, input int used_ranks = -1);
    longint began;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    foreach (table_mem[w]) table_mem[w] = words[w];
    expect_table(words);
    table_up        = up;
    used            = ($urandom_range(0, 2) == 0) ? '0 : NumRanks'($urandom);
    left            = '0;
    step_open       = 1'b0;
    step_from       = 0;
    played          = 0;
    commands        = 0;
    mrs_seen        = 0;
    handoffs        = 0;
    master_want     = 1'b0;
    master_sel      = self;
    master_hold     = $urandom_range(0, 30);
    master_expected = master && (SelfRefresh || !self);
    master_self     = self;
    if (used_ranks >= 0) used = NumRanks'(used_ranks);
    wake_order.delete();
    next_step();
    rst_n <= 1'b1;
    @(posedge clk);
    // The PHY has finished its power-up initialisation, or is still in it
    boot_left = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 50);
    repeat ($urandom_range(2, 20)) @(posedge clk);

    began = cycle;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;

    // The PHY asks for the handoff before the table ends
    if (master) begin
      fork
        begin
          wait (table_over || steps.size() <= 1);
          master_want = 1'b1;
        end
      join_none
    end

    // A second start while busy is ignored
    repeat ($urandom_range(5, 50)) @(posedge clk);
    if (busy) begin
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
    end
    wait (done);
    @(posedge clk);
    master_want = 1'b0;

    if (steps.size() != 0) fail($sformatf("%s: %0d table entries not played", name, steps.size()));
    if (master_expected && handoffs != 1) fail($sformatf("%s: %0d handoffs", name, handoffs));
    if (!master_expected && handoffs != 0) fail($sformatf("%s: unexpected handoff", name));
    if (in_self != '0) fail($sformatf("%s: ranks left in self-refresh", name));
    if (phymstr_ack) fail($sformatf("%s: phymstr_ack left high", name));
    if (cke_up_out != (up | used)) begin
      fail($sformatf(
           "%s: cke_up_o %b, the table raised CKE on %b, used ranks %b", name, cke_up_out, up, used
           ));
    end
    if (woken != (used & ~up)) begin
      fail($sformatf("%s: woke %b, used ranks %b, table raised %b", name, woken, used, up));
    end
    wakes += $countones(woken);

    // Done is final until the next reset
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    repeat (5) @(posedge clk);
    if (busy || !done) fail($sformatf("%s: player restarted after done", name));
    $display("tb_init: %s: %0d entries, %0d commands, %0d MRS, %0d handoff%s, %0d cycles", name,
             played, commands, mrs_seen, handoffs,
             (handoffs != 0 && self) ? " in self-refresh" : "", cycle - began);
    total_cycles += cycle;
  endtask

  initial begin
    logic [NumRanks-1:0] up;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    start       = 1'b0;
    master_want = 1'b0;
    master_sel  = 1'b0;
    rst_n       = 1'b0;

    // The DDR4-3200 table, with and without a training handoff
    load_ddr4_3200();
    play("ddr4_3200", '1, 1'b0, 1'b0);
    if (mrs_seen != 7 * NumRanks) fail($sformatf("%0d MRS in the DDR4-3200 table", mrs_seen));
    load_ddr4_3200();
    play("ddr4_master", '1, 1'b1, ($urandom_range(0, 1) == 0));

    // Random tables
    for (int k = 0; k < 12; k++) begin
      bit master;
      load_random(up);
      master = ($urandom_range(0, 1) == 0);
      play($sformatf("random_%0d", k), up, master, ($urandom_range(0, 2) == 0));
    end

    // All four ranks used and CKE raised by the table on rank 1 alone, then
    // on ranks 0 and 2, with no training request
    load_wake(4'b0010);
    play("wake_rank1", 4'b0010, 1'b0, 1'b0, 4'b1111);
    if (wake_order != '{0, 2, 3}) fail($sformatf("wake_rank1: PDX to ranks %p", wake_order));
    load_wake(4'b0101);
    play("wake_ranks02", 4'b0101, 1'b0, 1'b0, 4'b1111);
    if (wake_order != '{1, 3}) fail($sformatf("wake_ranks02: PDX to ranks %p", wake_order));

    $display("tb_init: seed %0d, %0d cycles, %0d ranks woken after the table", seed, total_cycles,
             wakes);
    if (wakes == 0) fail("no rank woken after the table");
    if (init_tb_pkg::failures == 0 && init_tb_pkg::errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "tb_init: %0d errors, %0d assertion failures", init_tb_pkg::errors,
             init_tb_pkg::failures);
    end
  end

endmodule
