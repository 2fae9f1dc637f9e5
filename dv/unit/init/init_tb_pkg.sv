// =============================================================================
// init_tb_pkg.sv : table encoding and failure count of the init testbench
// =============================================================================

package init_tb_pkg;

  int failures = 0;  // design assertions
  int errors = 0;  // checker and testbench

  function automatic void fail(input string msg);
    errors++;
    $error("tb_init: %s", msg);
  endfunction

  // Entry operations, word 0 bits 2:0
  typedef enum logic [2:0] {
    OpEnd   = 3'd0,
    OpWait  = 3'd1,
    OpReset = 3'd2,
    OpCke   = 3'd3,
    OpMrs   = 3'd4,
    OpZqcl  = 3'd5,
    OpPrea  = 3'd6,
    OpRef   = 3'd7
  } op_e;

endpackage

`include "init_assert.svh"
