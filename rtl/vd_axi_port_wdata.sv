// =============================================================================
// vd_axi_port_wdata.sv : host port W channel and write buffer
// =============================================================================

`include "vd_assert.svh"

module vd_axi_port_wdata
  import vd_pkg::*;
  import vd_axi_pkg::*;
  import vd_axi_port_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic open_i,

    // W
    input  w_chan_t w_i,
    input  logic    w_valid_i,
    output logic    w_ready_o,

    // Bursts in AW order
    input  logic     burst_valid_i,
    input  tracker_t burst_tracker_i,
    input  beats_t   burst_beats_i,
    output logic     burst_ready_o,

    // Free slot for the next complete line
    input  logic     slot_valid_i,
    input  slot_t    slot_i,
    output logic     store_o,
    output tracker_t store_tracker_o,
    output logic     store_partial_o,
    output logic     store_last_o,

    // Back-end reads, which always win the buffer
    input  logic       fetch_i,
    input  slot_t      fetch_slot_i,
    output wbuf_data_t wbuf_data_o
);

  typedef struct packed {
    tracker_t tracker;
    beats_t   beats;
  } burst_t;

  localparam int unsigned HalfBytes = LineBytes / 2;

  // The buffer's read register and one output register make the delay
  if (WbufRdDelay != 2) begin : g_delay_check
    $error("vd_axi_port_wdata: built for a write buffer read delay of 2");
  end

  // ===========================================================================
  // W skid and burst order
  // ===========================================================================
  w_chan_t                             w_head;
  logic                                w_head_valid;
  logic                                w_push_ready;
  logic                                beat_take;
  logic                                skid_load;
  burst_t                              burst_head;
  logic                                burst_head_valid;
  logic                                burst_take;
  /* verilator lint_off UNUSEDSIGNAL */
  // Ready comes from the FIFOs themselves, so their fill levels are not needed.
  logic    [                      1:0] w_count;
  logic    [$clog2(NumTrackers+1)-1:0] burst_count;
  /* verilator lint_on UNUSEDSIGNAL */

  vd_fifo #(
    .Depth (2),
    .data_t(w_chan_t)
  ) u_w_skid (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(skid_load),
    .push_ready_o(w_push_ready),
    .push_data_i (w_i),
    .pop_valid_o (w_head_valid),
    .pop_ready_i (beat_take),
    .pop_data_o  (w_head),
    .count_o     (w_count)
  );

  assign w_ready_o = w_push_ready && open_i;
  assign skid_load = w_valid_i && w_ready_o;

  vd_fifo #(
    .Depth (NumTrackers),
    .data_t(burst_t)
  ) u_burst_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(burst_valid_i),
    .push_ready_o(burst_ready_o),
    .push_data_i ('{tracker: burst_tracker_i, beats: burst_beats_i}),
    .pop_valid_o (burst_head_valid),
    .pop_ready_i (burst_take),
    .pop_data_o  (burst_head),
    .count_o     (burst_count)
  );

  // ===========================================================================
  // Beat walk
  // ===========================================================================
  logic     walk_valid_q;
  tracker_t walk_tracker_q;
  beats_t   walk_q;
  step_t    step;
  logic     burst_end;
  logic     seg_end;

  logic     asm_full_q;
  logic     asm_placed_q;
  slot_t    asm_slot_q;
  logic     store;
  logic     ram_write;
  logic     bypass;
  logic     bypass_q;
  logic     asm_free;

  assign step       = step_beat(walk_q);
  assign burst_end  = (walk_q.len == '0);
  assign seg_end    = burst_end || step.line_change;

  // A complete line takes its slot at once, and reaches the buffer in the
  // first cycle without a fetch. The fetches of a port's write run can hold
  // the buffer for many cycles, so a line placed meanwhile is offered
  // anyway, and its own fetch takes it from the line register.
  assign store      = asm_full_q && !asm_placed_q && slot_valid_i;
  assign bypass     = fetch_i && asm_placed_q && !bypass_q && (fetch_slot_i == asm_slot_q);
  assign ram_write  = asm_full_q && (asm_placed_q || slot_valid_i) && !fetch_i && !bypass_q;
  assign asm_free   = ram_write || bypass_q;

  // A beat merges into the line register once the complete line held there
  // is being written out or was fetched in the previous cycle.
  assign beat_take  = walk_valid_q && w_head_valid && (!asm_full_q || asm_free);
  assign burst_take = burst_head_valid && (!walk_valid_q || (beat_take && burst_end));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q   <= 1'b0;
      walk_tracker_q <= '0;
      walk_q         <= '0;
    end else begin
      if (beat_take) begin
        walk_q.offset <= step.offset;
        walk_q.len    <= walk_q.len - 1'b1;
        if (burst_end) begin
          walk_valid_q <= 1'b0;
        end
      end

      if (burst_take) begin
        walk_valid_q   <= 1'b1;
        walk_tracker_q <= burst_head.tracker;
        walk_q         <= burst_head.beats;
      end
    end
  end

  // ===========================================================================
  // Line assembly
  // ===========================================================================
  // Narrow, unaligned and FIXED beats merge byte by byte under their strobes
  // until the walk leaves the line or the burst ends.
  logic                     asm_last_q;
  tracker_t                 asm_tracker_q;
  logic     [LineBytes-1:0] asm_strb_q;
  logic     [LineWidth-1:0] asm_data_q;
  logic     [HalfBytes-1:0] beat_strb;
  logic     [LineBytes-1:0] line_strb;
  logic                     asm_load;

  assign beat_strb = beat_lanes(walk_q) & w_head.strb;
  assign line_strb = walk_q.offset[LineOffset-1] ? {beat_strb, HalfBytes'(0)}
                                                 : {HalfBytes'(0), beat_strb};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_full_q    <= 1'b0;
      asm_placed_q  <= 1'b0;
      asm_slot_q    <= '0;
      bypass_q      <= 1'b0;
      asm_last_q    <= 1'b0;
      asm_tracker_q <= '0;
      asm_strb_q    <= '0;
    end else begin
      if (store) begin
        asm_placed_q <= 1'b1;
        asm_slot_q   <= slot_i;
      end
      if (asm_free) begin
        asm_full_q   <= 1'b0;
        asm_placed_q <= 1'b0;
        asm_strb_q   <= '0;
      end
      bypass_q <= bypass;

      if (beat_take) begin
        asm_full_q    <= seg_end;
        asm_last_q    <= burst_end;
        asm_tracker_q <= walk_tracker_q;
        asm_strb_q    <= (asm_full_q ? '0 : asm_strb_q) | line_strb;
      end
    end
  end

  assign asm_load = beat_take;

  always_ff @(posedge clk_i) begin
    if (asm_load) begin
      for (int b = 0; b < LineBytes; b++) begin
        if (line_strb[b]) begin
          asm_data_q[b*8+:8] <= w_head.data[(b%HalfBytes)*8+:8];
        end
      end
    end
  end

  assign store_o         = store;
  assign store_tracker_o = asm_tracker_q;
  assign store_partial_o = !(&asm_strb_q);
  assign store_last_o    = asm_last_q;

  // ===========================================================================
  // Write buffer
  // ===========================================================================
  wbuf_data_t ram_rdata;

  slot_t      ram_addr;

  assign ram_addr = fetch_i ? fetch_slot_i : asm_placed_q ? asm_slot_q : slot_i;

  vd_ram_1rw #(
    .Depth(BufLines),
    .Width(LineWidth)
  ) u_wbuf_data (
    .clk_i  (clk_i),
    .req_i  (fetch_i || ram_write),
    .we_i   (!fetch_i),
    .addr_i (ram_addr),
    .wdata_i(asm_data_q),
    .rdata_o(ram_rdata.data)
  );

  vd_ram_1rw #(
    .Depth(BufLines),
    .Width(LineBytes)
  ) u_wbuf_strb (
    .clk_i  (clk_i),
    .req_i  (fetch_i || ram_write),
    .we_i   (!fetch_i),
    .addr_i (ram_addr),
    .wdata_i(asm_strb_q),
    .rdata_o(ram_rdata.strb)
  );

  // ===========================================================================
  // Fetch output
  // ===========================================================================
  logic       fetch_q;
  wbuf_data_t fetch_data_q;
  logic       fetch_load;

  assign fetch_load = fetch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q <= 1'b0;
    end else begin
      fetch_q <= fetch_i;
    end
  end

  // A fetch of the line still in the line register takes it from there
  always_ff @(posedge clk_i) begin
    if (fetch_load) begin
      fetch_data_q <= bypass_q ? '{data: asm_data_q, strb: asm_strb_q} : ram_rdata;
    end
  end

  assign wbuf_data_o = fetch_data_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `VD_ASSERT(a_wlast, beat_take |-> w_head.last == burst_end, clk_i, rst_ni)
  `VD_ASSERT(a_burst_room, burst_valid_i |-> burst_ready_o, clk_i, rst_ni)
  `VD_ASSERT(a_beat_needs_room, beat_take |-> !asm_full_q || asm_free, clk_i, rst_ni)
  `VD_ASSERT(a_store_slot, store |-> slot_valid_i && asm_full_q, clk_i, rst_ni)
  `VD_ASSERT(a_write_placed, ram_write |-> asm_placed_q || store, clk_i, rst_ni)
  `VD_ASSERT(a_bypass_placed, bypass_q |-> asm_full_q && asm_placed_q, clk_i, rst_ni)
  `VD_ASSERT(a_no_write_in_fetch, ram_write |-> !fetch_i, clk_i, rst_ni)
  `VD_COVER(c_line_placed_in_fetch, store && fetch_i, clk_i, rst_ni)
  `VD_COVER(c_fetch_bypass, bypass, clk_i, rst_ni)
  `VD_ASSERT(a_strobes_in_lanes, beat_take |-> (w_head.strb & ~beat_lanes(walk_q)) == '0, clk_i,
             rst_ni)
  `VD_ASSERT_KNOWN(a_w_ready_known, w_ready_o, clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_store_known, store, clk_i, rst_ni)

endmodule
