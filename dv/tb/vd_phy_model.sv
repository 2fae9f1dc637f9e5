// =============================================================================
// vd_phy_model.sv : DFI 4.0 1:4 PHY model with four ranks
// =============================================================================

module vd_phy_model
  import vd_pkg::*;
  import vd_dfi_pkg::*;
  import vd_dfi_cmd_pkg::*;
  import vd_reg_pkg::timing_t;
  import vd_reg_pkg::dfi_cfg_t;
#(
  parameter int unsigned InitCycles = 8,
  parameter int unsigned AckCycles  = 2
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  dfi_out_t dfi_i,
    output dfi_in_t  dfi_o
);

  // ===========================================================================
  // Types and constants
  // ===========================================================================
  localparam int unsigned BurstNck = BurstBeats / 2;
  localparam int unsigned MinReadDelay = NumPhases;
  localparam int unsigned DefReadDelay = 8;
  localparam int unsigned AckTimeout = 100_000;
  localparam longint DropWatch = 8;
  localparam longint DqHistory = 64;
  localparam int unsigned OdtNck = 6;

  typedef logic [LineEccWidth-1:0] line_t;
  typedef logic [DfiDataWidth-1:0] pair_t;
  typedef logic [NumRanks-1:0] ranks_t;
  typedef logic [1:0] kind_t;

  typedef struct {
    int     rank;
    longint data_nck;
    line_t  line;
  } write_burst_t;

  typedef struct {
    int                  rank;
    longint              cmd_nck;
    bg_t                 bg;
    ba_t                 ba;
    row_t                row;
    logic [ColWidth-1:0] col;
    line_t               line;
  } read_burst_t;

  typedef struct {
    int     rank;
    longint first;
    longint last;
  } dq_burst_t;

  typedef enum {
    InjectFlip,
    InjectDelay,
    InjectDrop
  } inject_e;

  // One entry per read that the PHY returned altered, late or not at all
  typedef struct {
    inject_e              kind;
    int                   rank;
    longint               cmd_nck;
    bg_t                  bg;
    ba_t                  ba;
    row_t                 row;
    logic [ColWidth-1:0]  col;
    int                   beat;
    logic [BeatWidth-1:0] flip_mask;
    int                   delay;
  } injection_t;

  // ===========================================================================
  // State
  // ===========================================================================
  timing_t      timing;
  dfi_cfg_t     dfi_cfg;
  bit           timing_loaded;
  bit           dfi_loaded;

  longint       edge_count;
  ranks_t       cke_q;
  logic         reset_n_q;

  bit           wren_due                  [longint];
  bit           rden_due                  [longint];
  ranks_t       odt_due                   [longint];
  write_burst_t write_queue               [$];
  read_burst_t  read_queue                [$];
  pair_t        return_data               [longint];
  dq_burst_t    dq_bursts                 [$];
  bit           rden_q;
  int           rden_run;

  // Read return knobs
  int unsigned  read_delay = DefReadDelay;
  int unsigned  next_extra_delay;
  bit           next_drop;
  int unsigned  next_flip_bits;
  int unsigned  next_flip_beat;
  injection_t   injection_log             [$];

  // Control groups
  int unsigned  init_timer;
  bit           init_done;
  logic         init_start_q;
  int unsigned  ctrlupd_timer;
  int unsigned  lp_timer;
  logic         phyupd_req;
  kind_t        phyupd_type;
  logic         phymstr_req;
  ranks_t       phymstr_cs_state;
  logic         phymstr_state_sel;
  kind_t        phymstr_type;
  logic         phyupd_ack_q;
  logic         phymstr_ack_q;
  dfi_out_t     dfi_now;

  // Counters and violations
  int unsigned  commands_seen;
  int unsigned  writes_captured;
  int unsigned  reads_returned;
  int unsigned  violations;
  bit           expect_violation;
  string        violation_log             [$];

  // ===========================================================================
  // Devices
  // ===========================================================================
  for (genvar r = 0; r < NumRanks; r++) begin : g_rank
    vd_ddr4_model #(.RankId(r)) u_dram ();
  end

  // A generate scope takes constant indices only, so each call into a rank
  // goes through one of these case statements.
  initial begin
    if (NumRanks != 4) $fatal(1, "%m: rank dispatch is written for four ranks");
  end

  function automatic void rank_command(input int rank, input longint nck, input cmd_e cmd,
                                       input dfi_cmd_t bus, output line_t line);
    /*verilator no_inline_task*/
    case (rank)
      0:       g_rank[0].u_dram.command(nck, cmd, bus.bg, bus.bank, bus.address, line);
      1:       g_rank[1].u_dram.command(nck, cmd, bus.bg, bus.bank, bus.address, line);
      2:       g_rank[2].u_dram.command(nck, cmd, bus.bg, bus.bank, bus.address, line);
      default: g_rank[3].u_dram.command(nck, cmd, bus.bg, bus.bank, bus.address, line);
    endcase
  endfunction

  function automatic void rank_write(input int rank, input longint nck, input line_t line);
    /*verilator no_inline_task*/
    case (rank)
      0:       g_rank[0].u_dram.write_burst(nck, line);
      1:       g_rank[1].u_dram.write_burst(nck, line);
      2:       g_rank[2].u_dram.write_burst(nck, line);
      default: g_rank[3].u_dram.write_burst(nck, line);
    endcase
  endfunction

  function automatic row_t rank_open_row(input int rank, input bank_t bank);
    /*verilator no_inline_task*/
    case (rank)
      0:       return g_rank[0].u_dram.open_row(bank);
      1:       return g_rank[1].u_dram.open_row(bank);
      2:       return g_rank[2].u_dram.open_row(bank);
      default: return g_rank[3].u_dram.open_row(bank);
    endcase
  endfunction

  function automatic bit rank_idle(input int rank);
    /*verilator no_inline_task*/
    case (rank)
      0:       return g_rank[0].u_dram.all_banks_idle();
      1:       return g_rank[1].u_dram.all_banks_idle();
      2:       return g_rank[2].u_dram.all_banks_idle();
      default: return g_rank[3].u_dram.all_banks_idle();
    endcase
  endfunction

  function automatic bit rank_self_refresh(input int rank);
    /*verilator no_inline_task*/
    case (rank)
      0:       return g_rank[0].u_dram.in_self_refresh();
      1:       return g_rank[1].u_dram.in_self_refresh();
      2:       return g_rank[2].u_dram.in_self_refresh();
      default: return g_rank[3].u_dram.in_self_refresh();
    endcase
  endfunction

  function automatic void all_ranks_reset(input longint nck, input logic reset_n);
    /*verilator no_inline_task*/
    g_rank[0].u_dram.set_reset(nck, reset_n);
    g_rank[1].u_dram.set_reset(nck, reset_n);
    g_rank[2].u_dram.set_reset(nck, reset_n);
    g_rank[3].u_dram.set_reset(nck, reset_n);
  endfunction

  // ===========================================================================
  // Set-up and error injection
  // ===========================================================================
  function automatic void set_timing(input timing_t value);
    timing        = value;
    timing_loaded = 1'b1;
    g_rank[0].u_dram.set_timing(value);
    g_rank[1].u_dram.set_timing(value);
    g_rank[2].u_dram.set_timing(value);
    g_rank[3].u_dram.set_timing(value);
  endfunction

  function automatic void set_dfi(input dfi_cfg_t value);
    dfi_cfg    = value;
    dfi_loaded = 1'b1;
    if (read_delay > int'(value.tphy_rdlat)) begin
      $error("%m: read delay %0d exceeds tphy_rdlat %0d", read_delay, value.tphy_rdlat);
      vd_bench_pkg::errors++;
    end
  endfunction

  function automatic void set_read_delay(input int nck);
    if (nck < int'(MinReadDelay)) begin
      $error("%m: read delay %0d below the model's minimum of %0d", nck, MinReadDelay);
      vd_bench_pkg::errors++;
    end else if (dfi_loaded && nck > int'(dfi_cfg.tphy_rdlat)) begin
      $error("%m: read delay %0d exceeds tphy_rdlat %0d", nck, dfi_cfg.tphy_rdlat);
      vd_bench_pkg::errors++;
    end else begin
      read_delay = nck;
    end
  endfunction

  // Each knob acts on the next read to be returned. Knobs set together act on
  // the same read, and a drop then wins.
  function automatic void inject_read_error(input int nbits, input int beat);
    if (!(nbits inside {1, 2}) || beat < 0 || beat >= BurstBeats) begin
      $error("%m: inject_read_error(%0d, %0d) out of range", nbits, beat);
      vd_bench_pkg::errors++;
      return;
    end
    next_flip_bits = nbits;
    next_flip_beat = beat;
  endfunction

  function automatic void delay_next_read(input int nck);
    next_extra_delay = nck;
  endfunction

  function automatic void drop_next_read();
    next_drop = 1'b1;
  endfunction

  function automatic int unsigned total_violations();
    return violations + g_rank[0].u_dram.violations + g_rank[1].u_dram.violations +
        g_rank[2].u_dram.violations + g_rank[3].u_dram.violations;
  endfunction

  function automatic void clear_violation_log();
    violation_log.delete();
  endfunction

  // ===========================================================================
  // Update and PHY master requests
  // ===========================================================================
  task automatic request_phy_update(input kind_t kind, input int unsigned hold_cycles);
    int unsigned waited = 0;
    phyupd_type = kind;
    phyupd_req  = 1'b1;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!dfi_i.phyupd_ack && waited < AckTimeout);
    if (!dfi_i.phyupd_ack) begin
      $error("%m: no phyupd_ack after %0d cycles", AckTimeout);
      vd_bench_pkg::errors++;
    end
    repeat (hold_cycles) @(posedge clk_i);
    phyupd_req = 1'b0;
    waited     = 0;
    while (dfi_i.phyupd_ack && waited < AckTimeout) begin
      @(posedge clk_i);
      waited++;
    end
    if (dfi_i.phyupd_ack) begin
      $error("%m: phyupd_ack held after the request dropped");
      vd_bench_pkg::errors++;
    end
  endtask

  task automatic request_phy_master(input ranks_t cs_state, input logic state_sel,
                                    input kind_t kind, input int unsigned hold_cycles);
    int unsigned waited = 0;
    phymstr_cs_state  = cs_state;
    phymstr_state_sel = state_sel;
    phymstr_type      = kind;
    phymstr_req       = 1'b1;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!dfi_i.phymstr_ack && waited < AckTimeout);
    if (!dfi_i.phymstr_ack) begin
      $error("%m: no phymstr_ack after %0d cycles", AckTimeout);
      vd_bench_pkg::errors++;
    end
    repeat (hold_cycles) @(posedge clk_i);
    phymstr_req = 1'b0;
    waited      = 0;
    while (dfi_i.phymstr_ack && waited < AckTimeout) begin
      @(posedge clk_i);
      waited++;
    end
    if (dfi_i.phymstr_ack) begin
      $error("%m: phymstr_ack held after the request dropped");
      vd_bench_pkg::errors++;
    end
  endtask

  // PHY master request dropped in a given cycle
  // drop_at is read every cycle, so a caller can place the drop once it has
  // seen the slot start. A drop cycle already passed drops the request at once.
  task automatic drop_phy_master(input ranks_t cs_state, input logic state_sel, input kind_t kind,
                                 input longint raise_at, ref longint drop_at, output bit acked,
                                 output longint ack_rise);
    longint last_high;
    acked     = 1'b0;
    ack_rise  = -1;
    last_high = -1;
    if (drop_at <= raise_at) begin
      $error("%m: drop in cycle %0d is not after the rise in cycle %0d", drop_at, raise_at);
      vd_bench_pkg::errors++;
      return;
    end

    // Inputs are driven from the next edge on, acknowledges sampled mid-cycle
    @(negedge clk_i);
    while (edge_count < raise_at - 1) @(negedge clk_i);
    if (edge_count != raise_at - 1) begin
      $error("%m: PHY master request for cycle %0d raised in cycle %0d", raise_at, edge_count + 1);
      vd_bench_pkg::errors++;
    end
    phymstr_cs_state  = cs_state;
    phymstr_state_sel = state_sel;
    phymstr_type      = kind;
    phymstr_req       = 1'b1;

    while (edge_count < drop_at + DropWatch) begin
      @(negedge clk_i);
      if (edge_count >= drop_at - 1) phymstr_req = 1'b0;
      if (dfi_i.phymstr_ack !== 1'b1) continue;
      if (!acked) ack_rise = edge_count;
      acked     = 1'b1;
      last_high = edge_count;
      if (edge_count >= drop_at + 3) begin
        $error("%m: phymstr_ack high in cycle %0d, %0d cycles after the request dropped",
               edge_count, edge_count - drop_at);
        vd_bench_pkg::errors++;
      end
    end
    if (acked) begin
      $display("%m: phymstr_ack in cycles %0d to %0d, request high in cycles %0d to %0d", ack_rise,
               last_high, raise_at, drop_at - 1);
    end else begin
      $display("%m: no phymstr_ack, request high in cycles %0d to %0d", raise_at, drop_at - 1);
    end
  endtask

  // ===========================================================================
  // Reporting
  // ===========================================================================
  function automatic void flag(input longint nck, input int rank, input string what,
                               input string rule, input string detail);
    /*verilator no_inline_task*/
    string where = (rank < 0) ? "all ranks" : $sformatf("rank %0d", rank);
    violations++;
    if (expect_violation) begin
      violation_log.push_back(rule);
      $display("%m: expected violation: %s nCK %0d %s: %s %s", where, nck, what, rule, detail);
    end else begin
      $error("%m: %s nCK %0d %s: %s %s", where, nck, what, rule, detail);
    end
  endfunction

  // ===========================================================================
  // Command decode
  // ===========================================================================
  // Bursts of two ranks need tRTR idle clocks between them on DQ
  function automatic void check_dq(input longint nck, input int rank, input cmd_e cmd,
                                   input longint first);
    /*verilator no_inline_task*/
    longint last = first + BurstNck - 1;
    foreach (dq_bursts[i]) begin
      longint need = (dq_bursts[i].rank == rank) ? 0 : longint'(timing.rtr);
      longint gap = (first > dq_bursts[i].last) ? first - dq_bursts[i].last - 1 :
                                                  dq_bursts[i].first - last - 1;
      if (gap < need) begin
        flag(nck, rank, cmd.name(), (dq_bursts[i].rank == rank) ? "DQ_OVERLAP" : "tRTR", $sformatf(
             "burst nCK %0d-%0d against rank %0d burst nCK %0d-%0d needs %0d idle nCK, got %0d",
             first,
             last,
             dq_bursts[i].rank,
             dq_bursts[i].first,
             dq_bursts[i].last,
             need,
             gap
             ));
      end
    end
    while (dq_bursts.size() > 0 && dq_bursts[0].last < first - DqHistory) begin
      void'(dq_bursts.pop_front());
    end
    dq_bursts.push_back('{rank: rank, first: first, last: last});
  endfunction

  function automatic void book_odt(input longint first, input ranks_t ranks);
    for (int i = 0; i < OdtNck; i++) begin
      if (!odt_due.exists(first + i)) odt_due[first+i] = '0;
      odt_due[first+i] |= ranks;
    end
  endfunction

  function automatic void check_odt(input longint nck, input ranks_t odt);
    ranks_t due = odt_due.exists(nck) ? odt_due[nck] : '0;
    odt_due.delete(nck);
    if (odt !== due) begin
      flag(nck, -1, "ODT", "ODT", $sformatf("odt %b, the ODT maps give %b", odt, due));
    end
  endfunction

  function automatic void book_cas(input longint nck, input int rank, input cmd_e cmd,
                                   input dfi_cmd_t bus, input line_t line);
    /*verilator no_inline_task*/
    if (cmd == CmdWr) begin
      longint en_nck = nck + longint'(dfi_cfg.tphy_wrlat);
      book_odt(nck, dfi_cfg.odt_wr_map[rank]);
      for (int i = 0; i < BurstNck; i++) wren_due[en_nck+i] = 1'b1;
      write_queue.push_back('{rank: rank, data_nck: en_nck + longint'(dfi_cfg.tphy_wrdata),
                            line: '0});
      check_dq(nck, rank, cmd, nck + longint'(timing.cwl));
    end else begin
      longint en_nck = nck + longint'(dfi_cfg.trddata_en);
      book_odt(nck + longint'(timing.cl) - longint'(timing.cwl), dfi_cfg.odt_rd_map[rank]);
      for (int i = 0; i < BurstNck; i++) rden_due[en_nck+i] = 1'b1;
      read_queue.push_back('{rank: rank, cmd_nck: nck, bg: bus.bg, ba: bus.bank,
                           row: rank_open_row(rank, {bus.bg, bus.bank}),
                           col: bus.address[ColWidth-1:0], line: line});
      check_dq(nck, rank, cmd, nck + longint'(timing.cl));
    end
  endfunction

  function automatic void decode_phase(input longint nck, input dfi_cmd_t bus);
    /*verilator no_inline_task*/
    cmd_e cmd = decode_cmd(bus);

    // ACT carries the row on A16..A14, so only other commands are compared
    if (!(&bus.cs_n) && bus.act_n && bus.address[16:14] != {bus.ras_n, bus.cas_n, bus.we_n}) begin
      flag(nck, -1, cmd.name(), "ENCODING", "ras_n, cas_n, we_n differ from A16..A14");
    end
    if ((!(&bus.cs_n) || bus.cke != cke_q) && (!timing_loaded || !dfi_loaded)) begin
      $error("%m: DFI traffic before set_timing and set_dfi");
      vd_bench_pkg::errors++;
      timing_loaded = 1'b1;
      dfi_loaded    = 1'b1;
    end

    for (int r = 0; r < NumRanks; r++) begin
      bit    selected = !bus.cs_n[r];
      line_t line;

      // CKE edges
      if (cke_q[r] && !bus.cke[r]) begin
        if (selected && cmd == CmdRef) begin
          rank_command(r, nck, CmdSre, bus, line);
          selected = 1'b0;
        end else begin
          rank_command(r, nck, CmdPde, bus, line);
        end
      end else if (!cke_q[r] && bus.cke[r]) begin
        rank_command(r, nck, CmdPdx, bus, line);
      end
      cke_q[r] = bus.cke[r];

      if (selected) begin
        commands_seen++;
        rank_command(r, nck, cmd, bus, line);
        if (cmd inside {CmdRd, CmdWr}) book_cas(nck, r, cmd, bus, line);
      end
    end
  endfunction

  // ===========================================================================
  // Write data capture
  // ===========================================================================
  function automatic void check_write_phase(input longint nck, input dfi_wr_t wr);
    /*verilator no_inline_task*/
    bit due = wren_due.exists(nck);
    if (due) wren_due.delete(nck);
    if (wr.wrdata_en !== due) begin
      flag(nck, write_queue.size() > 0 ? write_queue[0].rank : -1, "WRDATA_EN", "tphy_wrlat",
           due ? "wrdata_en low in a write data phase" : "wrdata_en high with no write due");
    end

    if (write_queue.size() > 0 && nck >= write_queue[0].data_nck &&
        nck < write_queue[0].data_nck + BurstNck) begin
      int index = int'(nck - write_queue[0].data_nck);
      if ($isunknown(wr.wrdata)) begin
        flag(nck, write_queue[0].rank, "WRDATA", "UNKNOWN", "wrdata has X or Z bits");
      end
      write_queue[0].line[index*DfiDataWidth+:DfiDataWidth] = wr.wrdata;
      if (index == BurstNck - 1) begin
        rank_write(write_queue[0].rank, nck, write_queue[0].line);
        void'(write_queue.pop_front());
        writes_captured++;
      end
    end
  endfunction

  // ===========================================================================
  // Read enable and return
  // ===========================================================================
  function automatic void schedule_return(input longint start, input read_burst_t read);
    /*verilator no_inline_task*/
    injection_t entry = '{
        kind: InjectFlip,
        rank: read.rank,
        cmd_nck: read.cmd_nck,
        bg: read.bg,
        ba: read.ba,
        row: read.row,
        col: read.col,
        beat: 0,
        flip_mask: '0,
        delay: 0
    };
    line_t line = read.line;
    longint at = start + longint'(read_delay);

    if (next_drop) begin
      next_drop  = 1'b0;
      entry.kind = InjectDrop;
      injection_log.push_back(entry);
      return;
    end
    if (next_extra_delay > 0) begin
      at += longint'(next_extra_delay);
      entry.kind  = InjectDelay;
      entry.delay = next_extra_delay;
      injection_log.push_back(entry);
      next_extra_delay = 0;
    end
    if (next_flip_bits > 0) begin
      int unsigned first = $urandom_range(BeatWidth - 1);
      int unsigned second = (first + 1 + $urandom_range(BeatWidth - 2)) % BeatWidth;
      entry.kind             = InjectFlip;
      entry.beat             = next_flip_beat;
      entry.flip_mask[first] = 1'b1;
      if (next_flip_bits == 2) entry.flip_mask[second] = 1'b1;
      line[next_flip_beat*BeatWidth+:BeatWidth] ^= entry.flip_mask;
      injection_log.push_back(entry);
      next_flip_bits = 0;
    end

    // A late read loses the beats that collide with a read returned on time
    for (int i = 0; i < BurstNck; i++) begin
      return_data[at+i] = line[i*DfiDataWidth+:DfiDataWidth];
    end
    reads_returned++;
  endfunction

  function automatic void check_read_enable(input longint nck, input logic enable);
    /*verilator no_inline_task*/
    bit due = rden_due.exists(nck);
    if (due) rden_due.delete(nck);
    if (enable !== due) begin
      flag(nck, read_queue.size() > 0 ? read_queue[0].rank : -1, "RDDATA_EN", "trddata_en",
           due ? "rddata_en low in a read enable phase" : "rddata_en high with no read due");
    end

    if (enable === 1'b1) begin
      if (!rden_q || rden_run == BurstNck) begin
        rden_run = 0;
        if (read_queue.size() == 0) begin
          flag(nck, -1, "RDDATA_EN", "trddata_en", "rddata_en with no read outstanding");
        end else begin
          schedule_return(nck, read_queue.pop_front());
        end
      end
      rden_run++;
    end
    rden_q = (enable === 1'b1);
  endfunction

  // ===========================================================================
  // Idle rules of the control groups
  // ===========================================================================
  function automatic bit data_in_flight();
    return write_queue.size() > 0 || read_queue.size() > 0 || return_data.size() > 0;
  endfunction

  function automatic void check_quiet(input longint nck, input int phase, input string owner);
    if (!(&dfi_now.cmd[phase].cs_n)) begin
      flag(nck, -1, owner, "DFI_IDLE", "command issued while the DFI must be idle");
    end
    if (dfi_now.wr[phase].wrdata_en || dfi_now.rden[phase].rddata_en) begin
      flag(nck, -1, owner, "DFI_IDLE", "data enable while the DFI must be idle");
    end
  endfunction

  function automatic void check_control(input longint nck);
    /*verilator no_inline_task*/
    if (dfi_now.phyupd_ack && !phyupd_ack_q && data_in_flight()) begin
      flag(nck, -1, "PHYUPD", "DFI_IDLE", "phyupd_ack with data in flight");
    end
    if (dfi_now.phymstr_ack && !phymstr_ack_q) begin
      if (data_in_flight()) flag(nck, -1, "PHYMSTR", "DFI_IDLE", "phymstr_ack with data in flight");
      for (int r = 0; r < NumRanks; r++) begin
        if (!phymstr_cs_state[r]) continue;
        if (!phymstr_state_sel && !rank_idle(r)) begin
          flag(nck, r, "PHYMSTR", "PHYMSTR_STATE", "phymstr_ack with a bank open");
        end
        if (phymstr_state_sel && !rank_self_refresh(r)) begin
          flag(nck, r, "PHYMSTR", "PHYMSTR_STATE", "phymstr_ack outside self-refresh");
        end
      end
    end
    if (dfi_now.dram_clk_disable && |cke_q) begin
      flag(nck, -1, "CLK_DISABLE", "CKE", "DRAM clock stopped with CKE high");
    end

    for (int p = 0; p < NumPhases; p++) begin
      if (dfi_o.ctrlupd_ack) check_quiet(nck + p, p, "CTRLUPD");
      if (dfi_now.phyupd_ack) check_quiet(nck + p, p, "PHYUPD");
      if (dfi_now.phymstr_ack) check_quiet(nck + p, p, "PHYMSTR");
      if (dfi_o.lp_ctrl_ack) check_quiet(nck + p, p, "LP_CTRL");
      if (dfi_now.dram_clk_disable) check_quiet(nck + p, p, "CLK_DISABLE");
    end
    phyupd_ack_q  = dfi_now.phyupd_ack;
    phymstr_ack_q = dfi_now.phymstr_ack;
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================
  function automatic void clear_traffic();
    wren_due.delete();
    rden_due.delete();
    odt_due.delete();
    write_queue.delete();
    read_queue.delete();
    return_data.delete();
    dq_bursts.delete();
    rden_q   = 1'b0;
    rden_run = 0;
  endfunction

  // ===========================================================================
  // Steps of a controller cycle
  // ===========================================================================
  // Each step stays a function of its own in Verilator (no_inline_task), so
  // that the cycle does not become one very large C++ function.
  function automatic void check_known(input longint base);
    /*verilator no_inline_task*/
    if ($isunknown(dfi_now.reset_n)) flag(base, -1, "DFI", "UNKNOWN", "reset_n is X or Z");
    if ($isunknown(
            {
              dfi_now.init_start,
              dfi_now.ctrlupd_req,
              dfi_now.phyupd_ack,
              dfi_now.phymstr_ack,
              dfi_now.lp_ctrl_req,
              dfi_now.dram_clk_disable
            }
        )) begin
      flag(base, -1, "DFI", "UNKNOWN", "a control group signal is X or Z");
    end
  endfunction

  function automatic void follow_reset(input longint base);
    /*verilator no_inline_task*/
    if (dfi_now.reset_n !== reset_n_q) begin
      all_ranks_reset(base, dfi_now.reset_n);
      if (!dfi_now.reset_n) clear_traffic();
    end
    reset_n_q = dfi_now.reset_n;
  endfunction

  function automatic void step_phase(input longint nck, input int phase);
    /*verilator no_inline_task*/
    if ($isunknown(dfi_now.cmd[phase].cs_n) || $isunknown(dfi_now.cmd[phase].cke)) begin
      flag(nck, -1, "DFI", "UNKNOWN", "cs_n or CKE is X or Z");
    end else begin
      decode_phase(nck, dfi_now.cmd[phase]);
    end
    check_odt(nck, dfi_now.cmd[phase].odt);
    check_write_phase(nck, dfi_now.wr[phase]);
    check_read_enable(nck, dfi_now.rden[phase].rddata_en);
  endfunction

  function automatic void drive_read_data(input longint next, inout dfi_in_t drive);
    /*verilator no_inline_task*/
    foreach (return_data[at]) begin
      if (at < next) begin
        flag(at, -1, "RDDATA", "RETURN", "read data scheduled in the past");
        return_data.delete(at);
      end
    end
    for (int p = 0; p < NumPhases; p++) begin
      if (return_data.exists(next + p)) begin
        drive.rd[p].rddata_valid = 1'b1;
        drive.rd[p].rddata       = return_data[next+p];
        return_data.delete(next + p);
      end
    end
  endfunction

  // Init completes some cycles after reset, and again after each init_start.
  // Controller update and low power are acknowledged after AckCycles.
  function automatic void drive_control(inout dfi_in_t drive);
    /*verilator no_inline_task*/
    if (dfi_now.init_start && !init_start_q) begin
      init_done  = 1'b0;
      init_timer = 0;
    end
    init_start_q = dfi_now.init_start;
    if (!init_done) begin
      init_timer++;
      if (init_timer >= InitCycles) init_done = 1'b1;
    end
    drive.init_complete     = init_done;

    ctrlupd_timer           = dfi_now.ctrlupd_req ? ctrlupd_timer + 1 : 0;
    lp_timer                = dfi_now.lp_ctrl_req ? lp_timer + 1 : 0;
    drive.ctrlupd_ack       = (ctrlupd_timer > AckCycles);
    drive.lp_ctrl_ack       = (lp_timer > AckCycles);

    drive.phyupd_req        = phyupd_req;
    drive.phyupd_type       = phyupd_type;
    drive.phymstr_req       = phymstr_req;
    drive.phymstr_cs_state  = phymstr_cs_state;
    drive.phymstr_state_sel = phymstr_state_sel;
    drive.phymstr_type      = phymstr_type;
  endfunction

  function automatic void reset_state();
    /*verilator no_inline_task*/
    if (reset_n_q !== 1'b0) all_ranks_reset(4 * edge_count, 1'b0);
    clear_traffic();
    cke_q         = '0;
    reset_n_q     = 1'b0;
    init_timer    = 0;
    init_done     = 1'b0;
    init_start_q  = 1'b0;
    ctrlupd_timer = 0;
    lp_timer      = 0;
    phyupd_ack_q  = 1'b0;
    phymstr_ack_q = 1'b0;
  endfunction

  always @(posedge clk_i) edge_count <= edge_count + 1;

  // ===========================================================================
  // Per controller cycle
  // ===========================================================================
  // At each edge the inputs belong to the cycle that has just ended, and the
  // outputs are driven for the cycle that starts.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_state();
      dfi_o <= '0;
    end else begin
      longint  base;
      longint  next;
      dfi_in_t drive;

      base    = 4 * (edge_count - 1);
      next    = 4 * edge_count;
      drive   = '0;

      // The steps below read this copy of the inputs. Verilator keeps them
      // out of line and does not see that they read dfi_i, so it could
      // otherwise run them after the update of dfi_i made at the same edge.
      dfi_now = dfi_i;
      check_known(base);
      follow_reset(base);
      for (int p = 0; p < NumPhases; p++) step_phase(base + p, p);
      check_control(base);
      drive_read_data(next, drive);
      drive_control(drive);

      dfi_o <= drive;
    end
  end

  initial begin
    edge_count  = 0;
    reset_n_q   = 1'bx;
    phyupd_req  = 1'b0;
    phymstr_req = 1'b0;
  end

endmodule
