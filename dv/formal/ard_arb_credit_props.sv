// ard_arb_credit_props: properties of ard_arb_credit, bound into every instance.
// Function: the free-credit count never exceeds DEPTH; a take comes only with a free credit (so
// the count never goes below zero); the returns of a cycle never bring the count above DEPTH.
// Each property is a clocked assertion of one expression, so that SymbiYosys proves the same
// text (dv/formal/ard_arb_credit.sby) that Verilator runs under the tests.
// Latency: none; the checker only observes.
module ard_arb_credit_props #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned CNT_W = $clog2(DEPTH + 1)
) (
  input logic             i_clk,
  input logic             i_rst_n,
  input logic             i_take,
  input logic             i_ret_a,
  input logic             i_ret_b,
  input logic             o_avail,
  input logic [CNT_W-1:0] o_cred
);

  // Count after this cycle's take and returns, without wrap-around.
  logic [CNT_W+1:0] next_wide;

  assign next_wide = (CNT_W + 2)'(o_cred) + (CNT_W + 2)'(i_ret_a) + (CNT_W + 2)'(i_ret_b)
                   - (CNT_W + 2)'(i_take);

  p_cred_le_depth :
  assert property (@(posedge i_clk) !i_rst_n || (32'(o_cred) <= DEPTH));
  p_avail :
  assert property (@(posedge i_clk) !i_rst_n || (o_avail == (o_cred != '0)));
  p_take_avail :
  assert property (@(posedge i_clk) !i_rst_n || !i_take || o_avail);
  p_no_over_return :
  assert property (@(posedge i_clk) !i_rst_n || (32'(next_wide) <= DEPTH));

endmodule
