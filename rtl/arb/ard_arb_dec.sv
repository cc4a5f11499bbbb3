// ard_arb_dec: decide stage (D) of the arbiter.
// Function: a read whose youngest same-line write candidate is entry k enters a forward wait
// slot of its channel; another read is inserted into its channel's read queue. A write to an
// unissued candidate that no older read forwards from (and whose merge was not given up) merges
// into it; a weak maintenance write that meets a same-line write, and a failing exclusive
// write line, are dropped; any other write is a new write-queue entry with its wait vectors and
// the supersede of the candidate. Drives the queue inserts (also the idle-bypass insert from
// stage C), merges, write-buffer operations, write snoop and write completions of the line's
// channel, and the bypass of the completing request for stages C and R.
// Latency: decision in the request's first cycle in D unless it must wait; the grant's channel
// flow control (ard_arb_chfc) makes the queue entry or wait slot be there, so it waits only
// for a read-queue entry taken by an RMW or scrub read beyond its reservation meanwhile.
// Handshakes: queue inserts only with the channel's alloc_ok of the same cycle, at its
// alloc_idx; o_advance (stages C, R and D move on) is high when D is empty or completes.
module ard_arb_dec
  import ard_pkg::*;
#(
  parameter cfg_t CFG    = CFG_SERVER_RDIMM,
  parameter type  HDR_T  = logic,
  parameter type  WDAT_T = logic
) (
  input  logic                                          i_clk,
  input  logic                                          i_rst_n,
  // Stage R (loaded on advance)
  input  logic                                          i_red_vld,
  input  logic                                          i_red_xdrop,
  input  HDR_T                                          i_red_hdr,
  input  WDAT_T                                         i_red_wdat,
  input  logic [CFG.NUM_CH*CFG.RDQ_DEPTH-1:0]           i_red_rd_hits,
  input  logic [CFG.NUM_CH*CFG.WRQ_DEPTH-1:0]           i_red_wr_hits,
  input  logic [CFG.NUM_CH*CFG.WRQ_DEPTH-1:0]           i_red_wr_cand,
  // Idle-bypass insert from stage C
  input  logic                                          i_fast_ins,
  input  logic [CFG.NUM_CH-1:0]                         i_cmp_ch,
  // verilator lint_off UNUSEDSIGNAL
  // (the kind bits of stage C's header: the idle-bypass request is always a read)
  input  HDR_T                                          i_cmp_hdr,
  // verilator lint_on UNUSEDSIGNAL
  // Queue state
  input  logic [CFG.NUM_CH-1:0]                         i_rq_alloc_ok,
  input  logic [CFG.NUM_CH-1:0][CFG.RQ_IDX_W-1:0]       i_rq_alloc_idx,
  input  logic [CFG.NUM_CH-1:0]                         i_wq_alloc_ok,
  input  logic [CFG.NUM_CH-1:0][CFG.WQ_IDX_W-1:0]       i_wq_alloc_idx,
  input  logic [CFG.NUM_CH*CFG.WRQ_DEPTH-1:0]           i_wq_issued,
  input  logic [CFG.NUM_CH*CFG.RDQ_DEPTH-1:0]           i_rq_retire,
  input  logic [CFG.NUM_CH*CFG.WRQ_DEPTH-1:0]           i_wq_retire,
  // Forward wait slots of the channels
  input  logic [CFG.NUM_CH-1:0]                         i_fwd_full,
  input  logic [CFG.NUM_CH*CFG.WRQ_DEPTH-1:0]           i_fwd_commit,
  // Stage D state and decisions
  output logic                                          o_advance,
  output logic                                          o_dec_vld,
  output logic                                          o_dec_xdrop,
  output HDR_T                                          o_dec_hdr,
  output logic [CFG.NUM_CH-1:0]                         o_dec_ch,
  output logic                                          o_dec_is_rd,
  output logic                                          o_dec_is_wr,
  output logic                                          o_dec_done,
  output logic                                          o_dec_rd_fwd,
  output logic                                          o_dec_wr_merge,
  output logic                                          o_dec_wr_drop,
  output logic [CFG.NUM_CH*CFG.WRQ_DEPTH-1:0]           o_dec_cand,      // retire masked
  output logic [CFG.WQ_IDX_W-1:0]                       o_dec_cand_lidx, // inside its channel
  output logic [CFG.NUM_CH*CFG.RDQ_DEPTH-1:0]           o_dec_rd_hits_r,
  output logic [CFG.NUM_CH*CFG.WRQ_DEPTH-1:0]           o_dec_wr_hits_r,
  output logic [CFG.NUM_CH*CFG.WRQ_DEPTH-1:0]           o_dec_wr_cand_r,
  output logic [$clog2(CFG.NUM_CH*CFG.WRQ_DEPTH)-1:0]   o_dec_cand_idx_r,
  // Bypass for stages C and R
  output logic                                          o_byp_wr,
  output logic [CFG.NUM_CH*CFG.WRQ_DEPTH-1:0]           o_byp_wr_entry,
  output logic                                          o_byp_rd,
  output logic [CFG.NUM_CH*CFG.RDQ_DEPTH-1:0]           o_byp_rd_entry,
  // Maintenance-write drop, write completion and snoop of each channel
  output logic [CFG.NUM_CH-1:0]                         o_mw_drop,
  output logic [CFG.NUM_CH-1:0]                         o_wr_done,
  output logic [CFG.NUM_CH-1:0]                         o_wr_snoop_valid,
  output line_addr_t [CFG.NUM_CH-1:0]                   o_wr_snoop_addr,
  // Read-queue inserts
  output logic [CFG.NUM_CH-1:0]                         o_rq_ins_valid,
  output line_addr_t [CFG.NUM_CH-1:0]                   o_rq_ins_addr,
  output logic [CFG.NUM_CH-1:0][LINE_ADDR_PAR_W-1:0]    o_rq_ins_addr_par,
  output logic [CFG.NUM_CH-1:0][CFG.PORT_W-1:0]         o_rq_ins_port,
  output logic [CFG.NUM_CH-1:0][CFG.SLOT_W-1:0]         o_rq_ins_slot,
  output logic [CFG.NUM_CH-1:0][AXI_QOS_W-1:0]          o_rq_ins_qos,
  // Write-queue inserts and merges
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
  // Write-buffer operations
  output logic [CFG.NUM_CH-1:0]                         o_wb_op_valid,
  output logic [CFG.NUM_CH-1:0][CFG.WQ_IDX_W-1:0]       o_wb_op_idx,
  output logic [CFG.NUM_CH-1:0]                         o_wb_op_merge,
  output logic [CFG.NUM_CH-1:0][CFG.LINE_W-1:0]         o_wb_op_data,
  output logic [CFG.NUM_CH-1:0][CFG.LINE_BYTES-1:0]     o_wb_op_mask,
  output logic [CFG.NUM_CH-1:0][CFG.LINE_BYTES-1:0]     o_wb_op_par,
  output logic [CFG.NUM_CH-1:0][LINE_ADDR_PAR_W-1:0]    o_wb_op_addr_par,
  output logic [CFG.NUM_CH-1:0]                         o_wb_op_poison
);

  localparam int unsigned NCH = CFG.NUM_CH;
  localparam int unsigned RQD = CFG.RDQ_DEPTH;
  localparam int unsigned WQD = CFG.WRQ_DEPTH;
  localparam int unsigned NRQ = NCH * RQD;
  localparam int unsigned NWQ = NCH * WQD;
  localparam int unsigned RQX_W = $clog2(NRQ);
  localparam int unsigned WQX_W = $clog2(NWQ);

  if (!cfg_ok(CFG) || (NCH > 2) || (RQX_W != CFG.RQ_IDX_W + NCH - 1) ||
      (WQX_W != CFG.WQ_IDX_W + NCH - 1)) begin : g_cfg_check
    $error("ard_arb_dec: unsupported configuration");
  end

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

  // Stage D registers
  logic             dec_vld_r;
  logic             dec_xdrop_r;
  HDR_T             dec_hdr_r;
  WDAT_T            dec_wdat_r;
  logic [NRQ-1:0]   dec_rd_hits_r;
  logic [NWQ-1:0]   dec_wr_hits_r;
  logic [NWQ-1:0]   dec_wr_cand_r;
  logic [WQX_W-1:0] dec_cand_idx_r;  // {channel, entry}
  logic             dec_nomerge_r;   // the merge was given up; never merge later
  logic             dec_load;        // stage R moves into D

  logic [NWQ-1:0]          dec_cand;        // youngest same-line write entry, retire masked
  logic                    dec_cand_vld;
  logic                    dec_is_rd;
  logic                    dec_is_wr;
  logic                    dec_merge_ok;
  logic                    dec_nomerge_nxt;
  logic                    dec_rd_fwd;
  logic                    dec_rd_ins;
  logic                    dec_wr_merge;
  logic                    dec_wr_new;
  logic                    dec_wr_drop;
  logic                    dec_done;
  logic                    advance;
  logic [NCH-1:0]          dec_ch;
  logic                    dec_fwd_full;     // the wait slots of the channel of stage D are full
  logic                    dec_rq_alloc_ok;  // the read queue of the channel of stage D has room
  logic                    dec_wq_alloc_ok;
  logic [CFG.RQ_IDX_W-1:0] dec_rq_alloc_idx;
  logic [CFG.WQ_IDX_W-1:0] dec_wq_alloc_idx;
  logic [CFG.WQ_IDX_W-1:0] dec_cand_lidx;

  // The channel of stage D selects its queue's free entry and its forward slots.
  assign dec_ch = ch_oh(dec_hdr_r.addr);

  always_comb begin : p_dec_ch_sel
    dec_fwd_full     = 1'b0;
    dec_rq_alloc_ok  = 1'b0;
    dec_wq_alloc_ok  = 1'b0;
    dec_rq_alloc_idx = '0;
    dec_wq_alloc_idx = '0;
    for (int c = 0; c < NCH; c++) begin
      if (dec_ch[c]) begin
        dec_fwd_full     = dec_fwd_full | i_fwd_full[c];
        dec_rq_alloc_ok  = dec_rq_alloc_ok | i_rq_alloc_ok[c];
        dec_wq_alloc_ok  = dec_wq_alloc_ok | i_wq_alloc_ok[c];
        dec_rq_alloc_idx = dec_rq_alloc_idx | i_rq_alloc_idx[c];
        dec_wq_alloc_idx = dec_wq_alloc_idx | i_wq_alloc_idx[c];
      end
    end
  end

  assign dec_cand_lidx = dec_cand_idx_r[CFG.WQ_IDX_W-1:0];
  assign dec_cand      = dec_wr_cand_r & ~i_wq_retire;
  assign dec_cand_vld  = |dec_cand;
  assign dec_is_rd     = dec_vld_r && !dec_hdr_r.is_wr;
  assign dec_is_wr     = dec_vld_r && dec_hdr_r.is_wr;

  // Merge only into an unissued entry that older reads do not forward from; younger reads in
  // stages C and R do not count (they are ordered after this write).
  assign dec_merge_ok = dec_cand_vld && !dec_nomerge_r && ((dec_cand & i_wq_issued) == '0)
                     && ((dec_cand & i_fwd_commit) == '0);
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
  assign advance          = !dec_vld_r || dec_done;

  // Read-queue insert: from stage C (idle bypass) or stage D, never both (see the idle bypass
  // in ard_arb_cmp); the payload goes to every channel, the valid to the line's channel only.
  always_comb begin : p_rq_ins
    for (int c = 0; c < NCH; c++) begin
      o_rq_ins_valid[c]    = (i_fast_ins && i_cmp_ch[c]) || (dec_rd_ins && dec_ch[c]);
      o_rq_ins_addr[c]     = i_fast_ins ? i_cmp_hdr.addr : dec_hdr_r.addr;
      o_rq_ins_addr_par[c] = i_fast_ins ? i_cmp_hdr.addr_par : dec_hdr_r.addr_par;
      o_rq_ins_port[c]     = i_fast_ins ? i_cmp_hdr.port : dec_hdr_r.port;
      o_rq_ins_slot[c]     = i_fast_ins ? i_cmp_hdr.slot : dec_hdr_r.slot;
      o_rq_ins_qos[c]      = i_fast_ins ? i_cmp_hdr.qos : dec_hdr_r.qos;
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
      o_wq_ins_rd_wait[c]         = dec_rd_hits_r[c*RQD+:RQD] & ~i_rq_retire[c*RQD+:RQD];
      o_wq_ins_wr_wait[c]         = dec_wr_hits_r[c*WQD+:WQD] & ~i_wq_retire[c*WQD+:WQD];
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

  // Bypass: the request completing in stage D, seen by the same-line requests in C and R.
  assign o_byp_wr       = dec_wr_new || dec_wr_merge;
  assign o_byp_wr_entry = wq_onehot(dec_wr_merge ? dec_cand_idx_r :
                                                   wq_xidx(dec_ch, dec_wq_alloc_idx));
  assign o_byp_rd       = dec_rd_ins;
  assign o_byp_rd_entry = rq_onehot(rq_xidx(dec_ch, dec_rq_alloc_idx));

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  assign dec_load = advance && i_red_vld;

  always_ff @(posedge i_clk) begin : p_dec_ctrl_regs
    if (!i_rst_n) begin
      dec_vld_r     <= 1'b0;
      dec_nomerge_r <= 1'b0;
      dec_xdrop_r   <= 1'b0;
    end else if (advance) begin
      dec_vld_r     <= dec_load;
      dec_nomerge_r <= 1'b0;
      if (dec_load) dec_xdrop_r <= i_red_xdrop;
    end else begin
      dec_nomerge_r <= dec_nomerge_nxt;
    end
  end

  always_ff @(posedge i_clk) begin : p_dec_data_regs
    if (dec_load) begin
      dec_hdr_r      <= i_red_hdr;
      dec_rd_hits_r  <= i_red_rd_hits;
      dec_wr_hits_r  <= i_red_wr_hits;
      dec_wr_cand_r  <= i_red_wr_cand;
      dec_cand_idx_r <= wq_encode(i_red_wr_cand);
    end else begin
      dec_rd_hits_r <= dec_rd_hits_r & ~i_rq_retire;
      dec_wr_hits_r <= dec_wr_hits_r & ~i_wq_retire;
      dec_wr_cand_r <= dec_cand;
    end
    if (dec_load && i_red_hdr.is_wr) begin
      dec_wdat_r <= i_red_wdat;
    end
  end

  assign o_advance        = advance;
  assign o_dec_vld        = dec_vld_r;
  assign o_dec_xdrop      = dec_xdrop_r;
  assign o_dec_hdr        = dec_hdr_r;
  assign o_dec_ch         = dec_ch;
  assign o_dec_is_rd      = dec_is_rd;
  assign o_dec_is_wr      = dec_is_wr;
  assign o_dec_done       = dec_done;
  assign o_dec_rd_fwd     = dec_rd_fwd;
  assign o_dec_wr_merge   = dec_wr_merge;
  assign o_dec_wr_drop    = dec_wr_drop;
  assign o_dec_cand       = dec_cand;
  assign o_dec_cand_lidx  = dec_cand_lidx;
  assign o_dec_rd_hits_r  = dec_rd_hits_r;
  assign o_dec_wr_hits_r  = dec_wr_hits_r;
  assign o_dec_wr_cand_r  = dec_wr_cand_r;
  assign o_dec_cand_idx_r = dec_cand_idx_r;

`ifndef SYNTHESIS
  a_rq_ins_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rq_ins_valid & ~i_rq_alloc_ok) == '0);
  a_wq_ins_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_wq_ins_valid & ~i_wq_alloc_ok) == '0);
  a_rq_ins_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_fast_ins && dec_rd_ins));
  a_ins_merge_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wq_ins_valid & o_wq_merge_valid) == '0);
  a_drop_no_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_wr_drop |-> (o_wb_op_valid == '0));
  a_weak_no_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wq_merge_valid != '0) |-> !dec_hdr_r.is_weak);
  // A write leaves stage D only as an insert, a merge or a drop, reported to its channel.
  a_wr_done_fate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_done == ((o_wq_ins_valid | o_wq_merge_valid) | (dec_wr_drop ? dec_ch : '0)));
  a_xdrop_no_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (dec_vld_r && dec_xdrop_r) |-> (dec_wr_drop && (o_wb_op_valid == '0)));
  // The channel flow control reserved the write-queue entry and the wait slot at the grant:
  // stage D never waits for them.
  a_wr_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (dec_is_wr && !dec_merge_ok && !dec_wr_drop) |-> dec_wq_alloc_ok);
  a_fwd_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (dec_is_rd && dec_cand_vld) |-> !dec_fwd_full);
`endif

endmodule
