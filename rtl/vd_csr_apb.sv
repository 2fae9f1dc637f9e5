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
    output csr_req_t req_data_o,

    // Core side, unsynchronised
    input logic     core_rst_ni,
    input logic     core_ready_i,
    input logic     ack_i,
    input logic     busy_i,
    input csr_rsp_t rsp_data_i
);

  // ===========================================================================
  // Reset and synchronizers
  // ===========================================================================
  logic apb_rst_n;
  logic ack;
  logic busy;
  logic core_alive;
  logic core_ready;

  vd_rst_sync u_rst_sync (
    .clk_i (pclk_i),
    .rst_ni(presetn_i),
    .rst_no(apb_rst_n)
  );

  // Both read as set after an APB reset, so no request is raised before the
  // core has finished an access it took before the reset.
  vd_sync #(
    .Width     (2),
    .ResetValue(2'b11)
  ) u_sync_ack (
    .clk_i (pclk_i),
    .rst_ni(apb_rst_n),
    .d_i   ({ack_i, busy_i}),
    .q_o   ({ack, busy})
  );

  // Cleared at once by a core reset, set again two cycles after its release.
  // While it is clear every access is refused.
  vd_sync #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_sync_alive (
    .clk_i (pclk_i),
    .rst_ni(core_rst_ni),
    .d_i   (1'b1),
    .q_o   (core_alive)
  );

  // The core is ready once it has seen the request line low after either
  // reset. Until then no request is raised, so a request from before a reset
  // is never taken and never answers a later one.
  logic ready_rst_n;

  vd_rst_sync_dual u_rst_sync_ready (
    .clk_i   (pclk_i),
    .rst_a_ni(presetn_i),
    .rst_b_ni(core_rst_ni),
    .rst_no  (ready_rst_n)
  );

  vd_sync #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_sync_ready (
    .clk_i (pclk_i),
    .rst_ni(ready_rst_n),
    .d_i   (core_ready_i),
    .q_o   (core_ready)
  );

  // ===========================================================================
  // Transfer state
  // ===========================================================================
  typedef enum logic [1:0] {
    ApbIdle,
    ApbWait,
    ApbRelease
  } apb_state_e;

  apb_state_e        state_d;
  apb_state_e        state_q;
  logic              req_d;
  logic              req_q;
  logic              load;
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
  assign core_free = core_ready && !ack && !busy;

  always_comb begin
    state_d   = state_q;
    req_d     = req_q;
    load      = 1'b0;
    pready_d  = 1'b0;
    pslverr_d = 1'b0;
    prdata_d  = '0;

    unique case (state_q)
      ApbIdle: begin
        if (pending && !core_alive) begin
          pready_d  = 1'b1;
          pslverr_d = 1'b1;
        end else if (pending && core_free) begin
          load    = 1'b1;
          req_d   = 1'b1;
          state_d = ApbWait;
        end
      end

      ApbWait: begin
        if (!core_alive) begin
          req_d     = 1'b0;
          pready_d  = 1'b1;
          pslverr_d = 1'b1;
          state_d   = ApbRelease;
        end else if (ack) begin
          req_d     = 1'b0;
          pready_d  = 1'b1;
          pslverr_d = rsp_data_i.err;
          prdata_d  = rsp_data_i.rdata;
          state_d   = ApbRelease;
        end
      end

      ApbRelease: begin
        if (pending && !core_alive) begin
          pready_d  = 1'b1;
          pslverr_d = 1'b1;
        end
        if (core_free) begin
          state_d = ApbIdle;
        end
      end

      default: state_d = ApbIdle;
    endcase
  end

  always_ff @(posedge pclk_i or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      state_q   <= ApbIdle;
      req_q     <= 1'b0;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      state_q   <= state_d;
      req_q     <= req_d;
      pready_q  <= pready_d;
      pslverr_q <= pslverr_d;
      prdata_q  <= prdata_d;
    end
  end

  // The payload has no reset. An APB reset must not change it under a core
  // that may be sampling it, and the core reads it only after req_o rose.
  always_ff @(posedge pclk_i) begin
    if (load) begin
      req_data_q <= '{write: pwrite_i, addr: paddr_i, wdata: pwdata_i, strb: pstrb_i};
    end
  end

  assign req_o      = req_q;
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
  `VD_ASSERT(a_req_only_waiting, req_q == (state_q == ApbWait), pclk_i, apb_rst_n)
  `VD_ASSERT(a_req_held, req_q && !ack && core_alive |=> req_q, pclk_i, apb_rst_n)
  `VD_ASSERT(a_payload_held, req_q |-> !load, pclk_i, apb_rst_n)
  `VD_ASSERT(a_raise_when_free, $rose(req_q) |-> $past(core_free && core_alive), pclk_i, apb_rst_n)
  `VD_ASSERT_KNOWN(a_pready_known, pready_o, pclk_i, apb_rst_n)
  `VD_ASSERT_KNOWN(a_pslverr_known, pslverr_o, pclk_i, apb_rst_n)

endmodule
