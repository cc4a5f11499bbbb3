// ard_arb: collision and QoS arbiter over the line requests of all ports (structural).
// Function: one grant per cycle over the ports' read and write line requests and the channels'
// maintenance writes (ard_arb_gstage, ard_arb_grant); a line is granted only when its channel
// can take it (ard_arb_chfc: write-queue entry and forward wait-slot credits, read-queue room,
// admission throttle; ard_arb_opcred: write-buffer operation credits), so a full channel holds
// back only its own requests. CAM over the queues of every channel with an in-flight bypass
// (ard_arb_cmp, ard_arb_cam); read after write is forwarded from the write buffer
// (ard_arb_fwd), a write to an unissued same-line write is merged, other same-line conflicts get
// hazard (wait) vectors (ard_arb_dec, ard_arb_hold). Grant order is the memory order for
// overlapping lines; the exclusive monitor (ard_arb_excl) sees every grant in that order and
// drops the lines of a failing exclusive write. With CFG.NUM_CH = 2 (server-ddr5) each line
// goes to the queues and write buffer of its channel (CH_SEL_BIT of the line address).
// Pipeline: grant (g), compare (g+1), reduce (g+2), decide (g+3); a read granted while no
// write entry or write request exists skips the CAM and is inserted in g+1 (idle bypass).
// Handshakes: port requests valid/ready; queue inserts use the queues' alloc_ok/alloc_idx of the
// same cycle; write-buffer operations and forwarding requests are credit based per channel
// (one credit returns per done pulse). Latency and interfaces: doc/units/arb.rst.
module ard_arb
  import ard_pkg::*;
  import ard_csr_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                                          i_clk,
  input  logic                                          i_rst_n,
  input  qos_cfg_t                                      i_qos,
  // Scheduler's admission throttle of each channel: no new line for the channel is granted
  input  logic [CFG.NUM_CH-1:0]                         i_admit_hold,
  // Read line requests from the ports
  input  logic [CFG.NUM_PORTS-1:0]                      i_rd_valid,
  output logic [CFG.NUM_PORTS-1:0]                      o_rd_ready,
  input  line_addr_t [CFG.NUM_PORTS-1:0]                i_rd_addr,
  input  logic [CFG.NUM_PORTS-1:0][LINE_ADDR_PAR_W-1:0] i_rd_addr_par,
  input  logic [CFG.NUM_PORTS-1:0][CFG.SLOT_W-1:0]      i_rd_slot,
  input  logic [CFG.NUM_PORTS-1:0][AXI_QOS_W-1:0]       i_rd_qos,
  input  excl_req_t [CFG.NUM_PORTS-1:0]                 i_rd_excl,       // exclusive fields
  // Write line requests from the ports
  input  logic [CFG.NUM_PORTS-1:0]                      i_wr_valid,
  output logic [CFG.NUM_PORTS-1:0]                      o_wr_ready,
  input  line_addr_t [CFG.NUM_PORTS-1:0]                i_wr_addr,
  input  logic [CFG.NUM_PORTS-1:0][LINE_ADDR_PAR_W-1:0] i_wr_addr_par,
  input  logic [CFG.NUM_PORTS-1:0][AXI_QOS_W-1:0]       i_wr_qos,
  input  logic [CFG.NUM_PORTS-1:0][CFG.LINE_W-1:0]      i_wr_data,
  input  logic [CFG.NUM_PORTS-1:0][CFG.LINE_BYTES-1:0]  i_wr_mask,
  input  logic [CFG.NUM_PORTS-1:0][CFG.LINE_BYTES-1:0]  i_wr_par,
  input  logic [CFG.NUM_PORTS-1:0]                      i_wr_poison,
  input  excl_req_t [CFG.NUM_PORTS-1:0]                 i_wr_excl,
  // Exclusive monitor (ard_arb_excl): answer per exclusive write, counter events
  output logic [CFG.NUM_PORTS-1:0]                      o_excl_resp_valid,
  output logic                                          o_excl_resp_ok,
  output logic                                          o_excl_pass,
  output logic                                          o_excl_fail,
  // Maintenance writes (scrub write-back, ECC initialization fill) of each channel: valid/ready,
  // one whole line; the line address names the channel
  input  logic [CFG.NUM_CH-1:0]                         i_mw_valid,
  output logic [CFG.NUM_CH-1:0]                         o_mw_ready,
  input  line_addr_t [CFG.NUM_CH-1:0]                   i_mw_addr,
  input  logic [CFG.NUM_CH-1:0][LINE_ADDR_PAR_W-1:0]    i_mw_addr_par,
  input  logic [CFG.NUM_CH-1:0][CFG.LINE_W-1:0]         i_mw_data,
  input  logic [CFG.NUM_CH-1:0][CFG.LINE_BYTES-1:0]     i_mw_par,
  input  logic [CFG.NUM_CH-1:0]                         i_mw_poison,
  input  logic [CFG.NUM_CH-1:0]                         i_mw_weak,       // yields to any write
  input  logic [CFG.NUM_CH-1:0]                         i_port_hold,     // grant no port request
  output logic [CFG.NUM_CH-1:0]                         o_mw_drop,       // weak write dropped
  // Every granted write line (port or maintenance) of the channel leaving stage D: inserted,
  // merged or dropped
  output logic [CFG.NUM_CH-1:0]                         o_wr_done,
  // Every write inserted into or merged with the channel's write queue (address of stage D)
  output logic [CFG.NUM_CH-1:0]                         o_wr_snoop_valid,
  output line_addr_t [CFG.NUM_CH-1:0]                   o_wr_snoop_addr,
  // Read queues of the channels: CAM view, insert, retire
  input  logic [CFG.NUM_CH-1:0][CFG.RDQ_DEPTH-1:0]      i_rq_valid,
  input  line_addr_t [CFG.NUM_CH-1:0][CFG.RDQ_DEPTH-1:0] i_rq_addr,
  input  logic [CFG.NUM_CH-1:0]                         i_rq_alloc_ok,
  input  logic [CFG.NUM_CH-1:0][CFG.RQ_IDX_W:0]         i_rq_count,      // valid entries
  input  logic [4:0]                                    i_rq_rsv,        // reserved entries
  input  logic [CFG.NUM_CH-1:0][CFG.RQ_IDX_W-1:0]       i_rq_alloc_idx,
  output logic [CFG.NUM_CH-1:0]                         o_rq_ins_valid,
  output line_addr_t [CFG.NUM_CH-1:0]                   o_rq_ins_addr,
  output logic [CFG.NUM_CH-1:0][LINE_ADDR_PAR_W-1:0]    o_rq_ins_addr_par,
  output logic [CFG.NUM_CH-1:0][CFG.PORT_W-1:0]         o_rq_ins_port,
  output logic [CFG.NUM_CH-1:0][CFG.SLOT_W-1:0]         o_rq_ins_slot,
  output logic [CFG.NUM_CH-1:0][AXI_QOS_W-1:0]          o_rq_ins_qos,
  input  logic [CFG.NUM_CH-1:0]                         i_rq_retire_valid,
  input  logic [CFG.NUM_CH-1:0][CFG.RQ_IDX_W-1:0]       i_rq_retire_idx,
  // Write queues of the channels: CAM view, insert, merge, hold, retire
  input  logic [CFG.NUM_CH-1:0][CFG.WRQ_DEPTH-1:0]      i_wq_valid,
  input  line_addr_t [CFG.NUM_CH-1:0][CFG.WRQ_DEPTH-1:0] i_wq_addr,
  input  logic [CFG.NUM_CH-1:0][CFG.WRQ_DEPTH-1:0]      i_wq_issued,     // with this cycle's issue
  input  logic [CFG.NUM_CH-1:0][CFG.WRQ_DEPTH-1:0]      i_wq_youngest,   // youngest of its line
  input  logic [CFG.NUM_CH-1:0][CFG.WRQ_DEPTH-1:0]      i_wq_whole,      // all bytes valid
  input  logic [CFG.NUM_CH-1:0]                         i_wq_alloc_ok,
  input  logic [CFG.NUM_CH-1:0][CFG.WQ_IDX_W-1:0]       i_wq_alloc_idx,
  output logic [CFG.NUM_CH-1:0]                         o_wq_ins_valid,
  output line_addr_t [CFG.NUM_CH-1:0]                   o_wq_ins_addr,
  output logic [CFG.NUM_CH-1:0][LINE_ADDR_PAR_W-1:0]    o_wq_ins_addr_par,
  output logic [CFG.NUM_CH-1:0][CFG.PORT_W-1:0]         o_wq_ins_port,
  output logic [CFG.NUM_CH-1:0][AXI_QOS_W-1:0]          o_wq_ins_qos,
  output logic [CFG.NUM_CH-1:0]                         o_wq_ins_whole,
  output logic [CFG.NUM_CH-1:0][CFG.RDQ_DEPTH-1:0]      o_wq_ins_rd_wait,
  output logic [CFG.NUM_CH-1:0][CFG.WRQ_DEPTH-1:0]      o_wq_ins_wr_wait,
  output logic [CFG.NUM_CH-1:0]                         o_wq_ins_supersede_valid,
  output logic [CFG.NUM_CH-1:0][CFG.WQ_IDX_W-1:0]       o_wq_ins_supersede_idx,
  output logic [CFG.NUM_CH-1:0]                         o_wq_merge_valid,
  output logic [CFG.NUM_CH-1:0][CFG.WQ_IDX_W-1:0]       o_wq_merge_idx,
  output logic [CFG.NUM_CH-1:0][CFG.WRQ_DEPTH-1:0]      o_wq_hold,       // must not issue
  output logic [CFG.NUM_CH-1:0][CFG.WRQ_DEPTH-1:0]      o_wq_fwd_pending,// must not retire
  input  logic [CFG.NUM_CH-1:0]                         i_wq_retire_valid,
  input  logic [CFG.NUM_CH-1:0][CFG.WQ_IDX_W-1:0]       i_wq_retire_idx,
  // Write-buffer operations to each channel's ard_wrpath (credit based)
  output logic [CFG.NUM_CH-1:0]                         o_wb_op_valid,
  output logic [CFG.NUM_CH-1:0][CFG.WQ_IDX_W-1:0]       o_wb_op_idx,
  output logic [CFG.NUM_CH-1:0]                         o_wb_op_merge,   // 0: new line, 1: merge
  output logic [CFG.NUM_CH-1:0][CFG.LINE_W-1:0]         o_wb_op_data,
  output logic [CFG.NUM_CH-1:0][CFG.LINE_BYTES-1:0]     o_wb_op_mask,
  output logic [CFG.NUM_CH-1:0][CFG.LINE_BYTES-1:0]     o_wb_op_par,
  output logic [CFG.NUM_CH-1:0][LINE_ADDR_PAR_W-1:0]    o_wb_op_addr_par,
  output logic [CFG.NUM_CH-1:0]                         o_wb_op_poison,
  input  logic [CFG.NUM_CH-1:0]                         i_wb_op_done,
  // Forwarding requests to each channel's ard_wrpath (credit based)
  output logic [CFG.NUM_CH-1:0]                         o_fwd_valid,
  output logic [CFG.NUM_CH-1:0][CFG.WQ_IDX_W-1:0]       o_fwd_idx,
  output logic [CFG.NUM_CH-1:0][CFG.PORT_W-1:0]         o_fwd_port,
  output logic [CFG.NUM_CH-1:0][CFG.SLOT_W-1:0]         o_fwd_slot,
  input  logic [CFG.NUM_CH-1:0]                         i_fwd_done,
  // Events: a forwarding request of any channel
  output logic                                          o_fwd_event
);

  localparam int unsigned NP = CFG.NUM_PORTS;
  localparam int unsigned NCH = CFG.NUM_CH;
  localparam int unsigned RQD = CFG.RDQ_DEPTH;
  localparam int unsigned WQD = CFG.WRQ_DEPTH;
  // Entries of all channels side by side: entry i of channel c is element c * depth + i of the
  // CAM, hit, candidate, hold and forward vectors; its index there is {c, i}.
  localparam int unsigned NRQ = NCH * RQD;
  localparam int unsigned NWQ = NCH * WQD;
  localparam int unsigned WQX_W = $clog2(NWQ);
  localparam int unsigned FWD_WAIT_SLOTS = 8;
  localparam int unsigned OP_CRED_W = $clog2(WBUF_OP_CREDITS + 1);
  localparam int unsigned WQ_CRED_W = $clog2(WQD + 1);
  localparam int unsigned FWD_CRED_W = $clog2(FWD_WAIT_SLOTS + 1);

  if (!cfg_ok(
          CFG
      ) || (WBUF_OP_CREDITS < 2) || ((WBUF_OP_CREDITS & (WBUF_OP_CREDITS - 1)) != 0) ||
          (NCH > 2) || (WQX_W != CFG.WQ_IDX_W + NCH - 1)) begin : g_cfg_check
    $error("ard_arb: unsupported configuration or write-buffer credit count");
  end

  // Request header (every request) and write payload (writes only).
  typedef struct packed {
    logic                       is_wr;
    logic                       is_weak;   // maintenance write that yields to any same-line write
    logic [CFG.PORT_W-1:0]      port;
    line_addr_t                 addr;
    logic [LINE_ADDR_PAR_W-1:0] addr_par;
    logic [AXI_QOS_W-1:0]       qos;
    logic [CFG.SLOT_W-1:0]      slot;   // reads: reorder-buffer slot
  } req_hdr_t;

  typedef struct packed {
    logic [CFG.LINE_W-1:0]     data;
    logic [CFG.LINE_BYTES-1:0] mask;
    logic [CFG.LINE_BYTES-1:0] par;
    logic                      poison;
  } wr_payload_t;

  // Channel of a line, one-hot: the channel-select bit (CH_SEL_BIT) with two channels, else
  // channel 0 (bit 31 is then the reserved bit, always 0).
  function automatic logic [NCH-1:0] ch_oh(input line_addr_t addr);
    logic [LINE_ADDR_W-1:0] bits;
    logic [NCH-1:0] oh;
    bits = addr;
    for (int c = 0; c < NCH; c++) begin
      oh[c] = (NCH == 1) || (bits[CH_SEL_BIT] == c[0]);
    end
    return oh;
  endfunction

  // The line belongs to the channel of index ch (assertions; at most two channels).
  function automatic logic in_ch(input line_addr_t addr, input logic ch);
    logic [LINE_ADDR_W-1:0] bits;
    bits = addr;
    return (NCH == 1) || (bits[CH_SEL_BIT] == ch);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Queue views and retire pulses as one-hot masks over the entries of all channels
  // ---------------------------------------------------------------------------------------------
  logic [NRQ-1:0] rq_retire;
  logic [NWQ-1:0] wq_retire;
  logic [NRQ-1:0] rq_valid_x;
  logic [NWQ-1:0] wq_valid_x;
  logic [NWQ-1:0] wq_issued_x;

  assign rq_valid_x  = i_rq_valid;
  assign wq_valid_x  = i_wq_valid;
  assign wq_issued_x = i_wq_issued;

  always_comb begin : p_retire
    rq_retire = '0;
    wq_retire = '0;
    for (int c = 0; c < NCH; c++) begin
      if (i_rq_retire_valid[c]) rq_retire[c*RQD+32'(i_rq_retire_idx[c])] = 1'b1;
      if (i_wq_retire_valid[c]) wq_retire[c*WQD+32'(i_wq_retire_idx[c])] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Signals between the stages
  // ---------------------------------------------------------------------------------------------
  // Grant stage
  logic                          gnt_valid;
  logic                          gnt_wr;
  logic [NCH-1:0]                gnt_ch;
  req_hdr_t                      gnt_hdr;
  wr_payload_t                   gnt_wdat;
  excl_req_t                     gnt_excl;
  logic                          grant_en;
  logic [NP-1:0]                 excl_wr_block;
  logic                          excl_drop;
  // Channel flow control
  logic [NCH-1:0]                ch_rd_ok;
  logic [NCH-1:0]                ch_wr_ok;
  logic [NCH-1:0]                op_cred_ok;
  logic [NCH-1:0][OP_CRED_W-1:0] op_cred;      // free credits (assertions)
  logic [NCH-1:0][OP_CRED_W-1:0] op_ops;       // operations outstanding (assertions)
  logic [NCH-1:0][WQ_CRED_W-1:0] wq_cred;      // free write-queue credits (assertions)
  logic [NCH-1:0][FWD_CRED_W-1:0] fwd_cred;    // free wait-slot credits (assertions)
  logic [NCH-1:0][2:0]           rd_in_stage;  // the channel's reads in stages C, R, D
  logic [NCH-1:0][2:0]           wr_in_stage;  // the channel's writes in stages C, R, D
  logic [NWQ-1:0]                op_busy_r;
  logic [NWQ-1:0]                op_busy_nxt;
  // Compare and reduce stages
  logic                          cmp_vld;
  logic                          cmp_fast;
  logic                          cmp_first;
  req_hdr_t                      cmp_hdr;
  logic [NCH-1:0]                cmp_ch;
  logic                          cmp_xdrop;
  logic                          fast_ins;
  logic [NWQ-1:0]                cam_wr_cand;
  logic [NWQ-1:0]                cmp_wr_cand;
  logic                          red_vld;
  logic                          red_xdrop;
  req_hdr_t                      red_hdr;
  wr_payload_t                   red_wdat;
  logic [NCH-1:0]                red_ch;
  logic [NRQ-1:0]                red_rd_hits;
  logic [NWQ-1:0]                red_wr_hits;
  logic [NWQ-1:0]                red_wr_cand;
  logic [NWQ-1:0]                red_wr_cand_r;
  // Decide stage
  logic                          advance;
  logic                          dec_vld;
  logic                          dec_xdrop;
  // verilator lint_off UNUSEDSIGNAL
  // (stage D's header reaches the forward slots and the bypass; its other fields are used in
  // ard_arb_dec)
  req_hdr_t                      dec_hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic [NCH-1:0]                dec_ch;
  logic                          dec_is_rd;
  logic                          dec_is_wr;
  logic                          dec_done;
  logic                          dec_rd_fwd;
  logic                          dec_wr_merge;
  logic                          dec_wr_drop;
  logic [NWQ-1:0]                dec_cand;
  logic [CFG.WQ_IDX_W-1:0]       dec_cand_lidx;
  logic [NRQ-1:0]                dec_rd_hits_r;
  logic [NWQ-1:0]                dec_wr_hits_r;
  logic [NWQ-1:0]                dec_wr_cand_r;
  logic [WQX_W-1:0]              dec_cand_idx_r;
  logic                          byp_wr;
  logic [NWQ-1:0]                byp_wr_entry;
  logic                          byp_rd;
  logic [NRQ-1:0]                byp_rd_entry;
  // Forward wait slots
  logic [NCH-1:0]                fwd_full;
  logic [NCH-1:0][FWD_WAIT_SLOTS-1:0] fwd_slot_vld;
  logic [NWQ-1:0]                fwd_commit;
  logic [NWQ-1:0]                fwd_commit_nxt;

  assign red_ch = ch_oh(red_hdr.addr);

  // ---------------------------------------------------------------------------------------------
  // Channel flow control and write-buffer operation credits, one set per channel
  // ---------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NCH; c++) begin : g_ch
    assign rd_in_stage[c] = {dec_is_rd && dec_ch[c], red_vld && !red_hdr.is_wr && red_ch[c],
                             cmp_vld && !cmp_hdr.is_wr && cmp_ch[c]};
    assign wr_in_stage[c] = {dec_is_wr && dec_ch[c], red_vld && red_hdr.is_wr && red_ch[c],
                             cmp_vld && cmp_hdr.is_wr && cmp_ch[c]};

    ard_arb_opcred #(
      .CFG(CFG)
    ) u_opcred (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_take        (gnt_valid && gnt_wr && gnt_ch[c]),
      .i_drop        (dec_wr_drop && dec_ch[c]),
      .o_cred_ok     (op_cred_ok[c]),
      .o_cred        (op_cred[c]),
      .o_ops         (op_ops[c]),
      .i_op_valid    (o_wb_op_valid[c]),
      .i_op_idx      (o_wb_op_idx[c]),
      .i_op_done     (i_wb_op_done[c]),
      .o_op_busy     (op_busy_r[c*WQD+:WQD]),
      .o_op_busy_nxt (op_busy_nxt[c*WQD+:WQD])
    );

    ard_arb_chfc #(
      .CFG        (CFG),
      .WAIT_SLOTS (FWD_WAIT_SLOTS)
    ) u_chfc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_admit_hold  (i_admit_hold[c]),
      .i_rq_count    (i_rq_count[c]),
      .i_rq_rsv      (i_rq_rsv),
      .i_op_cred_ok  (op_cred_ok[c]),
      .i_rd_gnt      (gnt_valid && !gnt_wr && gnt_ch[c]),
      .i_wr_gnt      (gnt_valid && gnt_wr && gnt_ch[c]),
      .i_rd_in_stage (rd_in_stage[c]),
      .i_rd_ins      (o_rq_ins_valid[c]),
      .i_fwd_sent    (o_fwd_valid[c]),
      .i_wr_no_entry ((dec_wr_merge || dec_wr_drop) && dec_ch[c]),
      .i_wq_retire   (i_wq_retire_valid[c]),
      .o_rd_ok       (ch_rd_ok[c]),
      .o_wr_ok       (ch_wr_ok[c]),
      .o_wq_cred     (wq_cred[c]),
      .o_fwd_cred    (fwd_cred[c])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Grant stage (G) and exclusive monitor (its stage M is the request's first cycle in C)
  // ---------------------------------------------------------------------------------------------
  ard_arb_gstage #(
    .CFG    (CFG),
    .HDR_T  (req_hdr_t),
    .WDAT_T (wr_payload_t)
  ) u_gstage (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_qos           (i_qos),
    .i_rd_valid      (i_rd_valid),
    .o_rd_ready      (o_rd_ready),
    .i_rd_addr       (i_rd_addr),
    .i_rd_addr_par   (i_rd_addr_par),
    .i_rd_slot       (i_rd_slot),
    .i_rd_qos        (i_rd_qos),
    .i_rd_excl       (i_rd_excl),
    .i_wr_valid      (i_wr_valid),
    .o_wr_ready      (o_wr_ready),
    .i_wr_addr       (i_wr_addr),
    .i_wr_addr_par   (i_wr_addr_par),
    .i_wr_qos        (i_wr_qos),
    .i_wr_data       (i_wr_data),
    .i_wr_mask       (i_wr_mask),
    .i_wr_par        (i_wr_par),
    .i_wr_poison     (i_wr_poison),
    .i_wr_excl       (i_wr_excl),
    .i_mw_valid      (i_mw_valid),
    .o_mw_ready      (o_mw_ready),
    .i_mw_addr       (i_mw_addr),
    .i_mw_addr_par   (i_mw_addr_par),
    .i_mw_data       (i_mw_data),
    .i_mw_par        (i_mw_par),
    .i_mw_poison     (i_mw_poison),
    .i_mw_weak       (i_mw_weak),
    .i_port_hold     (i_port_hold),
    .i_rd_ok         (ch_rd_ok),
    .i_wr_ok         (ch_wr_ok),
    .i_excl_wr_block (excl_wr_block),
    .i_enable        (grant_en),
    .o_gnt_valid     (gnt_valid),
    .o_gnt_wr        (gnt_wr),
    .o_gnt_ch        (gnt_ch),
    .o_gnt_hdr       (gnt_hdr),
    .o_gnt_wdat      (gnt_wdat),
    .o_gnt_excl      (gnt_excl)
  );

  ard_arb_excl #(
    .CFG(CFG)
  ) u_excl (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_gnt_valid  (gnt_valid),
    .i_gnt_wr     (gnt_hdr.is_wr),
    .i_gnt_weak   (gnt_hdr.is_weak),
    .i_gnt_port   (gnt_hdr.port),
    .i_gnt_addr   (gnt_hdr.addr),
    .i_gnt_excl   (gnt_excl),
    .i_wr_addr    (i_wr_addr),
    .o_wr_block   (excl_wr_block),
    .o_drop       (excl_drop),
    .o_resp_valid (o_excl_resp_valid),
    .o_resp_ok    (o_excl_resp_ok),
    .o_pass       (o_excl_pass),
    .o_fail       (o_excl_fail)
  );

  // ---------------------------------------------------------------------------------------------
  // Compare (C) and reduce (R) stages
  // ---------------------------------------------------------------------------------------------
  ard_arb_cmp #(
    .CFG    (CFG),
    .HDR_T  (req_hdr_t),
    .WDAT_T (wr_payload_t)
  ) u_cmp (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_gnt_valid     (gnt_valid),
    .i_gnt_wr        (gnt_wr),
    .i_gnt_hdr       (gnt_hdr),
    .i_gnt_wdat      (gnt_wdat),
    .o_grant_en      (grant_en),
    .i_excl_drop     (excl_drop),
    .i_rq_valid      (i_rq_valid),
    .i_rq_addr       (i_rq_addr),
    .i_rq_alloc_ok   (i_rq_alloc_ok),
    .i_wq_valid      (i_wq_valid),
    .i_wq_addr       (i_wq_addr),
    .i_wq_youngest   (i_wq_youngest),
    .i_rq_retire     (rq_retire),
    .i_wq_retire     (wq_retire),
    .i_advance       (advance),
    .i_dec_vld       (dec_vld),
    .i_dec_addr      (dec_hdr.addr),
    .i_byp_wr        (byp_wr),
    .i_byp_wr_entry  (byp_wr_entry),
    .i_byp_rd        (byp_rd),
    .i_byp_rd_entry  (byp_rd_entry),
    .o_cmp_vld       (cmp_vld),
    .o_cmp_fast      (cmp_fast),
    .o_cmp_first     (cmp_first),
    .o_cmp_hdr       (cmp_hdr),
    .o_cmp_ch        (cmp_ch),
    .o_cmp_xdrop     (cmp_xdrop),
    .o_fast_ins      (fast_ins),
    .o_cam_wr_cand   (cam_wr_cand),
    .o_cmp_wr_cand   (cmp_wr_cand),
    .o_red_vld       (red_vld),
    .o_red_xdrop     (red_xdrop),
    .o_red_hdr       (red_hdr),
    .o_red_wdat      (red_wdat),
    .o_red_rd_hits   (red_rd_hits),
    .o_red_wr_hits   (red_wr_hits),
    .o_red_wr_cand   (red_wr_cand),
    .o_red_wr_cand_r (red_wr_cand_r)
  );

  // ---------------------------------------------------------------------------------------------
  // Decide stage (D)
  // ---------------------------------------------------------------------------------------------
  ard_arb_dec #(
    .CFG    (CFG),
    .HDR_T  (req_hdr_t),
    .WDAT_T (wr_payload_t)
  ) u_dec (
    .i_clk                    (i_clk),
    .i_rst_n                  (i_rst_n),
    .i_red_vld                (red_vld),
    .i_red_xdrop              (red_xdrop),
    .i_red_hdr                (red_hdr),
    .i_red_wdat               (red_wdat),
    .i_red_rd_hits            (red_rd_hits),
    .i_red_wr_hits            (red_wr_hits),
    .i_red_wr_cand            (red_wr_cand),
    .i_fast_ins               (fast_ins),
    .i_cmp_ch                 (cmp_ch),
    .i_cmp_hdr                (cmp_hdr),
    .i_rq_alloc_ok            (i_rq_alloc_ok),
    .i_rq_alloc_idx           (i_rq_alloc_idx),
    .i_wq_alloc_ok            (i_wq_alloc_ok),
    .i_wq_alloc_idx           (i_wq_alloc_idx),
    .i_wq_issued              (wq_issued_x),
    .i_rq_retire              (rq_retire),
    .i_wq_retire              (wq_retire),
    .i_fwd_full               (fwd_full),
    .i_fwd_commit             (fwd_commit),
    .o_advance                (advance),
    .o_dec_vld                (dec_vld),
    .o_dec_xdrop              (dec_xdrop),
    .o_dec_hdr                (dec_hdr),
    .o_dec_ch                 (dec_ch),
    .o_dec_is_rd              (dec_is_rd),
    .o_dec_is_wr              (dec_is_wr),
    .o_dec_done               (dec_done),
    .o_dec_rd_fwd             (dec_rd_fwd),
    .o_dec_wr_merge           (dec_wr_merge),
    .o_dec_wr_drop            (dec_wr_drop),
    .o_dec_cand               (dec_cand),
    .o_dec_cand_lidx          (dec_cand_lidx),
    .o_dec_rd_hits_r          (dec_rd_hits_r),
    .o_dec_wr_hits_r          (dec_wr_hits_r),
    .o_dec_wr_cand_r          (dec_wr_cand_r),
    .o_dec_cand_idx_r         (dec_cand_idx_r),
    .o_byp_wr                 (byp_wr),
    .o_byp_wr_entry           (byp_wr_entry),
    .o_byp_rd                 (byp_rd),
    .o_byp_rd_entry           (byp_rd_entry),
    .o_mw_drop                (o_mw_drop),
    .o_wr_done                (o_wr_done),
    .o_wr_snoop_valid         (o_wr_snoop_valid),
    .o_wr_snoop_addr          (o_wr_snoop_addr),
    .o_rq_ins_valid           (o_rq_ins_valid),
    .o_rq_ins_addr            (o_rq_ins_addr),
    .o_rq_ins_addr_par        (o_rq_ins_addr_par),
    .o_rq_ins_port            (o_rq_ins_port),
    .o_rq_ins_slot            (o_rq_ins_slot),
    .o_rq_ins_qos             (o_rq_ins_qos),
    .o_wq_ins_valid           (o_wq_ins_valid),
    .o_wq_ins_addr            (o_wq_ins_addr),
    .o_wq_ins_addr_par        (o_wq_ins_addr_par),
    .o_wq_ins_port            (o_wq_ins_port),
    .o_wq_ins_qos             (o_wq_ins_qos),
    .o_wq_ins_whole           (o_wq_ins_whole),
    .o_wq_ins_rd_wait         (o_wq_ins_rd_wait),
    .o_wq_ins_wr_wait         (o_wq_ins_wr_wait),
    .o_wq_ins_supersede_valid (o_wq_ins_supersede_valid),
    .o_wq_ins_supersede_idx   (o_wq_ins_supersede_idx),
    .o_wq_merge_valid         (o_wq_merge_valid),
    .o_wq_merge_idx           (o_wq_merge_idx),
    .o_wb_op_valid            (o_wb_op_valid),
    .o_wb_op_idx              (o_wb_op_idx),
    .o_wb_op_merge            (o_wb_op_merge),
    .o_wb_op_data             (o_wb_op_data),
    .o_wb_op_mask             (o_wb_op_mask),
    .o_wb_op_par              (o_wb_op_par),
    .o_wb_op_addr_par         (o_wb_op_addr_par),
    .o_wb_op_poison           (o_wb_op_poison)
  );

  // ---------------------------------------------------------------------------------------------
  // Forward wait slots and forwarding requests: one set of wait slots and forwarding credits per
  // channel; a read forwards only from a write entry of its own channel.
  // ---------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NCH; c++) begin : g_fwd
    ard_arb_fwd #(
      .CFG        (CFG),
      .WAIT_SLOTS (FWD_WAIT_SLOTS)
    ) u_fwd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ins_valid  (dec_rd_fwd && dec_ch[c]),
      .i_ins_idx    (dec_cand_lidx),
      .i_ins_port   (dec_hdr.port),
      .i_ins_slot   (dec_hdr.slot),
      .o_full       (fwd_full[c]),
      .o_slot_vld   (fwd_slot_vld[c]),
      .i_wq_whole   (i_wq_whole[c]),
      .i_op_busy    (op_busy_r[c*WQD+:WQD]),
      .o_commit     (fwd_commit[c*WQD+:WQD]),
      .o_commit_nxt (fwd_commit_nxt[c*WQD+:WQD]),
      .o_fwd_valid  (o_fwd_valid[c]),
      .o_fwd_idx    (o_fwd_idx[c]),
      .o_fwd_port   (o_fwd_port[c]),
      .o_fwd_slot   (o_fwd_slot[c]),
      .i_fwd_done   (i_fwd_done[c])
    );
  end

  assign o_fwd_event = |o_fwd_valid;

  // ---------------------------------------------------------------------------------------------
  // Hold and forward-pending vectors
  // ---------------------------------------------------------------------------------------------
  ard_arb_hold #(
    .NWQ(NWQ)
  ) u_hold (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_op_busy_nxt    (op_busy_nxt),
    .i_fwd_commit_nxt (fwd_commit_nxt),
    .i_cmp_vld        (cmp_vld),
    .i_cmp_wr         (cmp_hdr.is_wr),
    .i_cmp_no_merge   (cmp_hdr.is_weak || cmp_xdrop),
    .i_cmp_wr_cand    (cmp_wr_cand),
    .i_red_vld        (red_vld),
    .i_red_wr         (red_hdr.is_wr),
    .i_red_no_merge   (red_hdr.is_weak || red_xdrop),
    .i_red_wr_cand    (red_wr_cand),
    .i_dec_rd_wait    (dec_is_rd && !dec_done),
    .i_dec_cand       (dec_cand),
    .o_wq_hold        (o_wq_hold),
    .o_wq_fwd_pending (o_wq_fwd_pending)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions across the sub-units
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [NWQ-1:0] hold_r;           // o_wq_hold
  logic [NWQ-1:0] hold_prev_r;      // o_wq_hold of the previous cycle
  logic [NWQ-1:0] wq_valid_prev_r;  // i_wq_valid of the previous cycle
  logic [NWQ-1:0] merge_vec;        // the entry merged into this cycle (one-hot or zero)
  logic [NWQ-1:0] fwd_from_vec;     // the entries forwarded from this cycle
  logic [NWQ-1:0] wq_retire_pend;   // retiring entries that a forward still needs

  // Entries of the channel given one-hot.
  function automatic logic [NWQ-1:0] ch_mask_wq(input logic [NCH-1:0] ch);
    logic [NWQ-1:0] m;
    for (int c = 0; c < NCH; c++) m[c*WQD+:WQD] = {WQD{ch[c]}};
    return m;
  endfunction

  function automatic logic [NRQ-1:0] ch_mask_rq(input logic [NCH-1:0] ch);
    logic [NRQ-1:0] m;
    for (int c = 0; c < NCH; c++) m[c*RQD+:RQD] = {RQD{ch[c]}};
    return m;
  endfunction

  assign hold_r = o_wq_hold;

  always_ff @(posedge i_clk) begin : p_sva_prev
    hold_prev_r     <= hold_r;
    wq_valid_prev_r <= wq_valid_x;
  end

  always_comb begin : p_sva_vec
    merge_vec    = '0;
    fwd_from_vec = '0;
    for (int c = 0; c < NCH; c++) begin
      if (o_wq_merge_valid[c]) merge_vec[c*WQD+32'(o_wq_merge_idx[c])] = 1'b1;
      if (o_fwd_valid[c]) fwd_from_vec[c*WQD+32'(o_fwd_idx[c])] = 1'b1;
    end
    wq_retire_pend = wq_retire & o_wq_fwd_pending;
  end

  // One insert, merge or write-buffer operation per cycle over all channels (one grant per
  // cycle).
  a_ins_one_ch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_rq_ins_valid
  ) && $onehot0(
      o_wq_ins_valid | o_wq_merge_valid
  ) && $onehot0(
      o_wb_op_valid
  ));
  a_fast_no_dec_wr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cmp_vld && cmp_fast) |-> !dec_is_wr);
  a_merge_unissued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (merge_vec & ~(wq_valid_x & ~wq_issued_x)) == '0);
  a_merge_no_fwd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (merge_vec & fwd_commit) == '0);
  a_merge_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (merge_vec & ~hold_r) == '0);
  // The hold was visible in the previous cycle too, unless the entry was not yet in the queue.
  a_merge_held_before :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (merge_vec & wq_valid_prev_r & ~hold_prev_r) == '0);
  a_op_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (op_busy_r & ~hold_r) == '0);
  for (genvar c = 0; c < NCH; c++) begin : g_ch_sva
    logic mw_in_ch;

    assign mw_in_ch = in_ch(i_mw_addr[c], 1'(c));

    // Operation credits of the channel: every one not free is held by a write of the channel
    // in stage C, R or D or by its outstanding operations.
    a_op_cred_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(op_ops[c]) + 32'($countones(wr_in_stage[c])) == WBUF_OP_CREDITS - 32'(op_cred[c]));
    // Write-queue credits: free entries less the channel's writes in stages C, R and D (each
    // may still need an entry), exactly.
    a_wq_cred_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(wq_cred[c]) + 32'($countones(wr_in_stage[c])) + 32'($countones(i_wq_valid[c])) == WQD);
    // Wait-slot credits: free slots less the channel's reads in stages C, R and D and the slot
    // that sent its forward in the previous cycle (its credit returns in this one).
    a_fwd_cred_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(fwd_cred[c]) + 32'($countones(rd_in_stage[c])) + 32'(o_fwd_valid[c]) +
      32'($countones(fwd_slot_vld[c])) == FWD_WAIT_SLOTS);
    // Every entry of a channel's queues belongs to that channel.
    for (genvar i = 0; i < RQD; i++) begin : g_rq_ch
      logic entry_ch;
      assign entry_ch = in_ch(i_rq_addr[c][i], 1'(c));
      a_rq_entry_ch :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rq_valid[c][i] |-> entry_ch);
    end
    for (genvar i = 0; i < WQD; i++) begin : g_wq_ch
      logic entry_ch;
      assign entry_ch = in_ch(i_wq_addr[c][i], 1'(c));
      a_wq_entry_ch :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wq_valid[c][i] |-> entry_ch);
    end
    // A maintenance write asks its own channel.
    a_mw_own_ch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mw_valid[c] |-> mw_in_ch);
    // Stage R's channel (used for the credit counts) is that of its line.
    a_red_ch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) red_vld |-> $onehot(red_ch));
  end
  // The candidate vectors are datapath registers without reset: checked only where valid.
  a_cand_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!cmp_vld || $onehot0(
      cam_wr_cand
  )) && (!red_vld || $onehot0(
      red_wr_cand_r
  )) && (!dec_vld || $onehot0(
      dec_wr_cand_r
  )));
  // No hit, candidate or hazard crosses channels: the hits of stage D lie in its channel.
  a_hits_own_ch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dec_vld |-> ((((dec_wr_hits_r | dec_wr_cand_r) & ~ch_mask_wq(
      dec_ch
  )) == '0) && ((dec_rd_hits_r & ~ch_mask_rq(
      dec_ch
  )) == '0)));
  a_cand_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (dec_vld && (dec_cand != '0)) |-> (wq_valid_x[dec_cand_idx_r] && dec_cand[dec_cand_idx_r]));
  a_no_retire_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_retire_pend == '0);
  a_wq_retire_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wq_retire & ~wq_valid_x) == '0);
  a_rq_retire_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rq_retire & ~rq_valid_x) == '0);
  a_fwd_from_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fwd_from_vec & ~wq_valid_x) == '0);
  a_dec_xdrop_wr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (dec_vld && dec_xdrop) |-> dec_is_wr);
  a_cmp_first_vld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmp_first |-> cmp_vld);
`endif

endmodule
