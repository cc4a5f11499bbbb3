// ard_test_scrub_patrol: the patrol scrub finds and repairs persistent errors, from
// doc/units/scrub.rst ("Patrol scrub") and doc/registers.rst. The scrub box (128 lines) holds
// random data; five lines, at least 16 walk positions apart, get a latent fault: a pin symbol,
// a whole x4 device (three pins of an x8 device), a check pin, two pins of one device, all
// stored in the device model, and one pin written through the write-path injection (INJ_CTRL
// kind 0, address match, once); a sixth line gets a two-device fault (UE, left as it is with
// SCRUB_CTRL[2] clear). One pass must count 5 CE and 1 UE lines and 5 write-backs, keep the
// first CE as the first record and the UE line's last retry as the latest (overflow: every
// other report), and leave every CE line clean with its data. Port reads of the repaired
// lines then log nothing (no CE), and a second pass finds only the UE line. The UE line is
// rewritten at the end.
class ard_test_scrub_patrol extends ard_test_scrub_base;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  virtual task body();
    bit [31:0] la[6];
    int unsigned idx[6];
    int unsigned pin_a;
    int unsigned dev_b;
    int unsigned pin_c;
    int unsigned pin_e;
    int unsigned d1;
    int unsigned d2;
    logic [8*NUM_PINS-1:0] raw;
    ard_elog_sb::rec_t exp_first;
    ard_elog_sb::rec_t exp_last;
    bit [31:0] d;
    scrub_setup();
    preload_box();
    set_box();
    // Walk positions: one per 20-line slot, the UE line last.
    for (int k = 0; k < 6; k++) begin
      idx[k] = 20 * k + $urandom_range(3);
      la[k] = box_line_at(idx[k]);
    end
    idx[5] = N_BOX - 1 - $urandom_range(2);
    la[5] = box_line_at(idx[5]);
    pin_a = $urandom_range(NUM_PINS - 1);
    dev_b = $urandom_range(NUM_DEV - 1);
    pin_c = NUM_DQ + $urandom_range(7);
    pin_e = $urandom_range(NUM_PINS - 1);
    d1 = $urandom_range(NUM_DEV - 1);
    d2 = (d1 + $urandom_range(1, NUM_DEV - 1)) % NUM_DEV;
    // Line 3: one pin corrupted by the write-path injection of a port write.
    wr(INJ_ADDR, la[3]);
    wr(INJ_SKIP, 32'h0);
    wr(INJ_CTRL, {8'($urandom_range(1, 255)), 3'b000, 5'd0, 1'b0, 7'(pin_e), 4'(INJ_PIN), 4'b0111});
    write_line(0, box_axi(la[3]));
    wr(INJ_CTRL, 32'h0);
    // Stored faults.
    store_pin_fault(la[0], pin_a, 8'($urandom_range(1, 255)));
    for (int j = 0; j < ((DEV_W == 4) ? 4 : 3); j++)
      store_pin_fault(la[1], pin_of(dev_b, j), 8'($urandom_range(1, 255)));
    store_pin_fault(la[2], pin_c, 8'($urandom_range(1, 255)));
    // Line 4: two pins of one device.
    store_pin_fault(la[4], pin_of(dev_b, 0), 8'($urandom_range(1, 255)));
    store_pin_fault(la[4], pin_of(dev_b, 1), 8'($urandom_range(1, 255)));
    store_pin_fault(la[5], pin_of(d1, 0), 8'($urandom_range(1, 255)));
    store_pin_fault(la[5], pin_of(d2, DEV_W - 1), 8'($urandom_range(1, 255)));
    for (int k = 0; k < 6; k++) begin
      if (stored_class(
              la[k]
          ) != ((k == 5) ? ard_model_pkg::MODEL_ERR_UE : ard_model_pkg::MODEL_ERR_CE))
        fail($sformatf("setup: line %0d (%08h) stored with class %0d", k, la[k], stored_class(la[k])
             ));
    end
    // Predictions from the stored bursts: the first CE, and the UE line's last retry.
    exp_first = elog.predict_dec(stored(la[0]), la[0], ard_elog_sb::SRC_SCRUB, 0, 0, 1'b1,
                                 1'b0);
    exp_last = elog.predict_dec(stored(la[5]), la[5], ard_elog_sb::SRC_SCRUB, 0, RETRY_MAX, 1'b1,
                                1'b0);
    clear_log();
    wr(SCRUB_CTRL, 32'h0);
    patrol_pass();
    expect_reg(IRQ_STATUS, 32'(1) << IRQ_SCRUB_DONE, 32'(1) << IRQ_SCRUB_DONE, "IRQ_SCRUB_DONE");
    expect_reg(SCRUB_ERR_CNT, 32'h0001_0005, 32'hffff_ffff, "5 CE lines and 1 UE line");
    expect_reg(SCRUB_WB_CNT, 32'h0000_0005, 32'hffff_ffff, "5 write-backs, none dropped");
    // 5 CE reports and 1 + RETRY_MAX UE reports; two are kept.
    check_log(exp_first, exp_last, 5 + 1 + RETRY_MAX - 2, "patrol pass");
    expect_reg(ELOG_IRQ_STATUS, 32'h12, 32'h1e, "CE and UE classes seen");
    for (int k = 0; k < 5; k++) expect_clean_stored(la[k], $sformatf("repaired line %0d", k));
    if (stored_class(la[5]) != ard_model_pkg::MODEL_ERR_UE)
      fail("the UE line was changed with SCRUB_CTRL[2] clear");
    // Port reads of the repaired lines: clean, nothing logged.
    clear_log();
    for (int k = 0; k < 5; k++) read_line(0, box_axi(la[k]), 16'(k));
    expect_reg(ELOG_IRQ_STATUS, 32'h0, 32'h1e, "no error on reads of repaired lines");
    elog.check_empty("reads of repaired lines");
    // A second pass finds the UE line only.
    patrol_pass();
    expect_reg(SCRUB_ERR_CNT, 32'h0002_0005, 32'hffff_ffff, "second pass: one more UE line");
    expect_reg(SCRUB_WB_CNT, 32'h0000_0005, 32'hffff_ffff, "second pass: no write-back");
    rd(ELOG_FIRST_INFO, d);
    if (d[3:0] != 4'(ard_elog_sb::LOG_UE))
      fail($sformatf("second pass: first record class %0d", d[3:0]));
    write_line(0, box_axi(la[5]));
    expect_clean_stored(la[5], "rewritten UE line");
    elog_verdict();
  endtask

endclass
