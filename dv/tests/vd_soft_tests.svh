// =============================================================================
// vd_soft_tests.svh : soft-rank top-level tests
// =============================================================================

// ===========================================================================
// Dispatch
// ===========================================================================
task automatic soft_tests(input string name, output bit found);
  found = 1'b1;
  case (name)
    "soft_random":           test_soft_random("h3s1");
    "soft_random_s2":        test_soft_random("s2");
    "soft_random_h2s2":      test_soft_random("h2s2");
    "soft_same_line":        test_soft_same_line();
    "soft_partial_hold":     test_soft_partial_hold();
    "soft_id_order":         test_soft_id_order();
    "soft_back_to_back":     test_soft_back_to_back();
    "soft_age_cap":          test_soft_age_cap();
    "qos_aging":             test_qos_aging();
    "soft_self_refresh":     test_soft_self_refresh();
    "sr_ref_busy":           test_sr_ref_busy();
    "sr_ref_race":           test_sr_ref_race();
    "sr_phymstr_wait":       test_sr_phymstr_wait("h3s1");
    "sr_phymstr_wait_s2":    test_sr_phymstr_wait("s2");
    "phymstr_drop_ref_wait": test_phymstr_drop_ref_wait();
    "phymstr_drop_points":   test_phymstr_drop_points();
    "target1_soft_sat":      test_target1_soft_sat();
    "target3_idle":          test_target3_idle();
    "target4_stream":        test_target4_stream();
    "ecc_double_soft_sat":   test_ecc_double_soft_sat();
    default:                 found = 1'b0;
  endcase
endtask

// ===========================================================================
// Configurations
// ===========================================================================
// Scheduler settings of every soft test unless a test changes them
localparam int unsigned SoftAgeCap = 16;
localparam int unsigned SoftWrHigh = 16;
localparam int unsigned SoftWrLow = 8;
localparam int unsigned SoftQosAge = 64;

// A map by name, or s2: h3s1 with rank 2 soft as well, ports 4 and 5
// disabled and a rank select bit above the row of the soft ports' 32 GiB
// window
function automatic cfg_t soft_cfg(string map);
  cfg_t cfg;
  cfg = make_cfg((map == "s2") ? "h3s1" : map);
  if (map == "s2") begin
    cfg.rank_hard          = 4'b0011;
    cfg.port[4].enable     = 1'b0;
    cfg.port[5].enable     = 1'b0;
    cfg.port[6].size_log2  = 6'd35;
    cfg.port[7].size_log2  = 6'd35;
    cfg.soft_map.rank_pos  = 6'd28;
    cfg.soft_map.rank_bits = 2'd1;
    cfg.soft_map.rank_tbl  = {2'd3, 2'd3, 2'd3, 2'd2};
  end
  cfg.sched.age_cap = 8'(SoftAgeCap);
  cfg.sched.wr_high = 5'(SoftWrHigh);
  cfg.sched.wr_low  = 5'(SoftWrLow);
  cfg.sched.qos_age = 8'(SoftQosAge);
  return cfg;
endfunction

// SOFT settings under which targets 3 and 4 are specified
function automatic void target_sched(ref cfg_t cfg);
  cfg.sched.age_cap = 8'd128;
  cfg.sched.wr_high = 5'd24;
  cfg.sched.wr_low  = 5'd8;
  cfg.sched.qos_age = 8'd64;
endfunction

// Refresh with the timing set's own tREFI and ZQ calibration
function automatic cfg_t soft_refresh_cfg(string map);
  cfg_t cfg;
  cfg                     = soft_cfg(map);
  cfg.refresh.ref_en      = 1'b1;
  cfg.refresh.zq_en       = 1'b1;
  cfg.refresh.zq_interval = 8'd4;
  return cfg;
endfunction

function automatic bit soft_port(int unsigned port);
  return active_cfg.port[port].enable && !active_cfg.port[port].hard;
endfunction

// ===========================================================================
// Soft addresses
// ===========================================================================
// Line of a soft port at a rank select value, bank, row and line column
function automatic addr_t soft_cell(int unsigned port, int unsigned select, int unsigned bg,
                                    int unsigned ba, int unsigned row, int unsigned col);
  soft_map_t       m;
  longint unsigned line;
  m = active_cfg.soft_map;
  line = (longint'(col) << m.col_pos) | (longint'(bg) << m.bg_pos) | (longint'(ba) << m.ba_pos)
      | (longint'(row) << m.row_pos);
  if (m.rank_bits != 0) line |= longint'(select) << m.rank_pos;
  return port_line(port, line);
endfunction

function automatic dram_loc_t soft_loc(int unsigned port, addr_t addr);
  return soft_decode(active_cfg, active_cfg.port[port], addr);
endfunction

// ===========================================================================
// Soft stimulus
// ===========================================================================
task automatic soft_write(int unsigned port, id_t id, addr_t addr, logic [7:0] len,
                          logic [2:0] size, burst_e burst, bit partial, qos_t qos);
  data_t data[$];
  strb_t strb[$];
  random_beats(addr, len, size, burst, partial, data, strb);
  `VD_PORT_CALL(port, post_write(id, addr, len, size, burst, data, strb, qos, 1'b0))
endtask

task automatic soft_read(int unsigned port, id_t id, addr_t addr, logic [7:0] len, logic [2:0] size,
                         burst_e burst, qos_t qos);
  `VD_PORT_CALL(port, post_read(id, addr, len, size, burst, qos, 1'b0))
endtask

task automatic soft_write_line(int unsigned port, id_t id, addr_t addr, qos_t qos = 4'd0);
  soft_write(port, id, addr & ~addr_t'(LineBytes - 1), 8'd1, 3'd5, BurstIncr, 1'b0, qos);
endtask

task automatic soft_read_line(int unsigned port, id_t id, addr_t addr, qos_t qos = 4'd0);
  soft_read(port, id, addr & ~addr_t'(LineBytes - 1), 8'd1, 3'd5, BurstIncr, qos);
endtask

// Region of the soft tests: rank selects, banks, rows and line columns used
typedef struct {
  int unsigned selects;
  int unsigned banks;
  int unsigned rows;
  int unsigned cols;
} soft_region_t;

// Full lines over the whole region, written by one port
task automatic soft_preload(int unsigned port, soft_region_t region);
  for (int unsigned s = 0; s < region.selects; s++) begin
    for (int unsigned b = 0; b < region.banks; b++) begin
      for (int unsigned r = 0; r < region.rows; r++) begin
        for (int unsigned c = 0; c < region.cols; c += 8) begin
          soft_write(port, 8'hF0, soft_cell(port, s, b % 4, b / 4, r, c), 8'd15, 3'd5, BurstIncr,
                     1'b0, 4'd0);
        end
      end
    end
  end
  axi_wait(port, 200000);
endtask

// One legal burst of random type, size, length and QoS inside the region
task automatic soft_random_burst(int unsigned port, bit write, soft_region_t region,
                                 bit narrow_only = 1'b0);
  int unsigned       pick;
  int unsigned       bank;
  burst_e            burst;
  logic        [2:0] size;
  logic        [7:0] len;
  addr_t             addr;
  id_t               id;
  qos_t              qos;

  pick = $urandom_range(99);
  size = ($urandom_range(1) == 0 && !narrow_only) ? 3'd5 : 3'($urandom_range(4));
  id = id_t'($urandom_range(3));
  qos = qos_t'($urandom_range(15));
  bank = $urandom_range(region.banks - 1);
  addr = soft_cell(
      port,
      $urandom_range(
          region.selects - 1
      ),
      bank % 4,
      bank / 4,
      $urandom_range(
          region.rows - 1
      ),
      $urandom_range(
          region.cols - 1)
  ) + addr_t'($urandom_range(
      LineBytes - 1
  ));

  random_shape(pick, size, addr, burst, len);

  if (write) soft_write(port, id, addr, len, size, burst, $urandom_range(3) == 0, qos);
  else soft_read(port, id, addr, len, size, burst, qos);
endtask

int unsigned soft_threads;
bit          soft_quit;

// Bursts posted to a port's model and not yet answered
`define VD_PORT_PENDING(p) \
  (g_port[p].u_axi.writes_posted + g_port[p].u_axi.reads_posted \
   - g_port[p].u_axi.writes_done - g_port[p].u_axi.reads_done)

function automatic int unsigned port_pending(int unsigned port);
`ifdef VD_PORTS4
  case (port)
    0:       return `VD_PORT_PENDING(0);
    1:       return `VD_PORT_PENDING(1);
    2:       return `VD_PORT_PENDING(2);
    default: return `VD_PORT_PENDING(3);
  endcase
`else
  case (port)
    0:       return `VD_PORT_PENDING(0);
    1:       return `VD_PORT_PENDING(1);
    2:       return `VD_PORT_PENDING(2);
    3:       return `VD_PORT_PENDING(3);
    4:       return `VD_PORT_PENDING(4);
    5:       return `VD_PORT_PENDING(5);
    6:       return `VD_PORT_PENDING(6);
    default: return `VD_PORT_PENDING(7);
  endcase
`endif
endfunction

// Random bursts until soft_quit is set, by default with more bursts waiting
// than the port accepts, so it never runs dry
task automatic soft_saturate(int unsigned port, soft_region_t region, int unsigned write_pct,
                             bit narrow_only = 1'b0, int unsigned pending = 2 * PortOutstanding);
  /*verilator no_inline_task*/
  soft_threads++;
  while (!soft_quit) begin
    if (port_pending(port) < pending) begin
      soft_random_burst(port, $urandom_range(99) < write_pct, region, narrow_only);
    end else begin
      @(posedge clk);
    end
  end
  axi_wait(port, 100000);
  soft_threads--;
endtask

task automatic start_soft(soft_region_t region, int unsigned write_pct, bit narrow_only = 1'b0,
                          int unsigned pending = 2 * PortOutstanding);
  soft_quit = 1'b0;
  for (int p = 0; p < NumPorts; p++) begin
    if (soft_port(p)) begin
      fork
        automatic int unsigned port = p;
        soft_saturate(port, region, write_pct, narrow_only, pending);
      join_none
    end
  end
  #0;
endtask

task automatic stop_soft();
  soft_quit = 1'b1;
  wait (soft_threads == 0);
endtask

// Lines the soft ports completed so far, from the scoreboard's counts
function automatic int unsigned soft_lines_done();
  int unsigned lines;
  lines = 0;
  for (int p = 0; p < NumPorts; p++) if (soft_port(p)) lines += u_sb.line_cas[p];
  return lines;
endfunction

// ===========================================================================
// Soft CAS commands at the DFI
// ===========================================================================
// Every CAS of a soft rank, with the row its bank had open
typedef struct {
  longint unsigned cycle;
  int unsigned     phase;
  rank_t           rank;
  logic [3:0]      bank;
  row_t            row;
  lcol_t           col;
  bit              write;
} soft_cas_t;

bit        soft_log_on = 1'b0;
soft_cas_t soft_cas_log       [       $];
row_t      soft_open_row      [NumRanks] [NumBanks];

always @(posedge clk) begin
  for (int ph = 0; ph < NumPhases; ph++) begin
    for (int r = 0; r < NumRanks; r++) begin
      dfi_cmd_t       bus;
      logic     [3:0] bank;
      bus  = dfi_out.cmd[ph];
      bank = {bus.bg, bus.bank};
      if (!rst_n || bus.cs_n[r]) continue;
      if (!bus.act_n) begin
        soft_open_row[r][bank] = row_t'(bus.address);
      end else if (bus.address[16:15] == 2'b10 && soft_log_on && !active_cfg.rank_hard[r]) begin
        soft_cas_log.push_back('{now_cycle, ph, rank_t'(r), bank, soft_open_row[r][bank],
                               lcol_t'(bus.address[9:3]), !bus.address[14]});
      end
    end
  end
end

// Each expected line must meet exactly one CAS of its direction
function automatic void check_soft_cas_once(dram_loc_t lines[$], bit writes[$], string what);
  int unsigned seen    [int];
  int unsigned missing;
  int unsigned extra;

  foreach (soft_cas_log[i]) begin
    int key;
    key = int'({
      soft_cas_log[i].write,
      soft_cas_log[i].rank,
      soft_cas_log[i].bank,
      soft_cas_log[i].row,
      soft_cas_log[i].col
    });
    seen[key]++;
  end
  missing = 0;
  extra   = 0;
  foreach (lines[i]) begin
    int key;
    key = int'({writes[i], lines[i].rank, lines[i].bg, lines[i].ba, lines[i].row, lines[i].col});
    if (!seen.exists(key) || seen[key] == 0) missing++;
    else seen[key]--;
  end
  foreach (seen[key]) extra += seen[key];
  $display("%s: %0d soft CAS at the DFI for %0d lines, %0d missing, %0d extra", what,
           soft_cas_log.size(), lines.size(), missing, extra);
  test_check(missing == 0 && extra == 0, $sformatf(
             "%s: %0d lines without their CAS and %0d CAS more than the lines", what, missing, extra
             ));
endfunction

// ===========================================================================
// soft_random: random traffic on both soft ports, window end and errors
// ===========================================================================
task automatic test_soft_random(string map);
  /*verilator no_inline_task*/
  cfg_t                cfg;
  soft_region_t        region;
  addr_t               window_end;
  addr_t               line;
  logic         [31:0] value;

  cfg = soft_cfg(map);
  start_watchdog(400000);
  test_check(expected_commit(cfg) == CommitOk, "the model refuses the configuration");
  bring_up(cfg);
  reg_write(RegIrqEnable, 32'h3F);
  region = '{selects: 1 << cfg.soft_map.rank_bits, banks: 4, rows: 3, cols: 16};
  soft_preload(FirstSoftPort, region);

  // Every soft port on one small region, so lines meet across the ports
  random_knobs(20);
  for (int p = 0; p < NumPorts; p++) begin
    if (soft_port(p)) begin
      fork
        automatic int unsigned port = p;
        begin
          soft_threads++;
          for (int unsigned i = 0; i < 200; i++) begin
            soft_random_burst(port, $urandom_range(1), region);
            if ($urandom_range(3) == 0) repeat ($urandom_range(20)) @(posedge clk);
          end
          soft_threads--;
        end
      join_none
    end
  end
  #0;
  wait (soft_threads == 0);
  axi_wait_all(200000);
  random_knobs(0);
  $display("soft_random: %0d soft line accesses, %0d bytes checked against a racing write",
           soft_lines_done(), u_sb.model.bytes_racing);

  // Lines past the end of the soft window, then a burst across the end of a
  // 2 KiB window, which a legal burst can cross: two lines in, two out
  window_end = window_base(cfg.port[SecondSoftPort]) +
      addr_t'(64'd1 << cfg.port[SecondSoftPort].size_log2);
  soft_read_line(SecondSoftPort, 8'h20, window_end);
  axi_wait(SecondSoftPort, 20000);
  check_decerr_log(SecondSoftPort, 1'b0, window_end);
  soft_write_line(SecondSoftPort, 8'h20, window_end + 64);
  axi_wait(SecondSoftPort, 20000);
  check_decerr_log(SecondSoftPort, 1'b1, window_end + 64);
  cfg.port[SecondSoftPort].size_log2 = 6'd11;
  recommit(cfg);
  window_end = window_base(cfg.port[SecondSoftPort]) +
      addr_t'(64'd1 << cfg.port[SecondSoftPort].size_log2);
  soft_write(SecondSoftPort, 8'h21, window_end - 128, 8'd7, 3'd5, BurstIncr, 1'b0, 4'd3);
  axi_wait(SecondSoftPort, 20000);
  soft_read(SecondSoftPort, 8'h22, window_end - 128, 8'd7, 3'd5, BurstIncr, 4'd3);
  axi_wait(SecondSoftPort, 20000);
  check_decerr_log(SecondSoftPort, 1'b1, window_end);
  reg_read(RegIrqStatus, value);
  test_check(value[IrqDecerr], "IRQ_STATUS.DECERR not set by soft lines");
  cfg.port[SecondSoftPort].size_log2 = cfg.port[FirstSoftPort].size_log2;
  recommit(cfg);

  // Uncorrectable errors on a soft read and on the RMW read of a soft
  // partial write, with nothing else reading
  if (EccEnable) begin
    line = soft_cell(FirstSoftPort, 0, 1, 0, 1, 3);
    u_phy.inject_read_error(2, 6);
    u_sb.model.expect_line_error(FirstSoftPort, line_of(line), 1'b0, RespSlvErr);
    soft_read_line(FirstSoftPort, 8'h23, line);
    axi_wait(FirstSoftPort, 20000);
    reg_read(RegUeCount, value);
    test_check(value == 1, $sformatf("UE_COUNT %0d after a soft read error, expected 1", value));
    check_ue_log(soft_loc(FirstSoftPort, line), 6);

    u_phy.inject_read_error(2, 1);
    u_sb.model.expect_line_error(SecondSoftPort, line_of(line), 1'b1, RespSlvErr);
    u_sb.line_cas_withdrawn(SecondSoftPort);
    soft_write(SecondSoftPort, 8'h24, line + 8, 8'd0, 3'd3, BurstIncr, 1'b0, 4'd0);
    axi_wait(SecondSoftPort, 20000);
    reg_read(RegUeCount, value);
    test_check(value == 2, $sformatf("UE_COUNT %0d after a soft RMW read error, expected 2", value
               ));
    soft_read_line(SecondSoftPort, 8'h25, line);
    axi_wait(SecondSoftPort, 20000);
    reg_read(RegIrqStatus, value);
    test_check(value[IrqEccUe], "IRQ_STATUS.ECC_UE not set by soft read errors");
  end
  check_counters();
  check_max_latency();
endtask

// UE log against a line and beat
task automatic check_ue_log(dram_loc_t loc, int unsigned beat);
  logic [31:0] log0;
  logic [31:0] log1;
  reg_read(RegUeLog0, log0);
  reg_read(RegUeLog1, log1);
  test_check(
      log0[0] && log0[5:4] == loc.rank && log0[9:8] == loc.bg && log0[13:12] == loc.ba
          && log0[18:16] == beat && log0[31:24] == ecc_syndrome(
      u_phy.injection_log[$].flip_mask) && log1[16:0] == loc.row && log1[26:20] == loc.col,
      $sformatf(
      "UE log %08h %08h, expected rank %0d bg %0d ba %0d beat %0d row %0d col %0d",
      log0,
      log1,
      loc.rank,
      loc.bg,
      loc.ba,
      beat,
      loc.row,
      loc.col
      ));
  reg_write(RegUeLog0, 32'h1);
endtask

// ===========================================================================
// soft_same_line: both soft ports on one line, message model rounds
// ===========================================================================
// The message model runs two soft ports, each with two transactions on one
// AXI ID, on one line, with reads, full writes and partial writes whose RMW
// read may be uncorrectable. Each round posts such a set in one cycle.
task automatic same_line_round(addr_t line, bit ue_round);
  @(negedge clk);
  if (ue_round) begin
    // The RMW read is the only read, so the error meets it
    u_phy.inject_read_error(2, $urandom_range(7));
    u_sb.model.expect_line_error(6, line_of(line), 1'b1, RespSlvErr);
    u_sb.line_cas_withdrawn(6);
    soft_write(6, 8'h31, line + addr_t'(8 * $urandom_range(7)), 8'd0, 3'd3, BurstIncr, 1'b0, 4'd0);
    soft_write_line(7, 8'h32, line);
  end else begin
    for (int p = 6; p < 8; p++) begin
      for (int n = 0; n < 2; n++) begin
        case ($urandom_range(
            2
        ))
          0: soft_read_line(p, 8'(p), line);
          1: soft_write_line(p, 8'(p), line);
          default:
          soft_write(p, 8'(p), line + addr_t'(8 * $urandom_range(7)), 8'd0, 3'd3, BurstIncr, 1'b0,
                     4'd0);
        endcase
      end
    end
  end
  axi_wait(6, 20000);
  axi_wait(7, 20000);

  // Both ports read the line back once everything is complete
  soft_read_line(6, 8'h33, line);
  soft_read_line(7, 8'h33, line);
  axi_wait(6, 20000);
  axi_wait(7, 20000);
endtask

task automatic test_soft_same_line();
  /*verilator no_inline_task*/
  cfg_t         cfg;
  soft_region_t region;
  addr_t        lines  [2];
  int unsigned  rounds;

  cfg = soft_cfg("h3s1");
  start_watchdog(300000);
  bring_up(cfg);
  reg_write(RegIrqEnable, 32'h3F);
  region = '{selects: 1, banks: 1, rows: 1, cols: 8};
  soft_preload(6, region);
  lines[0] = soft_cell(6, 0, 0, 0, 0, 2);
  lines[1] = soft_cell(6, 0, 0, 0, 0, 5);

  rounds   = 120;
  for (int unsigned i = 0; i < rounds; i++) begin
    same_line_round(lines[i%2], EccEnable && i % 10 == 9);
  end
  $display("soft_same_line: %0d rounds, %0d bytes checked against a racing write", rounds,
           u_sb.model.bytes_racing);
  check_counters();
endtask

// ===========================================================================
// soft_partial_hold: a partial write holds its line from RMW read to write
// ===========================================================================
// The pool model's hazard: while a partial write waits for its old line,
// another access to the line must not issue, or it enters the RMW. Row hits
// from port 7 to the same row keep the line's bank busy, so the scheduler
// is tempted to serve them ahead.
task automatic test_soft_partial_hold();
  /*verilator no_inline_task*/
  cfg_t         cfg;
  soft_region_t region;

  cfg = soft_cfg("h3s1");
  start_watchdog(300000);
  bring_up(cfg);
  region = '{selects: 1, banks: 2, rows: 2, cols: 16};
  soft_preload(6, region);

  for (int unsigned i = 0; i < 100; i++) begin
    addr_t line;
    line = soft_cell(6, 0, i % 2, 0, (i / 2) % 2, i % 4);
    @(negedge clk);
    soft_write(6, 8'h41, line + addr_t'($urandom_range(LineBytes - 8)), 8'd0, 3'd3, BurstIncr, 1'b0,
               4'($urandom_range(15)));
    for (int unsigned n = 0; n < 4; n++) begin
      int unsigned kind;
      kind = $urandom_range(3);
      if (kind == 0) soft_read_line(7, 8'h42, line, 4'($urandom_range(15)));
      else if (kind == 1) soft_write_line(7, 8'h42, line, 4'($urandom_range(15)));
      else if (kind == 2)
        soft_write(7, 8'h42, line + addr_t'(4 * $urandom_range(15)), 8'd0, 3'd2, BurstIncr, 1'b0,
                   4'($urandom_range(15)));
      else soft_read_line(7, 8'h43, line + 64 * (4 + n), 4'($urandom_range(15)));
    end
    soft_read_line(6, 8'h41, line);
    if (i % 8 == 7) begin
      axi_wait(6, 20000);
      axi_wait(7, 20000);
    end
  end
  axi_wait_all(40000);
  $display("soft_partial_hold: %0d bytes checked against a racing write", u_sb.model.bytes_racing);
  check_counters();
endtask

// ===========================================================================
// soft_id_order: one ID over row hits and misses
// ===========================================================================
// Reads of one ID alternate a new row of bank 0 with the open row of bank 1.
// The full build serves row hits first, so the DFI order differs from the
// AXI order while the responses keep it. BUILD=min serves the lines of one
// port in arrival order.
task automatic test_soft_id_order();
  /*verilator no_inline_task*/
  cfg_t         cfg;
  soft_region_t region;
  addr_t        order   [$];
  int unsigned  passed;
  int unsigned  position[longint unsigned];

  cfg = soft_cfg("h3s1");
  start_watchdog(200000);
  bring_up(cfg);
  region = '{selects: 1, banks: 2, rows: 9, cols: 16};
  soft_preload(6, region);
  soft_read_line(6, 8'h00, soft_cell(6, 0, 1, 0, 0, 0));
  axi_wait(6, 20000);

  soft_cas_log.delete();
  soft_log_on = 1'b1;
  for (int unsigned i = 0; i < 16; i++) begin
    addr_t line;
    line = (i % 2 == 0) ? soft_cell(6, 0, 0, 0, 1 + i / 2, i) : soft_cell(6, 0, 1, 0, 0, i);
    order.push_back(line);
    soft_read_line(6, 8'h07, line);
  end
  axi_wait(6, 40000);

  // Same ID for writes, so their B responses keep the order too
  for (int unsigned i = 0; i < 8; i++) begin
    soft_write_line(6, 8'h07, (i % 2 == 0) ? soft_cell(6, 0, 0, 0, 2 + i, 20 + i) : soft_cell(
                    6, 0, 1, 0, 0, 20 + i));
  end
  axi_wait(6, 40000);
  soft_log_on = 1'b0;

  // Lines whose CAS went ahead of a line posted before them
  foreach (soft_cas_log[i]) begin
    dram_loc_t loc;
    if (soft_cas_log[i].write) continue;
    foreach (order[k]) begin
      loc = soft_loc(6, order[k]);
      if ({loc.bg, loc.ba} == soft_cas_log[i].bank && loc.row == soft_cas_log[i].row
          && loc.col == soft_cas_log[i].col && !position.exists(
              k
          )) begin
        position[k] = i;
        break;
      end
    end
  end
  passed = 0;
  for (int unsigned k = 0; k < order.size(); k++) begin
    test_check(position.exists(k), $sformatf("read %0d of the ID has no CAS at the DFI", k));
    for (int unsigned j = 0; j < k; j++) begin
      if (position.exists(k) && position.exists(j) && position[k] < position[j]) passed++;
    end
  end
  $display("soft_id_order: %0d pairs of reads served out of AXI order", passed);
  if (SoftReorder) test_check(passed > 0, "no row hit went ahead of an older row miss");
  else test_check(passed == 0, "BUILD=min served reads of one port out of arrival order");
  check_counters();
endtask

// ===========================================================================
// soft_back_to_back: CAS commands of one soft rank in consecutive cycles
// ===========================================================================
// Both ports read open rows and alternate bank groups, so tCCD_S allows a
// CAS in every cycle. The pool must drop a candidate whose entry issued in
// the previous cycle, so each line meets exactly one CAS.
task automatic test_soft_back_to_back();
  /*verilator no_inline_task*/
  cfg_t         cfg;
  soft_region_t region;
  dram_loc_t    lines   [$];
  bit           writes  [$];
  int unsigned  pairs;
  int unsigned  run;
  int unsigned  longest;

  cfg = soft_cfg("h3s1");
  start_watchdog(200000);
  bring_up(cfg);
  region = '{selects: 1, banks: 4, rows: 1, cols: 64};
  soft_preload(6, region);
  for (int unsigned bg = 0; bg < 4; bg++) soft_read_line(6, 8'h00, soft_cell(6, 0, bg, 0, 0, 0));
  axi_wait(6, 20000);

  soft_cas_log.delete();
  soft_log_on = 1'b1;
  @(negedge clk);
  fork
    for (int unsigned i = 0; i < 64; i++) begin
      addr_t line;
      line = soft_cell(6, 0, i % 2, 0, 0, i / 2);
      lines.push_back(soft_loc(6, line));
      writes.push_back(1'b0);
      soft_read_line(6, 8'(i % 4), line);
    end
    for (int unsigned i = 0; i < 64; i++) begin
      addr_t line;
      line = soft_cell(7, 0, 2 + i % 2, 0, 0, i / 2);
      lines.push_back(soft_loc(7, line));
      writes.push_back(1'b0);
      soft_read_line(7, 8'(i % 4), line);
    end
  join
  axi_wait_all(40000);
  repeat (8) @(posedge clk);
  soft_log_on = 1'b0;

  pairs       = 0;
  run         = 1;
  longest     = soft_cas_log.size() > 0;
  for (int i = 1; i < soft_cas_log.size(); i++) begin
    test_check(soft_cas_log[i].cycle != soft_cas_log[i-1].cycle, $sformatf(
               "two soft CAS in DFI cycle %0d", soft_cas_log[i].cycle));
    if (soft_cas_log[i].cycle == soft_cas_log[i-1].cycle + 1) begin
      pairs++;
      run++;
    end else begin
      run = 1;
    end
    if (run > longest) longest = run;
  end
  $display("soft_back_to_back: %0d CAS in the cycle after another, longest run %0d cycles", pairs,
           longest);
  test_check(longest >= 8, $sformatf(
             "longest run of soft CAS in consecutive cycles is %0d, 8 expected", longest));
  check_soft_cas_once(lines, writes, "soft_back_to_back");
  check_counters();
endtask

// ===========================================================================
// soft_age_cap: row hits pass an older miss to their bank at most AGE_CAP times
// ===========================================================================
// A read opens row A, a miss to row B of the same bank follows, and then
// many hits to row A. tRAS of the new row holds the miss's PRE while the hits
// arrive, so hits pass the miss until it has aged after AGE_CAP - 4 passes.
// The scheduler then offers the miss's PRE while hits to the same bank are
// still waiting, which level 1 must never issue in one cycle. The device
// model checks every command.
task automatic test_soft_age_cap();
  /*verilator no_inline_task*/
  cfg_t         cfg;
  soft_region_t region;
  int unsigned  passed;
  bit           miss_seen;

  cfg               = soft_cfg("h3s1");
  cfg.sched.age_cap = 8'd12;
  start_watchdog(200000);
  bring_up(cfg);
  region = '{selects: 1, banks: 1, rows: 2, cols: 64};
  soft_preload(6, region);

  for (int unsigned round = 0; round < 4; round++) begin
    int unsigned open_row;
    open_row = round % 2;
    soft_cas_log.delete();
    soft_log_on = 1'b1;
    @(negedge clk);
    soft_read_line(6, 8'h00, soft_cell(6, 0, 0, 0, open_row, 0));
    soft_read_line(6, 8'h01, soft_cell(6, 0, 0, 0, 1 - open_row, 5 + round));
    repeat (4) @(posedge clk);
    for (int unsigned i = 0; i < 32; i++) begin
      soft_read_line(7, 8'(i % 8), soft_cell(7, 0, 0, 0, open_row, 16 + i));
    end
    axi_wait_all(40000);
    soft_log_on = 1'b0;

    passed      = 0;
    miss_seen   = 1'b0;
    foreach (soft_cas_log[i]) begin
      if (soft_cas_log[i].bank != 0) continue;
      if (soft_cas_log[i].row != open_row) miss_seen = 1'b1;
      else if (!miss_seen && soft_cas_log[i].col >= 16) passed++;
    end
    $display("soft_age_cap: round %0d, %0d younger row hits served ahead of the miss, AGE_CAP %0d",
             round, passed, cfg.sched.age_cap);
    test_check(miss_seen, "the row miss was never served");
    test_check(passed <= cfg.sched.age_cap, $sformatf(
               "%0d younger row hits passed the miss, AGE_CAP is %0d", passed, cfg.sched.age_cap));
    if (SoftReorder) test_check(passed > 0, "no row hit passed the older miss");
    else test_check(passed == 0, "BUILD=min let a younger hit pass the miss");
  end
  check_counters();
endtask

// ===========================================================================
// qos_aging: AxQOS orders requests and waiting raises it
// ===========================================================================
// Every read goes to its own row of one bank, so no row hit takes part.
// Port 6 first fills the pool with QoS 0 reads, then port 7 adds QoS 15
// reads. The rank of each read in the DFI order gives its service position.
task automatic qos_round(int unsigned first_row, output real high_mean, output real low_mean);
  int unsigned low_rows [$];
  int unsigned high_rows[$];
  real         low_sum;
  real         high_sum;

  soft_cas_log.delete();
  soft_log_on = 1'b1;
  for (int unsigned i = 0; i < 16; i++) begin
    low_rows.push_back(first_row + i);
    soft_read_line(6, 8'(i), soft_cell(6, 0, 0, 0, first_row + i, 0), 4'd0);
  end
  repeat (24) @(posedge clk);
  for (int unsigned i = 0; i < 8; i++) begin
    high_rows.push_back(first_row + 16 + i);
    soft_read_line(7, 8'(i), soft_cell(7, 0, 0, 0, first_row + 16 + i, 0), 4'd15);
  end
  axi_wait(6, 40000);
  axi_wait(7, 40000);
  soft_log_on = 1'b0;

  low_sum     = 0.0;
  high_sum    = 0.0;
  foreach (soft_cas_log[i]) begin
    if (soft_cas_log[i].row inside {low_rows}) low_sum += real'(i);
    if (soft_cas_log[i].row inside {high_rows}) high_sum += real'(i);
  end
  low_mean  = low_sum / 16.0;
  high_mean = high_sum / 8.0;
endtask

task automatic test_qos_aging();
  /*verilator no_inline_task*/
  cfg_t            cfg;
  real             high_mean    [2];
  real             low_mean     [2];
  longint unsigned posted;
  longint unsigned done;
  int unsigned     reads_before;
  int unsigned     high_left;

  cfg               = soft_cfg("h3s1");
  cfg.sched.qos_age = 8'd255;
  start_watchdog(200000);
  bring_up(cfg);

  // Slow aging: the later QoS 15 reads go ahead
  qos_round(100, high_mean[0], low_mean[0]);
  $display("qos_aging: QOS_AGE 255, mean DFI position of QoS 15 reads %0.1f, of QoS 0 reads %0.1f",
           high_mean[0], low_mean[0]);
  if (SoftReorder) test_check(high_mean[0] < low_mean[0], "QoS 15 reads were not served first");
  else test_check(high_mean[0] > low_mean[0], "BUILD=min did not serve the reads in order");

  // One level per cycle: the older reads reach QoS 15 before the others come
  cfg.sched.qos_age = 8'd1;
  recommit(cfg);
  qos_round(200, high_mean[1], low_mean[1]);
  $display("qos_aging: QOS_AGE 1, mean DFI position of QoS 15 reads %0.1f, of QoS 0 reads %0.1f",
           high_mean[1], low_mean[1]);
  test_check(high_mean[1] > high_mean[0], "aging did not move the QoS 0 reads ahead");

  // No starvation: one QoS 0 read under a stream of QoS 15 reads
  cfg.sched.qos_age = 8'd8;
  recommit(cfg);
  reads_before = g_port[SecondSoftPort].u_axi.reads_done;
  fork
    for (int unsigned i = 0; i < 200; i++) begin
      soft_read_line(7, 8'(i % 16), soft_cell(7, 0, 0, 0, 300 + i, 0), 4'd15);
    end
    begin
      repeat (40) @(posedge clk);
      posted = now_cycle;
      soft_read_line(6, 8'h50, soft_cell(6, 0, 0, 0, 600, 0), 4'd0);
      axi_wait(6, 40000);
      done      = now_cycle;
      high_left = 200 - (g_port[SecondSoftPort].u_axi.reads_done - reads_before);
    end
  join
  $display("qos_aging: QOS_AGE 8, QoS 0 read done after %0d cycles, %0d of 200 QoS 15 reads left",
           done - posted, high_left);
  test_check(high_left > 0, "the QoS 0 read completed only after the QoS 15 stream ended");
  axi_wait_all(40000);
  check_counters();
endtask

// ===========================================================================
// soft_self_refresh: entry on SR_REQ and on SR_IDLE, exit on a read
// ===========================================================================
// Reads wait tXSDLL after the exit and other commands tXS. Hard ports 0 to 5
// carry traffic throughout.
task automatic sr_exit_read(int unsigned port, addr_t line, longint sre, output longint srx);
  longint rd;
  longint other;
  soft_read_line(port, 8'h61, line);
  wait_command(3, CmdSrx, sre, 2000, srx);
  axi_wait(port, 20000);
  test_check(srx >= 0, "no SRX of rank 3 for a read");
  if (srx < 0) return;
  rd    = u_maint.first_after(3, CmdRd, srx - 1);
  other = u_maint.first_after(3, CmdAct, srx - 1);
  test_check(rd >= 0, "no read of rank 3 after the exit");
  $display("soft_self_refresh: SRX in cycle %0d, first ACT %0d and RD %0d cycles later", srx,
           other - srx, rd - srx);
  test_check(rd < 0 || 4 * (rd - srx) + 3 >= active_cfg.timing.xsdll, $sformatf(
             "read %0d cycles after SRX, tXSDLL is %0d nCK", rd - srx, active_cfg.timing.xsdll));
  test_check(other < 0 || 4 * (other - srx) + 3 >= active_cfg.timing.xs, $sformatf(
             "ACT %0d cycles after SRX, tXS is %0d nCK", other - srx, active_cfg.timing.xs));
endtask

task automatic test_soft_self_refresh();
  /*verilator no_inline_task*/
  cfg_t         cfg;
  soft_region_t region;
  longint       sre;
  longint       srx;
  longint       last;
  int unsigned  refs;

  cfg = soft_refresh_cfg("h3s1");
  start_watchdog(200000);
  bring_up(cfg);
  region = '{selects: 1, banks: 2, rows: 2, cols: 8};
  soft_preload(6, region);
  preload_all(1, 8);
  start_background(8'b0011_1111, 1, 8);

  // Register request
  cfg.pwr.sr_req[3] = 1'b1;
  recommit(cfg);
  wait_command(3, CmdSre, longint'(commit_lo), 4000, sre);
  if (!SelfRefresh) begin
    test_check(sre < 0, "self-refresh entry in a build without self-refresh");
    soft_read_line(6, 8'h60, soft_cell(6, 0, 0, 0, 1, 2));
    axi_wait(6, 20000);
    stop_background();
    check_counters();
    return;
  end
  test_check(sre >= 0, "no SRE of rank 3 after SR_REQ was set");
  refs = u_maint.commands(3, CmdRef);
  repeat (2000) @(posedge clk);
  test_check(u_phy.g_rank[3].u_dram.in_self_refresh(), "rank 3 left self-refresh with SR_REQ set");
  test_check(u_maint.commands(3, CmdRef) == refs, "REF on the DFI for rank 3 in self-refresh");

  // A read wakes the rank, and it enters again with a REF in between
  sr_exit_read(6, soft_cell(6, 0, 0, 0, 1, 2), sre, srx);
  wait_command(3, CmdSre, srx, 8000, sre);
  test_check(sre > srx, "no SRE of rank 3 after the read with SR_REQ still set");
  test_check(u_maint.first_after(3, CmdRef, srx) >= 0 && u_maint.first_after(3, CmdRef, srx) < sre,
             "no REF of rank 3 between its self-refresh exit and the next entry");

  // SR_IDLE: entry only after the rank has been idle that long
  cfg.pwr.sr_req[3] = 1'b0;
  recommit(cfg);
  wait_command(3, CmdSrx, sre, 200, srx);
  test_check(srx >= 0, "no SRX of rank 3 after SR_REQ was cleared");
  cfg.pwr.sr_en[3] = 1'b1;
  cfg.pwr.sr_idle  = 20'd400;
  recommit(cfg);
  soft_write_line(7, 8'h62, soft_cell(7, 0, 1, 0, 0, 4));
  axi_wait(7, 20000);
  last = u_maint.last_normal_of(3);
  wait_command(3, CmdSre, last, 8000, sre);
  test_check(sre > last, "no SRE of rank 3 on SR_IDLE");
  $display("soft_self_refresh: SRE %0d cycles after the last command of rank 3, SR_IDLE %0d",
           sre - last, cfg.pwr.sr_idle);
  test_check(sre - last >= longint'(cfg.pwr.sr_idle), $sformatf(
             "SRE %0d cycles after the last command, SR_IDLE is %0d", sre - last, cfg.pwr.sr_idle));
  sr_exit_read(7, soft_cell(7, 0, 1, 0, 0, 4), sre, srx);

  // Idle again: entry again, then SR_EN cleared lets the rank out for good
  wait_command(3, CmdSre, srx, 8000, sre);
  test_check(sre > srx, "no second SRE of rank 3 on SR_IDLE");
  cfg.pwr.sr_en[3] = 1'b0;
  recommit(cfg);
  wait_command(3, CmdSrx, sre, 200, srx);
  test_check(srx > sre, "no SRX of rank 3 after SR_EN was cleared");
  repeat (2000) @(posedge clk);
  test_check(u_maint.first_after(3, CmdSre, srx) < 0, "SRE of rank 3 with SR_EN and SR_REQ clear");
  stop_background();
  check_max_latency();
  check_counters();
endtask

// ===========================================================================
// sr_ref_busy: PHY master self-refresh in every update slot, rank 3 busy
// ===========================================================================
// Every rank must take a REF between each self-refresh exit of an update
// slot and its entry in the next slot. The device model flags an SRE without
// one, and the test names the rank and cycles as well.
localparam int unsigned SrBusySlots = 4;
localparam int unsigned SrBusyPending = 16;

function automatic void check_ref_between_sr(int unsigned rank);
  longint srx;
  longint sre;
  longint ref_at;
  srx = u_maint.first_after(rank, CmdSrx, -1);
  while (srx >= 0) begin
    sre = u_maint.first_after(rank, CmdSre, srx);
    if (sre < 0) break;
    ref_at = u_maint.first_after(rank, CmdRef, srx);
    test_check(ref_at >= 0 && ref_at < sre, $sformatf(
               "rank %0d: SRX in cycle %0d and SRE in cycle %0d with no REF between", rank, srx, sre
               ));
    srx = u_maint.first_after(rank, CmdSrx, sre);
  end
endfunction

task automatic test_sr_ref_busy();
  /*verilator no_inline_task*/
  cfg_t         cfg;
  soft_region_t region;
  int unsigned  frame;
  longint       rise;

  cfg                  = make_cfg("h3s1");
  cfg.refresh.ref_en   = 1'b1;
  cfg.refresh.upd_slot = 10'd300;
  frame                = 8 * frame_window(cfg);
  start_watchdog(40 * frame);
  check_frame_condition(cfg);
  bring_up(cfg);
  if (!SelfRefresh) begin
    test_fail("sr_ref_busy needs self-refresh, which this build does not have");
    return;
  end

  // Rank 3 busy from the start
  region = '{selects: 1, banks: 8, rows: 4, cols: 16};
  start_soft(region, 50, 1'b0, SrBusyPending);

  // A self-refresh PHY master request raised between two update slots
  for (int unsigned slot = 0; slot < SrBusySlots; slot++) begin
    repeat ($urandom_range(frame / 4, frame / 2)) @(posedge clk);
    phy_request(1'b1, 4'hF, 1'b1, 4, rise);
    test_check(rise >= 0, $sformatf("self-refresh PHY master %0d not acknowledged", slot));

    // The exits follow once the request has dropped, within the slot
    repeat (update_slot_len(cfg)) @(posedge clk);
    for (int r = 0; r < NumRanks; r++) begin
      int unsigned entries;
      int unsigned exits;
      entries = u_maint.commands(r, CmdSre);
      exits   = u_maint.commands(r, CmdSrx);
      test_check(
          entries == slot + 1 && exits == slot + 1, $sformatf(
          "rank %0d: %0d SRE and %0d SRX after %0d PHY master requests", r, entries, exits, slot + 1
          ));
    end
  end
  stop_soft();
  axi_wait_all(200000);

  $display("sr_ref_busy: %0d soft line accesses, %0d bytes of read data checked",
           soft_lines_done(), u_sb.model.bytes_checked);
  test_check(u_sb.model.bytes_checked > 0, "no read data was checked");
  for (int r = 0; r < NumRanks; r++) check_ref_between_sr(r);
  check_max_latency();
  check_counters();
endtask

// ===========================================================================
// sr_ref_race and sr_phymstr_wait: self-refresh PHY master against an SRX
// ===========================================================================
localparam int unsigned SrRaceUpdSlot = 390;
localparam int unsigned SrRaceLead = 24;
localparam int SrRaceFirst = -3;
localparam int SrRaceLast = 4;
localparam int unsigned SrWaitFrames = 4;
localparam int unsigned SrWaitLead = 300;

longint sr_upd_starts[$];

always @(posedge clk) begin
  if (upd_slot_start) sr_upd_starts.push_back(longint'(now_cycle));
end

// First cycle of the next update slot, as the watcher above records it
task automatic next_update_start(output longint start);
  @(posedge clk);
  while (!upd_slot_start) @(posedge clk);
  @(negedge clk);
  start = sr_upd_starts[$];
endtask

function automatic longint cycle_distance(longint a, longint b);
  return (a < b) ? b - a : a - b;
endfunction

function automatic longint nearest_update_start(longint at);
  longint best;
  best = -1;
  foreach (sr_upd_starts[i]) begin
    if (best < 0 || cycle_distance(sr_upd_starts[i], at) < cycle_distance(best, at)) begin
      best = sr_upd_starts[i];
    end
  end
  return best;
endfunction

function automatic int master_grants_after(longint after, output longint first);
  int count;
  count = 0;
  first = -1;
  foreach (u_maint.grants[i]) begin
    if (u_maint.grants[i].kind == 2 && longint'(u_maint.grants[i].rise) > after) begin
      if (first < 0) first = longint'(u_maint.grants[i].rise);
      count++;
    end
  end
  return count;
endfunction

// Rank 3 in its own self-refresh, and a soft read that wakes it so that its
// SRX is decided within a few cycles of the start of an update slot in which
// a PHY master asks for self-refresh. The slot's SRE must come after a REF.
task automatic test_sr_ref_race();
  /*verilator no_inline_task*/
  cfg_t         cfg;
  soft_region_t region;
  longint       sre;
  longint       srx;
  longint       posted;
  longint       latency;
  longint       start;
  longint       target;
  int unsigned  frame;
  int unsigned  hits;

  cfg                  = soft_refresh_cfg("h3s1");
  cfg.refresh.upd_slot = 10'(SrRaceUpdSlot);
  frame                = 8 * frame_window(cfg);
  start_watchdog(40 * frame);
  bring_up(cfg);
  if (!SelfRefresh) begin
    test_fail("sr_ref_race needs self-refresh, which this build does not have");
    return;
  end
  region = '{selects: 1, banks: 2, rows: 2, cols: 8};
  soft_preload(6, region);
  cfg.pwr.sr_req[3] = 1'b1;
  recommit(cfg);
  wait_command(3, CmdSre, longint'(commit_lo), 8000, sre);
  test_check(sre >= 0, "no SRE of rank 3 after SR_REQ was set");

  // Read post to SRX decision, away from every window start
  next_update_start(start);
  wait_until(start + frame - 200);
  @(negedge clk);
  posted = longint'(now_cycle);
  soft_read_line(6, 8'h60, soft_cell(6, 0, 0, 0, 1, 2));
  wait_command(3, CmdSrx, posted, 4000, srx);
  test_check(srx >= 0, "no SRX of rank 3 for a read");
  latency = srx - longint'(CmdDelay) - posted;
  axi_wait(6, 20000);

  hits = 0;
  for (int step = SrRaceFirst; step <= SrRaceLast; step++) begin
    longint      offset;
    longint      next_sre;
    longint      ref_at;
    int unsigned waited;

    waited = 0;
    while (!u_phy.g_rank[3].u_dram.in_self_refresh() && waited < 4 * frame) begin
      @(posedge clk);
      waited++;
    end
    test_check(u_phy.g_rank[3].u_dram.in_self_refresh(), "rank 3 did not return to self-refresh");
    next_update_start(start);
    target = start + frame;
    fork
      begin
        wait_until(target - SrRaceLead);
        u_phy.request_phy_master(4'hF, 1'b1, 2'd0, 16);
      end
      begin
        wait_until(target - 1 + step - latency);
        @(negedge clk);
        posted = longint'(now_cycle);
        soft_read_line(6, 8'(8'h61 + step - SrRaceFirst), soft_cell(6, 0, 0, 0, 1, 2));
        wait_command(3, CmdSrx, posted, 4000, srx);
        axi_wait(6, 20000);
      end
    join
    offset = srx - longint'(CmdDelay) - nearest_update_start(srx);
    if (offset >= -1 && offset <= 1) hits++;
    next_sre = u_maint.first_after(3, CmdSre, srx);
    ref_at   = u_maint.first_after(3, CmdRef, srx);
    $display(
        "sr_ref_race: step %0d, SRX of rank 3 decided at slot start %0d, next SRE %0d, REF %0d",
        step, offset, next_sre, ref_at);
  end
  test_check(hits > 0, "no SRX was decided within a cycle of an update slot start");
  repeat (2 * frame) @(posedge clk);

  for (int r = 0; r < NumRanks; r++) check_ref_between_sr(r);
  check_counters();
endtask

// The PHY master request stays up while every frame a soft read wakes rank 3
// some 300 cycles before the update slot. The request must be acknowledged
// by the end of the second update slot after the first one that held it. On
// map s2, rank 2 stays in its own self-refresh and must leave it while the
// request waits.
task automatic test_sr_phymstr_wait(string map);
  /*verilator no_inline_task*/
  cfg_t         cfg;
  soft_region_t region;
  longint       sre;
  longint       srx;
  longint       posted;
  longint       start;
  longint       first;
  longint       limit;
  longint       rank2_srx;
  int unsigned  frame;
  int unsigned  select;
  int           grants;

  cfg                  = soft_refresh_cfg(map);
  cfg.refresh.upd_slot = 10'(SrRaceUpdSlot);
  frame                = 8 * frame_window(cfg);
  start_watchdog(40 * frame);
  bring_up(cfg);
  if (!SelfRefresh) begin
    test_fail($sformatf("%s needs self-refresh, which this build does not have", test_name));
    return;
  end
  select = (map == "s2") ? 1 : 0;
  region = '{selects: select + 1, banks: 2, rows: 2, cols: 8};
  soft_preload(6, region);
  cfg.pwr.sr_req[3] = 1'b1;
  if (map == "s2") cfg.pwr.sr_req[2] = 1'b1;
  recommit(cfg);
  wait_command(3, CmdSre, longint'(commit_lo), 8000, sre);
  test_check(sre >= 0, "no SRE of rank 3 after SR_REQ was set");
  if (map == "s2") begin
    wait_command(2, CmdSre, longint'(commit_lo), 8000, sre);
    test_check(sre >= 0, "no SRE of rank 2 after SR_REQ was set");
  end

  next_update_start(start);
  start += frame;
  fork
    begin
      wait_until(start - 100);
      u_phy.request_phy_master(4'hF, 1'b1, 2'd0, 16);
    end
  join_none

  for (int unsigned k = 0; k < SrWaitFrames; k++) begin
    wait_until(start + k * frame - SrWaitLead);
    @(negedge clk);
    posted = longint'(now_cycle);
    soft_read_line(6, 8'(8'h70 + k), soft_cell(6, select, 0, 0, 1, 2));
    wait_command(3, CmdSrx, posted, 4000, srx);
    $display("%s: frame %0d, read in cycle %0d, SRX of rank 3 in cycle %0d", test_name, k, posted,
             srx);
    axi_wait(6, 20000);
  end
  wait_until(start + SrWaitFrames * frame + update_slot_len(cfg));

  // Held at the first slot, taken by the end of the second slot after it
  grants = master_grants_after(start - 100, first);
  limit  = start + 2 * frame + update_slot_len(cfg);
  $display("%s: first slot %0d, %0d acknowledges, the first in cycle %0d, limit %0d", test_name,
           start, grants, first, limit);
  test_check(first < 0 || first >= start + frame,
             "the request was not held back at the first slot, so the case was not reached");
  test_check(
      first >= 0 && first <= limit,
      "self-refresh PHY master not acknowledged by the second slot after the one that held it");
  test_check(grants == 1, $sformatf("%0d PHY master acknowledges for one request", grants));
  if (map == "s2") begin
    rank2_srx = u_maint.first_after(2, CmdSrx, start);
    $display("%s: SRX of rank 2 in cycle %0d", test_name, rank2_srx);
    test_check(rank2_srx >= 0 && (first < 0 || rank2_srx < first),
               "rank 2 stayed in its own self-refresh while the request waited");
  end

  for (int r = 0; r < NumRanks; r++) check_ref_between_sr(r);
  check_counters();
endtask

// ===========================================================================
// target1_soft_sat: hard bounds with both soft ports saturating rank 3
// ===========================================================================
// Refresh, power-down of every rank and, in the full build, scrubbing are on.
// Soft writes are narrow in part, so soft RMW entries are busy as well.
function automatic cfg_t saturation_cfg();
  cfg_t cfg;
  cfg                     = soft_refresh_cfg("h3s1");
  cfg.pwr.pd_en           = 4'b1111;
  cfg.pwr.pd_idle         = 16'd32;
  cfg.refresh.scrub_en    = ScrubEnable;
  cfg.refresh.scrub_count = ScrubEnable ? 4'd1 : 4'd0;
  set_pd_budget(cfg);
  return cfg;
endfunction

task automatic test_target1_soft_sat();
  /*verilator no_inline_task*/
  cfg_t         cfg;
  soft_region_t region;
  int unsigned  lines;

  cfg = saturation_cfg();
  start_watchdog(400000);
  check_frame_condition(cfg);
  test_check(expected_commit(cfg) == CommitOk, "the model refuses the configuration");
  bring_up(cfg);
  region = '{selects: 1, banks: 8, rows: 4, cols: 16};
  soft_preload(FirstSoftPort, region);
  preload_all(2, 9);

  random_knobs(10);
  start_soft(region, 40);
  repeat (500) @(posedge clk);
  lines = soft_lines_done();
  start_background(H3s1HardPorts, 2, 8);
  repeat (8000) @(posedge clk);

  // Narrow soft writes hold the shared RMW entries while hard partial
  // writes go on
  stop_soft();
  start_soft(region, 80, 1'b1);
  repeat (4000) @(posedge clk);
  stop_background();
  stop_soft();
  lines = soft_lines_done() - lines;
  $display("target 1: %0d soft line accesses during the hard traffic, hard ports checked below",
           lines);
  test_check(lines > 1000, $sformatf("soft ports completed only %0d line accesses", lines));
  check_max_latency();
  check_counters();
endtask

// ===========================================================================
// target3_idle: CKE-low residency and idle register loads
// ===========================================================================
// Soft ports post a short batch at the start of every 1000 cycles and are
// idle for the rest. Refresh runs and the hard ports stay idle. The soft
// rank has the power settings the specification gives for this target. A
// soft rank that is not busy pulls in up to eight refreshes, also after a
// self-refresh period, so the pattern runs for ten periods before the
// measurement, until the rank takes one refresh per frame.
function automatic string load_name(int unsigned k);
  string port_names[PortLoads] = '{"skid_load", "asm_load", "fetch_load", "held_load", "r_load"};
  string core_names[11] = '{
      "u_dp.u_wr.line_load",
      "u_dp.u_rd.s1_load",
      "u_dp.u_rd.fill_load",
      "u_dp.u_rmw.store_load",
      "u_dp.u_rmw.fetch_load",
      "u_dfi.u_wr.line_load",
      "u_dfi.u_wr.data_load",
      "u_dfi.u_rd.in_load",
      "u_dfi.u_rd.asm_load",
      "u_dfi.u_rd.line_load",
      "u_dp.g_scrub.u_scrub.line_load"
  };
  if (k < CoreLoadBase) return $sformatf("port %0d %s", k / PortLoads, port_names[k%PortLoads]);
  return core_names[k-CoreLoadBase];
endfunction

task automatic test_target3_idle();
  /*verilator no_inline_task*/
  cfg_t            cfg;
  soft_region_t    region;
  real             residency;
  real             load_share;
  longint unsigned busy_cycles;
  longint unsigned total_cycles;
  int unsigned     refs;

  cfg = soft_refresh_cfg("h3s1");
  target_sched(cfg);
  cfg.pwr.pd_en   = 4'b1000;
  cfg.pwr.pd_idle = 16'd0;
  cfg.pwr.sr_en   = SelfRefresh ? 4'b1000 : 4'b0000;
  cfg.pwr.sr_idle = 20'd4096;
  start_watchdog(200000);
  bring_up(cfg);
  region = '{selects: 1, banks: 4, rows: 2, cols: 16};
  soft_preload(6, region);

  busy_cycles  = 0;
  total_cycles = 0;
  for (int unsigned period = 0; period < 40; period++) begin
    longint unsigned from;
    if (period == 10) begin
      refs = u_maint.commands(3, CmdRef);
      u_pwr.start();
      busy_cycles  = 0;
      total_cycles = 0;
    end
    from = now_cycle;
    for (int unsigned i = 0; i < 2; i++) begin
      soft_random_burst(6, $urandom_range(1), region);
      soft_random_burst(7, $urandom_range(1), region);
    end
    axi_wait(6, 20000);
    axi_wait(7, 20000);
    busy_cycles += now_cycle - from;
    while (now_cycle < from + 1000) @(posedge clk);
    total_cycles += now_cycle - from;
  end
  u_pwr.stop();
  refs       = u_maint.commands(3, CmdRef) - refs;

  residency  = u_pwr.residency(3);
  load_share = u_pwr.idle_load_share();
  $display("target 3: soft ports busy in %0.1f %% of %0d cycles, %0d REF of rank 3",
           100.0 * real'(busy_cycles) / real'(total_cycles), total_cycles, refs);
  $display("target 3: CKE-low residency of rank 3 %0.1f %%, target at least 85 %%",
           100.0 * residency);
  $display("target 3: %0d loads in %0d idle cycles (%0.1f %%), target at most 10 %%",
           u_pwr.idle_loads, u_pwr.idle_cycles, 100.0 * load_share);
  $display("target 3: %0d named load signals", NumLoadNames);
  $display("target 3: %0d loads in all %0d cycles", u_pwr.loads_total, u_pwr.cycles_total);
  for (int unsigned k = 0; k < NumLoadNames; k++) begin
    if (u_pwr.idle_load_hits[k] != 0) begin
      $display("target 3: %0d idle-cycle loads of %s", u_pwr.idle_load_hits[k], load_name(k));
    end
  end
  test_check(real'(busy_cycles) <= 0.1 * real'(total_cycles), $sformatf(
             "soft ports were busy in %0d of %0d cycles, more than 10 %%", busy_cycles, total_cycles
             ));
  test_check(residency >= 0.85, $sformatf("CKE-low residency %0.3f below 0.85", residency));
  test_check(u_pwr.idle_cycles > 0, "no idle cycle in the measurement");
  test_check(u_pwr.loads_total > 0, "no load signal was seen high, so the count shows nothing");
  test_check(load_share <= 0.10, $sformatf("idle-cycle load share %0.3f above 0.10", load_share));
  check_counters();
endtask

// ===========================================================================
// target4_stream: sequential soft streams with 30 % writes
// ===========================================================================
// Each port streams 8-line INCR bursts through its own part of rank 3, and
// each burst of each stream is a write with probability 0.3, drawn for the
// two streams apart so that their writes do not line up. Refresh runs and
// the hard ports are idle. The peak is one rank-3 data burst per cycle.
localparam int unsigned StreamBursts = 300;
localparam int unsigned StreamOutstanding = 16;
localparam int unsigned StreamWritePct = 30;
localparam int unsigned StreamSkip = 300;
localparam int unsigned StreamWindow = 3000;

// The second stream starts two bank groups away from the first
localparam longint unsigned StreamSecond = (64'd1 << 20) + 256;

task automatic soft_stream(int unsigned port, longint unsigned first_line, bit writes[$]);
  soft_threads++;
  foreach (writes[i]) begin
    addr_t addr;
    while (port_pending(port) >= StreamOutstanding) @(posedge clk);
    addr = port_line(port, first_line + 8 * i);
    if (writes[i]) soft_write(port, 8'(i % 4), addr, 8'd15, 3'd5, BurstIncr, 1'b0, 4'd0);
    else soft_read(port, 8'(i % 4), addr, 8'd15, 3'd5, BurstIncr, 4'd0);
  end
  axi_wait(port, 400000);
  soft_threads--;
endtask

task automatic test_target4_stream();
  /*verilator no_inline_task*/
  cfg_t            cfg;
  bit              writes     [2] [$];
  int unsigned     write_count[2];
  longint unsigned from;
  longint unsigned upto;
  longint unsigned first_end;
  int unsigned     running;
  int unsigned     bursts;
  int unsigned     checked;
  real             util;

  cfg = soft_refresh_cfg("h3s1");
  target_sched(cfg);
  start_watchdog(300000);
  bring_up(cfg);

  // Write placement of both streams
  for (int s = 0; s < 2; s++) begin
    write_count[s] = 0;
    for (int unsigned i = 0; i < StreamBursts; i++) begin
      writes[s].push_back($urandom_range(99) < StreamWritePct);
      write_count[s] += writes[s][i];
    end
    $display("target 4: stream of port %0d has %0d writes in %0d bursts", 6 + s, write_count[s],
             StreamBursts);
  end

  // Lines of both streams written first, so every read is checked
  for (int unsigned i = 0; i < 8 * StreamBursts; i += 16) begin
    soft_write(6, 8'hF1, port_line(6, i), 8'd31, 3'd5, BurstIncr, 1'b0, 4'd0);
    soft_write(7, 8'hF1, port_line(7, StreamSecond + i), 8'd31, 3'd5, BurstIncr, 1'b0, 4'd0);
  end
  axi_wait_all(200000);
  checked = u_sb.model.bytes_checked;

  // Both streams, measured after the first cycles
  u_bound.cas_log.delete();
  u_bound.log_cas = 1'b1;
  from            = u_bound.cycle + StreamSkip;
  upto            = from + StreamWindow;
  fork
    soft_stream(6, 0, writes[0]);
    soft_stream(7, StreamSecond, writes[1]);
  join_none
  #0;
  running = soft_threads;
  wait (soft_threads < running);
  first_end = u_bound.cycle;
  wait (soft_threads == 0);
  u_bound.log_cas = 1'b0;

  bursts          = 0;
  foreach (u_bound.cas_log[i]) begin
    if (u_bound.cas_log[i].rank == 3 && u_bound.cas_log[i].cycle >= from
        && u_bound.cas_log[i].cycle < upto)
      bursts++;
  end
  util = real'(bursts) / real'(StreamWindow);
  $display("target 4: rank 3 data bursts %0d in %0d cycles, %0.1f %% of peak", bursts,
           StreamWindow, 100.0 * util);
  $display("target 4: target at least 70 %% of peak");

  test_check(first_end > upto + CmdDelay, $sformatf(
             "a stream ended in cycle %0d, before the window's end in cycle %0d", first_end, upto));
  test_check(u_sb.model.bytes_checked > checked, "no read data of the streams was checked");
  test_check(util >= 0.70, $sformatf("soft stream utilization %0.3f below 0.70", util));
  check_counters();
endtask

// ===========================================================================
// ecc_double_soft_sat: a hard read error under soft saturation
// ===========================================================================
// The error is armed when the hard read is the next read the PHY returns, so
// no soft read takes it.
task automatic test_ecc_double_soft_sat();
  /*verilator no_inline_task*/
  cfg_t                cfg;
  soft_region_t        region;
  addr_t               line;
  dram_loc_t           loc;
  logic         [31:0] value;
  int unsigned         lines_before;

  cfg = soft_refresh_cfg("h3s1");
  start_watchdog(300000);
  bring_up(cfg);
  reg_write(RegIrqEnable, 32'h3F);
  region = '{selects: 1, banks: 8, rows: 4, cols: 16};
  soft_preload(6, region);
  preload_all(1, 8);
  line = port_cell(0, 3, 2, 0);
  loc  = hard_decode(cfg.port[0], line);

  start_soft(region, 30);
  start_background(8'b0011_1100, 1, 8);
  repeat (1000) @(posedge clk);

  u_sb.model.expect_line_error(0, line_of(line), 1'b0, RespSlvErr);
  read_line(0, 8'h70, line);
  fork
    begin
      @(negedge clk iff (u_phy.read_queue.size() > 0 && u_phy.read_queue[0].rank == 0));
      u_phy.inject_read_error(2, 4);
    end
    axi_wait(0, 20000);
  join
  lines_before = soft_lines_done();
  repeat (2000) @(posedge clk);
  test_check(soft_lines_done() > lines_before + 200, $sformatf(
             "soft traffic slowed to %0d line accesses in 2000 cycles after the error",
             soft_lines_done() - lines_before
             ));
  stop_background();
  stop_soft();

  reg_read(RegUeCount, value);
  test_check(value == 1, $sformatf("UE_COUNT %0d, expected 1", value));
  check_ue_log(loc, 4);
  reg_read(RegIrqStatus, value);
  test_check(value[IrqEccUe], "IRQ_STATUS.ECC_UE not set");
  test_check(irq, "irq_o low with ECC_UE enabled");
  test_check(u_phy.injection_log.size() == 1 && u_phy.injection_log[0].rank == 0,
             "the error did not meet the hard read");
  check_max_latency();
  check_counters();
endtask
