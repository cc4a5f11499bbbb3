// ard_sched_props: read-return credits of ard_sched, bound into every instance.
// Function: the scheduler holds RD_RET_CREDITS credits, one per line that the read return path
// can hold between the read command and the hand-off of its data (tag FIFO, capture, holding
// FIFO, decoder). The checker counts the reads in flight from the ports: +1 per read command
// (o_rq_issue_valid, aligned with o_col_cmd), -1 per credit return. Properties: a credit
// returns only for a read in flight, one issued in an earlier cycle (the read return path's
// rule: one return per line handed off; asserted here in simulation, assumed in the proof,
// dv/formal/ard_sched_fv.sv); the reads in flight, the one in o_col_cmd included, never
// exceed RD_RET_CREDITS (no read is issued without a credit, so the credit count never goes
// below zero, and every issued read has a place in the read return path when its data
// arrives); the read commands are exactly the valid RD/RDA column commands; the scheduler's own
// credit count (credit_r, bound by name) stays within 0..RD_RET_CREDITS (an underflow would wrap
// above the pool) and a read is picked (rq_issue_nxt) only with a credit left. That the count
// never exceeds the pool follows from the return rule. Each property is a clocked assertion of
// one expression, the form SymbiYosys proves (dv/formal/ard_sched.sby).
// Latency: none; the checker only observes.
module ard_sched_props
  import ard_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM,
  localparam int unsigned CRD_W = $clog2(RD_RET_CREDITS + 1)
) (
  input logic     i_clk,
  input logic     i_rst_n,
  input logic     i_rd_credit_return,
  input logic     o_rq_issue_valid,
  input col_cmd_t o_col_cmd,
  // state of the scheduler
  input logic     [CRD_W-1:0] credit_r,
  input logic     rq_issue_nxt
);

  localparam int unsigned FW = $clog2(RD_RET_CREDITS + 2) + 1;

  logic [FW-1:0] flight_r;  // reads issued in earlier cycles whose credit has not returned
  logic [FW-1:0] flight_now;

  assign flight_now = flight_r + FW'(o_rq_issue_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      flight_r <= flight_now - FW'(i_rd_credit_return);
    end
  end

  p_return_rule :
  assert property (@(posedge i_clk) !i_rst_n || !i_rd_credit_return || (flight_r != '0));
  p_credit_cover :
  assert property (@(posedge i_clk) !i_rst_n || (flight_now <= FW'(RD_RET_CREDITS)));
  p_credit_max :
  assert property (@(posedge i_clk) !i_rst_n || (credit_r <= CRD_W'(RD_RET_CREDITS)));
  p_credit_spend :
  assert property (@(posedge i_clk) !i_rst_n || !rq_issue_nxt || (credit_r != '0));
  p_issue_is_read :
  assert property (@(posedge i_clk) !i_rst_n || (o_rq_issue_valid == (o_col_cmd.valid && is_rd_cmd(
      o_col_cmd.cmd
  ))));

endmodule
