// ard_rdret: read return path.
// Function: the capture and decode front end of the protocol: at DDR4 ard_rdret_dec (tag FIFO,
// capture of the 8 beats of each read at the programmed read latency, checked against
// dfi_rddata_valid, syndromes in the capture stage, holding FIFO, ard_ecc_dec); at DDR5
// ard_rdret_dec_ddr5 (the BL16 burst over two cycles, two codewords, the line's class the
// worse of the two) with the port, slot, RMW entry and address-parity check of each read in a
// table by read-queue entry. Output actions: clean and corrected lines to their reorder slot,
// the RMW merge or the scrub unit; ADDR and UE lines and lines with a missing valid retried up
// to retry_max times (separate counts), then SLVERR or RMW UE; POISON at once SLVERR or RMW
// UE; forwarded lines from the write buffer to the reorder slot.
// Latency: last data phase in cycle X (at DDR5 the burst's second cycle): the reorder-buffer
// write (o_rob_wr_*) in X+1 for a clean line with nothing queued ahead; a decoded line 6
// (erasures only) to 8 (slow path) cycles later.
// Handshakes: DFI read data is never backpressured (the scheduler's RD_RET_CREDITS cover the
// tag FIFO, the capture stage, the holding FIFO and the decoder; asserted); reorder-buffer fill
// always accepted; forwarded lines and RMW lines valid/ready; scrub lines never held; one
// credit return and one decoder report per line handed off.
module ard_rdret
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_ddr5_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                                      i_clk,
  input  logic                                      i_rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // (the read path reads trddata_en and tphy_rdlat of the DFI settings and ecc_en,
  // addr_fold_en and retry_max of the ECC settings)
  input  dfi_cfg_t                                  i_dfi,
  input  ecc_cfg_t                                  i_ecc,
  // (DDR5 only: the read capture's diagnostic injection, kind INJ_RD_ORDER, and the subchannel
  // index of this channel, a constant)
  input  inject_cfg_t                               i_inject,
  input  logic                                      i_subch,
  // verilator lint_on UNUSEDSIGNAL
  // Devices marked failed (error log), sampled by the decoder when a line enters it
  input  dev_mark_t                                 i_dev_mark,
  // Issued column commands (the scheduler's registered output)
  input  col_cmd_t                                  i_col_cmd,
  // Read-queue entry lookup
  output logic [CFG.RQ_IDX_W-1:0]                   o_lookup_idx,
  input  rd_kind_e                                  i_lookup_kind,
  input  logic [CFG.PORT_W-1:0]                     i_lookup_port,
  input  logic [CFG.SLOT_W-1:0]                     i_lookup_slot,
  input  logic [CFG.WQ_IDX_W-1:0]                   i_lookup_wq_idx,
  input  logic [LINE_ADDR_PAR_W-1:0]                i_lookup_addr_par,
  // DFI read data
  input  logic [CFG.DFI_DATA_W-1:0]                 i_dfi_rddata,
  input  logic [DFI_PHASES-1:0]                     i_dfi_rddata_valid,
  // Forwarded lines from ard_wrpath
  input  logic                                      i_fwd_valid,
  output logic                                      o_fwd_ready,
  input  logic [CFG.PORT_W-1:0]                     i_fwd_port,
  input  logic [CFG.SLOT_W-1:0]                     i_fwd_slot,
  input  logic [CFG.LINE_W-1:0]                     i_fwd_data,
  input  logic                                      i_fwd_err,
  // Reorder-buffer fill (one line per cycle, to one port)
  output logic [CFG.NUM_PORTS-1:0]                  o_rob_wr_valid,
  output logic [CFG.SLOT_W-1:0]                     o_rob_wr_slot,
  output logic [CFG.LINE_W-1:0]                     o_rob_wr_data,
  output logic                                      o_rob_wr_err,
  // RMW old lines to ard_wrpath
  output logic                                      o_rmw_valid,
  input  logic                                      i_rmw_ready,
  output logic [CFG.WQ_IDX_W-1:0]                   o_rmw_idx,
  output logic [CFG.LINE_W-1:0]                     o_rmw_data,
  output logic                                      o_rmw_ue,
  // Read-queue updates
  output logic                                      o_rq_retire_valid,
  output logic [CFG.RQ_IDX_W-1:0]                   o_rq_retire_idx,
  output logic                                      o_rq_retry_valid,
  output logic [CFG.RQ_IDX_W-1:0]                   o_rq_retry_idx,
  // Read-return credit to the scheduler
  output logic                                      o_rd_credit_return,
  // Events
  output logic                                      o_ecc_ce,
  output logic                                      o_ecc_ue,
  output logic                                      o_ecc_addr,
  output logic                                      o_rd_valid_err,
  output logic [3:0]                                o_rd_beats,       // data beats this cycle
  // Decoder report and line, one per line handed off (error log, scrub unit, fault collector)
  output dec_report_t                               o_dec_report,
  output logic [CFG.LINE_W-1:0]                     o_dec_data        // corrected line
);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_rdret: unsupported configuration");
  end

  // ---------------------------------------------------------------------------------------------
  // Names
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned LINE_W = CFG.LINE_W;
  localparam int unsigned RIW = CFG.RQ_IDX_W;
  localparam int unsigned CNT_W = RETRY_W;  // retry count (retry_max is 4 bits)

  // A decoded line's tag, as the output actions use it.
  typedef struct packed {
    logic [RIW-1:0]          qidx;
    rd_kind_e                kind;
    logic [CFG.PORT_W-1:0]   port;
    logic [CFG.SLOT_W-1:0]   slot;
    logic [CFG.WQ_IDX_W-1:0] wq_idx;
    line_addr_t              addr;      // expected controller line address
    logic                    verr;      // missing dfi_rddata_valid on its phases
    logic                    addr_err;  // command address parity differs (ecc_en)
  } out_tag_t;

  logic                                out_valid;
  logic                                out_ready;
  logic [LINE_W-1:0]                   out_data;
  err_class_e                          out_class;
  line_addr_t                          out_addr_rx;
  logic [MAX_CODE_LEN-1:0]             out_err_pos;
  logic [3:0]                          out_err_num;
  logic [DEV_IDX_W-1:0]                out_err_dev;
  logic [MAX_MARKS-1:0]                out_mark_used;
  logic [NUM_CHECK_SYM-1:0][SYM_W-1:0] out_syndrome;
  out_tag_t                            out_tag;

  assign o_lookup_idx = i_col_cmd.qidx[RIW-1:0];

  // ---------------------------------------------------------------------------------------------
  // Capture and decode front end
  // ---------------------------------------------------------------------------------------------
  if (CFG.PROTO == PROTO_DDR4) begin : g_dec_ddr4
    ard_rdret_dec #(
      .CFG(CFG)
    ) u_dec (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_dfi             (i_dfi),
      .i_ecc             (i_ecc),
      .i_dev_mark        (i_dev_mark),
      .i_col_cmd         (i_col_cmd),
      .i_lookup_kind     (i_lookup_kind),
      .i_lookup_port     (i_lookup_port),
      .i_lookup_slot     (i_lookup_slot),
      .i_lookup_wq_idx   (i_lookup_wq_idx),
      .i_lookup_addr_par (i_lookup_addr_par),
      .i_dfi_rddata      (i_dfi_rddata),
      .i_dfi_rddata_valid(i_dfi_rddata_valid),
      .o_valid           (out_valid),
      .i_ready           (out_ready),
      .o_data            (out_data),
      .o_class           (out_class),
      .o_addr_rx         (out_addr_rx),
      .o_err_pos         (out_err_pos),
      .o_err_num         (out_err_num),
      .o_err_dev         (out_err_dev),
      .o_mark_used       (out_mark_used),
      .o_syndrome        (out_syndrome),
      .o_qidx            (out_tag.qidx),
      .o_kind            (out_tag.kind),
      .o_port            (out_tag.port),
      .o_slot            (out_tag.slot),
      .o_wq_idx          (out_tag.wq_idx),
      .o_addr            (out_tag.addr),
      .o_verr            (out_tag.verr),
      .o_addr_err        (out_tag.addr_err),
      .o_rd_valid_err    (o_rd_valid_err),
      .o_rd_beats        (o_rd_beats)
    );
  end else begin : g_dec_ddr5
    ard_rdret_ddr5 #(
      .CFG(CFG)
    ) u_dec (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_dfi             (i_dfi),
      .i_ecc             (i_ecc),
      .i_inject          (i_inject),
      .i_subch           (i_subch),
      .i_dev_mark        (i_dev_mark),
      .i_col_cmd         (i_col_cmd),
      .i_lookup_kind     (i_lookup_kind),
      .i_lookup_port     (i_lookup_port),
      .i_lookup_slot     (i_lookup_slot),
      .i_lookup_wq_idx   (i_lookup_wq_idx),
      .i_lookup_addr_par (i_lookup_addr_par),
      .i_dfi_rddata      (i_dfi_rddata),
      .i_dfi_rddata_valid(i_dfi_rddata_valid),
      .o_valid           (out_valid),
      .i_ready           (out_ready),
      .o_data            (out_data),
      .o_class           (out_class),
      .o_addr_rx         (out_addr_rx),
      .o_err_pos         (out_err_pos),
      .o_err_num         (out_err_num),
      .o_err_dev         (out_err_dev),
      .o_mark_used       (out_mark_used),
      .o_syndrome        (out_syndrome),
      .o_qidx            (out_tag.qidx),
      .o_kind            (out_tag.kind),
      .o_port            (out_tag.port),
      .o_slot            (out_tag.slot),
      .o_wq_idx          (out_tag.wq_idx),
      .o_addr            (out_tag.addr),
      .o_verr            (out_tag.verr),
      .o_addr_err        (out_tag.addr_err),
      .o_rd_valid_err    (o_rd_valid_err),
      .o_rd_beats        (o_rd_beats)
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Output: reorder slot, RMW merge, scrub, retry, retire, credit, reports
  // ---------------------------------------------------------------------------------------------
  // Retry counts per read-queue entry: decode retries (ADDR, UE, address parity) and retries
  // of a missing read-data valid, each limited to retry_max, both cleared at the retire.
  logic [CFG.RDQ_DEPTH-1:0][CNT_W-1:0] ecc_cnt_r;
  logic [CFG.RDQ_DEPTH-1:0][CNT_W-1:0] ecc_cnt_nxt;
  logic [CFG.RDQ_DEPTH-1:0][CNT_W-1:0] verr_cnt_r;
  logic [CFG.RDQ_DEPTH-1:0][CNT_W-1:0] verr_cnt_nxt;
  logic [CNT_W-1:0] out_ecc_cnt;
  logic [CNT_W-1:0] out_verr_cnt;
  logic [CNT_W:0]   out_retries;
  logic out_poison;
  logic out_bad;       // ADDR, UE or address-parity mismatch: retry, then fail
  logic out_ok;        // deliverable: clean or corrected
  logic out_retry;
  logic out_fail;
  logic out_to_rob;
  logic out_to_rmw;
  logic out_fire;
  logic fwd_fire;
  err_class_e rep_class;

  always_comb begin
    out_ecc_cnt  = ecc_cnt_r[out_tag.qidx];
    out_verr_cnt = verr_cnt_r[out_tag.qidx];
    out_poison   = !out_tag.verr && (out_class == ERR_POISON);
    out_bad      = !out_tag.verr && !out_poison
                && (out_tag.addr_err || (out_class == ERR_ADDR) || (out_class == ERR_UE));
    out_ok       = !out_tag.verr && !out_poison && !out_bad;
    out_retry    = out_tag.verr ? (out_verr_cnt < i_ecc.retry_max)
                                : (out_bad && (out_ecc_cnt < i_ecc.retry_max));
    out_fail     = !out_ok && !out_retry;
    // out_ready depends on the line, not on out_valid (the decoder's bypass needs that)
    out_ready    = (out_tag.kind != RD_KIND_RMW) || out_retry || i_rmw_ready;
    out_to_rob   = out_valid && (out_tag.kind == RD_KIND_PORT) && !out_retry;
    out_to_rmw   = out_valid && (out_tag.kind == RD_KIND_RMW) && !out_retry;
    out_fire     = out_valid && out_ready;
    fwd_fire     = i_fwd_valid && !out_to_rob;
    // a line with a missing valid, or one whose command address parity failed, reports UE
    rep_class    = (out_tag.verr || (out_tag.addr_err && ((out_class == ERR_NONE)
                || (out_class == ERR_CE)))) ? ERR_UE : out_class;
    out_retries  = {1'b0, out_ecc_cnt} + {1'b0, out_verr_cnt};
  end

  // Reorder buffer: DFI data first, forwarded lines in the free cycles.
  always_comb begin
    o_rob_wr_valid = '0;
    if (out_to_rob) begin
      o_rob_wr_valid[out_tag.port] = 1'b1;
    end else if (fwd_fire) begin
      o_rob_wr_valid[i_fwd_port] = 1'b1;
    end
    o_rob_wr_slot = out_to_rob ? out_tag.slot : i_fwd_slot;
    o_rob_wr_data = out_to_rob ? out_data : i_fwd_data;
    o_rob_wr_err  = out_to_rob ? out_fail : i_fwd_err;
    o_fwd_ready   = !out_to_rob;
  end

  assign o_rmw_valid        = out_to_rmw;
  assign o_rmw_idx          = out_tag.wq_idx;
  assign o_rmw_data         = out_data;
  assign o_rmw_ue           = out_fail;
  assign o_rq_retire_valid  = out_fire && !out_retry;
  assign o_rq_retire_idx    = out_tag.qidx;
  assign o_rq_retry_valid   = out_fire && out_retry;
  assign o_rq_retry_idx     = out_tag.qidx;
  assign o_rd_credit_return = out_fire;
  assign o_ecc_ce           = out_fire && out_ok && (out_class == ERR_CE);
  assign o_ecc_addr         = out_fire && !out_tag.verr && (out_class == ERR_ADDR);
  assign o_ecc_ue           = out_fire && out_fail && !out_tag.verr;

  // One report per line handed off.
  always_comb begin
    o_dec_report           = '0;
    o_dec_report.valid     = out_fire;
    o_dec_report.cls       = rep_class;
    o_dec_report.kind      = out_tag.kind;
    o_dec_report.port      = 2'(out_tag.port);
    o_dec_report.slot      = 6'(out_tag.slot);
    o_dec_report.qidx      = 6'(out_tag.qidx);
    o_dec_report.retry     = out_retries[CNT_W] ? '1 : out_retries[CNT_W-1:0];
    o_dec_report.last      = !out_retry;
    o_dec_report.addr      = out_tag.addr;
    o_dec_report.addr_rx   = out_addr_rx;
    o_dec_report.syndrome  = out_syndrome;
    o_dec_report.err_pos   = out_err_pos;
    o_dec_report.err_num   = out_err_num;
    o_dec_report.err_dev   = out_err_dev;
    o_dec_report.mark_used = out_mark_used;
  end
  assign o_dec_data = out_data;

  always_comb begin
    ecc_cnt_nxt  = ecc_cnt_r;
    verr_cnt_nxt = verr_cnt_r;
    if (out_fire && out_retry && out_tag.verr) begin
      verr_cnt_nxt[out_tag.qidx] = out_verr_cnt + CNT_W'(1);
    end else if (out_fire && out_retry) begin
      ecc_cnt_nxt[out_tag.qidx] = out_ecc_cnt + CNT_W'(1);
    end else if (out_fire) begin
      ecc_cnt_nxt[out_tag.qidx]  = '0;
      verr_cnt_nxt[out_tag.qidx] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_cnt_r  <= '0;
      verr_cnt_r <= '0;
    end else begin
      ecc_cnt_r  <= ecc_cnt_nxt;
      verr_cnt_r <= verr_cnt_nxt;
    end
  end

`ifndef SYNTHESIS
  // Lines between issue and hand-off (tag FIFO, capture, holding FIFO, decoder) never exceed the
  // scheduler's read-return credits, so the holding FIFO (RD_RET_CREDITS lines) cannot overflow
  // however long the decoder holds lines.
  logic        cmd_rd;
  int unsigned in_flight_r;
  assign cmd_rd = i_col_cmd.valid && is_rd_cmd(i_col_cmd.cmd);
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= 0;
    end else begin
      in_flight_r <= in_flight_r + (cmd_rd ? 1 : 0) - (o_rd_credit_return ? 1 : 0);
    end
  end
  a_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight_r <= RD_RET_CREDITS);
  // One reorder-buffer write per cycle, to one port.
  a_rob_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rob_wr_valid));
  // Never OKAY with data that was not checked clean or corrected: with ecc_en, an OKAY reorder
  // write or a good RMW line is a CLEAN line with zero syndromes or a CE line, with its valids
  // and its command address parity correct.
  a_no_okay_dirty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((out_to_rob && !o_rob_wr_err) || (out_to_rmw && !o_rmw_ue)) |-> (!out_tag.verr
      && (!i_ecc.ecc_en || (!out_tag.addr_err
        && (((out_class == ERR_NONE) && (out_syndrome == '0)) || (out_class == ERR_CE))))));
  // Scrub lines are never held.
  a_scrub_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (out_valid && (out_tag.kind == RD_KIND_SCRUB)) |-> out_ready);
  // Valid/ready stability.
  a_rmw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rmw_valid && !i_rmw_ready) |=> (o_rmw_valid && $stable(
      o_rmw_idx
  )));
  a_fwd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_fwd_valid && !o_fwd_ready) |=> (i_fwd_valid && $stable(
      i_fwd_slot
  )));
  // Retry and retire are exclusive.
  a_retry_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_rq_retry_valid && o_rq_retire_valid));
`endif

endmodule
