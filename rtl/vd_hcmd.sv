// =============================================================================
// vd_hcmd.sv : hard-rank front end
// =============================================================================

`include "vd_assert.svh"

module vd_hcmd
  import vd_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    // Only the CAS latencies and the port roles are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input vd_reg_pkg::cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Decoded lines from the maps
    input  dram_req_t [NumPorts-1:0] req_i,
    input  logic      [NumPorts-1:0] req_valid_i,
    output logic      [NumPorts-1:0] req_ready_o,

    // Heads with the issue register applied, the same before it for the
    // arbiter, the issue register and the RMW events
    output cand_t     [NumPorts-1:0] head_o,
    output cand_t     [NumPorts-1:0] head_early_o,
    input  issued_t                  issued_i,
    input  rmw_done_t                rmw_done_i,

    // Latency events, trace and quiesce
    output lat_event_t                lat_o,
    output logic       [NumPorts-1:0] start_o,
    output logic       [NumPorts-1:0] busy_o
);

  // ===========================================================================
  // Row table
  // ===========================================================================
  // The table takes every ACT, PRE and PREA of every rank from the issue
  // register. Readers apply the register themselves, so the effective view
  // below holds every decision up to the previous cycle. The column, tag and
  // id of the PRE/ACT play no part here.
  /* verilator lint_off UNUSEDSIGNAL */
  issue_t                              issued_pa;
  /* verilator lint_on UNUSEDSIGNAL */
  bank_t                               pa_bank;
  logic   [NumRanks-1:0][NumBanks-1:0] open_q;
  row_t   [NumRanks-1:0][NumBanks-1:0] row_q;
  logic   [NumRanks-1:0][NumBanks-1:0] open_eff;
  row_t   [NumRanks-1:0][NumBanks-1:0] row_eff;

  assign issued_pa = issued_i.pa;
  assign pa_bank   = {issued_pa.bg, issued_pa.ba};

  for (genvar r = 0; r < NumRanks; r++) begin : g_rank
    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      logic rank_hit;
      logic act_hit;
      logic close_hit;

      assign rank_hit = issued_pa.valid && (issued_pa.rank == rank_t'(r));
      assign act_hit = rank_hit && (issued_pa.cmd == CmdAct) && (pa_bank == bank_t'(b));
      assign close_hit = rank_hit && ((issued_pa.cmd == CmdPrea) ||
                                      ((issued_pa.cmd == CmdPre) && (pa_bank == bank_t'(b))));

      assign open_eff[r][b] = act_hit || (open_q[r][b] && !close_hit);
      assign row_eff[r][b] = act_hit ? issued_pa.row : row_q[r][b];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          open_q[r][b] <= 1'b0;
          row_q[r][b]  <= '0;
        end else begin
          open_q[r][b] <= open_eff[r][b];
          if (act_hit) begin
            row_q[r][b] <= issued_pa.row;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Requestors
  // ===========================================================================
  logic      [NumPorts-1:0]       done;
  req_type_e [NumPorts-1:0]       kind;
  logic      [NumPorts-1:0][15:0] cycles;

  for (genvar p = 0; p < NumPorts; p++) begin : g_req
    logic  lookup_open;
    row_t  lookup_row;

    // The registered command is applied after the table select, so the
    // wide row mux starts from the table registers.
    logic  rank_hit;
    logic  act_hit;
    logic  close_hit;
    bank_t bank;

    assign bank = {req_i[p].bg, req_i[p].ba};
    assign rank_hit = issued_pa.valid && (issued_pa.rank == req_i[p].rank);
    assign act_hit = rank_hit && (issued_pa.cmd == CmdAct) && (pa_bank == bank);
    assign close_hit   = rank_hit && ((issued_pa.cmd == CmdPrea) ||
                                      ((issued_pa.cmd == CmdPre) && (pa_bank == bank)));
    assign lookup_open = act_hit || (open_q[req_i[p].rank][bank] && !close_hit);
    assign lookup_row = act_hit ? issued_pa.row : row_q[req_i[p].rank][bank];

    vd_hcmd_req #(
      .PortId(p)
    ) u_req (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cl_i         (cfg_i.timing.cl),
      .cwl_i        (cfg_i.timing.cwl),
      .req_i        (req_i[p]),
      .req_valid_i  (req_valid_i[p]),
      .req_ready_o  (req_ready_o[p]),
      .lookup_open_i(lookup_open),
      .lookup_row_i (lookup_row),
      .head_o       (head_o[p]),
      .head_early_o (head_early_o[p]),
      .issued_i     (issued_i),
      .rmw_done_i   (rmw_done_i),
      .done_o       (done[p]),
      .kind_o       (kind[p]),
      .cycles_o     (cycles[p]),
      .start_o      (start_o[p]),
      .busy_o       (busy_o[p])
    );
  end

  // ===========================================================================
  // Latency events
  // ===========================================================================
  // A request reports its latency in the cycle after its last CAS decision,
  // and one CAS is decided per cycle, so at most one requestor ends in a
  // cycle. The lowest port wins if that is ever broken.
  lat_event_t lat_d;

  always_comb begin
    lat_d = '0;
    for (int p = NumPorts - 1; p >= 0; p--) begin
      if (done[p]) begin
        lat_d.valid  = 1'b1;
        lat_d.port   = port_t'(p);
        lat_d.kind   = kind[p];
        lat_d.cycles = cycles[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lat_o <= '0;
    end else begin
      lat_o <= lat_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `VD_ASSERT_ONEHOT0(a_one_end_per_cycle, done, clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_lat_valid_known, lat_o.valid, clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_ready_known, req_ready_o, clk_i, rst_ni)
  `VD_ASSERT(a_pop_known, !$isunknown({issued_i.cas.valid, issued_i.pa.valid}), clk_i, rst_ni)

  for (genvar p = 0; p < NumPorts; p++) begin : g_check
    logic  head_valid;
    cmd_e  head_cmd;
    rank_t head_rank;
    bank_t head_bank;
    row_t  head_row;
    logic  head_cas;

    assign head_valid = head_o[p].valid;
    assign head_cmd   = head_o[p].cmd;
    assign head_rank  = head_o[p].rank;
    assign head_bank  = {head_o[p].bg, head_o[p].ba};
    assign head_row   = head_o[p].row;
    assign head_cas   = head_valid && (head_cmd == CmdRd || head_cmd == CmdWr);

    // A head follows a scrub command in its bank one cycle late
    logic head_settled;

    assign head_settled = !(issued_pa.valid && issued_pa.src == SrcScrub &&
                            issued_pa.rank == head_rank && pa_bank == head_bank);

    `VD_ASSERT(a_req_hard, !req_valid_i[p] || cfg_i.port[p].hard, clk_i, rst_ni)
    `VD_ASSERT(a_req_rank, !req_valid_i[p] || req_i[p].rank == cfg_i.port[p].rank, clk_i, rst_ni)
    `VD_ASSERT(a_head_cas_open,
               !(head_cas && head_settled) ||
               (open_eff[head_rank][head_bank] && row_eff[head_rank][head_bank] == head_row),
               clk_i, rst_ni)
    `VD_ASSERT(
        a_head_act_closed,
        !(head_valid && head_settled && head_cmd == CmdAct) || !open_eff[head_rank][head_bank],
        clk_i, rst_ni)
    `VD_ASSERT(a_head_pre_miss,
               !(head_valid && head_settled && head_cmd == CmdPre) ||
               (open_eff[head_rank][head_bank] && row_eff[head_rank][head_bank] != head_row),
               clk_i, rst_ni)
  end

endmodule
