// ard_port_wr: write side of the port front-end.
// Function: decodes the AW at the head of the AW FIFO, assembles the W beats of that burst (in
// AW order: AXI4 has no write interleaving) into lines with a byte mask and the AXI byte parity,
// checks the W parity of every written byte, maps each line and sends one write line request
// per visit. Transactions with a protocol error or outside the mapped window take their W beats
// without a DRAM access. B responses are queued in write order (which is also same-ID order):
// a write's B is queued when its last line is accepted, or when its last beat is taken for a
// write without DRAM access and every older line has been accepted.
// Fail-safe (i_fs): every burst takes its beats without a line request (a new AW is decoded as
// SLVERR) and is answered SLVERR with its last beat; a request already registered stays frozen
// towards the arbiter (no grant comes), its B (last line of a write) is queued SLVERR at once,
// and i_fs_clr drops it. o_fs_txn pulses with every B that the fail-safe answers. An exclusive
// write whose B waits for the monitor's answer gets its B SLVERR at once and the answer is
// dropped; a burst denied by the secure-region filter in the fail-safe is answered SLVERR by
// the fail-safe (o_fs_txn) and still logged as denied (o_deny).
// Latency: a visit's last beat is merged straight into the request register (the request is
// valid in the next cycle). One W beat per cycle.
// Handshakes: AW and W FIFO heads valid/ready; line requests valid/ready with a registered
// payload stable until accepted; B queue valid/ready. The number of writes decoded and not yet
// answered (in the B queue or in progress) never exceeds CFG.MAX_WR_TXN.
module ard_port_wr
  import ard_pkg::*;
  import ard_ddr5_pkg::ddr5_amap_cfg_t;
  import ard_csr_pkg::*;
  import ard_port_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  amap_cfg_t                     i_amap,          // DDR4 map; the window in both
  input  ddr5_amap_cfg_t                i_d5_amap,       // DDR5 map (PROTO_DDR5)
  // Secure-region filter's answer for the AW FIFO head (ard_port_sec)
  input  logic                          i_aw_deny,
  input  logic                          i_deny_decerr,   // denied: DECERR (0: SLVERR)
  // Diagnostic injection of a W parity error (INJ_PORT_PARITY at this port)
  input  logic                          i_par_inj_en,
  input  logic                          i_par_inj_once,
  input  logic [15:0]                   i_par_inj_skip,  // W beats passed over first
  // Fail-safe
  input  logic                          i_fs,
  input  logic                          i_fs_clr,
  // AW FIFO head
  input  logic                          i_aw_valid,
  output logic                          o_aw_ready,
  input  ax_t                           i_aw,
  // W FIFO head
  input  logic                          i_w_valid,
  output logic                          o_w_ready,
  input  logic [CFG.AXI_DATA_W-1:0]     i_w_data,
  input  logic [CFG.AXI_STRB_W-1:0]     i_w_strb,
  input  logic [CFG.AXI_STRB_W-1:0]     i_w_par,
  input  logic                          i_w_last,
  // Write line requests to the arbiter
  output logic                          o_wr_req_valid,
  input  logic                          i_wr_req_ready,
  output line_addr_t                    o_wr_req_addr,
  output logic [LINE_ADDR_PAR_W-1:0]    o_wr_req_addr_par,
  output logic [AXI_QOS_W-1:0]          o_wr_req_qos,
  output logic [CFG.LINE_W-1:0]         o_wr_req_data,
  output logic [CFG.LINE_BYTES-1:0]     o_wr_req_mask,
  output logic [CFG.LINE_BYTES-1:0]     o_wr_req_par,
  output logic                          o_wr_req_poison,
  output excl_req_t                     o_wr_req_excl,   // exclusive-monitor fields
  // Exclusive-monitor answer for the first line of an exclusive write (two cycles after its
  // grant): 1 = the write is done and answered EXOKAY, 0 = nothing is written, OKAY
  input  logic                          i_excl_resp_valid,
  input  logic                          i_excl_resp_ok,
  // B queue head (to the B FIFO)
  output logic                          o_b_valid,
  input  logic                          i_b_ready,
  output logic [AXI_ID_W-1:0]           o_b_id,
  output logic [AXI_RESP_W-1:0]         o_b_resp,
  // Status
  output logic                          o_aw_par_err,    // AW address parity error (pulse)
  output logic                          o_w_par_err,     // W data parity error (pulse)
  output logic                          o_fs_txn,        // B answered by the fail-safe (pulse)
  output logic                          o_deny,          // AW denied by the filter (pulse)
  output logic                          o_busy
);

  localparam int unsigned NW = CFG.MAX_WR_TXN;
  localparam int unsigned OFFS = CFG.OFFS_W;
  localparam int unsigned BB = CFG.AXI_STRB_W;  // bus bytes
  localparam int unsigned BUS_W = $clog2(BB);
  localparam int unsigned LB = CFG.LINE_BYTES;
  localparam int unsigned CHUNKS = CFG.BEATS_PER_LINE;
  localparam int unsigned CHUNK_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam int unsigned BQ_W = AXI_ID_W + AXI_RESP_W;
  localparam int unsigned WCNT_W = $clog2(NW + 1);

  // ---------------------------------------------------------------------------------------------
  // Burst state
  // ---------------------------------------------------------------------------------------------
  ax_dec_t dec;

  logic                   w_act_r;     // a burst is being assembled
  logic                   w_act_nxt;
  logic                   w_vstart_r;  // the next beat starts a visit
  logic                   w_vstart_nxt;
  logic                   w_drop_r;    // no DRAM access: take the beats only
  logic                   w_drop_nxt;
  logic                   w_poison_r;  // address parity error: every line poisoned
  logic                   w_poison_nxt;
  logic                   w_slverr_r;  // SLVERR so far
  logic                   w_slverr_nxt;
  logic                   w_decerr_r;
  logic                   w_decerr_nxt;
  logic [AXI_ID_W-1:0]    w_id_r;
  logic [AXI_ID_W-1:0]    w_id_nxt;
  logic [AXI_ADDR_W-1:0]  w_addr_r;    // address of the next beat
  logic [AXI_ADDR_W-1:0]  w_addr_nxt;
  logic [AXI_LEN_W-1:0]   w_left_r;    // beats after the next one
  logic [AXI_LEN_W-1:0]   w_left_nxt;
  logic [AXI_SIZE_W-1:0]  w_size_r;
  logic [AXI_SIZE_W-1:0]  w_size_nxt;
  logic [AXI_BURST_W-1:0] w_burst_r;
  logic [AXI_BURST_W-1:0] w_burst_nxt;
  logic [PAGE_W-1:0]      w_wmask_r;
  logic [PAGE_W-1:0]      w_wmask_nxt;
  logic [AXI_QOS_W-1:0]   w_qos_r;
  logic [AXI_QOS_W-1:0]   w_qos_nxt;
  excl_req_t              w_xinfo_r;   // exclusive fields of the burst
  excl_req_t              w_xinfo_nxt;
  logic                   w_first_r;   // the next line request is the burst's first
  logic                   w_first_nxt;

  // Line buffer of the visit being assembled.
  logic [CFG.LINE_W-1:0]  lb_data_r;
  logic [LB-1:0]          lb_mask_r;
  logic [LB-1:0]          lb_par_r;
  logic                   lb_poison_r;

  // Request register.
  logic                       wq_valid_r;
  logic                       wq_valid_nxt;
  line_addr_t                 wq_addr_r;
  logic [LINE_ADDR_PAR_W-1:0] wq_addr_par_r;
  logic [AXI_QOS_W-1:0]       wq_qos_r;
  logic [CFG.LINE_W-1:0]      wq_data_r;
  logic [LB-1:0]              wq_mask_r;
  logic [LB-1:0]              wq_par_r;
  logic                       wq_poison_r;
  logic                       wq_blast_r;  // last line of its write: queue the B on accept
  logic [AXI_ID_W-1:0]        wq_bid_r;
  logic [AXI_RESP_W-1:0]      wq_bresp_r;
  logic                       wq_dead_r;   // frozen by the fail-safe: its B is queued
  logic                       wq_live;     // a request that still waits for its grant
  logic                       wq_kill;     // the fail-safe takes the request over now
  logic                       w_fs_r;      // burst decoded in the fail-safe
  logic                       w_drop;      // no DRAM access for this beat (drop or fail-safe)
  logic                       fs_touch;    // the fail-safe answers this burst
  txn_kind_e                  dec_kind;    // with the fail-safe's SLVERR
  excl_req_t                  wq_excl_r;

  // Exclusive write answer: the B of an exclusive write waits for the monitor's answer; no
  // later line is loaded meanwhile, so B stays in write order.
  logic                       xb_wait_r;   // last line accepted, B not yet queued
  logic                       xb_wait_nxt;
  logic [AXI_ID_W-1:0]        xb_id_r;
  logic [AXI_RESP_W-1:0]      xb_resp_r;   // response before the monitor's answer
  logic                       xres_have_r; // the monitor's answer arrived
  logic                       xres_have_nxt;
  logic                       xres_ok_r;
  logic                       wq_xlast_acc; // the last line of an exclusive write is accepted
  logic                       xb_push;
  logic [AXI_RESP_W-1:0]      xb_resp;
  logic                       xb_fs;       // the fail-safe answers the waiting exclusive B

  logic                   beat_last;
  logic [PAGE_W-1:0]      addr_nx;
  logic                   visit_end;
  logic                   out_free;
  logic                   w_fire;
  logic                   wq_load;
  logic                   aw_load;
  logic                   room;
  logic [BB-1:0]          lane;
  logic [BB-1:0]          eff_strb;
  logic                   perr;
  logic [CHUNK_W-1:0]     chunk;
  logic [CFG.LINE_W-1:0]  m_data;
  logic [LB-1:0]          m_mask;
  logic [LB-1:0]          m_par;
  logic                   m_poison;
  logic [AXI_RESP_W-1:0]  cur_resp;
  line_addr_t             map_line;
  logic [LINE_ADDR_PAR_W-1:0] map_par;

  // B queue and the count of writes decoded and not yet queued there.
  logic                   b_push;
  logic [BQ_W-1:0]        b_push_data;
  logic                   bq_ready;
  logic [BQ_W-1:0]        bq_data;
  logic [WCNT_W-1:0]      bq_count;
  logic [WCNT_W-1:0]      inflight_r;
  logic [WCNT_W-1:0]      inflight_nxt;

  assign dec       = sec_apply(ax_decode(i_aw, i_amap.win_base, i_amap.win_limit, BUS_W, 1'b1),
                               i_aw_deny, i_deny_decerr);
  assign dec_kind  = i_fs ? TXN_SLVERR : dec.kind;
  assign wq_live   = wq_valid_r && !wq_dead_r;
  assign wq_kill   = i_fs && wq_live;
  assign w_drop    = w_drop_r || i_fs;
  assign fs_touch  = w_fs_r || (i_fs && !w_drop_r);
  assign beat_last = (w_left_r == '0);
  assign addr_nx   = beat_next(w_addr_r[PAGE_W-1:0], w_size_r, w_burst_r, w_wmask_r);
  assign visit_end = beat_last || (addr_nx[PAGE_W-1:OFFS] != w_addr_r[PAGE_W-1:OFFS]);
  // The accept of an exclusive write's last line frees no room: the next line waits until the
  // exclusive B is queued.
  assign wq_xlast_acc = wq_valid_r && i_wr_req_ready && wq_blast_r && wq_excl_r.excl;
  assign out_free  = (!wq_valid_r || (i_wr_req_ready && !wq_xlast_acc)) && !xb_wait_r;
  // A dropped write queues its B with its last beat, behind every older line and behind a
  // waiting exclusive B (in the fail-safe behind the B of a frozen request or of the waiting
  // exclusive write, both queued in the cycle the fail-safe takes them over).
  assign w_fire    = w_act_r && i_w_valid &&
      (w_drop ? (!beat_last || (!wq_live && !xb_wait_r)) : (!visit_end || out_free));
  assign wq_load   = w_fire && visit_end && !w_drop;
  assign room      = (32'(bq_count) + 32'(inflight_r)) < NW;
  assign aw_load   = i_aw_valid && room && (!w_act_r || (w_fire && beat_last));
  assign o_aw_ready = aw_load;
  assign o_w_ready = w_fire;

  // ---------------------------------------------------------------------------------------------
  // Diagnostic injection: after `skip` accepted W beats, the next one (with `once`) or every one
  // is taken as having a parity error, so the checker, the poison and the SLVERR path run.
  // ---------------------------------------------------------------------------------------------
  logic        par_inj_armed_r;
  logic [15:0] par_inj_cnt_r;
  logic        par_inj_elig;
  logic        par_inj;

  assign par_inj_elig = w_fire && !w_drop && i_par_inj_en && par_inj_armed_r;
  assign par_inj      = par_inj_elig && (par_inj_cnt_r == i_par_inj_skip);

  always_ff @(posedge i_clk) begin : p_par_inj_regs
    if (!i_rst_n || !i_par_inj_en) begin
      par_inj_armed_r <= 1'b1;
      par_inj_cnt_r   <= '0;
    end else if (par_inj && i_par_inj_once) begin
      par_inj_armed_r <= 1'b0;
    end else if (par_inj_elig && !par_inj) begin
      par_inj_cnt_r <= par_inj_cnt_r + 16'd1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Byte lanes, W parity check and merge into the line
  // ---------------------------------------------------------------------------------------------
  always_comb begin : c_lanes
    logic [BUS_W:0] lo;
    logic [BUS_W:0] hi;  // one past the last lane of the beat's container
    lo = {1'b0, w_addr_r[BUS_W-1:0]};
    hi = {1'b0, w_addr_r[BUS_W-1:0] & ~BUS_W'(size_mask(w_size_r))} +
        ((BUS_W + 1)'(1) << w_size_r);
    for (int k = 0; k < BB; k++) begin
      lane[k] = ((BUS_W + 1)'(k) >= lo) && ((BUS_W + 1)'(k) < hi);
    end
    eff_strb = i_w_strb & lane;
    perr     = 1'b0;
    for (int k = 0; k < BB; k++) begin
      perr |= eff_strb[k] && ((^i_w_data[k*8+:8]) != i_w_par[k]);
    end
    perr |= par_inj;
    if (w_drop) perr = 1'b0;
  end

  assign chunk = CHUNK_W'(w_addr_r[OFFS-1:BUS_W]);

  always_comb begin : c_merge
    for (int c = 0; c < CHUNKS; c++) begin
      for (int k = 0; k < BB; k++) begin
        if ((chunk == CHUNK_W'(c)) && eff_strb[k]) begin
          m_data[(c*BB+k)*8+:8] = i_w_data[k*8+:8];
          m_mask[c*BB+k]        = 1'b1;
          m_par[c*BB+k]         = i_w_par[k];
        end else begin
          // Bytes not written in this visit are zero with zero parity.
          m_data[(c*BB+k)*8+:8] = w_vstart_r ? 8'h00 : lb_data_r[(c*BB+k)*8+:8];
          m_mask[c*BB+k]        = !w_vstart_r && lb_mask_r[c*BB+k];
          m_par[c*BB+k]         = !w_vstart_r && lb_par_r[c*BB+k];
        end
      end
    end
    m_poison = (!w_vstart_r && lb_poison_r) || perr || w_poison_r;
  end

  always_comb begin : c_cur_resp
    if (w_decerr_r) cur_resp = RESP_DECERR;
    else if (w_slverr_r || perr || i_fs) cur_resp = RESP_SLVERR;
    else cur_resp = RESP_OKAY;
  end

  // ---------------------------------------------------------------------------------------------
  // Burst state next
  // ---------------------------------------------------------------------------------------------
  always_comb begin : c_burst
    w_act_nxt    = w_act_r;
    w_vstart_nxt = w_vstart_r;
    w_drop_nxt   = w_drop_r;
    w_poison_nxt = w_poison_r;
    w_slverr_nxt = w_slverr_r;
    w_decerr_nxt = w_decerr_r;
    w_id_nxt     = w_id_r;
    w_addr_nxt   = w_addr_r;
    w_left_nxt   = w_left_r;
    w_size_nxt   = w_size_r;
    w_burst_nxt  = w_burst_r;
    w_wmask_nxt  = w_wmask_r;
    w_qos_nxt    = w_qos_r;
    w_xinfo_nxt  = w_xinfo_r;
    w_first_nxt  = w_first_r && !wq_load;
    if (w_fire) begin
      w_vstart_nxt           = visit_end;
      w_slverr_nxt           = w_slverr_r || perr;
      w_addr_nxt[PAGE_W-1:0] = addr_nx;
      w_left_nxt             = w_left_r - 1'b1;
      if (beat_last) w_act_nxt = 1'b0;
    end
    if (aw_load) begin
      w_act_nxt    = 1'b1;
      w_vstart_nxt = 1'b1;
      w_drop_nxt   = (dec_kind == TXN_SLVERR) || (dec_kind == TXN_DECERR);
      w_poison_nxt = (dec_kind == TXN_POISON);
      w_slverr_nxt = (dec_kind == TXN_SLVERR) || (dec_kind == TXN_POISON);
      w_decerr_nxt = (dec_kind == TXN_DECERR);
      w_id_nxt     = i_aw.id;
      w_addr_nxt   = i_aw.addr;
      w_left_nxt   = i_aw.len;
      w_size_nxt   = i_aw.size;
      w_burst_nxt  = i_aw.burst;
      w_wmask_nxt  = (i_aw.burst == BURST_WRAP) ? wrap_mask(i_aw.len, i_aw.size) : '0;
      w_qos_nxt    = i_aw.qos;
      w_xinfo_nxt  = excl_info(i_aw, dec.excl, 1'b0, 1'b0);
      w_first_nxt  = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_act_r    <= 1'b0;
      w_vstart_r <= 1'b1;
      w_drop_r   <= 1'b0;
      w_poison_r <= 1'b0;
      w_slverr_r <= 1'b0;
      w_decerr_r <= 1'b0;
      inflight_r <= '0;
      wq_valid_r <= 1'b0;
      wq_dead_r  <= 1'b0;
      w_fs_r     <= 1'b0;
    end else begin
      w_act_r    <= w_act_nxt;
      w_vstart_r <= w_vstart_nxt;
      w_drop_r   <= w_drop_nxt;
      w_poison_r <= w_poison_nxt;
      w_slverr_r <= w_slverr_nxt;
      w_decerr_r <= w_decerr_nxt;
      inflight_r <= inflight_nxt;
      wq_valid_r <= wq_valid_nxt;
      if (i_fs_clr) wq_dead_r <= 1'b0;
      else if (wq_kill) wq_dead_r <= 1'b1;
      if (aw_load) w_fs_r <= i_fs;
    end
  end

  always_ff @(posedge i_clk) begin
    w_id_r    <= w_id_nxt;
    w_addr_r  <= w_addr_nxt;
    w_left_r  <= w_left_nxt;
    w_size_r  <= w_size_nxt;
    w_burst_r <= w_burst_nxt;
    w_wmask_r <= w_wmask_nxt;
    w_qos_r   <= w_qos_nxt;
    w_xinfo_r <= w_xinfo_nxt;
    w_first_r <= w_first_nxt;
    if (w_fire) begin
      lb_data_r   <= m_data;
      lb_mask_r   <= m_mask;
      lb_par_r    <= m_par;
      lb_poison_r <= m_poison;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Request register
  // ---------------------------------------------------------------------------------------------
  ard_port_map #(
    .CFG(CFG)
  ) u_map (
    .i_amap     (i_amap),
    .i_d5_amap  (i_d5_amap),
    .i_addr     (w_addr_r),
    .o_line     (map_line),
    .o_line_par (map_par)
  );

  excl_req_t wq_excl_nxt;

  always_comb begin : c_wq_excl
    wq_excl_nxt       = w_xinfo_r;
    wq_excl_nxt.first = w_first_r;
    wq_excl_nxt.last  = beat_last;
  end

  always_comb begin : c_wq_valid
    wq_valid_nxt = wq_valid_r;
    if (i_fs_clr) wq_valid_nxt = 1'b0;
    else if (i_fs) wq_valid_nxt = wq_valid_r;
    else if (wq_load) wq_valid_nxt = 1'b1;
    else if (i_wr_req_ready) wq_valid_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (wq_load) begin
      wq_addr_r     <= map_line;
      wq_addr_par_r <= map_par;
      wq_qos_r      <= w_qos_r;
      wq_data_r     <= m_data;
      wq_mask_r     <= m_mask;
      wq_par_r      <= m_par;
      wq_poison_r   <= m_poison;
      wq_blast_r    <= beat_last;
      wq_bid_r      <= w_id_r;
      wq_bresp_r    <= cur_resp;
      wq_excl_r     <= wq_excl_nxt;
    end
  end

  assign o_wr_req_valid    = wq_valid_r;
  assign o_wr_req_addr     = wq_addr_r;
  assign o_wr_req_addr_par = wq_addr_par_r;
  assign o_wr_req_qos      = wq_qos_r;
  assign o_wr_req_data     = wq_data_r;
  assign o_wr_req_mask     = wq_mask_r;
  assign o_wr_req_par      = wq_par_r;
  assign o_wr_req_poison   = wq_poison_r;
  assign o_wr_req_excl     = wq_excl_r;

  // ---------------------------------------------------------------------------------------------
  // B queue
  // ---------------------------------------------------------------------------------------------
  // Exclusive B: a W parity error (SLVERR) stands; otherwise the monitor's answer. In the
  // fail-safe the waiting B is queued SLVERR at once without the answer (the back end no
  // longer issues the write); an answer still on its way from a grant before the fatal fault,
  // or one already held for a write whose last line is frozen, is dropped, so that none is
  // left for the next exclusive write after the software re-initialization.
  assign xb_fs   = xb_wait_r && i_fs;
  assign xb_push = xb_wait_r && (xres_have_r || i_fs);
  assign xb_resp = xb_fs ? RESP_SLVERR : (xb_resp_r != RESP_OKAY) ? xb_resp_r :
      (xres_ok_r ? RESP_EXOKAY : RESP_OKAY);

  always_comb begin : c_xb
    xb_wait_nxt   = (xb_wait_r && !xb_push) || wq_xlast_acc;
    xres_have_nxt = ((xres_have_r && !xb_push) || i_excl_resp_valid) && !i_fs && !i_fs_clr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xb_wait_r   <= 1'b0;
      xres_have_r <= 1'b0;
    end else begin
      xb_wait_r   <= xb_wait_nxt;
      xres_have_r <= xres_have_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wq_xlast_acc) begin
      xb_id_r   <= wq_bid_r;
      xb_resp_r <= wq_bresp_r;
    end
    if (i_excl_resp_valid) xres_ok_r <= i_excl_resp_ok;
  end

  always_comb begin : c_b_push
    b_push      = 1'b0;
    b_push_data = {w_id_r, cur_resp};
    o_fs_txn    = 1'b0;
    if (xb_push) begin
      b_push      = 1'b1;
      b_push_data = {xb_id_r, xb_resp};
      o_fs_txn    = xb_fs;
    end else if (wq_kill && wq_blast_r) begin
      b_push      = 1'b1;
      b_push_data = {wq_bid_r, RESP_SLVERR};
      o_fs_txn    = 1'b1;
    end else if (wq_valid_r && i_wr_req_ready && wq_blast_r && !wq_excl_r.excl) begin
      b_push      = 1'b1;
      b_push_data = {wq_bid_r, wq_bresp_r};
    end else if (w_fire && beat_last && w_drop) begin
      b_push   = 1'b1;
      o_fs_txn = fs_touch;
    end
  end

  always_comb begin : c_inflight
    inflight_nxt = inflight_r;
    case ({
      aw_load, b_push
    })
      2'b10:   inflight_nxt = inflight_r + 1'b1;
      2'b01:   inflight_nxt = inflight_r - 1'b1;
      default: inflight_nxt = inflight_r;
    endcase
  end

  ard_sync_fifo #(
    .WIDTH (BQ_W),
    .DEPTH (NW)
  ) u_bq (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (b_push),
    .o_ready (bq_ready),
    .i_data  (b_push_data),
    .o_valid (o_b_valid),
    .i_ready (i_b_ready),
    .o_data  (bq_data),
    .o_count (bq_count)
  );

  assign o_b_id    = bq_data[BQ_W-1:AXI_RESP_W];
  assign o_b_resp  = bq_data[AXI_RESP_W-1:0];
  assign o_aw_par_err = aw_load && dec.par_err;
  assign o_w_par_err  = w_fire && perr;
  assign o_deny       = aw_load && dec.deny;
  // A request frozen by the fail-safe is not outstanding work of the port; a waiting exclusive
  // B is (the fail-safe queues it at once).
  assign o_busy    = w_act_r || wq_live || (inflight_r != '0) || o_b_valid || xb_wait_r ||
      xres_have_r;

  if (!cfg_ok(CFG) || (CHUNKS < 2) || (LB != CHUNKS * BB)) begin : g_cfg_check
    $error("ard_port_wr: unsupported configuration");
  end

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_wr_req_valid && !i_wr_req_ready && !i_fs_clr) |=>
      (o_wr_req_valid && $stable(
      o_wr_req_addr
  ) && $stable(
      o_wr_req_addr_par
  ) && $stable(
      o_wr_req_qos
  ) && $stable(
      o_wr_req_data
  ) && $stable(
      o_wr_req_mask
  ) && $stable(
      o_wr_req_par
  ) && $stable(
      o_wr_req_poison
  )));
  a_bq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_push |-> bq_ready);
  a_table_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (32'(bq_count) + 32'(inflight_r)) <= NW);
  // One exclusive answer at a time: the next exclusive write's first line is loaded only after
  // the previous exclusive B is queued.
  a_excl_resp_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_excl_resp_valid |-> !xres_have_r);
  a_excl_b_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(xb_push && wq_valid_r && i_wr_req_ready && wq_blast_r));
  // While an exclusive B waits no line is registered, so it never competes with a frozen
  // request's B or a line accept for the B queue.
  a_excl_wait_no_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) xb_wait_r |-> !wq_valid_r);
  // In the fail-safe no exclusive B waits for the monitor longer than one cycle (no grant, so
  // no new wait; the waiting one is queued SLVERR at once): nothing hangs on a lost answer.
  a_fs_excl_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fs |=> (!i_fs || !xb_wait_r));
  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_fire |-> (i_w_last == beat_last));
`endif

endmodule
