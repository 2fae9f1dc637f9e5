// =============================================================================
// vd_scrub_tests.svh : scrubber and maintenance corner tests
// =============================================================================

// ===========================================================================
// Dispatch
// ===========================================================================
task automatic scrub_tests(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
