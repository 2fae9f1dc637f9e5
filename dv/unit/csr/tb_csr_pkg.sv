// =============================================================================
// tb_csr_pkg.sv : settings shared by the register bench and its models
// =============================================================================

package tb_csr_pkg;

  // Synchronizer inputs that changed in the last cycle resolve at random
  bit sync_jitter = 1'b0;

endpackage
