// ard_ecc_dec_ddr5: correcting decoder of a DDR5 line, both codewords in parallel.
// Function: a line of one subchannel (64 bytes, half 0 = beats 0-7 in bits 255:0, half 1 =
// beats 8-15 in bits 511:256) with the syndromes of its two codewords enters two ard_ecc_dec
// of the 32-data-pin x4 shape, one per codeword, together; codeword h is decoded against the
// folded address of half h (the expected line address with h in bit 31). The two decoders
// accept and deliver the same lines in the same order, so the line leaves when both of its
// codewords are done; its class is the worse of the two (ard_ecc_pkg::err_class_rank:
// CLEAN < CE < POISON < ADDR < UE), and the report fields are given per codeword.
// The marks (x4 devices of the subchannel) are sampled once per line, for both codewords.
// Latency and throughput: those of ard_ecc_dec, per line: a clean line adds no cycle (bypass
// in both decoders); erasures only 6 cycles; slow path 7 (one mark) or 8 cycles, a new line
// every 2 or 4 cycles; a line whose two codewords take different paths leaves with the slower.
// Handshakes: valid/ready on both sides. o_ready depends on registered state only; o_valid
// does not depend on i_ready; i_ready may depend on the outputs.
module ard_ecc_dec_ddr5
  import ard_pkg::*;
  import ard_ecc_pkg::*;
  import ard_ddr5_pkg::*;
#(
  parameter ddr5_cfg_t   CFG   = CFG_SERVER_DDR5,
  parameter int unsigned TAG_W = 8                 // opaque per-line tag, returned with the line
) (
  input  logic                                                   i_clk,
  input  logic                                                   i_rst_n,
  // Lines after the syndrome stage, in DRAM return order
  input  logic                                                   i_valid,
  output logic                                                   o_ready,
  input  logic [CFG.LINE_W-1:0]                                  i_data,       // received line
  input  logic [DDR5_CW_HALVES-1:0][NUM_CHECK_SYM-1:0][SYM_W-1:0] i_syndrome,  // [h][j-1] = S_j
  input  logic [LINE_ADDR_W-1:0]                                 i_addr,       // expected line
  input  dev_mark_t                                              i_mark,       // per line
  input  logic [TAG_W-1:0]                                       i_tag,
  // Decoded lines, in the order they were accepted
  output logic                                                   o_valid,
  input  logic                                                   i_ready,
  output logic [CFG.LINE_W-1:0]                                  o_data,       // corrected (CE)
  output err_class_e                                             o_class,      // the worse
  output logic                                                   o_worse_half, // its codeword
  output err_class_e [DDR5_CW_HALVES-1:0]                        o_cw_class,
  output logic [DDR5_CW_HALVES-1:0][LINE_ADDR_W-1:0]             o_addr_rx,    // folded, rx
  output logic [DDR5_CW_HALVES-1:0][MAX_CODE_LEN-1:0]            o_err_pos,
  output logic [DDR5_CW_HALVES-1:0][3:0]                         o_err_num,
  output logic [DDR5_CW_HALVES-1:0][DEV_IDX_W-1:0]               o_err_dev,
  output logic [DDR5_CW_HALVES-1:0][MAX_MARKS-1:0]               o_mark_used,
  output logic [DDR5_CW_HALVES-1:0][NUM_CHECK_SYM-1:0][SYM_W-1:0] o_syndrome,
  output logic [TAG_W-1:0]                                       o_tag
);

  if (!ddr5_cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_ecc_dec_ddr5: unsupported configuration");
  end
  if (CFG.CW_PER_BURST != DDR5_CW_HALVES) begin : g_cw_check
    $error("ard_ecc_dec_ddr5: a line must hold exactly two codewords");
  end
  if (TAG_W < 1) begin : g_tag_check
    $error("ard_ecc_dec_ddr5: TAG_W must be at least 1");
  end

  localparam cfg_t CW_CFG = ddr5_cw_cfg(CFG);
  localparam int unsigned CW_W = CFG.CW_DATA_W;
  localparam int unsigned H = DDR5_CW_HALVES;

  // Codeword 0 carries the line's tag; both carry a sequence bit that toggles per line, which
  // pairs their outputs (asserted).
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             seq;
  } tag0_t;

  logic [H-1:0]               cw_ready;
  logic [H-1:0]               cw_in_valid;
  logic [H-1:0]               cw_valid;
  logic [H-1:0]               cw_out_ready;
  logic [H-1:0]               cw_seq;
  tag0_t                      tag0_in;
  tag0_t                      tag0_out;
  logic                       seq_r;
  logic                       accept;
  logic [H-1:0][CW_W-1:0]     cw_data;
  err_class_e [H-1:0]         cw_class;
  line_addr_t [H-1:0]         cw_addr_rx;

  // Both decoders take a line only together (o_ready of each depends on registered state).
  always_comb begin
    o_ready = &cw_ready;
    accept  = i_valid && o_ready;
    for (int h = 0; h < int'(H); h++) begin
      cw_in_valid[h]  = accept;
      cw_out_ready[h] = i_ready && (&cw_valid);
    end
    tag0_in.tag = i_tag;
    tag0_in.seq = seq_r;
  end

  // Control state: the sequence bit of the next accepted line.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= 1'b0;
    end else if (accept) begin
      seq_r <= !seq_r;
    end
  end

  for (genvar h = 0; h < H; h++) begin : g_cw
    localparam logic HALF = 1'(h);
    line_addr_t cw_exp_addr;

    always_comb begin
      cw_exp_addr = ddr5_fold_addr(i_addr, HALF, 1'b0);
    end

    if (h == 0) begin : g_tag
      ard_ecc_dec #(
        .CFG  (CW_CFG),
        .TAG_W($bits(tag0_t))
      ) u_dec (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_valid    (cw_in_valid[h]),
        .o_ready    (cw_ready[h]),
        .i_data     (i_data[h*CW_W+:CW_W]),
        .i_syndrome (i_syndrome[h]),
        .i_addr     (cw_exp_addr),
        .i_mark     (i_mark),
        .i_tag      (tag0_in),
        .o_valid    (cw_valid[h]),
        .i_ready    (cw_out_ready[h]),
        .o_data     (cw_data[h]),
        .o_class    (cw_class[h]),
        .o_addr_rx  (cw_addr_rx[h]),
        .o_err_pos  (o_err_pos[h]),
        .o_err_num  (o_err_num[h]),
        .o_err_dev  (o_err_dev[h]),
        .o_mark_used(o_mark_used[h]),
        .o_syndrome (o_syndrome[h]),
        .o_tag      (tag0_out)
      );
      assign cw_seq[h] = tag0_out.seq;
    end else begin : g_seq
      logic seq_out;
      ard_ecc_dec #(
        .CFG  (CW_CFG),
        .TAG_W(1)
      ) u_dec (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_valid    (cw_in_valid[h]),
        .o_ready    (cw_ready[h]),
        .i_data     (i_data[h*CW_W+:CW_W]),
        .i_syndrome (i_syndrome[h]),
        .i_addr     (cw_exp_addr),
        .i_mark     (i_mark),
        .i_tag      (seq_r),
        .o_valid    (cw_valid[h]),
        .i_ready    (cw_out_ready[h]),
        .o_data     (cw_data[h]),
        .o_class    (cw_class[h]),
        .o_addr_rx  (cw_addr_rx[h]),
        .o_err_pos  (o_err_pos[h]),
        .o_err_num  (o_err_num[h]),
        .o_err_dev  (o_err_dev[h]),
        .o_mark_used(o_mark_used[h]),
        .o_syndrome (o_syndrome[h]),
        .o_tag      (seq_out)
      );
      assign cw_seq[h] = seq_out;
    end
  end

  // The line: both codewords, the worse class.
  always_comb begin
    o_valid      = &cw_valid;
    o_tag        = tag0_out.tag;
    o_worse_half = err_class_worse(cw_class[0], cw_class[1]);
    o_class      = o_worse_half ? cw_class[1] : cw_class[0];
    for (int h = 0; h < int'(H); h++) begin
      o_data[h*CW_W+:CW_W] = cw_data[h];
      o_cw_class[h]        = cw_class[h];
      o_addr_rx[h]         = cw_addr_rx[h];
    end
  end

`ifndef SYNTHESIS
  // The two decoders hold the same lines in the same order (their line FIFOs push and pop
  // together): when both offer a codeword, it is of the same line.
  a_out_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (&cw_valid) |-> (cw_seq[0] == cw_seq[1]));
  // Output stable while not taken.
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !i_ready) |=> (o_valid && $stable(
      o_data
  ) && $stable(
      o_tag
  ) && $stable(
      o_class
  )));
`endif

endmodule
