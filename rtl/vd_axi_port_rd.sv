// =============================================================================
// vd_axi_port_rd.sv : host port read trackers, read buffer and R channel
// =============================================================================

`include "vd_assert.svh"

module vd_axi_port_rd
  import vd_pkg::*;
  import vd_axi_pkg::*;
  import vd_axi_port_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic open_i,

    // AR and R
    input  ax_chan_t ar_i,
    input  logic     ar_valid_i,
    output logic     ar_ready_o,
    output r_chan_t  r_o,
    output logic     r_valid_o,
    input  logic     r_ready_i,

    // Line requests
    output logic      line_valid_o,
    output line_req_t line_o,
    input  logic      line_grant_i,

    // Back end, already matched to this port
    input logic                  reject_i,
    input slot_t                 reject_slot_i,
    input logic                  fill_i,
    input slot_t                 fill_slot_i,
    input resp_e                 fill_resp_i,
    input logic  [LineWidth-1:0] fill_data_i,

    output logic busy_o
);

  typedef struct packed {
    tracker_t tracker;
    lines_t   lines;
  } split_t;

  localparam int unsigned HalfWidth = LineWidth / 2;

  // ===========================================================================
  // AR skid
  // ===========================================================================
  ax_chan_t       ar_head;
  logic           ar_head_valid;
  logic           ar_push_ready;
  logic           ar_take;
  /* verilator lint_off UNUSEDSIGNAL */
  // Fill level of the skid is not needed, ready comes from the FIFO.
  logic     [1:0] ar_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic           release_tracker;

  // Credits for the 32 outstanding transactions. A burst holds its credit
  // from the handshake, through the skid register, until its tracker is
  // released, so the skid cannot take a 33rd burst.
  localparam int unsigned CreditWidth = $clog2(NumTrackers + 1);

  logic [CreditWidth-1:0] ar_credit_q;
  logic                   ar_credit_take;

  assign ar_ready_o     = ar_push_ready && open_i && (ar_credit_q != '0);
  assign ar_credit_take = ar_valid_i && ar_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_credit_q <= CreditWidth'(NumTrackers);
    end else begin
      ar_credit_q <= ar_credit_q - CreditWidth'(ar_credit_take) + CreditWidth'(release_tracker);
    end
  end

  `VD_ASSERT(a_ar_credit_range, ar_credit_q <= CreditWidth'(NumTrackers), clk_i, rst_ni)

  vd_fifo #(
    .Depth (2),
    .data_t(ax_chan_t)
  ) u_ar_skid (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(ar_valid_i && open_i && (ar_credit_q != '0)),
    .push_ready_o(ar_push_ready),
    .push_data_i (ar_i),
    .pop_valid_o (ar_head_valid),
    .pop_ready_i (ar_take),
    .pop_data_o  (ar_head),
    .count_o     (ar_count)
  );


  // ===========================================================================
  // Trackers
  // ===========================================================================
  logic       [NumTrackers-1:0] used_q;
  logic       [NumTrackers-1:0] all_sent_q;
  logic       [NumTrackers-1:0] busy_q;
  seg_count_t                   unfilled_q    [NumTrackers];
  beats_t                       beats_q       [NumTrackers];
  slot_t                        head_slot_q   [NumTrackers];
  logic       [NumTrackers-1:0] order_head;
  id_t        [NumTrackers-1:0] order_id;
  tracker_t                     alloc_index;
  beats_t                       ar_beats;
  lines_t                       ar_lines;
  tracker_t                     release_index;
  logic                         pick_valid;
  logic                         pick_load;
  tracker_t                     pick_index;

  assign alloc_index = tracker_t'(lowest_set(64'(~used_q)));
  assign ar_take     = ar_head_valid && !(&used_q);
  assign ar_beats    = decode_beats(ar_head);
  assign ar_lines    = decode_lines(ar_head);

  vd_axi_port_order u_order (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .alloc_i        (ar_take),
    .alloc_index_i  (alloc_index),
    .alloc_id_i     (ar_head.id),
    .release_i      (release_tracker),
    .release_index_i(release_index),
    .head_o         (order_head),
    .id_o           (order_id)
  );

  // Lines in acceptance order
  split_t                             split_push;
  split_t                             split_head;
  logic                               split_head_valid;
  logic                               split_push_ready;
  logic                               split_take;
  /* verilator lint_off UNUSEDSIGNAL */
  // Depth equals the tracker count, so the fill level is never needed.
  logic   [$clog2(NumTrackers+1)-1:0] split_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign split_push = '{tracker: alloc_index, lines: ar_lines};

  vd_fifo #(
    .Depth (NumTrackers),
    .data_t(split_t)
  ) u_split_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(ar_take),
    .push_ready_o(split_push_ready),
    .push_data_i (split_push),
    .pop_valid_o (split_head_valid),
    .pop_ready_i (split_take),
    .pop_data_o  (split_head),
    .count_o     (split_count)
  );

  // ===========================================================================
  // Line splitter
  // ===========================================================================
  logic                      split_valid_q;
  tracker_t                  split_tracker_q;
  line_addr_t                split_line_q;
  seg_count_t                split_left_q;
  logic                      split_wrap_q;
  logic       [         2:0] split_wrap_mask_q;
  qos_t                      split_qos_q;
  logic                      split_first_q;
  slot_t                     split_prev_q;
  logic                      split_last;
  logic                      split_grant;

  logic       [BufLines-1:0] slot_used_q;
  slot_t                     new_slot;

  assign new_slot = lowest_set(~slot_used_q);
  assign split_last = (split_left_q == seg_count_t'(1));
  assign split_grant = line_grant_i;
  assign split_take = split_head_valid && (!split_valid_q || (split_grant && split_last));

  // A read line goes out only with a free buffer slot to land in
  assign line_valid_o = split_valid_q && !(&slot_used_q);
  assign line_o = '{
          addr: split_line_q,
          write: 1'b0,
          partial: 1'b0,
          slot: new_slot,
          qos: split_qos_q
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q     <= 1'b0;
      split_tracker_q   <= '0;
      split_line_q      <= '0;
      split_left_q      <= '0;
      split_wrap_q      <= 1'b0;
      split_wrap_mask_q <= '0;
      split_qos_q       <= '0;
      split_first_q     <= 1'b0;
      split_prev_q      <= '0;
    end else begin
      if (split_grant) begin
        split_line_q  <= next_line(split_line_q, split_wrap_q, split_wrap_mask_q);
        split_left_q  <= split_left_q - 1'b1;
        split_first_q <= 1'b0;
        split_prev_q  <= new_slot;
        if (split_last) begin
          split_valid_q <= 1'b0;
        end
      end

      if (split_take) begin
        split_valid_q     <= 1'b1;
        split_tracker_q   <= split_head.tracker;
        split_line_q      <= split_head.lines.first;
        split_left_q      <= split_head.lines.segments;
        split_wrap_q      <= split_head.lines.wrap;
        split_wrap_mask_q <= split_head.lines.wrap_mask;
        split_qos_q       <= split_head.lines.qos;
        split_first_q     <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Buffer slots
  // ===========================================================================
  logic     [BufLines-1:0] slot_filled_q;
  logic     [BufLines-1:0] slot_last_q;
  resp_e                   slot_resp_q        [BufLines];
  slot_t                   slot_next_q        [BufLines];
  tracker_t                slot_owner_q       [BufLines];
  logic                    release_slot;
  slot_t                   release_slot_index;
  tracker_t                fill_owner;
  tracker_t                reject_owner;

  assign fill_owner   = slot_owner_q[fill_slot_i];
  assign reject_owner = slot_owner_q[reject_slot_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_used_q   <= '0;
      slot_filled_q <= '0;
      slot_last_q   <= '0;
      for (int s = 0; s < BufLines; s++) begin
        slot_resp_q[s]  <= RespOkay;
        slot_next_q[s]  <= '0;
        slot_owner_q[s] <= '0;
      end
    end else begin
      if (split_grant) begin
        slot_used_q[new_slot]   <= 1'b1;
        slot_filled_q[new_slot] <= 1'b0;
        slot_last_q[new_slot]   <= split_last;
        slot_owner_q[new_slot]  <= split_tracker_q;
        if (!split_first_q) begin
          slot_next_q[split_prev_q] <= new_slot;
        end
      end

      if (fill_i) begin
        slot_filled_q[fill_slot_i] <= 1'b1;
        slot_resp_q[fill_slot_i]   <= fill_resp_i;
      end

      if (reject_i) begin
        slot_filled_q[reject_slot_i] <= 1'b1;
        slot_resp_q[reject_slot_i]   <= RespDecErr;
      end

      if (release_slot) begin
        slot_used_q[release_slot_index] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Tracker state
  // ===========================================================================
  // Fills and refusals reach the burst counters one cycle late, with the
  // owner looked up while the slot still belongs to the line.
  logic     fill_q;
  tracker_t fill_owner_q;
  logic     reject_q;
  tracker_t reject_owner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q         <= 1'b0;
      fill_owner_q   <= '0;
      reject_q       <= 1'b0;
      reject_owner_q <= '0;
    end else begin
      fill_q   <= fill_i;
      reject_q <= reject_i;
      if (fill_i) begin
        fill_owner_q <= fill_owner;
      end
      if (reject_i) begin
        reject_owner_q <= reject_owner;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q     <= '0;
      all_sent_q <= '0;
      busy_q     <= '0;
      for (int t = 0; t < NumTrackers; t++) begin
        unfilled_q[t]  <= '0;
        beats_q[t]     <= '0;
        head_slot_q[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NumTrackers; t++) begin
        logic [1:0] arrived;
        arrived = 2'(fill_q && fill_owner_q == tracker_t'(t))
                + 2'(reject_q && reject_owner_q == tracker_t'(t));
        unfilled_q[t] <= unfilled_q[t]
                       + seg_count_t'(split_grant && split_tracker_q == tracker_t'(t))
                       - seg_count_t'(arrived);
      end

      if (split_grant) begin
        if (split_first_q) begin
          head_slot_q[split_tracker_q] <= new_slot;
        end
        if (split_last) begin
          all_sent_q[split_tracker_q] <= 1'b1;
        end
      end

      if (ar_take) begin
        used_q[alloc_index]     <= 1'b1;
        all_sent_q[alloc_index] <= 1'b0;
        busy_q[alloc_index]     <= 1'b0;
        beats_q[alloc_index]    <= ar_beats;
      end

      if (pick_load) begin
        busy_q[pick_index] <= 1'b1;
      end

      if (release_tracker) begin
        used_q[release_index] <= 1'b0;
        busy_q[release_index] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Burst pick
  // ===========================================================================
  // A burst may start once every line is in the buffer and it is the oldest
  // of its ID. The pick is registered before its head slot is looked up, to
  // keep the 32-way pick and the slot lookup in separate cycles.
  logic [NumTrackers-1:0] ready;

  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      ready[t] = used_q[t] && order_head[t] && all_sent_q[t] && !busy_q[t] && (unfilled_q[t] == '0);
    end
  end

  vd_axi_port_rr u_pick (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .request_i(ready),
    .advance_i(pick_load),
    .valid_o  (pick_valid),
    .grant_o  (pick_index)
  );

  // Picked bursts wait in a queue of two. A pick is pushed while the queue
  // has room, so the pick never waits on this cycle's segment reads, and a
  // burst can still start in every cycle.
  logic           picked_valid;
  tracker_t       picked_index;
  logic           picked_room;
  logic           pick_take;
  /* verilator lint_off UNUSEDSIGNAL */
  // Room comes from the push side, so the fill level is not needed
  logic     [1:0] picked_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pick_load = pick_valid && picked_room;

  vd_fifo #(
    .Depth (2),
    .data_t(tracker_t)
  ) u_picked (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(pick_valid),
    .push_ready_o(picked_room),
    .push_data_i (pick_index),
    .pop_valid_o (picked_valid),
    .pop_ready_i (pick_take),
    .pop_data_o  (picked_index),
    .count_o     (picked_count)
  );

  // ===========================================================================
  // Segment reads
  // ===========================================================================
  logic     seg_valid_q;
  tracker_t seg_tracker_q;
  slot_t    seg_slot_q;
  logic     seg_first_q;
  beats_t   seg_beats_q;
  logic     seg_last;
  logic     seg_read;
  logic     held_valid_d;

  // Reads wait for the back end, whose fills cannot stall, and issue only
  // when the line register is free in the next cycle.
  assign seg_last  = slot_last_q[seg_slot_q];
  assign seg_read  = seg_valid_q && !fill_i && !held_valid_d;
  assign pick_take = picked_valid && (!seg_valid_q || (seg_read && seg_last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_valid_q   <= 1'b0;
      seg_tracker_q <= '0;
      seg_slot_q    <= '0;
      seg_first_q   <= 1'b0;
    end else begin
      if (seg_read) begin
        seg_slot_q  <= slot_next_q[seg_slot_q];
        seg_first_q <= 1'b0;
        if (seg_last) begin
          seg_valid_q <= 1'b0;
        end
      end

      if (pick_take) begin
        seg_valid_q   <= 1'b1;
        seg_tracker_q <= picked_index;
        seg_slot_q    <= head_slot_q[picked_index];
        seg_first_q   <= 1'b1;
      end
    end
  end

  // The walk of the burst travels with its first line, so the beat step does
  // not wait on a lookup among the trackers.
  always_ff @(posedge clk_i) begin
    if (pick_take) begin
      seg_beats_q <= beats_q[picked_index];
    end
  end

  // ===========================================================================
  // Read buffer
  // ===========================================================================
  logic [LineWidth-1:0] ram_rdata;

  vd_ram_1rw #(
    .Depth(BufLines),
    .Width(LineWidth)
  ) u_rbuf (
    .clk_i  (clk_i),
    .req_i  (fill_i || seg_read),
    .we_i   (fill_i),
    .addr_i (fill_i ? fill_slot_i : seg_slot_q),
    .wdata_i(fill_data_i),
    .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Beats
  // ===========================================================================
  logic                     pend_valid_q;
  slot_t                    pend_slot_q;
  tracker_t                 pend_tracker_q;
  logic                     pend_first_q;
  beats_t                   pend_beats_q;

  logic                     held_valid_q;
  logic     [LineWidth-1:0] held_data_q;
  resp_e                    held_resp_q;

  beats_t                   walk_q;
  id_t                      walk_id_q;
  tracker_t                 walk_tracker_q;

  logic                     r_valid_q;
  id_t                      r_id_q;
  logic     [HalfWidth-1:0] r_data_q;
  resp_e                    r_resp_q;
  logic                     r_last_q;
  tracker_t                 r_tracker_q;

  logic                     source_valid;
  logic     [LineWidth-1:0] source_data;
  resp_e                    source_resp;
  logic                     new_burst;
  beats_t                   walk;
  id_t                      walk_id;
  tracker_t                 walk_tracker;
  step_t                    step;
  logic                     beat_last;
  logic                     seg_end;
  logic                     r_load;
  logic                     held_load;
  logic     [HalfWidth-1:0] beat_data;

  // The line just read is the source only while the line register is empty
  assign source_valid = held_valid_q || pend_valid_q;
  assign source_data = held_valid_q ? held_data_q : ram_rdata;
  assign source_resp = held_valid_q ? held_resp_q : slot_resp_q[pend_slot_q];

  // The first line of a burst brings the burst's walk from its tracker
  assign new_burst = pend_valid_q && pend_first_q;
  assign walk = new_burst ? pend_beats_q : walk_q;
  assign walk_id = new_burst ? order_id[pend_tracker_q] : walk_id_q;
  assign walk_tracker = new_burst ? pend_tracker_q : walk_tracker_q;

  assign step = step_beat(walk);
  assign beat_last = (walk.len == '0);
  assign seg_end = beat_last || step.line_change;
  assign r_load = source_valid && (!r_valid_q || r_ready_i);

  assign beat_data    = walk.offset[LineOffset-1] ? source_data[HalfWidth+:HalfWidth]
                                                  : source_data[HalfWidth-1:0];

  always_comb begin
    held_valid_d = held_valid_q;
    if (pend_valid_q) begin
      held_valid_d = !(r_load && seg_end);
    end else if (r_load && seg_end) begin
      held_valid_d = 1'b0;
    end
  end

  assign release_slot       = pend_valid_q;
  assign release_slot_index = pend_slot_q;

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q   <= 1'b0;
      pend_slot_q    <= '0;
      pend_tracker_q <= '0;
      pend_first_q   <= 1'b0;
      held_valid_q   <= 1'b0;
      held_resp_q    <= RespOkay;
      walk_q         <= '0;
      walk_id_q      <= '0;
      walk_tracker_q <= '0;
      r_valid_q      <= 1'b0;
      r_tracker_q    <= '0;
      r_id_q         <= '0;
      r_resp_q       <= RespOkay;
      r_last_q       <= 1'b0;
    end else begin
      pend_valid_q <= seg_read;
      if (seg_read) begin
        pend_slot_q    <= seg_slot_q;
        pend_tracker_q <= seg_tracker_q;
        pend_first_q   <= seg_first_q;
      end

      held_valid_q <= held_valid_d;
      if (pend_valid_q) begin
        held_resp_q <= source_resp;
      end

      if (r_load) begin
        walk_q        <= walk;
        walk_q.offset <= step.offset;
        walk_q.len    <= walk.len - 1'b1;
      end else if (new_burst) begin
        walk_q <= walk;
      end
      if (r_load || new_burst) begin
        walk_id_q      <= walk_id;
        walk_tracker_q <= walk_tracker;
      end

      if (r_load) begin
        r_valid_q   <= 1'b1;
        r_tracker_q <= walk_tracker;
        r_id_q      <= walk_id;
        r_resp_q    <= source_resp;
        r_last_q    <= beat_last;
      end else if (r_ready_i) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // Data, loaded only when a line or beat moves. Error beats carry zero data
  // so a refused line never shows stale buffer contents.
  assign held_load = pend_valid_q && held_valid_d;

  always_ff @(posedge clk_i) begin
    if (seg_read && seg_first_q) begin
      pend_beats_q <= seg_beats_q;
    end
    if (held_load) begin
      held_data_q <= ram_rdata;
    end
    if (r_load) begin
      r_data_q <= (source_resp == RespOkay) ? beat_data : '0;
    end
  end

  assign release_tracker = r_valid_q && r_ready_i && r_last_q;
  assign release_index   = r_tracker_q;

  assign r_o             = '{id: r_id_q, data: r_data_q, resp: r_resp_q, last: r_last_q};
  assign r_valid_o       = r_valid_q;
  assign busy_o          = |(slot_used_q & ~slot_filled_q);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `VD_ASSERT(a_ar_legal, ar_valid_i |-> burst_legal(ar_i), clk_i, rst_ni)
  `VD_ASSERT(a_ar_lines_fit, ar_take |-> ar_lines.segments <= seg_count_t'(BufLines), clk_i, rst_ni)
  `VD_ASSERT(a_alloc_clean, ar_take |-> unfilled_q[alloc_index] == '0, clk_i, rst_ni)
  `VD_ASSERT(a_split_room, ar_take |-> split_push_ready, clk_i, rst_ni)
  `VD_ASSERT(a_grant_valid, line_grant_i |-> line_valid_o, clk_i, rst_ni)
  `VD_ASSERT(a_fill_reserved, fill_i |-> slot_used_q[fill_slot_i] && !slot_filled_q[fill_slot_i],
             clk_i, rst_ni)
  `VD_ASSERT(a_reject_reserved,
             reject_i |-> slot_used_q[reject_slot_i] && !slot_filled_q[reject_slot_i], clk_i,
             rst_ni)
  `VD_ASSERT(a_fill_reject_apart, fill_i && reject_i |-> fill_slot_i != reject_slot_i, clk_i,
             rst_ni)
  `VD_ASSERT(a_read_filled, seg_read |-> slot_used_q[seg_slot_q] && slot_filled_q[seg_slot_q],
             clk_i, rst_ni)
  `VD_ASSERT(a_read_own_slot, seg_read |-> slot_owner_q[seg_slot_q] == seg_tracker_q, clk_i, rst_ni)
  `VD_ASSERT(a_line_free_on_read, pend_valid_q |-> !held_valid_q, clk_i, rst_ni)
  `VD_ASSERT(a_beat_source, r_load |-> used_q[walk_tracker] && busy_q[walk_tracker], clk_i, rst_ni)
  `VD_ASSERT(a_fill_count, fill_q |-> unfilled_q[fill_owner_q] != '0, clk_i, rst_ni)
  `VD_ASSERT(a_reject_count, reject_q |-> unfilled_q[reject_owner_q] != '0, clk_i, rst_ni)
  `VD_ASSERT(a_split_tracker_used, split_valid_q |-> used_q[split_tracker_q], clk_i, rst_ni)
  `VD_ASSERT(
      a_picked_ready,
      picked_valid |-> used_q[picked_index] && busy_q[picked_index] && order_head[picked_index],
      clk_i, rst_ni)
  `VD_ASSERT_HANDSHAKE(a_r, r_valid_q, r_ready_i, r_o, clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_r_valid_known, r_valid_q, clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_ar_ready_known, ar_ready_o, clk_i, rst_ni)

  // ===========================================================================
  // Cover points
  // ===========================================================================
  `VD_COVER(c_reads_32_outstanding, ar_credit_q == '0, clk_i, rst_ni)

endmodule
