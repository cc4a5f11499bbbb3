// amap5_ref: reference of the server-ddr5 address map, from the specification's text only.
// A setting holds its own copy of the map fields (selectors, hash masks, window); map() gives
// the 32-bit line address, its byte parity and the unmapped flag of an AXI address, and
// default_line() gives the default layout directly from the line index: subchannel = line
// index bit 0 XOR ^(line index & hash mask), then from line index bit 1 upward bank group (3),
// column C10..C4 (7), bank (2), rank (1), row R16..R0 (17); then BG0 ^= odd row bits, BG1 ^=
// even row bits, BG2 ^= row bits R0, R1, R4, R5, .. (0x13333), BA0 ^= even, BA1 ^= odd row
// bits, rank not hashed; line address fields: half [31] = 0, subchannel [30], rank [29], bank
// group [28:26], bank [25:24], row [23:7], column [6:0].
class amap5_ref;
  localparam int AddrW = 40;
  localparam int LineBytesLog2 = 6;  // 64-byte line

  int unsigned sel[30];  // line-address bit i takes AXI address bit sel[i] (40..63: zero)
  int unsigned subch_sel;
  bit [31:0] subch_mask;
  bit [16:0] bg_mask[3];
  bit [16:0] ba_mask[2];
  bit [16:0] rank_mask;
  bit [19:0] win_base;
  bit [19:0] win_limit;

  function new();
    set_default();
  endfunction

  // The default setting as the text describes it, as selectors.
  function void set_default();
    int unsigned pos;
    pos       = LineBytesLog2;
    subch_sel = pos;
    pos++;
    for (int i = 0; i < 3; i++) sel[26+i] = pos++;  // bank group [28:26]
    for (int i = 0; i < 7; i++) sel[i] = pos++;  // column [6:0]
    for (int i = 0; i < 2; i++) sel[24+i] = pos++;  // bank [25:24]
    sel[29] = pos++;  // rank [29]
    for (int i = 0; i < 17; i++) sel[7+i] = pos++;  // row [23:7]
    subch_mask = '0;
    bg_mask   = '{17'h0AAAA, 17'h15555, 17'h13333};
    ba_mask   = '{17'h15555, 17'h0AAAA};
    rank_mask = '0;
    win_base  = '0;
    win_limit = 20'((1 << (pos - 20)) - 1);  // 2**37 bytes mapped from address 0
  endfunction

  // A random setting: any selector value (out-of-range ones give zero bits), random masks and
  // window bounds.
  function void set_random();
    foreach (sel[i]) sel[i] = $urandom_range(63);
    subch_sel  = $urandom_range(63);
    subch_mask = $urandom();
    foreach (bg_mask[b]) bg_mask[b] = 17'($urandom());
    foreach (ba_mask[b]) ba_mask[b] = 17'($urandom());
    rank_mask = 17'($urandom());
    win_base  = 20'($urandom());
    win_limit = 20'($urandom());
    if ($urandom_range(1) == 0) begin
      win_base  = 20'($urandom_range(255));
      win_limit = 20'hF_FFFF - 20'($urandom_range(255));
    end
  endfunction

  static function bit sel_bit(input bit [AddrW-1:0] addr, input int unsigned pos);
    // The offset bits inside the line do not take part in the map.
    if (pos < LineBytesLog2 || pos >= AddrW) return 1'b0;
    return addr[pos];
  endfunction

  static function bit [31:0] line_index(input bit [AddrW-1:0] addr);
    return addr[LineBytesLog2+:32];
  endfunction

  static function bit [3:0] byte_par(input bit [31:0] line);
    bit [3:0] p;
    for (int b = 0; b < 4; b++) p[b] = ^line[8*b+:8];
    return p;
  endfunction

  function void map(input bit [AddrW-1:0] addr, output bit [31:0] line, output bit [3:0] par,
                    output bit unmapped);
    bit [16:0] row;
    line = '0;
    for (int i = 0; i < 30; i++) line[i] = sel_bit(addr, sel[i]);
    line[30] = sel_bit(addr, subch_sel) ^ (^(line_index(addr) & subch_mask));
    row      = line[23:7];
    for (int b = 0; b < 3; b++) line[26+b] ^= ^(row & bg_mask[b]);
    for (int b = 0; b < 2; b++) line[24+b] ^= ^(row & ba_mask[b]);
    line[29] ^= ^(row & rank_mask);
    par      = byte_par(line);
    unmapped = (addr[39:20] < win_base) || (addr[39:20] > win_limit);
  endfunction

  // The default layout computed straight from the line index, with a subchannel hash mask.
  static function bit [31:0] default_line(input bit [AddrW-1:0] addr, input bit [31:0] mask);
    bit [31:0] li;
    bit [31:0] line;
    bit [16:0] row;
    bit [ 2:0] bg;
    bit [ 1:0] ba;
    li          = line_index(addr);
    row         = li[30:14];
    bg          = li[3:1];
    ba          = li[12:11];
    // Odd row bits R1, R3, ..: bits 1, 3, .. of the row; even: R0, R2, ..; pairs R0, R1, R4, R5.
    for (int i = 0; i < 17; i++) begin
      if (i % 2 == 1) bg[0] ^= row[i];
      if (i % 2 == 0) bg[1] ^= row[i];
      if (i % 4 < 2) bg[2] ^= row[i];
      if (i % 2 == 0) ba[0] ^= row[i];
      if (i % 2 == 1) ba[1] ^= row[i];
    end
    line        = '0;
    line[30]    = li[0] ^ (^(li & mask));
    line[28:26] = bg;
    line[6:0]   = li[10:4];
    line[25:24] = ba;
    line[29]    = li[13];
    line[23:7]  = row;
    return line;
  endfunction

endclass
