// ard_ecc_dec: correcting decoder of the read return path (port list; decoding not yet built).
// Function: takes lines after the syndrome stage in DRAM return order and returns them, in the
// same order, with their error class. In this version every line is returned as received; a
// line with nonzero syndromes is classified ERR_UE.
// Latency: 0 cycles (combinational).
// Handshakes: valid/ready on both sides; o_ready = i_ready.
module ard_ecc_dec
  import ard_pkg::*;
#(
  parameter cfg_t        CFG   = CFG_SERVER_RDIMM,
  parameter int unsigned TAG_W = 8                 // opaque per-line tag, returned with the line
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  // Lines after the syndrome stage, in DRAM return order
  input  logic                                i_valid,
  output logic                                o_ready,      // low while the slow path is busy
  input  logic [CFG.LINE_W-1:0]               i_data,       // received data, line layout
  input  logic [NUM_CHECK_SYM-1:0][SYM_W-1:0] i_syndrome,   // [j-1] = S_j, address folded
  input  line_addr_t                          i_addr,       // expected line address
  input  dev_mark_t                           i_mark,       // sampled when the line is accepted
  input  logic [TAG_W-1:0]                    i_tag,
  // Decoded lines, in the order they were accepted
  output logic                                o_valid,
  input  logic                                i_ready,      // may depend on o_class / o_tag
  output logic [CFG.LINE_W-1:0]               o_data,       // corrected (CLEAN/CE); else received
  output err_class_e                          o_class,
  output line_addr_t                          o_addr_rx,    // reconstructed received address
  output logic [MAX_CODE_LEN-1:0]             o_err_pos,    // bit p: position p corrected/located
  output logic [3:0]                          o_err_num,    // set bits of o_err_pos
  output logic [DEV_IDX_W-1:0]                o_err_dev,    // device of the located errors (CE)
  output logic [MAX_MARKS-1:0]                o_mark_used,  // marks applied as erasures
  output logic [NUM_CHECK_SYM-1:0][SYM_W-1:0] o_syndrome,   // i_syndrome of this line
  output logic [TAG_W-1:0]                    o_tag
);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_ecc_dec: unsupported configuration");
  end

  // verilator lint_off UNUSEDSIGNAL
  // (port list only: clock, reset and marks are used by the decoding stages)
  logic unused;
  assign unused = i_clk ^ i_rst_n ^ (^i_mark);
  // verilator lint_on UNUSEDSIGNAL

  assign o_ready     = i_ready;
  assign o_valid     = i_valid;
  assign o_data      = i_data;
  assign o_class     = (i_syndrome == '0) ? ERR_NONE : ERR_UE;
  assign o_addr_rx   = i_addr;
  assign o_err_pos   = '0;
  assign o_err_num   = '0;
  assign o_err_dev   = '0;
  assign o_mark_used = '0;
  assign o_syndrome  = i_syndrome;
  assign o_tag       = i_tag;

endmodule
