// =============================================================================
// vd_csr_apb.sv : APB4 slave, APB half of the register handshake
// =============================================================================

`include "vd_assert.svh"

module vd_csr_apb
  import vd_csr_pkg::csr_req_t;
  import vd_csr_pkg::csr_rsp_t;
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
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,

    // Request towards the core
    output logic     req_o,
    output logic     link_o,
    output logic     down_o,
    output csr_req_t req_data_o,

    // Core side, unsynchronised
    input logic     core_alive_i,
    input logic     core_ready_i,
    input logic     link_seen_i,
    input logic     ack_i,
    input csr_rsp_t rsp_data_i
);

  // ===========================================================================
  // Reset and synchronizers
  // ===========================================================================
  logic apb_rst_n;
  logic core_alive;
  logic core_ready;
  logic link_seen;
  logic ack;

  vd_rst_sync u_rst_sync (
    .clk_i (pclk_i),
    .rst_ni(presetn_i),
    .rst_no(apb_rst_n)
  );

  // All four read as set after an APB reset, so a low value is always a
  // sample taken since the reset and the first request waits for a real ack.
  vd_sync #(
    .Width     (4),
    .ResetValue(4'b1111)
  ) u_sync_core (
    .clk_i (pclk_i),
    .rst_ni(apb_rst_n),
    .d_i   ({core_alive_i, core_ready_i, link_seen_i, ack_i}),
    .q_o   ({core_alive, core_ready, link_seen, ack})
  );

  // ===========================================================================
  // Transfer state
  // ===========================================================================
  // Bit 0 is the request line and bit 1 the link line, so each leaves the
  // domain straight from a flop and neither can disagree with the state.
  typedef enum logic [2:0] {
    ApbLink    = 3'b000,
    ApbIdle    = 3'b010,
    ApbWait    = 3'b011,
    ApbRelease = 3'b110
  } apb_state_e;

  apb_state_e        state_d;
  apb_state_e        state_q;
  logic              load;
  logic              clear;
  logic              pending;
  logic              core_free;
  logic              pready_d;
  logic              pready_q;
  logic              pslverr_d;
  logic              pslverr_q;
  logic       [31:0] prdata_d;
  logic       [31:0] prdata_q;
  csr_req_t          req_data_q;

  assign pending   = psel_i && !pready_q;
  assign core_free = core_ready && link_seen && !ack;

  always_comb begin
    state_d   = state_q;
    load      = 1'b0;
    clear     = 1'b0;
    pready_d  = 1'b0;
    pslverr_d = 1'b0;
    prdata_d  = '0;

    unique case (state_q)
      // The link comes up once the core reports that it has seen it low
      ApbLink: begin
        if (!link_seen && core_alive) begin
          clear   = 1'b1;
          state_d = ApbRelease;
        end
      end

      ApbIdle: begin
        if (!core_alive) begin
          state_d = ApbLink;
        end else if (pending && core_free) begin
          load    = 1'b1;
          state_d = ApbWait;
        end
      end

      // core_ready also falls with a core reset and stays low until the link
      // drops, so the access is answered whichever line arrives first.
      ApbWait: begin
        if (!core_alive || !core_ready) begin
          pready_d  = 1'b1;
          pslverr_d = 1'b1;
          state_d   = ApbLink;
        end else if (ack) begin
          pready_d  = 1'b1;
          pslverr_d = rsp_data_i.err;
          prdata_d  = rsp_data_i.rdata;
          state_d   = ApbRelease;
        end
      end

      ApbRelease: begin
        if (!core_alive) begin
          state_d = ApbLink;
        end else if (core_free) begin
          state_d = ApbIdle;
        end
      end

      default: state_d = ApbLink;
    endcase

    // Refused at once while the core domain is in reset
    if (state_q != ApbWait && pending && !core_alive) begin
      pready_d  = 1'b1;
      pslverr_d = 1'b1;
    end
  end

  always_ff @(posedge pclk_i or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      state_q   <= ApbLink;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      state_q   <= state_d;
      pready_q  <= pready_d;
      pslverr_q <= pslverr_d;
      prdata_q  <= prdata_d;
    end
  end

  // Returns the core's alive line inverted, as last read. After a reset the
  // core stays down until it reads this line high, so a core reset that the
  // synchronizer never sampled still holds back an access kept waiting here.
  logic down_q;

  always_ff @(posedge pclk_i or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      down_q <= 1'b0;
    end else begin
      down_q <= !core_alive;
    end
  end

  // The word has no asynchronous reset, because the core may be taking it
  // when presetn_i falls. It is cleared as the link comes up, when the core
  // has seen the link low and takes nothing until it sees it high.
  always_ff @(posedge pclk_i) begin
    if (load) begin
      req_data_q <= '{write: pwrite_i, addr: paddr_i, wdata: pwdata_i, strb: pstrb_i};
    end else if (clear) begin
      req_data_q <= '0;
    end
  end

  assign req_o      = state_q[0];
  assign link_o     = state_q[1];
  assign down_o     = down_q;
  assign req_data_o = req_data_q;
  assign pready_o   = pready_q;
  assign pslverr_o  = pslverr_q;
  assign prdata_o   = prdata_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `VD_ASSERT(a_setup_then_access, psel_i && !penable_i |=> psel_i && penable_i, pclk_i, apb_rst_n)
  `VD_ASSERT(a_access_stable, psel_i && penable_i && !pready_o |=> $stable(paddr_i) && $stable
                              (pwrite_i), pclk_i, apb_rst_n)
  `VD_ASSERT(a_ready_in_access, pready_o |-> psel_i && penable_i, pclk_i, apb_rst_n)
  `VD_ASSERT(a_req_held, req_o && !ack && core_alive && core_ready |=> req_o, pclk_i, apb_rst_n)
  `VD_ASSERT(a_payload_held, req_o |=> $stable(req_data_q), pclk_i, apb_rst_n)
  `VD_ASSERT(a_req_with_link, req_o |-> link_o, pclk_i, apb_rst_n)
  `VD_ASSERT(a_raise_when_free, $rose(req_o) |-> $past(core_free && core_alive), pclk_i, apb_rst_n)
  `VD_ASSERT(a_state_legal, state_q inside {ApbLink, ApbIdle, ApbWait, ApbRelease}, pclk_i,
             apb_rst_n)
  `VD_ASSERT_KNOWN(a_pready_known, pready_o, pclk_i, apb_rst_n)
  `VD_ASSERT_KNOWN(a_pslverr_known, pslverr_o, pclk_i, apb_rst_n)

endmodule
