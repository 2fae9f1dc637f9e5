// =============================================================================
// vd_plan_bind.sv : test plan cover points bound into the controller
// =============================================================================

bind vd_ddrc vd_plan_cover u_plan_cover (
  .clk_i           (clk_i),
  .rst_ni          (rst_core_n),
  .cas_issue_i     (u_arb.cas_issue),
  .pa_issue_i      (u_arb.pa_issue),
  .hard_head_i     (hard_head),
  .pool_cas_i      (pool_cas),
  .ref_slot_i      (ref_slot),
  .ecc_log_i       (ecc_log),
  .soft_req_valid_i(soft_req_valid),
  .soft_req_ready_i(soft_req_ready)
);
