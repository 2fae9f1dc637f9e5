// =============================================================================
// vd_soft.sv : soft-rank reordering scheduler
// =============================================================================

`include "vd_assert.svh"

module vd_soft
  import vd_pkg::*;
  import vd_soft_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    // Only the rank roles, tRCD and the scheduler settings are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input vd_reg_pkg::cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Lines of the soft ports
    input  dram_req_t [NumPorts-1:0] req_i,
    input  logic      [NumPorts-1:0] req_valid_i,
    output logic      [NumPorts-1:0] req_ready_o,

    // Candidates of each rank, index 0 preferred
    output cand_t [NumRanks-1:0][1:0] soft_cas_o,
    output cand_t [NumRanks-1:0][1:0] soft_pa_o,

    // Decision of the previous cycle and RMW completions
    // The acknowledges and the CAS phase play no part here
    /* verilator lint_off UNUSEDSIGNAL */
    input issued_t   issued_i,
    input issued_t   pool_issued_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input rmw_done_t rmw_done_i,

    // Ranks with an entry in the pool
    output logic [NumRanks-1:0] busy_o
);

  // ===========================================================================
  // Issue register
  // ===========================================================================
  // The issue register holds the decision of the previous cycle. The pool
  // applies it to the candidates it chooses in this cycle as if it were
  // already in its state, and the candidates chosen before it are filtered
  // on their way out.
  // The pool reads a copy of its own, which halves the load on each bit.
  // Each function takes only the fields its consumers read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cas_prev_t cas_prev_of(input issue_t cas);
    cas_prev_t prev;
    prev.valid = cas.valid && (cas.src == SrcSoft);
    prev.write = (cas.cmd == CmdWr);
    prev.rank  = cas.rank;
    prev.bg    = cas.bg;
    prev.port  = cas.tag.port;
    prev.slot  = cas.tag.slot;
    prev.rmw   = cas.tag.rmw;
    return prev;
  endfunction

  function automatic pa_prev_t pa_prev_of(input issue_t pa);
    pa_prev_t prev;
    prev.valid = pa.valid && (pa.cmd inside {CmdAct, CmdPre, CmdPrea});
    prev.act   = (pa.cmd == CmdAct);
    prev.all   = (pa.cmd == CmdPrea);
    prev.rank  = pa.rank;
    prev.bg    = pa.bg;
    prev.ba    = pa.ba;
    prev.row   = pa.row;
    return prev;
  endfunction

  // The filter below reads no bank group of the CAS
  cas_prev_t cas_prev;
  /* verilator lint_on UNUSEDSIGNAL */
  cas_prev_t pool_cas_prev;
  pa_prev_t pa_prev, pool_pa_prev;

  assign cas_prev      = cas_prev_of(issued_i.cas);
  assign pa_prev       = pa_prev_of(issued_i.pa);
  assign pool_cas_prev = cas_prev_of(pool_issued_i.cas);
  assign pool_pa_prev  = pa_prev_of(pool_issued_i.pa);

  // ACT to CAS wait in cycles. A candidate picked in cycle c is decided in
  // c + 2 at the earliest, hence the offset of four. The wait of each phase
  // comes from the settings alone, and the phase of the ACT selects one.
  rcd_t [3:0] act_wait_of;
  rcd_t act_wait, pool_act_wait;

  always_comb begin
    for (int q = 0; q < 4; q++) begin
      logic [7:0] rcd_cycles;
      rcd_cycles = 8'(({2'b00, cfg_i.timing.rcd} + 10'(q)) >> 2);
      act_wait_of[q] = (rcd_cycles <= 8'd4) ? '0 :
                       (rcd_cycles - 8'd4 > 8'(2 ** RcdWidth - 1)) ? '1 :
                       rcd_t'(rcd_cycles - 8'd4);
    end
  end

  assign act_wait      = act_wait_of[issued_i.pa.phase];
  assign pool_act_wait = act_wait_of[pool_issued_i.pa.phase];

  // ===========================================================================
  // Scheduling settings
  // ===========================================================================
  pass_t                 age_limit;
  logic                  qos_tick;
  logic   [NumRanks-1:0] hold_write_q;
  logic   [NumRanks-1:0] hold_read_q;
  logic   [NumRanks-1:0] reads_waiting;
  logic   [NumRanks-1:0] writes_waiting;
  count_t [NumRanks-1:0] write_count;

  if (SoftReorder) begin : g_settings

    logic [7:0] qos_count_q;
    logic [NumRanks-1:0] drain_q, drain_d;
    logic batching;

    // The pipeline lets up to four more younger CAS commands through once an
    // entry has aged, so it ages four passes early. Three come from the
    // candidates already on their way, one from a PRE that was chosen while
    // the entry was still held and closes its row just after it aged.
    assign age_limit = (cfg_i.sched.age_cap > 8'd4) ? pass_t'(cfg_i.sched.age_cap - 8'd4) : '0;

    // QoS aging tick
    assign qos_tick  = (cfg_i.sched.qos_age != '0) && (qos_count_q == cfg_i.sched.qos_age - 8'd1);

    // Write drain between the watermarks, off while WR_HIGH is zero
    assign batching  = (cfg_i.sched.wr_high != '0);

    always_comb begin
      for (int r = 0; r < NumRanks; r++) begin
        if (!batching) drain_d[r] = 1'b0;
        else if (drain_q[r]) drain_d[r] = (write_count[r] > count_t'(cfg_i.sched.wr_low));
        else drain_d[r] = (write_count[r] >= count_t'(cfg_i.sched.wr_high));
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        qos_count_q  <= '0;
        drain_q      <= '0;
        hold_write_q <= '0;
        hold_read_q  <= '0;
      end else begin
        qos_count_q  <= (qos_tick || cfg_i.sched.qos_age == '0) ? '0 : qos_count_q + 8'd1;
        drain_q      <= drain_d;
        hold_write_q <= {NumRanks{batching}} & ~drain_d & reads_waiting;
        hold_read_q  <= drain_d & writes_waiting;
      end
    end

  end else begin : g_no_settings

    assign age_limit    = '0;
    assign qos_tick     = 1'b0;
    assign hold_write_q = '0;
    assign hold_read_q  = '0;

    logic unused_waiting;
    assign unused_waiting = ^{reads_waiting, writes_waiting, write_count};

  end

  // ===========================================================================
  // Line intake
  // ===========================================================================
  // One line a cycle, round-robin over the requesting ports. A partial write
  // reserves a shared RMW entry as it is taken.
  localparam int unsigned PortWidth = $clog2(NumPorts);

  // BUILD=min serves the pool in arrival order, so it takes first the lines
  // that follow the line taken last without a bus turnaround or a row miss:
  // same direction, and not another row of that line's bank. Two bursts then
  // reach the pool in blocks of up to AheadLines lines. Each port counts the
  // lines taken from other ports while its line waits, and a port whose
  // count reached AheadLines goes first. The count runs on req_valid_i, not
  // on pickable, so that a partial write kept out by full RMW entries still
  // goes first once an entry frees.
  localparam int unsigned AheadLines = 16;
  localparam int unsigned AheadWidth = $clog2(AheadLines + 1);

  logic ins_valid_q;
  soft_line_t ins_line_q, ins_line_d;
  logic                                  free_one;
  logic                                  free_two;
  logic                                  space;
  logic  [ NumPorts-1:0]                 pickable;
  logic  [ NumPorts-1:0]                 grant;
  logic  [ NumPorts-1:0]                 follows;
  logic  [ NumPorts-1:0]                 offer;
  logic  [ NumPorts-1:0]                 due;
  logic  [ NumPorts-1:0]                 counting;
  logic  [PortWidth-1:0]                 last_port_q;
  logic  [ NumPorts-1:0][AheadWidth-1:0] wait_q;
  logic                                  last_write_q;
  rank_t                                 last_rank_q;
  bg_t                                   last_bg_q;
  ba_t                                   last_ba_q;
  row_t                                  last_row_q;
  shared_vec_t rmw_busy_q, rmw_busy_d;
  shared_vec_t rmw_alloc;
  shared_vec_t rmw_free;

  assign rmw_alloc = ~rmw_busy_q & ~(~rmw_busy_q - shared_vec_t'(1));
  assign space     = ins_valid_q ? free_two : free_one;

  always_comb begin
    logic found;
    for (int p = 0; p < NumPorts; p++) begin
      logic bank_hit;
      pickable[p] = req_valid_i[p] && !(req_i[p].write && req_i[p].partial && (rmw_busy_q == '1));
      bank_hit    = (req_i[p].rank == last_rank_q) && (req_i[p].bg == last_bg_q)
                 && (req_i[p].ba == last_ba_q);
      follows[p]  = pickable[p] && (req_i[p].write == last_write_q)
                 && !(bank_hit && req_i[p].row != last_row_q);
      due[p] = pickable[p] && (wait_q[p] == AheadWidth'(AheadLines));
    end
    if (SoftReorder) offer = pickable;
    else if (due != '0) offer = due;
    else if (follows != '0) offer = follows;
    else offer = pickable;

    grant = '0;
    found = 1'b0;
    for (int n = 1; n <= NumPorts; n++) begin
      logic [PortWidth-1:0] p;
      p = last_port_q + PortWidth'(n);
      if (space && offer[p] && !found) begin
        grant[p] = 1'b1;
        found    = 1'b1;
      end
    end

    // Lines taken ahead of each waiting line
    for (int p = 0; p < NumPorts; p++) begin
      counting[p] = req_valid_i[p] && !grant[p] && (grant != '0)
                 && (wait_q[p] != AheadWidth'(AheadLines));
    end

    ins_line_d = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (grant[p]) begin
        ins_line_d.port    = port_t'(p);
        ins_line_d.slot    = req_i[p].slot;
        ins_line_d.write   = req_i[p].write;
        ins_line_d.partial = req_i[p].write && req_i[p].partial;
        ins_line_d.qos     = req_i[p].qos;
        ins_line_d.rank    = req_i[p].rank;
        ins_line_d.bg      = req_i[p].bg;
        ins_line_d.ba      = req_i[p].ba;
        ins_line_d.row     = req_i[p].row;
        ins_line_d.col     = req_i[p].col;
      end
    end
    for (int k = 0; k < NumShared; k++) begin
      if (rmw_alloc[k]) ins_line_d.rmw_idx = rmw_idx_t'(RmwSharedBase + k);
    end

    rmw_busy_d = rmw_busy_q & ~rmw_free;
    if (grant != '0 && ins_line_d.partial) rmw_busy_d = rmw_busy_d | rmw_alloc;
  end

  assign req_ready_o = grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ins_valid_q  <= 1'b0;
      last_port_q  <= '0;
      wait_q       <= '0;
      rmw_busy_q   <= '0;
      last_write_q <= 1'b0;
      last_rank_q  <= '0;
      last_bg_q    <= '0;
      last_ba_q    <= '0;
      last_row_q   <= '0;
    end else begin
      ins_valid_q <= (grant != '0);
      rmw_busy_q  <= rmw_busy_d;
      for (int p = 0; p < NumPorts; p++) begin
        if (grant[p]) last_port_q <= PortWidth'(p);
      end

      for (int p = 0; p < NumPorts; p++) begin
        if (SoftReorder || grant[p] || !req_valid_i[p]) wait_q[p] <= '0;
        else if (counting[p]) wait_q[p] <= wait_q[p] + AheadWidth'(1);
      end

      if (grant != '0) begin
        last_write_q <= ins_line_d.write;
        last_rank_q  <= ins_line_d.rank;
        last_bg_q    <= ins_line_d.bg;
        last_ba_q    <= ins_line_d.ba;
        last_row_q   <= ins_line_d.row;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant != '0) ins_line_q <= ins_line_d;
  end

  // ===========================================================================
  // Bank state
  // ===========================================================================
  logic ins_open;
  logic ins_hit;
  rcd_t ins_wait;

  vd_soft_bank u_bank (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .pa_prev_i    (pa_prev),
    .act_wait_i   (act_wait),
    .lookup_rank_i(ins_line_q.rank),
    .lookup_bank_i({ins_line_q.bg, ins_line_q.ba}),
    .lookup_row_i (ins_line_q.row),
    .lookup_open_o(ins_open),
    .lookup_hit_o (ins_hit),
    .lookup_wait_o(ins_wait)
  );

  // ===========================================================================
  // Entries of the candidates in the arbiter
  // ===========================================================================
  // The soft CAS in the issue register was sent two cycles before as one of
  // the two CAS candidates of its rank. The pool takes the entries of the
  // candidates sent one cycle before, and the issue register names the
  // rank's CAS slot that the decision took, so no line is compared with the
  // decided CAS. The keys of the decided candidates are kept for the check
  // that the slot named is the candidate with the CAS's key.
  cas_sent_t [NumRanks-1:0][1:0] cas_sent_d, cas_sent_q;
  logic      [NumRanks-1:0][1:0] sent_valid;
  pool_idx_t [NumRanks-1:0][1:0] sent_entry;
  logic      [NumRanks-1:0][1:0] cas_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cas_sent_q <= '0;
    end else begin
      cas_sent_q <= cas_sent_d;
    end
  end

  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      for (int k = 0; k < 2; k++) begin
        sent_valid[r][k] = cas_sent_q[r][k].valid;
        sent_entry[r][k] = cas_sent_q[r][k].entry;
        cas_match[r][k]  = pool_issued_i.soft_slot[r][k];
      end
    end
  end

`ifndef VD_NO_ASSERT
  logic     [NumRanks-1:0][1:0] decided_valid_q;
  cas_key_t [NumRanks-1:0][1:0] decided_key_q;
  cas_key_t                     prev_key;
  logic     [NumRanks-1:0][1:0] key_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_valid_q <= '0;
      decided_key_q   <= '0;
    end else begin
      for (int r = 0; r < NumRanks; r++) begin
        for (int k = 0; k < 2; k++) begin
          decided_valid_q[r][k] <= cas_sent_q[r][k].valid;
          decided_key_q[r][k]   <= cas_sent_q[r][k].key;
        end
      end
    end
  end

  assign prev_key = '{
          write: cas_prev.write,
          port: cas_prev.port,
          slot: cas_prev.slot,
          rmw: cas_prev.rmw
      };

  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      for (int k = 0; k < 2; k++) begin
        key_match[r][k] = cas_prev.valid && (cas_prev.rank == rank_t'(r)) &&
                          decided_valid_q[r][k] && (decided_key_q[r][k] == prev_key);
      end
    end
  end

  `VD_ASSERT(a_slot_has_key, cas_match == key_match, clk_i, rst_ni)

  // The rank fields decoded in the issue register agree with its commands
  logic [NumRanks-1:0] cas_rank_prev, pa_rank_prev, slot_rank;

  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      cas_rank_prev[r] = cas_prev.valid && (cas_prev.rank == rank_t'(r));
      slot_rank[r]     = (issued_i.soft_slot[r] != '0);
      pa_rank_prev[r]  = pa_prev.valid && (pa_prev.rank == rank_t'(r));
    end
  end

  `VD_ASSERT(a_soft_slot_rank, cas_rank_prev == slot_rank, clk_i, rst_ni)
  `VD_ASSERT(a_bank_cmd_rank, pa_rank_prev == issued_i.bank_cmd, clk_i, rst_ni)
  `VD_ASSERT(a_pool_copy, pool_issued_i == issued_i, clk_i, rst_ni)
`endif

  // ===========================================================================
  // Pool
  // ===========================================================================
  pool_vec_t                  valid;
  soft_line_t [PoolDepth-1:0] line;
  stage_e     [PoolDepth-1:0] stage;
  pool_vec_t                  open;
  pool_vec_t                  aged;
  pool_vec_t                  cas_member;
  pool_vec_t                  pa_member;
  pool_vec_t                  cas_ok;
  pool_vec_t                  pa_ok;
  pool_vec_t  [PoolDepth-1:0] beats;

  vd_soft_pool u_pool (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .age_limit_i     (age_limit),
    .qos_tick_i      (qos_tick),
    .hold_write_i    (hold_write_q),
    .hold_read_i     (hold_read_q),
    .ins_valid_i     (ins_valid_q),
    .ins_line_i      (ins_line_q),
    .ins_open_i      (ins_open),
    .ins_hit_i       (ins_hit),
    .ins_wait_i      (ins_wait),
    .cas_prev_i      (pool_cas_prev),
    .cas_match_i     (cas_match),
    .pa_prev_i       (pool_pa_prev),
    .act_wait_i      (pool_act_wait),
    .rmw_done_i      (rmw_done_i),
    .sent_valid_i    (sent_valid),
    .sent_entry_i    (sent_entry),
    .valid_o         (valid),
    .line_o          (line),
    .stage_o         (stage),
    .open_o          (open),
    .aged_o          (aged),
    .free_one_o      (free_one),
    .free_two_o      (free_two),
    .rmw_free_o      (rmw_free),
    .cas_member_o    (cas_member),
    .pa_member_o     (pa_member),
    .cas_ok_o        (cas_ok),
    .pa_ok_o         (pa_ok),
    .beats_o         (beats),
    .reads_waiting_o (reads_waiting),
    .writes_waiting_o(writes_waiting),
    .write_count_o   (write_count)
  );

  // ===========================================================================
  // Candidate choice
  // ===========================================================================
  pool_vec_t [NumRanks-1:0]               rank_is;
  pool_vec_t [NumRanks-1:0][CasCands-1:0] cas_sel;
  pool_vec_t [NumRanks-1:0][ PaCands-1:0] pa_sel;
  pool_vec_t [CasCands-1:0]               cas_pos;

  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      for (int i = 0; i < PoolDepth; i++) begin
        rank_is[r][i] = (line[i].rank == rank_t'(r));
      end
    end
  end

  vd_soft_pick #(
    .Positions(CasCands)
  ) u_cas_pick (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .member_i(cas_member),
    .beats_i (beats),
    .pos_o   (cas_pos)
  );

  if (SoftReorder) begin : g_reorder_pick

    // Best candidates of each stream in priority order
    pool_vec_t [PaCands-1:0] pa_pos;

    vd_soft_pick #(
      .Positions(PaCands)
    ) u_pa_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .member_i(pa_member),
      .beats_i (beats),
      .pos_o   (pa_pos)
    );

    always_comb begin
      for (int r = 0; r < NumRanks; r++) begin
        for (int k = 0; k < CasCands; k++) cas_sel[r][k] = cas_pos[k] & rank_is[r];
        for (int k = 0; k < PaCands; k++) pa_sel[r][k] = pa_pos[k] & rank_is[r];
      end
    end

    logic unused_fifo_sets;
    assign unused_fifo_sets = ^{cas_ok, pa_ok};

  end else begin : g_fifo_pick

    // The three oldest lines of each rank, in arrival order. A CAS follows
    // only the CAS of every older line, and never an RMW read, so the line
    // stays locked until its write. The second and third lines may open
    // other banks while the first waits for its CAS.
    pool_vec_t rmw_read;

    always_comb begin
      for (int i = 0; i < PoolDepth; i++) begin
        rmw_read[i] = line[i].partial && (stage[i] == StageWait);
      end
      for (int r = 0; r < NumRanks; r++) begin
        pool_vec_t head;
        pool_vec_t second;
        pool_vec_t third;
        pool_vec_t head_pa;
        pool_vec_t second_pa;
        pool_vec_t third_pa;
        bank_t     head_bank;
        bank_t     second_bank;
        logic      first_go;
        logic      second_go;

        head          = cas_pos[0] & rank_is[r];
        second        = cas_pos[1] & rank_is[r];
        third         = cas_pos[2] & rank_is[r];

        first_go      = ((head & cas_ok & ~rmw_read) != '0);
        second_go     = first_go && ((second & cas_ok & ~rmw_read) != '0);

        cas_sel[r][0] = head & cas_ok;
        cas_sel[r][1] = first_go ? (second & cas_ok) : '0;
        cas_sel[r][2] = second_go ? (third & cas_ok) : '0;

        head_bank     = '0;
        second_bank   = '0;
        for (int i = 0; i < PoolDepth; i++) begin
          if (head[i]) head_bank = head_bank | {line[i].bg, line[i].ba};
          if (second[i]) second_bank = second_bank | {line[i].bg, line[i].ba};
        end

        // PRE or ACT of the first two of the three oldest lines that need
        // one, each in a bank that no older line of the three uses
        head_pa = head & pa_ok;
        for (int i = 0; i < PoolDepth; i++) begin
          second_pa[i] = second[i] && pa_ok[i] && ({line[i].bg, line[i].ba} != head_bank);
          third_pa[i]  = third[i] && pa_ok[i] && ({line[i].bg, line[i].ba} != head_bank) &&
                         ({line[i].bg, line[i].ba} != second_bank);
        end
        if (head_pa != '0) begin
          pa_sel[r][0] = head_pa;
          pa_sel[r][1] = (second_pa != '0) ? second_pa : third_pa;
        end else if (second_pa != '0) begin
          pa_sel[r][0] = second_pa;
          pa_sel[r][1] = third_pa;
        end else begin
          pa_sel[r][0] = third_pa;
          pa_sel[r][1] = '0;
        end
      end
    end

    logic unused_members;
    assign unused_members = ^pa_member;

  end

  // ===========================================================================
  // Candidate registers
  // ===========================================================================
  cand_t [PoolDepth-1:0] cas_of;
  cand_t [PoolDepth-1:0] pa_of;
  cand_t [NumRanks-1:0][CasCands-1:0] cas_cand_q, cas_cand_d;
  logic [NumRanks-1:0][CasCands-1:0] cas_aged_q, cas_aged_d;
  pool_idx_t [NumRanks-1:0][CasCands-1:0] cas_entry_q, cas_entry_d;
  cand_t [NumRanks-1:0][PaCands-1:0] pa_cand_q, pa_cand_d;

  function automatic cand_t pick_cand(input pool_vec_t sel, input cand_t [PoolDepth-1:0] from);
    cand_t picked;
    picked = '0;
    for (int i = 0; i < PoolDepth; i++) begin
      if (sel[i]) picked = picked | from[i];
    end
    return picked;
  endfunction

  function automatic pool_idx_t entry_of(input pool_vec_t sel);
    pool_idx_t entry;
    entry = '0;
    for (int i = 0; i < PoolDepth; i++) begin
      if (sel[i]) entry = entry | pool_idx_t'(i);
    end
    return entry;
  endfunction

  // The rank of a candidate is fixed by its place and a PRE or ACT needs no
  // column or tag, so those fields stay zero and cost no select. A CAS
  // carries its row for the error logs.
  always_comb begin
    for (int i = 0; i < PoolDepth; i++) begin
      cas_of[i] = '0;
      cas_of[i].valid = 1'b1;
      cas_of[i].cmd   = (line[i].write && (!line[i].partial || stage[i] == StageRmwWr)) ?
                        CmdWr : CmdRd;
      cas_of[i].bg = line[i].bg;
      cas_of[i].ba = line[i].ba;
      cas_of[i].row = line[i].row;
      cas_of[i].col = line[i].col;
      cas_of[i].tag = line_tag(line[i]);

      pa_of[i] = '0;
      pa_of[i].valid = 1'b1;
      pa_of[i].cmd = open[i] ? CmdPre : CmdAct;
      pa_of[i].bg = line[i].bg;
      pa_of[i].ba = line[i].ba;
      pa_of[i].row = line[i].row;
    end

    for (int r = 0; r < NumRanks; r++) begin
      for (int k = 0; k < CasCands; k++) begin
        cas_cand_d[r][k]      = cfg_i.rank_hard[r] ? '0 : pick_cand(cas_sel[r][k], cas_of);
        cas_cand_d[r][k].rank = rank_t'(r);
        cas_aged_d[r][k]      = ((cas_sel[r][k] & aged) != '0);
        cas_entry_d[r][k]     = entry_of(cas_sel[r][k]);
      end
      for (int k = 0; k < PaCands; k++) begin
        pa_cand_d[r][k]      = cfg_i.rank_hard[r] ? '0 : pick_cand(pa_sel[r][k], pa_of);
        pa_cand_d[r][k].rank = rank_t'(r);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cas_cand_q <= '0;
      cas_aged_q <= '0;
      pa_cand_q  <= '0;
    end else begin
      cas_cand_q <= cas_cand_d;
      cas_aged_q <= cas_aged_d;
      pa_cand_q  <= pa_cand_d;
    end
  end

  // Entries only name a candidate while it is valid
  always_ff @(posedge clk_i) begin
    cas_entry_q <= cas_entry_d;
  end

  // ===========================================================================
  // Candidates towards the arbiter
  // ===========================================================================
  // A registered candidate was chosen before the command in the issue
  // register reached the pool. It is dropped here when that command was its
  // own CAS or a PRE, ACT or PREA of its bank. The arbiter drops those of the
  // cycle in which they are offered. The next candidates move up, except
  // behind an aged candidate or in FCFS order, where a dropped bank stops the
  // rank.
  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      cand_t       [CasCands-1:0] cas_keep;
      cand_t       [ PaCands-1:0] pa_keep;
      logic                       rank_touched;
      logic                       stop;
      int unsigned                n;

      rank_touched = issued_i.bank_cmd[r];
      stop         = 1'b0;
      for (int k = 0; k < CasCands; k++) begin
        cand_t c;
        logic  touched;
        logic  issued;
        c = cas_cand_q[r][k];
        touched = rank_touched && (pa_prev.all || (pa_prev.bg == c.bg && pa_prev.ba == c.ba));
        issued  = (issued_i.soft_slot[r] != '0) && (cas_prev.write == (c.cmd == CmdWr)) &&
                  (cas_prev.port == c.tag.port) && (cas_prev.slot == c.tag.slot) &&
                  (cas_prev.rmw == c.tag.rmw);
        if (c.valid && touched && (!SoftReorder || cas_aged_q[r][k])) stop = 1'b1;
        cas_keep[k]       = c;
        cas_keep[k].valid = c.valid && !touched && !issued && !stop;
      end
      for (int k = 0; k < PaCands; k++) begin
        cand_t c;
        c = pa_cand_q[r][k];
        pa_keep[k] = c;
        pa_keep[k].valid = c.valid && !(rank_touched &&
                                        (pa_prev.all || (pa_prev.bg == c.bg &&
                                                           pa_prev.ba == c.ba)));
      end

      soft_cas_o[r] = '0;
      cas_sent_d[r] = '0;
      n             = 0;
      for (int k = 0; k < CasCands; k++) begin
        if (cas_keep[k].valid && n < 2) begin
          soft_cas_o[r][n] = cas_keep[k];
          cas_sent_d[r][n] = '{
              valid: 1'b1,
              entry: cas_entry_q[r][k],
              key: '{
                  write: (cas_keep[k].cmd == CmdWr),
                  port: cas_keep[k].tag.port,
                  slot: cas_keep[k].tag.slot,
                  rmw: cas_keep[k].tag.rmw
              }
          };
          n = n + 1;
        end
      end
      soft_pa_o[r] = '0;
      n            = 0;
      for (int k = 0; k < PaCands; k++) begin
        if (pa_keep[k].valid) begin
          soft_pa_o[r][n] = pa_keep[k];
          n               = n + 1;
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      busy_o[r] = (ins_valid_q && ins_line_q.rank == rank_t'(r)) || ((valid & rank_is[r]) != '0);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // No rank is offered a CAS and a PRE to one bank in the same cycle
  logic [NumRanks-1:0] cas_pre_clash;

  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      cas_pre_clash[r] = 1'b0;
      for (int k = 0; k < CasCands; k++) begin
        for (int m = 0; m < PaCands; m++) begin
          if (cas_cand_q[r][k].valid && pa_cand_q[r][m].valid && pa_cand_q[r][m].cmd == CmdPre &&
              cas_cand_q[r][k].bg == pa_cand_q[r][m].bg &&
              cas_cand_q[r][k].ba == pa_cand_q[r][m].ba) begin
            cas_pre_clash[r] = 1'b1;
          end
        end
      end
    end
  end

  `VD_ASSERT(a_no_cas_pre_clash, cas_pre_clash == '0, clk_i, rst_ni)
  `VD_ASSERT_ONEHOT0(a_grant_onehot, grant, clk_i, rst_ni)
  `VD_ASSERT(a_grant_valid, (grant & ~req_valid_i) == '0, clk_i, rst_ni)
  `VD_ASSERT(a_rmw_free_busy, (rmw_free & ~rmw_busy_q) == '0, clk_i, rst_ni)
  `VD_ASSERT(
      a_soft_rank_only,
      !(issued_i.cas.valid && issued_i.cas.src == SrcSoft) || !cfg_i.rank_hard[issued_i.cas.rank],
      clk_i, rst_ni)
  `VD_ASSERT_KNOWN(a_ready_known, req_ready_o, clk_i, rst_ni)
  `VD_ASSERT(a_grant_offered, (grant & ~offer) == '0, clk_i, rst_ni)
  `VD_ASSERT(a_due_first, due != '0 && grant != '0 |-> (grant & due) != '0, clk_i, rst_ni)

  for (genvar p = 0; p < NumPorts; p++) begin : g_wait_check
    `VD_ASSERT(a_wait_bounded, wait_q[p] <= AheadWidth'(AheadLines), clk_i, rst_ni)
    `VD_ASSERT(a_wait_idle, !req_valid_i[p] || grant[p] |=> wait_q[p] == '0, clk_i, rst_ni)
  end
  `VD_ASSERT_KNOWN(a_busy_known, busy_o, clk_i, rst_ni)

  // No offer repeats the soft CAS of the issue register, and none is made to
  // a bank that its PRE, ACT or PREA reached
  logic [NumRanks-1:0][1:0] offer_issued;
  logic [NumRanks-1:0][1:0] offer_touched;

  always_comb begin
    for (int r = 0; r < NumRanks; r++) begin
      logic rank_hit;
      rank_hit = issued_i.pa.valid && (issued_i.pa.rank == rank_t'(r)) &&
                 (issued_i.pa.cmd inside {CmdPre, CmdAct, CmdPrea});
      for (int k = 0; k < 2; k++) begin
        logic  cas_valid;
        logic  pa_valid;
        bank_t cas_bank;
        bank_t pa_bank;
        cas_valid = soft_cas_o[r][k].valid;
        pa_valid = soft_pa_o[r][k].valid;
        cas_bank = {soft_cas_o[r][k].bg, soft_cas_o[r][k].ba};
        pa_bank = {soft_pa_o[r][k].bg, soft_pa_o[r][k].ba};
        offer_issued[r][k] = cas_valid && issued_i.cas.valid && (issued_i.cas.src == SrcSoft) &&
                             (issued_i.cas.rank == rank_t'(r)) &&
                             (issued_i.cas.cmd == soft_cas_o[r][k].cmd) &&
                             ({issued_i.cas.bg, issued_i.cas.ba} == cas_bank) &&
                             (issued_i.cas.col == soft_cas_o[r][k].col) &&
                             (issued_i.cas.tag == soft_cas_o[r][k].tag);
        offer_touched[r][k] =
            rank_hit && (((issued_i.pa.cmd == CmdPrea) && (cas_valid || pa_valid)) ||
                         (cas_valid && {issued_i.pa.bg, issued_i.pa.ba} == cas_bank) ||
                         (pa_valid && {issued_i.pa.bg, issued_i.pa.ba} == pa_bank));
      end
    end
  end

  `VD_ASSERT(a_offer_not_issued, offer_issued == '0, clk_i, rst_ni)
  `VD_ASSERT(a_offer_not_touched, offer_touched == '0, clk_i, rst_ni)

  for (genvar r = 0; r < NumRanks; r++) begin : g_out_check
    `VD_ASSERT_KNOWN(a_cas_known, {soft_cas_o[r][0].valid, soft_cas_o[r][1].valid}, clk_i, rst_ni)
    `VD_ASSERT_KNOWN(a_pa_known, {soft_pa_o[r][0].valid, soft_pa_o[r][1].valid}, clk_i, rst_ni)
    `VD_ASSERT(a_cas_kind, !soft_cas_o[r][0].valid || soft_cas_o[r][0].cmd inside {CmdRd, CmdWr},
               clk_i, rst_ni)
    `VD_ASSERT(a_pa_kind, !soft_pa_o[r][0].valid || soft_pa_o[r][0].cmd inside {CmdPre, CmdAct},
               clk_i, rst_ni)
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================
  if (!SoftReorder) begin : g_intake_check
    `VD_ASSERT(a_follow_first,
               due == '0 && follows != '0 && grant != '0 |-> (grant & follows) != '0, clk_i, rst_ni)
    `VD_COVER(c_line_passed, (grant & follows) != '0 && (pickable & ~follows) != '0, clk_i, rst_ni)
    `VD_COVER(c_pass_limit, (grant & due) != '0, clk_i, rst_ni)

    for (genvar p = 0; p < NumPorts; p++) begin : g_count_check
      `VD_ASSERT(a_wait_counts, counting[p] |=> wait_q[p] == $past(wait_q[p] + AheadWidth'(1)),
                 clk_i, rst_ni)
    end
  end

  if (SoftReorder) begin : g_cover
    `VD_COVER(c_drain_entry, (g_settings.drain_d & ~g_settings.drain_q) != '0, clk_i, rst_ni)
    `VD_COVER(c_drain_exit, g_settings.batching && (g_settings.drain_q & ~g_settings.drain_d) != '0,
              clk_i, rst_ni)
  end

endmodule
