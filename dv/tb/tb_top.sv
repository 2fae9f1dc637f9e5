// =============================================================================
// tb_top.sv : controller testbench top
// =============================================================================

module tb_top;

  import vd_pkg::*;
  import vd_axi_pkg::*;
  import vd_dfi_pkg::*;
  import vd_reg_pkg::*;
  import vd_ref_pkg::*;

  // ===========================================================================
  // Clocks and resets
  // ===========================================================================
  localparam realtime ClkPeriod = 2.5ns;
  localparam realtime PclkPeriod = 9.7ns;

  logic clk;
  logic rst_n;
  logic pclk;
  logic presetn;
  logic phy_rst_n;

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  initial begin
    pclk = 1'b0;
    #(1.3ns);
    forever #(PclkPeriod / 2) pclk = ~pclk;
  end

  // The PHY and the DRAM are outside the controller's reset domains. The
  // DRAM sees a core reset only through the DFI reset output.
  initial begin
    rst_n     = 1'b0;
    presetn   = 1'b0;
    phy_rst_n = 1'b0;
    #(4 * ClkPeriod) phy_rst_n = 1'b1;
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================
  axi_req_t [NumPorts-1:0] axi_req;
  axi_rsp_t [NumPorts-1:0] axi_rsp;

  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic     [        15:0] paddr;
  logic     [        31:0] pwdata;
  logic     [         3:0] pstrb;
  logic     [         2:0] pprot;
  logic                    pready;
  logic     [        31:0] prdata;
  logic                    pslverr;

  dfi_out_t                dfi_out;
  dfi_in_t                 dfi_in;
  logic                    irq;
  logic     [NumPorts-1:0] trace_start;

  vd_ddrc u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .axi_req_i         (axi_req),
    .axi_rsp_o         (axi_rsp),
    .pclk_i            (pclk),
    .presetn_i         (presetn),
    .psel_i            (psel),
    .penable_i         (penable),
    .pwrite_i          (pwrite),
    .paddr_i           (paddr),
    .pwdata_i          (pwdata),
    .pstrb_i           (pstrb),
    .pprot_i           (pprot),
    .pready_o          (pready),
    .prdata_o          (prdata),
    .pslverr_o         (pslverr),
    .dfi_o             (dfi_out),
    .dfi_i             (dfi_in),
    .irq_o             (irq),
    .trace_hard_start_o(trace_start)
  );

  // ===========================================================================
  // Bus-functional models and PHY
  // ===========================================================================
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    vd_axi_bfm #(
      .PortId(p)
    ) u_axi (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (axi_req[p]),
      .rsp_i (axi_rsp[p])
    );
  end

  vd_apb_bfm u_apb (
    .pclk_i   (pclk),
    .presetn_i(presetn),
    .psel_o   (psel),
    .penable_o(penable),
    .pwrite_o (pwrite),
    .paddr_o  (paddr),
    .pwdata_o (pwdata),
    .pstrb_o  (pstrb),
    .pprot_o  (pprot),
    .pready_i (pready),
    .prdata_i (prdata),
    .pslverr_i(pslverr)
  );

  dfi_in_t phy_dfi;

  vd_phy_model u_phy (
    .clk_i (clk),
    .rst_ni(phy_rst_n),
    .dfi_i (dfi_out),
    .dfi_o (phy_dfi)
  );

  // ---------------------------------------------------------------------------
  // Controller update acknowledge
  // ---------------------------------------------------------------------------
  // The PHY model holds its acknowledge as long as the request, so a test can
  // replace it by none or by a pulse of ctrlupd_ack_cycles.
  typedef enum int {
    CtrlupdAckModel,
    CtrlupdAckNone,
    CtrlupdAckPulse
  } ctrlupd_ack_e;

  ctrlupd_ack_e ctrlupd_ack_mode = CtrlupdAckModel;
  int unsigned  ctrlupd_ack_cycles = 4;
  int unsigned  ctrlupd_high = 0;
  logic         ctrlupd_pulse = 1'b0;

  always @(posedge clk) begin
    ctrlupd_high <= dfi_out.ctrlupd_req ? ctrlupd_high + 1 : 0;
    ctrlupd_pulse <= dfi_out.ctrlupd_req && ctrlupd_high >= 1
        && ctrlupd_high < 1 + ctrlupd_ack_cycles;
  end

  // ---------------------------------------------------------------------------
  // Low-power acknowledge
  // ---------------------------------------------------------------------------
  // The PHY model drops its acknowledge with the request. A test can keep it
  // high for lp_ack_hold more cycles, as a PHY that takes time to wake up.
  int unsigned lp_ack_hold = 0;
  int unsigned lp_ack_left = 0;

  always @(posedge clk) begin
    if (phy_dfi.lp_ctrl_ack) lp_ack_left <= lp_ack_hold;
    else if (lp_ack_left != 0) lp_ack_left <= lp_ack_left - 1;
  end

  always @* begin
    dfi_in = phy_dfi;
    case (ctrlupd_ack_mode)
      CtrlupdAckNone:  dfi_in.ctrlupd_ack = 1'b0;
      CtrlupdAckPulse: dfi_in.ctrlupd_ack = ctrlupd_pulse;
      default:         ;
    endcase
    if (lp_ack_left != 0) dfi_in.lp_ctrl_ack = 1'b1;
  end

  // ===========================================================================
  // Checkers
  // ===========================================================================
  vd_scoreboard u_sb (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .axi_req_i(axi_req),
    .axi_rsp_i(axi_rsp)
  );

  // CAS commands of a rank in its scrub phase belong to no port
  logic [NumRanks-1:0] scrub_phase;

  vd_bound_monitor u_bound (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .start_i(trace_start),
    .dfi_i  (dfi_out),
    .scrub_i(scrub_phase)
  );

  vd_maint_monitor u_maint (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .dfi_i  (dfi_out),
    .phy_i  (dfi_in),
    .scrub_o(scrub_phase)
  );

  // Load signals of the wide data registers, five per port and then those of
  // the data path and the DFI block, in the order of the specification
  localparam int unsigned PortLoads = 5;
  localparam int unsigned CoreLoads = ScrubEnable ? 11 : 10;
  localparam int unsigned NumLoadNames = NumPorts * PortLoads + CoreLoads;
  localparam int unsigned CoreLoadBase = NumPorts * PortLoads;

  logic [NumLoadNames-1:0] load_enables;

`ifdef VD_GATES
  // A netlist keeps no load names, so a gate-level run measures no loads
  assign load_enables = '0;
`else
  for (genvar p = 0; p < NumPorts; p++) begin : g_port_load
    assign load_enables[PortLoads*p+0] = u_dut.g_port[p].u_axi_port.u_wr.u_wdata.skid_load;
    assign load_enables[PortLoads*p+1] = u_dut.g_port[p].u_axi_port.u_wr.u_wdata.asm_load;
    assign load_enables[PortLoads*p+2] = u_dut.g_port[p].u_axi_port.u_wr.u_wdata.fetch_load;
    assign load_enables[PortLoads*p+3] = u_dut.g_port[p].u_axi_port.u_rd.held_load;
    assign load_enables[PortLoads*p+4] = u_dut.g_port[p].u_axi_port.u_rd.r_load;
  end

  assign load_enables[CoreLoadBase+0] = u_dut.u_dp.u_wr.line_load;
  assign load_enables[CoreLoadBase+1] = u_dut.u_dp.u_rd.s1_load;
  assign load_enables[CoreLoadBase+2] = u_dut.u_dp.u_rd.fill_load;
  assign load_enables[CoreLoadBase+3] = u_dut.u_dp.u_rmw.store_load;
  assign load_enables[CoreLoadBase+4] = u_dut.u_dp.u_rmw.fetch_load;
  assign load_enables[CoreLoadBase+5] = u_dut.u_dfi.u_wr.line_load;
  assign load_enables[CoreLoadBase+6] = u_dut.u_dfi.u_wr.data_load;
  assign load_enables[CoreLoadBase+7] = u_dut.u_dfi.u_rd.in_load;
  assign load_enables[CoreLoadBase+8] = u_dut.u_dfi.u_rd.asm_load;
  assign load_enables[CoreLoadBase+9] = u_dut.u_dfi.u_rd.line_load;
`ifndef VD_BUILD_MIN
  assign load_enables[CoreLoadBase+10] = u_dut.u_dp.g_scrub.u_scrub.line_load;
`endif
`endif

  // Update slot start, which the self-refresh race tests align to. A netlist
  // keeps no such name, and no gate-level run uses it.
  logic upd_slot_start;

`ifdef VD_GATES
  assign upd_slot_start = 1'b0;
`else
  assign upd_slot_start = u_dut.u_ref.u_upd.start_i;
`endif

  vd_power_monitor #(
    .NumLoads(NumLoadNames)
  ) u_pwr (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .axi_req_i(axi_req),
    .axi_rsp_i(axi_rsp),
    .dfi_i    (dfi_out),
    .load_i   (load_enables)
  );

  // ===========================================================================
  // Tests
  // ===========================================================================
  `include "vd_test_lib.svh"
  `include "vd_tests.svh"
  `include "vd_maint_tests.svh"
  `include "vd_soft_tests.svh"
  `include "vd_master_tests.svh"
  `include "vd_scrub_tests.svh"
  `include "vd_bound_tests.svh"
  `include "vd_review_tests.svh"
  `include "vd_cover_tests.svh"
  `include "vd_stage_tests.svh"

endmodule
