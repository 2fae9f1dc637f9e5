// =============================================================================
// vd_axi_port_order.sv : per-ID response order of the trackers
// =============================================================================

`include "vd_assert.svh"

module vd_axi_port_order
  import vd_axi_pkg::id_t;
  import vd_axi_port_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic     alloc_i,
    input tracker_t alloc_index_i,
    input id_t      alloc_id_i,

    input logic     release_i,
    input tracker_t release_index_i,

    output logic [NumTrackers-1:0] head_o,
    output id_t  [NumTrackers-1:0] id_o
);

  // Each tracker links to the next younger tracker of its ID. The oldest of
  // an ID is the head and may respond; releasing it promotes its successor.
  logic     [NumTrackers-1:0] used_q;
  logic     [NumTrackers-1:0] head_q;
  logic     [NumTrackers-1:0] tail_q;
  logic     [NumTrackers-1:0] linked_q;
  tracker_t                   next_q   [NumTrackers];
  id_t      [NumTrackers-1:0] id_q;
  logic     [NumTrackers-1:0] match;

  // ---------------------------------------------------------------------------
  // Youngest tracker of the new ID
  // ---------------------------------------------------------------------------
  // A tail released in this cycle is left out, so the new tracker becomes the
  // head at once.
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      match[t] = used_q[t] && tail_q[t] && (id_q[t] == alloc_id_i)
               && !(release_i && release_index_i == tracker_t'(t));
    end
  end

  // ---------------------------------------------------------------------------
  // Chains
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q   <= '0;
      head_q   <= '0;
      tail_q   <= '0;
      linked_q <= '0;
      id_q     <= '0;
      for (int t = 0; t < NumTrackers; t++) begin
        next_q[t] <= '0;
      end
    end else begin
      if (release_i) begin
        used_q[release_index_i]   <= 1'b0;
        head_q[release_index_i]   <= 1'b0;
        tail_q[release_index_i]   <= 1'b0;
        linked_q[release_index_i] <= 1'b0;
        if (linked_q[release_index_i]) begin
          head_q[next_q[release_index_i]] <= 1'b1;
        end
      end

      if (alloc_i) begin
        for (int t = 0; t < NumTrackers; t++) begin
          if (match[t]) begin
            tail_q[t]   <= 1'b0;
            linked_q[t] <= 1'b1;
            next_q[t]   <= alloc_index_i;
          end
        end
        used_q[alloc_index_i]   <= 1'b1;
        head_q[alloc_index_i]   <= !(|match);
        tail_q[alloc_index_i]   <= 1'b1;
        linked_q[alloc_index_i] <= 1'b0;
        id_q[alloc_index_i]     <= alloc_id_i;
      end
    end
  end

  assign head_o = head_q;
  assign id_o   = id_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `VD_ASSERT_ONEHOT0(a_one_tail_per_id, match, clk_i, rst_ni)
  `VD_ASSERT(a_alloc_free, alloc_i |-> !used_q[alloc_index_i], clk_i, rst_ni)
  `VD_ASSERT(a_release_used, release_i |-> used_q[release_index_i], clk_i, rst_ni)
  `VD_ASSERT(a_release_in_order, release_i |-> head_q[release_index_i], clk_i, rst_ni)
  `VD_ASSERT(a_head_used, (head_q & ~used_q) == '0, clk_i, rst_ni)
  `VD_ASSERT(a_no_alloc_release_clash, alloc_i && release_i |-> alloc_index_i != release_index_i,
             clk_i, rst_ni)

endmodule
