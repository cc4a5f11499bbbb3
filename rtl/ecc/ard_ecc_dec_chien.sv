// ard_ecc_dec_chien: errata evaluator and parallel Chien search of the decoder.
// Function: stage 1: the errata evaluator Omega = (Lambda x S) mod x^8 (36 general multiplies,
// one XOR tree of up to 8 products per coefficient) and the degree of Lambda, checked against
// the capacity 2e + f <= 8, i.e. deg <= 4 + f/2. Stage 2: at every position p = 0..CODE_N-1 of
// the shortened code, X^-1 = alpha^-p: the odd part Lambda_odd(X^-1), the root test
// Lambda_even(X^-1) = Lambda_odd(X^-1), and X^-1 Omega(X^-1); all CODE_N positions in parallel,
// each term a constant multiplier (one XOR tree per output bit, about 36 inputs, 6 levels).
// The error value (Forney, first root alpha^1) is X^-1 Omega(X^-1) / Lambda_odd(X^-1), since
// Lambda'(X^-1) = X Lambda_odd(X^-1); the division is done by the next stage, at the positions
// of the device of the located roots outside the marked devices (o_loc_dev, found here from the
// roots: OR per device and a priority select, about 7 levels after the root test).
// Latency: two cycles (registered stages). No backpressure: a new line may enter every cycle.
module ard_ecc_dec_chien
  import ard_pkg::*;
  import ard_ecc_pkg::*;
#(
  parameter cfg_t        CFG    = CFG_SERVER_RDIMM,
  parameter int unsigned SIDE_W = 8
) (
  input  logic                               i_clk,
  input  logic                               i_rst_n,
  // Errata locator from the key-equation stage
  input  logic                               i_valid,
  input  loc_poly_t                          i_lambda,
  input  syn_poly_t                          i_syndrome,
  input  logic [3:0]                         i_num_eras,  // f: erasure positions (0, 4 or 8)
  input  logic [MAX_MARKS-1:0]               i_mark_used, // marks applied (erasure positions)
  input  logic [MAX_MARKS-1:0][DEV_IDX_W-1:0] i_mark_dev,
  input  logic [SIDE_W-1:0]                  i_side,
  // Evaluations, two cycles later
  output logic                               o_valid,
  output logic [CFG.CODE_N-1:0]              o_root,      // Lambda(alpha^-p) = 0
  output logic [CFG.CODE_N-1:0][SYM_W-1:0]   o_lam_odd,   // Lambda_odd(alpha^-p)
  output logic [CFG.CODE_N-1:0][SYM_W-1:0]   o_xom,       // alpha^-p Omega(alpha^-p)
  output logic [3:0]                         o_deg,       // degree of Lambda
  output logic                               o_deg_ok,    // degree within the capacity
  output logic [DEV_IDX_W-1:0]               o_loc_dev,   // highest device with a located root
  output logic [SIDE_W-1:0]                  o_side
);

  localparam int unsigned N = CFG.CODE_N;

  if (N > GF_ORDER) begin : g_len_check
    $error("ard_ecc_dec_chien: code longer than the field allows");
  end

  // Constant multipliers of position p: alpha^(-p k), k = 0..8.
  typedef gf_matrix_t [LOC_N-1:0] pos_mats_t;
  function automatic pos_mats_t chien_mats(input int unsigned p);
    pos_mats_t m;
    for (int unsigned k = 0; k < LOC_N; k++) begin
      m[k] = gf_mul_matrix(gf_alpha_pow(((GF_ORDER - p) * k) % GF_ORDER));
    end
    return m;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stage 1: evaluator and degree
  // ---------------------------------------------------------------------------------------------
  logic              s1_valid_r;
  loc_poly_t         s1_lam_r;
  syn_poly_t         s1_om_r;
  logic [3:0]        s1_deg_r;
  logic              s1_deg_ok_r;
  logic [SIDE_W-1:0] s1_side_r;
  logic [MAX_MARKS-1:0]                s1_mark_used_r;
  logic [MAX_MARKS-1:0][DEV_IDX_W-1:0] s1_mark_dev_r;
  syn_poly_t         om_nxt;
  logic [3:0]        deg_nxt;
  logic              deg_ok_nxt;

  always_comb begin
    om_nxt  = loc_syn_mul(i_lambda, i_syndrome);
    deg_nxt = '0;
    for (int i = 1; i < LOC_N; i++) begin
      if (i_lambda[i] != '0) begin
        deg_nxt = 4'(i);
      end
    end
    deg_ok_nxt = {1'b0, deg_nxt} <= (5'd4 + 5'(i_num_eras >> 1));
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_lam_r    <= i_lambda;
      s1_om_r     <= om_nxt;
      s1_deg_r    <= deg_nxt;
      s1_deg_ok_r <= deg_ok_nxt;
      s1_side_r   <= i_side;
      s1_mark_used_r <= i_mark_used;
      s1_mark_dev_r  <= i_mark_dev;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: Chien search and evaluator values at every position
  // ---------------------------------------------------------------------------------------------
  logic                        s2_valid_r;
  logic [N-1:0]                root_nxt;
  logic [N-1:0][SYM_W-1:0]     lam_odd_nxt;
  logic [N-1:0][SYM_W-1:0]     xom_nxt;
  logic [N-1:0]                s2_root_r;
  logic [N-1:0][SYM_W-1:0]     s2_lam_odd_r;
  logic [N-1:0][SYM_W-1:0]     s2_xom_r;
  logic [3:0]                  s2_deg_r;
  logic                        s2_deg_ok_r;
  logic [DEV_IDX_W-1:0]        s2_loc_dev_r;
  logic [DEV_IDX_W-1:0]        loc_dev_nxt;
  logic [SIDE_W-1:0]           s2_side_r;

  for (genvar p = 0; p < N; p++) begin : g_pos
    localparam pos_mats_t MATS = chien_mats(p);
    sym_t even;
    sym_t odd;
    sym_t xom;
    always_comb begin
      even = '0;
      odd  = '0;
      xom  = '0;
      for (int k = 0; k < LOC_N; k++) begin
        if (k % 2 == 0) begin
          even ^= gf_cmul(s1_lam_r[k], MATS[k]);
        end else begin
          odd ^= gf_cmul(s1_lam_r[k], MATS[k]);
        end
      end
      for (int k = 0; k < NUM_CHECK_SYM; k++) begin
        xom ^= gf_cmul(s1_om_r[k], MATS[k+1]);
      end
      root_nxt[p]    = (even == odd);
      lam_odd_nxt[p] = odd;
      xom_nxt[p]     = xom;
    end
  end

  // Device of the located roots (roots outside the marked devices); address positions and
  // marked devices excluded. With roots in several devices the class is UE and the choice
  // does not matter.
  always_comb begin
    int unsigned d;
    loc_dev_nxt = '0;
    for (int p = 0; p < N; p++) begin
      d = dev_of_pos(CFG.NUM_DQ, CFG.DEV_W, p);
      if (root_nxt[p] && (d < CFG.NUM_DEV)
          && !(s1_mark_used_r[0] && (int'(s1_mark_dev_r[0]) == d))
          && !(s1_mark_used_r[1] && (int'(s1_mark_dev_r[1]) == d))) begin
        loc_dev_nxt = DEV_IDX_W'(d);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_loc_dev_r <= loc_dev_nxt;
      s2_root_r    <= root_nxt;
      s2_lam_odd_r <= lam_odd_nxt;
      s2_xom_r     <= xom_nxt;
      s2_deg_r     <= s1_deg_r;
      s2_deg_ok_r  <= s1_deg_ok_r;
      s2_side_r    <= s1_side_r;
    end
  end

  // Control state.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
      s2_valid_r <= s1_valid_r;
    end
  end

  assign o_valid   = s2_valid_r;
  assign o_root    = s2_root_r;
  assign o_lam_odd = s2_lam_odd_r;
  assign o_xom     = s2_xom_r;
  assign o_deg     = s2_deg_r;
  assign o_deg_ok  = s2_deg_ok_r;
  assign o_loc_dev = s2_loc_dev_r;
  assign o_side    = s2_side_r;

`ifndef SYNTHESIS
  a_eras_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_num_eras <= 4'd8));
  // Every loaded locator has a nonzero constant term, so position roots are well defined.
  a_lam0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_lambda[0] != '0));
`endif

endmodule
