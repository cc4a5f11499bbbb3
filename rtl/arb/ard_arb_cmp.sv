// ard_arb_cmp: compare (C) and reduce (R) stages of the arbiter.
// Function: stage C holds the granted request; ard_arb_cam compares its line with every valid
// read- and write-queue entry of every channel; the bypass adds the request that stage D
// completes in the same cycle (a same-line write inserted at X or merged into X sets the
// candidate to {X} and adds X to the write hits; a same-line read inserted at Y adds Y to the
// read hits). Stage R keeps the registered hits and applies the retire masks and the bypass
// every cycle, so no in-flight state names a freed entry. An idle-bypass read (no write entry,
// no CAM-path request in C, R or D at its grant) skips the CAM and is inserted from stage C.
// The exclusive monitor's drop decision of the request's first cycle in C is carried along.
// Latency: grant to C in one cycle; C to R on advance; R to D on advance (ard_arb_dec).
// Handshakes: o_grant_en is high while stage C is free in the next cycle; i_advance is the
// decide stage's move-on, shared by stages C (CAM path), R and D.
module ard_arb_cmp
  import ard_pkg::*;
#(
  parameter cfg_t CFG    = CFG_SERVER_RDIMM,
  parameter type  HDR_T  = logic,
  parameter type  WDAT_T = logic
) (
  input  logic                                           i_clk,
  input  logic                                           i_rst_n,
  // Granted request (grant stage)
  input  logic                                           i_gnt_valid,
  input  logic                                           i_gnt_wr,
  input  HDR_T                                           i_gnt_hdr,
  input  WDAT_T                                          i_gnt_wdat,
  output logic                                           o_grant_en,
  // Exclusive monitor: the request in its first cycle of C is a failing exclusive write
  input  logic                                           i_excl_drop,
  // Queue views for the CAM and retire masks over all channels' entries
  input  logic       [CFG.NUM_CH-1:0][CFG.RDQ_DEPTH-1:0] i_rq_valid,
  input  line_addr_t [CFG.NUM_CH-1:0][CFG.RDQ_DEPTH-1:0] i_rq_addr,
  input  logic       [CFG.NUM_CH-1:0]                    i_rq_alloc_ok,
  input  logic       [CFG.NUM_CH-1:0][CFG.WRQ_DEPTH-1:0] i_wq_valid,
  input  line_addr_t [CFG.NUM_CH-1:0][CFG.WRQ_DEPTH-1:0] i_wq_addr,
  input  logic       [CFG.NUM_CH-1:0][CFG.WRQ_DEPTH-1:0] i_wq_youngest,
  input  logic [CFG.NUM_CH*CFG.RDQ_DEPTH-1:0]            i_rq_retire,
  input  logic [CFG.NUM_CH*CFG.WRQ_DEPTH-1:0]            i_wq_retire,
  // Decide stage: move-on and the request it completes (bypass)
  input  logic                                           i_advance,
  input  logic                                           i_dec_vld,
  input  line_addr_t                                     i_dec_addr,
  input  logic                                           i_byp_wr,
  input  logic [CFG.NUM_CH*CFG.WRQ_DEPTH-1:0]            i_byp_wr_entry,
  input  logic                                           i_byp_rd,
  input  logic [CFG.NUM_CH*CFG.RDQ_DEPTH-1:0]            i_byp_rd_entry,
  // Stage C
  output logic                                           o_cmp_vld,
  output logic                                           o_cmp_fast,   // idle-bypass read
  output logic                                           o_cmp_first,  // first cycle in C
  output HDR_T                                           o_cmp_hdr,
  output logic [CFG.NUM_CH-1:0]                          o_cmp_ch,
  output logic                                           o_cmp_xdrop,
  output logic                                           o_fast_ins,   // inserted from C now
  output logic [CFG.NUM_CH*CFG.WRQ_DEPTH-1:0]            o_cam_wr_cand,
  output logic [CFG.NUM_CH*CFG.WRQ_DEPTH-1:0]            o_cmp_wr_cand,
  // Stage R (hits with the retire masks and the bypass of this cycle)
  output logic                                           o_red_vld,
  output logic                                           o_red_xdrop,
  output HDR_T                                           o_red_hdr,
  output WDAT_T                                          o_red_wdat,
  output logic [CFG.NUM_CH*CFG.RDQ_DEPTH-1:0]            o_red_rd_hits,
  output logic [CFG.NUM_CH*CFG.WRQ_DEPTH-1:0]            o_red_wr_hits,
  output logic [CFG.NUM_CH*CFG.WRQ_DEPTH-1:0]            o_red_wr_cand,
  output logic [CFG.NUM_CH*CFG.WRQ_DEPTH-1:0]            o_red_wr_cand_r
);

  localparam int unsigned NCH = CFG.NUM_CH;
  localparam int unsigned NRQ = NCH * CFG.RDQ_DEPTH;
  localparam int unsigned NWQ = NCH * CFG.WRQ_DEPTH;

  if (!cfg_ok(CFG) || (NCH > 2)) begin : g_cfg_check
    $error("ard_arb_cmp: unsupported configuration");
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

  // Stage C
  logic           cmp_vld_r;
  logic           cmp_fast_r;
  logic           cmp_first_r;
  logic           cmp_xdrop_r;
  logic           cmp_xdrop;
  HDR_T           cmp_hdr_r;
  WDAT_T          cmp_wdat_r;
  logic           cmp_leave;    // stage C is free after this cycle
  logic           cmp_rq_alloc_ok;
  logic           fast_ok;
  logic [NCH-1:0] cmp_ch;
  // Stage R
  logic           red_vld_r;
  logic           red_xdrop_r;
  HDR_T           red_hdr_r;
  WDAT_T          red_wdat_r;
  logic [NRQ-1:0] red_rd_hits_r;
  logic [NWQ-1:0] red_wr_hits_r;
  logic [NWQ-1:0] red_wr_cand_r;
  logic           red_load;     // stage C moves into R

  assign cmp_ch = ch_oh(cmp_hdr_r.addr);

  // The idle-bypass read leaves stage C when its channel's read queue takes it.
  assign cmp_rq_alloc_ok = |(cmp_ch & i_rq_alloc_ok);
  assign cmp_leave       = cmp_fast_r ? cmp_rq_alloc_ok : i_advance;
  assign o_grant_en      = !cmp_vld_r || cmp_leave;
  assign o_fast_ins      = cmp_vld_r && cmp_fast_r && cmp_rq_alloc_ok;

  // Idle bypass: no write entry, no write and no CAM-path request in the pipeline. Stages R and
  // D are then empty in the next cycle, so the insert from stage C has the read-queue insert
  // port to itself, and no forward or merge can concern the read.
  assign fast_ok = (i_wq_valid == '0) && !(cmp_vld_r && !cmp_fast_r) && !red_vld_r && !i_dec_vld;

  // The monitor's drop decision of stage M is kept with the request through stages C, R, D.
  assign cmp_xdrop = cmp_first_r ? i_excl_drop : cmp_xdrop_r;

  // ---------------------------------------------------------------------------------------------
  // Compare: CAM over the queues of every channel, then the bypass
  // ---------------------------------------------------------------------------------------------
  logic [NRQ-1:0] cam_rd_hits;
  logic [NWQ-1:0] cam_wr_hits;
  logic [NWQ-1:0] cam_wr_cand;
  logic [NRQ-1:0] cmp_rd_hits;
  logic [NWQ-1:0] cmp_wr_hits;
  logic [NWQ-1:0] cmp_wr_cand;
  logic           cmp_same_dec;
  logic           red_same_dec;

  assign cmp_same_dec = i_dec_vld && (cmp_hdr_r.addr == i_dec_addr);
  assign red_same_dec = i_dec_vld && (red_hdr_r.addr == i_dec_addr);

  ard_arb_cam #(
    .CFG(CFG)
  ) u_cam (
    .i_addr        (cmp_hdr_r.addr),
    .i_rq_valid    (i_rq_valid),
    .i_rq_addr     (i_rq_addr),
    .i_rq_retire   (i_rq_retire),
    .i_wq_valid    (i_wq_valid),
    .i_wq_addr     (i_wq_addr),
    .i_wq_youngest (i_wq_youngest),
    .i_wq_retire   (i_wq_retire),
    .o_rd_hits     (cam_rd_hits),
    .o_wr_hits     (cam_wr_hits),
    .o_wr_cand     (cam_wr_cand)
  );

  always_comb begin : p_cmp_bypass
    cmp_rd_hits = cam_rd_hits;
    cmp_wr_hits = cam_wr_hits;
    cmp_wr_cand = cam_wr_cand;
    if (cmp_same_dec && i_byp_wr) begin
      cmp_wr_hits = cmp_wr_hits | i_byp_wr_entry;
      cmp_wr_cand = i_byp_wr_entry;
    end
    if (cmp_same_dec && i_byp_rd) begin
      cmp_rd_hits = cmp_rd_hits | i_byp_rd_entry;
    end
  end

  // Reduce stage: registered hits, retire masked, then the bypass.
  always_comb begin : p_red_bypass
    o_red_rd_hits = red_rd_hits_r & ~i_rq_retire;
    o_red_wr_hits = red_wr_hits_r & ~i_wq_retire;
    o_red_wr_cand = red_wr_cand_r & ~i_wq_retire;
    if (red_same_dec && i_byp_wr) begin
      o_red_wr_hits = o_red_wr_hits | i_byp_wr_entry;
      o_red_wr_cand = i_byp_wr_entry;
    end
    if (red_same_dec && i_byp_rd) begin
      o_red_rd_hits = o_red_rd_hits | i_byp_rd_entry;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin : p_cmp_ctrl_regs
    if (!i_rst_n) begin
      cmp_vld_r  <= 1'b0;
      cmp_fast_r <= 1'b0;
    end else if (i_gnt_valid) begin
      cmp_vld_r  <= 1'b1;
      cmp_fast_r <= fast_ok && !i_gnt_wr;
    end else if (cmp_leave) begin
      cmp_vld_r  <= 1'b0;
      cmp_fast_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin : p_cmp_data_regs
    if (i_gnt_valid) begin
      cmp_hdr_r <= i_gnt_hdr;
    end
    if (i_gnt_valid && i_gnt_wr) begin
      cmp_wdat_r <= i_gnt_wdat;
    end
  end

  assign red_load = i_advance && cmp_vld_r && !cmp_fast_r;

  always_ff @(posedge i_clk) begin : p_xdrop_regs
    if (!i_rst_n) begin
      cmp_first_r <= 1'b0;
      cmp_xdrop_r <= 1'b0;
      red_xdrop_r <= 1'b0;
    end else begin
      cmp_first_r <= i_gnt_valid;
      cmp_xdrop_r <= cmp_xdrop;
      if (red_load) red_xdrop_r <= cmp_xdrop;
    end
  end

  always_ff @(posedge i_clk) begin : p_red_ctrl_regs
    if (!i_rst_n) begin
      red_vld_r <= 1'b0;
    end else if (i_advance) begin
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
      red_rd_hits_r <= o_red_rd_hits;
      red_wr_hits_r <= o_red_wr_hits;
      red_wr_cand_r <= o_red_wr_cand;
    end
    if (red_load && cmp_hdr_r.is_wr) begin
      red_wdat_r <= cmp_wdat_r;
    end
  end

  assign o_cmp_vld       = cmp_vld_r;
  assign o_cmp_fast      = cmp_fast_r;
  assign o_cmp_first     = cmp_first_r;
  assign o_cmp_hdr       = cmp_hdr_r;
  assign o_cmp_ch        = cmp_ch;
  assign o_cmp_xdrop     = cmp_xdrop;
  assign o_cam_wr_cand   = cam_wr_cand;
  assign o_cmp_wr_cand   = cmp_wr_cand;
  assign o_red_vld       = red_vld_r;
  assign o_red_xdrop     = red_xdrop_r;
  assign o_red_hdr       = red_hdr_r;
  assign o_red_wdat      = red_wdat_r;
  assign o_red_wr_cand_r = red_wr_cand_r;

`ifndef SYNTHESIS
  // The monitor judges exactly the request that entered stage C in the cycle before.
  a_xdrop_wr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cmp_first_r && i_excl_drop) |-> (cmp_vld_r && cmp_hdr_r.is_wr && !cmp_hdr_r.is_weak));
  a_fast_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cmp_vld_r && cmp_fast_r) |-> (!red_vld_r && (i_wq_valid == '0)));
  a_gnt_into_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gnt_valid |-> o_grant_en);
`endif

endmodule
