// ard_formal_bind: binds the property checkers of dv/formal into every instance of the blocks
// that SymbiYosys proves, so that the tests run the proved properties in Verilator.
bind ard_sync_fifo ard_sync_fifo_props #(
  .WIDTH(WIDTH),
  .DEPTH(DEPTH)
) u_sync_fifo_props (.*);

bind ard_rr_arb ard_rr_arb_props #(.N(N)) u_rr_arb_props (.*);

bind ard_port_freelist ard_port_freelist_props #(
  .N    (N),
  .IDX_W(IDX_W)
) u_port_freelist_props (.*);

bind ard_age_matrix ard_age_matrix_props #(
  .N   (N),
  .NINS(NINS)
) u_age_matrix_props (.*);

bind ard_rdq ard_rdq_props #(.CFG(CFG)) u_rdq_props (.*);

bind ard_sched ard_sched_props #(.CFG(CFG)) u_sched_props (.*);

bind ard_rdret_hold ard_rdret_hold_props #(
  .WIDTH(WIDTH),
  .DEPTH(DEPTH)
) u_rdret_hold_props (.*);

bind ard_cim_hist ard_cim_hist_props u_cim_hist_props (.*);

bind ard_refresh_rank ard_refresh_rank_props u_refresh_rank_props (.*);

