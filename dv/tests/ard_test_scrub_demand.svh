// ard_test_scrub_demand: demand-scrub write-back of corrected port reads, from
// doc/units/scrub.rst ("Demand scrub") and doc/registers.rst (ECC_CTRL[2], SCRUB_DEMAND_CNT,
// SCRUB_WB_CNT). With ECC_CTRL[2] set, each of 6 lines with a stored correctable fault (one pin,
// two pins of one device, a whole x4 device or four pins of an x8 device, a check pin) is read
// once by a port: OKAY with corrected data (scoreboard), a CE record of a port read predicted
// by the model, one write-back scheduled and granted, and the line then stored clean with its
// data; a second read logs nothing. A partial write to a line with a stored CE (RMW read)
// schedules no write-back and leaves the merged line clean, logged with source RMW. With
// ECC_CTRL[2] clear, a corrected read leaves the line as it is.
class ard_test_scrub_demand extends ard_test_scrub_base;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  // Stored CE of shape k on line la.
  function void store_ce(bit [31:0] la, int unsigned k);
    int unsigned d;
    d = $urandom_range(NUM_DEV - 1);
    case (k % 4)
      0: store_pin_fault(la, $urandom_range(NUM_PINS - 1), 8'($urandom_range(1, 255)));
      1: begin
        store_pin_fault(la, pin_of(d, 0), 8'($urandom_range(1, 255)));
        store_pin_fault(la, pin_of(d, DEV_W - 1), 8'($urandom_range(1, 255)));
      end
      2: for (int j = 0; j < 4; j++) store_pin_fault(la, pin_of(d, j), 8'($urandom_range(1, 255)));
      default: store_pin_fault(la, NUM_DQ + $urandom_range(7), 8'($urandom_range(1, 255)));
    endcase
  endfunction

  virtual task body();
    bit [31:0] la;
    ard_elog_sb::rec_t exp;
    ard_axi_txn t;
    scrub_setup();
    preload_box();
    ecc_ctrl(1'b1, 0);
    for (int unsigned k = 0; k < 6; k++) begin
      la = box_line_at(7 * k + 1);
      store_ce(la, k);
      if (stored_class(la) != ard_model_pkg::MODEL_ERR_CE)
        fail($sformatf("setup: line %08h stored with class %0d", la, stored_class(la)));
      exp = elog.predict_dec(stored(la), la, ard_elog_sb::SRC_PORT, 0, 0, 1'b1, 1'b0);
      clear_log();
      read_line(0, box_axi(la), 16'(k));
      env.wait_dram_idle(500);
      elog.check(1'b1, exp, $sformatf("demand read %0d", k));
      expect_reg(SCRUB_DEMAND_CNT, 32'(k + 1), 32'hffff_ffff, "demand write-backs scheduled");
      expect_reg(SCRUB_WB_CNT, 32'(k + 1), 32'hffff_ffff, "write-backs granted");
      expect_clean_stored(la, $sformatf("demand write-back %0d", k));
      if (okay_of(int'(la)) == 0) fail($sformatf("demand read %0d: not answered OKAY", k));
      clear_log();
      read_line(0, box_axi(la), 16'(k));
      expect_reg(ELOG_IRQ_STATUS, 32'h0, 32'h1e, "second read of a repaired line: no error");
    end
    // RMW read of a line with a stored CE: merged, re-encoded, no write-back.
    la = box_line_at(70);
    store_ce(la, 0);
    exp = elog.predict_dec(stored(la), la, ard_elog_sb::SRC_RMW, 0, 0, 1'b1, 1'b0);
    clear_log();
    t = make_txn(1'b1, 16'h3, box_axi(la), 0, $clog2(STRB_W), 1);
    t.strb[0] = STRB_W'(32'h0000_00f0);
    env.drv[0].submit(t);
    env.drain(drain_cycles);
    env.wait_dram_idle(500);
    elog.check(1'b1, exp, "RMW read of a CE line");
    expect_reg(SCRUB_DEMAND_CNT, 32'd6, 32'hffff_ffff, "no demand write-back for an RMW read");
    expect_clean_stored(la, "RMW merge of a CE line");
    // Demand scrub off: the line keeps its error.
    ecc_ctrl(1'b0, 0);
    la = box_line_at(90);
    store_ce(la, 0);
    read_line(0, box_axi(la), 16'h7);
    env.wait_dram_idle(500);
    expect_reg(SCRUB_DEMAND_CNT, 32'd6, 32'hffff_ffff, "demand scrub off: nothing scheduled");
    if (stored_class(la) != ard_model_pkg::MODEL_ERR_CE)
      fail("demand scrub off: the CE line was changed");
    write_line(0, box_axi(la));
    elog_verdict();
  endtask

endclass
