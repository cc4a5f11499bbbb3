// tb_dpath5: unit testbench of the DDR5 data-path stages of one server-ddr5 subchannel: the
// write-data stage ard_wrpath_wdata_ddr5 and the read capture ard_rdret_cap_ddr5 with the
// holding FIFO and the decoder (ard_rdret_dec_ddr5), in a loop-back through a DFI data model
// (dpath5_env): random lines are written through the write buffer model, stored as driven on
// the DFI write data and read back on the DFI read data with faults (one pin, one x4 device in
// one or both halves, two devices, the line of another address, swapped halves, a dropped or
// an extra read-data valid, the read capture's diagnostic injection of a capture order fault);
// write-buffer lines carry byte-parity, address-parity, address and subchannel faults (a line
// of the other subchannel must leave no burst on the DFI and pulse o_subch_err). Expected
// bursts and decoded lines come from the C++ model's DDR5 codec (dpath5_model.cpp), never from
// the RTL. Both stages see one column-command stream.
// Plusargs: +SEED=<n>, +ROUNDS=<n> (default 12). Prints TEST PASSED only when every check
// passed and every read was answered, else TEST FAILED.
module tb_dpath5;
  import ard_pkg::*;
  import ard_ddr5_pkg::*;
  import dpath5_tb_pkg::*;

  localparam ddr5_cfg_t CFG = CFG_SERVER_DDR5;
  localparam longint MAX_CYCLES = 400_000;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = ~clk;
  end

  dpath5_if u_if (.clk(clk));

  ard_wrpath_wdata_ddr5 #(
    .CFG(CFG)
  ) u_wr (
    .i_clk             (clk),
    .i_rst_n           (u_if.rst_n),
    .i_tphy_wrlat      (u_if.tphy_wrlat),
    .i_subch           (u_if.subch),
    .i_fold_en         (u_if.fold_en),
    .i_inject          (u_if.inject),
    .i_inject_half     (u_if.inject_half),
    .i_col_cmd         (u_if.col_cmd),
    .i_col_wq_idx      (u_if.col_wq_idx),
    .o_rd_req          (u_if.rd_req),
    .o_rd_idx          (u_if.rd_idx),
    .i_rd_data         (u_if.rd_data),
    .i_rd_par          (u_if.rd_par),
    .i_rd_addr         (u_if.rd_addr),
    .i_rd_addr_par     (u_if.rd_addr_par),
    .i_rd_poison       (u_if.rd_poison),
    .o_poison_set_valid(u_if.poison_set_valid),
    .o_poison_set_idx  (u_if.poison_set_idx),
    .o_dfi_wrdata      (u_if.dfi_wrdata),
    .o_dfi_wrdata_en   (u_if.dfi_wrdata_en),
    .o_dfi_wrdata_cs_n (u_if.dfi_wrdata_cs_n),
    .o_enc_par_err     (u_if.enc_par_err),
    .o_subch_err       (u_if.subch_err),
    .o_wr_beats        (u_if.wr_beats)
  );

  ard_rdret_dec_ddr5 #(
    .CFG(CFG)
  ) u_rd (
    .i_clk             (clk),
    .i_rst_n           (u_if.rst_n),
    .i_trddata_en      (u_if.trddata_en),
    .i_tphy_rdlat      (u_if.tphy_rdlat),
    .i_fold_en         (u_if.fold_en),
    .i_ecc_en          (u_if.ecc_en),
    .i_inject          (u_if.inject),
    .i_subch           (u_if.subch),
    .i_dev_mark        (u_if.dev_mark),
    .i_col_cmd         (u_if.col_cmd),
    .i_col_rq_idx      (u_if.col_rq_idx),
    .i_col_kind        (u_if.col_kind),
    .i_col_addr        (u_if.col_addr),
    .i_dfi_rddata      (u_if.dfi_rddata),
    .i_dfi_rddata_valid(u_if.dfi_rddata_valid),
    .o_valid           (u_if.o_valid),
    .i_ready           (u_if.i_ready),
    .o_data            (u_if.o_data),
    .o_class           (u_if.o_class),
    .o_worse_half      (u_if.o_worse_half),
    .o_cw_class        (u_if.o_cw_class),
    .o_addr_rx         (u_if.o_addr_rx),
    .o_err_pos         (u_if.o_err_pos),
    .o_err_num         (u_if.o_err_num),
    .o_err_dev         (u_if.o_err_dev),
    .o_mark_used       (u_if.o_mark_used),
    .o_syndrome        (u_if.o_syndrome),
    .o_verr            (u_if.o_verr),
    .o_rq_idx          (u_if.o_rq_idx),
    .o_kind            (u_if.o_kind),
    .o_addr            (u_if.o_addr),
    .o_credit_return   (u_if.credit_return),
    .o_rd_valid_err    (u_if.rd_valid_err),
    .o_rd_beats        (u_if.rd_beats)
  );

  // The capture stage's line output, for the no-added-cycle check.
  assign u_if.cap_valid = u_rd.cap_valid;

  // Diagnostic print of the write stage's line checks (+DEBUG_WR=<n>: the first n lines).
  int unsigned dbg_wr;
  initial begin
    if (!$value$plusargs("DEBUG_WR=%d", dbg_wr)) dbg_wr = 0;
  end
  always @(posedge clk) begin
    if (dbg_wr > 0 && u_wr.c_valid_r === 1'b1) begin
      $display("debug: line %h par_err %b addr_err %b cmd %h addr_par %h (%h) half %b",
               u_wr.c_addr_r, u_wr.c_par_err, u_wr.c_addr_err, u_wr.c_ent_r, u_wr.c_addr_par_r,
               ard_pkg::line_addr_par(u_wr.c_addr_r), u_wr.c_addr_r.half);
      dbg_wr--;
    end
  end

  dpath5_env env;

  initial begin
    int unsigned seed;
    int unsigned rounds;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 12;
    void'($urandom(seed));
    $display("tb_dpath5: seed %0d, %0d rounds", seed, rounds);
    env = new(u_if, (seed % 2) == 1, MAX_CYCLES);
    env.run(rounds);
    env.report();
    if (env.timed_out) begin
      $display("TEST FAILED: time-out after %0d cycles (%0d reads unanswered)", env.cyc,
               env.sb.q.size());
    end else if (env.errors() != 0) begin
      $display("TEST FAILED: %0d errors (write buffer %0d, DFI %0d, decoded lines %0d, events %0d)",
               env.errors(), env.wbuf.errors, env.dfi.errors, env.sb.errors, env.gen.errors);
    end else if (env.sb.n_checked == 0 || env.dfi.n_wr_bursts == 0 ||
                 env.sb.n_checked != env.gen.rd_id) begin
      $display("TEST FAILED: %0d of %0d reads checked, %0d write bursts", env.sb.n_checked,
               env.gen.rd_id, env.dfi.n_wr_bursts);
    end else if (rounds > 2 && (env.gen.n_rd_inj == 0 || env.gen.n_subch == 0)) begin
      $display("TEST FAILED: %0d capture order faults injected, %0d lines of the other %s",
               env.gen.n_rd_inj, env.gen.n_subch, "subchannel (each at least one expected)");
    end else begin
      $display("TEST PASSED: %0d write bursts and %0d decoded lines checked, 0 errors",
               env.dfi.n_wr_bursts, env.sb.n_checked);
    end
    $finish;
  end

endmodule
