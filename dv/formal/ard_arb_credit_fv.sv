// ard_arb_credit_fv: SymbiYosys top for ard_arb_credit. The take and the returns are free but
// follow the counter's handshake: a take only while a credit is free, a return only for a
// credit taken and not yet returned (the environment's holders, counted in held_r); the reset
// is low in the first cycle. The properties of ard_arb_credit_props come through the bind in
// ard_formal_bind.sv; this top adds that the free and the held credits always sum to DEPTH.
// DEPTH is set by the .sby tasks.
module ard_arb_credit_fv #(
  parameter int unsigned DEPTH = 8
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  logic                       i_take,
  input  logic                       i_ret_a,
  input  logic                       i_ret_b,
  output logic                       o_avail,
  output logic [$clog2(DEPTH+1)-1:0] o_cred
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  logic first_r = 1'b1;  // formal only: set in the initial state
  logic [CNT_W+1:0] held_r;  // credits taken and not yet returned

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + (CNT_W + 2)'(i_take) - (CNT_W + 2)'(i_ret_a) - (CNT_W + 2)'(i_ret_b);
    end
  end

  m_reset_first :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);
  m_take_avail :
  assume property (@(posedge i_clk) !i_rst_n || !i_take || o_avail);
  m_ret_held :
  assume property (@(posedge i_clk) !i_rst_n ||
                   ((CNT_W + 2)'(i_ret_a) + (CNT_W + 2)'(i_ret_b) <= held_r));

  p_sum :
  assert property (@(posedge i_clk) !i_rst_n || (32'(o_cred) + 32'(held_r) == DEPTH));

  ard_arb_credit #(
    .DEPTH(DEPTH)
  ) u_dut (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_take (i_take),
    .i_ret_a(i_ret_a),
    .i_ret_b(i_ret_b),
    .o_avail(o_avail),
    .o_cred (o_cred)
  );

endmodule
