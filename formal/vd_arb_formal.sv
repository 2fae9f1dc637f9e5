// =============================================================================
// vd_arb_formal.sv : formal harness of the scheduling core
// =============================================================================

module vd_arb_formal
  import vd_pkg::*;
#(
  parameter bit SoftRank = 1'b0  // rank 3 soft, with unconstrained candidates
) (
    input logic clk_i,

    // Next head of each requestor, taken when its slot is free
    input logic [NumPorts-1:0]      next_valid_i,
    input logic [NumPorts-1:0][1:0] next_kind_i,   // PRE, ACT, RD, WR
    input logic [NumPorts-1:0]      next_group_i,

    // Soft candidates of rank 3
    input logic  [1:0] soft_cas_valid_i,
    input logic  [1:0] soft_cas_wr_i,
    input logic  [1:0] soft_pa_valid_i,
    input logic  [1:0] soft_pa_act_i,
    input bank_t [3:0] soft_bank_i,
    input slot_t [1:0] soft_slot_i
);

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) first_q <= 1'b0;
  assign rst_n = !first_q;

  // ===========================================================================
  // Configuration: hard ranks of two requestors, a small timing set
  // ===========================================================================
  // Every limit fits 3-bit counters and CL - CWL <= tRTR. The bank limits
  // are as long as the counters allow, so that soft commands to one bank in
  // nearby cycles meet them. tRC is below tRAS + tRP here, which the rules
  // check apart.
  localparam vd_reg_pkg::timing_t Timing = '{
      cl: 8'd3,
      cwl: 8'd2,
      rcd: 8'd6,
      rp: 8'd6,
      ras: 8'd7,
      rc: 8'd8,
      rtp: 8'd4,
      wr: 8'd2,
      ccd_s: 8'd4,
      ccd_l: 8'd5,
      rrd_s: 8'd2,
      rrd_l: 8'd3,
      faw: 8'd8,
      wtr_s: 8'd1,
      wtr_l: 8'd2,
      rtw: 8'd7,
      rtr: 8'd1,
      rfc: 10'd8,
      refi: 16'd0,
      xp: 8'd3,
      cke: 8'd3,
      ckesr: 8'd4,
      rdpden: 8'd8,
      wrpden: 8'd8,
      xs: 11'd8,
      xsdll: 11'd8,
      mod: 8'd4,
      mrd: 8'd4,
      zqcs: 8'd8
  };

  function automatic vd_reg_pkg::cfg_t formal_cfg();
    vd_reg_pkg::cfg_t c;
    c                   = '0;
    c.rank_hard         = SoftRank ? 4'b0111 : 4'b1111;
    c.timing            = Timing;
    c.soft_map.rank_tbl = '{default: 2'd3};
    for (int p = 0; p < NumPorts; p++) begin
      c.port[p].enable = 1'b1;
      c.port[p].hard   = !(SoftRank && p / 2 == 3);
      c.port[p].rank   = rank_t'(p / 2);
    end
    return c;
  endfunction

  localparam vd_reg_pkg::cfg_t Cfg = formal_cfg();

  vd_reg_pkg::cfg_t cfg;

  assign cfg = Cfg;

  // ===========================================================================
  // Requestors: a head holds until it issues, and follows its banks' state
  // ===========================================================================
  // Each requestor owns two banks, one in bank group 0 and one in group 1.
  cand_t [NumPorts-1:0]      head_q;
  logic  [NumPorts-1:0][1:0] open_q;
  issue_t cas_issue, pa_issue;
  logic [NumPorts-1:0] issued;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      issued[p] = (cas_issue.valid && cas_issue.src == SrcHard &&
                   cas_issue.id == PoolIdxWidth'(p)) ||
                  (pa_issue.valid && pa_issue.src == SrcHard && pa_issue.id == PoolIdxWidth'(p));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      head_q <= '0;
      open_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (pa_issue.valid && pa_issue.src == SrcHard && pa_issue.id == PoolIdxWidth'(p)) begin
          open_q[p][pa_issue.bg[0]] <= (pa_issue.cmd == CmdAct);
        end
        if (!head_q[p].valid || issued[p]) begin
          head_q[p] <= '0;
          head_q[p].valid <= next_valid_i[p];
          head_q[p].cmd   <= (next_kind_i[p] == 2'd0) ? CmdPre :
                             (next_kind_i[p] == 2'd1) ? CmdAct :
                             (next_kind_i[p] == 2'd2) ? CmdRd : CmdWr;
          head_q[p].rank <= rank_t'(p / 2);
          head_q[p].bg <= bg_t'(next_group_i[p]);
          head_q[p].ba <= ba_t'(2 * (p % 2));
          head_q[p].tag.port <= port_t'(p);
        end
      end
    end
  end

  // A new head matches its bank: ACT to a closed bank, PRE, RD and WR to an
  // open one. The bank state seen here already counts the command that frees
  // the slot.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      logic open_next;
      open_next = open_q[p][next_group_i[p]];
      if (SoftRank && p / 2 == 3) assume (!next_valid_i[p]);
      if (pa_issue.valid && pa_issue.src == SrcHard && pa_issue.id == PoolIdxWidth'(p) &&
          pa_issue.bg[0] == next_group_i[p]) begin
        open_next = (pa_issue.cmd == CmdAct);
      end
      if (rst_n && next_valid_i[p]) begin
        assume ((next_kind_i[p] == 2'd1) ? !open_next : open_next);
      end
    end
  end

  // ===========================================================================
  // Soft rank: any RD or WR and any PRE or ACT to four of its banks
  // ===========================================================================
  // The arbiter must keep every command legal whatever the soft scheduler
  // offers, including the same bank in consecutive cycles.
  cand_t [NumRanks-1:0][1:0] soft_cas, soft_pa;

  always_comb begin
    soft_cas = '0;
    soft_pa  = '0;
    if (SoftRank) begin
      for (int k = 0; k < 2; k++) begin
        soft_cas[3][k].valid    = soft_cas_valid_i[k];
        soft_cas[3][k].cmd      = soft_cas_wr_i[k] ? CmdWr : CmdRd;
        soft_cas[3][k].rank     = rank_t'(3);
        soft_cas[3][k].bg       = {1'b0, soft_bank_i[k][2]};
        soft_cas[3][k].ba       = {1'b0, soft_bank_i[k][0]};
        soft_cas[3][k].tag.port = port_t'(6);
        soft_cas[3][k].tag.slot = soft_slot_i[k];
        soft_pa[3][k].valid     = soft_pa_valid_i[k];
        soft_pa[3][k].cmd       = soft_pa_act_i[k] ? CmdAct : CmdPre;
        soft_pa[3][k].rank      = rank_t'(3);
        soft_pa[3][k].bg        = {1'b0, soft_bank_i[2+k][2]};
        soft_pa[3][k].ba        = {1'b0, soft_bank_i[2+k][0]};
      end
    end
  end

`ifdef VD_SOFT_OPEN_CAS
  // Soft CAS candidates only to banks that the evaluation sees open
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      if (SoftRank && soft_cas_valid_i[k]) begin
        assume (u_arb.u_timing.u_state.open_now[3][{
          1'b0, soft_bank_i[k][2], 1'b0, soft_bank_i[k][0]
        }]);
      end
    end
  end
`endif

  // ===========================================================================
  // Power-down exit on every rank, then no maintenance
  // ===========================================================================
  logic [NumRanks-1:0] awake_q, maint_ack;
  maint_req_t [NumRanks-1:0] maint;

  always_ff @(posedge clk_i) begin
    if (!rst_n) awake_q <= '0;
    else awake_q <= awake_q | maint_ack;
  end

  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      maint[r]       = '0;
      maint[r].valid = !awake_q[r];
      maint[r].cmd   = CmdPdx;
    end
  end

  // ===========================================================================
  // Unit and properties
  // ===========================================================================
  rank_t [NumPorts-1:0] rank_table;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) rank_table[p] = rank_t'(p / 2);
  end

  vd_arb #(
    .CntWidth    (3),
    .LongCntWidth(3)
  ) u_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .cfg_i      (cfg),
    .hard_i     (head_q),
    .soft_cas_i (soft_cas),
    .soft_pa_i  (soft_pa),
    .maint_i    (maint),
    .hold_i     ('0),
    .scrub_i    ('0),
    .rd_block_i (1'b0),
    .cas_count_o(),
    .issued_o   ()
  );

  // Decisions in the cycle they are made, which the unit keeps inside
  assign cas_issue = u_arb.cas_issue;
  assign pa_issue  = u_arb.pa_issue;
  assign maint_ack = u_arb.maint_ack;

  vd_arb_props #(
    .TimeWidth(8),
    .TimeStart(64),
    .AgeWidth (4),
    .WaitWidth(6)
  ) u_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .timing_i     (Timing),
    .rank_of_i    (rank_table),
    .hard_i       (head_q),
    .cas_issue_i  (cas_issue),
    .pa_issue_i   (pa_issue),
    .check_gap_i  (!SoftRank),
    .check_bound_i(1'b1)
  );

  // ===========================================================================
  // Wait limits against the reference model
  // ===========================================================================
  // The checker computes its limits from the timing set. They must equal the
  // CAS waits that the reference model derives for this configuration.
  function automatic int ref_wait(input int unsigned rank, input logic write);
    vd_ref_pkg::bound_terms_t terms;
    terms = vd_ref_pkg::bound_terms(Cfg, rank);
    return write ? (terms.c_wr + terms.d + 3) / 4 : (terms.c_rd + 3) / 4;
  endfunction

  logic [NumRanks-1:0] limit_match;

  for (genvar r = 0; r < NumRanks; r++) begin : g_ref
    localparam int WaitRd = ref_wait(r, 1'b0);
    localparam int WaitWr = ref_wait(r, 1'b1);

    assign limit_match[r] = !Cfg.rank_hard[r] ||
        (u_props.wait_rd_limit[r] == WaitRd && u_props.wait_wr_limit[r] == WaitWr);
  end

  // Checked by the bounded tasks, so each unbounded proof keeps its own
`ifndef VD_WAIT_PROOF
`ifndef VD_ORDER_PROOF
`ifndef VD_COVER_ONLY
  always @(posedge clk_i) if (rst_n) p_wait_ref : assert (&limit_match);
`endif
`endif
`endif

  // ===========================================================================
  // Reachability
  // ===========================================================================
  logic [NumRanks-1:0] cas_rank_q;
  logic                cas_q;
  logic wait_8, wait_12;

  always_comb begin
    wait_8  = 1'b0;
    wait_12 = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (u_props.entered_q[p] && u_props.wait_q[p] >= 8) wait_8 = 1'b1;
      if (u_props.entered_q[p] && u_props.wait_q[p] >= 12) wait_12 = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    cas_q      <= cas_issue.valid;
    cas_rank_q <= cas_issue.valid ? (NumRanks'(1) << cas_issue.rank) : '0;
  end

  // The wait_cover task shows how long a queued CAS can be held from reset.
  // The cover tasks show that the commands of interest are reached, and the
  // first CAS gives the step from which the bounded proofs check CAS issue.
`ifdef VD_WAIT_COVER
  always @(posedge clk_i) begin
    if (rst_n) begin
      c_wait_8 : cover (wait_8);
      c_wait_12 : cover (wait_12);
    end
  end
`elsif VD_FIRST_CAS_COVER
  always @(posedge clk_i) begin
    if (rst_n) begin
      c_first_cas : cover (cas_issue.valid);
    end
  end
`else
  always @(posedge clk_i) begin
    if (rst_n) begin
      c_cas_and_act : cover (cas_issue.valid && pa_issue.valid && pa_issue.cmd == CmdAct);
      c_same_rank_next : cover (cas_issue.valid && cas_rank_q[cas_issue.rank]);
      c_other_rank_next : cover (cas_issue.valid && cas_q && !cas_rank_q[cas_issue.rank]);
      c_soft_cas : cover (cas_issue.valid && cas_issue.src == SrcSoft);
    end
  end
`endif

endmodule
