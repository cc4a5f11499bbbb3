// ard_errlog: error log, per-class error interrupts, device CE counters and device marks.
// Function: takes the decoder's report of every decoded line and the error pulses of the
// other units (write buffer, encoder parity, port parity, DFI read valid, CA-parity and CRC
// alerts, command monitor) and the device marks of ard_errlog_dev. Keeps the first record since
// the last clear and the latest record (class, source, expected and reconstructed address,
// syndromes, error positions, device, retry, timestamp), an overflow count (errors that do not
// stay in a record: the overwritten latest record and same-cycle losses), a W1C status bit per
// class and a per-class enable; IRQ_ELOG pulses for each logged error of an enabled class.
// One error is recorded per cycle, in the order: decoder report, device mark, refused mark,
// write-buffer double, encoder parity, port parity, monitor, CA alert, CRC alert, read valid,
// write-buffer single; the others of the cycle count as overflow (their status bits are set).
// Channels (CFG.NUM_CH, the subchannels of server-ddr5): one decoder report and one set of
// error pulses per channel, and one ard_errlog_dev (counters, marks, margin policy) per
// channel, whose marks go to that channel's decoders. A record names its channel (the
// channel's report first, channel 0 before channel 1; a pulse class names its lowest channel).
// The device registers reach the channel of i_ureg_ch (CTRL.UNIT_CH); the log is shared.
// Latency: inputs registered (cycle 1), record and status written in cycle 2, IRQ_ELOG in 3.
// Handshakes: none; every input is a pulse and is taken in any cycle (never backpressured).
module ard_errlog
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_scrub_regs_pkg::*;
  import ard_regs_map_pkg::UNIT_CH_W;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  logic [7:0]               i_ce_threshold,   // ecc.ce_threshold
  // Register write stream and read multiplexer
  input  logic                     i_reg_wr_valid,
  input  reg_addr_t                i_reg_wr_addr,
  input  reg_data_t                i_reg_wr_data,
  input  reg_strb_t                i_reg_wr_strb,
  input  reg_addr_t                i_ureg_addr,
  input  logic [UNIT_CH_W-1:0]     i_ureg_ch,        // channel of the device registers
  output reg_data_t                o_reg_rdata,
  // Decoder report of each channel, one per decoded line
  input  dec_report_t [CFG.NUM_CH-1:0] i_dec_report,
  // Error pulses of the other units (per channel, the ports' shared)
  input  logic [CFG.NUM_CH-1:0]    i_wbuf_ce,
  input  logic [CFG.NUM_CH-1:0]    i_wbuf_ue,
  input  logic [CFG.NUM_CH-1:0]    i_enc_par_err,
  input  logic [CFG.NUM_PORTS-1:0] i_port_par_err,
  input  logic [CFG.NUM_CH-1:0]    i_rd_valid_err,
  input  logic [CFG.NUM_CH-1:0]    i_ca_alert,
  input  logic [CFG.NUM_CH-1:0]    i_crc_alert,
  input  logic [CFG.NUM_CH-1:0]    i_cim_viol,
  // Device marks to each channel's decoders, mark event to the fault collector
  output dev_mark_t [CFG.NUM_CH-1:0] o_dev_mark,
  output logic                     o_fault_dev_mark,
  output logic                     o_fault_degraded,   // a no-margin mark came into force
  // Interrupt pulses
  output logic                     o_irq_elog,
  output logic                     o_irq_dev_mark,
  output logic                     o_irq_mark_refused,
  output logic                     o_irq_degraded
);

  localparam int unsigned NP = CFG.NUM_PORTS;
  localparam int unsigned NCH = CFG.NUM_CH;
  localparam int unsigned CH_W = (NCH > 1) ? $clog2(NCH) : 1;
  localparam int unsigned NC = NUM_LOG_CLASS;
  localparam int unsigned POS_W = MAX_CODE_LEN;

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_errlog: unsupported configuration");
  end

  typedef struct packed {
    logic [CH_W-1:0]                     ch;
    log_class_e                          cls;
    log_src_e                            src;
    logic [1:0]                          port;
    logic [5:0]                          slot;
    logic [5:0]                          qidx;
    logic [RETRY_W-1:0]                  retry;
    logic                                last;
    logic [MAX_MARKS-1:0]                mark_used;
    logic                                dev_vld;
    logic [DEV_IDX_W-1:0]                dev;
    line_addr_t                          addr;
    line_addr_t                          addr_rx;
    logic [NUM_CHECK_SYM-1:0][SYM_W-1:0] syndrome;
    logic [POS_W-1:0]                    pos;
    logic [31:0]                         time_stamp;
  } rec_t;

  function automatic reg_data_t strb_merge(input reg_data_t old, input reg_data_t wdata,
                                           input reg_strb_t strb);
    reg_data_t v;
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      v[8*b+:8] = strb[b] ? wdata[8*b+:8] : old[8*b+:8];
    end
    return v;
  endfunction

  function automatic log_class_e dec_class(input err_class_e cls);
    log_class_e c;
    case (cls)
      ERR_CE:     c = LOG_CE;
      ERR_ADDR:   c = LOG_ADDR;
      ERR_POISON: c = LOG_POISON;
      ERR_UE:     c = LOG_UE;
      default:    c = LOG_NONE;
    endcase
    return c;
  endfunction

  // Lowest set error position (0 when none), for ELOG_*_INFO.
  function automatic logic [CODE_POS_W-1:0] first_pos(input logic [POS_W-1:0] pos);
    logic [CODE_POS_W-1:0] p;
    p = '0;
    for (int i = POS_W - 1; i >= 0; i--) begin
      if (pos[i]) begin
        p = CODE_POS_W'(i);
      end
    end
    return p;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Input registers (cycle 1)
  // ---------------------------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // (valid and err_num of the registered reports are not recorded)
  dec_report_t [NCH-1:0]          rep_r;
  // verilator lint_on UNUSEDSIGNAL
  logic [NCH-1:0]                 rep_vld_r;
  logic [NCH-1:0][NC-1:0]         ev_ch_r;       // error pulses by channel and class
  logic [NC-1:0]                  ev_r;          // error pulses by class (decoder classes excluded)
  logic [CFG.PORT_W-1:0]          par_port_r;
  logic [NCH-1:0][NC-1:0]         ev_ch_nxt;
  logic [CFG.PORT_W-1:0]          par_port_nxt;
  logic [NCH-1:0]                 mark_valid;
  logic [NCH-1:0]                 mark_refused;
  logic [NCH-1:0]                 degraded;
  logic [NCH-1:0][DEV_IDX_W-1:0]  mark_dev;

  // The ports' parity errors are shared: they count in channel 0's pulses.
  always_comb begin : p_ev_nxt
    ev_ch_nxt = '0;
    for (int c = 0; c < NCH; c++) begin
      ev_ch_nxt[c][LOG_WBUF_CE]      = i_wbuf_ce[c];
      ev_ch_nxt[c][LOG_WBUF_UE]      = i_wbuf_ue[c];
      ev_ch_nxt[c][LOG_ENC_PAR]      = i_enc_par_err[c];
      ev_ch_nxt[c][LOG_CA_ALERT]     = i_ca_alert[c];
      ev_ch_nxt[c][LOG_CRC_ALERT]    = i_crc_alert[c];
      ev_ch_nxt[c][LOG_CIM_VIOL]     = i_cim_viol[c];
      ev_ch_nxt[c][LOG_DEV_MARK]     = mark_valid[c];
      ev_ch_nxt[c][LOG_MARK_REFUSED] = mark_refused[c];
      ev_ch_nxt[c][LOG_RD_VALID]     = i_rd_valid_err[c];
    end
    ev_ch_nxt[0][LOG_PORT_PAR] = |i_port_par_err;
    par_port_nxt               = '0;
    for (int p = NP - 1; p >= 0; p--) begin
      if (i_port_par_err[p]) begin
        par_port_nxt = CFG.PORT_W'(p);
      end
    end
  end

  always_ff @(posedge i_clk) begin : p_in_ctrl_regs
    if (!i_rst_n) begin
      rep_vld_r <= '0;
      ev_ch_r   <= '0;
    end else begin
      for (int c = 0; c < NCH; c++) begin
        rep_vld_r[c] <= i_dec_report[c].valid && (dec_class(i_dec_report[c].cls) != LOG_NONE);
      end
      ev_ch_r <= ev_ch_nxt;
    end
  end

  always_comb begin : p_ev_or
    ev_r = '0;
    for (int c = 0; c < NCH; c++) begin
      ev_r = ev_r | ev_ch_r[c];
    end
  end

  always_ff @(posedge i_clk) begin : p_in_data_regs
    for (int c = 0; c < NCH; c++) begin
      if (i_dec_report[c].valid) begin
        rep_r[c] <= i_dec_report[c];
      end
    end
    if (ev_ch_nxt[0][LOG_PORT_PAR]) begin
      par_port_r <= par_port_nxt;
    end
  end

  logic [NCH-1:0][DEV_IDX_W-1:0] mark_dev_r;
  always_ff @(posedge i_clk) begin : p_mark_dev_reg
    for (int c = 0; c < NCH; c++) begin
      if (mark_valid[c] || mark_refused[c]) begin
        mark_dev_r[c] <= mark_dev[c];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Device CE counters and marks, one set per channel
  // ---------------------------------------------------------------------------------------------
  reg_data_t [NCH-1:0] dev_rdata_ch;
  reg_data_t           dev_rdata;
  logic [NCH-1:0]      dev_sel;       // the channel of the device registers (CTRL.UNIT_CH)

  // With one channel the device registers are that channel's, whatever i_ureg_ch holds.
  if (NCH > 1) begin : g_dev_sel
    always_comb begin
      for (int c = 0; c < NCH; c++) begin
        dev_sel[c] = (int'(i_ureg_ch) == c);
      end
    end
  end else begin : g_dev_one
    // verilator lint_off UNUSEDSIGNAL
    // (one channel: i_ureg_ch selects nothing)
    logic unused_ch;
    assign unused_ch = |i_ureg_ch;
    // verilator lint_on UNUSEDSIGNAL
    assign dev_sel = 1'b1;
  end

  for (genvar c = 0; c < NCH; c++) begin : g_dev
    logic ce_valid;
    logic dev_wr_valid;

    assign ce_valid = rep_vld_r[c] && (rep_r[c].cls == ERR_CE) &&
        (int'(rep_r[c].err_dev) < CFG.NUM_DEV);
    assign dev_wr_valid = i_reg_wr_valid && dev_sel[c];

    ard_errlog_dev #(
      .CFG(CFG)
    ) u_dev (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ce_threshold (i_ce_threshold),
      .i_ce_valid     (ce_valid),
      .i_ce_rank      (gb_rank(CFG, gbank_of(rep_r[c].addr))),
      .i_ce_dev       (rep_r[c].err_dev),
      .i_reg_wr_valid (dev_wr_valid),
      .i_reg_wr_addr  (i_reg_wr_addr),
      .i_reg_wr_data  (i_reg_wr_data),
      .i_reg_wr_strb  (i_reg_wr_strb),
      .i_ureg_addr    (i_ureg_addr),
      .o_reg_rdata    (dev_rdata_ch[c]),
      .o_dev_mark     (o_dev_mark[c]),
      .o_mark_valid   (mark_valid[c]),
      .o_mark_refused (mark_refused[c]),
      .o_mark_dev     (mark_dev[c]),
      .o_degraded     (degraded[c])
    );
  end

  always_comb begin : p_dev_rdata
    dev_rdata = '0;
    for (int c = 0; c < NCH; c++) begin
      if (dev_sel[c]) begin
        dev_rdata = dev_rdata_ch[c];
      end
    end
  end

  assign o_fault_dev_mark   = |mark_valid;
  assign o_irq_dev_mark     = |mark_valid;
  assign o_irq_mark_refused = |mark_refused;
  // Pulse on entry into the no-margin state of a channel (see doc/units/scrub.rst, "Margin
  // policy").
  assign o_fault_degraded   = |degraded;
  assign o_irq_degraded     = |degraded;

  // ---------------------------------------------------------------------------------------------
  // Record selection (cycle 2): the decoder report first, then the pulses by fixed priority
  // ---------------------------------------------------------------------------------------------
  logic [NC-1:0]   cls_now;     // classes present this cycle
  log_class_e      pick;
  logic            pick_vld;
  logic [5:0]      n_now;       // errors present this cycle
  rec_t            rec;
  logic            rep_pick;    // the record is a decoder report
  logic [CH_W-1:0] rep_ch;      // its channel: the lowest with a report
  logic [CH_W-1:0] ev_ch;       // channel of the picked pulse class: the lowest with it
  // verilator lint_off UNUSEDSIGNAL
  // (valid and err_num of the selected report are not recorded)
  dec_report_t     rep_sel;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin : p_cls_now
    cls_now = ev_r;
    n_now   = '0;
    for (int c = 0; c < NCH; c++) begin
      if (rep_vld_r[c]) begin
        cls_now[dec_class(rep_r[c].cls)] = 1'b1;
      end
      n_now = n_now + 6'($countones(ev_ch_r[c])) + 6'(rep_vld_r[c]);
    end
  end

  always_comb begin : p_rep_sel
    rep_pick = |rep_vld_r;
    rep_ch   = '0;
    for (int c = NCH - 1; c >= 0; c--) begin
      if (rep_vld_r[c]) begin
        rep_ch = CH_W'(c);
      end
    end
    rep_sel = rep_r[rep_ch];
  end

  always_comb begin : p_pick
    pick = LOG_NONE;
    if (rep_pick) begin
      pick = dec_class(rep_sel.cls);
    end else if (ev_r[LOG_DEV_MARK]) begin
      pick = LOG_DEV_MARK;
    end else if (ev_r[LOG_MARK_REFUSED]) begin
      pick = LOG_MARK_REFUSED;
    end else if (ev_r[LOG_WBUF_UE]) begin
      pick = LOG_WBUF_UE;
    end else if (ev_r[LOG_ENC_PAR]) begin
      pick = LOG_ENC_PAR;
    end else if (ev_r[LOG_PORT_PAR]) begin
      pick = LOG_PORT_PAR;
    end else if (ev_r[LOG_CIM_VIOL]) begin
      pick = LOG_CIM_VIOL;
    end else if (ev_r[LOG_CA_ALERT]) begin
      pick = LOG_CA_ALERT;
    end else if (ev_r[LOG_CRC_ALERT]) begin
      pick = LOG_CRC_ALERT;
    end else if (ev_r[LOG_RD_VALID]) begin
      pick = LOG_RD_VALID;
    end else if (ev_r[LOG_WBUF_CE]) begin
      pick = LOG_WBUF_CE;
    end
    pick_vld = (pick != LOG_NONE);
  end

  always_comb begin : p_ev_ch
    ev_ch = '0;
    for (int c = NCH - 1; c >= 0; c--) begin
      if (ev_ch_r[c][pick]) begin
        ev_ch = CH_W'(c);
      end
    end
  end

  logic [31:0] time_r;

  always_comb begin : p_rec
    rec            = '0;
    rec.cls        = pick;
    rec.src        = LOG_SRC_OTHER;
    rec.time_stamp = time_r;
    rec.ch         = ev_ch;
    if (rep_pick) begin
      case (rep_sel.kind)
        RD_KIND_RMW:   rec.src = LOG_SRC_RMW;
        RD_KIND_SCRUB: rec.src = LOG_SRC_SCRUB;
        default:       rec.src = LOG_SRC_PORT;
      endcase
      rec.ch        = rep_ch;
      rec.port      = rep_sel.port;
      rec.slot      = rep_sel.slot;
      rec.qidx      = rep_sel.qidx;
      rec.retry     = rep_sel.retry;
      rec.last      = rep_sel.last;
      rec.mark_used = rep_sel.mark_used;
      rec.dev_vld   = (rep_sel.cls == ERR_CE);
      rec.dev       = rep_sel.err_dev;
      rec.addr      = rep_sel.addr;
      rec.addr_rx   = rep_sel.addr_rx;
      rec.syndrome  = rep_sel.syndrome;
      rec.pos       = rep_sel.err_pos;
    end else if ((pick == LOG_DEV_MARK) || (pick == LOG_MARK_REFUSED)) begin
      rec.dev_vld = 1'b1;
      rec.dev     = mark_dev_r[ev_ch];
    end else if (pick == LOG_PORT_PAR) begin
      rec.port = 2'(par_port_r);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Records, overflow, status, enables
  // ---------------------------------------------------------------------------------------------
  rec_t          first_r;
  rec_t          last_r;
  logic          first_vld_r;
  logic          last_vld_r;
  logic          second_vld_r;    // two or more records since the clear
  logic [31:0]   ovf_r;
  logic [NC-1:0] irq_stat_r;
  logic [NC-1:0] irq_en_r;
  logic          irq_elog_r;
  logic          log_clear;
  logic          wr_stat;
  logic          wr_en;
  logic [31:0]   ovf_add;
  logic [32:0]   ovf_sum;

  assign log_clear = i_reg_wr_valid && (i_reg_wr_addr == REG_ELOG_CTRL) && i_reg_wr_strb[0]
                  && i_reg_wr_data[0];
  assign wr_stat   = i_reg_wr_valid && (i_reg_wr_addr == REG_ELOG_IRQ_STATUS);
  assign wr_en     = i_reg_wr_valid && (i_reg_wr_addr == REG_ELOG_IRQ_ENABLE);

  // W1C under the byte strobes.
  logic [NC-1:0] stat_clr;
  always_comb begin : p_stat_clr
    for (int i = 0; i < NC; i++) begin
      stat_clr[i] = wr_stat && i_reg_wr_strb[i/8] && i_reg_wr_data[i];
    end
  end

  // Errors that do not stay in a record: the losers of the cycle, and the latest record once it
  // is overwritten while it is not also the first (from the third record on).
  assign ovf_add = 32'(n_now) - 32'(pick_vld) + 32'(pick_vld && second_vld_r);
  assign ovf_sum = {1'b0, ovf_r} + {1'b0, ovf_add};

  always_ff @(posedge i_clk) begin : p_log_ctrl_regs
    if (!i_rst_n || log_clear) begin
      first_vld_r  <= 1'b0;
      last_vld_r   <= 1'b0;
      second_vld_r <= 1'b0;
      ovf_r        <= '0;
    end else begin
      if (pick_vld) begin
        first_vld_r  <= 1'b1;
        last_vld_r   <= 1'b1;
        second_vld_r <= first_vld_r;
      end
      ovf_r <= ovf_sum[32] ? '1 : ovf_sum[31:0];
    end
  end

  always_ff @(posedge i_clk) begin : p_log_data_regs
    if (pick_vld && !first_vld_r) begin
      first_r <= rec;
    end
    if (pick_vld) begin
      last_r <= rec;
    end
  end

  always_ff @(posedge i_clk) begin : p_irq_regs
    if (!i_rst_n) begin
      irq_stat_r <= '0;
      irq_en_r   <= NC'(scrub_reg_reset(REG_ELOG_IRQ_ENABLE));
      irq_elog_r <= 1'b0;
      time_r     <= '0;
    end else begin
      irq_stat_r <= (irq_stat_r & ~stat_clr) | cls_now;
      if (wr_en) begin
        irq_en_r <= NC'(strb_merge(32'(irq_en_r), i_reg_wr_data, i_reg_wr_strb)) &
            NC'(scrub_reg_reset(REG_ELOG_IRQ_ENABLE));
      end
      irq_elog_r <= |(cls_now & irq_en_r);
      time_r     <= time_r + 32'd1;
    end
  end

  assign o_irq_elog = irq_elog_r;

  // ---------------------------------------------------------------------------------------------
  // Read multiplexer
  // ---------------------------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // (the information register holds a few fields of the record)
  function automatic reg_data_t rec_info(input rec_t r, input logic vld);
    reg_data_t v;
    v        = '0;
    v[3:0]   = r.cls;
    v[5:4]   = r.src;
    v[7:6]   = r.port;
    v[12:8]  = r.dev;
    v[13]    = r.dev_vld;
    v[14]    = r.last;
    v[15]    = |r.mark_used;
    v[22:16] = first_pos(r.pos);
    v[27:24] = r.retry;
    v[ELOG_INFO_CH_LSB+:CH_W] = r.ch;
    v[31]    = vld;
    return v;
  endfunction

  // Source: reorder slot and read-queue entry of a decoded line.
  function automatic reg_data_t rec_src(input rec_t r);
    return {16'h0, 2'b00, r.qidx, 2'b00, r.slot};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // A record reads as zero while it is not valid (its registers have no reset).
  rec_t      first_rd;
  rec_t      last_rd;
  reg_data_t log_rdata;

  assign first_rd = first_vld_r ? first_r : '0;
  assign last_rd  = last_vld_r ? last_r : '0;

  always_comb begin : p_log_rdata
    case (i_ureg_addr)
      REG_ELOG_FIRST_ADDR:    log_rdata = first_rd.addr;
      REG_ELOG_FIRST_SYN0:    log_rdata = first_rd.syndrome[3:0];
      REG_ELOG_FIRST_SYN1:    log_rdata = first_rd.syndrome[7:4];
      REG_ELOG_FIRST_INFO:    log_rdata = rec_info(first_rd, first_vld_r);
      REG_ELOG_FIRST_ADDR_RX: log_rdata = first_rd.addr_rx;
      REG_ELOG_FIRST_POS0:    log_rdata = first_rd.pos[31:0];
      REG_ELOG_FIRST_POS1:    log_rdata = first_rd.pos[63:32];
      REG_ELOG_FIRST_POS2:    log_rdata = 32'(first_rd.pos[POS_W-1:64]);
      REG_ELOG_FIRST_TIME:    log_rdata = first_rd.time_stamp;
      REG_ELOG_FIRST_SRC:     log_rdata = rec_src(first_rd);
      REG_ELOG_LAST_ADDR:     log_rdata = last_rd.addr;
      REG_ELOG_LAST_SYN0:     log_rdata = last_rd.syndrome[3:0];
      REG_ELOG_LAST_SYN1:     log_rdata = last_rd.syndrome[7:4];
      REG_ELOG_LAST_INFO:     log_rdata = rec_info(last_rd, last_vld_r);
      REG_ELOG_LAST_ADDR_RX:  log_rdata = last_rd.addr_rx;
      REG_ELOG_LAST_POS0:     log_rdata = last_rd.pos[31:0];
      REG_ELOG_LAST_POS1:     log_rdata = last_rd.pos[63:32];
      REG_ELOG_LAST_POS2:     log_rdata = 32'(last_rd.pos[POS_W-1:64]);
      REG_ELOG_LAST_TIME:     log_rdata = last_rd.time_stamp;
      REG_ELOG_LAST_SRC:      log_rdata = rec_src(last_rd);
      REG_ELOG_OVERFLOW:      log_rdata = ovf_r;
      REG_ELOG_IRQ_STATUS:    log_rdata = 32'(irq_stat_r);
      REG_ELOG_IRQ_ENABLE:    log_rdata = 32'(irq_en_r);
      default:                log_rdata = '0;
    endcase
  end

  assign o_reg_rdata = log_rdata | dev_rdata;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar c = 0; c < NCH; c++) begin : g_rep_chk
    a_no_pend :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_report[c].valid |-> (i_dec_report[c].cls != ERR_PEND));
  end
  // A record names a channel that had its class in this cycle.
  a_rec_ch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pick_vld && !rep_pick) |-> ev_ch_r[rec.ch][pick]);
  a_pick_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_vld |-> cls_now[pick]);
  a_first_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (first_vld_r && !log_clear) |=> $stable(
      first_r
  ));
`endif

endmodule
