// ard_arb_gstage: grant stage (G) of the arbiter.
// Function: eligibility of the ports' read and write line requests (the line's channel can take
// it, see ard_arb_chfc; no port hold; a write not held by another port's exclusive write), the
// maintenance-write selection between the channels (urgent when its channel holds the ports or
// after 2**MW_AGE_W - 1 cycles of waiting, else only when no port request is eligible; the
// channel not taken last goes first), the QoS grant (ard_arb_grant) and the payload
// multiplexers of the granted request (AND-OR over the one-hot grant).
// Latency: combinational grant and payload; maintenance-write ages registered.
// Handshakes: o_rd_ready / o_wr_ready / o_mw_ready are the grant (one cycle, at most one of all
// high), only while i_enable (the compare stage is free in the next cycle).
module ard_arb_gstage
  import ard_pkg::*;
  import ard_csr_pkg::*;
#(
  parameter cfg_t CFG    = CFG_SERVER_RDIMM,
  parameter type  HDR_T  = logic,  // request header of ard_arb
  parameter type  WDAT_T = logic   // write payload of ard_arb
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
  input  excl_req_t [CFG.NUM_PORTS-1:0]                 i_rd_excl,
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
  // Maintenance writes of each channel
  input  logic [CFG.NUM_CH-1:0]                         i_mw_valid,
  output logic [CFG.NUM_CH-1:0]                         o_mw_ready,
  input  line_addr_t [CFG.NUM_CH-1:0]                   i_mw_addr,
  input  logic [CFG.NUM_CH-1:0][LINE_ADDR_PAR_W-1:0]    i_mw_addr_par,
  input  logic [CFG.NUM_CH-1:0][CFG.LINE_W-1:0]         i_mw_data,
  input  logic [CFG.NUM_CH-1:0][CFG.LINE_BYTES-1:0]     i_mw_par,
  input  logic [CFG.NUM_CH-1:0]                         i_mw_poison,
  input  logic [CFG.NUM_CH-1:0]                         i_mw_weak,
  input  logic [CFG.NUM_CH-1:0]                         i_port_hold,
  // Grant conditions: channel flow control, exclusive-write lock, pipeline
  input  logic [CFG.NUM_CH-1:0]                         i_rd_ok,
  input  logic [CFG.NUM_CH-1:0]                         i_wr_ok,
  input  logic [CFG.NUM_PORTS-1:0]                      i_excl_wr_block,
  input  logic                                          i_enable,
  // Granted request
  output logic                                          o_gnt_valid,   // port or maintenance
  output logic                                          o_gnt_wr,
  output logic [CFG.NUM_CH-1:0]                         o_gnt_ch,      // channel, one-hot
  output HDR_T                                          o_gnt_hdr,
  output WDAT_T                                         o_gnt_wdat,
  output excl_req_t                                     o_gnt_excl
);

  localparam int unsigned NP = CFG.NUM_PORTS;
  localparam int unsigned NREQ = 2 * NP;
  localparam int unsigned NCH = CFG.NUM_CH;
  localparam int unsigned MW_AGE_W = 4;  // a maintenance write waits at most 2**MW_AGE_W - 1

  if (!cfg_ok(CFG) || (NCH > 2)) begin : g_cfg_check
    $error("ard_arb_gstage: unsupported configuration");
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

  logic [NREQ-1:0]                req_elig;
  logic [NREQ-1:0]                req_wait;
  logic [NREQ-1:0][AXI_QOS_W-1:0] req_qos;
  logic [NREQ-1:0]                gnt;
  logic                           port_gnt_valid;
  logic [NP-1:0]                  rd_ch_ok;
  logic [NP-1:0]                  wr_ch_ok;
  logic                           port_hold;

  // A request is eligible only while its line's channel can take it (ard_arb_chfc), so stage D
  // never waits for it and a full channel holds back only its own requests. i_port_hold (ECC
  // initialization of any channel, or the fail-safe stop) keeps every port request waiting. A
  // port write to a line locked by another port's exclusive write waits (ard_arb_excl).
  always_comb begin : p_ch_ok
    for (int p = 0; p < NP; p++) begin
      rd_ch_ok[p] = |(ch_oh(i_rd_addr[p]) & i_rd_ok);
      wr_ch_ok[p] = |(ch_oh(i_wr_addr[p]) & i_wr_ok);
    end
  end

  assign port_hold = |i_port_hold;
  assign req_elig  = {i_wr_valid & wr_ch_ok & ~i_excl_wr_block, i_rd_valid & rd_ch_ok} &
      {NREQ{!port_hold}};
  assign req_wait  = {i_wr_valid, i_rd_valid};
  assign req_qos   = {i_wr_qos, i_rd_qos};

  // Maintenance write of a channel: granted in place of the ports when no port request is
  // eligible, when its channel holds the ports, or once it has waited 2**MW_AGE_W - 1 cycles
  // (so a port load cannot starve it); it needs the channel's write conditions like a port
  // write. With two channels asking, the one not taken last goes first.
  logic [NCH-1:0]               mw_cand;    // valid, and its channel can take a write
  logic [NCH-1:0]               mw_urgent;  // ports held by its channel, or aged
  logic [NCH-1:0]               mw_pick;    // one-hot among the candidates
  logic [NCH-1:0]               mw_sel;     // granted this cycle (one-hot or zero)
  logic                         mw_take;
  logic                         mw_last_r;  // channel of the last maintenance grant
  logic [NCH-1:0][MW_AGE_W-1:0] mw_age_r;
  logic [NCH-1:0]               mw_aged;

  always_comb begin : p_mw_cand
    for (int c = 0; c < NCH; c++) begin
      mw_aged[c]   = (mw_age_r[c] == '1);
      mw_cand[c]   = i_mw_valid[c] && i_wr_ok[c];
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

  assign mw_take    = i_enable && (mw_cand != '0) && ((mw_urgent != '0) || (req_elig == '0));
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
    .i_enable    (i_enable && !mw_take),
    .o_gnt       (gnt),
    .o_gnt_valid (port_gnt_valid)
  );

  assign o_gnt_valid = port_gnt_valid || mw_take;
  assign o_rd_ready  = gnt[NP-1:0];
  assign o_wr_ready  = gnt[NREQ-1:NP];
  assign o_gnt_wr    = |gnt[NREQ-1:NP] || mw_take;
  assign o_gnt_ch    = ch_oh(o_gnt_hdr.addr);

  // Payload multiplexers (AND-OR over the one-hot grant).
  always_comb begin : p_gnt_hdr
    o_gnt_hdr       = '0;
    o_gnt_hdr.is_wr = o_gnt_wr;
    for (int c = 0; c < NCH; c++) begin
      if (mw_sel[c]) begin
        o_gnt_hdr.is_weak  = i_mw_weak[c];
        o_gnt_hdr.addr     = i_mw_addr[c];
        o_gnt_hdr.addr_par = i_mw_addr_par[c];
      end
    end
    for (int p = 0; p < NP; p++) begin
      if (gnt[p]) begin
        o_gnt_hdr.port     = o_gnt_hdr.port | CFG.PORT_W'(p);
        o_gnt_hdr.addr     = o_gnt_hdr.addr | i_rd_addr[p];
        o_gnt_hdr.addr_par = o_gnt_hdr.addr_par | i_rd_addr_par[p];
        o_gnt_hdr.qos      = o_gnt_hdr.qos | i_rd_qos[p];
        o_gnt_hdr.slot     = o_gnt_hdr.slot | i_rd_slot[p];
      end
      if (gnt[NP+p]) begin
        o_gnt_hdr.port     = o_gnt_hdr.port | CFG.PORT_W'(p);
        o_gnt_hdr.addr     = o_gnt_hdr.addr | i_wr_addr[p];
        o_gnt_hdr.addr_par = o_gnt_hdr.addr_par | i_wr_addr_par[p];
        o_gnt_hdr.qos      = o_gnt_hdr.qos | i_wr_qos[p];
      end
    end
  end

  // Exclusive fields of the granted request (zero for maintenance writes).
  always_comb begin : p_gnt_excl
    o_gnt_excl = '0;
    for (int p = 0; p < NP; p++) begin
      if (gnt[p]) o_gnt_excl = o_gnt_excl | i_rd_excl[p];
      if (gnt[NP+p]) o_gnt_excl = o_gnt_excl | i_wr_excl[p];
    end
  end

  always_comb begin : p_gnt_wdat
    o_gnt_wdat = '0;
    for (int c = 0; c < NCH; c++) begin
      if (mw_sel[c]) begin
        o_gnt_wdat.data   = i_mw_data[c];
        o_gnt_wdat.mask   = '1;
        o_gnt_wdat.par    = i_mw_par[c];
        o_gnt_wdat.poison = i_mw_poison[c];
      end
    end
    for (int p = 0; p < NP; p++) begin
      if (gnt[NP+p]) begin
        o_gnt_wdat.data   = o_gnt_wdat.data | i_wr_data[p];
        o_gnt_wdat.mask   = o_gnt_wdat.mask | i_wr_mask[p];
        o_gnt_wdat.par    = o_gnt_wdat.par | i_wr_par[p];
        o_gnt_wdat.poison = o_gnt_wdat.poison | i_wr_poison[p];
      end
    end
  end

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({o_wr_ready, o_rd_ready}));
  a_mw_port_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !((o_mw_ready != '0) && (gnt != '0)));
  a_mw_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_mw_ready));
  a_port_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) port_hold |-> (gnt == '0));
  a_gnt_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gnt_valid |-> i_enable);
  // A granted line's channel can take it.
  a_gnt_ch_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gnt_valid |-> ((o_gnt_ch & (o_gnt_wr ? i_wr_ok : i_rd_ok)) != '0));
  for (genvar p = 0; p < NP; p++) begin : g_port_sva
    a_block_no_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_excl_wr_block[p] |-> !gnt[NP+p]);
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
