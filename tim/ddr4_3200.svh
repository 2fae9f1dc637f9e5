// =============================================================================
// ddr4_3200.svh : DDR4-3200 timing set, 8 Gb x8, 1 KB page
// =============================================================================
//
// Values are in nCK at tCK = 0.625 ns, rounded up. Sources, by document and
// table:
//   [SB]  DDR4 SDRAM standard (JESD79-4), speed bins, DDR4-3200AA (22-22-22)
//   [TP]  DDR4 SDRAM standard (JESD79-4), timing parameters by speed bin,
//         DDR4-3200 column
//   [RF]  DDR4 SDRAM standard (JESD79-4), refresh parameters by device density
//   [PD]  DDR4 SDRAM standard (JESD79-4), power-down entry definitions
//   [CTL] controller choice, not a device parameter

localparam vd_reg_pkg::timing_t TimingSet = '{
  cl:     8'd22,     // [SB] CL 22
  cwl:    8'd20,     // [SB] CWL 20, second set of the 3200 bin
  rcd:    8'd22,     // [SB] tRCD 13.75 ns
  rp:     8'd22,     // [SB] tRP 13.75 ns
  ras:    8'd52,     // [SB] tRAS 32 ns
  rc:     8'd74,     // [SB] tRC 45.75 ns
  rtp:    8'd12,     // [TP] tRTP max(4 nCK, 7.5 ns)
  wr:     8'd24,     // [TP] tWR 15 ns
  ccd_s:  8'd4,      // [TP] tCCD_S 4 nCK
  ccd_l:  8'd8,      // [TP] tCCD_L max(5 nCK, 5 ns)
  rrd_s:  8'd4,      // [TP] tRRD_S(1K) max(4 nCK, 2.5 ns)
  rrd_l:  8'd8,      // [TP] tRRD_L(1K) max(4 nCK, 4.9 ns)
  faw:    8'd34,     // [TP] tFAW(1K) max(16 nCK, 21 ns)
  wtr_s:  8'd4,      // [TP] tWTR_S max(2 nCK, 2.5 ns)
  wtr_l:  8'd12,     // [TP] tWTR_L max(4 nCK, 7.5 ns)
  rtw:    8'd8,      // [TP] RD to WR: RL + BL/2 - WL + 2 nCK
  rtr:    8'd2,      // [CTL] DQ idle between ranks, ODT and DQS switch
  rfc:    10'd560,   // [RF] tRFC1 350 ns, 8 Gb
  refi:   16'd12480, // [RF] tREFI 7.8 us, up to 85 C
  xp:     8'd10,     // [TP] tXP max(4 nCK, 6 ns)
  cke:    8'd8,      // [TP] tCKE max(3 nCK, 5 ns)
  ckesr:  8'd9,      // [TP] tCKESR tCKE + 1 nCK
  rdpden: 8'd27,     // [PD] tRDPDEN RL + 4 + 1
  wrpden: 8'd48,     // [PD] tWRPDEN WL + 4 + tWR
  xs:     11'd576,   // [TP] tXS tRFC + 10 ns
  xsdll:  11'd1024,  // [TP] tXSDLL tDLLK, 1024 nCK
  mod:    8'd24,     // [TP] tMOD max(24 nCK, 15 ns)
  mrd:    8'd8,      // [TP] tMRD 8 nCK
  zqcs:   8'd128     // [TP] tZQCS 128 nCK
};

// PHY side of the DFI, in DFI PHY clocks. These follow the PHY model of the
// testbench and would come from the PHY data sheet in a product.
localparam vd_reg_pkg::dfi_cfg_t TimingDfi = '{
  tphy_wrlat:  6'd18,      // CWL - 2
  tphy_wrdata: 4'd2,
  trddata_en:  6'd20,      // CL - 2
  tphy_rdlat:  7'd16,
  odt_rd_map:  16'h0000,   // no ODT on reads
  odt_wr_map:  16'h8421    // each rank terminates its own writes
};
