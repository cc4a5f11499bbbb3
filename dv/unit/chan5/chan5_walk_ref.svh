// chan5_walk_ref: reference of the scrub walk over a box of line addresses, written from the
// line-address layouts of the DDR4 configurations and of server-ddr5 (doc/units/ddr5.rst,
// "Controller line address and commands at server-ddr5"; doc/units/scrub.rst, "Patrol scrub").
// Function: build() lists the addresses of one pass in walk order: the ranks of the mask in
// ascending order (rank 0 for an empty mask), then rows, banks within the rank and columns,
// each field from its start value upward with wrap-around until it equals its end value. The
// address is assembled field by field from the layout: DDR5 {subchannel, rank, bank[4:0], 0,
// row[16:0], col[6:0]}, DDR4 {0, rank[1:0], bank[3:0], row[17:0], col[6:0]}.
class chan5_walk_ref;

  bit          ddr5;
  int unsigned subch;      // bit 31 at DDR5
  int unsigned num_ranks;
  int unsigned rank_w;     // 1 DDR5, 2 DDR4
  int unsigned bank_w;     // 5 DDR5, 4 DDR4
  int unsigned row_w;      // 17 DDR5, 18 DDR4
  bit [31:0]   addr_q[$];

  function new(bit ddr5, int unsigned subch, int unsigned num_ranks);
    this.ddr5      = ddr5;
    this.subch     = subch;
    this.num_ranks = num_ranks;
    rank_w         = ddr5 ? 1 : 2;
    bank_w         = ddr5 ? 5 : 4;
    row_w          = ddr5 ? 17 : 18;
  endfunction

  // Fields of a corner register value in the layout (rank and the fixed bits are not used).
  function int unsigned col_of(bit [31:0] a);
    return a[6:0];
  endfunction
  function int unsigned row_of(bit [31:0] a);
    return int'(a >> 7) & ((1 << row_w) - 1);
  endfunction
  function int unsigned bank_of(bit [31:0] a);
    return int'(a >> 25) & ((1 << bank_w) - 1);
  endfunction

  function bit [31:0] assemble(int unsigned rank, int unsigned bank, int unsigned row,
                               int unsigned col);
    bit [31:0] a;
    a = 32'(col);
    a |= 32'(row) << 7;
    a |= 32'(bank) << 25;
    a |= 32'(rank) << (25 + bank_w);
    if (ddr5) a |= 32'(subch) << 31;
    return a;
  endfunction

  // Values of one field from start to end, counting up modulo 2**w.
  static function void span(int unsigned s, int unsigned e, int unsigned w, ref int unsigned v[$]);
    int unsigned x;
    v.delete();
    x = s;
    forever begin
      v.push_back(x);
      if (x == e) break;
      x = (x + 1) & ((1 << w) - 1);
    end
  endfunction

  function void build(bit [31:0] start, bit [31:0] stop, bit [3:0] mask);
    int unsigned ranks[$];
    int unsigned rows[$];
    int unsigned banks[$];
    int unsigned cols[$];
    addr_q.delete();
    for (int r = 0; r < int'(num_ranks); r++) begin
      if (mask[r]) ranks.push_back(r);
    end
    if (ranks.size() == 0) ranks.push_back(0);
    span(row_of(start), row_of(stop), row_w, rows);
    span(bank_of(start), bank_of(stop), bank_w, banks);
    span(col_of(start), col_of(stop), 7, cols);
    foreach (ranks[i]) begin
      foreach (rows[j]) begin
        foreach (banks[k]) begin
          foreach (cols[m]) begin
            addr_q.push_back(assemble(ranks[i], banks[k], rows[j], cols[m]));
          end
        end
      end
    end
  endfunction

endclass
