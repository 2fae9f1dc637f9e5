// =============================================================================
// vd_init.sv : init table player and PHY handoff
// =============================================================================

`include "vd_assert.svh"

module vd_init
  import vd_pkg::*;
#(
  localparam int unsigned TableAddrWidth = $clog2(2 * vd_reg_pkg::InitEntries)
) (
    input logic clk_i,
    input logic rst_ni,

    // Start and state, from and to the register file, and the ranks the
    // active configuration uses
    input  logic                start_i,
    input  logic [NumRanks-1:0] used_i,
    output logic                busy_o,
    output logic                done_o,
    output logic [NumRanks-1:0] cke_up_o,

    // Init table, read data one cycle after the address
    output logic [TableAddrWidth-1:0] table_addr_o,
    input  logic [              31:0] table_data_i,

    // Arbiter
    output maint_req_t [NumRanks-1:0] maint_o,
    input  logic       [NumRanks-1:0] maint_ack_i,
    output logic       [NumRanks-1:0] hold_o,
    output logic                      dram_reset_n_o,

    // DFI status and PHY master. Read data, update and low-power fields
    // belong to other units.
    /* verilator lint_off UNUSEDSIGNAL */
    input  vd_dfi_pkg::dfi_in_t dfi_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                init_start_o,
    output logic                phymstr_ack_o
);

  localparam int unsigned EntryWidth = $clog2(vd_reg_pkg::InitEntries);
  localparam int unsigned WaitWidth = 24;
  localparam int unsigned MrsWidth = 14;

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [WaitWidth-1:0] count_t;

  typedef enum logic [2:0] {
    OpEnd   = 3'd0,
    OpWait  = 3'd1,
    OpReset = 3'd2,
    OpCke   = 3'd3,
    OpMrs   = 3'd4,
    OpZqcl  = 3'd5,
    OpPrea  = 3'd6,
    OpRef   = 3'd7
  } op_e;

  // Word 0 of a table entry. Word 1 holds the wait time or the MRS value.
  typedef struct packed {
    logic [12:0]         reserved2;
    logic [2:0]          mr;
    logic [6:0]          reserved1;
    logic                level;
    logic [NumRanks-1:0] ranks;
    logic                reserved0;
    op_e                 op;
  } word0_t;

  typedef enum logic [3:0] {
    InitIdle      = 4'd0,
    InitBoot      = 4'd1,
    InitPhy       = 4'd2,
    InitRead0     = 4'd3,
    InitRead1     = 4'd4,
    InitDecode    = 4'd5,
    InitWait      = 4'd6,
    InitCmd       = 4'd7,
    InitQuiet     = 4'd8,
    InitHandPrea  = 4'd9,
    InitHandSre   = 4'd10,
    InitHandQuiet = 4'd11,
    InitHandAck   = 4'd12,
    InitHandSrx   = 4'd13,
    InitWake      = 4'd14
  } init_state_e;

  // The last command must be on the DFI before the PHY master is sampled
  // or acknowledged.
  localparam count_t QuietCycles = count_t'(CmdDelay + 1);

  // ===========================================================================
  // PHY inputs
  // ===========================================================================
  logic complete_q;
  logic master_q;
  logic master_self_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_q    <= 1'b0;
      master_q      <= 1'b0;
      master_self_q <= 1'b0;
    end else begin
      complete_q    <= dfi_i.init_complete;
      master_q      <= dfi_i.phymstr_req;
      master_self_q <= dfi_i.phymstr_state_sel;
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  init_state_e                state_q;
  init_state_e                state_d;
  entry_t                     entry_q;
  entry_t                     entry_d;
  logic                       word_q;
  logic                       word_d;
  word0_t                     word0_q;
  word0_t                     word0_d;
  count_t                     count_q;
  count_t                     count_d;
  logic        [NumRanks-1:0] mask_q;
  logic        [NumRanks-1:0] mask_d;
  logic        [NumRanks-1:0] up_q;
  logic        [NumRanks-1:0] up_d;
  logic        [NumRanks-1:0] wake_q;
  logic        [NumRanks-1:0] wake_d;
  cmd_e                       cmd_q;
  cmd_e                       cmd_d;
  logic        [MrsWidth-1:0] value_q;
  logic        [MrsWidth-1:0] value_d;
  logic                       busy_q;
  logic                       busy_d;
  logic                       done_q;
  logic                       done_d;
  logic                       reset_n_q;
  logic                       reset_n_d;
  logic                       seen_low_q;
  logic                       seen_low_d;
  logic                       self_q;
  logic                       self_d;
  logic                       start_q;
  logic                       start_d;
  logic                       ack_q;
  logic                       ack_d;

  word0_t                     word0;
  logic        [NumRanks-1:0] acked;
  logic                       last_entry;
  logic                       grant;

  assign word0      = word0_t'(table_data_i);
  assign acked      = maint_ack_i & mask_q;
  assign last_entry = (entry_q == entry_t'(vd_reg_pkg::InitEntries - 1));
  assign grant      = master_q && (SelfRefresh || !master_self_q);

  function automatic cmd_e op_cmd(input op_e op);
    unique case (op)
      OpCke:   return CmdPdx;
      OpMrs:   return CmdMrs;
      OpZqcl:  return CmdZqcl;
      OpPrea:  return CmdPrea;
      OpRef:   return CmdRef;
      default: return CmdNop;
    endcase
  endfunction

  always_comb begin
    state_d    = state_q;
    entry_d    = entry_q;
    word_d     = 1'b0;
    word0_d    = word0_q;
    count_d    = count_q;
    mask_d     = mask_q & ~acked;
    up_d       = up_q;
    wake_d     = wake_q;
    cmd_d      = cmd_q;
    value_d    = value_q;
    busy_d     = busy_q;
    done_d     = done_q;
    reset_n_d  = reset_n_q;
    seen_low_d = seen_low_q;
    self_d     = self_q;
    start_d    = start_q;
    ack_d      = ack_q;

    if (cmd_q == CmdPdx) up_d = up_q | acked;

    unique case (state_q)
      InitIdle: begin
        if (start_i && !busy_q && !done_q) begin
          state_d    = InitBoot;
          busy_d     = 1'b1;
          seen_low_d = 1'b0;
          entry_d    = '0;
          up_d       = '0;
        end
      end

      // The PHY finishes its power-up initialisation first, so that the
      // next fall of init_complete answers init_start. It then raises
      // init_complete again once it is done.
      InitBoot: begin
        if (complete_q) begin
          state_d = InitPhy;
          start_d = 1'b1;
        end
      end

      InitPhy: begin
        if (!complete_q) seen_low_d = 1'b1;
        if (seen_low_q && complete_q) begin
          start_d = 1'b0;
          state_d = InitRead0;
        end
      end

      // Table entry, word 0 and then word 1
      InitRead0: begin
        state_d = InitRead1;
        word_d  = 1'b1;
      end
      InitRead1: begin
        word0_d = word0;
        state_d = InitDecode;
      end

      InitDecode: begin
        count_d = count_t'(table_data_i);
        value_d = table_data_i[MrsWidth-1:0];
        cmd_d   = op_cmd(word0_q.op);
        unique case (word0_q.op)
          OpEnd: begin
            state_d = InitQuiet;
            count_d = QuietCycles;
          end
          OpWait: state_d = InitWait;
          OpReset: begin
            reset_n_d = word0_q.level;
            state_d   = InitWait;
            count_d   = '0;
          end
          default: begin
            mask_d  = word0_q.ranks;
            state_d = InitCmd;
          end
        endcase
      end

      InitWait: begin
        if (count_q != '0) begin
          count_d = count_q - count_t'(1);
        end else if (last_entry) begin
          state_d = InitQuiet;
          count_d = QuietCycles;
        end else begin
          entry_d = entry_q + entry_t'(1);
          state_d = InitRead0;
        end
      end

      // Each rank of the mask holds its request until its own ack. The step
      // ends a cycle after the last ack.
      InitCmd: begin
        if (mask_q == '0 && last_entry) begin
          state_d = InitQuiet;
          count_d = QuietCycles;
        end else if (mask_q == '0) begin
          entry_d = entry_q + entry_t'(1);
          state_d = InitRead0;
        end
      end

      // PHY training handoff, only when the PHY asks for it
      InitQuiet: begin
        if (count_q != '0) begin
          count_d = count_q - count_t'(1);
        end else if (grant) begin
          state_d = InitHandPrea;
          self_d  = master_self_q;
          mask_d  = up_q;
          cmd_d   = CmdPrea;
        end else begin
          state_d = InitWake;
          wake_d  = used_i & ~up_q;
          cmd_d   = CmdPdx;
        end
      end

      InitHandPrea: begin
        if (mask_q == '0 && self_q) begin
          state_d = InitHandSre;
          mask_d  = up_q;
          cmd_d   = CmdSre;
        end else if (mask_q == '0) begin
          state_d = InitHandQuiet;
          count_d = QuietCycles;
        end
      end

      InitHandSre: begin
        if (mask_q == '0) begin
          state_d = InitHandQuiet;
          count_d = QuietCycles;
        end
      end

      // A request withdrawn before the acknowledge ends the handoff
      InitHandQuiet: begin
        if (count_q != '0) begin
          count_d = count_q - count_t'(1);
        end else if (master_q) begin
          state_d = InitHandAck;
          ack_d   = 1'b1;
        end else begin
          state_d = InitHandAck;
        end
      end

      InitHandAck: begin
        if (!master_q) begin
          ack_d = 1'b0;
          if (self_q) begin
            state_d = InitHandSrx;
            mask_d  = up_q;
            cmd_d   = CmdSrx;
          end else begin
            state_d = InitWake;
            wake_d  = used_i & ~up_q;
            cmd_d   = CmdPdx;
          end
        end
      end

      InitHandSrx: begin
        if (mask_q == '0) begin
          state_d = InitWake;
          wake_d  = used_i & ~up_q;
          cmd_d   = CmdPdx;
        end
      end

      // A rank that the configuration uses and the table left with CKE low
      // would hold its traffic for ever, so it is woken here. Only the lowest
      // rank still asleep is offered, and the next one follows its acknowledge,
      // because the arbiter would otherwise pick the order.
      InitWake: begin
        if (mask_q == '0 && wake_q == '0) begin
          state_d = InitIdle;
          busy_d  = 1'b0;
          done_d  = 1'b1;
        end else if (mask_d == '0) begin
          mask_d = wake_q & ~(wake_q - NumRanks'(1));
          wake_d = wake_q & (wake_q - NumRanks'(1));
        end
      end

      default: state_d = InitIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= InitIdle;
      entry_q    <= '0;
      word_q     <= 1'b0;
      word0_q    <= '0;
      count_q    <= '0;
      mask_q     <= '0;
      up_q       <= '0;
      wake_q     <= '0;
      cmd_q      <= CmdNop;
      value_q    <= '0;
      busy_q     <= 1'b0;
      done_q     <= 1'b0;
      reset_n_q  <= 1'b0;
      seen_low_q <= 1'b0;
      self_q     <= 1'b0;
      start_q    <= 1'b0;
      ack_q      <= 1'b0;
    end else begin
      state_q    <= state_d;
      entry_q    <= entry_d;
      word_q     <= word_d;
      word0_q    <= word0_d;
      count_q    <= count_d;
      mask_q     <= mask_d;
      up_q       <= up_d;
      wake_q     <= wake_d;
      cmd_q      <= cmd_d;
      value_q    <= value_d;
      busy_q     <= busy_d;
      done_q     <= done_d;
      reset_n_q  <= reset_n_d;
      seen_low_q <= seen_low_d;
      self_q     <= self_d;
      start_q    <= start_d;
      ack_q      <= ack_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  // MRS selects its mode register with BG0, BA1 and BA0. The power unit
  // registers the request, so an acknowledge from the issue register takes
  // it away in its own cycle.
  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      maint_o[r]       = '0;
      maint_o[r].valid = mask_q[r] && !acked[r];
      maint_o[r].cmd   = maint_o[r].valid ? cmd_q : CmdNop;
      if (maint_o[r].valid && cmd_q == CmdMrs) begin
        maint_o[r].bg  = bg_t'(word0_q.mr[2]);
        maint_o[r].ba  = word0_q.mr[1:0];
        maint_o[r].row = row_t'(value_q);
      end
    end
  end

  assign table_addr_o   = {entry_q, word_q};
  assign hold_o         = {NumRanks{busy_q}};
  assign busy_o         = busy_q;
  assign done_o         = done_q;
  assign cke_up_o       = up_q;
  assign dram_reset_n_o = reset_n_q;
  assign init_start_o   = start_q;
  assign phymstr_ack_o  = ack_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  for (genvar r = 0; r < NumRanks; r++) begin : g_assert
    `VD_ASSERT_HANDSHAKE(a_maint, mask_q[r], maint_ack_i[r], {cmd_q, word0_q.mr, value_q}, clk_i,
                         rst_ni)
    `VD_ASSERT(a_ack_when_asked, maint_ack_i[r] |-> mask_q[r], clk_i, rst_ni)
  end

  `VD_ASSERT(a_busy_not_done, !(busy_q && done_q), clk_i, rst_ni)
  `VD_ASSERT(a_requests_while_busy, mask_q != '0 |-> busy_q, clk_i, rst_ni)
  `VD_ASSERT(a_start_only_phy, start_q |-> state_q == InitPhy, clk_i, rst_ni)
  `VD_ASSERT(a_start_after_boot, $rose(start_q) |-> $past(complete_q), clk_i, rst_ni)
  `VD_ASSERT(a_no_command_in_ack, ack_q |-> mask_q == '0, clk_i, rst_ni)
  `VD_ASSERT(a_ack_on_request, $rose(ack_q) |-> master_q, clk_i, rst_ni)
  `VD_ASSERT(a_done_sticky, done_q |=> done_q, clk_i, rst_ni)
  `VD_ASSERT(a_wake_one_rank, state_q == InitWake |-> $onehot0(mask_q), clk_i, rst_ni)
  `VD_ASSERT(a_wake_in_order, mask_q != '0 |-> (wake_q & (mask_q - NumRanks'(1))) == '0, clk_i,
             rst_ni)
  `VD_ASSERT(a_wake_only_at_end, wake_q != '0 |-> state_q == InitWake, clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_state_known, state_q, clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_reset_n_known, dram_reset_n_o, clk_i, rst_ni)

endmodule
