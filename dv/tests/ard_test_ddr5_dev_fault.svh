// ard_test_ddr5_dev_fault: an x4 device fault corrected in both codewords of a server-ddr5
// line. Lines preloaded through the backdoor on both subchannels are read one at a time with
// one device of the line's subchannel flipped or stuck (ard_ddr5_model::inject_data_fault) on
// beats 0-7 and 8-15 (both codewords), then on beats 0-7 only and 8-15 only; then a
// persistent device fault over several reads. The C++ model predicts each line (CE: both
// halves, or the faulted one) and the scoreboard requires OKAY with correct data for each;
// the test requires every read answered OKAY, the knob spent and the fault applied.
class ard_test_ddr5_dev_fault extends ard_test_ddr5_base;

  int unsigned n_lines = 24;
  int unsigned n_ce = 0;  // reads predicted CE

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  // Beats of a fault: both codewords (most reads), half 0 only or half 1 only.
  function bit [15:0] pick_beats(int unsigned i);
    bit [7:0] lo;
    bit [7:0] hi;
    lo = 8'($urandom_range(255, 1));
    hi = 8'($urandom_range(255, 1));
    case (i % 4)
      1: return {8'h00, lo};
      2: return {hi, 8'h00};
      default: return {hi, lo};
    endcase
  endfunction

  // One read of line a with device dev of its subchannel faulted on `beats`; checks the answer.
  task faulted_read(int unsigned p, bit [39:0] a, int kind, int unsigned dev, bit [15:0] beats,
                    bit persistent, int unsigned n_reads);
    int          la;
    int unsigned c;
    int unsigned ok0;
    int unsigned faults0;
    int unsigned d_ok;
    int unsigned d_faults;
    int          cls;
    la = line_of(a);
    c = ard_scoreboard::subch_of(la);
    ok0 = n_okay(la);
    faults0 = env.ddr5.sc[c].n_data_faults;
    env.ddr5.sc[c].inject_data_fault(ard_ddr5_model_t::dfault_e'(kind), 1'b1, dev, beats,
                                     persistent);
    env.sb.add_rd5_fault(kind, 1'b1, dev, beats, persistent);
    cls = env.sb.predict_line5(la);
    for (int unsigned k = 0; k < n_reads; k++) read_line(p, a, 16'(k % 4));
    if (persistent) env.ddr5.sc[c].clear_faults();
    env.sb.clear_rd_faults();
    $display("ddr5_dev_fault: line %08h subchannel %0d device %0d beats %04h kind %0d: class %0d",
             la, c, dev, beats, kind, cls);
    d_ok = n_okay(la) - ok0;
    d_faults = env.ddr5.sc[c].n_data_faults - faults0;
    // A flip always changes the device's symbols; a stuck device may match the data.
    if (cls != ard_model_pkg::MODEL_ERR_CE && !(kind != 0 && cls == ard_model_pkg::MODEL_ERR_NONE))
    begin
      fail($sformatf("line %08h: the model classes the device fault %0d, not CE", la, cls));
    end
    if (cls == ard_model_pkg::MODEL_ERR_CE) n_ce++;
    if (d_ok != n_reads * BEATS_PER_LINE) begin
      fail($sformatf(
           "line %08h: %0d OKAY beats for %0d reads with a device fault", la, d_ok, n_reads));
    end
    if (d_faults < n_reads) begin
      fail($sformatf(
           "line %08h: the device fault was applied to %0d of %0d reads", la, d_faults, n_reads));
    end
    if (env.ddr5.sc[c].faults_pending() != 0) fail("a device fault knob is still armed");
  endtask

  virtual task body();
    bit [39:0] a;
    int unsigned kind;
    env.preload_range(40'h0, 256);
    for (int unsigned i = 0; i < n_lines; i++) begin
      a = 40'($urandom_range(255)) * LINE_BYTES;
      // Flip (most), stuck at 0 or stuck at 1: a stuck pin differs from the data on some beats.
      kind = (i % 3 == 2) ? $urandom_range(2, 1) : 0;
      faulted_read(i % NP, a, int'(kind), $urandom_range(9), pick_beats(i), 1'b0, 1);
    end
    // A persistent device fault on both halves of several reads of two lines, then cleared.
    for (int unsigned c = 0; c < 2; c++) begin
      a = 40'(2 * $urandom_range(127) + c) * LINE_BYTES;
      faulted_read(c, a, 0, $urandom_range(9), 16'hffff, 1'b1, 3);
    end
    // Clean reads afterwards.
    for (int unsigned i = 0; i < 8; i++) read_line(i % NP, 40'(i) * LINE_BYTES);
    $display("ddr5_dev_fault: %0d of %0d faulted reads predicted CE", n_ce, n_lines + 2);
    if (n_ce < n_lines / 2) fail($sformatf("only %0d faulted reads were CE", n_ce));
  endtask

endclass
