// ard_scrub_walk: line-address walker of the patrol scrub and the ECC initialization fill.
// Function: walks the box between two corner line addresses, column fastest (start.col to
// end.col), then bank {bg, ba} (start to end), then row (start.row to end.row), then over the
// ranks set in the rank mask in ascending order. Each field counts up with wrap-around until it
// equals its end value, so any pair of corners is a finite walk. o_last flags the final address
// of a pass; i_next on it returns to the first address.
// Latency: i_load or i_next change o_addr in the next cycle. The corner fields and the rank mask
// must be stable while the walk runs (sampled every cycle).
// Handshakes: none.
module ard_scrub_walk
  import ard_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  // Range
  input  line_addr_t           i_start,   // rank field ignored
  // verilator lint_off UNUSEDSIGNAL
  // (the end corner's rank and reserved bits are not used; ranks above NUM_RANKS do not exist)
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

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_scrub_walk: unsupported configuration");
  end

  logic [NR-1:0]      rank_mask;
  logic [RANK_W-1:0]  rank_first;
  logic [RANK_W-1:0]  rank_next;
  logic               rank_is_last;
  line_addr_t         cur_r;
  line_addr_t         cur_nxt;
  logic [RBANK_W-1:0] bank_cur;
  logic [RBANK_W-1:0] bank_end;
  logic [RBANK_W-1:0] bank_start;
  logic [RBANK_W-1:0] bank_inc;
  logic               col_end;
  logic               bank_at_end;
  logic               row_end;

  // An empty mask walks rank 0.
  assign rank_mask = (i_ranks[NR-1:0] == '0) ? NR'(1) : i_ranks[NR-1:0];

  // First rank of the mask, and the next set rank above the current one.
  always_comb begin : p_rank
    rank_first   = '0;
    rank_next    = cur_r.rank;
    rank_is_last = 1'b1;
    for (int r = NR - 1; r >= 0; r--) begin
      if (rank_mask[r]) begin
        rank_first = RANK_W'(r);
        if (r > int'(cur_r.rank)) begin
          rank_next    = RANK_W'(r);
          rank_is_last = 1'b0;
        end
      end
    end
  end

  assign bank_cur    = {cur_r.bg, cur_r.ba};
  assign bank_end    = {i_end.bg, i_end.ba};
  assign bank_start  = {i_start.bg, i_start.ba};
  assign bank_inc    = bank_cur + RBANK_W'(1);
  assign col_end     = (cur_r.col == i_end.col);
  assign bank_at_end = (bank_cur == bank_end);
  assign row_end     = (cur_r.row == i_end.row);
  assign o_last      = col_end && bank_at_end && row_end && rank_is_last;

  function automatic line_addr_t first_addr(input line_addr_t start, input logic [RANK_W-1:0] rank);
    line_addr_t a;
    a      = start;
    a.rsvd = 1'b0;
    a.rank = rank;
    return a;
  endfunction

  always_comb begin : p_cur_nxt
    cur_nxt = cur_r;
    if (i_load || (i_next && o_last)) begin
      cur_nxt = first_addr(i_start, rank_first);
    end else if (i_next) begin
      cur_nxt.col = col_end ? i_start.col : cur_r.col + COL_W'(1);
      if (col_end) begin
        {cur_nxt.bg, cur_nxt.ba} = bank_at_end ? bank_start : bank_inc;
        if (bank_at_end) begin
          cur_nxt.row = row_end ? i_start.row : cur_r.row + ROW_W'(1);
          if (row_end) begin
            cur_nxt.rank = rank_next;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin : p_cur_reg
    if (!i_rst_n) begin
      cur_r <= '0;
    end else begin
      cur_r <= cur_nxt;
    end
  end

  assign o_addr = cur_r;

`ifndef SYNTHESIS
  a_rsvd_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cur_r.rsvd);
`endif

endmodule
