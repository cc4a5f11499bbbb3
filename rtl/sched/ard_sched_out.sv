// ard_sched_out: the scheduler's output register and the read of the commands' addresses.
// Function: registers the picked row command (command, phase, bank; the row field of a
// maintenance command) and column command (command, phase, bank, queue entry), with the queue
// and entry of a queue ACT. The row and column address of a queue command are read by the
// registered entry index from the queue's storage (its stored line addresses) in the cycle the
// command is in the register, so the pick carries no address: o_row_cmd.row of an ACT and the
// row and column of o_col_cmd.addr come through these multiplexers, every other field straight
// from the register. o_row_reg / o_col_reg are the register itself (bank fields, no address),
// for the scheduler's own bank state and in-flight checks.
// Latency: the pick of cycle c is in the register and on o_row_cmd / o_col_cmd in c+1; the
// address read is combinational from the register and the queues' stored addresses, which do
// not change while their entry is pending.
// Handshakes: none.
module ard_sched_out
  import ard_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  // Picked commands (next register values)
  input  row_cmd_t                               i_row_nxt,
  input  logic                                   i_row_from_q,   // a queue ACT: row by index
  input  logic                                   i_row_q_wr,     // its queue: 1 write, 0 read
  input  logic [5:0]                             i_row_qidx,
  input  col_cmd_t                               i_col_nxt,      // addr: bank fields only
  // Queues' stored line addresses
  input  line_addr_t [CFG.RDQ_DEPTH-1:0]         i_rq_addr,
  input  line_addr_t [CFG.WRQ_DEPTH-1:0]         i_wq_addr,
  // The register, without addresses
  output row_cmd_t                               o_row_reg,
  output col_cmd_t                               o_col_reg,
  // The register with the addresses read by index
  output row_cmd_t                               o_row_cmd,
  output col_cmd_t                               o_col_cmd
);

  localparam int unsigned RIW = CFG.RQ_IDX_W;
  localparam int unsigned WIW = CFG.WQ_IDX_W;

  row_cmd_t   row_r;
  col_cmd_t   col_r;
  logic       row_from_q_r;
  logic       row_q_wr_r;
  // verilator lint_off UNUSEDSIGNAL
  // (the index bits above the queue depth are zero in small configurations)
  logic [5:0] row_qidx_r;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // (the row of a row command, the row and column of a column command are read)
  line_addr_t row_ent;
  line_addr_t col_ent;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_r        <= '0;
      col_r        <= '0;
      row_from_q_r <= 1'b0;
    end else begin
      row_r        <= i_row_nxt;
      col_r        <= i_col_nxt;
      row_from_q_r <= i_row_nxt.valid && i_row_from_q;
    end
  end

  always_ff @(posedge i_clk) begin
    row_q_wr_r <= i_row_q_wr;
    row_qidx_r <= i_row_qidx;
  end

  // Address read by the registered entry index (the queue's storage)
  always_comb begin
    row_ent = row_q_wr_r ? i_wq_addr[row_qidx_r[WIW-1:0]] : i_rq_addr[row_qidx_r[RIW-1:0]];
    col_ent = is_wr_cmd(col_r.cmd) ? i_wq_addr[col_r.qidx[WIW-1:0]] :
              i_rq_addr[col_r.qidx[RIW-1:0]];
  end

  always_comb begin
    o_row_reg          = row_r;
    o_col_reg          = col_r;
    o_row_cmd          = row_r;
    o_col_cmd          = col_r;
    if (row_from_q_r) begin
      o_row_cmd.row = row_ent.row;
    end
    // Fields of an empty slot stay zero, as the register's.
    // The column command carries the entry's whole line address: with the bank fields, its row,
    // column and bit 31 (the subchannel at server-ddr5, 0 in the DDR4 configurations).
    if (col_r.valid) begin
      o_col_cmd.addr.rsvd = col_ent.rsvd;
      o_col_cmd.addr.row  = col_ent.row;
      o_col_cmd.addr.col  = col_ent.col;
    end
  end

`ifndef SYNTHESIS
  // The entry read by index is the one the pick named: its bank fields are the registered ones.
  a_col_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    col_r.valid |-> (col_ent.rank == col_r.addr.rank) && (col_ent.bg == col_r.addr.bg) &&
                    (col_ent.ba == col_r.addr.ba));
  a_row_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_from_q_r |-> (row_ent.rank == row_r.rank) && (row_ent.bg == row_r.bg) &&
                     (row_ent.ba == row_r.ba) && (row_r.cmd == CMD_ACT));
`endif

endmodule
