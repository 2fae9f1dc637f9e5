// =============================================================================
// vd_soft_pkg.sv : soft scheduler pool types and helpers
// =============================================================================

package vd_soft_pkg;

  import vd_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned CasCands = 3;  // registered per rank, two reach the arbiter
  localparam int unsigned PaCands = 2;
  localparam int unsigned RcdWidth = 6;  // controller cycles
  localparam int unsigned PassWidth = 8;
  localparam int unsigned CountWidth = PoolIdxWidth + 1;
  localparam int unsigned NumShared = NumRmw - RmwSharedBase;
  localparam int unsigned KeyWidth = 2 + $bits(qos_t);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef logic [PoolDepth-1:0] pool_vec_t;
  typedef logic [PoolIdxWidth-1:0] pool_idx_t;
  typedef logic [RcdWidth-1:0] rcd_t;
  typedef logic [PassWidth-1:0] pass_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [NumShared-1:0] shared_vec_t;

  typedef enum logic [1:0] {
    StageWait  = 2'd0,  // next command is the first of the line
    StageRmwRd = 2'd1,  // RMW read issued, old line not yet stored
    StageRmwWr = 2'd2   // old line stored, RMW write pending
  } stage_e;

  // Soft CAS decided in the previous cycle
  typedef struct packed {
    logic  valid;
    logic  write;
    rank_t rank;
    bg_t   bg;
    port_t port;
    slot_t slot;
    logic  rmw;
  } cas_prev_t;

  // PRE, ACT or PREA decided in the previous cycle, from any source
  typedef struct packed {
    logic  valid;
    logic  act;
    logic  all;
    rank_t rank;
    bg_t   bg;
    ba_t   ba;
    row_t  row;
  } pa_prev_t;

  // Fields that name a soft CAS in the issue register
  typedef struct packed {
    logic  write;
    port_t port;
    slot_t slot;
    logic  rmw;
  } cas_key_t;

  // Soft CAS candidate on its way to a decision
  typedef struct packed {
    logic      valid;
    pool_idx_t entry;
    cas_key_t  key;
  } cas_sent_t;

  // Fixed fields of an entry
  typedef struct packed {
    port_t    port;
    slot_t    slot;
    logic     write;
    logic     partial;
    rmw_idx_t rmw_idx;
    qos_t     qos;
    rank_t    rank;
    bg_t      bg;
    ba_t      ba;
    row_t     row;
    lcol_t    col;
  } soft_line_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // The comparisons take whole lines and read only the fields they compare
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_bank(input soft_line_t a, input soft_line_t b);
    return (a.rank == b.rank) && (a.bg == b.bg) && (a.ba == b.ba);
  endfunction

  function automatic logic same_line(input soft_line_t a, input soft_line_t b);
    return same_bank(a, b) && (a.row == b.row) && (a.col == b.col);
  endfunction

  // Port, slot and direction name one line in flight
  function automatic logic same_owner(input soft_line_t a, input soft_line_t b);
    return (a.port == b.port) && (a.slot == b.slot) && (a.write == b.write);
  endfunction

  function automatic cas_tag_t line_tag(input soft_line_t line);
    cas_tag_t tag;
    tag.port    = line.port;
    tag.slot    = line.slot;
    tag.rmw     = line.partial;
    tag.rmw_idx = line.partial ? line.rmw_idx : '0;
    tag.scrub   = 1'b0;
    return tag;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Number of set bits as one-hot: bit n for a count of n, bit 3 for three
  // or more. A balanced tree of one-hot merges is shallower than adders.
  function automatic logic [3:0] count_onehot(input pool_vec_t vec);
    logic [3:0] level[PoolDepth];
    for (int i = 0; i < PoolDepth; i++) begin
      level[i] = vec[i] ? 4'b0010 : 4'b0001;
    end
    for (int width = PoolDepth / 2; width >= 1; width = width / 2) begin
      for (int n = 0; n < width; n++) begin
        logic [3:0] a;
        logic [3:0] b;
        a = level[2*n];
        b = level[2*n+1];
        level[n] = {
          a[3] || b[3] || (a[2] && (b[1] || b[2])) || (a[1] && b[2]),
          (a[2] && b[0]) || (a[1] && b[1]) || (a[0] && b[2]),
          (a[1] && b[0]) || (a[0] && b[1]),
          a[0] && b[0]
        };
      end
    end
    return level[0];
  endfunction

  // Lowest clear bit as one-hot, zero when every bit is set. Each bit takes
  // its own reduction of the bits below, which is shallower than a borrow
  // chain.
  function automatic pool_vec_t first_clear(input pool_vec_t vec);
    pool_vec_t first;
    for (int i = 0; i < PoolDepth; i++) begin
      pool_vec_t below;
      below    = (pool_vec_t'(1) << i) - pool_vec_t'(1);
      first[i] = !vec[i] && ((vec & below) == below);
    end
    return first;
  endfunction

endpackage
