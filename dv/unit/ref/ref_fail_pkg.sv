// =============================================================================
// ref_fail_pkg.sv : failure counts of the refresh testbench
// =============================================================================

package ref_fail_pkg;

  int failures = 0;  // design assertions
  int errors = 0;  // checker and testbench

  function automatic void fail(input string msg);
    errors++;
    $error("tb_ref: %s", msg);
  endfunction

endpackage

`include "ref_assert.svh"
