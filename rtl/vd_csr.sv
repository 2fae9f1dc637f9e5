// =============================================================================
// vd_csr.sv : register file, commit, logs and counters
// =============================================================================

`include "vd_assert.svh"

module vd_csr
  import vd_pkg::*;
  import vd_reg_pkg::*;
  import vd_csr_pkg::*;
(
    // APB4 slave
    input  logic        pclk_i,
    input  logic        presetn_i,
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [15:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,

    // Core clock domain
    input logic clk_i,
    input logic rst_ni,

    // Configuration and quiesce
    output cfg_t                      cfg_o,
    output logic                      stop_o,
    input  logic                      drained_i,
    output maint_req_t [NumRanks-1:0] maint_o,
    input  logic       [NumRanks-1:0] maint_ack_i,
    output logic       [NumRanks-1:0] hold_o,
    output logic       [NumRanks-1:0] hold_next_o,
    output logic                      dram_reset_n_o,
    output logic                      dram_ready_o,

    // Init player
    output logic                               init_start_o,
    input  logic                               init_busy_i,
    input  logic                               init_done_i,
    input  logic [               NumRanks-1:0] init_cke_up_i,
    output logic [               NumRanks-1:0] rank_down_o,
    input  logic [$clog2(2 * InitEntries)-1:0] init_rd_addr_i,
    output logic [                       31:0] init_rd_data_o,

    // Events
    input  decerr_log_t [NumPorts-1:0] decerr_i,
    input  ecc_log_t                   ecc_i,
    input  logic                       rd_sync_loss_i,
    input  lat_event_t                 lat_i,
    input  issue_t                     cas_issue_i,
    output logic                       irq_o
);

  localparam word_t WordId = RegId[15:2];
  localparam word_t WordCtrl = RegCtrl[15:2];
  localparam word_t WordStatus = RegStatus[15:2];
  localparam word_t WordIrqStatus = RegIrqStatus[15:2];
  localparam word_t WordIrqEnable = RegIrqEnable[15:2];
  localparam word_t WordCfgFirst = RegRankRole[15:2];
  localparam word_t WordCfgEnd = RegDecerrLog0[15:2];
  localparam word_t WordInit = RegInitTable[15:2];
  localparam word_t WordInitEnd = word_t'((32'(RegInitTable) + 8 * InitEntries) >> 2);

  localparam int unsigned NumIrqs = 6;
  localparam int unsigned InitWords = 2 * InitEntries;
  localparam int unsigned InitAddrWidth = $clog2(InitWords);

  // PPROT carries no meaning for this register file
  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

  // ===========================================================================
  // APB half of the handshake
  // ===========================================================================
  logic     req;
  logic     link;
  csr_req_t req_data;
  logic     alive_q;
  logic     ready_q;
  logic     ack_q;
  csr_rsp_t rsp_q;
  logic     req_sync;
  logic     link_sync;
  logic     down;
  logic     down_sync;

  vd_csr_apb u_apb (
    .pclk_i      (pclk_i),
    .presetn_i   (presetn_i),
    .psel_i      (psel_i),
    .penable_i   (penable_i),
    .pwrite_i    (pwrite_i),
    .paddr_i     (paddr_i),
    .pwdata_i    (pwdata_i),
    .pstrb_i     (pstrb_i),
    .pready_o    (pready_o),
    .prdata_o    (prdata_o),
    .pslverr_o   (pslverr_o),
    .req_o       (req),
    .link_o      (link),
    .down_o      (down),
    .req_data_o  (req_data),
    .core_alive_i(alive_q),
    .core_ready_i(ready_q),
    .link_seen_i (link_sync),
    .ack_i       (ack_q),
    .rsp_data_i  (rsp_q)
  );

  // ===========================================================================
  // Core half of the handshake
  // ===========================================================================
  // Both lines read as set after a core reset. A request raised before the
  // reset is then taken only after the line has been seen low, and a low
  // link_sync returned to the APB side is always a real sample.
  vd_sync #(
    .Width     (1),
    .ResetValue(1'b1)
  ) u_sync_req (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (req),
    .q_o   (req_sync)
  );

  vd_sync #(
    .Width     (1),
    .ResetValue(1'b1)
  ) u_sync_link (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (link),
    .q_o   (link_sync)
  );

  // Reads as clear after a core reset, so a high value is a sample taken
  // since the reset.
  vd_sync #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_sync_down (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (down),
    .q_o   (down_sync)
  );

  typedef enum logic [1:0] {
    AccIdle,
    AccDecode,
    AccExec,
    AccAck
  } acc_state_e;

  acc_state_e        acc_state_q;
  csr_req_t          acc_q;
  word_t             word_q;
  logic       [31:0] wmask;
  logic       [31:0] wdata_q;
  logic              take;
  logic              exec;
  logic              exec_write;
  logic       [31:0] rdata;
  logic              err;

  // alive_q rises once the core has seen the link low and the APB side's
  // report of alive low after its reset, so the APB side cannot miss a core
  // reset however short, whatever its own reset does meanwhile. The core is
  // ready once it has also seen the link up and the request line low.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      if (!link_sync) begin
        alive_q <= alive_q || down_sync;
        ready_q <= 1'b0;
      end else if (alive_q && acc_state_q == AccIdle && !req_sync) begin
        ready_q <= 1'b1;
      end
    end
  end

  assign take = (acc_state_q == AccIdle) && ready_q && link_sync && req_sync;
  assign exec = (acc_state_q == AccExec);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_state_q <= AccIdle;
      ack_q       <= 1'b0;
    end else begin
      unique case (acc_state_q)
        AccIdle: begin
          if (take) begin
            acc_state_q <= AccDecode;
          end
        end
        AccDecode: acc_state_q <= AccExec;
        AccExec: begin
          ack_q       <= 1'b1;
          acc_state_q <= AccAck;
        end
        AccAck: begin
          if (!req_sync) begin
            ack_q       <= 1'b0;
            acc_state_q <= AccIdle;
          end
        end
        default:   acc_state_q <= AccIdle;
      endcase
    end
  end

  // Request payload, held by the APB side while the request is up
  always_ff @(posedge clk_i) begin
    if (take) begin
      acc_q <= req_data;
    end
    if (acc_state_q == AccDecode) begin
      word_q  <= acc_q.addr[15:2];
      wdata_q <= acc_q.wdata & wmask;
    end
  end

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      wmask[8*b+:8] = {8{acc_q.strb[b]}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (exec) begin
      rsp_q <= '{rdata: acc_q.write ? '0 : rdata, err: err};
    end
  end

  // ===========================================================================
  // Units behind the decode
  // ===========================================================================
  cfg_t                shadow;
  logic         [31:0] cfg_rdata;
  logic                cfg_hit;
  logic                cfg_we;
  logic         [31:0] log_rdata;
  logic                log_hit;
  logic                log_we;
  logic                copy;
  logic                commit_busy;
  commit_code_e        commit_code;
  logic                init_busy;
  logic                init_done;
  logic                commit_end;
  logic                init_end;
  logic                ctrl_we;
  logic                cnt_clear;
  logic                dram_busy;
  logic                dram_ready;
  logic                player_done_q;

  assign exec_write = exec && acc_q.write;

  // A configuration write during a commit is refused, so the values that were
  // checked are the ones copied.
  assign cfg_we     = exec_write && cfg_hit && !commit_busy;
  assign log_we     = exec_write && log_hit;
  assign ctrl_we    = exec_write && word_q == WordCtrl;
  assign cnt_clear  = ctrl_we && wdata_q[CtrlCntClear];

  vd_csr_cfg u_cfg (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .word_i  (word_q),
    .we_i    (cfg_we),
    .wdata_i (wdata_q),
    .wmask_i (wmask),
    .rdata_o (cfg_rdata),
    .hit_o   (cfg_hit),
    .copy_i  (copy),
    .shadow_o(shadow),
    .active_o(cfg_o)
  );

  vd_csr_commit u_commit (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .shadow_i      (shadow),
    .rank_hard_i   (cfg_o.rank_hard),
    .copy_o        (copy),
    .commit_i      (ctrl_we && wdata_q[CtrlCommit]),
    .skip_init_i   (ctrl_we && wdata_q[CtrlSkipInit]),
    .player_busy_i (init_busy_i),
    .player_done_i (init_done_i),
    .player_up_i   (init_cke_up_i),
    .stop_o        (stop_o),
    .drained_i     (drained_i),
    .maint_o       (maint_o),
    .maint_ack_i   (maint_ack_i),
    .hold_o        (hold_o),
    .hold_next_o   (hold_next_o),
    .dram_reset_n_o(dram_reset_n_o),
    .busy_o        (commit_busy),
    .code_o        (commit_code),
    .init_busy_o   (init_busy),
    .init_done_o   (init_done),
    .commit_end_o  (commit_end),
    .init_end_o    (init_end),
    .rank_down_o   (rank_down_o)
  );

  // ===========================================================================
  // Init player start and state
  // ===========================================================================
  // SKIP_INIT in the same write wins, and either sequence starts only once
  assign dram_busy = init_busy || init_busy_i;
  assign dram_ready = init_done || init_done_i;
  assign dram_ready_o = dram_ready;
  assign init_start_o = ctrl_we && wdata_q[CtrlInitStart] && !wdata_q[CtrlSkipInit]
                     && !commit_busy && !dram_busy && !dram_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      player_done_q <= 1'b0;
    end else begin
      player_done_q <= init_done_i;
    end
  end

  vd_csr_log u_log (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .decerr_i      (decerr_i),
    .ecc_i         (ecc_i),
    .rd_sync_loss_i(rd_sync_loss_i),
    .lat_i         (lat_i),
    .cas_issue_i   (cas_issue_i),
    .cnt_clear_i   (cnt_clear),
    .word_i        (word_q),
    .clear_i       (log_we && wdata_q[0]),
    .rdata_o       (log_rdata),
    .hit_o         (log_hit)
  );

  // ===========================================================================
  // Init table, read in the decode cycle and written in the next
  // ===========================================================================
  // The player owns the RAM port while it runs. An APB access to the table
  // that finds it running at decode or execution is refused.
  logic                     init_sel;
  logic                     init_read;
  logic                     init_write;
  logic                     init_lock_q;
  logic                     init_locked;
  logic [InitAddrWidth-1:0] init_addr;
  logic [             31:0] init_rdata;

  assign init_sel = word_q >= WordInit && word_q < WordInitEnd;
  assign init_read  = (acc_state_q == AccDecode) && !init_busy_i
                   && acc_q.addr[15:2] >= WordInit && acc_q.addr[15:2] < WordInitEnd;
  assign init_locked = init_lock_q || init_busy_i;
  assign init_write = exec_write && init_sel && !init_locked;
  assign init_addr = init_busy_i ? init_rd_addr_i : InitAddrWidth'(acc_q.addr[15:2] - WordInit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_lock_q <= 1'b0;
    end else if (acc_state_q == AccDecode) begin
      init_lock_q <= init_busy_i;
    end
  end

  vd_ram_1rw #(
    .Depth(InitWords),
    .Width(32)
  ) u_init_table (
    .clk_i  (clk_i),
    .req_i  (init_busy_i || init_read || init_write),
    .we_i   (init_write),
    .addr_i (init_addr),
    .wdata_i((init_rdata & ~wmask) | wdata_q),
    .rdata_o(init_rdata)
  );

  assign init_rd_data_o = init_rdata;

  // ===========================================================================
  // Interrupts
  // ===========================================================================
  logic [NumIrqs-1:0] irq_set;
  logic [NumIrqs-1:0] irq_status_q;
  logic [NumIrqs-1:0] irq_enable_q;
  logic               irq_q;
  logic               decerr_any;

  always_comb begin
    decerr_any = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      decerr_any |= decerr_i[p].valid;
    end
    irq_set            = '0;
    irq_set[IrqDecerr] = decerr_any;
    irq_set[IrqEccCe]  = ecc_i.valid && !ecc_i.uncorrectable && cfg_o.ecc.ce_irq_en;
    irq_set[IrqEccUe]  = ecc_i.valid && ecc_i.uncorrectable && cfg_o.ecc.ue_irq_en;
    irq_set[IrqRdSync] = rd_sync_loss_i;
    irq_set[IrqCommit] = commit_end;
    irq_set[IrqInit]   = init_end || (init_done_i && !player_done_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      if (exec_write && word_q == WordIrqStatus) begin
        irq_status_q <= (irq_status_q & ~wdata_q[NumIrqs-1:0]) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
      if (exec_write && word_q == WordIrqEnable) begin
        irq_enable_q <= (irq_enable_q & ~wmask[NumIrqs-1:0]) | wdata_q[NumIrqs-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // ===========================================================================
  // Read data and errors
  // ===========================================================================
  logic [31:0] status;

  always_comb begin
    status       = '0;
    status[0]    = commit_busy;
    status[1]    = dram_busy;
    status[2]    = dram_ready;
    status[3]    = stop_o;
    status[7:4]  = commit_code;
    status[11:8] = rank_down_o;
  end

  always_comb begin
    rdata = '0;
    err   = 1'b0;
    if (cfg_hit) begin
      rdata = cfg_rdata;
      err   = acc_q.write && commit_busy;
    end else if (log_hit) begin
      rdata = log_rdata;
    end else if (init_sel) begin
      rdata = init_locked ? '0 : init_rdata;
      err   = init_locked;
    end else begin
      unique case (word_q)
        WordId:        rdata = IdValue;
        WordCtrl:      rdata = '0;
        WordStatus:    rdata = status;
        WordIrqStatus: rdata[NumIrqs-1:0] = irq_status_q;
        WordIrqEnable: rdata[NumIrqs-1:0] = irq_enable_q;
        default:       err = 1'b1;
      endcase
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `VD_ASSERT(a_ack_in_ack_state, ack_q == (acc_state_q == AccAck), clk_i, rst_ni)
  `VD_ASSERT(a_take_when_idle, take |-> !ack_q, clk_i, rst_ni)
  `VD_ASSERT(a_ready_when_alive, ready_q |-> alive_q, clk_i, rst_ni)
  `VD_ASSERT(a_alive_after_down, $rose(alive_q) |-> $past(down_sync && !link_sync), clk_i, rst_ni)
  `VD_ASSERT(a_ack_until_release, ack_q && req_sync |=> ack_q, clk_i, rst_ni)
  `VD_ASSERT(a_ack_after_exec, $rose(ack_q) |-> $past(exec), clk_i, rst_ni)
  `VD_ASSERT(a_one_unit_hit, $onehot0({cfg_hit, log_hit, init_sel}) || !exec, clk_i, rst_ni)
  `VD_ASSERT(a_cfg_window, !exec || !cfg_hit || (word_q >= WordCfgFirst && word_q < WordCfgEnd),
             clk_i, rst_ni)
  `VD_ASSERT(a_no_cfg_write_in_commit, !(cfg_we && commit_busy), clk_i, rst_ni)
  `VD_ASSERT(a_rsp_known, ack_q |-> !$isunknown(rsp_q.err), clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_cfg_known, cfg_o, clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_reset_n_known, dram_reset_n_o, clk_i, rst_ni)
  `VD_ASSERT(a_one_init_sequence, !(init_busy && init_busy_i), clk_i, rst_ni)
  `VD_ASSERT(a_no_table_write_in_init, !(init_write && init_busy_i), clk_i, rst_ni)

  // ===========================================================================
  // Cover points
  // ===========================================================================
  `VD_COVER(c_decerr_irq, irq_set[IrqDecerr] && irq_enable_q[IrqDecerr], clk_i, rst_ni)
  `VD_COVER(c_ce_log_irq, irq_set[IrqEccCe] && irq_enable_q[IrqEccCe], clk_i, rst_ni)
  `VD_COVER(c_ue_log_irq, irq_set[IrqEccUe] && irq_enable_q[IrqEccUe], clk_i, rst_ni)
  `VD_COVER(c_rd_sync_irq, irq_set[IrqRdSync] && irq_enable_q[IrqRdSync], clk_i, rst_ni)

endmodule
