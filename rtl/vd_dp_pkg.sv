// =============================================================================
// vd_dp_pkg.sv : SECDED code, return queue and scrub types
// =============================================================================

package vd_dp_pkg;

  import vd_pkg::*;

  // ---------------------------------------------------------------------------
  // (72,64) Hsiao SECDED code
  // ---------------------------------------------------------------------------
  // Odd-weight-column code of M. Y. Hsiao, "A Class of Optimal Minimum
  // Odd-weight-column SEC-DED Codes", IBM Journal of Research and Development,
  // 1970. Data bit j has column HsiaoCol[j]: the 56 weight-3 bytes in
  // ascending order, then the eight rotations of 8'h1F, so every check bit
  // covers exactly 26 data bits. Check bit i has the unit column 1 << i.
  localparam int unsigned SyndromeWidth = EccWidth;

  // verilog_format: off
  localparam logic [SyndromeWidth-1:0] HsiaoCol[DataWidth] = '{
    8'h07, 8'h0B, 8'h0D, 8'h0E, 8'h13, 8'h15, 8'h16, 8'h19,
    8'h1A, 8'h1C, 8'h23, 8'h25, 8'h26, 8'h29, 8'h2A, 8'h2C,
    8'h31, 8'h32, 8'h34, 8'h38, 8'h43, 8'h45, 8'h46, 8'h49,
    8'h4A, 8'h4C, 8'h51, 8'h52, 8'h54, 8'h58, 8'h61, 8'h62,
    8'h64, 8'h68, 8'h70, 8'h83, 8'h85, 8'h86, 8'h89, 8'h8A,
    8'h8C, 8'h91, 8'h92, 8'h94, 8'h98, 8'hA1, 8'hA2, 8'hA4,
    8'hA8, 8'hB0, 8'hC1, 8'hC2, 8'hC4, 8'hC8, 8'hD0, 8'hE0,
    8'h1F, 8'h3E, 8'h7C, 8'hF8, 8'hF1, 8'hE3, 8'hC7, 8'h8F
  };
  // verilog_format: on

  // Rows of the H matrix, the data bits covered by each check bit
  function automatic logic [EccWidth-1:0][DataWidth-1:0] hsiao_rows();
    logic [EccWidth-1:0][DataWidth-1:0] rows;
    for (int unsigned j = 0; j < DataWidth; j++) begin
      for (int unsigned i = 0; i < EccWidth; i++) begin
        rows[i][j] = HsiaoCol[j][i];
      end
    end
    return rows;
  endfunction

  localparam logic [EccWidth-1:0][DataWidth-1:0] HsiaoRow = hsiao_rows();

  // ---------------------------------------------------------------------------
  // Read return queue entry
  // ---------------------------------------------------------------------------
  typedef struct packed {
    cas_tag_t tag;
    rank_t    rank;
    bg_t      bg;
    ba_t      ba;
    row_t     row;
    lcol_t    col;
  } rtn_entry_t;

  // ---------------------------------------------------------------------------
  // Patrol scrubber
  // ---------------------------------------------------------------------------
  // Walk position of one rank. Bank group is the lowest field, so lines in a
  // row follow each other across the four bank groups.
  typedef struct packed {
    row_t  row;
    lcol_t col;
    ba_t   ba;
    bg_t   bg;
  } scrub_walk_t;

  localparam int unsigned ScrubWalkWidth = $bits(scrub_walk_t);

  typedef enum logic [2:0] {
    ScrubIdle  = 3'd0,
    ScrubAct   = 3'd1,
    ScrubRcd   = 3'd2,
    ScrubRead  = 3'd3,
    ScrubData  = 3'd4,
    ScrubWrite = 3'd5,
    ScrubPre   = 3'd6
  } scrub_state_e;

  // Outcome of a scrub read, one cycle after its line left the DFI block
  typedef struct packed {
    logic valid;
    logic lost;
    logic corrected;
    logic uncorrectable;
  } scrub_result_t;

endpackage
