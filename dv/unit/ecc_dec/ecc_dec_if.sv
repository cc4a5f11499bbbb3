// ecc_dec_if: the signals of one ard_ecc_dec instance, driven and sampled by the unit
// testbench classes (tb_ecc_dec_pkg).
interface ecc_dec_if #(
  parameter int unsigned LINE_W = 512,
  parameter int unsigned TAG_W  = 8
) (
  input logic clk
);
  import ard_pkg::*;

  logic                                rst_n;
  // Input side
  logic                                i_valid;
  logic                                o_ready;
  logic [LINE_W-1:0]                   i_data;
  logic [NUM_CHECK_SYM-1:0][SYM_W-1:0] i_syndrome;
  line_addr_t                          i_addr;
  dev_mark_t                           i_mark;
  logic [TAG_W-1:0]                    i_tag;
  // Output side
  logic                                o_valid;
  logic                                i_ready;
  logic [LINE_W-1:0]                   o_data;
  err_class_e                          o_class;
  line_addr_t                          o_addr_rx;
  logic [MAX_CODE_LEN-1:0]             o_err_pos;
  logic [3:0]                          o_err_num;
  logic [DEV_IDX_W-1:0]                o_err_dev;
  logic [MAX_MARKS-1:0]                o_mark_used;
  logic [NUM_CHECK_SYM-1:0][SYM_W-1:0] o_syndrome;
  logic [TAG_W-1:0]                    o_tag;
endinterface
