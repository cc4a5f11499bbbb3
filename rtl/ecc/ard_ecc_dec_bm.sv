// ard_ecc_dec_bm: key-equation solver of the slow path (reformulated inversionless
// Berlekamp-Massey with discrepancy polynomials), two iterations per cycle.
// Function: from the loaded discrepancy polynomial (syndromes, or the modified syndromes
// T_f..T_7 of the erasure locator times S) and the initial locator (the erasure locator, 1
// without marks) it runs i_iters x 2 iterations and returns the errata locator (not monic,
// constant term nonzero). Iteration r: delta = d[0];
//   d'[i] = gamma d[i+1] + delta th[i]; lam' = gamma lam + delta x b;
//   delta != 0 and k >= 0: th' = d >> 1, b' = lam, gamma' = delta, k' = -k-1; else k' = k+1,
//   b' = x b, th' = th.
// Each iteration is one multiply and one add deep (the discrepancy is d[0], ready at the start),
// so two fit a cycle: about 2 x (multiply 7 + add 1 + select 1) levels plus fanout buffering.
// Latency: the load cycle runs the first two iterations; i_iters = 0 (erasures only) holds the
// loaded values for one cycle. o_done in the cycle after the last iterations, for one cycle:
// the next stage always takes the result, and a new line may load in that cycle.
// Handshakes: i_load only when o_can_load (asserted).
module ard_ecc_dec_bm
  import ard_pkg::*;
  import ard_ecc_pkg::*;
#(
  parameter int unsigned SIDE_W = 8  // sideband of the line (carried, not used)
) (
  input  logic              i_clk,
  input  logic              i_rst_n,
  // Load
  input  logic              i_load,
  output logic              o_can_load,
  input  syn_poly_t         i_delta,   // initial discrepancy polynomial (= theta)
  input  loc_poly_t         i_lambda,  // initial locator (= b)
  input  logic [2:0]        i_iters,   // cycles of two iterations: 0, 2 or 4
  input  logic [SIDE_W-1:0] i_side,
  // Result
  output logic              o_done,
  output loc_poly_t         o_lambda,
  output logic [SIDE_W-1:0] o_side
);

  localparam int unsigned K_W = 5;  // k in -9..8, two's complement

  typedef struct packed {
    loc_poly_t          lam;
    loc_poly_t          b;
    syn_poly_t          dl;
    syn_poly_t          th;
    sym_t               gam;
    logic [K_W-1:0]     k;
  } bm_state_t;

  function automatic bm_state_t bm_iter(input bm_state_t s);
    bm_state_t n;
    sym_t      delta;
    logic      upd;
    syn_poly_t dl_down;  // d / x: d[i+1] at i
    loc_poly_t b_up;     // x b
    delta   = s.dl[0];
    upd     = (delta != '0) && !s.k[K_W-1];
    dl_down = {SYM_W'(0), s.dl[NUM_CHECK_SYM-1:1]};
    b_up    = {s.b[LOC_N-2:0], SYM_W'(0)};
    for (int i = 0; i < NUM_CHECK_SYM; i++) begin
      n.dl[i] = gf_mul(s.gam, dl_down[i]) ^ gf_mul(delta, s.th[i]);
    end
    for (int i = 0; i < LOC_N; i++) begin
      n.lam[i] = gf_mul(s.gam, s.lam[i]) ^ gf_mul(delta, b_up[i]);
    end
    n.th = upd ? dl_down : s.th;
    n.b  = upd ? s.lam : b_up;
    n.gam = upd ? delta : s.gam;
    n.k   = upd ? (~s.k) : (s.k + K_W'(1));  // -k-1 = ~k
    return n;
  endfunction

  bm_state_t   st_r;
  bm_state_t   st_init;
  bm_state_t   st_src;
  bm_state_t   st_it2;
  bm_state_t   st_nxt;
  logic [2:0]  rem_r;
  logic [2:0]  rem_nxt;
  logic        valid_r;
  logic        valid_nxt;
  logic        done;
  logic        run;
  logic        st_en;
  logic [SIDE_W-1:0] side_r;

  always_comb begin
    st_init.lam = i_lambda;
    st_init.b   = i_lambda;
    st_init.dl  = i_delta;
    st_init.th  = i_delta;
    st_init.gam = 8'h01;
    st_init.k   = '0;
  end

  // One pair of iterations, on the loaded values or on the state.
  always_comb begin
    done   = valid_r && (rem_r == '0);
    run    = i_load ? (i_iters != '0) : (rem_r != '0);
    st_src = i_load ? st_init : st_r;
    st_it2 = bm_iter(bm_iter(st_src));
    st_nxt = run ? st_it2 : st_src;
    st_en  = i_load || (rem_r != '0);
  end

  always_comb begin
    if (i_load) begin
      rem_nxt = (i_iters != '0) ? (i_iters - 3'd1) : '0;
    end else begin
      rem_nxt = (rem_r != '0) ? (rem_r - 3'd1) : '0;
    end
    valid_nxt = i_load || (valid_r && !done);
  end

  // Datapath registers: enable, no reset.
  always_ff @(posedge i_clk) begin
    if (st_en) begin
      st_r <= st_nxt;
    end
    if (i_load) begin
      side_r <= i_side;
    end
  end

  // Control state.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      rem_r   <= '0;
    end else begin
      valid_r <= valid_nxt;
      rem_r   <= rem_nxt;
    end
  end

  assign o_can_load = !valid_r || done;
  assign o_done     = done;
  assign o_lambda   = st_r.lam;
  assign o_side     = side_r;

`ifndef SYNTHESIS
  a_load_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> o_can_load);
  a_iters_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> (i_iters <= 3'd4));
  // The constant term of the locator stays nonzero (products of nonzero discrepancies).
  a_lam0_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> (o_lambda[0] != '0));
`endif

endmodule
