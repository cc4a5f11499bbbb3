// ard_arb_credit: credit counter of one channel resource (queue entries or forward wait slots).
// Function: DEPTH credits at reset. i_take takes one credit at the grant of a request that may
// need the resource; i_ret_a and i_ret_b each return one: the request did not need it (a
// merge, a drop, a read that was inserted instead of forwarded), or the resource was freed (a
// queue entry retired, a wait slot sent its forward). o_avail while a credit is free, so a
// request is granted only when the resource will be there in the decide stage.
// Latency: a take or return in cycle t shows in o_cred and o_avail from t+1.
// Handshakes: i_take only with o_avail; a return only for a credit taken and not yet returned
// (asserted in ard_arb_credit_props: the count never goes below zero or above DEPTH).
module ard_arb_credit #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned CNT_W = $clog2(DEPTH + 1)
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  // Take at the grant, returns at the decision or the free
  input  logic             i_take,
  input  logic             i_ret_a,
  input  logic             i_ret_b,
  // Free credits
  output logic             o_avail,
  output logic [CNT_W-1:0] o_cred
);

  localparam logic [CNT_W-1:0] CRED_FULL = CNT_W'(DEPTH);

  if ((DEPTH < 1) || (CNT_W < $clog2(DEPTH + 1)) || (CNT_W > 16)) begin : g_cfg_check
    $error("ard_arb_credit: unsupported depth or counter width");
  end

  logic [CNT_W-1:0] cred_r;
  logic [CNT_W-1:0] cred_nxt;

  assign cred_nxt = cred_r - CNT_W'(i_take) + CNT_W'(i_ret_a) + CNT_W'(i_ret_b);

  always_ff @(posedge i_clk) begin : p_cred_reg
    if (!i_rst_n) begin
      cred_r <= CRED_FULL;
    end else begin
      cred_r <= cred_nxt;
    end
  end

  assign o_avail = (cred_r != '0);
  assign o_cred  = cred_r;

endmodule
