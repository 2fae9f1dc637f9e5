// =============================================================================
// ref_phy_stub.sv : PHY side of the DFI update and PHY master handshakes
// =============================================================================

module ref_phy_stub
  import vd_pkg::*;
  import vd_dfi_pkg::*;
  import ref_tb_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input longint cycle_i,

    // Request mix, set by the test phase
    input bit          update_on_i,
    input bit          master_on_i,
    input master_sel_e master_sel_i,
    input int          gap_max_i,
    input int          timeout_i,

    // Controller side
    input  logic    ctrlupd_req_i,
    input  logic    phyupd_ack_i,
    input  logic    phymstr_ack_i,
    output dfi_in_t dfi_o,

    // Bookkeeping for the checker
    output bit busy_o,
    output int requests_o,
    output int timeouts_o
);

  typedef enum int {
    CtrlIgnore,  // never acknowledges
    CtrlShort,   // acknowledges, then drops before the request
    CtrlFollow   // acknowledges until the request drops
  } ctrl_mode_e;

  typedef enum int {
    PhyIdle,
    PhyWaitAck,
    PhyWork,
    PhyRelease
  } phy_state_e;

  // ===========================================================================
  // Controller update responder
  // ===========================================================================
  logic                ctrlupd_ack;
  logic                phyupd_req;
  logic [         1:0] phyupd_type;
  logic                phymstr_req;
  logic [NumRanks-1:0] phymstr_cs_state;
  logic                phymstr_state_sel;
  logic [         1:0] phymstr_type;

  always_comb begin
    dfi_o                   = '0;
    dfi_o.init_complete     = 1'b1;
    dfi_o.ctrlupd_ack       = ctrlupd_ack;
    dfi_o.phyupd_req        = phyupd_req;
    dfi_o.phyupd_type       = phyupd_type;
    dfi_o.phymstr_req       = phymstr_req;
    dfi_o.phymstr_cs_state  = phymstr_cs_state;
    dfi_o.phymstr_state_sel = phymstr_state_sel;
    dfi_o.phymstr_type      = phymstr_type;
  end

  // A following acknowledge may trail the request by a few cycles, as some
  // PHYs let it.
  ctrl_mode_e ctrl_mode;
  int         ctrl_count;
  int         ctrl_delay;
  int         ctrl_length;
  int         ctrl_trail;
  int         ctrl_after;
  logic       ctrlupd_req_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrlupd_req_q <= 1'b0;
      ctrlupd_ack   <= 1'b0;
      ctrl_count = 0;
    end else begin
      ctrlupd_req_q <= ctrlupd_req_i;
      if (ctrlupd_req_i && !ctrlupd_req_q) begin
        ctrl_mode   = ctrl_mode_e'($urandom_range(2));
        ctrl_delay  = $urandom_range(1, 10);
        ctrl_length = $urandom_range(1, 12);
        ctrl_trail  = $urandom_range(0, 4);
        ctrl_count  = 0;
        ctrl_after  = 0;
      end
      if (ctrlupd_req_i) ctrl_count++;
      else ctrl_after++;
      unique case (ctrl_mode)
        CtrlShort:
        ctrlupd_ack <= ctrlupd_req_i && ctrl_count > ctrl_delay &&
                                   ctrl_count <= ctrl_delay + ctrl_length;
        CtrlFollow:
        ctrlupd_ack <= (ctrlupd_req_i && ctrl_count > ctrl_delay) ||
                                   (ctrlupd_ack && !ctrlupd_req_i && ctrl_after < ctrl_trail);
        default: ctrlupd_ack <= 1'b0;
      endcase
    end
  end

  // ===========================================================================
  // PHY update and PHY master requests
  // ===========================================================================
  // Each kind has its own channel, so both can be pending at once. The PHY
  // works for a random time after the acknowledge and drops its request, or
  // drops it at once when the acknowledge goes away first, which one request
  // in eight waits for. A request that is never acknowledged is given up
  // after timeout_i cycles and stays low for three cycles at least, as a PHY
  // that drops a request before its acknowledge must. PHY master requests
  // ask for self-refresh at random, always or never, as master_sel_i gives.
  phy_state_e state     [2];
  longint     next_at   [2];
  longint     asked_at  [2];
  int         work_left [2];
  int         asked     [2];
  int         given_up  [2];
  bit         unanswered[2];

  assign busy_o     = (state[0] != PhyIdle) || (state[1] != PhyIdle);
  assign requests_o = asked[0] + asked[1];
  assign timeouts_o = given_up[0] + given_up[1];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < 2; k++) begin
        state[k]      = PhyIdle;
        next_at[k]    = 50 + 40 * k;
        unanswered[k] = 1'b0;
        asked[k]      = 0;
        given_up[k]   = 0;
      end
      phyupd_req        <= 1'b0;
      phyupd_type       <= '0;
      phymstr_req       <= 1'b0;
      phymstr_cs_state  <= '0;
      phymstr_state_sel <= 1'b0;
      phymstr_type      <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        logic master, on, ack;
        master = (k == 1);
        on     = master ? master_on_i : update_on_i;
        ack    = master ? phymstr_ack_i : phyupd_ack_i;
        unique case (state[k])
          PhyIdle: begin
            if (on && cycle_i >= next_at[k]) begin
              if (master) begin
                phymstr_req <= 1'b1;
                phymstr_cs_state <= NumRanks'($urandom);
                phymstr_state_sel <= (master_sel_i == SelSelf) ||
                    ((master_sel_i == SelRandom) && $urandom_range(
                    1
                ) != 0);
                phymstr_type <= 2'($urandom);
              end else begin
                phyupd_req  <= 1'b1;
                phyupd_type <= 2'($urandom);
              end
              asked_at[k] = cycle_i;
              asked[k]++;
              state[k] = PhyWaitAck;
            end
          end
          PhyWaitAck: begin
            if (ack) begin
              work_left[k] = ($urandom_range(7) == 0) ? 100_000 : $urandom_range(0, 20);
              state[k]     = PhyWork;
            end else if (cycle_i - asked_at[k] > timeout_i) begin
              given_up[k]++;
              unanswered[k] = 1'b1;
              state[k]      = PhyRelease;
            end
          end
          PhyWork: begin
            if (!ack || work_left[k] == 0) state[k] = PhyRelease;
            else work_left[k]--;
          end
          default: ;
        endcase
        if (state[k] == PhyRelease) begin
          if (master) phymstr_req <= 1'b0;
          else phyupd_req <= 1'b0;
          if (!ack) begin
            state[k]   = PhyIdle;
            next_at[k] = cycle_i + $urandom_range(1, gap_max_i);
            if (unanswered[k] && next_at[k] < cycle_i + 3) next_at[k] = cycle_i + 3;
            unanswered[k] = 1'b0;
          end
        end
      end
    end
  end

endmodule
