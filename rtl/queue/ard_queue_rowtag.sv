// ard_queue_rowtag: per-bank open-row table and per-entry row-hit tags of a queue.
// Function: keeps the open row of every bank from the scheduler's broadcasts (ACT opens, PRE
// or auto-precharge closes one bank, PREA closes every bank of the ranks in the mask) and the
// hit bit of every entry: on an ACT every entry of that bank gets hit = (its row == opened
// row), on a close every entry of the bank loses it, an insert takes its hit bit from the table
// (or from a broadcast of its bank in the same cycle). Up to NINS inserts per cycle.
// o_open_match flags the entries whose row this cycle's ACT opens and o_ins_hit the hit bit
// that each insert takes (both combinational). o_open is the same tag for the bank: the entry's
// bank is open (an entry that misses in an open bank needs a PRE, in a closed bank an ACT).
// Banks are global bank indices (gbank_of); the rank of a bank, for the PREA mask, comes from
// the configuration's bank organization (gb_rank), in both protocols.
// Latency: a broadcast or an insert in cycle c is reflected in o_hit from cycle c+1.
// Handshakes: none; broadcasts are single-cycle pulses.
module ard_queue_rowtag
  import ard_pkg::*;
#(
  parameter cfg_t        CFG  = CFG_SERVER_RDIMM,
  parameter int unsigned N    = 64,
  parameter int unsigned NINS = 1
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  // Inserts (entry index and its line address)
  input  logic       [NINS-1:0]            i_ins_valid,
  input  logic       [NINS-1:0][$clog2(N)-1:0] i_ins_idx,
  input  line_addr_t [NINS-1:0]            i_ins_addr,
  // Stored entry addresses (the queue's registers)
  input  line_addr_t [N-1:0]               i_entry_addr,
  // Scheduler broadcasts, aligned with its registered commands
  // verilator lint_off UNUSEDSIGNAL
  // (rank bits above NUM_RANKS are zero and not decoded)
  input  logic                             i_row_open_valid,
  input  logic       [GBANK_W-1:0]         i_row_open_bank,
  input  logic       [ROW_W-1:0]           i_row_open_row,
  input  logic                             i_row_close_valid,
  input  logic       [GBANK_W-1:0]         i_row_close_bank,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                             i_row_close_all_valid,
  input  logic       [MAX_RANKS-1:0]       i_row_close_all_rank,
  // Row-hit tag per entry; entries whose row the ACT of this cycle opens
  output logic       [N-1:0]               o_hit,
  output logic       [N-1:0]               o_open,
  output logic       [N-1:0]               o_open_match,
  output logic       [NINS-1:0]            o_ins_hit
);

  localparam int unsigned NB = CFG.NUM_GBANKS;
  localparam int unsigned BIDX_W = $clog2(NB);

  // Bank index inside this configuration (rank bits above NUM_RANKS are zero by the map).
  // verilator lint_off UNUSEDSIGNAL
  // (rank bits above NUM_RANKS are zero and not decoded)
  function automatic logic [BIDX_W-1:0] bidx(input line_addr_t addr);
    logic [GBANK_W-1:0] gb;
    gb = gbank_of(addr);
    return gb[BIDX_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [RANK_W-1:0] rank_of_bidx(input logic [BIDX_W-1:0] b);
    return gb_rank(CFG, GBANK_W'(b));
  endfunction

  logic [NB-1:0]            open_r;
  logic [NB-1:0]            open_nxt;
  logic [NB-1:0][ROW_W-1:0] row_r;
  logic [N-1:0]             hit_r;
  logic [N-1:0]             hit_nxt;
  logic [N-1:0]             eopen_r;
  logic [N-1:0]             eopen_nxt;
  logic [NINS-1:0]          ins_open;
  logic [BIDX_W-1:0]        open_bidx;
  logic [BIDX_W-1:0]        close_bidx;

  assign open_bidx  = i_row_open_bank[BIDX_W-1:0];
  assign close_bidx = i_row_close_bank[BIDX_W-1:0];
  assign o_hit      = hit_r;
  assign o_open     = eopen_r;

  // Open-row table
  always_comb begin
    for (int b = 0; b < NB; b++) begin
      open_nxt[b] = open_r[b];
      if (i_row_open_valid && (open_bidx == BIDX_W'(b))) begin
        open_nxt[b] = 1'b1;
      end
      if (i_row_close_valid && (close_bidx == BIDX_W'(b))) begin
        open_nxt[b] = 1'b0;
      end
      if (i_row_close_all_valid && i_row_close_all_rank[rank_of_bidx(BIDX_W'(b))]) begin
        open_nxt[b] = 1'b0;
      end
    end
  end

  // Hit of an inserted address as seen by the table and this cycle's broadcasts
  function automatic logic lookup_hit(input line_addr_t addr);
    logic [BIDX_W-1:0] b;
    logic              row_hit;
    b   = bidx(addr);
    row_hit = open_r[b] && (row_r[b] == addr.row);
    if (i_row_open_valid && (open_bidx == b)) begin
      row_hit = (i_row_open_row == addr.row);
    end
    if (i_row_close_valid && (close_bidx == b)) begin
      row_hit = 1'b0;
    end
    if (i_row_close_all_valid && i_row_close_all_rank[rank_of_bidx(b)]) begin
      row_hit = 1'b0;
    end
    return row_hit;
  endfunction

  // Open state of an inserted address's bank as seen by the table and this cycle's broadcasts
  function automatic logic lookup_open(input line_addr_t addr);
    logic [BIDX_W-1:0] b;
    logic              opn;
    b   = bidx(addr);
    opn = open_r[b];
    if (i_row_open_valid && (open_bidx == b)) begin
      opn = 1'b1;
    end
    if (i_row_close_valid && (close_bidx == b)) begin
      opn = 1'b0;
    end
    if (i_row_close_all_valid && i_row_close_all_rank[rank_of_bidx(b)]) begin
      opn = 1'b0;
    end
    return opn;
  endfunction

  always_comb begin
    for (int k = 0; k < NINS; k++) begin
      o_ins_hit[k] = lookup_hit(i_ins_addr[k]);
      ins_open[k]  = lookup_open(i_ins_addr[k]);
    end
  end

  // Entries whose bank and row the ACT broadcast of this cycle names
  always_comb begin
    for (int i = 0; i < N; i++) begin
      o_open_match[i] = i_row_open_valid && (open_bidx == bidx(i_entry_addr[i])) &&
          (i_row_open_row == i_entry_addr[i].row);
    end
  end

  // Entry tags: broadcasts update every entry of the bank; an insert overrides
  always_comb begin
    for (int i = 0; i < N; i++) begin
      hit_nxt[i]   = hit_r[i];
      eopen_nxt[i] = eopen_r[i];
      if (i_row_open_valid && (open_bidx == bidx(i_entry_addr[i]))) begin
        hit_nxt[i]   = o_open_match[i];
        eopen_nxt[i] = 1'b1;
      end
      if (i_row_close_valid && (close_bidx == bidx(i_entry_addr[i]))) begin
        hit_nxt[i]   = 1'b0;
        eopen_nxt[i] = 1'b0;
      end
      if (i_row_close_all_valid && i_row_close_all_rank[rank_of_bidx(bidx(i_entry_addr[i]))]) begin
        hit_nxt[i]   = 1'b0;
        eopen_nxt[i] = 1'b0;
      end
      for (int k = 0; k < NINS; k++) begin
        if (i_ins_valid[k] && (i_ins_idx[k] == $clog2(N)'(i))) begin
          hit_nxt[i]   = o_ins_hit[k];
          eopen_nxt[i] = ins_open[k];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= '0;
      hit_r   <= '0;
      eopen_r <= '0;
    end else begin
      open_r  <= open_nxt;
      hit_r   <= hit_nxt;
      eopen_r <= eopen_nxt;
    end
  end

  // Open row per bank: datapath, written on an ACT of the bank
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NB; b++) begin
      if (i_row_open_valid && (open_bidx == BIDX_W'(b))) begin
        row_r[b] <= i_row_open_row;
      end
    end
  end

`ifndef SYNTHESIS
  // A bank is never opened and closed by the same broadcast cycle.
  a_open_close_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_row_open_valid && i_row_close_valid && (open_bidx == close_bidx)));
  a_open_close_all_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_row_open_valid && i_row_close_all_valid &&
      i_row_close_all_rank[rank_of_bidx(
      open_bidx
  )]));
  // An ACT goes to a closed bank only.
  a_act_closed_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_open_valid |-> !open_r[open_bidx]);
`endif

endmodule
