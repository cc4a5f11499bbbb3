// ard_test_ddr5_inj_half: server-ddr5 diagnostic injection into either codeword of a line
// (doc/registers.rst, "Injection kinds"; doc/units/wrpath.rst: the codeword that a pin, device or
// address injection hits is INJ_CTRL.pin[6], 0 beats 0-7, 1 beats 8-15; the pin index is pin[5:0],
// pins 0..31 data, 32..39 CB0..CB7). Each case arms INJ_CTRL (enable, once, address match on
// INJ_ADDR, the line in the controller layout of the DDR5 page: subchannel [31], rank [30], bank
// group [29:27], bank [26:25], row [23:7], column [6:0]), sends one full-line write of random data
// and, once the DFI is idle, disarms. The device model's stored burst is compared with the clean
// burst of that data, encoded by the C++ model's DDR5 code: the difference must be the pattern on
// the chosen pin (kind 0) or on the four pins of the chosen x4 device (kind 1), on the beats of the
// chosen codeword, and nothing else (compared once the DFI is idle: writes are posted). The line is
// then read from the device (corrected: OKAY with the written data, checked by the scoreboard) and
// written again without injection (stored clean).
// Cases: kind 0 with pin[6] = 1 on data and check pins (codeword 1), kind 0 with pin[6] = 0
// (codeword 0), kind 1 with pin[6] = 1 and 0.
class ard_test_ddr5_inj_half extends ard_test_ddr5_base;

  // Registers and fields (doc/registers.rst), typed here
  localparam bit [11:0] A_INJ_CTRL = 12'h440;
  localparam bit [11:0] A_INJ_ADDR = 12'h444;
  localparam bit [11:0] A_INJ_SKIP = 12'h448;
  localparam int unsigned KIND_PIN = 0;
  localparam int unsigned KIND_DEVICE = 1;
  localparam int unsigned HALF_BIT = 64;  // INJ_CTRL.pin[6]
  localparam int unsigned PINS = ard_scoreboard::D5_PINS;
  localparam int unsigned HALF_BEATS = ard_scoreboard::D5_BEATS / 2;
  localparam int unsigned DEV_W = 4;
  localparam int unsigned N_DEV = PINS / DEV_W;

  int unsigned n_cases;
  int unsigned n_bad;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  function bit [31:0] inj_word(int unsigned kind, int unsigned pin, int unsigned dev,
                               bit [7:0] pattern);
    // [0] enable, [1] once, [2] address match, [7:4] kind, [14:8] pin, [20:16] device,
    // [31:24] pattern
    return {pattern, 3'b000, 5'(dev), 1'b0, 7'(pin), 4'(kind), 1'b0, 1'b1, 1'b1, 1'b1};
  endfunction

  // Controller line address of a mapped line (ddr5_line_addr_t layout: subchannel [30], rank
  // [29], bank group [28:26], bank [25:24], row [23:7], column [6:0]).
  static function bit [31:0] ctrl_addr(bit [31:0] la);
    return {la[30], la[29], la[28:26], la[25:24], 1'b0, la[23:0]};
  endfunction

  // Clean burst of the data of a full-line write by the C++ model's DDR5 encoder.
  function ard_scoreboard::burst5_t clean_burst(ard_axi_txn t, int la);
    ard_model_pkg::model_line_t       d;
    ard_model_pkg::model_ddr5_check_t chk;
    d = '0;
    for (int k = 0; k < int'(LINE_BYTES); k++) d[k*8+:8] = t.data[k/STRB_W][(k%STRB_W)*8+:8];
    ard_model_pkg::ard_model_ddr5_encode(d, la, 0, chk);
    return ard_scoreboard::d5_pack(d, chk);
  endfunction

  // Difference that the injection must leave: pattern bit b on beat 8h + b of each pin hit.
  function ard_scoreboard::burst5_t expected_diff(int unsigned kind, int unsigned pin_idx,
                                                  int unsigned dev, int unsigned half,
                                                  bit [7:0] pattern);
    ard_scoreboard::burst5_t x;
    int unsigned first;
    int unsigned width;
    x = '0;
    first = (kind == KIND_PIN) ? pin_idx : dev * DEV_W;
    width = (kind == KIND_PIN) ? 1 : DEV_W;
    for (int unsigned p = first; p < first + width; p++) begin
      for (int unsigned b = 0; b < HALF_BEATS; b++) begin
        x[(half*HALF_BEATS+b)*PINS+p] = pattern[b];
      end
    end
    return x;
  endfunction

  function string diff_text(ard_scoreboard::burst5_t x);
    string s;
    s = "";
    for (int unsigned beat = 0; beat < 2 * HALF_BEATS; beat++) begin
      for (int unsigned p = 0; p < PINS; p++) begin
        if (x[beat*PINS+p]) s = {s, $sformatf(" b%0d/p%0d", beat, p)};
      end
    end
    return (s == "") ? " none" : s;
  endfunction

  task one_case(int unsigned port, bit [39:0] a, int unsigned kind, int unsigned pin_idx,
                int unsigned dev, int unsigned half);
    bit [7:0] pattern;
    int la;
    int unsigned c;
    int unsigned ok0;
    ard_axi_txn t;
    ard_scoreboard::burst5_t stored;
    ard_scoreboard::burst5_t got;
    ard_scoreboard::burst5_t want;
    bit e;
    string what;
    pattern = 8'h5A;
    la = line_of(a);
    c = ard_scoreboard::subch_of(la);
    what = $sformatf("kind %0d %s %0d codeword %0d, line %08h subchannel %0d", kind,
                     (kind == KIND_PIN) ? "pin" : "device", (kind == KIND_PIN) ? pin_idx : dev,
                     half, la, c);
    n_cases++;
    env.apb.write(A_INJ_ADDR, ctrl_addr(la), e);
    env.apb.write(A_INJ_SKIP, 32'h0, e);
    env.apb.write(A_INJ_CTRL, inj_word(kind, pin_idx + half * HALF_BIT, dev, pattern), e);
    t = make_txn(1'b1, 16'h2, a, BEATS_PER_LINE - 1);
    env.drv[port].submit(t);
    env.drain(drain_cycles);
    // The write is posted: its burst reaches the device once the DFI has gone quiet, and the
    // injection stays armed until then.
    env.wait_dram_idle();
    env.apb.write(A_INJ_CTRL, 32'h0, e);
    if (!env.ddr5.sc[c].peek(env.ddr5.sc[c].line_key(la), stored)) begin
      fail($sformatf("%s: the line is not in the device", what));
      return;
    end
    got = stored ^ clean_burst(t, la);
    want = expected_diff(kind, pin_idx, dev, half, pattern);
    $display("ddr5_inj_half: %s: stored difference%s", what, diff_text(got));
    if (got != want) begin
      n_bad++;
      fail($sformatf("%s: stored difference%s, expected%s", what, diff_text(got), diff_text(want)));
    end
    // Read (corrected), then a clean rewrite.
    ok0 = n_okay(la);
    read_line(port, a, 16'h3);
    if (n_okay(la) - ok0 != BEATS_PER_LINE) begin
      fail($sformatf(
           "%s: the read answered %0d OKAY beats of %0d", what, n_okay(la) - ok0, BEATS_PER_LINE));
    end
    t = make_txn(1'b1, 16'h2, a, BEATS_PER_LINE - 1);
    env.drv[port].submit(t);
    env.drain(drain_cycles);
    env.wait_dram_idle();
    void'(env.ddr5.sc[c].peek(env.ddr5.sc[c].line_key(la), stored));
    if (stored != clean_burst(t, la)) fail($sformatf("%s: the rewrite is not stored clean", what));
  endtask

  virtual task body();
    bit [39:0] a;
    int unsigned pins[6];
    int unsigned k;
    // Data pins, check pins and the pins 0 and 39 at the ends.
    pins = '{0, $urandom_range(31), $urandom_range(31), 32, $urandom_range(39, 33), 39};
    k = 0;
    foreach (pins[i]) begin
      a = 40'($urandom_range(4095)) * LINE_BYTES;
      one_case(k % NP, a, KIND_PIN, pins[i], 0, 1);
      k++;
    end
    for (int i = 0; i < 3; i++) begin
      a = 40'($urandom_range(4095)) * LINE_BYTES;
      one_case(k % NP, a, KIND_PIN, $urandom_range(39), 0, 0);
      k++;
    end
    for (int i = 0; i < 4; i++) begin
      a = 40'($urandom_range(4095)) * LINE_BYTES;
      one_case(k % NP, a, KIND_DEVICE, 0, $urandom_range(N_DEV - 1), i % 2);
      k++;
    end
    $display("ddr5_inj_half: %0d cases, %0d with a wrong stored difference", n_cases, n_bad);
  endtask

endclass
