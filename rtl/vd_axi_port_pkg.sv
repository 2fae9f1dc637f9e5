// =============================================================================
// vd_axi_port_pkg.sv : host port burst walk types and helpers
// =============================================================================

package vd_axi_port_pkg;

  import vd_pkg::LineOffset;
  import vd_pkg::LineBytes;
  import vd_pkg::AddrWidth;
  import vd_pkg::LineAddrWidth;
  import vd_pkg::line_addr_t;
  import vd_pkg::qos_t;
  import vd_pkg::resp_e;
  import vd_axi_pkg::ax_chan_t;
  import vd_axi_pkg::AxiStrbWidth;

  localparam int unsigned NumTrackers = vd_pkg::PortOutstanding;
  localparam int unsigned TrackerWidth = $clog2(NumTrackers);
  localparam int unsigned SegWidth = 8;  // a 4 KB page of lines, with room

  typedef logic [TrackerWidth-1:0] tracker_t;
  typedef logic [SegWidth-1:0] seg_count_t;
  typedef logic [LineOffset-1:0] offset_t;

  // Beat walk of one burst inside its lines
  typedef struct packed {
    offset_t    offset;     // byte offset of the current beat
    logic [2:0] size;
    logic       fixed;
    offset_t    wrap_mask;  // container bits of a wrap inside one line
    logic       spans;      // beats can move on to another line
    logic [7:0] len;
  } beats_t;

  // Line walk of one burst
  typedef struct packed {
    line_addr_t first;
    logic       wrap;
    logic [2:0] wrap_mask;  // lines of the wrap container minus one
    seg_count_t segments;
    qos_t       qos;
  } lines_t;

  // One step of a beat walk
  typedef struct packed {
    offset_t offset;       // next beat
    logic    line_change;  // next beat is in another line
  } step_t;

  // ===========================================================================
  // Burst decode
  // ===========================================================================
  // The helpers take whole channel and walk structs and read only the fields
  // they need, and keep wide intermediate sums of which only the top is used.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [15:0] burst_bytes(ax_chan_t ax);
    return 16'({8'd0, ax.len} + 16'd1) << ax.size;
  endfunction

  function automatic beats_t decode_beats(ax_chan_t ax);
    beats_t        beats;
    logic   [15:0] total;
    total           = burst_bytes(ax);
    beats.offset    = ax.addr[LineOffset-1:0];
    beats.size      = ax.size;
    beats.fixed     = (ax.burst == vd_axi_pkg::BurstFixed);
    beats.wrap_mask = '1;
    beats.spans     = !beats.fixed;
    beats.len       = ax.len;
    if (ax.burst == vd_axi_pkg::BurstWrap && total <= 16'(LineBytes)) begin
      beats.wrap_mask = offset_t'(total - 16'd1);
      beats.spans     = 1'b0;
    end
    return beats;
  endfunction

  // A wrap that starts inside a line visits that line twice, at the start
  // and after wrapping, so it costs one extra line request.
  function automatic lines_t decode_lines(ax_chan_t ax);
    lines_t        lines;
    logic   [15:0] total;
    logic   [11:0] size_mask;
    logic   [11:0] start;
    logic   [15:0] last_byte;
    logic   [ 9:0] span;
    logic   [ 3:0] wrap_lines;
    total           = burst_bytes(ax);
    size_mask       = 12'((13'd1 << ax.size) - 13'd1);
    // INCR bursts stay inside their 4 KB page, so the page offset is enough.
    start           = ax.addr[11:0] & ~size_mask;
    last_byte       = 16'(start) + total - 16'd1;
    span            = last_byte[15:6] - 10'(ax.addr[11:6]) + 10'd1;
    wrap_lines      = 4'(total >> LineOffset);

    lines.first     = ax.addr[AddrWidth-1:LineOffset];
    lines.wrap      = 1'b0;
    lines.wrap_mask = '0;
    lines.segments  = seg_count_t'(span);
    lines.qos       = ax.qos;
    if (ax.burst == vd_axi_pkg::BurstFixed) begin
      lines.segments = seg_count_t'(1);
    end else if (ax.burst == vd_axi_pkg::BurstWrap) begin
      if (total <= 16'(LineBytes)) begin
        lines.segments = seg_count_t'(1);
      end else begin
        lines.wrap      = 1'b1;
        lines.wrap_mask = 3'(wrap_lines - 4'd1);
        lines.segments  = seg_count_t'(wrap_lines) + seg_count_t'(ax.addr[LineOffset-1:0] != '0);
      end
    end
    return lines;
  endfunction

  // Legal for this port: size within the bus, wrap length and alignment, and
  // an INCR burst inside its 4 KB page
  function automatic logic burst_legal(ax_chan_t ax);
    logic [15:0] total;
    logic [11:0] size_mask;
    logic [11:0] start;
    logic [12:0] end_byte;
    total     = burst_bytes(ax);
    size_mask = 12'((13'd1 << ax.size) - 13'd1);
    start     = ax.addr[11:0] & ~size_mask;
    end_byte  = 13'(start) + 13'(total) - 13'd1;
    if (ax.size > 3'd5 || ax.burst == 2'b11) begin
      return 1'b0;
    end
    if (ax.burst == vd_axi_pkg::BurstWrap) begin
      return (ax.len == 8'd1 || ax.len == 8'd3 || ax.len == 8'd7 || ax.len == 8'd15)
          && ((ax.addr[5:0] & 6'((7'd1 << ax.size) - 7'd1)) == '0);
    end
    if (ax.burst == vd_axi_pkg::BurstIncr) begin
      return (total <= 16'd4096) && !end_byte[12];
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Beat walk
  // ===========================================================================
  function automatic step_t step_beat(beats_t beats);
    step_t         step;
    offset_t       size_mask;
    offset_t       aligned;
    logic    [6:0] sum;
    size_mask = offset_t'((7'd1 << beats.size) - 7'd1);
    aligned   = beats.offset & ~size_mask;
    sum       = 7'(aligned) + (7'd1 << beats.size);
    if (beats.fixed) begin
      step.offset = beats.offset;
    end else begin
      step.offset = (beats.offset & ~beats.wrap_mask) | (sum[5:0] & beats.wrap_mask);
    end
    step.line_change = beats.spans && sum[6];
    return step;
  endfunction

  // Byte lanes of the current beat, from its address up to the size boundary
  function automatic logic [AxiStrbWidth-1:0] beat_lanes(beats_t beats);
    logic [AxiStrbWidth-1:0] lanes;
    logic [             4:0] size_mask;
    logic [             4:0] high;
    size_mask = 5'((6'd1 << beats.size) - 6'd1);
    high      = beats.offset[4:0] | size_mask;
    for (int lane = 0; lane < AxiStrbWidth; lane++) begin
      lanes[lane] = (5'(lane) >= beats.offset[4:0]) && (5'(lane) <= high);
    end
    return lanes;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Lines and responses
  // ===========================================================================
  function automatic line_addr_t next_line(line_addr_t line, logic wrap, logic [2:0] wrap_mask);
    line_addr_t stepped;
    stepped = line + 1'b1;
    if (wrap) begin
      stepped = {line[LineAddrWidth-1:3], (line[2:0] & ~wrap_mask) | (stepped[2:0] & wrap_mask)};
    end
    return stepped;
  endfunction

  function automatic logic [5:0] lowest_set(logic [63:0] bits);
    logic [5:0] index;
    index = '0;
    for (int i = 63; i >= 0; i--) begin
      if (bits[i]) begin
        index = 6'(i);
      end
    end
    return index;
  endfunction

  // Most severe first: DECERR, SLVERR, OKAY
  function automatic resp_e worst_resp(resp_e a, resp_e b);
    if (a == vd_pkg::RespDecErr || b == vd_pkg::RespDecErr) begin
      return vd_pkg::RespDecErr;
    end
    if (a == vd_pkg::RespSlvErr || b == vd_pkg::RespSlvErr) begin
      return vd_pkg::RespSlvErr;
    end
    return vd_pkg::RespOkay;
  endfunction

endpackage
