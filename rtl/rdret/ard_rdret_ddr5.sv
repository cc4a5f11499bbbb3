// ard_rdret_ddr5: capture and decode front end of the read return path at DDR5 (server-ddr5).
// Function: adapts the controller's column commands and read-queue lookup to
// ard_rdret_dec_ddr5 (d5_col_of of the command, the expected line in the fold layout of
// half 0 by d5_fold_addr) and its decoded lines back to the DDR4 front end's outputs: the
// line's class is the worse of its two codewords'; the received address, the syndromes, the
// located positions, their number, the device and the marks used are those of the worse
// codeword (half 0 when both are equal), the received address converted with d5_ctrl_addr.
// The port, reorder slot, RMW entry and command address-parity check of a read do not travel
// through the capture and the decoder: they wait in a table by read-queue entry, written with
// the RD and read by the decoded line's entry (a read-queue entry has at most one read between
// issue and hand-off: it stays issued until its line is handed off).
// Latency: that of ard_rdret_dec_ddr5: last data phase (in the burst's second cycle) in X, a
// clean line with nothing queued ahead at the output in X+1, a decoded line 6 to 8 cycles
// later; the table adds no cycle.
// Handshakes: as ard_rdret_dec: DFI read data never backpressured, decoded lines valid/ready
// (i_ready may depend on the outputs but not on o_valid).
module ard_rdret_ddr5
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_ecc_pkg::*;
  import ard_ddr5_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_DDR5_CTRL
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // (the capture reads trddata_en and tphy_rdlat of the DFI settings and ecc_en and
  // addr_fold_en of the ECC settings)
  input  dfi_cfg_t                            i_dfi,
  input  ecc_cfg_t                            i_ecc,
  // verilator lint_on UNUSEDSIGNAL
  // Diagnostic injection (the read capture's kind INJ_RD_ORDER)
  input  inject_cfg_t                         i_inject,
  input  logic                                i_subch,      // this subchannel's index
  // Devices marked failed, sampled by the decoder when a line enters it (both codewords)
  input  dev_mark_t                           i_dev_mark,
  // Issued column commands and the read-queue entry of a RD/RDA (looked up in its cycle)
  input  col_cmd_t                            i_col_cmd,
  input  rd_kind_e                            i_lookup_kind,
  input  logic [CFG.PORT_W-1:0]               i_lookup_port,
  input  logic [CFG.SLOT_W-1:0]               i_lookup_slot,
  input  logic [CFG.WQ_IDX_W-1:0]             i_lookup_wq_idx,
  input  logic [LINE_ADDR_PAR_W-1:0]          i_lookup_addr_par,
  // DFI read data of the subchannel (8 beats x 40 pins per cycle)
  input  logic [CFG.DFI_DATA_W-1:0]           i_dfi_rddata,
  input  logic [DFI_PHASES-1:0]               i_dfi_rddata_valid,
  // Decoded lines, in DRAM return order, with their tag
  output logic                                o_valid,
  input  logic                                i_ready,
  output logic [CFG.LINE_W-1:0]               o_data,
  output err_class_e                          o_class,      // the worse codeword's
  output line_addr_t                          o_addr_rx,    // of the worse codeword
  output logic [MAX_CODE_LEN-1:0]             o_err_pos,    // of the worse codeword
  output logic [3:0]                          o_err_num,
  output logic [DEV_IDX_W-1:0]                o_err_dev,
  output logic [MAX_MARKS-1:0]                o_mark_used,
  output logic [NUM_CHECK_SYM-1:0][SYM_W-1:0] o_syndrome,
  output logic [CFG.RQ_IDX_W-1:0]             o_qidx,
  output rd_kind_e                            o_kind,
  output logic [CFG.PORT_W-1:0]               o_port,
  output logic [CFG.SLOT_W-1:0]               o_slot,
  output logic [CFG.WQ_IDX_W-1:0]             o_wq_idx,
  output line_addr_t                          o_addr,       // expected line address
  output logic                                o_verr,       // missing dfi_rddata_valid
  output logic                                o_addr_err,   // command address parity (ecc_en)
  // Events
  output logic                                o_rd_valid_err,
  output logic [3:0]                          o_rd_beats    // data beats this cycle
);

  if (!cfg_ok(CFG) || (CFG.PROTO != PROTO_DDR5)) begin : g_cfg_check
    $error("ard_rdret_ddr5: unsupported configuration");
  end

  // ---------------------------------------------------------------------------------------------
  // Names
  // ---------------------------------------------------------------------------------------------
  localparam ddr5_cfg_t D5 = ddr5_cfg_of(CFG);
  localparam int unsigned RIW = CFG.RQ_IDX_W;
  localparam int unsigned H = DDR5_CW_HALVES;

  // What a read keeps in the table of its read-queue entry.
  typedef struct packed {
    logic [CFG.PORT_W-1:0]   port;
    logic [CFG.SLOT_W-1:0]   slot;
    logic [CFG.WQ_IDX_W-1:0] wq_idx;
    logic                    addr_err;  // command address parity differs from the entry's
  } rd_info_t;

  // ---------------------------------------------------------------------------------------------
  // Read table by read-queue entry (datapath: written with the RD, read by the decoded line)
  // ---------------------------------------------------------------------------------------------
  logic                     cmd_rd;
  logic [RIW-1:0]           cmd_idx;
  rd_info_t                 cmd_info;
  rd_info_t [CFG.RDQ_DEPTH-1:0] info_r;

  always_comb begin
    cmd_rd            = i_col_cmd.valid && is_rd_cmd(i_col_cmd.cmd);
    cmd_idx           = i_col_cmd.qidx[RIW-1:0];
    cmd_info.port     = i_lookup_port;
    cmd_info.slot     = i_lookup_slot;
    cmd_info.wq_idx   = i_lookup_wq_idx;
    cmd_info.addr_err = line_addr_par(i_col_cmd.addr) != i_lookup_addr_par;
  end

  always_ff @(posedge i_clk) begin
    if (cmd_rd) begin
      info_r[cmd_idx] <= cmd_info;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Capture, holding FIFO and the two codewords' decoders
  // ---------------------------------------------------------------------------------------------
  err_class_e                                     dec_class;
  logic                                           dec_worse;
  // verilator lint_off UNUSEDSIGNAL
  // (the line's class is the worse of the two; the half-1 address bit of a received address
  // is not part of a controller line address; the stage's credit return is the handshake)
  err_class_e [H-1:0]                             dec_cw_class;
  logic [H-1:0][LINE_ADDR_W-1:0]                  dec_addr_rx;
  logic [LINE_ADDR_W-1:0]                         dec_addr;
  logic                                           dec_credit;
  // verilator lint_on UNUSEDSIGNAL
  logic [H-1:0][MAX_CODE_LEN-1:0]                 dec_err_pos;
  logic [H-1:0][3:0]                              dec_err_num;
  logic [H-1:0][DEV_IDX_W-1:0]                    dec_err_dev;
  logic [H-1:0][MAX_MARKS-1:0]                    dec_mark_used;
  logic [H-1:0][NUM_CHECK_SYM-1:0][SYM_W-1:0]     dec_syndrome;
  logic [RIW-1:0]                                 dec_rq_idx;

  ard_rdret_dec_ddr5 #(
    .CFG(D5)
  ) u_dec5 (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_trddata_en      (i_dfi.trddata_en),
    .i_tphy_rdlat      (i_dfi.tphy_rdlat),
    .i_fold_en         (i_ecc.addr_fold_en),
    .i_ecc_en          (i_ecc.ecc_en),
    .i_inject          (i_inject),
    .i_subch           (i_subch),
    .i_dev_mark        (i_dev_mark),
    .i_col_cmd         (d5_col_of(i_col_cmd)),
    .i_col_rq_idx      (cmd_idx),
    .i_col_kind        (i_lookup_kind),
    .i_col_addr        (d5_fold_addr(i_col_cmd.addr, 1'b0)),
    .i_dfi_rddata      (i_dfi_rddata),
    .i_dfi_rddata_valid(i_dfi_rddata_valid),
    .o_valid           (o_valid),
    .i_ready           (i_ready),
    .o_data            (o_data),
    .o_class           (dec_class),
    .o_worse_half      (dec_worse),
    .o_cw_class        (dec_cw_class),
    .o_addr_rx         (dec_addr_rx),
    .o_err_pos         (dec_err_pos),
    .o_err_num         (dec_err_num),
    .o_err_dev         (dec_err_dev),
    .o_mark_used       (dec_mark_used),
    .o_syndrome        (dec_syndrome),
    .o_verr            (o_verr),
    .o_rq_idx          (dec_rq_idx),
    .o_kind            (o_kind),
    .o_addr            (dec_addr),
    .o_credit_return   (dec_credit),
    .o_rd_valid_err    (o_rd_valid_err),
    .o_rd_beats        (o_rd_beats)
  );

  // ---------------------------------------------------------------------------------------------
  // The line's report from the worse codeword; the tag from the table
  // ---------------------------------------------------------------------------------------------
  rd_info_t out_info;

  always_comb begin
    out_info    = info_r[dec_rq_idx];
    o_class     = dec_class;
    o_addr_rx   = d5_ctrl_addr(ddr5_line_addr_t'(dec_addr_rx[dec_worse]));
    o_err_pos   = dec_err_pos[dec_worse];
    o_err_num   = dec_err_num[dec_worse];
    o_err_dev   = dec_err_dev[dec_worse];
    o_mark_used = dec_mark_used[dec_worse];
    o_syndrome  = dec_syndrome[dec_worse];
    o_qidx      = dec_rq_idx;
    o_port      = out_info.port;
    o_slot      = out_info.slot;
    o_wq_idx    = out_info.wq_idx;
    o_addr      = d5_ctrl_addr(ddr5_line_addr_t'(dec_addr));
    o_addr_err  = i_ecc.ecc_en && out_info.addr_err;
  end

`ifndef SYNTHESIS
  // One read per read-queue entry between issue and hand-off: the table entry of a read is
  // never overwritten before its line leaves.
  logic [CFG.RDQ_DEPTH-1:0] busy_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      if (o_valid && i_ready) begin
        busy_r[dec_rq_idx] <= 1'b0;
      end
      if (cmd_rd) begin
        busy_r[cmd_idx] <= 1'b1;
      end
    end
  end
  a_one_read_per_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_rd |-> !busy_r[cmd_idx]);
  a_line_entry_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> busy_r[dec_rq_idx]);
  // The stage's credit return is the line handshake.
  a_credit_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_credit == (o_valid && i_ready));
  // The worse codeword carries the line's class.
  a_worse_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (dec_cw_class[dec_worse] == dec_class));
  // The expected line of a decoded read is a line address (half 0, bit 24 of the controller
  // address zero after conversion).
  a_expected_half0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !dec_addr[DDR5_CW_HALF_BIT]);
`endif

endmodule
