// =============================================================================
// vd_dfi_rd.sv : DFI read enable, read data alignment and sync check
// =============================================================================

`include "vd_assert.svh"

module vd_dfi_rd
  import vd_pkg::*;
  import vd_dfi_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic [5:0] trddata_en_i,
    input logic [6:0] tphy_rdlat_i,

    // Read CAS in the issue register, one cycle after its decision
    input logic   rd_valid_i,
    input phase_t rd_phase_i,

    // PHY read data, raw
    input dfi_rd_t [NumPhases-1:0] dfi_rd_i,

    // Read enable group, registered
    output dfi_rden_t [NumPhases-1:0] rden_o,

    // Lines and sync status to the data path and arbiter
    output dfi_line_t rd_line_o,
    output logic      rd_sync_loss_o,
    output logic      rd_block_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================
  // Output slots feed the DFI register. Processing slots line up with the
  // registered PHY inputs, one cycle after the DFI cycle they describe.
  localparam int unsigned OutBase = CmdDelay - 3;
  localparam int unsigned ProcBase = CmdDelay - 1;
  localparam int unsigned RdEnMax = 63;
  localparam int unsigned RdLatMax = 127;
  localparam int unsigned RdenSlots = OutBase + ((2 * (NumPhases - 1) + RdEnMax) >> 2) + 1;
  localparam int unsigned ProcSpan = (2 * (NumPhases - 1) + RdEnMax + RdLatMax) >> 2;
  localparam int unsigned ProcSlots = ProcBase + ProcSpan + 1;
  localparam int unsigned PendingWidth = $clog2(ProcSlots + 1);
  localparam int unsigned QuietWidth = 6;

  typedef enum logic [2:0] {
    RdLearn,
    RdLearnWait,
    RdConfirm,
    RdLocked,
    RdBlocked
  } rd_mode_e;

  typedef struct packed {
    logic [NumPhases-1:0] first;  // first rddata_en phase of a read
    logic [NumPhases-1:0] data;   // data phase at the learned latency
    logic [NumPhases-1:0] last;   // last legal nCK of a read's data
  } proc_slot_t;

  rd_mode_e                 mode_q;
  rd_mode_e                 mode_d;
  logic     [          6:0] lat_q;

  // ===========================================================================
  // Read enable schedule
  // ===========================================================================
  logic     [NumPhases-1:0] rden_q       [RdenSlots];
  logic     [NumPhases-1:0] rden_d       [RdenSlots];
  logic     [          6:0] rden_start;
  logic     [          7:0] rden_window;
  logic                     rden_collide;

  assign rden_start  = 7'(rd_phase_i) + 7'(trddata_en_i);
  assign rden_window = 8'h0f << rden_start[1:0];

  always_comb begin
    rden_collide = 1'b0;
    for (int i = 0; i < RdenSlots; i++) begin
      rden_d[i] = (i + 1 < RdenSlots) ? rden_q[i+1] : '0;
      for (int w = 0; w < 2; w++) begin
        if (rd_valid_i && (i == OutBase + int'(rden_start[6:2]) + w)) begin
          rden_collide = rden_collide || ((rden_d[i] & rden_window[4*w+:NumPhases]) != '0);
          rden_d[i]    = rden_d[i] | rden_window[4*w+:NumPhases];
        end
      end
    end
  end

  // ===========================================================================
  // Processing schedule
  // ===========================================================================
  // The expected data phases are placed only once the latency is learned.
  proc_slot_t       proc_q       [ProcSlots];
  proc_slot_t       proc_d       [ProcSlots];
  logic       [7:0] data_start;
  logic       [7:0] last_at;
  logic       [7:0] data_window;
  logic             data_insert;
  logic             proc_collide;

  assign data_start  = 8'(rden_start) + 8'(lat_q);
  assign last_at     = 8'(rden_start) + 8'(tphy_rdlat_i) + 8'd3;
  assign data_window = 8'h0f << data_start[1:0];
  assign data_insert = rd_valid_i && (mode_q == RdLocked);

  always_comb begin
    proc_collide = 1'b0;
    for (int i = 0; i < ProcSlots; i++) begin
      proc_d[i] = (i + 1 < ProcSlots) ? proc_q[i+1] : '0;
      if (rd_valid_i && (i == ProcBase + int'(rden_start[6:2]))) begin
        proc_d[i].first[rden_start[1:0]] = 1'b1;
      end
      if (rd_valid_i && (i == ProcBase + int'(last_at[7:2]))) begin
        proc_collide                 = proc_collide || proc_d[i].last[last_at[1:0]];
        proc_d[i].last[last_at[1:0]] = 1'b1;
      end
      for (int w = 0; w < 2; w++) begin
        if (data_insert && (i == ProcBase + int'(data_start[7:2]) + w)) begin
          proc_collide   = proc_collide || ((proc_d[i].data & data_window[4*w+:NumPhases]) != '0);
          proc_d[i].data = proc_d[i].data | data_window[4*w+:NumPhases];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < RdenSlots; i++) begin
        rden_q[i] <= '0;
      end
      for (int i = 0; i < ProcSlots; i++) begin
        proc_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < RdenSlots; i++) begin
        rden_q[i] <= rden_d[i];
      end
      for (int i = 0; i < ProcSlots; i++) begin
        proc_q[i] <= proc_d[i];
      end
    end
  end

  // ===========================================================================
  // PHY input register
  // ===========================================================================
  logic [NumPhases-1:0]                   in_valid_q;
  logic [NumPhases-1:0][DfiDataWidth-1:0] in_data_q;
  logic                                   in_load;

  always_comb begin
    in_load = 1'b0;
    for (int q = 0; q < NumPhases; q++) begin
      in_load |= dfi_rd_i[q].rddata_valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= '0;
    end else begin
      for (int q = 0; q < NumPhases; q++) begin
        in_valid_q[q] <= dfi_rd_i[q].rddata_valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < NumPhases; q++) begin
      if (in_load && dfi_rd_i[q].rddata_valid) begin
        in_data_q[q] <= dfi_rd_i[q].rddata;
      end
    end
  end

  // ===========================================================================
  // Line assembly
  // ===========================================================================
  // Valid phases are taken in order as beat pairs. A cycle can finish one
  // line and start the next.
  logic [          1:0]                   count_q;
  logic [          1:0]                   count_next;
  logic [NumPhases-1:0][DfiDataWidth-1:0] asm_q;
  logic [NumPhases-1:0][DfiDataWidth-1:0] asm_next;
  logic [NumPhases-1:0][DfiDataWidth-1:0] line_next;
  logic                                   complete;
  logic [NumPhases-1:0][             2:0] position;

  always_comb begin
    logic [2:0] taken;
    taken = 3'(count_q);
    for (int q = 0; q < NumPhases; q++) begin
      position[q] = taken;
      taken       = taken + 3'(in_valid_q[q]);
    end
    complete   = (taken >= 3'd4);
    count_next = taken[1:0];

    line_next  = asm_q;
    asm_next   = asm_q;
    for (int q = 0; q < NumPhases; q++) begin
      if (in_valid_q[q] && !position[q][2]) begin
        line_next[position[q][1:0]] = in_data_q[q];
      end
    end
    for (int q = 0; q < NumPhases; q++) begin
      if (in_valid_q[q] && (position[q][2] || !complete)) begin
        asm_next[position[q][1:0]] = in_data_q[q];
      end
    end
  end

  // ===========================================================================
  // Sync check
  // ===========================================================================
  // The first read after reset or after a loss runs alone. Its data sets the
  // latency that every later read must meet exactly, so a missing, late or
  // extra phase is caught before any line moves on. Its own line waits one
  // more cycle of idle rddata_valid, because a stray phase next to it could
  // not otherwise be told from data.
  proc_slot_t                    marks;
  logic                          started_q;
  logic                          started_d;
  logic       [             7:0] lat_count_q;
  logic       [             7:0] lat_count_d;
  logic       [             6:0] lat_d;
  logic                          loss;
  logic       [PendingWidth-1:0] pending_q;
  logic       [PendingWidth-1:0] pending_d;
  logic       [  QuietWidth-1:0] quiet_q;
  logic       [  QuietWidth-1:0] quiet_d;
  logic       [  QuietWidth-1:0] quiet_need;
  logic       [             7:0] quiet_cycles;

  assign marks        = proc_q[0];
  assign quiet_cycles = (8'(tphy_rdlat_i) + 8'd3) >> 2;
  assign quiet_need   = (quiet_cycles == 8'd0) ? QuietWidth'(1) : QuietWidth'(quiet_cycles);

  always_comb begin
    logic       seen_first;
    logic [1:0] first_phase;
    logic [2:0] got;

    loss        = 1'b0;
    started_d   = started_q;
    lat_d       = lat_q;
    lat_count_d = lat_count_q;
    seen_first  = started_q;
    first_phase = '0;
    got         = 3'(count_q);

    unique case (mode_q)
      RdLearn: begin
        loss = |in_valid_q;
      end

      RdLearnWait: begin
        for (int q = 0; q < NumPhases; q++) begin
          if (marks.first[q] && !seen_first) begin
            seen_first  = 1'b1;
            first_phase = 2'(q);
          end
          if (in_valid_q[q]) begin
            if (!seen_first || got == 3'd4) begin
              loss = 1'b1;
            end else begin
              if (got == 3'd0) begin
                lat_d = started_q ? 7'(lat_count_q + 8'(q)) : 7'(q - int'(first_phase));
              end
              got = got + 3'd1;
            end
          end else if (got != 3'd0 && got != 3'd4) begin
            loss = 1'b1;
          end
          if (marks.last[q] && got != 3'd4) begin
            loss = 1'b1;
          end
        end
        started_d = seen_first;
        if (started_q) begin
          lat_count_d = (lat_count_q > 8'd251) ? 8'd255 : lat_count_q + 8'd4;
        end else if (seen_first) begin
          lat_count_d = 8'd4 - 8'(first_phase);
        end
      end

      RdConfirm: begin
        loss = |in_valid_q;
      end

      RdLocked: begin
        loss = (in_valid_q != marks.data);
      end

      default: ;
    endcase
  end

  // ===========================================================================
  // Mode
  // ===========================================================================
  logic                    block_d;
  logic                    block_q;
  logic                    loss_q;
  logic                    line_valid_q;
  logic [LineEccWidth-1:0] line_data_q;
  logic                    line_load;
  logic                    asm_load;
  logic                    line_out;

  assign pending_d = pending_q + PendingWidth'(rd_valid_i) - PendingWidth'(|marks.last);
  assign line_load = complete && !loss && (mode_q == RdLocked || mode_q == RdLearnWait);
  assign asm_load  = (|in_valid_q) && !loss && (mode_q == RdLocked || mode_q == RdLearnWait);
  assign line_out  = !loss && ((complete && mode_q == RdLocked) || mode_q == RdConfirm);

  always_comb begin
    mode_d  = mode_q;
    quiet_d = '0;

    unique case (mode_q)
      RdLearn: begin
        if (rd_valid_i) begin
          mode_d = RdLearnWait;
        end
      end
      RdLearnWait: begin
        if (complete) begin
          mode_d = RdConfirm;
        end
      end
      RdConfirm: begin
        mode_d = RdLocked;
      end
      RdBlocked: begin
        if (!(|in_valid_q) && pending_d == '0) begin
          quiet_d = (quiet_q == '1) ? quiet_q : quiet_q + 1'b1;
        end
        if (quiet_d >= quiet_need) begin
          mode_d = RdLearn;
        end
      end
      default: ;
    endcase

    if (loss) begin
      mode_d = RdBlocked;
    end
  end

  assign block_d = (mode_d == RdLearnWait) || (mode_d == RdConfirm) || (mode_d == RdBlocked);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q       <= RdLearn;
      lat_q        <= '0;
      started_q    <= 1'b0;
      lat_count_q  <= '0;
      pending_q    <= '0;
      quiet_q      <= '0;
      count_q      <= '0;
      block_q      <= 1'b0;
      loss_q       <= 1'b0;
      line_valid_q <= 1'b0;
    end else begin
      mode_q       <= mode_d;
      lat_q        <= lat_d;
      started_q    <= (mode_d == RdLearnWait) ? started_d : 1'b0;
      lat_count_q  <= (mode_d == RdLearnWait) ? lat_count_d : '0;
      pending_q    <= pending_d;
      quiet_q      <= quiet_d;
      count_q      <= (!loss && (mode_q == RdLocked || mode_q == RdLearnWait)) ? count_next : '0;
      block_q      <= block_d;
      loss_q       <= loss;
      line_valid_q <= line_out;
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_load) begin
      line_data_q <= line_next;
    end
    if (asm_load) begin
      asm_q <= asm_next;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  dfi_rden_t [NumPhases-1:0] rden_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rden_out_q <= '0;
    end else begin
      for (int q = 0; q < NumPhases; q++) begin
        rden_out_q[q].rddata_en <= rden_q[0][q];
      end
    end
  end

  assign rden_o          = rden_out_q;
  assign rd_line_o.valid = line_valid_q;
  assign rd_line_o.data  = line_data_q;
  assign rd_sync_loss_o  = loss_q;

  // The learning read reaches this block a cycle after its decision, so the
  // read in the issue register holds reads itself in that cycle.
  assign rd_block_o      = block_q || (mode_q == RdLearn && rd_valid_i);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic [PendingWidth-1:0] inflight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else if (mode_q == RdBlocked) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + PendingWidth'(rd_valid_i) - PendingWidth'(line_load);
    end
  end

  `VD_ASSERT(a_no_read_while_blocked, rd_valid_i |-> !$past(rd_block_o), clk_i, rst_ni)
  `VD_ASSERT(a_line_has_read, !line_load || inflight_q != '0, clk_i, rst_ni)
  `VD_ASSERT(a_line_not_with_loss, !(rd_line_o.valid && rd_sync_loss_o), clk_i, rst_ni)
  `VD_ASSERT(a_pending_range, !(rd_valid_i && pending_q == '1), clk_i, rst_ni)
  `VD_ASSERT(a_rden_no_collision, !rden_collide, clk_i, rst_ni)
  `VD_ASSERT(a_proc_no_collision, !proc_collide, clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_valid_known, in_valid_q, clk_i, rst_ni)

  if (CmdDelay < 3) begin : g_bad_delay
    $error("schedules need a command delay of three cycles or more");
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================
  `VD_COVER(c_rd_sync_loss, rd_sync_loss_o, clk_i, rst_ni)

endmodule
