// ard_port_amap: address map of one line (combinational).
// Function: line-address bit i (0..30) = AXI address bit sel[i] of the line's base address
// (offset bits below OFFS_W are zero; a selector of 40 or more gives 0); bit 31 = 0. Then
// bg[b] ^= ^(row & bg_xor_mask[b]), ba[b] ^= ^(row & ba_xor_mask[b]) and
// rank[b] ^= ^(row & rank_xor_mask[b]), with row the selected row field. Even parity per byte of the mapped line address.
// Latency: combinational (a 40:1 multiplexer per bit, an 18-bit AND-XOR tree, a byte parity);
// the callers register the result in their request output register.
module ard_port_amap
  import ard_pkg::*;
  import ard_csr_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  amap_cfg_t                  i_amap,
  input  logic [AXI_ADDR_W-1:0]      i_addr,      // AXI address inside the line
  output line_addr_t                 o_line,
  output logic [LINE_ADDR_PAR_W-1:0] o_line_par
);

  localparam int unsigned SEL_BITS = LINE_ADDR_W - 1;  // bit 31 is reserved

  logic [AXI_ADDR_W-1:0]  base;
  logic [LINE_ADDR_W-1:0] sel_bits;
  line_addr_t             sel_line;
  line_addr_t             hashed;

  // Base address of the line: the offset bits are ignored.
  always_comb begin
    base                       = i_addr;
    base[CFG.OFFS_W-1:0]       = '0;
  end

  // Bit selection.
  always_comb begin
    sel_bits = '0;
    for (int i = 0; i < SEL_BITS; i++) begin
      if (32'(i_amap.sel[i]) < AXI_ADDR_W) sel_bits[i] = base[i_amap.sel[i]];
    end
    sel_line = line_addr_t'(sel_bits);
  end

  // Bank-group, bank and rank hashing with the selected row bits.
  always_comb begin
    hashed = sel_line;
    for (int b = 0; b < BG_W; b++) begin
      hashed.bg[b] = sel_line.bg[b] ^ (^(sel_line.row & i_amap.bg_xor_mask[b]));
    end
    for (int b = 0; b < BA_W; b++) begin
      hashed.ba[b] = sel_line.ba[b] ^ (^(sel_line.row & i_amap.ba_xor_mask[b]));
    end
    for (int b = 0; b < RANK_W; b++) begin
      hashed.rank[b] = sel_line.rank[b] ^ (^(sel_line.row & i_amap.rank_xor_mask[b]));
    end
    hashed.rsvd = 1'b0;
  end

  assign o_line     = hashed;
  assign o_line_par = line_addr_par(hashed);

  // verilator lint_off UNUSEDSIGNAL
  // (the window fields of the map are checked per transaction by the burst decode)
  logic unused_win;
  assign unused_win = ^{i_amap.win_base, i_amap.win_limit};
  // verilator lint_on UNUSEDSIGNAL

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_port_amap: unsupported configuration");
  end

endmodule
