// =============================================================================
// vd_ref_pkg.sv : reference model, memory image, ordering and bound
// =============================================================================

package vd_ref_pkg;

  import vd_pkg::*;
  import vd_axi_pkg::*;
  import vd_reg_pkg::*;

  localparam int unsigned BusBytes = AxiStrbWidth;
  localparam longint unsigned Never = 64'hFFFF_FFFF_FFFF_FFFF;
  localparam int unsigned NumIds = 2 ** AxiIdWidth;

  // ===========================================================================
  // AXI burst geometry
  // ===========================================================================

  function automatic int unsigned burst_beats(logic [7:0] len);
    return int'(len) + 1;
  endfunction

  // Address of beat n by the AXI rules, with beat 0 at the unaligned start
  function automatic addr_t beat_address(addr_t start, logic [7:0] len, logic [2:0] size,
                                         burst_e burst, int unsigned n);
    longint unsigned bytes;
    longint unsigned aligned;
    longint unsigned total;
    longint unsigned boundary;
    longint unsigned addr;

    bytes   = 64'd1 << size;
    aligned = (longint'(start) >> size) << size;
    if (burst == BurstFixed || n == 0) return start;

    addr = aligned + longint'(n) * bytes;
    if (burst == BurstWrap) begin
      total    = bytes * burst_beats(len);
      boundary = (longint'(start) / total) * total;
      if (addr >= boundary + total) addr -= total;
    end
    return addr_t'(addr);
  endfunction

  // Active byte lanes of beat n
  function automatic void beat_lanes(addr_t start, logic [7:0] len, logic [2:0] size, burst_e burst,
                                     int unsigned n, output int unsigned low,
                                     output int unsigned high);
    longint unsigned bytes;
    longint unsigned aligned;
    longint unsigned addr;
    longint unsigned bus_base;

    bytes   = 64'd1 << size;
    aligned = (longint'(start) >> size) << size;
    if (burst == BurstFixed || n == 0) begin
      bus_base = longint'(start) & ~longint'(BusBytes - 1);
      low      = int'(longint'(start) - bus_base);
      high     = int'(aligned + bytes - 1 - bus_base);
    end else begin
      addr = beat_address(start, len, size, burst, n);
      low  = int'(addr % BusBytes);
      high = low + int'(bytes) - 1;
    end
  endfunction

  // Byte address carried by lane k of beat n
  function automatic addr_t lane_address(addr_t start, logic [7:0] len, logic [2:0] size,
                                         burst_e burst, int unsigned n, int unsigned k);
    addr_t addr;
    addr = beat_address(start, len, size, burst, n);
    return (addr & ~addr_t'(BusBytes - 1)) + addr_t'(k);
  endfunction

  function automatic line_addr_t line_of(addr_t addr);
    return addr[AddrWidth-1:LineOffset];
  endfunction

  // Byte of the line that lane k of beat n lands on
  function automatic int unsigned line_byte(addr_t start, logic [7:0] len, logic [2:0] size,
                                            burst_e burst, int unsigned n, int unsigned k);
    return int'(lane_address(start, len, size, burst, n, k) % LineBytes);
  endfunction

  // ===========================================================================
  // Address map
  // ===========================================================================

  typedef struct packed {
    logic  valid;
    rank_t rank;
    bg_t   bg;
    ba_t   ba;
    row_t  row;
    lcol_t col;
  } dram_loc_t;

  // The base acts as if rounded down to the window size
  function automatic addr_t window_base(port_cfg_t pc);
    longint unsigned base;
    base = longint'({pc.base, 20'h0_0000});
    return addr_t'((base >> pc.size_log2) << pc.size_log2);
  endfunction

  function automatic bit in_window(port_cfg_t pc, addr_t addr);
    return (longint'(addr) >> pc.size_log2) == (longint'(window_base(pc)) >> pc.size_log2);
  endfunction

  function automatic longint unsigned line_offset(port_cfg_t pc, addr_t addr);
    return (longint'(addr) & ((64'd1 << pc.size_log2) - 1)) >> LineOffset;
  endfunction

  // Hard window: bank index lowest, through the private bank table
  function automatic dram_loc_t hard_decode(port_cfg_t pc, addr_t addr);
    dram_loc_t             loc;
    longint unsigned       line;
    int unsigned           n;
    logic            [3:0] bank;

    n         = (pc.banks_log2 > 4) ? 4 : pc.banks_log2;
    line      = line_offset(pc, addr);
    bank      = pc.bank_tbl[line&((64'd1<<n)-1)];
    loc.valid = in_window(pc, addr) && ((line >> (n + LineColWidth)) < (64'd1 << RowWidth));
    loc.rank  = pc.rank;
    loc.bg    = bank[3:2];
    loc.ba    = bank[1:0];
    loc.col   = lcol_t'(line >> n);
    loc.row   = row_t'(line >> (n + LineColWidth));
    return loc;
  endfunction

  // Soft window: each field from its bit position in the line offset
  function automatic dram_loc_t soft_decode(cfg_t cfg, port_cfg_t pc, addr_t addr);
    dram_loc_t       loc;
    longint unsigned line;
    int unsigned     select;

    line      = line_offset(pc, addr);
    select    = int'((line >> cfg.soft_map.rank_pos) & ((64'd1 << cfg.soft_map.rank_bits) - 1));
    loc.rank  = cfg.soft_map.rank_tbl[select%NumRanks];
    loc.valid = in_window(pc, addr) && !cfg.rank_hard[loc.rank];
    loc.bg    = bg_t'(line >> cfg.soft_map.bg_pos);
    loc.ba    = ba_t'(line >> cfg.soft_map.ba_pos);
    loc.col   = lcol_t'(line >> cfg.soft_map.col_pos);
    loc.row   = row_t'(line >> cfg.soft_map.row_pos);
    return loc;
  endfunction

  // Response of one line access before it reaches the DRAM
  function automatic resp_e line_map_resp(cfg_t cfg, int unsigned port, line_addr_t line);
    port_cfg_t       pc;
    dram_loc_t       loc;
    longint unsigned offset;
    int unsigned     select;

    pc = cfg.port[port];
    if (!pc.enable || !in_window(pc, {line, 6'h00})) return RespDecErr;
    if (pc.hard) begin
      loc = hard_decode(pc, {line, 6'h00});
      return (loc.valid && cfg.rank_hard[pc.rank]) ? RespOkay : RespDecErr;
    end
    offset = line_offset(pc, {line, 6'h00});
    select = int'((offset >> cfg.soft_map.rank_pos) & ((64'd1 << cfg.soft_map.rank_bits) - 1));
    return cfg.rank_hard[cfg.soft_map.rank_tbl[select%NumRanks]] ? RespDecErr : RespOkay;
  endfunction

  // Entries 0 to 2^BANKS_LOG2 - 1 of a hard port's table, all 16 above 4
  function automatic int unsigned used_entries(port_cfg_t pc);
    return (pc.banks_log2 > 4) ? NumBanks : (1 << pc.banks_log2);
  endfunction

  // Hard port that owns {rank, bank}, or -1
  function automatic int bank_owner(cfg_t cfg, rank_t rank, logic [3:0] bank);
    for (int p = 0; p < NumPorts; p++) begin
      if (cfg.port[p].enable && cfg.port[p].hard && cfg.port[p].rank == rank) begin
        for (int s = 0; s < used_entries(cfg.port[p]); s++) begin
          if (cfg.port[p].bank_tbl[s] == bank) return p;
        end
      end
    end
    return -1;
  endfunction

  // Enabled hard ports on a rank
  function automatic int unsigned rank_requestors(cfg_t cfg, int unsigned rank);
    /*verilator no_inline_task*/
    int unsigned count;
    count = 0;
    for (int p = 0; p < NumPorts; p++) begin
      if (cfg.port[p].enable && cfg.port[p].hard && cfg.port[p].rank == rank) count++;
    end
    return count;
  endfunction

  function automatic int unsigned severity(resp_e r);
    case (r)
      RespDecErr: return 3;
      RespSlvErr: return 2;
      RespExOkay: return 1;
      default:    return 0;
    endcase
  endfunction

  function automatic resp_e worse(resp_e a, resp_e b);
    return severity(a) >= severity(b) ? a : b;
  endfunction

  // ===========================================================================
  // ECC code
  // ===========================================================================

  // Columns h(j) of the (72,64) Hsiao code: the bytes of weight 3 in
  // ascending order, then the rotations of 0x1F
  function automatic logic [7:0] ecc_column(int unsigned j);
    int unsigned n;
    n = 0;
    for (int v = 0; v < 256; v++) begin
      if ($countones(8'(v)) == 3) begin
        if (n == j) return 8'(v);
        n++;
      end
    end
    return 8'((9'h1F << (j - 56)) | (9'h1F >> (8 - (j - 56))));
  endfunction

  function automatic logic [EccWidth-1:0] ecc_encode(logic [DataWidth-1:0] data);
    logic [EccWidth-1:0] check;
    check = '0;
    for (int j = 0; j < DataWidth; j++) if (data[j]) check ^= ecc_column(j);
    return check;
  endfunction

  // Syndrome that a set of flipped bits of one 72-bit beat leaves
  function automatic logic [EccWidth-1:0] ecc_syndrome(logic [BeatWidth-1:0] flips);
    return flips[BeatWidth-1:DataWidth] ^ ecc_encode(flips[DataWidth-1:0]);
  endfunction

  // Port whose window holds an address, or -1
  function automatic int window_owner(cfg_t cfg, addr_t addr);
    for (int p = 0; p < NumPorts; p++) begin
      if (cfg.port[p].enable && in_window(cfg.port[p], addr)) return p;
    end
    return -1;
  endfunction

  // ===========================================================================
  // Memory image
  // ===========================================================================

  // Every write is kept per line as a record with the time its AW was
  // accepted, the time its data was complete and the time its response was
  // seen. A write whose response came before a read's AR hides every write of
  // an earlier AW of its own port, and every write of another port that was
  // answered before its AW, because two soft ports meet on a line in the
  // order their lines reach the pool. A read may return, per byte, the latest
  // such write or any write still in flight while it ran.
  class vd_mem_image;

    typedef struct {
      int unsigned          id;
      int                   port;   // -1 for a value a read has settled
      logic [LineWidth-1:0] data;
      logic [LineBytes-1:0] strb;
      longint unsigned      aw;
      longint unsigned      start;
      longint unsigned      done;
      bit                   firm;
    } record_t;

    record_t         lines                                               [line_addr_t][$];
    int unsigned     next_id;
    longint unsigned horizon;  // oldest address time of a read in flight

    function new();
      next_id = 1;
      horizon = 0;
    endfunction

    function void clear();
      lines.delete();
    endfunction

    function int unsigned add(int port, line_addr_t line, logic [LineWidth-1:0] data,
                              logic [LineBytes-1:0] strb, longint unsigned aw,
                              longint unsigned start);
      record_t rec;
      rec.id    = next_id++;
      rec.port  = port;
      rec.data  = data;
      rec.strb  = strb;
      rec.aw    = aw;
      rec.start = start;
      rec.done  = Never;
      rec.firm  = 1'b0;
      append(line, rec);
      prune(line);
      return rec.id;
    endfunction

    // Response seen: firm records hide every older one
    function void complete(line_addr_t line, int unsigned id, longint unsigned done, bit firm);
      record_t recs[$];
      if (!lines.exists(line)) return;
      recs = lines[line];
      foreach (recs[i]) begin
        if (recs[i].id == id) begin
          recs[i].done = done;
          recs[i].firm = firm;
        end
      end
      lines[line] = recs;
    endfunction


    // A firm record hides an older one of the same port, or one of another
    // port that was answered before it was accepted
    function bit hides(record_t later, record_t earlier);
      if (!later.firm) return 1'b0;
      if (later.port < 0 || earlier.port < 0 || later.port == earlier.port) begin
        return later.aw > earlier.aw;
      end
      return earlier.done < later.aw;
    endfunction

    // Values byte k may hold for a read accepted at ar and sampled at now
    function void allowed(line_addr_t line, int unsigned k, longint unsigned ar,
                          longint unsigned now, output logic [7:0] values[$],
                          output bit old_possible, output bit racing);
      record_t recs   [$];
      bit      hidden;

      values.delete();
      old_possible = 1'b1;
      racing       = 1'b0;
      if (!lines.exists(line)) return;
      for (int i = 0; i < lines[line].size(); i++) begin
        if (lines[line][i].strb[k]) recs.push_back(lines[line][i]);
      end

      foreach (recs[i]) begin
        hidden = 1'b0;
        foreach (recs[j]) begin
          if (recs[j].done < ar && hides(recs[j], recs[i])) hidden = 1'b1;
        end
        if (recs[i].done < ar) begin
          if (recs[i].firm) old_possible = 1'b0;
          if (!hidden) values.push_back(recs[i].data[8*k+:8]);
        end else if (recs[i].start <= now && !hidden) begin
          values.push_back(recs[i].data[8*k+:8]);
          racing = 1'b1;
        end
      end
    endfunction

    // A read settled a byte that had several candidates
    function void pin(line_addr_t line, int unsigned k, logic [7:0] value, longint unsigned ar);
      record_t rec;
      rec.id           = next_id++;
      rec.port         = -1;
      rec.data         = '0;
      rec.data[8*k+:8] = value;
      rec.strb         = '0;
      rec.strb[k]      = 1'b1;
      rec.aw           = ar;
      rec.start        = ar;
      rec.done         = ar;
      rec.firm         = 1'b1;
      append(line, rec);
    endfunction

    // Whole-queue copies keep the array of queues simple for every simulator
    function void append(line_addr_t line, record_t rec);
      record_t recs[$];
      if (lines.exists(line)) recs = lines[line];
      recs.push_back(rec);
      lines[line] = recs;
    endfunction

    // Drop records that every read still to come sees hidden
    function void prune(line_addr_t line);
      record_t recs[$];
      recs = lines[line];
      for (int i = recs.size() - 1; i >= 0; i--) begin
        logic [LineBytes-1:0] hidden;
        hidden = '0;
        foreach (recs[j]) begin
          if (recs[j].done < horizon && hides(recs[j], recs[i])) begin
            hidden |= recs[j].strb;
          end
        end
        if ((recs[i].strb & ~hidden) == '0) recs.delete(i);
      end
      lines[line] = recs;
    endfunction


    // Bytes of a line whose final value is known once nothing is in flight
    function void final_line(line_addr_t line, output logic [LineWidth-1:0] data,
                             output logic [LineBytes-1:0] known);
      data  = '0;
      known = '0;
      for (int unsigned k = 0; k < LineBytes; k++) begin
        logic [7:0] values       [$];
        bit         old_possible;
        bit         racing;
        allowed(line, k, Never - 1, Never - 1, values, old_possible, racing);
        if (!old_possible && values.size() > 0) begin
          known[k]     = 1'b1;
          data[8*k+:8] = values[0];
          foreach (values[i]) if (values[i] !== values[0]) known[k] = 1'b0;
        end
      end
    endfunction

  endclass

  // ===========================================================================
  // Transactions and per-ID order
  // ===========================================================================

  class vd_ref_txn;
    int unsigned                     port;
    bit                              write;
    ax_chan_t                        ax;
    longint unsigned                 t_addr;
    int unsigned                     beats;
    int unsigned                     beats_done;
    resp_e                           expect_b;
    // Lines in first-touch order
    line_addr_t                      line          [$];
    resp_e                           line_resp     [$];
    int unsigned                     line_last     [$];
    logic            [LineWidth-1:0] line_data     [$];
    logic            [LineBytes-1:0] line_strb     [$];
    int unsigned                     line_rec      [$];
    int unsigned                     beat_line     [$];
    bit                              line_withdrawn[$];
  endclass

  // Expected error on a line that the test forces
  typedef struct {
    int unsigned port;
    line_addr_t  line;
    bit          write;
    resp_e       resp;
  } line_error_t;

  class vd_ref_port;
    vd_ref_txn       wr_wait  [     $];  // AW seen, W data not complete
    w_chan_t         w_early  [     $];  // W beats ahead of their AW
    longint unsigned w_early_t[     $];
    vd_ref_txn       wr_out   [NumIds]                                  [$];
    vd_ref_txn       rd_out   [NumIds]                                  [$];
    vd_ref_txn       r_active;
  endclass

  class vd_ref_model;

    cfg_t            cfg;
    vd_mem_image     mem;
    string           name;
    int unsigned     errors;
    int unsigned     max_report;
    longint unsigned now;

    vd_ref_port      ports           [NumPorts];

    line_error_t     line_errors     [       $];
    bit              read_slverr_ok;
    bit              write_slverr_ok;

    // Statistics
    int unsigned     reads_done;
    int unsigned     writes_done;
    int unsigned     beats_checked;
    int unsigned     bytes_checked;
    int unsigned     bytes_unknown;
    int unsigned     bytes_racing;
    int unsigned     slverr_reads;
    int unsigned     slverr_writes;
    int unsigned     decerr_reads;
    int unsigned     decerr_writes;

    function new(string name = "ref");
      this.name  = name;
      mem        = new();
      max_report = 20;
      reset_state();
    endfunction

    function void set_cfg(cfg_t c);
      cfg = c;
    endfunction

    // Core reset: every transaction is gone and the DRAM must be rewritten
    function void reset_state();
      foreach (ports[p]) ports[p] = new();
      line_errors.delete();
      mem.clear();
    endfunction

    function void fail(string msg);
      errors++;
      if (errors <= max_report) $error("%s: cycle %0d: %s", name, now, msg);
    endfunction

    // ---------------------------------------------------------------------
    // Test controls
    // ---------------------------------------------------------------------
    // The next line access of a port to this line gets this code, and a
    // write to it is withdrawn
    function void expect_line_error(int unsigned port, line_addr_t line, bit write, resp_e resp);
      line_error_t e;
      e.port  = port;
      e.line  = line;
      e.write = write;
      e.resp  = resp;
      line_errors.push_back(e);
    endfunction

    function void allow_slverr(bit reads, bit writes);
      read_slverr_ok  = reads;
      write_slverr_ok = writes;
    endfunction

    // ---------------------------------------------------------------------
    // Transaction set-up
    // ---------------------------------------------------------------------
    function vd_ref_txn make_txn(int unsigned port, bit write, ax_chan_t ax, longint unsigned now);
      vd_ref_txn t;
      t            = new();
      t.port       = port;
      t.write      = write;
      t.ax         = ax;
      t.t_addr     = now;
      t.beats      = burst_beats(ax.len);
      t.beats_done = 0;
      t.expect_b   = RespOkay;

      for (int unsigned n = 0; n < t.beats; n++) begin
        line_addr_t l;
        int         idx;
        l   = line_of(beat_address(ax.addr, ax.len, ax.size, burst_e'(ax.burst), n));
        idx = -1;
        foreach (t.line[i]) if (t.line[i] == l) idx = i;
        if (idx < 0) begin
          idx = t.line.size();
          t.line.push_back(l);
          t.line_resp.push_back(line_map_resp(cfg, port, l));
          t.line_last.push_back(n);
          t.line_data.push_back('0);
          t.line_strb.push_back('0);
          t.line_rec.push_back(0);
          t.line_withdrawn.push_back(1'b0);
        end
        t.line_last[idx] = n;
        t.beat_line.push_back(idx);
      end

      // Forced errors apply to the first transaction that meets the line
      foreach (t.line[i]) begin
        for (int e = 0; e < line_errors.size(); e++) begin
          if (line_errors[e].port == port && line_errors[e].line == t.line[i]
              && line_errors[e].write == write && t.line_resp[i] == RespOkay) begin
            t.line_resp[i] = line_errors[e].resp;
            if (write) t.line_withdrawn[i] = 1'b1;
            line_errors.delete(e);
            break;
          end
        end
      end

      foreach (t.line_resp[i]) t.expect_b = worse(t.expect_b, t.line_resp[i]);
      return t;
    endfunction

    function void on_aw(int unsigned port, ax_chan_t ax, longint unsigned now);
      vd_ref_txn t;
      if (ax.size > 3'd5) fail($sformatf("port %0d AW size %0d wider than the bus", port, ax.size));
      t = make_txn(port, 1'b1, ax, now);
      ports[port].wr_wait.push_back(t);
      ports[port].wr_out[ax.id].push_back(t);
      while (ports[port].w_early.size() > 0 && ports[port].wr_wait.size() > 0) begin
        take_w(port, ports[port].w_early.pop_front(), ports[port].w_early_t.pop_front());
      end
    endfunction

    function void on_w(int unsigned port, w_chan_t w, longint unsigned now);
      if (ports[port].wr_wait.size() == 0) begin
        ports[port].w_early.push_back(w);
        ports[port].w_early_t.push_back(now);
      end else begin
        take_w(port, w, now);
      end
    endfunction

    // One W beat into the oldest write that still needs data
    function void take_w(int unsigned port, w_chan_t w, longint unsigned now);
      vd_ref_txn   t;
      int unsigned n;
      int unsigned low;
      int unsigned high;
      int unsigned idx;

      t   = ports[port].wr_wait[0];
      n   = t.beats_done;
      idx = t.beat_line[n];
      beat_lanes(t.ax.addr, t.ax.len, t.ax.size, burst_e'(t.ax.burst), n, low, high);
      for (int unsigned k = 0; k < BusBytes; k++) begin
        if (w.strb[k] && (k < low || k > high)) begin
          fail($sformatf(
               "port %0d write id %0h beat %0d strobe on inactive lane %0d", port, t.ax.id, n, k));
        end else if (w.strb[k]) begin
          int unsigned b;
          b = line_byte(t.ax.addr, t.ax.len, t.ax.size, burst_e'(t.ax.burst), n, k);
          t.line_data[idx][8*b+:8] = w.data[8*k+:8];
          t.line_strb[idx][b] = 1'b1;
        end
      end
      if (w.last != (n == t.beats - 1)) begin
        fail($sformatf(
             "port %0d write id %0h WLAST %0b on beat %0d of %0d", port, t.ax.id, w.last, n, t.beats
             ));
      end

      // A line may reach the DRAM once its last beat is in
      if (t.line_last[idx] == n && t.line_resp[idx] == RespOkay && !t.line_withdrawn[idx]
          && t.line_strb[idx] != '0) begin
        t.line_rec[idx] = mem.add(
            port,
            t.line[idx],
            t.line_data[idx],
            t.line_strb[idx],
            t.t_addr,
            now > t.t_addr ? now : t.t_addr
        );
      end

      t.beats_done++;
      if (t.beats_done == t.beats) begin
        void'(ports[port].wr_wait.pop_front());
        t.beats_done = 0;
      end
    endfunction

    function void on_ar(int unsigned port, ax_chan_t ax, longint unsigned now);
      vd_ref_txn t;
      if (ax.size > 3'd5) fail($sformatf("port %0d AR size %0d wider than the bus", port, ax.size));
      t = make_txn(port, 1'b0, ax, now);
      ports[port].rd_out[ax.id].push_back(t);
      update_horizon();
    endfunction

    function void update_horizon();
      longint unsigned oldest;
      oldest = Never;
      foreach (ports[p]) begin
        vd_ref_port ps;
        ps = ports[p];
        foreach (ps.rd_out[id]) begin
          if (ps.rd_out[id].size() > 0 && ps.rd_out[id][0].t_addr < oldest) begin
            oldest = ps.rd_out[id][0].t_addr;
          end
        end
      end
      mem.horizon = oldest;
    endfunction

    // ---------------------------------------------------------------------
    // Responses
    // ---------------------------------------------------------------------
    function void on_b(int unsigned port, b_chan_t b, longint unsigned now);
      vd_ref_txn t;
      bit        firm;

      if (ports[port].wr_out[b.id].size() == 0) begin
        fail($sformatf("port %0d B for id %0h with no write outstanding", port, b.id));
        return;
      end
      t = ports[port].wr_out[b.id][0];
      for (int i = 0; i < ports[port].wr_wait.size(); i++) begin
        if (ports[port].wr_wait[i] == t) begin
          fail($sformatf("port %0d B for id %0h before its last W beat", port, b.id));
          return;
        end
      end
      void'(ports[port].wr_out[b.id].pop_front());
      writes_done++;

      firm = 1'b1;
      if (resp_e'(b.resp) != t.expect_b) begin
        if (write_slverr_ok && resp_e'(b.resp) == RespSlvErr && t.expect_b == RespOkay) begin
          firm = 1'b0;
          slverr_writes++;
        end else begin
          fail($sformatf(
               "port %0d write id %0h addr %010h len %0d: BRESP %0d, expected %0d",
               port,
               b.id,
               t.ax.addr,
               t.ax.len,
               b.resp,
               t.expect_b
               ));
        end
      end else if (t.expect_b == RespSlvErr) begin
        slverr_writes++;
      end else if (t.expect_b == RespDecErr) begin
        decerr_writes++;
      end

      foreach (t.line[i]) begin
        if (t.line_rec[i] != 0) mem.complete(t.line[i], t.line_rec[i], now, firm);
      end
    endfunction

    function void on_r(int unsigned port, r_chan_t r, longint unsigned now);
      vd_ref_txn   t;
      int unsigned n;
      int unsigned idx;
      int unsigned low;
      int unsigned high;
      resp_e       expect_r;
      resp_e       seen;

      if (ports[port].r_active != null && ports[port].r_active.ax.id != r.id) begin
        fail($sformatf(
             "port %0d R id %0h interleaved into the burst of id %0h",
             port,
             r.id,
             ports[port].r_active.ax.id
             ));
      end
      if (ports[port].rd_out[r.id].size() == 0) begin
        fail($sformatf("port %0d R for id %0h with no read outstanding", port, r.id));
        return;
      end
      t                    = ports[port].rd_out[r.id][0];
      ports[port].r_active = t;
      n                    = t.beats_done;
      idx                  = t.beat_line[n];
      seen                 = resp_e'(r.resp);
      expect_r             = beat_resp(t, n);

      if (r.last != (n == t.beats - 1)) begin
        fail($sformatf(
             "port %0d read id %0h RLAST %0b on beat %0d of %0d", port, r.id, r.last, n, t.beats));
      end

      if (seen != expect_r) begin
        if (read_slverr_ok && seen == RespSlvErr && expect_r == RespOkay) begin
          slverr_reads++;
        end else begin
          fail($sformatf(
               "port %0d read id %0h addr %010h beat %0d: RRESP %0d, expected %0d",
               port,
               r.id,
               t.ax.addr,
               n,
               seen,
               expect_r
               ));
        end
      end else if (seen == RespOkay) begin
        beat_lanes(t.ax.addr, t.ax.len, t.ax.size, burst_e'(t.ax.burst), n, low, high);
        check_beat(t, n, low, high, r.data, now);
      end else if (seen == RespSlvErr) begin
        slverr_reads++;
      end else if (seen == RespDecErr) begin
        decerr_reads++;
      end
      if (seen != RespOkay && r.data != '0) begin
        fail($sformatf(
             "port %0d read id %0h addr %010h beat %0d: RRESP %0d with non-zero data",
             port,
             r.id,
             t.ax.addr,
             n,
             seen
             ));
      end
      beats_checked++;

      t.beats_done++;
      if (t.beats_done == t.beats || r.last) begin
        void'(ports[port].rd_out[r.id].pop_front());
        ports[port].r_active = null;
        reads_done++;
        update_horizon();
      end
    endfunction

    // A read beat carries the code of the line access it was taken from
    function resp_e beat_resp(vd_ref_txn t, int unsigned n);
      return t.line_resp[t.beat_line[n]];
    endfunction

    function void check_beat(vd_ref_txn t, int unsigned n, int unsigned low, int unsigned high,
                             data_t data, longint unsigned now);
      line_addr_t line;
      line = t.line[t.beat_line[n]];
      for (int unsigned k = low; k <= high; k++) begin
        logic        [7:0] values       [$];
        logic        [7:0] got;
        bit                old_possible;
        bit                racing;
        bit                match;
        int unsigned       b;

        b   = line_byte(t.ax.addr, t.ax.len, t.ax.size, burst_e'(t.ax.burst), n, k);
        got = data[8*k+:8];
        mem.allowed(line, b, t.t_addr, now, values, old_possible, racing);
        match = old_possible;
        foreach (values[i]) if (values[i] === got) match = 1'b1;
        if (old_possible && values.size() == 0) bytes_unknown++;
        else bytes_checked++;
        if (racing) bytes_racing++;

        if (!match) begin
          fail($sformatf(
               "port %0d read id %0h addr %010h beat %0d byte %010h: %02h, expected %s",
               t.port,
               t.ax.id,
               t.ax.addr,
               n,
               {line, 6'h00} + b,
               got,
               fmt_values(
                   values
               )
               ));
        end else if (!racing && (values.size() > 1 || old_possible)) begin
          mem.pin(line, b, got, t.t_addr);
        end
      end
    endfunction

    function string fmt_values(logic [7:0] values[$]);
      string s;
      s = "";
      foreach (values[i]) s = {s, (i > 0) ? " or " : "", $sformatf("%02h", values[i])};
      return s;
    endfunction

    // ---------------------------------------------------------------------
    // Flow control, after every cycle
    // ---------------------------------------------------------------------
    function void check_limits(int unsigned port);
      int unsigned writes;
      int unsigned reads;
      writes = 0;
      reads  = 0;
      for (int id = 0; id < NumIds; id++) begin
        writes += ports[port].wr_out[id].size();
        reads += ports[port].rd_out[id].size();
      end
      if (writes > PortOutstanding || reads > PortOutstanding) begin
        fail($sformatf("port %0d has %0d writes and %0d reads outstanding", port, writes, reads));
      end
      if (ports[port].w_early.size() > 2) begin
        fail($sformatf(
             "port %0d took %0d W beats ahead of their AW", port, ports[port].w_early.size()));
      end
    endfunction

    // ---------------------------------------------------------------------
    // End of test
    // ---------------------------------------------------------------------
    function int unsigned outstanding();
      int unsigned count;
      count = 0;
      foreach (ports[p]) begin
        vd_ref_port ps;
        ps = ports[p];
        foreach (ps.wr_out[id]) count += ps.wr_out[id].size();
        foreach (ps.rd_out[id]) count += ps.rd_out[id].size();
      end
      return count;
    endfunction

    function void final_check();
      foreach (ports[p]) begin
        vd_ref_port ps;
        ps = ports[p];
        foreach (ps.wr_out[id]) begin
          for (int i = 0; i < ps.wr_out[id].size(); i++) begin
            fail($sformatf(
                 "port %0d write id %0h addr %010h never completed", p, id, ps.wr_out[id][i].ax.addr
                 ));
          end
        end
        foreach (ps.rd_out[id]) begin
          for (int i = 0; i < ps.rd_out[id].size(); i++) begin
            fail($sformatf(
                 "port %0d read id %0h addr %010h completed %0d of %0d beats",
                 p,
                 id,
                 ps.rd_out[id][i].ax.addr,
                 ps.rd_out[id][i].beats_done,
                 ps.rd_out[id][i].beats
                 ));
          end
        end
        if (ps.w_early.size() > 0) begin
          fail($sformatf("port %0d has %0d W beats with no AW", p, ps.w_early.size()));
        end
      end
      if (line_errors.size() > 0) begin
        fail($sformatf("%0d forced line errors never met a transaction", line_errors.size()));
      end
    endfunction

    function void report();
      $display(
          "%s: %0d reads, %0d writes, %0d beats, %0d bytes checked (%0d racing a write), %0d unknown",
          name, reads_done, writes_done, beats_checked, bytes_checked, bytes_racing, bytes_unknown);
      $display("%s: SLVERR %0d reads %0d writes, DECERR %0d reads %0d writes, %0d errors", name,
               slverr_reads, slverr_writes, decerr_reads, decerr_writes, errors);
    endfunction

  endclass

  // ===========================================================================
  // Commit checks
  // ===========================================================================

  // The commit takes the base as written, without rounding
  function automatic bit windows_overlap(port_cfg_t a, port_cfg_t b);
    /*verilator no_inline_task*/
    longint unsigned a_lo;
    longint unsigned a_hi;
    longint unsigned b_lo;
    longint unsigned b_hi;
    a_lo = longint'({a.base, 20'h0_0000});
    b_lo = longint'({b.base, 20'h0_0000});
    a_hi = a_lo + (64'd1 << a.size_log2);
    b_hi = b_lo + (64'd1 << b.size_log2);
    return a_lo < b_hi && b_lo < a_hi;
  endfunction

  // Power-down exit term T_pd that the commit adds to BOUND, with W_pa of
  // four ranks because PD_EN makes every rank compete
  function automatic int pd_exit_cycles(cfg_t cfg);
    return pd_exit_term(cfg, 4 * NumRanks + 1);
  endfunction

  // T_pd for a level 2 wait of w_pa nCK. The PDE is decided on clock
  // 4 (S + 2) + 3 at the latest, the PDX three cycles after it at the
  // earliest, and the first command three cycles after the PDX.
  function automatic int pd_exit_term(cfg_t cfg, int w_pa);
    int cke;
    int xp;
    int lp;
    cke = (cfg.timing.cke > 9) ? int'(cfg.timing.cke) : 9;
    xp  = (cfg.timing.xp > 11) ? int'(cfg.timing.xp) : 11;
    lp  = (int'(cfg.pwr.lp_wakeup_cycles) + 2 > 4) ? int'(cfg.pwr.lp_wakeup_cycles) + 2 : 4;
    return (cke + xp + w_pa + 3 + 3) / 4 + (cfg.pwr.lp_en ? lp : 0);
  endfunction

  // Code a commit of this shadow configuration returns, with STATUS.CKE_LOW
  // as the init player left it
  function automatic commit_code_e expected_commit(cfg_t cfg, logic [NumRanks-1:0] cke_low = '0);
    /*verilator no_inline_task*/
    bit                  overlap;
    bit                  groups;
    bit                  roles;
    bit                  timing;
    bit                  scrub_fit;
    bit                  budget;
    logic [NumRanks-1:0] used;

    overlap = 1'b0;
    groups  = 1'b0;
    roles   = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      port_cfg_t       pc;
      logic      [3:0] bg_seen;
      pc = cfg.port[p];
      if (!pc.enable) continue;

      if (pc.hard) begin
        bg_seen = '0;
        for (int i = 0; i < used_entries(pc); i++) begin
          bg_seen[pc.bank_tbl[i][3:2]] = 1'b1;
          for (int j = 0; j < i; j++) if (pc.bank_tbl[i] == pc.bank_tbl[j]) overlap = 1'b1;
        end
        for (int q = 0; q < p; q++) begin
          port_cfg_t qc;
          qc = cfg.port[q];
          if (!qc.enable || !qc.hard) continue;
          if (windows_overlap(pc, qc)) overlap = 1'b1;
          if (qc.rank == pc.rank) begin
            for (int i = 0; i < used_entries(pc); i++) begin
              for (int j = 0; j < used_entries(qc); j++) begin
                if (pc.bank_tbl[i] == qc.bank_tbl[j]) overlap = 1'b1;
              end
            end
          end
        end
        if (pc.banks_log2 < 2 || pc.banks_log2 > 4 || bg_seen != 4'hF) groups = 1'b1;
        if (!cfg.rank_hard[pc.rank]) roles = 1'b1;
      end else begin
        if (cfg.soft_map.rank_bits == 2'd3) roles = 1'b1;
        else begin
          for (int n = 0; n < (1 << cfg.soft_map.rank_bits); n++) begin
            if (cfg.rank_hard[cfg.soft_map.rank_tbl[n]]) roles = 1'b1;
          end
        end
      end
    end

    // Write latency limits of the DFI section, which the register section
    // gives as TPHY_WRLAT of at least 4
    timing = (cfg.timing.cl > cfg.timing.cwl + cfg.timing.rtr)
        || (int'(cfg.dfi.tphy_wrlat) + int'(cfg.dfi.tphy_wrdata) < 8)
        || (int'(cfg.dfi.tphy_wrlat) + int'(cfg.dfi.tphy_wrdata) > 37);

    // Every refresh slot, scrub lines included, fits its window
    scrub_fit = 1'b0;
    if (cfg.refresh.ref_en) begin
      for (int r = 0; r < NumRanks; r++) begin
        if (refresh_slot_need(cfg, r) > frame_window(cfg)) scrub_fit = 1'b1;
      end
    end

    budget = 1'b0;
    for (int r = 0; r < NumRanks; r++) begin
      if (!cfg.rank_hard[r] || !cfg.pwr.pd_en[r]) continue;
      if (int'(cfg.pwr.hard_bound[r]) + pd_exit_cycles(cfg) > int'(cfg.pwr.hard_budget[r])) begin
        budget = 1'b1;
      end
    end

    // A rank left with CKE low is used by its role or by an enabled port
    used = cfg.rank_hard;
    for (int p = 0; p < NumPorts; p++) begin
      if (!cfg.port[p].enable) continue;
      if (cfg.port[p].hard) begin
        used[cfg.port[p].rank] = 1'b1;
      end else begin
        for (int n = 0; n < (1 << cfg.soft_map.rank_bits) && n < NumRanks; n++) begin
          used[cfg.soft_map.rank_tbl[n]] = 1'b1;
        end
      end
    end

    if (overlap) return CommitOverlap;
    if (groups) return CommitBankGroups;
    if (roles) return CommitRoleMismatch;
    if (timing) return CommitTimingRel;
    if (scrub_fit) return CommitScrubFit;
    if (budget) return CommitPdBudget;
    if ((used & cke_low) != '0) return CommitCkeLow;
    return CommitOk;
  endfunction

  // ===========================================================================
  // Timing sets
  // ===========================================================================

  // Random set inside the scheduler relations, other fields from the base
  function automatic timing_t random_timing_set(timing_t base);
    timing_t t;
    t        = base;
    t.rtr    = 8'($urandom_range(1, 4));
    t.cl     = 8'($urandom_range(12, 24));
    t.cwl    = 8'($urandom_range((t.cl > t.rtr + 9) ? t.cl - t.rtr : 9, t.cl));
    t.rcd    = 8'($urandom_range(10, 24));
    t.rp     = 8'($urandom_range(10, 24));
    t.ras    = 8'($urandom_range(24, 52));
    t.rc     = t.ras + t.rp + 8'($urandom_range(0, 6));
    t.rtp    = 8'($urandom_range(4, 12));
    t.wr     = 8'($urandom_range(10, 24));
    t.ccd_s  = 8'd4;
    t.ccd_l  = 8'($urandom_range(5, 8));
    t.rrd_s  = 8'($urandom_range(4, 6));
    t.rrd_l  = 8'($urandom_range(t.rrd_s, 2 * t.rrd_s > 8 ? 8 : 2 * t.rrd_s));
    t.faw    = 8'($urandom_range(4 * t.rrd_s, t.rcd + t.rp + 9));
    t.wtr_s  = 8'($urandom_range(2, 4));
    t.wtr_l  = 8'($urandom_range(t.wtr_s, 12));
    t.rtw    = t.cl + 8'd4 - t.cwl + 8'd2;
    t.rdpden = t.cl + 8'd5;
    t.wrpden = t.cwl + 8'd4 + t.wr;
    return t;
  endfunction

  // PHY latencies that go with a timing set, as the PHY model expects them
  function automatic dfi_cfg_t dfi_for_timing(timing_t t, dfi_cfg_t base);
    dfi_cfg_t d;
    d            = base;
    d.tphy_wrlat = 6'(t.cwl - 2);
    d.trddata_en = 6'(t.cl - 2);
    return d;
  endfunction

  function automatic void print_timing(timing_t t);
    $display("timing set: CL %0d CWL %0d RCD %0d RP %0d RAS %0d RC %0d RTP %0d WR %0d", t.cl,
             t.cwl, t.rcd, t.rp, t.ras, t.rc, t.rtp, t.wr);
    $display("            CCD_S %0d CCD_L %0d RRD_S %0d RRD_L %0d FAW %0d WTR_S %0d WTR_L %0d",
             t.ccd_s, t.ccd_l, t.rrd_s, t.rrd_l, t.faw, t.wtr_s, t.wtr_l);
    $display("            RTW %0d RTR %0d", t.rtw, t.rtr);
  endfunction

  // ===========================================================================
  // Latency bound
  // ===========================================================================

  localparam int EventGap = 2;  // V: acceptance or RMW store to next decision
  localparam int CommandGap = 3;  // G: decision to the requestor's next decision

  // Request classes of the bound table
  typedef enum int {
    BndOpenRd,
    BndCloseRd,
    BndOpenWr,
    BndCloseWr,
    BndOpenPw,
    BndClosePw
  } bound_class_e;

  localparam int NumBoundClasses = 6;

  // A hard request as the bound monitor follows it at the DFI
  typedef struct {
    bit              active;
    bit              exempt;
    longint unsigned start;
    rank_t           rank;
    bit              snap_open[NumBanks];
    row_t            snap_row[NumBanks];
    int unsigned     cas_count;
    bit              has_read;
    bit              has_write;
    bit              first_open;
    logic [3:0]      bank;
    longint unsigned last_cycle;
    int unsigned     last_phase;
    bit              last_write;
    // Decision clocks (4 cycle + phase) of the request's commands, -1 for
    // none, and of the requestor's CAS before the start
    longint          pre_nck;
    longint          act_nck;
    longint          cas_nck;
    bit              cas_write;
    longint          prev_nck;
    bit              prev_write;
  } hard_request_t;

  // Bound terms, nCK of decision time unless marked
  typedef struct {
    int ranks;
    int requestors;
    int d;
    int g_rd;
    int g_wr;
    int g_2;
    int q_rd;
    int q_wr;
    int t_turn;
    int t_own;
    int c_rd;
    int c_wr;
    int w_pa;
    int w_pre;
    int w_act;
    int o_rd;
    int o_wr;
    int p_rec;
    int p_act;
    int t_rmw;       // cycles
    int t_learn;     // cycles
    int a_own_rd;
    int a_own_wr;
    int a_pre;
    int a_open_rd;
    int a_open_wr;
    int a_close_rd;
    int a_close_wr;
  } bound_terms_t;

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int max3(int a, int b, int c);
    return max2(max2(a, b), c);
  endfunction

  // Ranks that can issue commands: all four once refresh or power-down can
  // reach every rank, otherwise those with at least one enabled port
  function automatic int unsigned competing_ranks(cfg_t cfg);
    /*verilator no_inline_task*/
    logic [NumRanks-1:0] used;
    if (cfg.refresh.ref_en || cfg.pwr.pd_en != '0) return NumRanks;
    used = '0;
    for (int p = 0; p < NumPorts; p++) begin
      port_cfg_t pc;
      pc = cfg.port[p];
      if (!pc.enable) continue;
      if (pc.hard) begin
        used[pc.rank] = 1'b1;
      end else begin
        for (int n = 0; n < (1 << cfg.soft_map.rank_bits) && n < NumRanks; n++) begin
          used[cfg.soft_map.rank_tbl[n]] = 1'b1;
        end
      end
    end
    return $countones(used);
  endfunction

  // PRE, ACT and CAS of a close request after the bank recovery
  function automatic int close_offer(bound_terms_t b, timing_t t);
    return max2(4 * EventGap, b.a_pre) + b.w_pre + max2(b.p_act, 4 * CommandGap) + b.w_act +
        max2(t.rcd, 4 * CommandGap);
  endfunction

  function automatic bound_terms_t bound_terms(cfg_t cfg, int unsigned rank);
    /*verilator no_inline_task*/
    bound_terms_t b;
    timing_t      t;
    int           rd_return;

    t            = cfg.timing;
    b.ranks      = competing_ranks(cfg);
    b.requestors = rank_requestors(cfg, rank);

    // CAS wait
    b.d          = int'(t.cl) - int'(t.cwl);
    b.g_rd       = max2(t.ccd_l, 4 + int'(t.wtr_l) + int'(t.cl));
    b.g_wr       = max2(t.ccd_l, int'(t.rtw) - b.d);
    b.g_2        = max3(t.ccd_l, int'(t.rtw) - b.d, int'(t.wtr_l) - int'(t.wtr_s));
    b.q_rd       = b.g_rd + int'(t.rtr) - 1;
    b.q_wr       = b.g_wr + b.d + int'(t.rtr) - 1;
    b.t_turn     = max2(b.q_rd, b.q_wr) + b.g_2 + b.d + int'(t.rtr) + 7;
    b.t_own      = max2(b.q_rd, b.q_wr) + 4;
    b.c_rd       = b.requestors * (b.ranks - 1) * b.t_turn + (b.requestors - 1) * b.t_own + b.q_rd;
    b.c_wr       = b.requestors * (b.ranks - 1) * b.t_turn + (b.requestors - 1) * b.t_own + b.q_wr;

    // PRE and ACT waits
    b.w_pa       = 4 * b.ranks + 1;
    b.w_pre      = b.requestors * b.w_pa;
    b.w_act      = b.requestors * (int'(t.rrd_l) + int'(t.rrd_s) - 1 + b.w_pa);
    b.p_act      = max2(t.rp, int'(t.rc) - int'(t.ras));

    // Previous request of the requestor, whose last CAS may have been
    // decided in the cycle before the start
    b.o_rd       = max2(int'(t.cl) + 4, int'(t.cwl) + 4 + int'(t.wtr_l));
    b.o_wr       = max3(int'(t.cl) + 4, t.rtw, int'(t.cwl) + 4);
    b.p_rec      = max3(int'(t.cwl) + 4 + int'(t.wr), t.rtp, int'(t.ras) - int'(t.rcd));

    // Read return, RMW store and latency learning
    rd_return    = CmdDelay + (6 + int'(cfg.dfi.trddata_en) + int'(cfg.dfi.tphy_rdlat)) / 4;
    b.t_rmw      = rd_return + 3 + RmwStoreDelay + EventGap;
    b.t_learn    = rd_return + 2;

    // CAS offered
    b.a_own_rd   = 4 * ((b.o_rd - 1) / 4);
    b.a_own_wr   = 4 * ((b.o_wr - 1) / 4);
    b.a_pre      = 4 * ((b.p_rec - 1) / 4);
    b.a_open_rd  = max2(4 * EventGap, b.a_own_rd);
    b.a_open_wr  = max2(4 * EventGap, b.a_own_wr);
    b.a_close_rd = max2(close_offer(b, t), b.a_own_rd);
    b.a_close_wr = max2(close_offer(b, t), b.a_own_wr);
    return b;
  endfunction

  // ---------------------------------------------------------------------------
  // Refresh frame and maintenance terms, in cycles
  // ---------------------------------------------------------------------------
  localparam int MaintWpa = 4 * NumRanks + 1;  // W_pa of four ranks, nCK

  // The PHY may ask for self-refresh in a PHY master request. A test whose
  // PHY never does may clear this to drop X_sr from the bound.
  bit bound_phymstr_sr = SelfRefresh;

  function automatic int ceil4(int nck);
    return (nck + 3) / 4;
  endfunction

  function automatic int min2(int a, int b);
    return (a < b) ? a : b;
  endfunction

  // Window W of the frame, eight to a frame
  function automatic int frame_window(cfg_t cfg);
    return int'(cfg.timing.refi) / 32;
  endfunction

  // Longest update slot U
  function automatic int update_slot_len(cfg_t cfg);
    return min2(int'(cfg.refresh.upd_slot), frame_window(cfg));
  endfunction

  // Time until a rank can be precharged after its last command, nCK
  function automatic int close_time(timing_t t);
    return max2(max3(t.ras, t.rtp, int'(t.cwl) + 4 + int'(t.wr)) + 3, 8);
  endfunction

  // Power-down wake-up allowance inside a refresh slot
  function automatic int slot_wake(cfg_t cfg);
    return ceil4(int'(cfg.timing.cke) + int'(cfg.timing.xp)) + 11 +
        (cfg.pwr.lp_en ? int'(cfg.pwr.lp_wakeup_cycles) : 0);
  endfunction

  // Refresh slot length before it is cut to the window, scrub lines included
  function automatic int refresh_slot_need(cfg_t cfg, int unsigned rank);
    /*verilator no_inline_task*/
    timing_t t;
    int      nck;
    t = cfg.timing;
    nck = close_time(t) + 2 * MaintWpa + max2(t.rp, 12) + max2(t.rfc, 12) +
        (cfg.refresh.zq_en ? int'(t.zqcs) + MaintWpa : 0) + scrub_slot_nck(cfg);
    return ceil4(nck) + (cfg.pwr.pd_en[rank] ? slot_wake(cfg) : 0);
  endfunction

  // Refresh slot length T_slot(r)
  function automatic int refresh_slot_len(cfg_t cfg, int unsigned rank);
    return min2(refresh_slot_need(cfg, rank), frame_window(cfg));
  endfunction

  // Drain before the first grant of an update slot, D_upd
  function automatic int update_drain(cfg_t cfg);
    return CmdDelay + ceil4(
        max2(
            int'(cfg.dfi.tphy_wrlat) + int'(cfg.dfi.tphy_wrdata),
            int'(cfg.dfi.trddata_en) + int'(cfg.dfi.tphy_rdlat)) + 8
    );
  endfunction

  // Self-refresh exit inside an update slot, X_upd
  function automatic int update_sr_exit(cfg_t cfg);
    return ceil4(MaintWpa + int'(cfg.timing.xs)) + 3;
  endfunction

  // Quiet time before the DFI low-power request, D_lp
  function automatic int lp_delay(cfg_t cfg);
    return CmdDelay + 1 + ceil4(
        max2(
            int'(cfg.dfi.tphy_wrlat) + int'(cfg.dfi.tphy_wrdata),
            int'(cfg.dfi.trddata_en) + int'(cfg.dfi.tphy_rdlat)) + 16
    );
  endfunction

  // Complete ACT to data worst case after a closed row, T_a2d
  function automatic int act_to_data(cfg_t cfg, bound_terms_t b);
    timing_t t;
    t = cfg.timing;
    return ceil4(
        max2(
            t.rp, 4 * CommandGap
        ) + b.w_act + int'(t.faw) + max2(
            t.rcd, 4 * CommandGap) + int'(t.cl) + 3 + b.c_rd + 3
    );
  endfunction

  // ACT to data after a refresh slot, T_r2d. Every rank constraint of the
  // slot ends inside it, and the requestor's own PRE and ACT were decided
  // before it, so the ACT is legal from the first cycle after the slot
  // unless the slot is shorter than tRP, tRC or tFAW.
  function automatic int refresh_restart(cfg_t cfg, bound_terms_t b, int unsigned rank);
    timing_t t;
    int      own;
    t   = cfg.timing;
    own = max3(t.rp, t.rc, t.faw) - 4 * refresh_slot_len(cfg, rank);
    return ceil4(
        b.w_act + max2(own, 0) + max2(t.rcd, 4 * CommandGap) + int'(t.cl) + 3 + b.c_rd + 3
    );
  endfunction

  function automatic int refresh_term(cfg_t cfg, bound_terms_t b, int unsigned rank);
    return refresh_slot_len(cfg, rank) + refresh_restart(cfg, b, rank);
  endfunction

  function automatic int sr_exit_term(cfg_t cfg);
    return bound_phymstr_sr ? ceil4(int'(cfg.timing.xsdll) - int'(cfg.timing.xs)) : 0;
  endfunction

  function automatic int update_term(cfg_t cfg, bound_terms_t b);
    return update_slot_len(cfg) + act_to_data(cfg, b) + sr_exit_term(cfg);
  endfunction

  function automatic int power_term(cfg_t cfg, bound_terms_t b);
    return pd_exit_term(cfg, b.w_pa);
  endfunction

  // Terms that apply to a request of a rank under this configuration
  function automatic int maintenance_terms(cfg_t cfg, int unsigned rank);
    bound_terms_t b;
    int           sum;
    b   = bound_terms(cfg, rank);
    sum = 0;
    if (cfg.refresh.ref_en) sum += refresh_term(cfg, b, rank);
    if (update_slot_len(cfg) != 0) sum += update_term(cfg, b);
    if (cfg.pwr.pd_en[rank]) sum += power_term(cfg, b);
    return sum;
  endfunction

  // Bound in controller cycles of one request class of a hard port
  function automatic int unsigned class_bound(cfg_t cfg, int unsigned port, bound_class_e kind);
    bound_terms_t b;
    bit           open;
    int           x_rd;
    int           x;

    b    = bound_terms(cfg, cfg.port[port].rank);
    open = kind inside {BndOpenRd, BndOpenWr, BndOpenPw};
    x_rd = (open ? b.a_open_rd : b.a_close_rd) + int'(cfg.timing.cl) + 3 + b.c_rd;
    case (kind)
      BndOpenRd, BndCloseRd: x = x_rd;
      BndOpenWr, BndCloseWr:
      x = (open ? b.a_open_wr : b.a_close_wr) + int'(cfg.timing.cl) + 3 + b.c_wr;
      default: begin
        int t_rd;
        t_rd = (x_rd - int'(cfg.timing.cl)) / 4;
        x    = 4 * (t_rd + b.t_rmw) + int'(cfg.timing.cl) + 3 + b.c_wr;
      end
    endcase
    return (x + 3) / 4 + CmdDelay + b.t_learn + maintenance_terms(cfg, cfg.port[port].rank);
  endfunction

  function automatic bound_class_e bound_class(req_type_e kind, bit partial);
    case (kind)
      ReqOpenRd:  return BndOpenRd;
      ReqCloseRd: return BndCloseRd;
      ReqOpenWr:  return partial ? BndOpenPw : BndOpenWr;
      default:    return partial ? BndClosePw : BndCloseWr;
    endcase
  endfunction


  function automatic string class_name(bound_class_e kind);
    case (kind)
      BndOpenRd:  return "open read";
      BndCloseRd: return "close read";
      BndOpenWr:  return "open write";
      BndCloseWr: return "close write";
      BndOpenPw:  return "open partial write";
      default:    return "close partial write";
    endcase
  endfunction

  // Cycle E of a CAS decided in cycle t, given its DFI cycle t + CmdDelay
  function automatic longint unsigned request_end(longint unsigned dfi_cycle, int unsigned phase,
                                                  bit write, timing_t t);
    return dfi_cycle + (phase + (write ? t.cwl : t.cl) + 3) / 4;
  endfunction

  function automatic void print_bound_terms(cfg_t cfg, int unsigned rank);
    bound_terms_t b;
    b = bound_terms(cfg, rank);
    $display("Terms with R = %0d and M = %0d, in nCK unless marked", b.ranks, b.requestors);
    $display("  d      %4d    G_rd   %4d    G_wr   %4d    G_2    %4d", b.d, b.g_rd, b.g_wr, b.g_2);
    $display("  Q_rd   %4d    Q_wr   %4d    T_turn %4d    T_own  %4d", b.q_rd, b.q_wr, b.t_turn,
             b.t_own);
    $display("  C_rd   %4d    C_wr   %4d    W_pa   %4d    W_pre  %4d", b.c_rd, b.c_wr, b.w_pa,
             b.w_pre);
    $display("  W_act  %4d    P_rec  %4d    P_act  %4d", b.w_act, b.p_rec, b.p_act);
    $display("  O_rd   %4d    O_wr   %4d    A_pre  %4d", b.o_rd, b.o_wr, b.a_pre);
    $display("  A_own  rd %4d wr %4d    A open  rd %4d wr %4d    A close rd %4d wr %4d",
             b.a_own_rd, b.a_own_wr, b.a_open_rd, b.a_open_wr, b.a_close_rd, b.a_close_wr);
    $display("  T_rmw  %4d cycles    T_learn %3d cycles", b.t_rmw, b.t_learn);
    print_maintenance_terms(cfg, rank);
  endfunction

  function automatic void print_maintenance_terms(cfg_t cfg, int unsigned rank);
    bound_terms_t b;
    b = bound_terms(cfg, rank);
    $display("Maintenance terms of rank %0d in cycles", rank);
    $display("  W      %4d    U      %4d    T_a2d  %4d    T_r2d  %4d    X_sr   %4d", frame_window(
             cfg), update_slot_len(cfg), act_to_data(cfg, b), refresh_restart(cfg, b, rank),
             sr_exit_term(cfg));
    $display("  T_slot %4d    T_ref  %4d    T_upd  %4d    T_pd   %4d", refresh_slot_len(cfg, rank),
             refresh_term(cfg, b, rank), update_term(cfg, b), power_term(cfg, b));
    $display("  applied: refresh %0s, update slot %0s, power-down exit %0s",
             cfg.refresh.ref_en ? "yes" : "no", update_slot_len(cfg) != 0 ? "yes" : "no",
             cfg.pwr.pd_en[rank] ? "yes" : "no");
  endfunction

  // The maintenance terms hold only while every complete bound of a rank
  // stays within 8 W - max(U, T_slot(r)), so no request meets two slots of
  // one kind
  function automatic bit frame_condition(cfg_t cfg, output int worst, output int limit);
    bit ok;
    ok    = 1'b1;
    worst = 0;
    limit = 0;
    if (!cfg.refresh.ref_en && update_slot_len(cfg) == 0) return 1'b1;
    for (int p = 0; p < NumPorts; p++) begin
      int rank_limit;
      if (!cfg.port[p].enable || !cfg.port[p].hard) continue;
      rank_limit = 8 * frame_window(cfg) -
          max2(update_slot_len(cfg), refresh_slot_len(cfg, cfg.port[p].rank));
      for (int k = 0; k < NumBoundClasses; k++) begin
        int value;
        value = int'(class_bound(cfg, p, bound_class_e'(k)));
        if (value > worst) begin
          worst = value;
          limit = rank_limit;
        end
        if (value > rank_limit) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic void print_bound_table(cfg_t cfg);
    bit shown[int unsigned];
    $display("Worst-case latency of hard requests, controller cycles");
    $display("");
    $display("port  rank  ports  open rd  close rd  open wr  close wr  open pw  close pw");
    for (int p = 0; p < NumPorts; p++) begin
      if (!cfg.port[p].enable || !cfg.port[p].hard) continue;
      $display("%4d  %4d  %5d  %7d  %8d  %7d  %8d  %7d  %8d", p, cfg.port[p].rank, rank_requestors(
               cfg, cfg.port[p].rank), class_bound(cfg, p, BndOpenRd), class_bound(
               cfg, p, BndCloseRd), class_bound(cfg, p, BndOpenWr), class_bound(cfg, p, BndCloseWr
               ), class_bound(cfg, p, BndOpenPw), class_bound(cfg, p, BndClosePw));
    end
    $display("");
    $display("pw: partial write, an RMW read followed by the write");
    for (int p = 0; p < NumPorts; p++) begin
      int unsigned requestors;
      if (!cfg.port[p].enable || !cfg.port[p].hard) continue;
      requestors = rank_requestors(cfg, cfg.port[p].rank);
      if (shown.exists(requestors)) continue;
      shown[requestors] = 1'b1;
      $display("");
      print_bound_terms(cfg, cfg.port[p].rank);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Maintenance settings of a bound, shared by make bound and the monitor
  // ---------------------------------------------------------------------------
  function automatic string bound_settings(cfg_t cfg);
    return $sformatf(
        "W=%0d REF_EN=%0d ZQ_EN=%0d UPD_SLOT=%0d SCRUB_EN=%0d SCRUB_COUNT=%0d PD_EN=%04b PD_IDLE=%0d LP_EN=%0d LP_WAKEUP_CYCLES=%0d PHYMSTR_SR=%0d",
        frame_window(
            cfg
        ),
        cfg.refresh.ref_en,
        cfg.refresh.zq_en,
        cfg.refresh.upd_slot,
        cfg.refresh.scrub_en,
        cfg.refresh.scrub_count,
        cfg.pwr.pd_en,
        cfg.pwr.pd_idle,
        cfg.pwr.lp_en,
        cfg.pwr.lp_wakeup_cycles,
        bound_phymstr_sr
    );
  endfunction

  function automatic void print_class_row(cfg_t cfg, string label, int unsigned port);
    $display("%s  %4d  %7d  %8d  %7d  %8d  %7d  %8d", label, port, class_bound(cfg, port, BndOpenRd
             ), class_bound(cfg, port, BndCloseRd), class_bound(cfg, port, BndOpenWr), class_bound(
             cfg, port, BndCloseWr), class_bound(cfg, port, BndOpenPw), class_bound(cfg, port,
                                                                                    BndClosePw));
  endfunction

  // Bound of every hard port with the maintenance of cfg switched on in
  // steps, the last row being cfg itself
  function automatic void print_condition_table(cfg_t cfg);
    cfg_t  step  [5];
    string label [5];
    int    worst;
    int    limit;

    step[0] = cfg;
    step[0].refresh.ref_en = 1'b0;
    step[0].refresh.upd_slot = '0;
    step[0].pwr.pd_en = '0;
    step[1] = cfg;
    step[1].refresh.scrub_en = 1'b0;
    step[1].pwr.pd_en = '0;
    step[2] = cfg;
    step[2].pwr.pd_en = '0;
    step[3] = cfg;
    step[3].refresh.scrub_en = 1'b0;
    step[4] = cfg;
    label = '{
        "no refresh, no update slot, no power-down",
        "refresh and update slot                  ",
        "refresh and update slot, scrub lines     ",
        "refresh and update slot, power-down      ",
        "refresh and update slot, scrub, power-dn "
    };

    $display("");
    $display("Maintenance settings: %s", bound_settings(cfg));
    $display("");
    $display("Bound by maintenance condition, controller cycles");
    $display("");
    $display(
        "condition                                  port  open rd  close rd  open wr  close wr  open pw  close pw");
    for (int k = 0; k < 5; k++) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (cfg.port[p].enable && cfg.port[p].hard) print_class_row(step[k], label[k], p);
      end
    end

    $display("");
    for (int r = 0; r < NumRanks; r++) begin
      if (!cfg.rank_hard[r] || rank_requestors(cfg, r) == 0) continue;
      print_maintenance_terms(cfg, r);
      if (cfg.refresh.ref_en && refresh_slot_need(cfg, r) > frame_window(cfg)) begin
        $error(
            "rank %0d: refresh slot of %0d cycles exceeds the window of %0d, a commit refuses it (ScrubFit)",
            r, refresh_slot_need(cfg, r), frame_window(cfg));
      end
    end
    if (frame_condition(cfg, worst, limit)) begin
      $display("Frame condition holds: largest complete bound %0d, limit 8 W - max(U, T_slot) %0d",
               worst, limit);
    end else begin
      $error("frame condition broken: complete bound %0d exceeds 8 W - max(U, T_slot) = %0d",
             worst, limit);
    end
  endfunction

  // ===========================================================================
  // Scrubber
  // ===========================================================================

  // Scrub time of one line in a refresh slot, T_line in nCK, from the
  // decision of the command before the line to the line's PRE, with rewrite
  function automatic int scrub_line_time(cfg_t cfg);
    bound_terms_t b;
    timing_t      t;
    t = cfg.timing;
    b = bound_terms(cfg, 0);
    return max2(
        t.rp, 12
    ) + max2(
        t.rcd, 12
    ) + int'(t.cl) + int'(t.wr) + 4 * b.t_rmw + 2 * b.w_pa + 2 * (b.ranks - 1) * b.t_turn + b.q_rd +
        b.q_wr + 10;
  endfunction

  // Scrub lines of a refresh slot with the request pipeline around them, nCK
  function automatic int scrub_slot_nck(cfg_t cfg);
    if (!ScrubEnable || !cfg.refresh.scrub_en || cfg.refresh.scrub_count == 0) return 0;
    return int'(cfg.refresh.scrub_count) * scrub_line_time(cfg) + 24;
  endfunction

  // Walk position of a rank, a line index that counts bank group, bank, line
  // column and row from the low bits up
  localparam int ScrubIndexWidth = 2 + 2 + LineColWidth + RowWidth;

  function automatic dram_loc_t scrub_walk_line(int unsigned rank, longint unsigned index);
    dram_loc_t                       loc;
    logic      [ScrubIndexWidth-1:0] i;
    i         = ScrubIndexWidth'(index);
    loc.valid = 1'b1;
    loc.rank  = rank_t'(rank);
    loc.bg    = i[1:0];
    loc.ba    = i[3:2];
    loc.col   = i[4+:LineColWidth];
    loc.row   = i[4+LineColWidth+:RowWidth];
    return loc;
  endfunction

  // ACT, PRE, RD and WR of a rank at the DFI, with bank, row and line column
  typedef struct {
    longint unsigned cycle;
    int              phase;
    cmd_e            kind;
    logic [3:0]      bank;
    row_t            row;
    lcol_t           col;
    bit              scrub;
  } dram_access_t;

  // From the PREA of a slot to its REF, or to the grant of a PHY master
  typedef struct {
    int              rank;
    longint unsigned open;
    longint unsigned close;
    cmd_e            close_kind;
    int unsigned     reads;
    int unsigned     writes;
    int unsigned     lines;
    int unsigned     count;       // SCRUB_COUNT when the phase opened
  } scrub_phase_t;

endpackage
