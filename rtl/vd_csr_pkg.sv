// =============================================================================
// vd_csr_pkg.sv : register file crossing and commit check types
// =============================================================================

package vd_csr_pkg;

  import vd_pkg::*;

  // ---------------------------------------------------------------------------
  // Register access crossing the clock domains
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic        write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
  } csr_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic        err;
  } csr_rsp_t;

  // Word index of a byte address
  typedef logic [13:0] word_t;

  // ---------------------------------------------------------------------------
  // Commit check, one port's configuration reduced to what the checks use
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                hard_port;  // enabled hard port
    logic                soft_port;  // enabled soft port
    rank_t               rank;
    logic                rank_hard;  // its rank has the hard role
    logic [NumBanks-1:0] banks;      // banks of the used table entries
    logic                repeats;    // used entries name a bank twice
    logic                groups_ok;  // legal table size, all bank groups
    logic [19:0]         base;       // window base, address bits 39:20
    logic [5:0]          size_log2;
  } port_facts_t;

  // One rank's power-down budget, soft rank table entry, refresh slot and CKE
  typedef struct packed {
    logic        budget_used;  // hard rank with power-down enabled
    logic [16:0] need;         // bound plus exit time
    logic [15:0] budget;
    logic        table_used;   // rank select value reachable by soft ports
    logic        table_hard;   // table entry names a hard rank
    logic        slot_over;    // refresh slot, scrub included, longer than W
    logic        cke_low;      // rank in use whose CKE init never raised
  } rank_facts_t;

endpackage
