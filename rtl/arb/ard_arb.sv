// ard_arb: collision and QoS arbiter over the line requests of all ports.
// Function: one grant per cycle over the ports' read and write line requests (AxQOS plus port
// priority, aging, per-port bandwidth credits); CAM over the read- and write-queue line
// addresses of every channel with an in-flight bypass; read after write is forwarded from the
// write buffer, write to an unissued same-line write is merged, other same-line conflicts get
// hazard (wait) vectors. Grant order is the memory order for overlapping lines; the exclusive
// monitor (ard_arb_excl) sees every grant in that order and drops the lines of a failing
// exclusive write. With CFG.NUM_CH = 2 (server-ddr5) each line goes to the queues and write
// buffer of its channel (CH_SEL_BIT, bit 31 of the controller line address); hazards, merges
// and forwards stay in a channel.
// Pipeline: grant (g), compare (g+1), reduce (g+2), decide (g+3); a read granted while no
// write entry or write request exists skips the CAM and is inserted in g+1 (idle bypass).
// Latency: see doc/units/arb.rst (idle read: grant to read-queue insert within 2 cycles).
// Handshakes: port requests valid/ready; queue inserts use the queues' alloc_ok/alloc_idx of the
// same cycle; write-buffer operations and forwarding requests are credit based per channel
// (WBUF_OP_CREDITS, FWD_CREDITS; one credit returns per done pulse). A write is granted only
// with a free operation credit of its channel; a full queue or full forward slots of the
// channel in stage D stall the pipeline (for both channels).
module ard_arb
  import ard_pkg::*;
  import ard_ecc_pkg::*;
  import ard_csr_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                                          i_clk,
  input  logic                                          i_rst_n,
  input  qos_cfg_t                                      i_qos,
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
  localparam int unsigned NREQ = 2 * NP;
  localparam int unsigned NCH = CFG.NUM_CH;
  localparam int unsigned RQD = CFG.RDQ_DEPTH;
  localparam int unsigned WQD = CFG.WRQ_DEPTH;
  // Entries of all channels side by side: entry i of channel c is element c * depth + i of the
  // CAM, hit, candidate, hold and forward vectors; its index there is {c, i}.
  localparam int unsigned NRQ = NCH * RQD;
  localparam int unsigned NWQ = NCH * WQD;
  localparam int unsigned RQX_W = $clog2(NRQ);
  localparam int unsigned WQX_W = $clog2(NWQ);
  localparam int unsigned FWD_WAIT_SLOTS = 8;
  localparam int unsigned OP_CRED_W = $clog2(WBUF_OP_CREDITS + 1);
  localparam int unsigned MW_AGE_W = 4;  // a maintenance write waits at most 2**MW_AGE_W - 1

  if (!cfg_ok(
          CFG
      ) || (WBUF_OP_CREDITS < 2) || ((WBUF_OP_CREDITS & (WBUF_OP_CREDITS - 1)) != 0) || (NCH > 2) ||
          (RQX_W != CFG.RQ_IDX_W + NCH - 1) ||
          (WQX_W != CFG.WQ_IDX_W + NCH - 1)) begin : g_cfg_check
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

  // Channel of a line address, one-hot: the channel-select bit with two channels, else channel 0
  // (bit 31 is then the reserved bit, always 0).
  function automatic logic [NCH-1:0] ch_onehot(input line_addr_t addr);
    logic [LINE_ADDR_W-1:0] bits;
    logic [NCH-1:0] oh;
    bits = addr;
    for (int c = 0; c < NCH; c++) begin
      oh[c] = (NCH == 1) || (bits[CH_SEL_BIT] == c[0]);
    end
    return oh;
  endfunction

  // The line address belongs to the channel of index ch (assertions; at most two channels).
  function automatic logic in_ch(input line_addr_t addr, input logic ch);
    logic [LINE_ADDR_W-1:0] bits;
    bits = addr;
    return (NCH == 1) || (bits[CH_SEL_BIT] == ch);
  endfunction

  // Channel-side index {c, i} of entry i of the channel given one-hot.
  function automatic logic [WQX_W-1:0] wq_xidx(input logic [NCH-1:0] ch,
                                               input logic [CFG.WQ_IDX_W-1:0] idx);
    logic [WQX_W-1:0] x;
    x = WQX_W'(idx);
    for (int c = 0; c < NCH; c++) begin
      if (ch[c]) x = x | WQX_W'(c * WQD);
    end
    return x;
  endfunction

  function automatic logic [RQX_W-1:0] rq_xidx(input logic [NCH-1:0] ch,
                                               input logic [CFG.RQ_IDX_W-1:0] idx);
    logic [RQX_W-1:0] x;
    x = RQX_W'(idx);
    for (int c = 0; c < NCH; c++) begin
      if (ch[c]) x = x | RQX_W'(c * RQD);
    end
    return x;
  endfunction

  function automatic logic [NWQ-1:0] wq_onehot(input logic [WQX_W-1:0] idx);
    logic [NWQ-1:0] vec;
    vec      = '0;
    vec[idx] = 1'b1;
    return vec;
  endfunction

  function automatic logic [NRQ-1:0] rq_onehot(input logic [RQX_W-1:0] idx);
    logic [NRQ-1:0] vec;
    vec      = '0;
    vec[idx] = 1'b1;
    return vec;
  endfunction

  // One-hot to index: OR of the indices of the set bits (no priority chain).
  function automatic logic [WQX_W-1:0] wq_encode(input logic [NWQ-1:0] vec);
    logic [WQX_W-1:0] idx;
    idx = '0;
    for (int i = 0; i < NWQ; i++) begin
      if (vec[i]) begin
        idx = idx | WQX_W'(i);
      end
    end
    return idx;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Declarations of the pipeline state
  // ---------------------------------------------------------------------------------------------
  // Compare stage (C)
  logic        cmp_vld_r;
  logic        cmp_fast_r;      // idle-bypass read: inserted from this stage
  logic        cmp_first_r;     // first cycle in this stage (the monitor's stage M)
  logic        cmp_xdrop_r;     // failing exclusive write line: dropped in stage D
  logic        cmp_xdrop;
  req_hdr_t    cmp_hdr_r;
  wr_payload_t cmp_wdat_r;
  // Reduce stage (R)
  logic        red_vld_r;
  logic        red_xdrop_r;
  req_hdr_t    red_hdr_r;
  wr_payload_t red_wdat_r;
  logic [NRQ-1:0] red_rd_hits_r;
  logic [NWQ-1:0] red_wr_hits_r;
  logic [NWQ-1:0] red_wr_cand_r;
  // Decide stage (D)
  logic        dec_vld_r;
  logic        dec_xdrop_r;
  req_hdr_t    dec_hdr_r;
  wr_payload_t dec_wdat_r;
  logic [NRQ-1:0] dec_rd_hits_r;
  logic [NWQ-1:0] dec_wr_hits_r;
  logic [NWQ-1:0] dec_wr_cand_r;
  logic [WQX_W-1:0] dec_cand_idx_r;  // {channel, entry}
  logic        dec_nomerge_r;   // the merge was given up; never merge later

  // Retire pulses as one-hot masks over the entries of all channels
  logic [NRQ-1:0] rq_retire;
  logic [NWQ-1:0] wq_retire;
  // The queue views side by side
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
  // Write-buffer operation credits of each channel (taken at the grant of a write) and
  // outstanding operations
  // ---------------------------------------------------------------------------------------------
  logic [NCH-1:0]                 op_cred_ok;
  logic [NCH-1:0][OP_CRED_W-1:0]  op_cred;      // free credits (assertions)
  logic [NCH-1:0][OP_CRED_W-1:0]  op_ops;       // operations outstanding (assertions)
  logic                           wr_granted;
  logic [NCH-1:0]                 gnt_ch;       // channel of the granted request
  logic                           dec_wr_drop;  // weak write dropped: credit back
  logic [NCH-1:0]                 dec_ch;       // channel of the request in stage D
  logic [NWQ-1:0]                 op_busy_r;
  logic [NWQ-1:0]                 op_busy_nxt;

  for (genvar c = 0; c < NCH; c++) begin : g_opcred
    ard_arb_opcred #(
      .CFG(CFG)
    ) u_opcred (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_take        (wr_granted && gnt_ch[c]),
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
  end

  // ---------------------------------------------------------------------------------------------
  // Grant stage (G)
  // ---------------------------------------------------------------------------------------------
  logic [NREQ-1:0]                req_elig;
  logic [NREQ-1:0]                req_wait;
  logic [NREQ-1:0][AXI_QOS_W-1:0] req_qos;
  logic [NREQ-1:0]                gnt;
  logic                           gnt_valid;       // a port or maintenance request granted
  logic                           port_gnt_valid;
  logic                           grant_en;
  logic                           advance;    // stages C (slow), R and D move on
  logic                           cmp_leave;  // stage C is free after this cycle
  logic [NP-1:0]                  excl_wr_block;
  logic                           fast_ins;   // idle-bypass read inserted from stage C
  logic                           fast_ok;
  req_hdr_t                       gnt_hdr;
  wr_payload_t                    gnt_wdat;

  // A write is eligible only with a free operation credit of its channel, so stage D never
  // waits for one. i_port_hold (ECC initialization of any channel) keeps every port request
  // waiting. A port write to a line locked by another port's exclusive write waits
  // (ard_arb_excl).
  logic [NP-1:0] wr_cred_ok;
  logic          port_hold;

  always_comb begin : p_wr_cred_ok
    for (int p = 0; p < NP; p++) begin
      wr_cred_ok[p] = |(ch_onehot(i_wr_addr[p]) & op_cred_ok);
    end
  end

  assign port_hold = |i_port_hold;
  assign req_elig = {i_wr_valid & wr_cred_ok & ~excl_wr_block, i_rd_valid} &
      {NREQ{!port_hold}};
  assign req_wait = {i_wr_valid, i_rd_valid};
  assign req_qos  = {i_wr_qos, i_rd_qos};

  // The idle-bypass read leaves stage C when its channel's read queue takes it.
  logic [NCH-1:0] cmp_ch;
  logic           cmp_rq_alloc_ok;

  assign cmp_ch          = ch_onehot(cmp_hdr_r.addr);
  assign cmp_rq_alloc_ok = |(cmp_ch & i_rq_alloc_ok);
  assign cmp_leave       = cmp_fast_r ? cmp_rq_alloc_ok : advance;
  assign grant_en        = !cmp_vld_r || cmp_leave;

  // Maintenance write of a channel: granted in place of the ports when no port request is
  // eligible, when its channel holds the ports, or once it has waited 2**MW_AGE_W - 1 cycles
  // (so a port load cannot starve it); it takes an operation credit of its channel like a port
  // write. With two channels asking, the one not taken last goes first.
  logic [NCH-1:0]                mw_cand;    // valid, with a credit of its channel
  logic [NCH-1:0]                mw_urgent;  // ports held by its channel, or aged
  logic [NCH-1:0]                mw_pick;    // one-hot among the candidates
  logic [NCH-1:0]                mw_sel;     // granted this cycle (one-hot or zero)
  logic                          mw_take;
  logic                          mw_last_r;  // channel of the last maintenance grant
  logic [NCH-1:0][MW_AGE_W-1:0]  mw_age_r;
  logic [NCH-1:0]                mw_aged;

  always_comb begin : p_mw_cand
    for (int c = 0; c < NCH; c++) begin
      mw_aged[c]   = (mw_age_r[c] == '1);
      mw_cand[c]   = i_mw_valid[c] && op_cred_ok[c];
      mw_urgent[c] = mw_cand[c] && (i_port_hold[c] || mw_aged[c]);
    end
  end

  // Urgent candidates first; between two of the same kind the channel not taken last.
  always_comb begin : p_mw_pick
    logic [NCH-1:0] pool;
    pool    = (mw_urgent != '0) ? mw_urgent : mw_cand;
    mw_pick = pool;
    if (NCH > 1) begin
      if (&pool) mw_pick = mw_last_r ? NCH'(1) : NCH'(2);
    end
  end

  assign mw_take    = grant_en && (mw_cand != '0) && ((mw_urgent != '0) || (req_elig == '0));
  assign mw_sel     = mw_take ? mw_pick : '0;
  assign o_mw_ready = mw_sel;

  always_ff @(posedge i_clk) begin : p_mw_age_reg
    for (int c = 0; c < NCH; c++) begin
      if (!i_rst_n || !i_mw_valid[c] || mw_sel[c]) begin
        mw_age_r[c] <= '0;
      end else if (!mw_aged[c]) begin
        mw_age_r[c] <= mw_age_r[c] + MW_AGE_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin : p_mw_last_reg
    if (!i_rst_n) begin
      mw_last_r <= 1'b0;
    end else if (mw_take) begin
      mw_last_r <= (NCH > 1) && mw_pick[NCH-1];
    end
  end

  ard_arb_grant #(
    .CFG(CFG)
  ) u_grant (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_qos       (i_qos),
    .i_req       (req_elig),
    .i_wait      (req_wait),
    .i_req_qos   (req_qos),
    .i_enable    (grant_en && !mw_take),
    .o_gnt       (gnt),
    .o_gnt_valid (port_gnt_valid)
  );

  assign gnt_valid = port_gnt_valid || mw_take;

  assign o_rd_ready = gnt[NP-1:0];
  assign o_wr_ready = gnt[NREQ-1:NP];
  assign wr_granted = |gnt[NREQ-1:NP] || mw_take;
  assign gnt_ch     = ch_onehot(gnt_hdr.addr);

  // Payload multiplexers (AND-OR over the one-hot grant).
  always_comb begin : p_gnt_hdr
    gnt_hdr       = '0;
    gnt_hdr.is_wr = wr_granted;
    for (int c = 0; c < NCH; c++) begin
      if (mw_sel[c]) begin
        gnt_hdr.is_weak  = i_mw_weak[c];
        gnt_hdr.addr     = i_mw_addr[c];
        gnt_hdr.addr_par = i_mw_addr_par[c];
      end
    end
    for (int p = 0; p < NP; p++) begin
      if (gnt[p]) begin
        gnt_hdr.port     = gnt_hdr.port | CFG.PORT_W'(p);
        gnt_hdr.addr     = gnt_hdr.addr | i_rd_addr[p];
        gnt_hdr.addr_par = gnt_hdr.addr_par | i_rd_addr_par[p];
        gnt_hdr.qos      = gnt_hdr.qos | i_rd_qos[p];
        gnt_hdr.slot     = gnt_hdr.slot | i_rd_slot[p];
      end
      if (gnt[NP+p]) begin
        gnt_hdr.port     = gnt_hdr.port | CFG.PORT_W'(p);
        gnt_hdr.addr     = gnt_hdr.addr | i_wr_addr[p];
        gnt_hdr.addr_par = gnt_hdr.addr_par | i_wr_addr_par[p];
        gnt_hdr.qos      = gnt_hdr.qos | i_wr_qos[p];
      end
    end
  end

  // Exclusive fields of the granted request (zero for maintenance writes).
  excl_req_t gnt_excl;

  always_comb begin : p_gnt_excl
    gnt_excl = '0;
    for (int p = 0; p < NP; p++) begin
      if (gnt[p]) gnt_excl = gnt_excl | i_rd_excl[p];
      if (gnt[NP+p]) gnt_excl = gnt_excl | i_wr_excl[p];
    end
  end

  logic excl_drop;  // the request in its first cycle of stage C is a failing exclusive write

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

  always_comb begin : p_gnt_wdat
    gnt_wdat = '0;
    for (int c = 0; c < NCH; c++) begin
      if (mw_sel[c]) begin
        gnt_wdat.data   = i_mw_data[c];
        gnt_wdat.mask   = '1;
        gnt_wdat.par    = i_mw_par[c];
        gnt_wdat.poison = i_mw_poison[c];
      end
    end
    for (int p = 0; p < NP; p++) begin
      if (gnt[NP+p]) begin
        gnt_wdat.data   = gnt_wdat.data | i_wr_data[p];
        gnt_wdat.mask   = gnt_wdat.mask | i_wr_mask[p];
        gnt_wdat.par    = gnt_wdat.par | i_wr_par[p];
        gnt_wdat.poison = gnt_wdat.poison | i_wr_poison[p];
      end
    end
  end

  // Idle bypass: no write entry, no write and no CAM-path request in the pipeline. Stages R and
  // D are then empty in the next cycle, so the insert from stage C has the read-queue insert
  // port to itself, and no forward or merge can concern the read.
  assign fast_ok = (wq_valid_x == '0) && !(cmp_vld_r && !cmp_fast_r) && !red_vld_r && !dec_vld_r;

  // ---------------------------------------------------------------------------------------------
  // Decide stage (D): decision and outputs
  // ---------------------------------------------------------------------------------------------
  logic [NWQ-1:0] dec_cand;        // youngest same-line write entry, retire masked
  logic           dec_cand_vld;
  logic           dec_is_rd;
  logic           dec_is_wr;
  logic           dec_merge_ok;
  logic           dec_nomerge_nxt;
  logic           dec_rd_fwd;      // read: enter a forward wait slot
  logic           dec_rd_ins;      // read: insert into the read queue
  logic           dec_wr_merge;
  logic           dec_wr_new;
  logic           dec_done;
  logic [NCH-1:0] fwd_full;
  logic           dec_fwd_full;    // the wait slots of the channel of stage D are full
  logic           dec_rq_alloc_ok; // the read queue of the channel of stage D has room
  logic           dec_wq_alloc_ok;
  logic [CFG.RQ_IDX_W-1:0] dec_rq_alloc_idx;
  logic [CFG.WQ_IDX_W-1:0] dec_wq_alloc_idx;
  logic [CFG.WQ_IDX_W-1:0] dec_cand_lidx;  // candidate entry inside its channel
  logic [NWQ-1:0] fwd_commit;      // forwards in wait slots or outstanding (registered)
  logic [NWQ-1:0] fwd_commit_nxt;

  // The channel of stage D selects its queue's free entry and its forward slots.
  assign dec_ch = ch_onehot(dec_hdr_r.addr);

  always_comb begin : p_dec_ch_sel
    dec_fwd_full     = 1'b0;
    dec_rq_alloc_ok  = 1'b0;
    dec_wq_alloc_ok  = 1'b0;
    dec_rq_alloc_idx = '0;
    dec_wq_alloc_idx = '0;
    for (int c = 0; c < NCH; c++) begin
      if (dec_ch[c]) begin
        dec_fwd_full     = dec_fwd_full | fwd_full[c];
        dec_rq_alloc_ok  = dec_rq_alloc_ok | i_rq_alloc_ok[c];
        dec_wq_alloc_ok  = dec_wq_alloc_ok | i_wq_alloc_ok[c];
        dec_rq_alloc_idx = dec_rq_alloc_idx | i_rq_alloc_idx[c];
        dec_wq_alloc_idx = dec_wq_alloc_idx | i_wq_alloc_idx[c];
      end
    end
  end

  assign dec_cand_lidx = dec_cand_idx_r[CFG.WQ_IDX_W-1:0];
  assign dec_cand     = dec_wr_cand_r & ~wq_retire;
  assign dec_cand_vld = |dec_cand;
  assign dec_is_rd    = dec_vld_r && !dec_hdr_r.is_wr;
  assign dec_is_wr    = dec_vld_r && dec_hdr_r.is_wr;

  // Merge only into an unissued entry that older reads do not forward from; younger reads in
  // stages C and R do not count (they are ordered after this write).
  assign dec_merge_ok = dec_cand_vld && !dec_nomerge_r && ((dec_cand & wq_issued_x) == '0)
                     && ((dec_cand & fwd_commit) == '0);
  assign dec_nomerge_nxt = dec_nomerge_r || !dec_merge_ok;

  assign dec_rd_fwd   = dec_is_rd && dec_cand_vld && !dec_fwd_full;
  assign dec_rd_ins   = dec_is_rd && !dec_cand_vld && dec_rq_alloc_ok;
  // A weak write (scrub write-back) is older than every write it meets here, so it yields: it
  // neither merges nor supersedes, and is dropped (its operation credit returns at once).
  // A failing exclusive write line is dropped the same way, whatever the CAM found.
  assign dec_wr_drop  = dec_is_wr && ((dec_hdr_r.is_weak && dec_cand_vld) || dec_xdrop_r);
  assign dec_wr_merge = dec_is_wr && !dec_hdr_r.is_weak && !dec_xdrop_r && dec_merge_ok;
  assign dec_wr_new   = dec_is_wr && !dec_merge_ok && !dec_wr_drop && dec_wq_alloc_ok;
  assign dec_done     = dec_rd_fwd || dec_rd_ins || dec_wr_merge || dec_wr_new || dec_wr_drop;
  // The single point where every granted write line leaves the pipeline, whatever its fate
  // (new entry, merge, weak-write drop, failing-exclusive drop, or a drop reason to come): one
  // per cycle at most, in grant order, reported to the line's channel.
  assign o_mw_drop        = (dec_is_wr && dec_hdr_r.is_weak && dec_cand_vld) ? dec_ch : '0;
  assign o_wr_done        = (dec_is_wr && dec_done) ? dec_ch : '0;
  assign o_wr_snoop_valid = (dec_wr_new || dec_wr_merge) ? dec_ch : '0;
  assign advance      = !dec_vld_r || dec_done;

  assign fast_ins = cmp_vld_r && cmp_fast_r && cmp_rq_alloc_ok;

  // Read-queue insert: from stage C (idle bypass) or stage D, never both (see fast_ok); the
  // payload goes to every channel, the valid to the line's channel only.
  always_comb begin : p_rq_ins
    for (int c = 0; c < NCH; c++) begin
      o_rq_ins_valid[c]    = (fast_ins && cmp_ch[c]) || (dec_rd_ins && dec_ch[c]);
      o_rq_ins_addr[c]     = fast_ins ? cmp_hdr_r.addr : dec_hdr_r.addr;
      o_rq_ins_addr_par[c] = fast_ins ? cmp_hdr_r.addr_par : dec_hdr_r.addr_par;
      o_rq_ins_port[c]     = fast_ins ? cmp_hdr_r.port : dec_hdr_r.port;
      o_rq_ins_slot[c]     = fast_ins ? cmp_hdr_r.slot : dec_hdr_r.slot;
      o_rq_ins_qos[c]      = fast_ins ? cmp_hdr_r.qos : dec_hdr_r.qos;
    end
  end

  // Write-queue insert or merge, and its write-buffer operation, to the line's channel. The
  // wait vectors are those of the channel: the CAM finds no entry of another channel.
  always_comb begin : p_wq_ins
    for (int c = 0; c < NCH; c++) begin
      o_wq_ins_valid[c]           = dec_wr_new && dec_ch[c];
      o_wq_ins_addr[c]            = dec_hdr_r.addr;
      o_wq_ins_addr_par[c]        = dec_hdr_r.addr_par;
      o_wq_ins_port[c]            = dec_hdr_r.port;
      o_wq_ins_qos[c]             = dec_hdr_r.qos;
      o_wq_ins_whole[c]           = &dec_wdat_r.mask;
      o_wq_ins_rd_wait[c]         = dec_rd_hits_r[c*RQD+:RQD] & ~rq_retire[c*RQD+:RQD];
      o_wq_ins_wr_wait[c]         = dec_wr_hits_r[c*WQD+:WQD] & ~wq_retire[c*WQD+:WQD];
      o_wq_ins_supersede_valid[c] = dec_wr_new && dec_cand_vld && dec_ch[c];
      o_wq_ins_supersede_idx[c]   = dec_cand_lidx;
      o_wq_merge_valid[c]         = dec_wr_merge && dec_ch[c];
      o_wq_merge_idx[c]           = dec_cand_lidx;
      o_wr_snoop_addr[c]          = dec_hdr_r.addr;
    end
  end

  always_comb begin : p_wb_op
    for (int c = 0; c < NCH; c++) begin
      o_wb_op_valid[c]    = (dec_wr_new || dec_wr_merge) && dec_ch[c];
      o_wb_op_idx[c]      = dec_wr_merge ? dec_cand_lidx : i_wq_alloc_idx[c];
      o_wb_op_merge[c]    = dec_wr_merge;
      o_wb_op_data[c]     = dec_wdat_r.data;
      o_wb_op_mask[c]     = dec_wdat_r.mask;
      o_wb_op_par[c]      = dec_wdat_r.par;
      o_wb_op_addr_par[c] = dec_hdr_r.addr_par;
      o_wb_op_poison[c]   = dec_wdat_r.poison;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Bypass: the request completing in stage D, seen by the same-line requests in C and R
  // ---------------------------------------------------------------------------------------------
  logic           byp_wr;          // a write was inserted or merged at byp_wr_entry
  logic [NWQ-1:0] byp_wr_entry;
  logic           byp_rd;          // a read was inserted at byp_rd_entry
  logic [NRQ-1:0] byp_rd_entry;
  logic           cmp_same_dec;
  logic           red_same_dec;

  assign byp_wr       = dec_wr_new || dec_wr_merge;
  assign byp_wr_entry = wq_onehot(dec_wr_merge ? dec_cand_idx_r :
                                                 wq_xidx(dec_ch, dec_wq_alloc_idx));
  assign byp_rd       = dec_rd_ins;
  assign byp_rd_entry = rq_onehot(rq_xidx(dec_ch, dec_rq_alloc_idx));
  assign cmp_same_dec = dec_vld_r && (cmp_hdr_r.addr == dec_hdr_r.addr);
  assign red_same_dec = dec_vld_r && (red_hdr_r.addr == dec_hdr_r.addr);

  // Compare stage: CAM over the queues of every channel, then the bypass.
  logic [NRQ-1:0] cam_rd_hits;
  logic [NWQ-1:0] cam_wr_hits;
  logic [NWQ-1:0] cam_wr_cand;
  logic [NRQ-1:0] cmp_rd_hits;
  logic [NWQ-1:0] cmp_wr_hits;
  logic [NWQ-1:0] cmp_wr_cand;

  ard_arb_cam #(
    .CFG(CFG)
  ) u_cam (
    .i_addr        (cmp_hdr_r.addr),
    .i_rq_valid    (i_rq_valid),
    .i_rq_addr     (i_rq_addr),
    .i_rq_retire   (rq_retire),
    .i_wq_valid    (i_wq_valid),
    .i_wq_addr     (i_wq_addr),
    .i_wq_youngest (i_wq_youngest),
    .i_wq_retire   (wq_retire),
    .o_rd_hits     (cam_rd_hits),
    .o_wr_hits     (cam_wr_hits),
    .o_wr_cand     (cam_wr_cand)
  );

  always_comb begin : p_cmp_bypass
    cmp_rd_hits = cam_rd_hits;
    cmp_wr_hits = cam_wr_hits;
    cmp_wr_cand = cam_wr_cand;
    if (cmp_same_dec && byp_wr) begin
      cmp_wr_hits = cmp_wr_hits | byp_wr_entry;
      cmp_wr_cand = byp_wr_entry;
    end
    if (cmp_same_dec && byp_rd) begin
      cmp_rd_hits = cmp_rd_hits | byp_rd_entry;
    end
  end

  // Reduce stage: registered hits, retire masked, then the bypass.
  logic [NRQ-1:0] red_rd_hits;
  logic [NWQ-1:0] red_wr_hits;
  logic [NWQ-1:0] red_wr_cand;

  always_comb begin : p_red_bypass
    red_rd_hits = red_rd_hits_r & ~rq_retire;
    red_wr_hits = red_wr_hits_r & ~wq_retire;
    red_wr_cand = red_wr_cand_r & ~wq_retire;
    if (red_same_dec && byp_wr) begin
      red_wr_hits = red_wr_hits | byp_wr_entry;
      red_wr_cand = byp_wr_entry;
    end
    if (red_same_dec && byp_rd) begin
      red_rd_hits = red_rd_hits | byp_rd_entry;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin : p_cmp_ctrl_regs
    if (!i_rst_n) begin
      cmp_vld_r  <= 1'b0;
      cmp_fast_r <= 1'b0;
    end else if (gnt_valid) begin
      cmp_vld_r  <= 1'b1;
      cmp_fast_r <= fast_ok && !wr_granted;
    end else if (cmp_leave) begin
      cmp_vld_r  <= 1'b0;
      cmp_fast_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin : p_cmp_data_regs
    if (gnt_valid) begin
      cmp_hdr_r <= gnt_hdr;
    end
    if (gnt_valid && wr_granted) begin
      cmp_wdat_r <= gnt_wdat;
    end
  end

  logic red_load;   // stage C moves into R
  logic dec_load;   // stage R moves into D

  assign red_load = advance && cmp_vld_r && !cmp_fast_r;
  assign dec_load = advance && red_vld_r;

  // The monitor's drop decision of stage M is kept with the request through stages C, R, D.
  assign cmp_xdrop = cmp_first_r ? excl_drop : cmp_xdrop_r;

  always_ff @(posedge i_clk) begin : p_xdrop_regs
    if (!i_rst_n) begin
      cmp_first_r <= 1'b0;
      cmp_xdrop_r <= 1'b0;
      red_xdrop_r <= 1'b0;
      dec_xdrop_r <= 1'b0;
    end else begin
      cmp_first_r <= gnt_valid;
      cmp_xdrop_r <= cmp_xdrop;
      if (red_load) red_xdrop_r <= cmp_xdrop;
      if (dec_load) dec_xdrop_r <= red_xdrop_r;
    end
  end


  always_ff @(posedge i_clk) begin : p_red_ctrl_regs
    if (!i_rst_n) begin
      red_vld_r <= 1'b0;
    end else if (advance) begin
      red_vld_r <= red_load;
    end
  end

  // Hit vectors are updated every cycle (retire mask), loaded from stage C on advance.
  always_ff @(posedge i_clk) begin : p_red_data_regs
    if (red_load) begin
      red_hdr_r     <= cmp_hdr_r;
      red_rd_hits_r <= cmp_rd_hits;
      red_wr_hits_r <= cmp_wr_hits;
      red_wr_cand_r <= cmp_wr_cand;
    end else begin
      red_rd_hits_r <= red_rd_hits;
      red_wr_hits_r <= red_wr_hits;
      red_wr_cand_r <= red_wr_cand;
    end
    if (red_load && cmp_hdr_r.is_wr) begin
      red_wdat_r <= cmp_wdat_r;
    end
  end

  always_ff @(posedge i_clk) begin : p_dec_ctrl_regs
    if (!i_rst_n) begin
      dec_vld_r     <= 1'b0;
      dec_nomerge_r <= 1'b0;
    end else if (advance) begin
      dec_vld_r     <= dec_load;
      dec_nomerge_r <= 1'b0;
    end else begin
      dec_nomerge_r <= dec_nomerge_nxt;
    end
  end

  always_ff @(posedge i_clk) begin : p_dec_data_regs
    if (dec_load) begin
      dec_hdr_r      <= red_hdr_r;
      dec_rd_hits_r  <= red_rd_hits;
      dec_wr_hits_r  <= red_wr_hits;
      dec_wr_cand_r  <= red_wr_cand;
      dec_cand_idx_r <= wq_encode(red_wr_cand);
    end else begin
      dec_rd_hits_r <= dec_rd_hits_r & ~rq_retire;
      dec_wr_hits_r <= dec_wr_hits_r & ~wq_retire;
      dec_wr_cand_r <= dec_cand;
    end
    if (dec_load && red_hdr_r.is_wr) begin
      dec_wdat_r <= red_wdat_r;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Forward wait slots and forwarding requests
  // ---------------------------------------------------------------------------------------------
  // One set of wait slots and forwarding credits per channel: a read forwards only from a
  // write entry of its own channel.
  for (genvar c = 0; c < NCH; c++) begin : g_fwd
    ard_arb_fwd #(
      .CFG        (CFG),
      .WAIT_SLOTS (FWD_WAIT_SLOTS)
    ) u_fwd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ins_valid  (dec_rd_fwd && dec_ch[c]),
      .i_ins_idx    (dec_cand_lidx),
      .i_ins_port   (dec_hdr_r.port),
      .i_ins_slot   (dec_hdr_r.slot),
      .o_full       (fwd_full[c]),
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
  // Hold and forward-pending vectors (registered from the state of the next cycle)
  // ---------------------------------------------------------------------------------------------
  logic [NWQ-1:0] hold_nxt;
  logic [NWQ-1:0] fwd_pending_nxt;
  logic [NWQ-1:0] hold_r;
  logic [NWQ-1:0] fwd_pending_r;

  // A write holds its candidate from the cycle after its compare through its first cycle in
  // stage D, where it either merges (the operation then keeps the hold) or gives the merge up
  // for good. An entry is also held while a write-buffer operation for it is outstanding.
  always_comb begin : p_hold_nxt
    hold_nxt = op_busy_nxt;
    if (cmp_vld_r && cmp_hdr_r.is_wr && !cmp_hdr_r.is_weak && !cmp_xdrop) begin
      hold_nxt = hold_nxt | cmp_wr_cand;
    end
    if (red_vld_r && red_hdr_r.is_wr && !red_hdr_r.is_weak && !red_xdrop_r) begin
      hold_nxt = hold_nxt | red_wr_cand;
    end
  end

  // A read keeps its candidate from retiring from the cycle after its compare until the
  // forward is done (wait slot, then outstanding request).
  always_comb begin : p_fwd_pending_nxt
    fwd_pending_nxt = fwd_commit_nxt;
    if (cmp_vld_r && !cmp_hdr_r.is_wr) begin
      fwd_pending_nxt = fwd_pending_nxt | cmp_wr_cand;
    end
    if (red_vld_r && !red_hdr_r.is_wr) begin
      fwd_pending_nxt = fwd_pending_nxt | red_wr_cand;
    end
    if (dec_is_rd && !dec_done) begin
      fwd_pending_nxt = fwd_pending_nxt | dec_cand;
    end
  end

  always_ff @(posedge i_clk) begin : p_vector_regs
    if (!i_rst_n) begin
      hold_r        <= '0;
      fwd_pending_r <= '0;
    end else begin
      hold_r        <= hold_nxt;
      fwd_pending_r <= fwd_pending_nxt;
    end
  end

  assign o_wq_hold        = hold_r;
  assign o_wq_fwd_pending = fwd_pending_r;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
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
    wq_retire_pend = wq_retire & fwd_pending_r;
  end

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({o_wr_ready, o_rd_ready}));
  a_rq_ins_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rq_ins_valid & ~i_rq_alloc_ok) == '0);
  a_wq_ins_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_wq_ins_valid & ~i_wq_alloc_ok) == '0);
  a_rq_ins_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fast_ins && dec_rd_ins));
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
  a_fast_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cmp_vld_r && cmp_fast_r) |-> (!red_vld_r && !dec_is_wr && (wq_valid_x == '0)));
  a_ins_merge_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wq_ins_valid & o_wq_merge_valid) == '0);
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
    logic red_ch;
    logic mw_ch;

    assign red_ch = in_ch(red_hdr_r.addr, 1'(c));
    assign mw_ch  = in_ch(i_mw_addr[c], 1'(c));

    // Credits of the channel: every one not free is held by a write of the channel in stage
    // C, R or D or by its outstanding operations.
    a_op_cred_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(op_ops[c]) + 32'(cmp_vld_r && cmp_hdr_r.is_wr && cmp_ch[c]) +
      32'(red_vld_r && red_hdr_r.is_wr && red_ch) + 32'(dec_is_wr && dec_ch[c]) ==
      WBUF_OP_CREDITS - 32'(op_cred[c]));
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
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mw_valid[c] |-> mw_ch);
  end
  a_mw_port_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !((o_mw_ready != '0) && (gnt != '0)));
  a_mw_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_mw_ready));
  a_port_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) port_hold |-> (gnt == '0));
  a_drop_no_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_wr_drop |-> (o_wb_op_valid == '0));
  a_weak_no_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wq_merge_valid != '0) |-> !dec_hdr_r.is_weak);
  // The monitor judges exactly the request that entered stage C in the cycle before.
  a_xdrop_wr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cmp_first_r && excl_drop) |-> (cmp_vld_r && cmp_hdr_r.is_wr && !cmp_hdr_r.is_weak));
  // A write leaves stage D only as an insert, a merge or a drop, reported to its channel.
  a_wr_done_fate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_done == ((o_wq_ins_valid | o_wq_merge_valid) | (dec_wr_drop ? dec_ch : '0)));
  a_xdrop_no_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (dec_vld_r && dec_xdrop_r) |-> (dec_wr_drop && (o_wb_op_valid == '0)));
  for (genvar p = 0; p < NP; p++) begin : g_block_sva
    a_block_no_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) excl_wr_block[p] |-> !gnt[NP+p]);
  end
  a_wr_gnt_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_granted |-> ((gnt_ch & op_cred_ok) != '0));
  // The candidate vectors are datapath registers without reset: checked only where valid.
  a_cand_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!cmp_vld_r || $onehot0(
      cam_wr_cand
  )) && (!red_vld_r || $onehot0(
      red_wr_cand_r
  )) && (!dec_vld_r || $onehot0(
      dec_wr_cand_r
  )));
  // No hit, candidate or hazard crosses channels: the hits of stage D lie in its channel.
  a_hits_own_ch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dec_vld_r |-> ((((dec_wr_hits_r | dec_wr_cand_r) & ~ch_mask_wq(
      dec_ch
  )) == '0) && ((dec_rd_hits_r & ~ch_mask_rq(
      dec_ch
  )) == '0)));
  a_cand_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (dec_vld_r && dec_cand_vld) |-> (wq_valid_x[dec_cand_idx_r] && dec_cand[dec_cand_idx_r]));
  a_no_retire_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_retire_pend == '0);
  a_wq_retire_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wq_retire & ~wq_valid_x) == '0);
  a_rq_retire_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rq_retire & ~rq_valid_x) == '0);
  a_fwd_from_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fwd_from_vec & ~wq_valid_x) == '0);

  for (genvar p = 0; p < NP; p++) begin : g_port_sva
    a_rd_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_valid[p] && !o_rd_ready[p]) |=>
        (i_rd_valid[p] && $stable(
        i_rd_addr[p]
    ) && $stable(
        i_rd_addr_par[p]
    ) && $stable(
        i_rd_slot[p]
    ) && $stable(
        i_rd_qos[p]
    )));
    a_wr_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_wr_valid[p] && !o_wr_ready[p]) |=>
        (i_wr_valid[p] && $stable(
        i_wr_addr[p]
    ) && $stable(
        i_wr_addr_par[p]
    ) && $stable(
        i_wr_qos[p]
    ) && $stable(
        i_wr_data[p]
    ) && $stable(
        i_wr_mask[p]
    ) && $stable(
        i_wr_par[p]
    ) && $stable(
        i_wr_poison[p]
    )));
  end
`endif

endmodule
