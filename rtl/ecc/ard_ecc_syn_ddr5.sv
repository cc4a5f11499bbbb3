// ard_ecc_syn_ddr5: syndrome unit of the DDR5 read capture, both codewords of a line.
// Function: the read capture delivers a line of one subchannel over two controller cycles,
// half 0 (beats 0-7) and then half 1 (beats 8-15), each with its 8 check symbols. One
// ard_ecc_syn computes the syndromes of each half as it arrives, with the folded address of
// that codeword (the expected line address with the half index in bit 31; zero with i_fold_en
// low); half 0's syndromes are held until half 1's are ready, and the line leaves with both.
// A half 1 without a held half 0, or a half 0 while one is held, is a capture order fault:
// o_order_err pulses (with the line for a lone half 1, alone for a half 0 that meets a held
// one, which drops both: neither can be paired with certainty), so the read return path can
// treat the line like one with a missing read-data valid.
// Latency: the line's syndromes are registered at the end of its half-1 cycle (the cycle the
// last data arrives), as for a DDR4 line: a clean line adds no cycle. Throughput: one half per
// cycle, one line per two cycles. No backpressure.
module ard_ecc_syn_ddr5
  import ard_pkg::*;
  import ard_ecc_pkg::*;
  import ard_ddr5_pkg::*;
#(
  parameter ddr5_cfg_t CFG = CFG_SERVER_DDR5
) (
  input  logic                                                   i_clk,
  input  logic                                                   i_rst_n,
  // One received codeword of a line
  input  logic                                                   i_valid,
  input  logic                                                   i_half,     // 0: beats 0-7
  input  logic [CFG.CW_DATA_W-1:0]                               i_data,     // beat-major
  input  logic [NUM_CHECK_SYM-1:0][SYM_W-1:0]                    i_check,    // [k] = CBk
  input  logic [LINE_ADDR_W-1:0]                                 i_addr,     // expected line
  input  logic                                                   i_fold_en,
  // Syndromes of the line, one cycle after its half 1
  output logic                                                   o_valid,
  output logic [DDR5_CW_HALVES-1:0][NUM_CHECK_SYM-1:0][SYM_W-1:0] o_syndrome, // [h][j-1] = S_j
  output logic [DDR5_CW_HALVES-1:0]                              o_nonzero,  // per codeword
  output logic                                                   o_order_err
);

  if (!ddr5_cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_ecc_syn_ddr5: unsupported configuration");
  end

  localparam cfg_t CW_CFG = ddr5_cw_cfg(CFG);

  logic [LINE_ADDR_W-1:0]              fold_addr;
  logic                                syn_valid;
  logic [NUM_CHECK_SYM-1:0][SYM_W-1:0] syn;
  logic                                syn_nonzero;
  logic                                half_r;      // half index of the registered syndromes
  logic                                held_r;      // half 0's syndromes held
  logic [NUM_CHECK_SYM-1:0][SYM_W-1:0] syn0_r;
  logic                                nonzero0_r;
  logic                                out_half0;   // the registered result is a half 0
  logic                                out_half1;   // the registered result is a half 1

  always_comb begin
    fold_addr = ddr5_fold_addr(i_addr, i_half, 1'b0);
  end

  ard_ecc_syn #(
    .CFG(CW_CFG)
  ) u_syn (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_valid   (i_valid),
    .i_data    (i_data),
    .i_check   (i_check),
    .i_addr    (fold_addr),
    .i_fold_en (i_fold_en),
    .o_valid   (syn_valid),
    .o_syndrome(syn),
    .o_nonzero (syn_nonzero)
  );

  always_comb begin
    out_half0 = syn_valid && !half_r;
    out_half1 = syn_valid && half_r;
  end

  // Datapath registers: enable, no reset.
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      half_r <= i_half;
    end
    if (out_half0) begin
      syn0_r     <= syn;
      nonzero0_r <= syn_nonzero;
    end
  end

  // Control state: a half 0 is held from its result until the half 1 result leaves with it; a
  // second half 0 while one is held drops both (the next half 1 then leaves alone, marked).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else if (out_half0) begin
      held_r <= !held_r;
    end else if (out_half1) begin
      held_r <= 1'b0;
    end
  end

  always_comb begin
    o_valid       = out_half1;
    o_syndrome[0] = syn0_r;
    o_syndrome[1] = syn;
    o_nonzero[0]  = nonzero0_r;
    o_nonzero[1]  = syn_nonzero;
    o_order_err   = (out_half1 && !held_r) || (out_half0 && held_r);
  end

`ifndef SYNTHESIS
  a_half_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_half));
  // The line never leaves with an unloaded half-0 result.
  a_line_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !o_order_err) |-> !$isunknown(
      {o_syndrome, o_nonzero}
  ));
`endif

endmodule
