// =============================================================================
// pwr_tb_pkg.sv : shared types and failure count of the power testbench
// =============================================================================

package pwr_tb_pkg;

  import vd_pkg::*;

  int failures = 0;  // design assertions
  int errors = 0;  // checker and testbench

  function automatic void fail(input string msg);
    errors++;
    $error("tb_pwr: %s", msg);
  endfunction

  // CKE state of a rank as the testbench sees it
  typedef enum int {
    CkeUp   = 0,
    CkeDown = 1,
    CkeSelf = 2
  } cke_e;

  localparam longint Never = -100000;

  function automatic longint lmax(input longint a, input longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic int ceil4(input int value);
    return (value + 3) / 4;
  endfunction

  function automatic bit is_exit(input cmd_e cmd);
    return (cmd == CmdPdx) || (cmd == CmdSrx);
  endfunction

endpackage

`include "pwr_assert.svh"
