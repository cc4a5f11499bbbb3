// tb_ecc_dec_cfg: ard_ecc_dec of one configuration with its unit test environment
// (tb_ecc_dec_pkg::ecc_dec_env), run on the vectors VEC_FILE that dv/model/gen_dec_vectors.py
// writes with the galois package (folder +ECC_VEC_DIR, default dv/tests/cases).
// o_done rises when the environment has finished; o_errors is its count of failed checks.
module tb_ecc_dec_cfg
  import ard_pkg::*;
#(
  parameter cfg_t  CFG      = CFG_SERVER_RDIMM,
  parameter string VEC_FILE = "dec_server_rdimm.txt",
  parameter string NAME     = "server_rdimm"
) (
  input  logic        i_clk,
  input  logic        i_rst_n,
  output logic        o_done,
  output int unsigned o_errors
);

  localparam int unsigned TAG_W = 8;

  ecc_dec_if #(
    .LINE_W(CFG.LINE_W),
    .TAG_W (TAG_W)
  ) u_if (
    .clk(i_clk)
  );

  assign u_if.rst_n = i_rst_n;

  ard_ecc_dec #(
    .CFG  (CFG),
    .TAG_W(TAG_W)
  ) u_dut (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_valid    (u_if.i_valid),
    .o_ready    (u_if.o_ready),
    .i_data     (u_if.i_data),
    .i_syndrome (u_if.i_syndrome),
    .i_addr     (u_if.i_addr),
    .i_mark     (u_if.i_mark),
    .i_tag      (u_if.i_tag),
    .o_valid    (u_if.o_valid),
    .i_ready    (u_if.i_ready),
    .o_data     (u_if.o_data),
    .o_class    (u_if.o_class),
    .o_addr_rx  (u_if.o_addr_rx),
    .o_err_pos  (u_if.o_err_pos),
    .o_err_num  (u_if.o_err_num),
    .o_err_dev  (u_if.o_err_dev),
    .o_mark_used(u_if.o_mark_used),
    .o_syndrome (u_if.o_syndrome),
    .o_tag      (u_if.o_tag)
  );

  initial begin
    tb_ecc_dec_pkg::ecc_dec_env #(CFG.NUM_DQ, CFG.DEV_W) env;
    string dir;
    o_done   = 1'b0;
    o_errors = 0;
    if (!$value$plusargs("ECC_VEC_DIR=%s", dir)) dir = "dv/tests/cases";
    env = new(NAME, u_if);
    env.run({dir, "/", VEC_FILE});
    o_errors = env.errors();
    if (env.vecs.size() == 0) o_errors = o_errors + 1;
    o_done = 1'b1;
  end

endmodule
