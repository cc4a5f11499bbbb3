// ard_rdret_dec_ddr5: read capture, holding FIFO and decoder of one DDR5 subchannel.
// Function: ard_rdret_cap_ddr5 captures each read's BL16 burst at the programmed read latency
// with both codewords' syndromes; the line (syndromes forced to zero with ecc_en low or a
// read-data valid fault, as in the DDR4 read return path: such a line passes the decoder as
// clean and its data are not used) goes through the in-order holding FIFO ard_rdret_hold into
// ard_ecc_dec_ddr5, which corrects and classifies both codewords (the line's class the worse).
// The outputs are the decoded lines in DRAM return order with their tag; the retry, reorder
// and RMW actions of the read return path act on them.
// Latency: last data phase in cycle X: a clean line with nothing queued ahead leaves in X+1;
// a line with nonzero syndromes 6 (erasures only) to 8 (slow path) cycles later. A capture order
// fault leaves as a missing valid (ard_rdret_cap_ddr5).
// Handshakes: DFI read data never backpressured; decoded lines valid/ready (i_ready may depend
// on the outputs, not on o_valid); o_credit_return pulses once per line taken. The scheduler
// issues a read only with one of RD_RET_CREDITS credits, which cover the tag FIFO, the capture
// stage, the holding FIFO and the decoder (asserted).
module ard_rdret_dec_ddr5
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_ecc_pkg::*;
  import ard_ddr5_pkg::*;
  import ard_ddr5_cmd_pkg::*;
#(
  parameter ddr5_cfg_t CFG = CFG_SERVER_DDR5
) (
  input  logic                                                   i_clk,
  input  logic                                                   i_rst_n,
  // Configuration (static during traffic)
  input  logic [TIM_W-1:0]                                       i_trddata_en,  // phases
  input  logic [TIM_W-1:0]                                       i_tphy_rdlat,  // phases
  input  logic                                                   i_fold_en,
  input  logic                                                   i_ecc_en,
  input  inject_cfg_t                                            i_inject,      // capture kind
  input  logic                                                   i_subch,       // injection
  // Devices marked failed, sampled by the decoder when a line enters it
  input  dev_mark_t                                              i_dev_mark,
  // Issued column commands of the subchannel and the tag of a RD/RDA
  input  d5_col_cmd_t                                            i_col_cmd,
  input  logic [CFG.RQ_IDX_W-1:0]                                i_col_rq_idx,
  input  rd_kind_e                                               i_col_kind,
  input  logic [LINE_ADDR_W-1:0]                                 i_col_addr,
  // DFI read data of the subchannel
  input  logic [CFG.DFI_DATA_W-1:0]                              i_dfi_rddata,
  input  logic [DFI_PHASES-1:0]                                  i_dfi_rddata_valid,
  // Decoded lines, in DRAM return order
  output logic                                                   o_valid,
  input  logic                                                   i_ready,
  output logic [CFG.LINE_W-1:0]                                  o_data,       // corrected
  output err_class_e                                             o_class,      // the worse
  output logic                                                   o_worse_half,
  output err_class_e [DDR5_CW_HALVES-1:0]                        o_cw_class,
  output logic [DDR5_CW_HALVES-1:0][LINE_ADDR_W-1:0]             o_addr_rx,
  output logic [DDR5_CW_HALVES-1:0][MAX_CODE_LEN-1:0]            o_err_pos,
  output logic [DDR5_CW_HALVES-1:0][3:0]                         o_err_num,
  output logic [DDR5_CW_HALVES-1:0][DEV_IDX_W-1:0]               o_err_dev,
  output logic [DDR5_CW_HALVES-1:0][MAX_MARKS-1:0]               o_mark_used,
  output logic [DDR5_CW_HALVES-1:0][NUM_CHECK_SYM-1:0][SYM_W-1:0] o_syndrome,
  output logic                                                   o_verr,       // valid fault
  output logic [CFG.RQ_IDX_W-1:0]                                o_rq_idx,
  output rd_kind_e                                               o_kind,
  output logic [LINE_ADDR_W-1:0]                                 o_addr,       // expected
  // Read-return credit to the scheduler
  output logic                                                   o_credit_return,
  // Events
  output logic                                                   o_rd_valid_err,
  output logic [3:0]                                             o_rd_beats
);

  if (!ddr5_cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_rdret_dec_ddr5: unsupported configuration");
  end

  localparam int unsigned LINE_W = CFG.LINE_W;
  localparam int unsigned RIW = CFG.RQ_IDX_W;

  // What the decoder carries with a line (its tag).
  typedef struct packed {
    logic [RIW-1:0]         rq_idx;
    rd_kind_e               kind;
    logic [LINE_ADDR_W-1:0] addr;
    logic                   verr;
  } dec_tag_t;

  // A captured line on its way through the holding FIFO.
  typedef struct packed {
    dec_tag_t                                                   tag;
    logic [DDR5_CW_HALVES-1:0][NUM_CHECK_SYM-1:0][SYM_W-1:0]    syndrome;
    logic [LINE_W-1:0]                                          data;
  } line_t;

  // ---------------------------------------------------------------------------------------------
  // Capture
  // ---------------------------------------------------------------------------------------------
  logic                                                    cap_valid;
  logic [LINE_W-1:0]                                       cap_data;
  logic [DDR5_CW_HALVES-1:0][NUM_CHECK_SYM-1:0][SYM_W-1:0] cap_syndrome;
  // verilator lint_off UNUSEDSIGNAL
  // (the decoder tests the syndromes itself)
  logic [DDR5_CW_HALVES-1:0]                               cap_nonzero;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                    cap_verr;
  logic [RIW-1:0]                                          cap_rq_idx;
  rd_kind_e                                                cap_kind;
  logic [LINE_ADDR_W-1:0]                                  cap_addr;

  ard_rdret_cap_ddr5 #(
    .CFG(CFG)
  ) u_cap (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_trddata_en      (i_trddata_en),
    .i_tphy_rdlat      (i_tphy_rdlat),
    .i_fold_en         (i_fold_en),
    .i_subch           (i_subch),
    .i_inject          (i_inject),
    .i_col_cmd         (i_col_cmd),
    .i_col_rq_idx      (i_col_rq_idx),
    .i_col_kind        (i_col_kind),
    .i_col_addr        (i_col_addr),
    .i_dfi_rddata      (i_dfi_rddata),
    .i_dfi_rddata_valid(i_dfi_rddata_valid),
    .o_valid           (cap_valid),
    .o_data            (cap_data),
    .o_syndrome        (cap_syndrome),
    .o_nonzero         (cap_nonzero),
    .o_verr            (cap_verr),
    .o_rq_idx          (cap_rq_idx),
    .o_kind            (cap_kind),
    .o_addr            (cap_addr),
    .o_rd_valid_err    (o_rd_valid_err),
    .o_rd_beats        (o_rd_beats)
  );

  // ---------------------------------------------------------------------------------------------
  // Holding FIFO and decoder
  // ---------------------------------------------------------------------------------------------
  line_t cap_line;
  line_t hold_line;
  logic  hold_valid;
  logic  hold_ready;

  always_comb begin
    cap_line.tag.rq_idx = cap_rq_idx;
    cap_line.tag.kind   = cap_kind;
    cap_line.tag.addr   = cap_addr;
    cap_line.tag.verr   = cap_verr;
    cap_line.syndrome   = (i_ecc_en && !cap_verr) ? cap_syndrome : '0;
    cap_line.data       = cap_data;
  end

  ard_rdret_hold #(
    .WIDTH($bits(line_t)),
    .DEPTH(RD_RET_CREDITS)
  ) u_hold (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(cap_valid),
    .i_data (cap_line),
    .o_valid(hold_valid),
    .i_ready(hold_ready),
    .o_data (hold_line)
  );

  dec_tag_t out_tag;

  ard_ecc_dec_ddr5 #(
    .CFG  (CFG),
    .TAG_W($bits(dec_tag_t))
  ) u_dec (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_valid     (hold_valid),
    .o_ready     (hold_ready),
    .i_data      (hold_line.data),
    .i_syndrome  (hold_line.syndrome),
    .i_addr      (hold_line.tag.addr),
    .i_mark      (i_dev_mark),
    .i_tag       (hold_line.tag),
    .o_valid     (o_valid),
    .i_ready     (i_ready),
    .o_data      (o_data),
    .o_class     (o_class),
    .o_worse_half(o_worse_half),
    .o_cw_class  (o_cw_class),
    .o_addr_rx   (o_addr_rx),
    .o_err_pos   (o_err_pos),
    .o_err_num   (o_err_num),
    .o_err_dev   (o_err_dev),
    .o_mark_used (o_mark_used),
    .o_syndrome  (o_syndrome),
    .o_tag       (out_tag)
  );

  always_comb begin
    o_verr          = out_tag.verr;
    o_rq_idx        = out_tag.rq_idx;
    o_kind          = out_tag.kind;
    o_addr          = out_tag.addr;
    o_credit_return = o_valid && i_ready;
  end

`ifndef SYNTHESIS
  // Reads between issue and hand-off (tag FIFO, capture, holding FIFO, decoder) never exceed
  // the scheduler's read-return credits, so the holding FIFO cannot overflow however long the
  // decoder or the consumer holds lines.
  logic cmd_rd;
  int unsigned in_flight_r;
  always_comb begin
    cmd_rd = i_col_cmd.valid && ((i_col_cmd.cmd == D5_RD) || (i_col_cmd.cmd == D5_RDA));
  end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= 0;
    end else begin
      in_flight_r <= in_flight_r + (cmd_rd ? 1 : 0) - (o_credit_return ? 1 : 0);
    end
  end
  a_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight_r <= RD_RET_CREDITS);
  a_credit_under :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_credit_return |-> (in_flight_r > 0));
  // A decoded line never carries the pending class.
  a_no_pend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (o_class != ERR_PEND));
  // A line with a valid fault leaves as clean (its syndromes were forced to zero).
  a_verr_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && o_verr) |-> (o_class == ERR_NONE));
`endif

endmodule
