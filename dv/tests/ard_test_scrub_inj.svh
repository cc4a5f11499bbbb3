// ard_test_scrub_inj: every diagnostic injection kind of the scrub unit's scope that has a
// detection path, through INJ_CTRL / INJ_ADDR / INJ_SKIP (doc/registers.rst, "Injection
// kinds"), each on one full-line port write, then a read of the line:
// - kind 0, a data pin (address match, once): stored CE; the read is corrected (OKAY) and
//   logged as the model predicts from the stored burst (device of the pin, its position);
// - kind 1, a device: x4, four symbols of one device: CE as above; x8, eight symbols: beyond
//   the code's capacity, predicted by the model (UE: retried, SLVERR, last retry logged);
// - kind 2, the folded address byte pin[1:0]: ADDR on the read, retried, SLVERR, logged with
//   the reconstructed address (expected XOR pattern in that byte);
// - kind 5, write-buffer bits: one bit is corrected (class 5, data stored right, FAULT source
//   wbuf_ce), two bits write the line poisoned (class 6, source wbuf_ue; the read is answered
//   SLVERR at once and logged POISON);
// - kind 6, port parity at port 1: B = SLVERR, class 8 with the port, source port_par, the
//   line written poisoned (read SLVERR, POISON record).
// A skip count of 2 with the address match passes two matching writes first (kind 0).
// Lines left bad are rewritten clean at the end.
class ard_test_scrub_inj extends ard_test_scrub_base;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  function bit [31:0] inj_word(int unsigned kind, bit amatch, int unsigned pin, int unsigned dev,
                               bit [7:0] pattern);
    return {pattern, 3'b000, 5'(dev), 1'b0, 7'(pin), 4'(kind), 1'b0, amatch, 1'b1, 1'b1};
  endfunction

  // Write of line la with the injection armed, then disarmed.
  task inj_write(bit [31:0] la, bit [31:0] ctrl, int unsigned skip = 0, int unsigned p = 0);
    wr(INJ_ADDR, la);
    wr(INJ_SKIP, skip);
    wr(INJ_CTRL, ctrl);
    write_line(p, box_axi(la));
    wr(INJ_CTRL, 32'h0);
  endtask

  // Read of la after the log is cleared; the first and latest records against the model's
  // prediction of the stored line (retried classes: first retry 0, latest the last retry).
  task read_and_check(bit [31:0] la, string what);
    ard_elog_sb::rec_t e0;
    ard_elog_sb::rec_t e1;
    int n_rep;
    e0 = elog.predict_dec(stored(la), la, ard_elog_sb::SRC_PORT, 0, 0, 1'b1, 1'b0);
    if (e0.cls == ard_elog_sb::LOG_ADDR || e0.cls == ard_elog_sb::LOG_UE) begin
      e0.last = 1'b0;
      e1 = elog.predict_dec(stored(la), la, ard_elog_sb::SRC_PORT, 0, RETRY_MAX, 1'b1, 1'b0);
      n_rep = 1 + RETRY_MAX;
    end else begin
      e1 = e0;
      n_rep = 1;
    end
    clear_log();
    read_line(0, box_axi(la), 16'h4);
    if (e0.cls == ard_elog_sb::LOG_CE && okay_of(int'(la)) == 0)
      fail($sformatf("%s: CE line not answered OKAY", what));
    if (e0.cls > ard_elog_sb::LOG_CE && slverr_of(int'(la)) == 0)
      fail($sformatf("%s: class %0d line not answered SLVERR", what, e0.cls));
    check_log(e0, e1, (n_rep > 2) ? n_rep - 2 : 0, what);
  endtask

  task expect_src(int unsigned bitn, string what);
    expect_reg(FAULT_SRC_STATUS, 32'(1) << bitn, 32'(1) << bitn, what);
    wr(FAULT_SRC_STATUS, 32'hffff_ffff);
    wr(FAULT_STATUS, 32'hffff_ffff);
  endtask

  virtual task body();
    bit [31:0] la[8];
    int unsigned pin;
    int unsigned dev;
    int unsigned abyte;
    bit [7:0] pat;
    int unsigned wbyte;
    int cls;
    ard_elog_sb::rec_t e;
    scrub_setup();
    preload_box();
    for (int k = 0; k < 8; k++) la[k] = box_line_at(13 * k + 3);
    wr(FAULT_SRC_STATUS, 32'hffff_ffff);
    wr(FAULT_STATUS, 32'hffff_ffff);
    // Kind 0: a pin.
    pin = $urandom_range(NUM_PINS - 1);
    inj_write(la[0], inj_word(INJ_PIN, 1'b1, pin, 0, 8'($urandom_range(1, 255))));
    if (stored_class(la[0]) != ard_model_pkg::MODEL_ERR_CE)
      fail($sformatf("kind 0: stored class %0d, expected CE", stored_class(la[0])));
    read_and_check(la[0], "kind 0 (pin)");
    expect_src(0, "kind 0: fault source ecc_ce");
    // Kind 0 with a skip of 2: the first two matching writes pass.
    pin = $urandom_range(NUM_PINS - 1);
    wr(INJ_ADDR, la[1]);
    wr(INJ_SKIP, 2);
    wr(INJ_CTRL, inj_word(INJ_PIN, 1'b1, pin, 0, 8'h81));
    for (int n = 0; n < 3; n++) begin
      write_line(0, box_axi(la[1]));
      cls = stored_class(la[1]);
      if (cls != ((n < 2) ? ard_model_pkg::MODEL_ERR_NONE : ard_model_pkg::MODEL_ERR_CE))
        fail($sformatf("kind 0, skip 2: write %0d stored with class %0d", n, cls));
    end
    write_line(0, box_axi(la[1]));
    if (stored_class(la[1]) != ard_model_pkg::MODEL_ERR_NONE)
      fail("kind 0, once: a second injection after the first");
    wr(INJ_CTRL, 32'h0);
    // Kind 1: a device.
    dev = $urandom_range(NUM_DEV - 1);
    inj_write(la[2], inj_word(INJ_DEV, 1'b1, 0, dev, 8'($urandom_range(1, 255))));
    cls = stored_class(la[2]);
    if ((DEV_W == 4) && cls != ard_model_pkg::MODEL_ERR_CE)
      fail($sformatf("kind 1: stored class %0d, expected CE", cls));
    if (cls == ard_model_pkg::MODEL_ERR_NONE) fail("kind 1: stored line is clean");
    read_and_check(la[2], "kind 1 (device)");
    // Kind 2: folded address byte.
    abyte = $urandom_range(3);
    pat = 8'($urandom_range(1, 255));
    if (abyte == 3) pat = pat & 8'h7f;  // keeps bit 31 (reserved) clear
    if (pat == 0) pat = 8'h01;
    inj_write(la[3], inj_word(INJ_ADDR_KIND, 1'b1, abyte, 0, pat));
    e = elog.predict_dec(stored(la[3]), la[3], ard_elog_sb::SRC_PORT, 0, 0, 1'b1, 1'b0);
    if (e.cls != ard_elog_sb::LOG_ADDR || e.addr_rx != (la[3] ^ (32'(pat) << (8 * abyte))))
      fail($sformatf("kind 2: stored line class %0d, received address %08h", e.cls, e.addr_rx));
    read_and_check(la[3], "kind 2 (folded address)");
    expect_src(2, "kind 2: fault source ecc_addr");
    // Kind 5: write-buffer single bit.
    wbyte = $urandom_range(LINE_BYTES - 1);
    clear_log();
    inj_write(la[4], inj_word(INJ_WBUF, 1'b0, wbyte, 0, 8'(1) << $urandom_range(7)));
    elog.check(1'b1, elog.predict_other(ard_elog_sb::LOG_WBUF_CE), "kind 5, one bit");
    expect_src(4, "kind 5, one bit: fault source wbuf_ce");
    expect_clean_stored(la[4], "kind 5, one bit: corrected line");
    // Kind 5: write-buffer double bit.
    clear_log();
    inj_write(la[5], inj_word(INJ_WBUF, 1'b0, wbyte, 0, 8'h11));
    elog.check(1'b1, elog.predict_other(ard_elog_sb::LOG_WBUF_UE), "kind 5, two bits");
    expect_src(5, "kind 5, two bits: fault source wbuf_ue");
    if (stored_class(la[5]) != ard_model_pkg::MODEL_ERR_POISON)
      fail($sformatf("kind 5, two bits: stored class %0d, expected POISON", stored_class(la[5])));
    read_and_check(la[5], "kind 5, two bits: read of the poisoned line");
    // Kind 6: port parity at port 1.
    clear_log();
    env.sb.inj_wpar_skip[1] = 0;
    wr(INJ_CTRL, inj_word(INJ_PORT_PAR, 1'b0, 0, 1, 8'h00));
    write_line(1, box_axi(la[6]));
    wr(INJ_CTRL, 32'h0);
    env.sb.inj_wpar_skip[1] = -1;
    elog.check(1'b1, elog.predict_other(ard_elog_sb::LOG_PORT_PAR, -1, 1), "kind 6, port 1");
    expect_src(7, "kind 6: fault source port_par");
    if (stored_class(la[6]) != ard_model_pkg::MODEL_ERR_POISON)
      fail($sformatf("kind 6: stored class %0d, expected POISON", stored_class(la[6])));
    read_and_check(la[6], "kind 6: read of the poisoned line");
    // Lines left bad are rewritten clean.
    for (int k = 0; k < 7; k++) begin
      if (stored_class(la[k]) != ard_model_pkg::MODEL_ERR_NONE) write_line(0, box_axi(la[k]));
      expect_clean_stored(la[k], $sformatf("line %0d at the end", k));
    end
    elog_verdict();
  endtask

endclass
