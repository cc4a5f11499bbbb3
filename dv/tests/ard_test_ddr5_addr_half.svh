// ard_test_ddr5_addr_half: an address error in one codeword of a server-ddr5 line. The line's
// stored burst is given, through the device model's backdoor, the codeword of another line
// (same subchannel, other row and column) in one half, beats 0-7 or 8-15, and its own codeword
// in the other: that half folds the wrong address and decodes as ADDR, so the line is ADDR.
// Transient case: the good burst is restored as soon as the devices have executed the first
// read, so the controller's retry (row reopened) returns the right line: OKAY with correct
// data after at least two device reads. Persistent case: the burst stays wrong: SLVERR after
// the programmed retries (reset value 2: three device reads), never OKAY. The C++ model
// predicts ADDR for each line at its AR; the scoreboard checks every beat.
class ard_test_ddr5_addr_half extends ard_test_ddr5_base;

  int unsigned n_each = 4;
  int unsigned retry_max = 2;  // ECC retry_max at reset

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  // The burst of line la whose half h carries half h of the codeword of line lb.
  function ard_scoreboard::burst5_t mixed_burst(int la, int lb, int unsigned h);
    ard_model_pkg::model_line_t       d;
    ard_model_pkg::model_line_t       db;
    ard_model_pkg::model_ddr5_check_t ca;
    ard_model_pkg::model_ddr5_check_t cb;
    ard_scoreboard::burst5_t          good;
    ard_scoreboard::burst5_t          bad;
    int unsigned                      c;
    c = ard_scoreboard::subch_of(la);
    void'(env.ddr5.sc[c].peek(env.ddr5.sc[c].line_key(la), good));
    ard_scoreboard::d5_unpack(good, d, ca);
    for (int w = 0; w < 16; w++) db[w*32+:32] = $urandom();
    ard_model_pkg::ard_model_ddr5_encode(db, lb, 0, cb);
    bad = ard_scoreboard::d5_pack(db, cb);
    // Half h of bad, the other half of good.
    for (int beat = 0; beat < 16; beat++) begin
      if (beat / 8 != int'(h)) begin
        bad[beat*ard_scoreboard::D5_PINS+:ard_scoreboard::D5_PINS] =
            good[beat*ard_scoreboard::D5_PINS+:ard_scoreboard::D5_PINS];
      end
    end
    return bad;
  endfunction

  task one_case(int unsigned p, bit [39:0] a, int unsigned h, bit persistent);
    int                      la;
    int                      lb;
    int unsigned             c;
    int unsigned             rd0;
    int unsigned             ok0;
    int unsigned             err0;
    int unsigned             d_ok;
    int unsigned             d_err;
    int unsigned             d_rd;
    string                   what;
    int                      cls;
    bit [63:0]               key;
    ard_scoreboard::burst5_t good;
    ard_scoreboard::burst5_t bad;
    what = "address error";
    la = line_of(a);
    lb = line_of(other_line(a));
    c = ard_scoreboard::subch_of(la);
    key = env.ddr5.sc[c].line_key(la);
    void'(env.ddr5.sc[c].peek(key, good));
    bad = mixed_burst(la, lb, h);
    env.ddr5.sc[c].poke(key, bad);
    env.sb.enable_pred(persistent);
    cls = env.sb.predict_line5(la);
    rd0 = dev_reads(c);
    ok0 = n_okay(la);
    err0 = n_slverr(la);
    env.drv[p].submit(make_txn(1'b0, 16'h3, a, BEATS_PER_LINE - 1));
    if (!persistent) begin
      // Restore once the devices have taken the first read's data (at its decode).
      while (dev_reads(c) == rd0) wait_cycles(1);
      env.ddr5.sc[c].poke(key, good);
    end
    env.drain(drain_cycles);
    env.ddr5.sc[c].poke(key, good);
    env.sb.pred_en = 1'b0;
    $display("ddr5_addr_half: line %08h half %0d from line %08h, %s: class %0d, %0d device reads",
             la, h, lb, persistent ? "persistent" : "transient", cls, dev_reads(c) - rd0);
    if (cls != ard_model_pkg::MODEL_ERR_ADDR) begin
      fail($sformatf("line %08h: the model classes the mixed burst %0d, not ADDR", la, cls));
    end
    d_ok = n_okay(la) - ok0;
    d_err = n_slverr(la) - err0;
    d_rd = dev_reads(c) - rd0;
    if (persistent) begin
      if (d_err != BEATS_PER_LINE || d_ok != 0) begin
        fail($sformatf(
             "line %08h: persistent %s answered %0d SLVERR, %0d OKAY beats", la, what, d_err, d_ok
             ));
      end
      if (d_rd != 1 + retry_max) begin
        fail($sformatf(
             "line %08h: %0d device reads for a persistent %s, expected %0d",
             la,
             d_rd,
             what,
             1 + retry_max
             ));
      end
    end else begin
      if (d_ok != BEATS_PER_LINE || d_err != 0) begin
        fail($sformatf(
             "line %08h: transient %s answered %0d OKAY, %0d SLVERR beats", la, what, d_ok, d_err));
      end
      if (d_rd < 2 || d_rd > 1 + retry_max) begin
        fail($sformatf(
             "line %08h: %0d device reads for a transient %s, expected 2 to %0d",
             la,
             d_rd,
             what,
             1 + retry_max
             ));
      end
    end
  endtask

  virtual task body();
    bit [39:0] a;
    env.preload_range(40'h0, 256);
    for (int unsigned i = 0; i < 2 * n_each; i++) begin
      a = 40'($urandom_range(255)) * LINE_BYTES;
      one_case(i % NP, a, i % 2, i >= n_each);
    end
    for (int unsigned i = 0; i < 8; i++) read_line(i % NP, 40'(i) * LINE_BYTES);
  endtask

endclass
