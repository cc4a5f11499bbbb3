// ard_port_rd: read side of the port front-end up to the reorder buffer.
// Function: decodes the AR at the head of the AR FIFO into the read transaction table
// (CFG.MAX_RD_TXN entries), keeps same-ID order with a predecessor link per entry, splits each
// burst into line visits in transaction order, allocates one reorder slot per visit from the
// slot free list and sends one line request per cycle with the mapped line address. Offers the
// R sequencer, from a register, the next transaction that may start its R stream; the burst
// fields of the offer come from a table RAM (ard_ram_1r1w) read while the offer is picked.
// Latency: the first line request of an AR is registered in the cycle the AR leaves the FIFO
// (decode, map and slot allocation in that cycle); further visits follow one per cycle.
// Handshakes: AR FIFO head valid/ready; line requests valid/ready with a registered payload
// that stays stable until accepted; allocation events and R-sequencer events are pulses.
// R-start rules: an entry may start when it has no unstarted same-ID predecessor and either
// holds slots for all its visits, or is the transaction being split and holds every slot in
// use. Error transactions (no DRAM access) hold no slots and may start at once.
// Fail-safe (i_fs): a new AR is decoded as SLVERR without DRAM access; the visits still to split
// take their slots without a line request (the reorder buffer answers them SLVERR); a request
// already registered stays frozen (no grant comes) and is dropped by i_fs_clr.
module ard_port_rd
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
  // Secure-region filter's answer for the AR FIFO head (ard_port_sec)
  input  logic                          i_ar_deny,
  input  logic                          i_deny_decerr,   // denied: DECERR (0: SLVERR)
  // AR FIFO head
  input  logic                          i_ar_valid,
  output logic                          o_ar_ready,
  input  ax_t                           i_ar,
  // Read line requests to the arbiter
  output logic                          o_rd_req_valid,
  input  logic                          i_rd_req_ready,
  output line_addr_t                    o_rd_req_addr,
  output logic [LINE_ADDR_PAR_W-1:0]    o_rd_req_addr_par,
  output logic [CFG.SLOT_W-1:0]         o_rd_req_slot,
  output logic [AXI_QOS_W-1:0]          o_rd_req_qos,
  output excl_req_t                     o_rd_req_excl,   // exclusive-monitor fields
  // Fail-safe
  input  logic                          i_fs,
  input  logic                          i_fs_clr,
  // Reorder-buffer fills of each channel (observed: first line of a transaction arrived)
  input  logic [CFG.NUM_CH-1:0]                 i_rob_wr_valid,
  input  logic [CFG.NUM_CH-1:0][CFG.SLOT_W-1:0] i_rob_wr_slot,
  // Slot allocation events to the R sequencer
  output logic                          o_alloc_valid,
  output logic                          o_alloc_first,   // first visit of its transaction
  output logic [CFG.RD_TXN_W-1:0]       o_alloc_txn,
  output logic [CFG.SLOT_W-1:0]         o_alloc_slot,
  output logic [CFG.SLOT_W-1:0]         o_alloc_prev,    // slot of the previous visit
  // Next transaction for the R sequencer
  input  logic                          i_eng_valid,     // the sequencer holds i_eng_txn
  input  logic [CFG.RD_TXN_W-1:0]       i_eng_txn,
  input  logic                          i_take,          // the sequencer loads the offer now
  input  logic                          i_take_switch,   // ... in place of an unstarted one
  output logic                          o_pick_valid,
  output logic                          o_pick_ready,    // its first line is in its slot
  output logic                          o_pick_succ,     // same-ID successor of i_eng_txn
  output logic [CFG.RD_TXN_W-1:0]       o_pick_txn,
  output logic [AXI_ID_W-1:0]           o_pick_id,
  output logic [PAGE_W-1:0]             o_pick_addr,
  output logic [AXI_LEN_W-1:0]          o_pick_len,
  output logic [AXI_SIZE_W-1:0]         o_pick_size,
  output logic [AXI_BURST_W-1:0]        o_pick_burst,
  output txn_kind_e                     o_pick_kind,
  output logic                          o_pick_excl,     // exclusive read: beats EXOKAY
  output logic [CFG.SLOT_W-1:0]         o_pick_slot,     // slot of the first visit
  output logic                          o_pick_fs,       // decoded in the fail-safe
  // R sequencer events
  input  logic                          i_commit_valid,  // first beat of i_commit_txn sent
  input  logic [CFG.RD_TXN_W-1:0]       i_commit_txn,
  input  logic                          i_done_valid,    // last beat of i_done_txn sent
  input  logic [CFG.RD_TXN_W-1:0]       i_done_txn,
  input  logic                          i_free_valid,    // slot released
  input  logic [CFG.SLOT_W-1:0]         i_free_slot,
  // Transaction watchdog (ard_port_wdog): the entry an AR taken now goes to, the IDs
  output logic [CFG.RD_TXN_W-1:0]       o_ar_txn,
  output logic [CFG.MAX_RD_TXN-1:0][AXI_ID_W-1:0] o_txn_id,
  // Status
  output logic                          o_par_err,       // AR address parity error (pulse)
  output logic                          o_deny,          // AR denied by the filter (pulse)
  output logic                          o_busy
);

  localparam int unsigned N = CFG.MAX_RD_TXN;
  localparam int unsigned TW = CFG.RD_TXN_W;
  localparam int unsigned S = CFG.ROB_SLOTS;
  localparam int unsigned SW = CFG.SLOT_W;
  localparam int unsigned OFFS = CFG.OFFS_W;
  localparam int unsigned BUS_W = $clog2(CFG.AXI_STRB_W);
  localparam int unsigned SCNT_W = $clog2(S + 1);
  localparam int unsigned TCNT_W = $clog2(N + 1);
  localparam logic [PAGE_W-1:0] LINE_MASK = PAGE_W'((1 << OFFS) - 1);

  // One-hot to index.
  function automatic logic [TW-1:0] oh_idx(input logic [N-1:0] oh);
    logic [TW-1:0] idx;
    idx = '0;
    for (int t = 0; t < N; t++) begin
      if (oh[t]) idx |= TW'(t);
    end
    return idx;
  endfunction

  // Lowest set bit (parallel prefix OR, log2(N) levels).
  function automatic logic [N-1:0] lowest(input logic [N-1:0] vec);
    logic [N-1:0] pre;
    pre = vec;
    for (int s = 1; s < N; s = s * 2) begin
      pre = pre | (pre << s);
    end
    return vec & ~(pre << 1);
  endfunction

  // Round robin: the lowest set bit above ptr, else the lowest set bit.
  function automatic logic [N-1:0] rr_pick(input logic [N-1:0] vec, input logic [TW-1:0] ptr);
    logic [N-1:0] above;
    for (int t = 0; t < N; t++) begin
      above[t] = vec[t] && (TW'(t) > ptr);
    end
    return (|above) ? lowest(above) : lowest(vec);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Decode of the AR FIFO head
  // ---------------------------------------------------------------------------------------------
  ax_dec_t            dec;
  txn_kind_e          dec_kind;    // with the fail-safe's SLVERR
  logic [VISIT_W-1:0] dec_visits;
  logic               dec_data;    // the AR reads DRAM

  assign dec        = sec_apply(ax_decode(i_ar, i_amap.win_base, i_amap.win_limit, BUS_W, 1'b0),
                                i_ar_deny, i_deny_decerr);
  assign dec_kind   = i_fs ? TXN_SLVERR : dec.kind;
  assign dec_visits = ax_visits(i_ar, OFFS);
  assign dec_data   = (dec_kind == TXN_OK);

  // ---------------------------------------------------------------------------------------------
  // Free lists: transaction entries and reorder slots
  // ---------------------------------------------------------------------------------------------
  logic              txn_avail;
  logic [TW-1:0]     txn_idx;
  logic [TCNT_W-1:0] txn_used;
  logic              slot_avail;
  logic [SW-1:0]     slot_idx;
  logic [SCNT_W-1:0] slot_used;
  logic              ar_pop;
  logic              alloc;

  ard_port_freelist #(
    .N     (N),
    .IDX_W (TW)
  ) u_txn_fl (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_alloc    (ar_pop),
    .o_avail    (txn_avail),
    .o_idx      (txn_idx),
    .i_free     (i_done_valid),
    .i_free_idx (i_done_txn),
    .o_used     (txn_used)
  );

  ard_port_freelist #(
    .N     (S),
    .IDX_W (SW)
  ) u_slot_fl (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_alloc    (alloc),
    .o_avail    (slot_avail),
    .o_idx      (slot_idx),
    .i_free     (i_free_valid),
    .i_free_idx (i_free_slot),
    .o_used     (slot_used)
  );

  // ---------------------------------------------------------------------------------------------
  // Splitter: one visit per cycle, the first one straight from the decode
  // ---------------------------------------------------------------------------------------------
  logic                   spl_act_r;
  logic                   spl_act_nxt;
  logic [TW-1:0]          spl_txn_r;
  logic [TW-1:0]          spl_txn_nxt;
  logic [AXI_ADDR_W-1:0]  spl_addr_r;  // AXI address of the next visit's line
  logic [AXI_ADDR_W-1:0]  spl_addr_nxt;
  logic [VISIT_W-1:0]     spl_left_r;  // visits still to send
  logic [VISIT_W-1:0]     spl_left_nxt;
  logic [AXI_BURST_W-1:0] spl_burst_r;
  logic [AXI_BURST_W-1:0] spl_burst_nxt;
  logic [PAGE_W-1:0]      spl_wmask_r;
  logic [PAGE_W-1:0]      spl_wmask_nxt;
  logic [AXI_QOS_W-1:0]   spl_qos_r;
  logic [AXI_QOS_W-1:0]   spl_qos_nxt;
  excl_req_t              spl_xinfo_r;  // exclusive fields of the transaction being split
  excl_req_t              spl_xinfo_nxt;
  logic [SW-1:0]          spl_prev_r;  // slot of the last visit sent
  logic [SW-1:0]          spl_prev_nxt;
  logic [SCNT_W-1:0]      spl_cnt_r;   // slots taken by the transaction being split
  logic [SCNT_W-1:0]      spl_cnt_nxt;
  logic                   out_free;
  logic                   spl_emit;
  logic                   dec_emit;
  logic [PAGE_W-1:0]      dec_wmask;
  logic [PAGE_W-1:0]      dec_line;

  logic                   req_valid_r;
  logic                   req_valid_nxt;
  line_addr_t             req_addr_r;
  logic [LINE_ADDR_PAR_W-1:0] req_par_r;
  logic [SW-1:0]          req_slot_r;
  logic [AXI_QOS_W-1:0]   req_qos_r;
  excl_req_t              req_excl_r;
  line_addr_t             map_line;
  logic [LINE_ADDR_PAR_W-1:0] map_par;

  // In the fail-safe the request register is frozen (never granted) and counts as free: the
  // visits still to split take their slots without a request.
  assign out_free  = !req_valid_r || i_rd_req_ready || i_fs;
  assign spl_emit  = spl_act_r && slot_avail && out_free;
  assign dec_emit  = !spl_act_r && i_ar_valid && txn_avail && dec_data && slot_avail && out_free;
  assign ar_pop    = i_ar_valid && txn_avail &&
      (!dec_data || (!spl_act_r && slot_avail && out_free));
  assign alloc     = spl_emit || dec_emit;
  assign o_ar_ready = ar_pop;
  assign dec_wmask = wrap_mask(i_ar.len, i_ar.size);
  assign dec_line  = i_ar.addr[PAGE_W-1:0] & ~LINE_MASK;

  always_comb begin : c_spl
    spl_act_nxt   = spl_act_r;
    spl_txn_nxt   = spl_txn_r;
    spl_addr_nxt  = spl_addr_r;
    spl_left_nxt  = spl_left_r;
    spl_burst_nxt = spl_burst_r;
    spl_wmask_nxt = spl_wmask_r;
    spl_qos_nxt   = spl_qos_r;
    spl_xinfo_nxt = spl_xinfo_r;
    spl_prev_nxt  = spl_prev_r;
    spl_cnt_nxt   = spl_cnt_r;
    if (dec_emit) begin
      spl_act_nxt   = (dec_visits != VISIT_W'(1));
      spl_txn_nxt   = txn_idx;
      spl_addr_nxt  = {i_ar.addr[AXI_ADDR_W-1:PAGE_W],
                       line_next(dec_line, i_ar.burst, dec_wmask, OFFS)};
      spl_left_nxt  = dec_visits - 1'b1;
      spl_burst_nxt = i_ar.burst;
      spl_wmask_nxt = dec_wmask;
      spl_qos_nxt   = i_ar.qos;
      spl_xinfo_nxt = excl_info(i_ar, dec.excl, 1'b0, 1'b0);
      spl_prev_nxt  = slot_idx;
      spl_cnt_nxt   = SCNT_W'(1);
    end else if (spl_emit) begin
      spl_act_nxt                = (spl_left_r != VISIT_W'(1));
      spl_addr_nxt[PAGE_W-1:0]   = line_next(spl_addr_r[PAGE_W-1:0], spl_burst_r, spl_wmask_r,
                                             OFFS);
      spl_left_nxt               = spl_left_r - 1'b1;
      spl_prev_nxt               = slot_idx;
      spl_cnt_nxt                = spl_cnt_r + 1'b1;
    end
  end

  ard_port_map #(
    .CFG(CFG)
  ) u_map (
    .i_amap     (i_amap),
    .i_d5_amap  (i_d5_amap),
    .i_addr     (spl_act_r ? spl_addr_r : i_ar.addr),
    .o_line     (map_line),
    .o_line_par (map_par)
  );

  // Exclusive fields of the line request: first visit from the decode, later ones from the
  // splitter; the last visit is flagged for the monitor's atomic write window.
  excl_req_t req_excl_nxt;

  always_comb begin : c_req_excl
    if (spl_act_r) begin
      req_excl_nxt       = spl_xinfo_r;
      req_excl_nxt.first = 1'b0;
      req_excl_nxt.last  = (spl_left_r == VISIT_W'(1));
    end else begin
      req_excl_nxt = excl_info(i_ar, dec.excl, 1'b1, dec_visits == VISIT_W'(1));
    end
  end

  always_comb begin : c_req_valid
    req_valid_nxt = req_valid_r;
    if (i_fs_clr) req_valid_nxt = 1'b0;
    else if (i_fs) req_valid_nxt = req_valid_r;
    else if (alloc) req_valid_nxt = 1'b1;
    else if (i_rd_req_ready) req_valid_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spl_act_r   <= 1'b0;
      req_valid_r <= 1'b0;
    end else begin
      spl_act_r   <= spl_act_nxt;
      req_valid_r <= req_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    spl_txn_r   <= spl_txn_nxt;
    spl_addr_r  <= spl_addr_nxt;
    spl_left_r  <= spl_left_nxt;
    spl_burst_r <= spl_burst_nxt;
    spl_wmask_r <= spl_wmask_nxt;
    spl_qos_r   <= spl_qos_nxt;
    spl_xinfo_r <= spl_xinfo_nxt;
    spl_prev_r  <= spl_prev_nxt;
    spl_cnt_r   <= spl_cnt_nxt;
    if (alloc && !i_fs) begin
      req_addr_r <= map_line;
      req_par_r  <= map_par;
      req_slot_r <= slot_idx;
      req_qos_r  <= spl_act_r ? spl_qos_r : i_ar.qos;
      req_excl_r <= req_excl_nxt;
    end
  end

  assign o_rd_req_valid    = req_valid_r;
  assign o_rd_req_addr     = req_addr_r;
  assign o_rd_req_addr_par = req_par_r;
  assign o_rd_req_slot     = req_slot_r;
  assign o_rd_req_qos      = req_qos_r;
  assign o_rd_req_excl     = req_excl_r;

  assign o_alloc_valid = alloc;
  assign o_alloc_first = !spl_act_r;
  assign o_alloc_txn   = spl_act_r ? spl_txn_r : txn_idx;
  assign o_alloc_slot  = slot_idx;
  assign o_alloc_prev  = spl_prev_r;
  assign o_ar_txn      = txn_idx;

  // ---------------------------------------------------------------------------------------------
  // Read transaction table
  // ---------------------------------------------------------------------------------------------
  // Control state per entry (reset).
  logic [N-1:0]        t_valid_r;
  logic [N-1:0]        t_valid_nxt;
  logic [N-1:0]        t_started_r;     // first beat sent
  logic [N-1:0]        t_started_nxt;
  logic [N-1:0]        t_blocked_r;     // an unstarted same-ID predecessor exists
  logic [N-1:0]        t_blocked_nxt;
  logic [N-1:0]        t_tail_r;        // youngest entry of its ID
  logic [N-1:0]        t_tail_nxt;
  logic [N-1:0]        t_ready_r;       // first visit's line is in its slot
  logic [N-1:0]        t_ready_nxt;
  logic [N-1:0]        t_alloc_done_r;  // every visit holds or held a slot
  logic [N-1:0]        t_alloc_done_nxt;
  logic [N-1:0]        t_fs_r;          // decoded in the fail-safe
  // Payload per entry (written at decode) that is read for every entry at once: the ID by the
  // same-ID search, the kind by the start rules, the first slot by the fill compare, the
  // predecessor by the unblock compare. The fields that only the R sequencer reads, one entry
  // at a time, are in the table RAM below.
  logic [N-1:0][AXI_ID_W-1:0]    t_id_r;

  assign o_txn_id = t_id_r;
  txn_kind_e [N-1:0]             t_kind_r;
  logic [N-1:0]                  t_excl_r;
  logic [N-1:0][SW-1:0]          t_slot_r;
  logic [N-1:0][TW-1:0]          t_pred_r;
  logic [N-1:0]                  t_nodata;

  logic [N-1:0]        tail_hit;
  logic                new_blocked;
  logic [TW-1:0]       new_pred;
  // An entry decoded in cycle c whose predecessor starts in cycle c is unblocked in c+1.
  logic                fix_valid_r;
  logic [TW-1:0]       fix_txn_r;
  logic [TW-1:0]       fix_pred_r;
  logic                fix_unblock;
  logic [TW-1:0]       rr_ptr_r;

  always_comb begin : c_id_match
    for (int t = 0; t < N; t++) begin
      tail_hit[t] = t_valid_r[t] && t_tail_r[t] && (t_id_r[t] == i_ar.id);
      t_nodata[t] = (t_kind_r[t] != TXN_OK);
    end
    new_blocked = |(tail_hit & ~t_started_r);
    new_pred    = oh_idx(tail_hit);
  end

  assign fix_unblock = fix_valid_r && (t_started_r[fix_pred_r] || !t_valid_r[fix_pred_r]);

  always_comb begin : c_table
    t_valid_nxt      = t_valid_r;
    t_started_nxt    = t_started_r;
    t_blocked_nxt    = t_blocked_r;
    t_tail_nxt       = t_tail_r;
    t_ready_nxt      = t_ready_r;
    t_alloc_done_nxt = t_alloc_done_r;
    for (int t = 0; t < N; t++) begin
      if (i_commit_valid && t_blocked_r[t] && (t_pred_r[t] == i_commit_txn)) begin
        t_blocked_nxt[t] = 1'b0;
      end
      for (int c = 0; c < CFG.NUM_CH; c++) begin
        if (i_rob_wr_valid[c] && !t_nodata[t] && (t_slot_r[t] == i_rob_wr_slot[c])) begin
          t_ready_nxt[t] = 1'b1;
        end
      end
      if (ar_pop && tail_hit[t]) t_tail_nxt[t] = 1'b0;
    end
    if (fix_unblock) t_blocked_nxt[fix_txn_r] = 1'b0;
    if (spl_emit && (spl_left_r == VISIT_W'(1))) t_alloc_done_nxt[spl_txn_r] = 1'b1;
    if (i_commit_valid) t_started_nxt[i_commit_txn] = 1'b1;
    if (i_done_valid) t_valid_nxt[i_done_txn] = 1'b0;
    if (ar_pop) begin
      t_valid_nxt[txn_idx]      = 1'b1;
      t_started_nxt[txn_idx]    = 1'b0;
      t_blocked_nxt[txn_idx]    = new_blocked;
      t_tail_nxt[txn_idx]       = 1'b1;
      t_ready_nxt[txn_idx]      = 1'b0;
      t_alloc_done_nxt[txn_idx] = !dec_data || (dec_visits == VISIT_W'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t_valid_r      <= '0;
      t_started_r    <= '0;
      t_blocked_r    <= '0;
      t_tail_r       <= '0;
      t_ready_r      <= '0;
      t_alloc_done_r <= '0;
      t_fs_r         <= '0;
      fix_valid_r    <= 1'b0;
      rr_ptr_r       <= '0;
    end else begin
      t_valid_r      <= t_valid_nxt;
      t_started_r    <= t_started_nxt;
      t_blocked_r    <= t_blocked_nxt;
      t_tail_r       <= t_tail_nxt;
      t_ready_r      <= t_ready_nxt;
      t_alloc_done_r <= t_alloc_done_nxt;
      if (ar_pop) t_fs_r[txn_idx] <= i_fs;
      fix_valid_r <= ar_pop && new_blocked;
      if (i_commit_valid) rr_ptr_r <= i_commit_txn;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_pop) begin
      t_id_r[txn_idx]    <= i_ar.id;
      t_kind_r[txn_idx]  <= dec_kind;
      t_excl_r[txn_idx]  <= dec.excl;
      t_slot_r[txn_idx]  <= slot_idx;
      t_pred_r[txn_idx]  <= new_pred;
      fix_txn_r          <= txn_idx;
      fix_pred_r         <= new_pred;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // R-start selection, registered: the offer of cycle c is picked in c-1 from every eligible
  // entry except the sequencer's transaction and, when the sequencer takes the offer in c-1,
  // except that offer. Entries with their first line (or no data) come first, then round robin.
  // The same-ID successor of the sequencer's transaction is offered too (flagged): the sequencer
  // takes it only after the last beat of its transaction, never in place of it.
  // ---------------------------------------------------------------------------------------------
  logic [N-1:0] elig;
  logic [N-1:0] succ;
  logic [N-1:0] rdy;
  logic [N-1:0] excl;
  logic [N-1:0] cand0;
  logic [N-1:0] cand1;
  logic [N-1:0] pick0;
  logic [N-1:0] pick1;
  logic [N-1:0] nx_oh_r;
  logic [N-1:0] nx_oh_nxt;
  logic         nx_succ_r;
  logic         nx_succ_nxt;
  logic         part_ok;
  logic [N-1:0] alloc_ok;

  // Prefer ready candidates; round robin among equals.
  function automatic logic [N-1:0] pick_pri(input logic [N-1:0] cand, input logic [N-1:0] ready,
                                            input logic [TW-1:0] ptr);
    return (|(cand & ready)) ? rr_pick(cand & ready, ptr) : rr_pick(cand, ptr);
  endfunction

  // The transaction being split may start only while it holds every slot in use: then no
  // other transaction holds a slot that its later visits could wait for.
  assign part_ok = spl_act_r && (slot_used == spl_cnt_r);

  always_comb begin : c_elig
    for (int t = 0; t < N; t++) begin
      alloc_ok[t] = t_nodata[t] || t_alloc_done_r[t] || (part_ok && (spl_txn_r == TW'(t)));
      excl[t]     = i_eng_valid && (i_eng_txn == TW'(t));
      elig[t]     = t_valid_r[t] && !t_started_r[t] && !t_blocked_r[t] && alloc_ok[t] && !excl[t];
      succ[t]     = t_valid_r[t] && !t_started_r[t] && t_blocked_r[t] && alloc_ok[t] &&
          i_eng_valid && (t_pred_r[t] == i_eng_txn);
      // In the fail-safe every slot is answered without waiting for the back end.
      rdy[t]      = t_nodata[t] || t_ready_r[t] || i_fs;
    end
    cand0 = elig | succ;
    cand1 = (elig | succ) & ~nx_oh_r;
    pick0 = pick_pri(cand0, rdy, rr_ptr_r);
    pick1 = pick_pri(cand1, rdy, rr_ptr_r);
  end

  // A switch leaves the offer empty for one cycle (the successor flag would name the wrong
  // transaction).
  always_comb begin : c_nx
    if (!i_take) begin
      nx_oh_nxt   = pick0;
      nx_succ_nxt = |(pick0 & succ);
    end else if (i_take_switch) begin
      nx_oh_nxt   = '0;
      nx_succ_nxt = 1'b0;
    end else begin
      nx_oh_nxt   = pick1;
      nx_succ_nxt = |(pick1 & succ);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nx_oh_r   <= '0;
      nx_succ_r <= 1'b0;
    end else begin
      nx_oh_r   <= nx_oh_nxt;
      nx_succ_r <= nx_succ_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Table RAM: the burst fields that only the R sequencer reads (address of the first beat,
  // length, size, burst type), one entry per transaction, written at decode. It is read in
  // every cycle at the index of the offer being picked, so its registered read data belongs to
  // the offer register in the next cycle: the sequencer sees them with the offer, no cycle is
  // added. An entry is written only while free and offered only while valid, so a read never
  // meets a write of the same entry (asserted).
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned TR_W = PAGE_W + AXI_LEN_W + AXI_SIZE_W + AXI_BURST_W;

  logic [TW-1:0]   nx_idx0;
  logic [TW-1:0]   nx_idx1;
  logic [TW-1:0]   tr_raddr;
  logic [TR_W-1:0] tr_wdata;
  logic [TR_W-1:0] tr_rdata;

  // Both indices are encoded in parallel; the sequencer's late take signal selects.
  assign nx_idx0  = oh_idx(pick0);
  assign nx_idx1  = oh_idx(pick1);
  assign tr_raddr = i_take ? nx_idx1 : nx_idx0;
  assign tr_wdata = {i_ar.addr[PAGE_W-1:0], i_ar.len, i_ar.size, i_ar.burst};

  ard_ram_1r1w #(
    .WIDTH (TR_W),
    .DEPTH (N)
  ) u_tr_ram (
    .i_clk   (i_clk),
    .i_wen   (ar_pop),
    .i_waddr (txn_idx),
    .i_wdata (tr_wdata),
    .i_ren   (1'b1),
    .i_raddr (tr_raddr),
    .o_rdata (tr_rdata)
  );

  always_comb begin : c_pick_mux
    o_pick_id    = '0;
    o_pick_kind  = TXN_OK;
    o_pick_slot  = '0;
    o_pick_fs    = 1'b0;
    o_pick_excl  = 1'b0;
    for (int t = 0; t < N; t++) begin
      o_pick_fs |= nx_oh_r[t] && t_fs_r[t];
      o_pick_excl |= nx_oh_r[t] && t_excl_r[t];
      o_pick_id |= {AXI_ID_W{nx_oh_r[t]}} & t_id_r[t];
      o_pick_kind = txn_kind_e'(o_pick_kind | ({2{nx_oh_r[t]}} & t_kind_r[t]));
      o_pick_slot |= {SW{nx_oh_r[t]}} & t_slot_r[t];
    end
  end

  assign {o_pick_addr, o_pick_len, o_pick_size, o_pick_burst} = tr_rdata;

  assign o_pick_valid = |nx_oh_r;
  assign o_pick_txn   = oh_idx(nx_oh_r);
  assign o_pick_ready = |(nx_oh_r & rdy);
  assign o_pick_succ  = nx_succ_r;

  assign o_par_err = ar_pop && dec.par_err;
  assign o_deny    = ar_pop && dec.deny;
  // A request frozen by the fail-safe is not outstanding work of the port.
  assign o_busy    = (|t_valid_r) || spl_act_r || (req_valid_r && !i_fs);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_port_rd: unsupported configuration");
  end

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_req_valid && !i_rd_req_ready && !i_fs_clr) |=>
      (o_rd_req_valid && $stable(
      o_rd_req_addr
  ) && $stable(
      o_rd_req_addr_par
  ) && $stable(
      o_rd_req_slot
  ) && $stable(
      o_rd_req_qos
  )));
  a_table_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_pop |-> !t_valid_r[txn_idx]);
  a_table_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(t_valid_r) == 32'(txn_used));
  a_commit_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_valid |-> (t_valid_r[i_commit_txn] && !t_started_r[i_commit_txn] &&
                          !t_blocked_r[i_commit_txn]));
  // A transaction is done only after (or with) its first beat.
  logic done_started;
  assign done_started = t_started_r[i_done_txn] || (i_commit_valid && (i_commit_txn == i_done_txn));
  a_done_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid |-> (t_valid_r[i_done_txn] && done_started));
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(nx_oh_r));
  // The table RAM read of an offer never meets the write of a new entry at that index.
  a_tr_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ar_pop && (nx_oh_nxt != '0)) |-> (tr_raddr != txn_idx));
  // The read address is the index of the offer loaded into the offer register.
  a_tr_raddr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (nx_oh_nxt != '0) |-> nx_oh_nxt[tr_raddr]);
  // The offer always names a valid entry that has not started and is not the sequencer's.
  a_offer_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (nx_oh_r != '0) |-> ((nx_oh_r & t_valid_r & ~t_started_r & ~excl) == nx_oh_r));
  a_offer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_take && !nx_succ_r) |-> ((nx_oh_r & ~t_blocked_r) == nx_oh_r));
  a_alloc_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(spl_emit && dec_emit));
  a_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(slot_used) <= S);
`endif

endmodule
