// ard_ecc_dec_ddr5: correcting decoder of a DDR5 line, one decoder taking the codewords in turn.
// Function: a line of one subchannel (64 bytes, half 0 = beats 0-7 in bits 255:0, half 1 =
// beats 8-15 in bits 511:256) with the syndromes of its two codewords is accepted whole; one
// ard_ecc_dec of the 32-data-pin x4 shape decodes codeword 0 in the acceptance cycle and
// codeword 1 (held in a register) in the next cycle that the decoder takes it, each against the
// folded address of its half (the expected line address with h in bit 31) and with the marks
// sampled once per line at acceptance. Codeword 0's result waits in a pairing register; the line
// leaves with codeword 1's result, in acceptance order; its class is the worse of the two
// (ard_ecc_pkg::err_class_rank: CLEAN < CE < POISON < ADDR < UE); report fields per codeword.
// A clean line (both syndromes zero) that finds the unit empty bypasses the decoder.
// Latency added to a line (cycles, no older line): clean 0; erasures only 7 (6 when only
// codeword 0 has errors... then codeword 1 leaves the line FIFO one cycle later: 7); slow path
// in one codeword 9 (8 with one mark), in both 12 (9 with one mark). Throughput: one codeword per
// cycle on the clean and erasure paths (one line per two cycles, the subchannel's burst rate);
// slow path one codeword per 4 (no mark) or 2 (one mark) cycles.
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

  // ---------------------------------------------------------------------------------------------
  // Names
  // ---------------------------------------------------------------------------------------------
  localparam cfg_t CW_CFG = ddr5_cw_cfg(CFG);
  localparam int unsigned CW_W = CFG.CW_DATA_W;
  localparam int unsigned H = DDR5_CW_HALVES;
  localparam int unsigned DEC_CW_MAX = 8;  // codewords inside ard_ecc_dec (its line FIFO depth)
  localparam int unsigned CNT_W = $clog2(DEC_CW_MAX + 1);

  // What the decoder carries with each codeword: the line's tag, the half index and a sequence
  // bit that toggles per line, which pairs the two results of a line (asserted).
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             half;
    logic             seq;
  } cw_tag_t;

  // Codeword 1 of an accepted line, waiting for the decoder.
  typedef struct packed {
    logic [CW_W-1:0]                     data;
    logic [NUM_CHECK_SYM-1:0][SYM_W-1:0] syn;
    logic [LINE_ADDR_W-1:0]              addr;   // expected line address (bit 31 ignored)
    dev_mark_t                           mark;   // the line's marks, sampled at acceptance
    logic [TAG_W-1:0]                    tag;
    logic                                seq;
  } h1_t;

  // Decode result of codeword 0, waiting for codeword 1's.
  typedef struct packed {
    logic [CW_W-1:0]                     data;
    err_class_e                          cls;
    logic [LINE_ADDR_W-1:0]              addr_rx;
    logic [MAX_CODE_LEN-1:0]             err_pos;
    logic [3:0]                          err_num;
    logic [DEV_IDX_W-1:0]                err_dev;
    logic [MAX_MARKS-1:0]                mark_used;
    logic [NUM_CHECK_SYM-1:0][SYM_W-1:0] syn;
    logic                                seq;
  } cw0_res_t;

  // ---------------------------------------------------------------------------------------------
  // Acceptance: a whole line per handshake; codeword 0 into the decoder (or, for a clean line
  // that bypasses but is not taken, into the pairing register), codeword 1 into its register
  // ---------------------------------------------------------------------------------------------
  logic                   h1_pend_r;   // codeword 1 of the last accepted line waits
  h1_t                    h1_r;
  logic                   cw0_valid_r; // the pairing register holds a codeword 0 result
  cw0_res_t               cw0_r;
  logic [CNT_W-1:0]       dec_cnt_r;   // codewords inside the decoder
  logic                   seq_r;
  logic                   dec_ready;
  logic                   unit_empty;
  logic                   line_clean;
  logic                   bypass;      // the line is offered at the output as it arrives
  logic                   accept;
  logic                   take_bypass; // the bypassed line is taken in its arrival cycle
  logic                   h1_load;
  logic                   cw0_from_in; // a bypassed line not taken: codeword 0 to the register

  always_comb begin
    unit_empty  = !h1_pend_r && !cw0_valid_r && (dec_cnt_r == '0);
    line_clean  = i_syndrome == '0;
    bypass      = i_valid && line_clean && unit_empty;
    o_ready     = !h1_pend_r && dec_ready;
    accept      = i_valid && o_ready;
    take_bypass = bypass && i_ready;
    h1_load     = accept && !take_bypass;
    cw0_from_in = accept && bypass && !i_ready;
  end

  // ---------------------------------------------------------------------------------------------
  // Decoder input: codeword 1 of the held line first, else codeword 0 of an accepted line
  // ---------------------------------------------------------------------------------------------
  logic                                dec_in_valid;
  logic [CW_W-1:0]                     dec_in_data;
  logic [NUM_CHECK_SYM-1:0][SYM_W-1:0] dec_in_syn;
  line_addr_t                          dec_in_addr;
  dev_mark_t                           dec_in_mark;
  cw_tag_t                             dec_in_tag;
  logic                                dec_in_fire;

  always_comb begin
    dec_in_valid = h1_pend_r || (accept && !bypass);
    if (h1_pend_r) begin
      dec_in_data     = h1_r.data;
      dec_in_syn      = h1_r.syn;
      dec_in_addr     = line_addr_t'(ddr5_fold_addr(h1_r.addr, 1'b1, 1'b0));
      dec_in_mark     = h1_r.mark;
      dec_in_tag.tag  = h1_r.tag;
      dec_in_tag.half = 1'b1;
      dec_in_tag.seq  = h1_r.seq;
    end else begin
      dec_in_data     = i_data[0+:CW_W];
      dec_in_syn      = i_syndrome[0];
      dec_in_addr     = line_addr_t'(ddr5_fold_addr(i_addr, 1'b0, 1'b0));
      dec_in_mark     = i_mark;
      dec_in_tag.tag  = i_tag;
      dec_in_tag.half = 1'b0;
      dec_in_tag.seq  = seq_r;
    end
    dec_in_fire = dec_in_valid && dec_ready;
  end

  // ---------------------------------------------------------------------------------------------
  // The decoder
  // ---------------------------------------------------------------------------------------------
  logic                                dec_valid;
  logic                                dec_out_ready;
  logic [CW_W-1:0]                     dec_data;
  err_class_e                          dec_class;
  line_addr_t                          dec_addr_rx;
  logic [MAX_CODE_LEN-1:0]             dec_err_pos;
  logic [3:0]                          dec_err_num;
  logic [DEV_IDX_W-1:0]                dec_err_dev;
  logic [MAX_MARKS-1:0]                dec_mark_used;
  logic [NUM_CHECK_SYM-1:0][SYM_W-1:0] dec_syn;
  cw_tag_t                             dec_tag;

  ard_ecc_dec #(
    .CFG  (CW_CFG),
    .TAG_W($bits(cw_tag_t))
  ) u_dec (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_valid    (dec_in_valid),
    .o_ready    (dec_ready),
    .i_data     (dec_in_data),
    .i_syndrome (dec_in_syn),
    .i_addr     (dec_in_addr),
    .i_mark     (dec_in_mark),
    .i_tag      (dec_in_tag),
    .o_valid    (dec_valid),
    .i_ready    (dec_out_ready),
    .o_data     (dec_data),
    .o_class    (dec_class),
    .o_addr_rx  (dec_addr_rx),
    .o_err_pos  (dec_err_pos),
    .o_err_num  (dec_err_num),
    .o_err_dev  (dec_err_dev),
    .o_mark_used(dec_mark_used),
    .o_syndrome (dec_syn),
    .o_tag      (dec_tag)
  );

  // ---------------------------------------------------------------------------------------------
  // Pairing: codeword 0's result into the register, codeword 1's leaves with it
  // ---------------------------------------------------------------------------------------------
  logic     dec_out_h0;
  logic     dec_out_h1;
  logic     cw0_from_dec;
  logic     line_out;     // a decoded line leaves (codeword 1's result taken)
  logic     dec_out_fire;
  cw0_res_t cw0_nxt;

  always_comb begin
    dec_out_h0    = dec_valid && !dec_tag.half;
    dec_out_h1    = dec_valid && dec_tag.half;
    dec_out_ready = dec_out_h0 ? !cw0_valid_r : (cw0_valid_r && i_ready);
    cw0_from_dec  = dec_out_h0 && !cw0_valid_r;
    line_out      = dec_out_h1 && cw0_valid_r && i_ready;
    dec_out_fire  = dec_valid && dec_out_ready;
  end

  always_comb begin
    if (cw0_from_in) begin
      cw0_nxt.data      = i_data[0+:CW_W];
      cw0_nxt.cls       = ERR_NONE;
      cw0_nxt.addr_rx   = ddr5_fold_addr(i_addr, 1'b0, 1'b0);
      cw0_nxt.err_pos   = '0;
      cw0_nxt.err_num   = '0;
      cw0_nxt.err_dev   = '0;
      cw0_nxt.mark_used = '0;
      cw0_nxt.syn       = i_syndrome[0];
      cw0_nxt.seq       = seq_r;
    end else begin
      cw0_nxt.data      = dec_data;
      cw0_nxt.cls       = dec_class;
      cw0_nxt.addr_rx   = dec_addr_rx;
      cw0_nxt.err_pos   = dec_err_pos;
      cw0_nxt.err_num   = dec_err_num;
      cw0_nxt.err_dev   = dec_err_dev;
      cw0_nxt.mark_used = dec_mark_used;
      cw0_nxt.syn       = dec_syn;
      cw0_nxt.seq       = dec_tag.seq;
    end
  end

  // Datapath registers: enable, no reset.
  always_ff @(posedge i_clk) begin
    if (h1_load) begin
      h1_r.data <= i_data[CW_W+:CW_W];
      h1_r.syn  <= i_syndrome[1];
      h1_r.addr <= i_addr;
      h1_r.mark <= i_mark;
      h1_r.tag  <= i_tag;
      h1_r.seq  <= seq_r;
    end
    if (cw0_from_in || cw0_from_dec) begin
      cw0_r <= cw0_nxt;
    end
  end

  // Control state.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h1_pend_r   <= 1'b0;
      cw0_valid_r <= 1'b0;
      dec_cnt_r   <= '0;
      seq_r       <= 1'b0;
    end else begin
      h1_pend_r   <= h1_load || (h1_pend_r && !dec_in_fire);
      cw0_valid_r <= cw0_from_in || cw0_from_dec || (cw0_valid_r && !line_out);
      dec_cnt_r   <= dec_cnt_r + CNT_W'(dec_in_fire) - CNT_W'(dec_out_fire);
      if (accept) begin
        seq_r <= !seq_r;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Output: the arriving line while the unit is empty (bypass), else the pairing register and
  // the decoder's codeword 1. The select is registered state (unit_empty).
  // ---------------------------------------------------------------------------------------------
  err_class_e [H-1:0] out_cls;

  always_comb begin
    if (unit_empty) begin
      o_valid        = bypass;
      o_data         = i_data;
      out_cls[0]     = ERR_NONE;
      out_cls[1]     = ERR_NONE;
      o_addr_rx[0]   = ddr5_fold_addr(i_addr, 1'b0, 1'b0);
      o_addr_rx[1]   = ddr5_fold_addr(i_addr, 1'b1, 1'b0);
      o_err_pos      = '0;
      o_err_num      = '0;
      o_err_dev      = '0;
      o_mark_used    = '0;
      o_syndrome     = i_syndrome;
      o_tag          = i_tag;
    end else begin
      o_valid        = dec_out_h1 && cw0_valid_r;
      o_data         = {dec_data, cw0_r.data};
      out_cls[0]     = cw0_r.cls;
      out_cls[1]     = dec_class;
      o_addr_rx[0]   = cw0_r.addr_rx;
      o_addr_rx[1]   = dec_addr_rx;
      o_err_pos[0]   = cw0_r.err_pos;
      o_err_pos[1]   = dec_err_pos;
      o_err_num[0]   = cw0_r.err_num;
      o_err_num[1]   = dec_err_num;
      o_err_dev[0]   = cw0_r.err_dev;
      o_err_dev[1]   = dec_err_dev;
      o_mark_used[0] = cw0_r.mark_used;
      o_mark_used[1] = dec_mark_used;
      o_syndrome[0]  = cw0_r.syn;
      o_syndrome[1]  = dec_syn;
      o_tag          = dec_tag.tag;
    end
    o_cw_class   = out_cls;
    o_worse_half = err_class_worse(out_cls[0], out_cls[1]);
    o_class      = o_worse_half ? out_cls[1] : out_cls[0];
  end

`ifndef SYNTHESIS
  // The decoder returns the codewords in the order it took them: a codeword 0 result only into
  // an empty pairing register, a codeword 1 result only onto the codeword 0 of its own line.
  a_dec_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dec_valid |-> (dec_tag.half == cw0_valid_r));
  a_out_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dec_out_h1 |-> (cw0_r.seq == dec_tag.seq));
  // Codeword 1 enters the decoder right behind its codeword 0 (no other line in between).
  a_h1_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (h1_pend_r && dec_in_fire) |-> (h1_r.seq != seq_r));
  // The decoder never holds more codewords than its line FIFO.
  a_dec_cnt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(dec_cnt_r) <= DEC_CW_MAX);
  a_dec_cnt_under :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_out_fire |-> (dec_cnt_r != '0)
                   || dec_in_fire);
  // A bypassed line finds the decoder empty and ready (o_ready high).
  a_bypass_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bypass |-> (o_ready && !dec_valid));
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
