// ard_arb_hold: hold and forward-pending vectors of the write entries of every channel.
// Function: o_wq_hold[k] (must not issue) is set from the cycle after a write's compare finds
// k as its candidate through its first cycle in stage D, where it either merges (the
// write-buffer operation then keeps the hold) or gives the merge up for good, and while a
// write-buffer operation for k is outstanding. o_wq_fwd_pending[k] (must not retire) is set
// from the cycle after a read's compare finds k until the forward is done (stages R and D, wait
// slot, outstanding request). Weak maintenance writes and failing exclusive writes never merge
// and hold nothing.
// Latency: both vectors registered from the state of the next cycle.
// Handshakes: none.
module ard_arb_hold #(
  parameter int unsigned NWQ = 64  // write entries of all channels side by side
) (
  input  logic           i_clk,
  input  logic           i_rst_n,
  // Next state of the outstanding write-buffer operations and committed forwards
  input  logic [NWQ-1:0] i_op_busy_nxt,
  input  logic [NWQ-1:0] i_fwd_commit_nxt,
  // Stage C: request and its candidate (bypass applied)
  input  logic           i_cmp_vld,
  input  logic           i_cmp_wr,
  input  logic           i_cmp_no_merge,   // weak or failing exclusive write
  input  logic [NWQ-1:0] i_cmp_wr_cand,
  // Stage R
  input  logic           i_red_vld,
  input  logic           i_red_wr,
  input  logic           i_red_no_merge,
  input  logic [NWQ-1:0] i_red_wr_cand,
  // Stage D: a read that does not leave in this cycle
  input  logic           i_dec_rd_wait,
  input  logic [NWQ-1:0] i_dec_cand,
  // Vectors to the write queues
  output logic [NWQ-1:0] o_wq_hold,
  output logic [NWQ-1:0] o_wq_fwd_pending
);

  logic [NWQ-1:0] hold_nxt;
  logic [NWQ-1:0] fwd_pending_nxt;

  always_comb begin : p_hold_nxt
    hold_nxt = i_op_busy_nxt;
    if (i_cmp_vld && i_cmp_wr && !i_cmp_no_merge) begin
      hold_nxt = hold_nxt | i_cmp_wr_cand;
    end
    if (i_red_vld && i_red_wr && !i_red_no_merge) begin
      hold_nxt = hold_nxt | i_red_wr_cand;
    end
  end

  always_comb begin : p_fwd_pending_nxt
    fwd_pending_nxt = i_fwd_commit_nxt;
    if (i_cmp_vld && !i_cmp_wr) begin
      fwd_pending_nxt = fwd_pending_nxt | i_cmp_wr_cand;
    end
    if (i_red_vld && !i_red_wr) begin
      fwd_pending_nxt = fwd_pending_nxt | i_red_wr_cand;
    end
    if (i_dec_rd_wait) begin
      fwd_pending_nxt = fwd_pending_nxt | i_dec_cand;
    end
  end

  always_ff @(posedge i_clk) begin : p_vector_regs
    if (!i_rst_n) begin
      o_wq_hold        <= '0;
      o_wq_fwd_pending <= '0;
    end else begin
      o_wq_hold        <= hold_nxt;
      o_wq_fwd_pending <= fwd_pending_nxt;
    end
  end

`ifndef SYNTHESIS
  a_op_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_op_busy_nxt & ~hold_nxt) == '0);
`endif

endmodule
