// ard_test_ddr5_swap: swapped halves of a server-ddr5 line (ard_ddr5_model::
// inject_swap_halves): beats 8-15 arrive first. Each codeword then folds the other half index,
// so both decode as ADDR. Transient (one read swapped): the retry returns the line in order:
// OKAY with correct data after two device reads. Persistent (every read swapped until the knob
// is cleared): SLVERR after the programmed retries (reset value 2: three device reads). The
// C++ model predicts ADDR at each AR; the scoreboard checks every beat.
class ard_test_ddr5_swap extends ard_test_ddr5_base;

  int unsigned n_each = 4;
  int unsigned retry_max = 2;  // ECC retry_max at reset

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  task one_case(int unsigned p, bit [39:0] a, bit persistent);
    int          la;
    int unsigned c;
    int unsigned rd0;
    int unsigned ok0;
    int unsigned err0;
    int unsigned d_ok;
    int unsigned d_err;
    int unsigned d_rd;
    string       what;
    int          cls;
    what = "swap";
    la = line_of(a);
    c = ard_scoreboard::subch_of(la);
    env.ddr5.sc[c].inject_swap_halves(persistent ? 1000 : 1);
    env.sb.add_rd5_swap(persistent);
    cls = env.sb.predict_line5(la);
    rd0 = dev_reads(c);
    ok0 = n_okay(la);
    err0 = n_slverr(la);
    read_line(p, a, 16'h4);
    env.ddr5.sc[c].clear_faults();
    env.sb.clear_rd_faults();
    $display("ddr5_swap: line %08h subchannel %0d, %s: class %0d, %0d device reads", la, c,
             persistent ? "persistent" : "transient", cls, dev_reads(c) - rd0);
    if (cls != ard_model_pkg::MODEL_ERR_ADDR) begin
      fail($sformatf("line %08h: the model classes swapped halves %0d, not ADDR", la, cls));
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
    env.preload_range(40'h0, 256);
    for (int unsigned i = 0; i < 2 * n_each; i++) begin
      one_case(i % NP, 40'($urandom_range(255)) * LINE_BYTES, i >= n_each);
    end
    for (int unsigned i = 0; i < 8; i++) read_line(i % NP, 40'(i) * LINE_BYTES);
  endtask

endclass
