// tb_wrrd5: unit testbench of the write path (ard_wrpath) and the read return path (ard_rdret)
// of one server-ddr5 subchannel (CFG_SERVER_DDR5_CTRL), connected as the channel connects them
// (forwarded lines and RMW old lines between them), and the subchannel's read data enable
// (ard_rdret_rden_ddr5). The environment (wrrd5_env) plays the
// arbiter, the queues and the scheduler: it writes lines into the write buffer (whole lines,
// partial lines completed by an RMW read, lines with a byte-parity fault, a diagnostic address
// injection into one codeword), issues their WRs, forwards write-buffer lines, and reads the
// lines back as port, scrub and RMW reads, retrying what the read return path retries. The DFI
// data model (wrrd5_dfi) checks every write burst against the C++ model's DDR5 encoder and loops
// the stored bursts back at the read latency with faults (symbol errors in one or both halves,
// two devices, the other half of a line of another address, swapped halves, a dropped valid)
// and a command address-parity fault; the scoreboard (wrrd5_sb) checks every decoder report,
// reorder-buffer write, RMW line, retry and retire against the model's decoder (never the RTL).
// Plusargs: +SEED=<n>, +ROUNDS=<n> (default 6), +DEBUG (every read issue and report printed).
// Prints TEST PASSED only when every check passed and every request was answered, else TEST
// FAILED.
module tb_wrrd5;
  import ard_pkg::*;
  import ard_ddr5_pkg::*;
  import wrrd5_tb_pkg::*;

  localparam cfg_t CFG = CFG_SERVER_DDR5_CTRL;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = ~clk;
  end

  wrrd5_if u_if (.clk(clk));

  ard_wrpath #(
    .CFG(CFG)
  ) u_wrpath (
    .i_clk            (clk),
    .i_rst_n          (u_if.rst_n),
    .i_dfi            (u_if.dfi),
    .i_ecc            (u_if.ecc),
    .i_subch          (u_if.subch),
    .i_inject         (u_if.inject),
    .i_op_valid       (u_if.op_valid),
    .i_op_idx         (u_if.op_idx),
    .i_op_merge       (u_if.op_merge),
    .i_op_data        (u_if.op_data),
    .i_op_mask        (u_if.op_mask),
    .i_op_par         (u_if.op_par),
    .i_op_addr_par    (u_if.op_addr_par),
    .i_op_poison      (u_if.op_poison),
    .o_op_done        (u_if.op_done),
    .i_fwd_valid      (u_if.fwd_valid),
    .i_fwd_idx        (u_if.fwd_idx),
    .i_fwd_port       (u_if.fwd_port),
    .i_fwd_slot       (u_if.fwd_slot),
    .o_fwd_done       (u_if.fwd_done),
    .o_fwd_line_valid (u_if.fwd_line_valid),
    .i_fwd_line_ready (u_if.fwd_line_ready),
    .o_fwd_line_port  (u_if.fwd_line_port),
    .o_fwd_line_slot  (u_if.fwd_line_slot),
    .o_fwd_line_data  (u_if.fwd_line_data),
    .o_fwd_line_err   (u_if.fwd_line_err),
    .i_rmw_valid      (u_if.rmw_valid),
    .o_rmw_ready      (u_if.rmw_ready),
    .i_rmw_idx        (u_if.rmw_idx),
    .i_rmw_data       (u_if.rmw_data),
    .i_rmw_ue         (u_if.rmw_ue),
    .o_whole_set_valid(u_if.whole_set_valid),
    .o_whole_set_idx  (u_if.whole_set_idx),
    .o_rmw_done_valid (u_if.rmw_done_valid),
    .o_rmw_done_idx   (u_if.rmw_done_idx),
    .i_col_cmd        (u_if.col_cmd),
    .i_retire_valid   (u_if.retire_valid),
    .i_retire_idx     (u_if.retire_idx),
    .o_dfi_wrdata     (u_if.dfi_wrdata),
    .o_dfi_wrdata_en  (u_if.dfi_wrdata_en),
    .o_dfi_wrdata_cs_n(u_if.dfi_wrdata_cs_n),
    .o_wbuf_ce        (u_if.wbuf_ce),
    .o_wbuf_ue        (u_if.wbuf_ue),
    .o_enc_par_err    (u_if.enc_par_err),
    .o_subch_err      (u_if.subch_err),
    .o_wr_beats       (u_if.wr_beats)
  );

  ard_rdret #(
    .CFG(CFG)
  ) u_rdret (
    .i_clk             (clk),
    .i_rst_n           (u_if.rst_n),
    .i_dfi             (u_if.dfi),
    .i_ecc             (u_if.ecc),
    .i_inject          (u_if.inject),
    .i_subch           (u_if.subch),
    .i_dev_mark        (u_if.dev_mark),
    .i_col_cmd         (u_if.col_cmd),
    .o_lookup_idx      (u_if.lookup_idx),
    .i_lookup_kind     (u_if.lookup_kind),
    .i_lookup_port     (u_if.lookup_port),
    .i_lookup_slot     (u_if.lookup_slot),
    .i_lookup_wq_idx   (u_if.lookup_wq_idx),
    .i_lookup_addr_par (u_if.lookup_addr_par),
    .i_dfi_rddata      (u_if.dfi_rddata),
    .i_dfi_rddata_valid(u_if.dfi_rddata_valid),
    .i_fwd_valid       (u_if.fwd_line_valid),
    .o_fwd_ready       (u_if.fwd_line_ready),
    .i_fwd_port        (u_if.fwd_line_port),
    .i_fwd_slot        (u_if.fwd_line_slot),
    .i_fwd_data        (u_if.fwd_line_data),
    .i_fwd_err         (u_if.fwd_line_err),
    .o_rob_wr_valid    (u_if.rob_wr_valid),
    .o_rob_wr_slot     (u_if.rob_wr_slot),
    .o_rob_wr_data     (u_if.rob_wr_data),
    .o_rob_wr_err      (u_if.rob_wr_err),
    .o_rmw_valid       (u_if.rmw_valid),
    .i_rmw_ready       (u_if.rmw_ready),
    .o_rmw_idx         (u_if.rmw_idx),
    .o_rmw_data        (u_if.rmw_data),
    .o_rmw_ue          (u_if.rmw_ue),
    .o_rq_retire_valid (u_if.rq_retire_valid),
    .o_rq_retire_idx   (u_if.rq_retire_idx),
    .o_rq_retry_valid  (u_if.rq_retry_valid),
    .o_rq_retry_idx    (u_if.rq_retry_idx),
    .o_rd_credit_return(u_if.rd_credit_return),
    .o_ecc_ce          (u_if.ecc_ce),
    .o_ecc_ue          (u_if.ecc_ue),
    .o_ecc_addr        (u_if.ecc_addr),
    .o_rd_valid_err    (u_if.rd_valid_err),
    .o_rd_beats        (u_if.rd_beats),
    .o_dec_report      (u_if.dec_report),
    .o_dec_data        (u_if.dec_data)
  );

  ard_rdret_rden_ddr5 #(
    .CFG(CFG)
  ) u_rden (
    .i_clk            (clk),
    .i_rst_n          (u_if.rst_n),
    .i_trddata_en     (u_if.dfi.trddata_en),
    .i_col_cmd        (u_if.col_cmd),
    .o_dfi_rddata_en  (u_if.dfi_rddata_en),
    .o_dfi_rddata_cs_n(u_if.dfi_rddata_cs_n)
  );

  wrrd5_env env;

  initial begin
    int unsigned seed;
    int unsigned rounds;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 6;
    void'($urandom(seed));
    $display("tb_wrrd5: seed %0d, %0d rounds", seed, rounds);
    env = new(u_if, seed);
    env.run(rounds);
    env.report();
    if (env.timed_out) begin
      $display("TEST FAILED: time-out after %0d cycles", env.cyc);
    end else if (env.errors() != 0) begin
      $display("TEST FAILED: %0d errors (DFI %0d, read return %0d, environment %0d)", env.errors(),
               env.dfi.errors, env.sb.errors, env.n_env_err);
    end else if (!env.all_answered()) begin
      $display("TEST FAILED: not every request was answered and checked");
    end else begin
      $display("TEST PASSED: %0d write bursts, %0d decoded lines, %0d forwarded lines checked",
               env.dfi.n_wr_bursts, env.sb.n_reports, env.sb.n_fwd);
    end
    $finish;
  end

endmodule
