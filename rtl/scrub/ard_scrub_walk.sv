// ard_scrub_walk: line-address walker of the patrol scrub and the ECC initialization fill.
// Function: walks the box between two corner line addresses, column fastest (start.col to
// end.col), then bank within the rank (start to end), then row (start.row to end.row), then
// over the ranks set in the rank mask in ascending order. Each field counts up with wrap-around
// until it equals its end value, so any pair of corners is a finite walk. o_last flags the
// final address of a pass; i_next on it returns to the first address. The fields are those of
// the controller line address of the protocol: DDR4 rank [30:29], bank {bg, ba} [28:25], row
// [24:7], column [6:0], bit 31 zero; DDR5 (doc/units/ddr5.rst) subchannel [31] = CH_IDX, rank
// [30], bank {bg[2:0], ba} [29:25], bit 24 zero, row R16..R0 [23:7], column [6:0].
// Latency: i_load or i_next change o_addr in the next cycle. The corner fields and the rank mask
// must be stable while the walk runs (sampled every cycle).
// Handshakes: none.
module ard_scrub_walk
  import ard_pkg::*;
#(
  parameter cfg_t        CFG    = CFG_SERVER_RDIMM,
  parameter int unsigned CH_IDX = 0  // subchannel of the walked lines (DDR5)
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  // Range
  // verilator lint_off UNUSEDSIGNAL
  // (the corners' rank, subchannel and fixed-zero bits are not used; ranks above NUM_RANKS do
  // not exist)
  input  line_addr_t           i_start,   // rank field ignored
  input  line_addr_t           i_end,     // rank field ignored
  input  logic [MAX_RANKS-1:0] i_ranks,   // ranks walked (populated ranks only)
  // verilator lint_on UNUSEDSIGNAL
  // Control
  input  logic                 i_load,    // go to the first address
  input  logic                 i_next,    // go to the next address
  output line_addr_t           o_addr,
  output logic                 o_last     // o_addr is the last address of the pass
);

  localparam int unsigned NR = CFG.NUM_RANKS;
  localparam bit IS_DDR5 = (CFG.PROTO == PROTO_DDR5);
  // Fields of the controller line address (the bank field starts at bit 25 in both protocols)
  localparam int unsigned BANK_LSB = COL_W + ROW_W;  // 25
  localparam int unsigned RB_W = $clog2(CFG.BANKS_PER_RANK);  // bank within the rank
  localparam int unsigned RK_LSB = BANK_LSB + RB_W;
  localparam int unsigned RK_W = LINE_ADDR_W - 1 - RK_LSB;  // 2 DDR4, 1 DDR5
  localparam int unsigned ROW_LSB = COL_W;
  localparam int unsigned RW_W = IS_DDR5 ? ROW_W - 1 : ROW_W;  // R16..R0 at DDR5
  // Bits that the walk does not count: bit 31 (0, or the subchannel at DDR5) and, at DDR5,
  // bit 24 (0). FIXED_MASK selects them, FIXED_BITS holds their values.
  localparam logic [LINE_ADDR_W-1:0] FIXED_MASK = IS_DDR5 ?
      ((LINE_ADDR_W'(1) << CH_SEL_BIT) | (LINE_ADDR_W'(1) << (ROW_LSB + RW_W))) :
      (LINE_ADDR_W'(1) << CH_SEL_BIT);
  localparam logic [LINE_ADDR_W-1:0] FIXED_BITS = IS_DDR5 ?
      (LINE_ADDR_W'(CH_IDX) << CH_SEL_BIT) : '0;

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_scrub_walk: unsupported configuration");
  end
  if ((RK_W < 1) || ((1 << RK_W) < NR) || (CH_IDX >= CFG.NUM_CH) ||
      (BANK_LSB + RB_W + RK_W != CH_SEL_BIT)) begin : g_layout_check
    $error("ard_scrub_walk: line-address layout or CH_IDX does not fit the configuration");
  end

  logic [NR-1:0]          rank_mask;
  logic [RK_W-1:0]        rank_first;
  logic [RK_W-1:0]        rank_next;
  logic                   rank_is_last;
  logic [LINE_ADDR_W-1:0] start_b;
  // verilator lint_off UNUSEDSIGNAL
  // (the end corner's rank, subchannel and fixed-zero bits are not used)
  logic [LINE_ADDR_W-1:0] end_b;
  // verilator lint_on UNUSEDSIGNAL
  logic [LINE_ADDR_W-1:0] cur_r;
  logic [LINE_ADDR_W-1:0] cur_nxt;
  logic [RK_W-1:0]        rank_cur;
  logic [RB_W-1:0]        bank_cur;
  logic [RB_W-1:0]        bank_end;
  logic [RB_W-1:0]        bank_start;
  logic [RB_W-1:0]        bank_inc;
  logic [RW_W-1:0]        row_cur;
  logic [COL_W-1:0]       col_cur;
  logic                   col_end;
  logic                   bank_at_end;
  logic                   row_end;

  assign start_b = i_start;
  assign end_b   = i_end;

  // An empty mask walks rank 0.
  assign rank_mask = (i_ranks[NR-1:0] == '0) ? NR'(1) : i_ranks[NR-1:0];

  // First rank of the mask, and the next set rank above the current one.
  always_comb begin : p_rank
    rank_first   = '0;
    rank_next    = rank_cur;
    rank_is_last = 1'b1;
    for (int r = NR - 1; r >= 0; r--) begin
      if (rank_mask[r]) begin
        rank_first = RK_W'(r);
        if (r > int'(rank_cur)) begin
          rank_next    = RK_W'(r);
          rank_is_last = 1'b0;
        end
      end
    end
  end

  assign rank_cur    = cur_r[RK_LSB+:RK_W];
  assign bank_cur    = cur_r[BANK_LSB+:RB_W];
  assign row_cur     = cur_r[ROW_LSB+:RW_W];
  assign col_cur     = cur_r[0+:COL_W];
  assign bank_end    = end_b[BANK_LSB+:RB_W];
  assign bank_start  = start_b[BANK_LSB+:RB_W];
  assign bank_inc    = bank_cur + RB_W'(1);
  assign col_end     = (col_cur == end_b[0+:COL_W]);
  assign bank_at_end = (bank_cur == bank_end);
  assign row_end     = (row_cur == end_b[ROW_LSB+:RW_W]);
  assign o_last      = col_end && bank_at_end && row_end && rank_is_last;

  function automatic logic [LINE_ADDR_W-1:0] first_addr(input logic [LINE_ADDR_W-1:0] start,
                                                        input logic [RK_W-1:0] rank);
    logic [LINE_ADDR_W-1:0] a;
    a                = (start & ~FIXED_MASK) | FIXED_BITS;
    a[RK_LSB+:RK_W] = rank;
    return a;
  endfunction

  always_comb begin : p_cur_nxt
    cur_nxt = cur_r;
    if (i_load || (i_next && o_last)) begin
      cur_nxt = first_addr(start_b, rank_first);
    end else if (i_next) begin
      cur_nxt[0+:COL_W] = col_end ? start_b[0+:COL_W] : col_cur + COL_W'(1);
      if (col_end) begin
        cur_nxt[BANK_LSB+:RB_W] = bank_at_end ? bank_start : bank_inc;
        if (bank_at_end) begin
          cur_nxt[ROW_LSB+:RW_W] = row_end ? start_b[ROW_LSB+:RW_W] : row_cur + RW_W'(1);
          if (row_end) begin
            cur_nxt[RK_LSB+:RK_W] = rank_next;
          end
        end
      end
    end
  end

  // Reset: the first line of bank 0 (its fixed bits set, so the assertion below holds from
  // reset on).
  always_ff @(posedge i_clk) begin : p_cur_reg
    if (!i_rst_n) begin
      cur_r <= FIXED_BITS;
    end else begin
      cur_r <= cur_nxt;
    end
  end

  assign o_addr = line_addr_t'(cur_r);

`ifndef SYNTHESIS
  // The bits that the walk does not count keep their values (bit 31 zero at DDR4).
  a_fixed_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cur_r & FIXED_MASK) == FIXED_BITS);
`endif

endmodule
