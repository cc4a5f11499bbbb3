// ard_test_scrub_elog: error log first / latest / overflow, W1C and clear, from
// doc/registers.rst ("Error log") and doc/units/scrub.rst ("Error log"). Five single port reads
// of lines with stored CEs: the first record is the first read's CE, the latest the fifth's,
// ELOG_OVERFLOW = 3 (the latest record overwritten while it was not the first), every record
// as the model predicts it (class, source, port, address, syndromes, positions, device); the
// time stamps grow. ELOG_IRQ_STATUS is W1C per bit; ELOG_CTRL[0] empties both records and the
// overflow count. Then a poisoned line (SLVERR at once: POISON record with the complemented
// address) and a line holding another line's codeword (ADDR, retried: the first record stays
// the POISON one, the latest is the last retry with the reconstructed address, overflow 2).
// With ELOG_IRQ_ENABLE cleared an error still sets its ELOG_IRQ_STATUS bit but not IRQ_ELOG.
class ard_test_scrub_elog extends ard_test_scrub_base;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  virtual task body();
    bit [31:0] la;
    bit [31:0] la2;
    bit [31:0] ce_lines[5];
    bit [31:0] t0;
    bit [31:0] t1;
    ard_elog_sb::rec_t exp_first;
    ard_elog_sb::rec_t exp_last;
    ard_model_pkg::model_burst_t burst;
    ard_model_pkg::model_line_t data;
    scrub_setup();
    preload_box();
    clear_log();
    for (int unsigned k = 0; k < 5; k++) begin
      la = box_line_at(11 * k + 2);
      ce_lines[k] = la;
      store_pin_fault(la, $urandom_range(NUM_PINS - 1), 8'($urandom_range(1, 255)));
      if (k == 0)
        exp_first = elog.predict_dec(stored(la), la, ard_elog_sb::SRC_PORT, 0, 0, 1'b1, 1'b0);
      exp_last = elog.predict_dec(stored(la), la, ard_elog_sb::SRC_PORT, 0, 0, 1'b1, 1'b0);
      read_line(0, box_axi(la), 16'(k));
      if (k == 0) begin
        check_log(exp_first, exp_first, 0, "one CE");
        rd(ELOG_FIRST_TIME, t0);
      end
    end
    check_log(exp_first, exp_last, 3, "five CEs");
    rd(ELOG_LAST_TIME, t1);
    if (t1 == t0 || (t1 - t0) > 32'h4000_0000)
      fail($sformatf("time stamps: first %0d, latest %0d", t0, t1));
    expect_reg(IRQ_STATUS, 32'(1) << IRQ_ELOG, 32'(1) << IRQ_ELOG, "IRQ_ELOG");
    // W1C: writing 0 or another class's bit leaves the CE bit; writing it clears it.
    expect_reg(ELOG_IRQ_STATUS, 32'h2, 32'h3ffe, "CE class only");
    wr(ELOG_IRQ_STATUS, 32'h0);
    expect_reg(ELOG_IRQ_STATUS, 32'h2, 32'h3ffe, "W1C of 0");
    wr(ELOG_IRQ_STATUS, 32'h3ffc);
    expect_reg(ELOG_IRQ_STATUS, 32'h2, 32'h3ffe, "W1C of other classes");
    wr(ELOG_IRQ_STATUS, 32'h2);
    expect_reg(ELOG_IRQ_STATUS, 32'h0, 32'h3ffe, "W1C of the CE class");
    // The records stay until ELOG_CTRL[0].
    check_log(exp_first, exp_last, 3, "after the W1C");
    wr(ELOG_CTRL, 32'h1);
    elog.check_empty("ELOG_CTRL clear");
    // POISON: a line written poisoned (complemented address folded in).
    la = box_line_at(90);
    for (int w = 0; w < 16; w++) data[w*32+:32] = $urandom();
    ard_model_pkg::ard_model_encode(data, int'(la), 1, burst);
    env.ddr.poke(la, burst[8*NUM_PINS-1:0]);
    exp_first = elog.predict_dec(stored(la), la, ard_elog_sb::SRC_PORT, 0, 0, 1'b1, 1'b0);
    if (exp_first.cls != ard_elog_sb::LOG_POISON || exp_first.addr_rx != ~la)
      fail($sformatf(
           "model: poisoned line class %0d, received address %08h", exp_first.cls, exp_first.addr_rx
           ));
    read_line(0, box_axi(la), 16'h1);
    if (slverr_of(int'(la)) == 0) fail("poisoned line: not answered SLVERR");
    check_log(exp_first, exp_first, 0, "poisoned line");
    // ADDR: the codeword of another line (one row bit apart) stored at la2.
    la2 = box_line_at(100);
    ard_model_pkg::ard_model_encode(data, int'(la2 ^ 32'h0000_0080), 0, burst);
    env.ddr.poke(la2, burst[8*NUM_PINS-1:0]);
    exp_last = elog.predict_dec(stored(la2), la2, ard_elog_sb::SRC_PORT, 0, RETRY_MAX, 1'b1, 1'b0);
    if (exp_last.cls != ard_elog_sb::LOG_ADDR || exp_last.addr_rx != (la2 ^ 32'h80))
      fail($sformatf(
           "model: wrong-line codeword class %0d, received address %08h",
           exp_last.cls,
           exp_last.addr_rx
           ));
    wr(ELOG_IRQ_ENABLE, 32'h0);
    wr(IRQ_STATUS, 32'hffff_ffff);
    read_line(0, box_axi(la2), 16'h2);
    if (slverr_of(int'(la2)) == 0) fail("wrong-line codeword: not answered SLVERR");
    check_log(exp_first, exp_last, RETRY_MAX, "address error after the poisoned line");
    expect_reg(ELOG_IRQ_STATUS, 32'hc, 32'h3ffe, "ADDR and POISON classes");
    expect_reg(IRQ_STATUS, 32'h0, 32'(1) << IRQ_ELOG, "no IRQ_ELOG with the classes disabled");
    wr(ELOG_IRQ_ENABLE, 32'h3ffe);
    // Every faulty line rewritten clean for the end-of-test storage check (demand scrub is
    // off: the CE lines keep their stored error).
    write_line(0, box_axi(la));
    write_line(0, box_axi(la2));
    foreach (ce_lines[k]) write_line(0, box_axi(ce_lines[k]));
    elog_verdict();
  endtask

endclass
