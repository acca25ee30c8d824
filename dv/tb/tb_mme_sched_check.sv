// ============================================================================
// tb_mme_sched_check.sv : scheduling rule reference bound on the scheduler
// ============================================================================

// The reference runs only with +sched_check, and +sched_trace prints every
// grant and quantum end with the rule state behind it.
bind mme_sched tb_mme_sched_ref #(
  .NumSess(NumSess)
) sched_ref_bind (
  .clk_i              (clk_i),
  .rst_ni             (rst_ni),
  .sess_cfg_i         (sess_cfg_i),
  .enable_i           (enable_i),
  .quiesce_i          (quiesce_i),
  .sess_avail_i       (sess_avail_i),
  .resident_i         (resident_i),
  .sess_clear_i       (sess_clear_i),
  .grant_valid_i      (grant_valid_o),
  .grant_ready_i      (grant_ready_i),
  .grant_i            (grant_o),
  .quantum_end_valid_i(quantum_end_valid_i),
  .quantum_end_i      (quantum_end_i)
);
