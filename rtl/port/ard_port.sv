// ard_port: AXI4 slave front-end of one port.
// Function: AW/W/AR asynchronous FIFOs from the port clock and B/R FIFOs back to it (nothing
// else runs in the port domain); in the controller domain: read transaction table, address map
// with BG/rank XOR hashing and mapped window (DECERR outside), INCR/WRAP/FIXED burst split into
// line requests, W-beat assembly into lines with byte mask and byte parity, reorder buffer with
// R generation (ard_port_rd, ard_port_rob), write requests and B queue (ard_port_wr),
// secure-region filter after the window check (ard_port_sec), AxLOCK to the exclusive monitor.
// Latency: AR FIFO crossing (3 cycles), then the first line request is registered in the cycle
// the AR leaves the FIFO; a reorder-buffer fill of the slot the R sequencer waits for goes into
// the R FIFO in the next cycle, then the R FIFO crossing.
// Handshakes: AXI valid/ready on all channels (outputs come from FIFO heads, stable until
// taken); line requests valid/ready (valid never depends on ready, payload stable while not
// ready); reorder-buffer fill is always accepted (the slot was allocated before the request
// left). o_par_err is registered: one pulse per detected error, from the cycle after it (errors
// found in the same cycle are counted and pulsed in the following cycles).
// Fail-safe (i_fs, doc/units/safety.rst): no fill is taken, every new AR and AW is answered
// SLVERR without DRAM access, the slots still waiting for their line are answered SLVERR, the
// writes not yet answered get SLVERR; a line request already registered stays frozen towards
// the arbiter (which holds its grants) until i_fs_clr, the back end's soft reset, drops it.
module ard_port
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_port_pkg::*;
  import ard_port_regs_pkg::*;
  import ard_ddr5_pkg::ddr5_amap_cfg_t;
#(
  parameter cfg_t        CFG      = CFG_SERVER_RDIMM,
  parameter int unsigned PORT_IDX = 0
) (
  // AXI port clock domain
  input  logic                          i_aclk,
  input  logic                          i_arst_n,        // synchronized to i_aclk
  // AXI write address channel
  input  logic [AXI_ID_W-1:0]           i_awid,
  input  logic [AXI_ADDR_W-1:0]         i_awaddr,
  input  logic [AXI_LEN_W-1:0]          i_awlen,
  input  logic [AXI_SIZE_W-1:0]         i_awsize,
  input  logic [AXI_BURST_W-1:0]        i_awburst,
  input  logic                          i_awlock,
  input  logic [AXI_CACHE_W-1:0]        i_awcache,
  input  logic [AXI_PROT_W-1:0]         i_awprot,
  input  logic [AXI_QOS_W-1:0]          i_awqos,
  input  logic [AXI_ADDR_PAR_W-1:0]     i_awaddr_par,    // even parity per address byte
  input  logic                          i_awvalid,
  output logic                          o_awready,
  // AXI write data channel
  input  logic [CFG.AXI_DATA_W-1:0]     i_wdata,
  input  logic [CFG.AXI_STRB_W-1:0]     i_wstrb,
  input  logic [CFG.AXI_STRB_W-1:0]     i_wdata_par,     // even parity per data byte
  input  logic                          i_wlast,
  input  logic                          i_wvalid,
  output logic                          o_wready,
  // AXI write response channel
  output logic [AXI_ID_W-1:0]           o_bid,
  output logic [AXI_RESP_W-1:0]         o_bresp,
  output logic                          o_bvalid,
  input  logic                          i_bready,
  // AXI read address channel
  input  logic [AXI_ID_W-1:0]           i_arid,
  input  logic [AXI_ADDR_W-1:0]         i_araddr,
  input  logic [AXI_LEN_W-1:0]          i_arlen,
  input  logic [AXI_SIZE_W-1:0]         i_arsize,
  input  logic [AXI_BURST_W-1:0]        i_arburst,
  input  logic                          i_arlock,
  input  logic [AXI_CACHE_W-1:0]        i_arcache,
  input  logic [AXI_PROT_W-1:0]         i_arprot,
  input  logic [AXI_QOS_W-1:0]          i_arqos,
  input  logic [AXI_ADDR_PAR_W-1:0]     i_araddr_par,
  input  logic                          i_arvalid,
  output logic                          o_arready,
  // AXI read data channel
  output logic [AXI_ID_W-1:0]           o_rid,
  output logic [CFG.AXI_DATA_W-1:0]     o_rdata,
  output logic [CFG.AXI_STRB_W-1:0]     o_rdata_par,
  output logic [AXI_RESP_W-1:0]         o_rresp,
  output logic                          o_rlast,
  output logic                          o_rvalid,
  input  logic                          i_rready,
  // Controller clock domain
  input  logic                          i_clk,
  input  logic                          i_rst_n,         // synchronized to i_clk
  // verilator lint_off UNUSEDSIGNAL
  // (a configuration reads the map settings of its own protocol only)
  input  amap_cfg_t                     i_amap,          // DDR4 address map
  input  ddr5_amap_cfg_t                i_d5_amap,       // DDR5 address map (PROTO_DDR5)
  // verilator lint_on UNUSEDSIGNAL
  input  sec_cfg_t                      i_sec,           // secure-region filter settings
  // verilator lint_off UNUSEDSIGNAL
  // (the port takes the enable, kind, port, once and skip fields only)
  input  inject_cfg_t                   i_inject,        // INJ_PORT_PARITY: W parity error
  // verilator lint_on UNUSEDSIGNAL
  // Read line requests to ard_arb
  output logic                          o_rd_req_valid,
  input  logic                          i_rd_req_ready,
  output line_addr_t                    o_rd_req_addr,
  output logic [LINE_ADDR_PAR_W-1:0]    o_rd_req_addr_par,
  output logic [CFG.SLOT_W-1:0]         o_rd_req_slot,
  output logic [AXI_QOS_W-1:0]          o_rd_req_qos,
  output excl_req_t                     o_rd_req_excl,   // exclusive-monitor fields
  // Write line requests to ard_arb (accepted = in the write queue and visible to the CAM)
  output logic                          o_wr_req_valid,
  input  logic                          i_wr_req_ready,
  output line_addr_t                    o_wr_req_addr,
  output logic [LINE_ADDR_PAR_W-1:0]    o_wr_req_addr_par,
  output logic [AXI_QOS_W-1:0]          o_wr_req_qos,
  output logic [CFG.LINE_W-1:0]         o_wr_req_data,
  output logic [CFG.LINE_BYTES-1:0]     o_wr_req_mask,
  output logic [CFG.LINE_BYTES-1:0]     o_wr_req_par,
  output logic                          o_wr_req_poison,
  output excl_req_t                     o_wr_req_excl,
  // Exclusive-monitor answer for the first line of an exclusive write (1: EXOKAY, written)
  input  logic                          i_excl_resp_valid,
  input  logic                          i_excl_resp_ok,
  // Secure-region denials (registered pulses, one per denied AR and per denied AW)
  output logic                          o_deny_rd_valid,
  output logic                          o_deny_wr_valid,
  output logic [AXI_ID_W-1:0]           o_deny_rd_id,
  output logic [AXI_ID_W-1:0]           o_deny_wr_id,
  output logic [AXI_ADDR_W-1:0]         o_deny_rd_addr,
  output logic [AXI_ADDR_W-1:0]         o_deny_wr_addr,
  output logic [AXI_PROT_W-1:0]         o_deny_rd_prot,
  output logic [AXI_PROT_W-1:0]         o_deny_wr_prot,
  // Reorder-buffer fills from the read return path of each channel (one per channel per cycle)
  input  logic [CFG.NUM_CH-1:0]                      i_rob_wr_valid,
  input  logic [CFG.NUM_CH-1:0][CFG.SLOT_W-1:0]      i_rob_wr_slot,
  input  logic [CFG.NUM_CH-1:0][CFG.LINE_W-1:0]      i_rob_wr_data,
  input  logic [CFG.NUM_CH-1:0]                      i_rob_wr_err,  // answer the line SLVERR
  // Status
  output logic                          o_par_err,       // pulse: AXI address or W parity error
  output logic                          o_busy,          // a transaction is outstanding
  // Transaction watchdog (ard_port_wdog)
  input  logic                          i_wdog_tick,     // age step from the supervisor
  output logic                          o_wdog_fire,     // pulse: a transaction passed the limit
  output logic                          o_wdog_fire_wr,  // 1: it is a write
  output logic [AXI_ID_W-1:0]           o_wdog_fire_id,
  // Quiesce (controller clock domain levels)
  input  logic                          i_quiesce,       // stop taking requests
  output logic                          o_quiet,         // closed, every transaction answered
  // Fail-safe (controller clock domain levels and pulses)
  input  logic                          i_fs,            // answer everything SLVERR
  input  logic                          i_fs_clr,        // back-end soft reset: drop requests
  output logic                          o_fs_rd,         // pulse: a read answered by i_fs
  output logic                          o_fs_wr          // pulse: a write answered by i_fs
);
  // FIFO depths: a pointer takes two destination-clock cycles to cross and its answer two
  // source-clock cycles back, so about six source cycles of entries are in flight; 16 entries
  // keep the data channels at one beat per cycle at any clock ratio, 8 the address channels and
  // B (whose rate is at most one per burst).
  localparam int unsigned AX_DEPTH = 8;
  localparam int unsigned W_DEPTH = 16;
  localparam int unsigned R_DEPTH = 16;
  localparam int unsigned B_DEPTH = 8;
  localparam int unsigned AX_W = $bits(ax_t);
  localparam int unsigned W_W = CFG.AXI_DATA_W + 2 * CFG.AXI_STRB_W + 1;
  localparam int unsigned B_W = AXI_ID_W + AXI_RESP_W;
  localparam int unsigned R_W = AXI_ID_W + CFG.AXI_DATA_W + CFG.AXI_STRB_W + AXI_RESP_W + 1;
  localparam int unsigned TW = CFG.RD_TXN_W;
  localparam int unsigned SW = CFG.SLOT_W;

  // ---------------------------------------------------------------------------------------------
  // Channel FIFOs
  // ---------------------------------------------------------------------------------------------
  ax_t                       aw_in;
  ax_t                       ar_in;
  logic                      aw_valid;
  logic                      aw_ready;
  ax_t                       aw_head;
  logic                      ar_valid;
  logic                      ar_ready;
  ax_t                       ar_head;
  logic                      w_valid;
  logic                      w_ready;
  logic [W_W-1:0]            w_head;
  logic [CFG.AXI_DATA_W-1:0] w_data;
  logic [CFG.AXI_STRB_W-1:0] w_strb;
  logic [CFG.AXI_STRB_W-1:0] w_par;
  logic                      w_last;
  logic                      b_valid;
  logic                      b_ready;
  logic [AXI_ID_W-1:0]       b_id;
  logic [AXI_RESP_W-1:0]     b_resp;
  logic [B_W-1:0]            b_out;
  logic                      r_valid;
  logic                      r_ready;
  logic [AXI_ID_W-1:0]       r_id;
  logic [CFG.AXI_DATA_W-1:0] r_data;
  logic [CFG.AXI_STRB_W-1:0] r_par;
  logic [AXI_RESP_W-1:0]     r_resp;
  logic                      r_last;
  logic [R_W-1:0]            r_out;
  localparam int unsigned B_PW = $clog2(B_DEPTH) + 1;
  localparam int unsigned R_PW = $clog2(R_DEPTH) + 1;
  logic                      b_fifo_ready;
  logic                      b_copy_ready;
  logic [B_PW-1:0]           b_taken;
  logic                      r_fifo_ready;
  logic                      r_copy_ready;
  logic [R_PW-1:0]           r_taken;

  assign aw_in = '{
      id: i_awid,
      addr: i_awaddr,
      len: i_awlen,
      size: i_awsize,
      burst: i_awburst,
      qos: i_awqos,
      addr_par: i_awaddr_par,
      lock: i_awlock,
      cache: i_awcache,
      prot: i_awprot
  };
  assign ar_in = '{
      id: i_arid,
      addr: i_araddr,
      len: i_arlen,
      size: i_arsize,
      burst: i_arburst,
      qos: i_arqos,
      addr_par: i_araddr_par,
      lock: i_arlock,
      cache: i_arcache,
      prot: i_arprot
  };

  // Quiesce: AR closed at once, AW once no W data leads its address, W at a write-burst
  // boundary.
  logic q_gate_ar;
  logic q_gate_aw;
  logic q_gate_w;
  logic aw_fifo_ready;
  logic w_fifo_ready;
  logic ar_fifo_ready;

  ard_port_quiesce u_quiesce (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_quiesce (i_quiesce),
    .o_quiet   (o_quiet),
    .i_aclk    (i_aclk),
    .i_arst_n  (i_arst_n),
    .i_aw_hs   (i_awvalid && o_awready),
    .i_w_hs    (i_wvalid && o_wready),
    .i_wlast   (i_wlast),
    .i_ar_hs   (i_arvalid && o_arready),
    .i_b_hs    (o_bvalid && i_bready),
    .i_rlast_hs(o_rvalid && i_rready && o_rlast),
    .o_gate_ar (q_gate_ar),
    .o_gate_aw (q_gate_aw),
    .o_gate_w  (q_gate_w)
  );

  assign o_awready = aw_fifo_ready && !q_gate_aw;
  assign o_wready  = w_fifo_ready && !q_gate_w;
  assign o_arready = ar_fifo_ready && !q_gate_ar;

  // verilator lint_off PINCONNECTEMPTY
  // (the read pointer is needed in the write domain for B and R only)
  ard_async_fifo #(
    .WIDTH (AX_W),
    .DEPTH (AX_DEPTH)
  ) u_aw_fifo (
    .i_wclk   (i_aclk),
    .i_wrst_n (i_arst_n),
    .i_wvalid (i_awvalid && !q_gate_aw),
    .o_wready (aw_fifo_ready),
    .i_wdata  (aw_in),
    .o_wtaken (),
    .i_rclk   (i_clk),
    .i_rrst_n (i_rst_n),
    .o_rvalid (aw_valid),
    .i_rready (aw_ready),
    .o_rdata  (aw_head)
  );
  // verilator lint_on PINCONNECTEMPTY

  // verilator lint_off PINCONNECTEMPTY
  // (the read pointer is needed in the write domain for B and R only)
  ard_async_fifo #(
    .WIDTH (W_W),
    .DEPTH (W_DEPTH)
  ) u_w_fifo (
    .i_wclk   (i_aclk),
    .i_wrst_n (i_arst_n),
    .i_wvalid (i_wvalid && !q_gate_w),
    .o_wready (w_fifo_ready),
    .i_wdata  ({i_wdata, i_wstrb, i_wdata_par, i_wlast}),
    .o_wtaken (),
    .i_rclk   (i_clk),
    .i_rrst_n (i_rst_n),
    .o_rvalid (w_valid),
    .i_rready (w_ready),
    .o_rdata  (w_head)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign {w_data, w_strb, w_par, w_last} = w_head;

  // verilator lint_off PINCONNECTEMPTY
  // (the read pointer is needed in the write domain for B and R only)
  ard_async_fifo #(
    .WIDTH (AX_W),
    .DEPTH (AX_DEPTH)
  ) u_ar_fifo (
    .i_wclk   (i_aclk),
    .i_wrst_n (i_arst_n),
    .i_wvalid (i_arvalid && !q_gate_ar),
    .o_wready (ar_fifo_ready),
    .i_wdata  (ar_in),
    .o_wtaken (),
    .i_rclk   (i_clk),
    .i_rrst_n (i_rst_n),
    .o_rvalid (ar_valid),
    .i_rready (ar_ready),
    .o_rdata  (ar_head)
  );
  // verilator lint_on PINCONNECTEMPTY

  ard_async_fifo #(
    .WIDTH (B_W),
    .DEPTH (B_DEPTH)
  ) u_b_fifo (
    .i_wclk   (i_clk),
    .i_wrst_n (i_rst_n),
    .i_wvalid (b_valid && b_copy_ready),
    .o_wready (b_fifo_ready),
    .i_wdata  ({b_id, b_resp}),
    .o_wtaken (b_taken),
    .i_rclk   (i_aclk),
    .i_rrst_n (i_arst_n),
    .o_rvalid (o_bvalid),
    .i_rready (i_bready),
    .o_rdata  (b_out)
  );

  assign {o_bid, o_bresp} = b_out;
  assign b_ready = b_fifo_ready && b_copy_ready;

  ard_async_fifo #(
    .WIDTH (R_W),
    .DEPTH (R_DEPTH)
  ) u_r_fifo (
    .i_wclk   (i_clk),
    .i_wrst_n (i_rst_n),
    .i_wvalid (r_valid && r_copy_ready),
    .o_wready (r_fifo_ready),
    .i_wdata  ({r_id, r_data, r_par, r_resp, r_last}),
    .o_wtaken (r_taken),
    .i_rclk   (i_aclk),
    .i_rrst_n (i_arst_n),
    .o_rvalid (o_rvalid),
    .i_rready (i_rready),
    .o_rdata  (r_out)
  );

  // RLAST is forced low while no beat is offered: the FIFO head's storage has no reset, and a
  // control output of the port is known from reset on (RID, RDATA and RRESP are data that
  // RVALID qualifies).
  logic r_out_last;
  assign {o_rid, o_rdata, o_rdata_par, o_rresp, r_out_last} = r_out;
  assign o_rlast = o_rvalid && r_out_last;
  assign r_ready = r_fifo_ready && r_copy_ready;

  // ---------------------------------------------------------------------------------------------
  // Secure-region filter of the AR and AW FIFO heads (after the address map's window check,
  // which has priority in the burst decode)
  // ---------------------------------------------------------------------------------------------
  logic ar_deny;
  logic aw_deny;
  logic rd_deny;
  logic wr_deny;

  ard_port_sec #(
    .CFG      (CFG),
    .PORT_IDX (PORT_IDX)
  ) u_sec (
    .i_sec     (i_sec),
    .i_ar_addr (ar_head.addr),
    .i_ar_prot (ar_head.prot),
    .o_ar_deny (ar_deny),
    .i_aw_addr (aw_head.addr),
    .i_aw_prot (aw_head.prot),
    .o_aw_deny (aw_deny)
  );

  // Denial events, registered from the decode cycle.
  logic                  deny_rd_r;
  logic                  deny_wr_r;
  logic [AXI_ID_W-1:0]   deny_rd_id_r;
  logic [AXI_ID_W-1:0]   deny_wr_id_r;
  logic [AXI_ADDR_W-1:0] deny_rd_addr_r;
  logic [AXI_ADDR_W-1:0] deny_wr_addr_r;
  logic [AXI_PROT_W-1:0] deny_rd_prot_r;
  logic [AXI_PROT_W-1:0] deny_wr_prot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deny_rd_r <= 1'b0;
      deny_wr_r <= 1'b0;
    end else begin
      deny_rd_r <= rd_deny;
      deny_wr_r <= wr_deny;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_deny) begin
      deny_rd_id_r   <= ar_head.id;
      deny_rd_addr_r <= ar_head.addr;
      deny_rd_prot_r <= ar_head.prot;
    end
    if (wr_deny) begin
      deny_wr_id_r   <= aw_head.id;
      deny_wr_addr_r <= aw_head.addr;
      deny_wr_prot_r <= aw_head.prot;
    end
  end

  assign o_deny_rd_valid = deny_rd_r;
  assign o_deny_wr_valid = deny_wr_r;
  assign o_deny_rd_id    = deny_rd_id_r;
  assign o_deny_wr_id    = deny_wr_id_r;
  assign o_deny_rd_addr  = deny_rd_addr_r;
  assign o_deny_wr_addr  = deny_wr_addr_r;
  assign o_deny_rd_prot  = deny_rd_prot_r;
  assign o_deny_wr_prot  = deny_wr_prot_r;

  // ---------------------------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------------------------
  // In the fail-safe no fill is taken: a slot still waiting for its line is answered SLVERR
  // by the reorder buffer and may already hold a new transaction's visit when a late line of
  // the back end would arrive.
  logic [CFG.NUM_CH-1:0]  rob_fill;
  amap_cfg_t              amap_win;   // map settings with the window of the protocol's map
  logic                   alloc_valid;
  logic                   alloc_first;
  logic [TW-1:0]          alloc_txn;
  logic [SW-1:0]          alloc_slot;
  logic [SW-1:0]          alloc_prev;
  logic                   eng_valid;
  logic [TW-1:0]          eng_txn;
  logic                   take;
  logic                   take_switch;
  logic                   pick_valid;
  logic                   pick_ready;
  logic                   pick_succ;
  logic [TW-1:0]          pick_txn;
  logic [AXI_ID_W-1:0]    pick_id;
  logic [PAGE_W-1:0]      pick_addr;
  logic [AXI_LEN_W-1:0]   pick_len;
  logic [AXI_SIZE_W-1:0]  pick_size;
  logic [AXI_BURST_W-1:0] pick_burst;
  txn_kind_e              pick_kind;
  logic                   pick_excl;
  logic [SW-1:0]          pick_slot;
  logic                   commit_valid;
  logic [TW-1:0]          commit_txn;
  logic                   done_valid;
  logic [TW-1:0]          done_txn;
  logic                   free_valid;
  logic [SW-1:0]          free_slot;
  logic                   rd_par_err;
  logic                   rd_busy;
  logic                   rob_busy;
  logic                   pick_fs;
  logic [TW-1:0]          ar_txn;
  logic [CFG.MAX_RD_TXN-1:0][AXI_ID_W-1:0] txn_id;

  assign rob_fill = i_rob_wr_valid & {CFG.NUM_CH{!i_fs}};

  // The burst decode checks the mapped window per transaction (DECERR in same-ID order) with
  // the window fields of the protocol's map; the line map itself is ard_port_map's.
  always_comb begin : c_amap_win
    amap_win = i_amap;
    if (CFG.PROTO == PROTO_DDR5) begin
      amap_win.win_base  = i_d5_amap.win_base;
      amap_win.win_limit = i_d5_amap.win_limit;
    end
  end

  ard_port_rd #(
    .CFG(CFG)
  ) u_rd (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_amap            (amap_win),
    .i_d5_amap         (i_d5_amap),
    .i_ar_deny         (ar_deny),
    .i_deny_decerr     (i_sec.decerr),
    .i_ar_valid        (ar_valid),
    .o_ar_ready        (ar_ready),
    .i_ar              (ar_head),
    .o_rd_req_valid    (o_rd_req_valid),
    .i_rd_req_ready    (i_rd_req_ready),
    .o_rd_req_addr     (o_rd_req_addr),
    .o_rd_req_addr_par (o_rd_req_addr_par),
    .o_rd_req_slot     (o_rd_req_slot),
    .o_rd_req_qos      (o_rd_req_qos),
    .o_rd_req_excl     (o_rd_req_excl),
    .i_fs              (i_fs),
    .i_fs_clr          (i_fs_clr),
    .i_rob_wr_valid    (rob_fill),
    .i_rob_wr_slot     (i_rob_wr_slot),
    .o_alloc_valid     (alloc_valid),
    .o_alloc_first     (alloc_first),
    .o_alloc_txn       (alloc_txn),
    .o_alloc_slot      (alloc_slot),
    .o_alloc_prev      (alloc_prev),
    .i_eng_valid       (eng_valid),
    .i_eng_txn         (eng_txn),
    .i_take            (take),
    .i_take_switch     (take_switch),
    .o_pick_valid      (pick_valid),
    .o_pick_ready      (pick_ready),
    .o_pick_succ       (pick_succ),
    .o_pick_txn        (pick_txn),
    .o_pick_id         (pick_id),
    .o_pick_addr       (pick_addr),
    .o_pick_len        (pick_len),
    .o_pick_size       (pick_size),
    .o_pick_burst      (pick_burst),
    .o_pick_kind       (pick_kind),
    .o_pick_excl       (pick_excl),
    .o_pick_slot       (pick_slot),
    .o_pick_fs         (pick_fs),
    .i_commit_valid    (commit_valid),
    .i_commit_txn      (commit_txn),
    .i_done_valid      (done_valid),
    .i_done_txn        (done_txn),
    .i_free_valid      (free_valid),
    .i_free_slot       (free_slot),
    .o_ar_txn          (ar_txn),
    .o_txn_id          (txn_id),
    .o_par_err         (rd_par_err),
    .o_deny            (rd_deny),
    .o_busy            (rd_busy)
  );

  ard_port_rob #(
    .CFG(CFG)
  ) u_rob (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_fs           (i_fs),
    .i_rob_wr_valid (rob_fill),
    .i_rob_wr_slot  (i_rob_wr_slot),
    .i_rob_wr_data  (i_rob_wr_data),
    .i_rob_wr_err   (i_rob_wr_err),
    .i_alloc_valid  (alloc_valid),
    .i_alloc_first  (alloc_first),
    .i_alloc_txn    (alloc_txn),
    .i_alloc_slot   (alloc_slot),
    .i_alloc_prev   (alloc_prev),
    .o_eng_valid    (eng_valid),
    .o_eng_txn      (eng_txn),
    .o_take         (take),
    .o_take_switch  (take_switch),
    .i_pick_valid   (pick_valid),
    .i_pick_ready   (pick_ready),
    .i_pick_succ    (pick_succ),
    .i_pick_txn     (pick_txn),
    .i_pick_id      (pick_id),
    .i_pick_addr    (pick_addr),
    .i_pick_len     (pick_len),
    .i_pick_size    (pick_size),
    .i_pick_burst   (pick_burst),
    .i_pick_kind    (pick_kind),
    .i_pick_excl    (pick_excl),
    .i_pick_slot    (pick_slot),
    .i_pick_fs      (pick_fs),
    .o_commit_valid (commit_valid),
    .o_commit_txn   (commit_txn),
    .o_done_valid   (done_valid),
    .o_done_txn     (done_txn),
    .o_free_valid   (free_valid),
    .o_free_slot    (free_slot),
    .o_r_valid      (r_valid),
    .i_r_ready      (r_ready),
    .o_r_id         (r_id),
    .o_r_data       (r_data),
    .o_r_par        (r_par),
    .o_r_resp       (r_resp),
    .o_r_last       (r_last),
    .o_fs_txn       (o_fs_rd),
    .o_busy         (rob_busy)
  );

  // ---------------------------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------------------------
  logic aw_par_err;
  logic w_par_err;
  logic wr_busy;
  logic par_inj_en;

  assign par_inj_en = i_inject.en && (i_inject.kind == INJ_PORT_PARITY)
                   && (int'(i_inject.device) == PORT_IDX);

  ard_port_wr #(
    .CFG(CFG)
  ) u_wr (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_amap            (amap_win),
    .i_d5_amap         (i_d5_amap),
    .i_aw_deny         (aw_deny),
    .i_deny_decerr     (i_sec.decerr),
    .i_par_inj_en      (par_inj_en),
    .i_par_inj_once    (i_inject.once),
    .i_par_inj_skip    (i_inject.skip),
    .i_fs              (i_fs),
    .i_fs_clr          (i_fs_clr),
    .i_aw_valid        (aw_valid),
    .o_aw_ready        (aw_ready),
    .i_aw              (aw_head),
    .i_w_valid         (w_valid),
    .o_w_ready         (w_ready),
    .i_w_data          (w_data),
    .i_w_strb          (w_strb),
    .i_w_par           (w_par),
    .i_w_last          (w_last),
    .o_wr_req_valid    (o_wr_req_valid),
    .i_wr_req_ready    (i_wr_req_ready),
    .o_wr_req_addr     (o_wr_req_addr),
    .o_wr_req_addr_par (o_wr_req_addr_par),
    .o_wr_req_qos      (o_wr_req_qos),
    .o_wr_req_data     (o_wr_req_data),
    .o_wr_req_mask     (o_wr_req_mask),
    .o_wr_req_par      (o_wr_req_par),
    .o_wr_req_poison   (o_wr_req_poison),
    .o_wr_req_excl     (o_wr_req_excl),
    .i_excl_resp_valid (i_excl_resp_valid),
    .i_excl_resp_ok    (i_excl_resp_ok),
    .o_b_valid         (b_valid),
    .i_b_ready         (b_ready),
    .o_b_id            (b_id),
    .o_b_resp          (b_resp),
    .o_aw_par_err      (aw_par_err),
    .o_w_par_err       (w_par_err),
    .o_fs_txn          (o_fs_wr),
    .o_deny            (wr_deny),
    .o_busy            (wr_busy)
  );

  // ---------------------------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------------------------
  // Up to three parity errors are found in one cycle (AR, AW and the W beat before that AW);
  // the count of errors not yet pulsed saturates (a W error needs a beat, so at most one more
  // per cycle is sustained and the count drains after the burst).
  localparam int unsigned PERR_CNT_W = 4;
  localparam logic [PERR_CNT_W-1:0] PERR_CNT_MAX = '1;

  logic [PERR_CNT_W-1:0] perr_cnt_r;
  logic [PERR_CNT_W-1:0] perr_cnt_nxt;
  logic [PERR_CNT_W:0]   perr_sum;
  logic                  busy_r;

  always_comb begin : c_perr_cnt
    perr_sum = {1'b0, perr_cnt_r} + (PERR_CNT_W + 1)'(rd_par_err) +
        (PERR_CNT_W + 1)'(aw_par_err) + (PERR_CNT_W + 1)'(w_par_err);
    if (perr_cnt_r != '0) perr_sum = perr_sum - 1'b1;  // one pulsed in this cycle
    if (perr_sum > (PERR_CNT_W + 1)'(PERR_CNT_MAX)) perr_cnt_nxt = PERR_CNT_MAX;
    else perr_cnt_nxt = perr_sum[PERR_CNT_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      perr_cnt_r <= '0;
      busy_r     <= 1'b0;
    end else begin
      perr_cnt_r <= perr_cnt_nxt;
      busy_r     <= rd_busy || rob_busy || wr_busy || ar_valid || aw_valid || w_valid || r_valid;
    end
  end

  assign o_par_err = (perr_cnt_r != '0);
  assign o_busy    = busy_r;

  // Watchdog events. Inside the controller a read is timed by its read table index from the AR
  // until the table frees the entry (its last beat leaves the R sequencer; that beat then waits
  // in the output register only while the R FIFO is full, whose head is timed), a write in AW
  // order until its B enters the B FIFO (the B queue and the FIFO keep write order); a
  // response waiting in a FIFO is timed at the FIFO head, whose handshake
  // (BVALID && BREADY, RVALID && RREADY) happens in the port clock domain and comes back as the
  // FIFO's read pointer through its full-flag synchronizer. Timing only the entry into the
  // FIFOs would miss a withheld BREADY (the B FIFO holds as many writes as the port accepts at
  // automotive-x8) and short reads behind a withheld RREADY.
  logic                wd_r_take;
  logic                wd_r_wait;
  logic [AXI_ID_W-1:0] wd_r_head_id;
  logic                wd_b_take;
  logic                wd_b_wait;
  logic [AXI_ID_W-1:0] wd_b_head_id;

  ard_port_retire #(
    .FIFO_DEPTH(B_DEPTH)
  ) u_b_retire (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push      (b_valid && b_ready),
    .o_ready     (b_copy_ready),
    .i_push_id   (b_id),
    .i_taken     (b_taken),
    .o_take      (wd_b_take),
    .o_wait      (wd_b_wait),
    .o_head_id   (wd_b_head_id)
  );

  ard_port_retire #(
    .FIFO_DEPTH(R_DEPTH)
  ) u_r_retire (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push      (r_valid && r_ready),
    .o_ready     (r_copy_ready),
    .i_push_id   (r_id),
    .i_taken     (r_taken),
    .o_take      (wd_r_take),
    .o_wait      (wd_r_wait),
    .o_head_id   (wd_r_head_id)
  );

  ard_port_wdog #(
    .CFG(CFG)
  ) u_wdog (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_tick        (i_wdog_tick),
    .i_rd_start     (ar_valid && ar_ready),
    .i_rd_start_idx (ar_txn),
    .i_rd_end       (done_valid),
    .i_rd_end_idx   (done_txn),
    .i_rd_id        (txn_id),
    .i_wr_start     (aw_valid && aw_ready),
    .i_wr_start_id  (aw_head.id),
    .i_wr_end       (b_valid && b_ready),
    .i_r_take      (wd_r_take),
    .i_r_wait      (wd_r_wait),
    .i_r_head_id   (wd_r_head_id),
    .i_b_take      (wd_b_take),
    .i_b_wait      (wd_b_wait),
    .i_b_head_id   (wd_b_head_id),
    .o_fire        (o_wdog_fire),
    .o_fire_wr     (o_wdog_fire_wr),
    .o_fire_id     (o_wdog_fire_id)
  );

  if (!cfg_ok(CFG) || (PORT_IDX >= CFG.NUM_PORTS)) begin : g_cfg_check
    $error("ard_port: unsupported configuration");
  end

`ifndef SYNTHESIS
  // AXI outputs: valid held until ready, payload stable (port clock domain).
  a_b_hold :
  assert property (@(posedge i_aclk) disable iff (!i_arst_n)
      (o_bvalid && !i_bready) |=> (o_bvalid && $stable(
      o_bid
  ) && $stable(
      o_bresp
  )));
  a_r_hold :
  assert property (@(posedge i_aclk) disable iff (!i_arst_n)
      (o_rvalid && !i_rready) |=>
      (o_rvalid && $stable(
      o_rid
  ) && $stable(
      o_rdata
  ) && $stable(
      o_rdata_par
  ) && $stable(
      o_rresp
  ) && $stable(
      o_rlast
  )));
  // A request is dropped without its grant only by the back end's soft reset.
  a_rd_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_req_valid && !i_rd_req_ready && !i_fs_clr) |=> (o_rd_req_valid || i_fs_clr));
  a_wr_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_wr_req_valid && !i_wr_req_ready && !i_fs_clr) |=> (o_wr_req_valid || i_fs_clr));
  // In the fail-safe no request is granted (the arbiter's port hold).
  a_fs_no_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fs |-> !((o_rd_req_valid && i_rd_req_ready) || (o_wr_req_valid && i_wr_req_ready)));
  a_r_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (r_valid && !r_ready) |=> r_valid);
`endif

endmodule
