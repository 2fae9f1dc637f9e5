// =============================================================================
// arb_fail_pkg.sv : count of failed design assertions
// =============================================================================

package arb_fail_pkg;

  int failures = 0;

endpackage

`include "arb_assert.svh"
