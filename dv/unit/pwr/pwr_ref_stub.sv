// =============================================================================
// pwr_ref_stub.sv : refresh and update slots with random timing
// =============================================================================

module pwr_ref_stub
  import vd_pkg::*;
  import pwr_tb_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      enable_i,
    input  logic                      update_en_i,
    input  logic       [NumRanks-1:0] rank_hard_i,
    input  int                        gap_i,
    input  logic                      direct_i,
    input  int                        direct_rank_i,
    output maint_req_t [NumRanks-1:0] maint_o,
    output logic       [NumRanks-1:0] hold_o,
    output logic       [NumRanks-1:0] hold_next_o,
    output logic                      upd_open_o,
    output logic                      upd_self_o,
    output logic       [NumRanks-1:0] scrub_o,
    input  logic       [NumRanks-1:0] ack_i,
    output logic                      idle_o,
    output int                        slots_o,
    output int                        updates_o,
    output int                        cut_o
);

  typedef enum int {
    StubIdle,
    StubArm,
    StubArm2,
    StubRank,
    StubTail,
    StubUpdate
  } stub_state_e;

  stub_state_e                state;
  int                         rank;
  cmd_e                       seq        [$];
  logic        [NumRanks-1:0] mask;
  bit                         hard;
  int                         deadline;
  int                         tail;
  int                         wait_left;
  bit                         self_step;
  cmd_e                       upd_cmd;
  stub_state_e                armed;
  logic        [NumRanks-1:0] arm_mask;
  bit                         scrub_pick;
  int                         scrub_left;
  int                         scrub_len;
  maint_req_t  [NumRanks-1:0] req_q;

  // Requests stay up until their ack. A rank slot may run out first, and
  // then its request is withdrawn, as the refresh unit does at a slot end.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state      = StubIdle;
      rank       = 0;
      mask       = '0;
      hard       = 1'b0;
      deadline   = 0;
      tail       = 0;
      wait_left  = 0;
      self_step  = 1'b0;
      upd_cmd    = CmdNop;
      armed      = StubIdle;
      arm_mask   = '0;
      scrub_pick = 1'b0;
      scrub_left = 0;
      scrub_len  = 0;
      seq.delete();
      req_q       <= '0;
      hold_o      <= '0;
      hold_next_o <= '0;
      upd_open_o  <= 1'b0;
      upd_self_o  <= 1'b0;
      scrub_o     <= '0;
      idle_o      <= 1'b1;
      slots_o   = 0;
      updates_o = 0;
      cut_o     = 0;
    end else begin
      logic [NumRanks-1:0] acked;
      acked = ack_i & mask;
      mask  = mask & ~acked;

      unique case (state)
        // A directed slot has a long scrub phase, no ZQCS and no cut, so its
        // REF follows the last scrub reads closely
        StubIdle: begin
          if (direct_i) begin
            rank = direct_rank_i;
            hard = rank_hard_i[rank];
            seq.delete();
            seq.push_back(CmdPrea);
            seq.push_back(CmdRef);
            deadline       = 2000;
            tail           = hard ? $urandom_range(0, 30) : 0;
            scrub_pick     = 1'b1;
            scrub_len      = 60;
            arm_mask       = '0;
            arm_mask[rank] = 1'b1;
            armed          = StubRank;
            state          = StubArm;
            slots_o++;
          end else if (enable_i && $urandom_range(0, gap_i) == 0) begin
            rank = $urandom_range(0, NumRanks - 1);
            hard = rank_hard_i[rank];
            seq.delete();
            seq.push_back(CmdPrea);
            seq.push_back(CmdRef);
            if ($urandom_range(0, 2) == 0) seq.push_back(CmdZqcs);
            deadline = ($urandom_range(0, 7) == 0) ? $urandom_range(4, 40) :
                $urandom_range(400, 900);
            tail = hard ? $urandom_range(0, 30) : 0;
            scrub_pick = ($urandom_range(0, 1) == 0);
            scrub_len = $urandom_range(1, 60);
            arm_mask = '0;
            arm_mask[rank] = 1'b1;
            armed = StubRank;
            state = StubArm;
            slots_o++;
          end else if (enable_i && update_en_i && $urandom_range(0, 4 * gap_i) == 0) begin
            self_step = SelfRefresh && ($urandom_range(0, 1) == 0);
            upd_cmd   = CmdPrea;
            arm_mask  = self_step ? '1 : '0;
            wait_left = $urandom_range(20, 120);
            armed     = StubUpdate;
            state     = StubArm;
            updates_o++;
          end
        end

        // The slot is announced on hold_next two cycles before its hold
        StubArm: state = StubArm2;

        StubArm2: begin
          mask  = arm_mask;
          state = armed;
        end

        // A scrub phase after the PREA holds the rank with no request, as
        // the refresh unit does while the scrubber works
        StubRank: begin
          deadline--;
          if (acked != '0 && seq.pop_front() == CmdPrea && scrub_pick) begin
            scrub_left = scrub_len;
          end
          if (deadline <= 0 && seq.size() != 0) begin
            mask       = '0;
            scrub_left = 0;
            state      = StubTail;
            cut_o++;
          end else if (seq.size() == 0) begin
            state = StubTail;
          end else if (scrub_left > 0) begin
            scrub_left--;
            if (scrub_left == 0) mask[rank] = 1'b1;
          end else if (acked != '0) begin
            mask[rank] = 1'b1;
          end
        end

        StubTail: begin
          if (tail > 0) tail--;
          else state = StubIdle;
        end

        // Every rank held, and with the PHY master in self-refresh a PREA,
        // an SRE and, after a wait, an SRX to every rank
        StubUpdate: begin
          if (wait_left > 0) wait_left--;
          if (self_step && mask == '0) begin
            unique case (upd_cmd)
              CmdPrea: begin
                upd_cmd = CmdSre;
                mask    = '1;
              end
              CmdSre:  upd_cmd = CmdNop;
              CmdNop: begin
                if (wait_left == 0) begin
                  upd_cmd = CmdSrx;
                  mask    = '1;
                end
              end
              default: self_step = 1'b0;
            endcase
          end
          if (!self_step && mask == '0 && wait_left == 0) state = StubIdle;
        end

        default: state = StubIdle;
      endcase

      for (int r = 0; r < NumRanks; r++) begin
        req_q[r]       <= '0;
        req_q[r].valid <= mask[r];
        req_q[r].cmd   <= !mask[r] ? CmdNop : (state == StubUpdate) ? upd_cmd : seq[0];
        hold_next_o[r] <= (state inside {StubArm, StubArm2}) && (armed == StubUpdate || r == rank);
        scrub_o[r]     <= (state == StubRank) && (r == rank) && (scrub_left > 0);
        unique case (state)
          StubRank:   hold_o[r] <= (r == rank) && (hard || mask[r] || scrub_left > 0);
          StubTail:   hold_o[r] <= (r == rank) && hard;
          StubUpdate: hold_o[r] <= 1'b1;
          default:    hold_o[r] <= 1'b0;
        endcase
      end
      upd_open_o <= (state == StubUpdate);
      idle_o     <= (state == StubIdle);
      upd_self_o <= (state == StubUpdate) && self_step && (upd_cmd == CmdNop);
    end
  end

  // The request goes away in the cycle of its acknowledge
  always_comb begin
    for (int r = 0; r < NumRanks; r++) maint_o[r] = ack_i[r] ? '0 : req_q[r];
  end

endmodule
