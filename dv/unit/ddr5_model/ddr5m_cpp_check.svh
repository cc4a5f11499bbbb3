// ddr5m_cpp_check: checks of the C++ model's DDR5 parts through DPI, run once at the start of
// the DDR5 device model's unit bench: the model's own self-test of the address map and the
// two-codeword line (ard_model_ddr5_line_selftest); the address map against the bench's own
// reading of the units page (random AXI addresses, select bits and hash masks); and the line
// code on bursts in the device model's pin layout (bit beat * 40 + pin; line bit beat * 32 + dq
// of half h is beat 8h + beat of DQdq; check symbol CBk of half h is pin 32 + k, bit b on beat
// 8h + b): clean, one x4 device flipped in one half (CE of that half), swapped halves (ADDR).
class ddr5m_cpp_check;

  typedef bit [16*40-1:0] burst_t;

  // The map of the units page: subchannel = index bit sel XOR parity(index[31:0] & hash); the
  // other index bits close up and give BG, C10..C4, BA, rank, row; then BG0 ^= parity of the
  // odd row bits, BG1 of the even ones, BG2 of R0, R1, R4, R5, ..; BA0 of the even row bits,
  // BA1 of the odd ones; the rank is not hashed.
  static function longint ref_map(longint unsigned axi, int sel, bit [31:0] hash);
    longint unsigned idx;
    longint unsigned rest;
    bit              sc;
    int              j;
    bit        [2:0] bg;
    bit        [1:0] ba;
    bit       [16:0] row;
    idx = axi >> 6;
    if ((idx >> 31) != 0) return -1;
    sc   = idx[sel] ^ (^(idx[31:0] & hash));
    rest = 0;
    j    = 0;
    for (int i = 0; i < 31; i++) begin
      if (i == sel) continue;
      rest[j] = idx[i];
      j++;
    end
    bg  = rest[2:0];
    ba  = rest[11:10];
    row = rest[29:13];
    for (int i = 0; i < 17; i++) begin
      if (i % 2 == 1) begin
        bg[0] ^= row[i];
        ba[1] ^= row[i];
      end else begin
        bg[1] ^= row[i];
        ba[0] ^= row[i];
      end
      if (i % 4 < 2) bg[2] ^= row[i];
    end
    return longint'({sc, rest[12], bg, ba, row, rest[9:3]});
  endfunction

  static function burst_t to_burst(bit [511:0] line, bit [127:0] chk);
    burst_t b;
    for (int h = 0; h < 2; h++) begin
      for (int beat = 0; beat < 8; beat++) begin
        for (int dq = 0; dq < 32; dq++) b[(8*h+beat)*40+dq] = line[256*h+beat*32+dq];
        for (int k = 0; k < 8; k++) b[(8*h+beat)*40+32+k] = chk[(8*h+k)*8+beat];
      end
    end
    return b;
  endfunction

  static function void from_burst(burst_t b, output bit [511:0] line, output bit [127:0] chk);
    for (int h = 0; h < 2; h++) begin
      for (int beat = 0; beat < 8; beat++) begin
        for (int dq = 0; dq < 32; dq++) line[256*h+beat*32+dq] = b[(8*h+beat)*40+dq];
        for (int k = 0; k < 8; k++) chk[(8*h+k)*8+beat] = b[(8*h+beat)*40+32+k];
      end
    end
  endfunction

  static function int run();
    int          fails;
    int          got;
    longint      exp;
    int          sel;
    bit   [31:0] hash;
    longint unsigned axi;
    bit   [511:0] line;
    bit   [511:0] rx;
    bit   [127:0] chk;
    bit   [127:0] rx_chk;
    burst_t      b;
    int          addr;
    int          cls0;
    int          cls1;
    int          cls;
    int          dev;
    fails = 0;
    if (ard_model_pkg::ard_model_ddr5_line_selftest() != 0) fails++;
    for (int i = 0; i < 400; i++) begin
      sel  = (i < 100) ? 0 : $urandom_range(12);
      hash = (i % 4 == 3) ? 32'($urandom()) : 32'h0;
      axi  = {$urandom_range(3), 32'($urandom())} & ~64'h3f;
      if (i % 50 == 49) axi[37] = 1'b1;  // outside the map
      exp  = ref_map(axi, sel, hash);
      got  = ard_model_pkg::ard_model_ddr5_map(longint'(axi), sel, int'(hash));
      if ((exp < 0) ? (got != -1) : (got != int'(exp))) begin
        fails++;
        if (fails < 5) begin
          $display("ERROR: ddr5 map: AXI %h sel %0d hash %h: model %h, expected %h", axi, sel,
                   hash, got, exp);
        end
      end
    end
    for (int i = 0; i < 20; i++) begin
      for (int w = 0; w < 16; w++) line[w*32+:32] = $urandom();
      addr = int'($urandom() & 32'h7fff_ffff);
      ard_model_pkg::ard_model_ddr5_encode(line, addr, 0, chk);
      b = to_burst(line, chk);
      from_burst(b, rx, rx_chk);
      cls = ard_model_pkg::ard_model_ddr5_decode(rx, rx_chk, addr, 0, 0, 0, cls0, cls1);
      if (cls != ard_model_pkg::MODEL_ERR_NONE) begin
        fails++;
        $display("ERROR: ddr5 line: clean burst decodes as class %0d", cls);
      end
      dev = $urandom_range(9);
      for (int beat = 8 * (i % 2); beat < 8 * (i % 2) + 8; beat++) begin
        for (int p = 4 * dev; p < 4 * dev + 4; p++) b[beat*40+p] = !b[beat*40+p];
      end
      from_burst(b, rx, rx_chk);
      cls = ard_model_pkg::ard_model_ddr5_decode(rx, rx_chk, addr, 0, 0, 0, cls0, cls1);
      if ((cls != ard_model_pkg::MODEL_ERR_CE) ||
          (((i % 2) ? cls0 : cls1) != ard_model_pkg::MODEL_ERR_NONE)) begin
        fails++;
        $display("ERROR: ddr5 line: device %0d flipped in half %0d: classes %0d/%0d, line %0d",
                 dev, i % 2, cls0, cls1, cls);
      end
      b = to_burst(line, chk);
      b = {b[8*40-1:0], b[16*40-1:8*40]};
      from_burst(b, rx, rx_chk);
      cls = ard_model_pkg::ard_model_ddr5_decode(rx, rx_chk, addr, 0, 0, 0, cls0, cls1);
      if (cls != ard_model_pkg::MODEL_ERR_ADDR) begin
        fails++;
        $display("ERROR: ddr5 line: swapped halves decode as class %0d", cls);
      end
    end
    $display("ddr5m_cpp_check: %0d failed checks", fails);
    return fails;
  endfunction

endclass
