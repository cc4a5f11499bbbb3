// Property checkers of the blocks that SymbiYosys proves, bound into every instance of those
// blocks in the test builds (dv/run_tests.py adds this list to every build).
dv/formal/ard_sync_fifo_props.sv
dv/formal/ard_rr_arb_props.sv
dv/formal/ard_port_freelist_props.sv
dv/formal/ard_age_order_chk.sv
dv/formal/ard_age_matrix_props.sv
dv/formal/ard_rdq_props.sv
dv/formal/ard_sched_props.sv
dv/formal/ard_rdret_hold_props.sv
dv/formal/ard_cim_hist_props.sv
dv/formal/ard_refresh_rank_props.sv
dv/formal/ard_formal_bind.sv
