// ard_ddrc: Arbor-DDRC top level.
// Function: N AXI4 ports (one clock domain each), APB4 registers (own domain), controller and
// DFI 1:4 in the controller domain. Connects the port front-ends, the collision/QoS arbiter,
// the read and write queues, the scheduler, the timing engine, the DFI command stage, the write
// path and the read return path, and synchronizes each domain's reset.
// Latency: see doc/architecture.rst (idle row-hit read budget).
// Handshakes: AXI4, APB4, DFI 1:4 (see doc/integration.rst).
// Units not yet built (refresh and power manager, command integrity monitor, scrub and error
// log, DFI sequencer and safety supervisor) are not instantiated; the top-level outputs and
// unit inputs that they will drive are held at their idle values here and listed in README.md.
module ard_ddrc
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_regs_map_pkg::*;
  import ard_cim_regs_pkg::*;
  import ard_refresh_regs_pkg::*;
  import ard_scrub_regs_pkg::*;
  import ard_safety_regs_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  // AXI ports, each in its own clock domain
  input  logic [CFG.NUM_PORTS-1:0]                          i_aclk,
  input  logic [CFG.NUM_PORTS-1:0]                          i_aresetn,
  input  logic [CFG.NUM_PORTS-1:0][AXI_ID_W-1:0]            i_awid,
  input  logic [CFG.NUM_PORTS-1:0][AXI_ADDR_W-1:0]          i_awaddr,
  input  logic [CFG.NUM_PORTS-1:0][AXI_LEN_W-1:0]           i_awlen,
  input  logic [CFG.NUM_PORTS-1:0][AXI_SIZE_W-1:0]          i_awsize,
  input  logic [CFG.NUM_PORTS-1:0][AXI_BURST_W-1:0]         i_awburst,
  input  logic [CFG.NUM_PORTS-1:0]                          i_awlock,
  input  logic [CFG.NUM_PORTS-1:0][AXI_CACHE_W-1:0]         i_awcache,
  input  logic [CFG.NUM_PORTS-1:0][AXI_PROT_W-1:0]          i_awprot,
  input  logic [CFG.NUM_PORTS-1:0][AXI_QOS_W-1:0]           i_awqos,
  input  logic [CFG.NUM_PORTS-1:0][AXI_ADDR_PAR_W-1:0]      i_awaddr_par,
  input  logic [CFG.NUM_PORTS-1:0]                          i_awvalid,
  output logic [CFG.NUM_PORTS-1:0]                          o_awready,
  input  logic [CFG.NUM_PORTS-1:0][CFG.AXI_DATA_W-1:0]      i_wdata,
  input  logic [CFG.NUM_PORTS-1:0][CFG.AXI_STRB_W-1:0]      i_wstrb,
  input  logic [CFG.NUM_PORTS-1:0][CFG.AXI_STRB_W-1:0]      i_wdata_par,
  input  logic [CFG.NUM_PORTS-1:0]                          i_wlast,
  input  logic [CFG.NUM_PORTS-1:0]                          i_wvalid,
  output logic [CFG.NUM_PORTS-1:0]                          o_wready,
  output logic [CFG.NUM_PORTS-1:0][AXI_ID_W-1:0]            o_bid,
  output logic [CFG.NUM_PORTS-1:0][AXI_RESP_W-1:0]          o_bresp,
  output logic [CFG.NUM_PORTS-1:0]                          o_bvalid,
  input  logic [CFG.NUM_PORTS-1:0]                          i_bready,
  input  logic [CFG.NUM_PORTS-1:0][AXI_ID_W-1:0]            i_arid,
  input  logic [CFG.NUM_PORTS-1:0][AXI_ADDR_W-1:0]          i_araddr,
  input  logic [CFG.NUM_PORTS-1:0][AXI_LEN_W-1:0]           i_arlen,
  input  logic [CFG.NUM_PORTS-1:0][AXI_SIZE_W-1:0]          i_arsize,
  input  logic [CFG.NUM_PORTS-1:0][AXI_BURST_W-1:0]         i_arburst,
  input  logic [CFG.NUM_PORTS-1:0]                          i_arlock,
  input  logic [CFG.NUM_PORTS-1:0][AXI_CACHE_W-1:0]         i_arcache,
  input  logic [CFG.NUM_PORTS-1:0][AXI_PROT_W-1:0]          i_arprot,
  input  logic [CFG.NUM_PORTS-1:0][AXI_QOS_W-1:0]           i_arqos,
  input  logic [CFG.NUM_PORTS-1:0][AXI_ADDR_PAR_W-1:0]      i_araddr_par,
  input  logic [CFG.NUM_PORTS-1:0]                          i_arvalid,
  output logic [CFG.NUM_PORTS-1:0]                          o_arready,
  output logic [CFG.NUM_PORTS-1:0][AXI_ID_W-1:0]            o_rid,
  output logic [CFG.NUM_PORTS-1:0][CFG.AXI_DATA_W-1:0]      o_rdata,
  output logic [CFG.NUM_PORTS-1:0][CFG.AXI_STRB_W-1:0]      o_rdata_par,
  output logic [CFG.NUM_PORTS-1:0][AXI_RESP_W-1:0]          o_rresp,
  output logic [CFG.NUM_PORTS-1:0]                          o_rlast,
  output logic [CFG.NUM_PORTS-1:0]                          o_rvalid,
  input  logic [CFG.NUM_PORTS-1:0]                          i_rready,
  // APB4 register interface, own clock domain
  input  logic                                              i_pclk,
  input  logic                                              i_presetn,
  input  logic [APB_ADDR_W-1:0]                             i_paddr,
  input  logic                                              i_psel,
  input  logic                                              i_penable,
  input  logic                                              i_pwrite,
  input  logic [APB_DATA_W-1:0]                             i_pwdata,
  input  logic [APB_DATA_W/8-1:0]                           i_pstrb,
  input  logic [2:0]                                        i_pprot,
  output logic [APB_DATA_W-1:0]                             o_prdata,
  output logic                                              o_pready,
  output logic                                              o_pslverr,
  // Controller and DFI clock domain
  input  logic                                              i_clk,
  input  logic                                              i_rst_n,
  input  logic                                              i_test_en,     // clock-gate test enable
  // DFI command interface, per phase
  output logic [DFI_PHASES-1:0][DFI_ADDR_W-1:0]             o_dfi_address,
  output logic [DFI_PHASES-1:0][BA_W-1:0]                   o_dfi_bank,
  output logic [DFI_PHASES-1:0][BG_W-1:0]                   o_dfi_bg,
  output logic [DFI_PHASES-1:0]                             o_dfi_act_n,
  output logic [DFI_PHASES-1:0]                             o_dfi_ras_n,
  output logic [DFI_PHASES-1:0]                             o_dfi_cas_n,
  output logic [DFI_PHASES-1:0]                             o_dfi_we_n,
  output logic [DFI_PHASES-1:0][CFG.NUM_RANKS-1:0]          o_dfi_cs_n,
  output logic [DFI_PHASES-1:0][CFG.NUM_RANKS-1:0]          o_dfi_cke,
  output logic [DFI_PHASES-1:0][CFG.NUM_RANKS-1:0]          o_dfi_odt,
  output logic [DFI_PHASES-1:0]                             o_dfi_reset_n,
  output logic [DFI_PHASES-1:0]                             o_dfi_parity_in,
  input  logic [DFI_PHASES-1:0]                             i_dfi_alert_n,
  // DFI write data
  output logic [CFG.DFI_DATA_W-1:0]                         o_dfi_wrdata,
  output logic [DFI_PHASES-1:0]                             o_dfi_wrdata_en,
  output logic [DFI_PHASES-1:0][CFG.NUM_RANKS-1:0]          o_dfi_wrdata_cs_n,
  // DFI read data
  output logic [DFI_PHASES-1:0]                             o_dfi_rddata_en,
  output logic [DFI_PHASES-1:0][CFG.NUM_RANKS-1:0]          o_dfi_rddata_cs_n,
  input  logic [CFG.DFI_DATA_W-1:0]                         i_dfi_rddata,
  input  logic [DFI_PHASES-1:0]                             i_dfi_rddata_valid,
  // DFI initialization, update and low-power handshakes
  output logic                                              o_dfi_init_start,
  input  logic                                              i_dfi_init_complete,
  output logic                                              o_dfi_ctrlupd_req,
  input  logic                                              i_dfi_ctrlupd_ack,
  input  logic                                              i_dfi_phyupd_req,
  input  logic [1:0]                                        i_dfi_phyupd_type,
  output logic                                              o_dfi_phyupd_ack,
  output logic                                              o_dfi_lp_ctrl_req,
  output logic                                              o_dfi_lp_data_req,
  output logic [3:0]                                        o_dfi_lp_wakeup,
  input  logic                                              i_dfi_lp_ack,
  output logic                                              o_dfi_dram_clk_disable,
  // Quiesce handshake
  input  logic                                              i_quiesce_req,
  output logic                                              o_quiesce_ack,
  // Interrupt and fault outputs
  output logic                                              o_irq,
  output logic                                              o_fault_ce,
  output logic                                              o_fault_ue,
  output logic                                              o_fault_fatal
);

  localparam int unsigned P = CFG.NUM_PORTS;
  localparam int unsigned RD = CFG.RDQ_DEPTH;
  localparam int unsigned WD = CFG.WRQ_DEPTH;
  localparam int unsigned NB = CFG.NUM_GBANKS;
  localparam int unsigned NR = CFG.NUM_RANKS;

  // ---------------------------------------------------------------------------------------------
  // Resets, one synchronizer per domain
  // ---------------------------------------------------------------------------------------------
  logic [P-1:0] arst_n;
  logic         rst_n;
  logic         prst_n;

  for (genvar p = 0; p < P; p++) begin : g_port_rst
    ard_rst_sync u_rst_sync_aclk (
      .i_clk   (i_aclk[p]),
      .i_rst_n (i_aresetn[p]),
      .o_rst_n (arst_n[p])
    );
  end

  ard_rst_sync u_rst_sync_clk (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .o_rst_n (rst_n)
  );

  ard_rst_sync u_rst_sync_pclk (
    .i_clk   (i_pclk),
    .i_rst_n (i_presetn),
    .o_rst_n (prst_n)
  );

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  csr_cfg_t   cfg;
  csr_event_t event_s;
  logic                    reg_wr_valid;
  logic [APB_ADDR_W-1:0]   reg_wr_addr;
  logic [APB_DATA_W-1:0]   reg_wr_data;
  logic [APB_DATA_W/8-1:0] reg_wr_strb;
  reg_addr_t               ureg_addr;
  reg_data_t               ureg_rdata;
  reg_data_t               cim_reg_rdata;
  reg_data_t               refresh_reg_rdata;
  reg_data_t               scrub_reg_rdata;
  reg_data_t               safety_reg_rdata;
  logic [NUM_UNIT_IRQ-1:0] unit_irq;

  ard_regs #(
    .CFG(CFG)
  ) u_regs (
    .i_pclk         (i_pclk),
    .i_prst_n       (prst_n),
    .i_paddr        (i_paddr),
    .i_psel         (i_psel),
    .i_penable      (i_penable),
    .i_pwrite       (i_pwrite),
    .i_pwdata       (i_pwdata),
    .i_pstrb        (i_pstrb),
    .i_pprot        (i_pprot),
    .o_prdata       (o_prdata),
    .o_pready       (o_pready),
    .o_pslverr      (o_pslverr),
    .i_clk          (i_clk),
    .i_rst_n        (rst_n),
    .o_cfg          (cfg),
    .o_reg_wr_valid (reg_wr_valid),
    .o_reg_wr_addr  (reg_wr_addr),
    .o_reg_wr_data  (reg_wr_data),
    .o_reg_wr_strb  (reg_wr_strb),
    .o_ureg_addr    (ureg_addr),
    .i_ureg_rdata   (ureg_rdata),
    .i_event        (event_s),
    .i_unit_irq     (unit_irq),
    .o_irq          (o_irq)
  );

  // ---------------------------------------------------------------------------------------------
  // Port front-ends
  // ---------------------------------------------------------------------------------------------
  logic [P-1:0]                          rd_req_valid;
  logic [P-1:0]                          rd_req_ready;
  line_addr_t [P-1:0]                    rd_req_addr;
  logic [P-1:0][LINE_ADDR_PAR_W-1:0]     rd_req_addr_par;
  logic [P-1:0][CFG.SLOT_W-1:0]          rd_req_slot;
  logic [P-1:0][AXI_QOS_W-1:0]           rd_req_qos;
  logic [P-1:0]                          wr_req_valid;
  logic [P-1:0]                          wr_req_ready;
  line_addr_t [P-1:0]                    wr_req_addr;
  logic [P-1:0][LINE_ADDR_PAR_W-1:0]     wr_req_addr_par;
  logic [P-1:0][AXI_QOS_W-1:0]           wr_req_qos;
  logic [P-1:0][CFG.LINE_W-1:0]          wr_req_data;
  logic [P-1:0][CFG.LINE_BYTES-1:0]      wr_req_mask;
  logic [P-1:0][CFG.LINE_BYTES-1:0]      wr_req_par;
  logic [P-1:0]                          wr_req_poison;
  logic [P-1:0]                          rob_wr_valid;
  logic [CFG.SLOT_W-1:0]                 rob_wr_slot;
  logic [CFG.LINE_W-1:0]                 rob_wr_data;
  logic                                  rob_wr_err;
  logic [P-1:0]                          port_par_err;
  logic [P-1:0]                          port_busy;

  for (genvar p = 0; p < P; p++) begin : g_port
    ard_port #(
      .CFG      (CFG),
      .PORT_IDX (p)
    ) u_port (
      .i_aclk            (i_aclk[p]),
      .i_arst_n          (arst_n[p]),
      .i_awid            (i_awid[p]),
      .i_awaddr          (i_awaddr[p]),
      .i_awlen           (i_awlen[p]),
      .i_awsize          (i_awsize[p]),
      .i_awburst         (i_awburst[p]),
      .i_awlock          (i_awlock[p]),
      .i_awcache         (i_awcache[p]),
      .i_awprot          (i_awprot[p]),
      .i_awqos           (i_awqos[p]),
      .i_awaddr_par      (i_awaddr_par[p]),
      .i_awvalid         (i_awvalid[p]),
      .o_awready         (o_awready[p]),
      .i_wdata           (i_wdata[p]),
      .i_wstrb           (i_wstrb[p]),
      .i_wdata_par       (i_wdata_par[p]),
      .i_wlast           (i_wlast[p]),
      .i_wvalid          (i_wvalid[p]),
      .o_wready          (o_wready[p]),
      .o_bid             (o_bid[p]),
      .o_bresp           (o_bresp[p]),
      .o_bvalid          (o_bvalid[p]),
      .i_bready          (i_bready[p]),
      .i_arid            (i_arid[p]),
      .i_araddr          (i_araddr[p]),
      .i_arlen           (i_arlen[p]),
      .i_arsize          (i_arsize[p]),
      .i_arburst         (i_arburst[p]),
      .i_arlock          (i_arlock[p]),
      .i_arcache         (i_arcache[p]),
      .i_arprot          (i_arprot[p]),
      .i_arqos           (i_arqos[p]),
      .i_araddr_par      (i_araddr_par[p]),
      .i_arvalid         (i_arvalid[p]),
      .o_arready         (o_arready[p]),
      .o_rid             (o_rid[p]),
      .o_rdata           (o_rdata[p]),
      .o_rdata_par       (o_rdata_par[p]),
      .o_rresp           (o_rresp[p]),
      .o_rlast           (o_rlast[p]),
      .o_rvalid          (o_rvalid[p]),
      .i_rready          (i_rready[p]),
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_amap            (cfg.amap),
      .o_rd_req_valid    (rd_req_valid[p]),
      .i_rd_req_ready    (rd_req_ready[p]),
      .o_rd_req_addr     (rd_req_addr[p]),
      .o_rd_req_addr_par (rd_req_addr_par[p]),
      .o_rd_req_slot     (rd_req_slot[p]),
      .o_rd_req_qos      (rd_req_qos[p]),
      .o_wr_req_valid    (wr_req_valid[p]),
      .i_wr_req_ready    (wr_req_ready[p]),
      .o_wr_req_addr     (wr_req_addr[p]),
      .o_wr_req_addr_par (wr_req_addr_par[p]),
      .o_wr_req_qos      (wr_req_qos[p]),
      .o_wr_req_data     (wr_req_data[p]),
      .o_wr_req_mask     (wr_req_mask[p]),
      .o_wr_req_par      (wr_req_par[p]),
      .o_wr_req_poison   (wr_req_poison[p]),
      .i_rob_wr_valid    (rob_wr_valid[p]),
      .i_rob_wr_slot     (rob_wr_slot),
      .i_rob_wr_data     (rob_wr_data),
      .i_rob_wr_err      (rob_wr_err),
      .o_par_err         (port_par_err[p]),
      .o_busy            (port_busy[p])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Arbiter, read queue, write queue
  // ---------------------------------------------------------------------------------------------
  logic [RD-1:0]                 rq_valid;
  line_addr_t [RD-1:0]           rq_addr;
  logic                          rq_alloc_ok;
  logic [CFG.RQ_IDX_W-1:0]       rq_alloc_idx;
  logic                          rq_ins_valid;
  line_addr_t                    rq_ins_addr;
  logic [LINE_ADDR_PAR_W-1:0]    rq_ins_addr_par;
  logic [CFG.PORT_W-1:0]         rq_ins_port;
  logic [CFG.SLOT_W-1:0]         rq_ins_slot;
  logic [AXI_QOS_W-1:0]          rq_ins_qos;
  logic                          rq_ins_hit;
  logic                          rq_retire_valid;
  logic [CFG.RQ_IDX_W-1:0]       rq_retire_idx;
  logic                          rq_retry_valid;
  logic [CFG.RQ_IDX_W-1:0]       rq_retry_idx;
  logic                          rq_mnt_rmw_ok;
  logic                          rq_mnt_scrub_ok;
  logic [RD-1:0]                 rq_pending;
  logic [RD-1:0]                 rq_retry;
  logic [RD-1:0]                 rq_row_hit;
  logic [RD-1:0][AXI_QOS_W-1:0]  rq_qos;
  logic [RD-1:0][RD-1:0]         rq_older;
  logic [RD-1:0]                 rq_starved;
  logic [CFG.RQ_IDX_W:0]         rq_count;
  logic [CFG.RQ_IDX_W-1:0]       rq_lookup_idx;
  rd_kind_e                      rq_lookup_kind;
  logic [CFG.PORT_W-1:0]         rq_lookup_port;
  logic [CFG.SLOT_W-1:0]         rq_lookup_slot;
  logic [CFG.WQ_IDX_W-1:0]       rq_lookup_wq_idx;
  logic [LINE_ADDR_PAR_W-1:0]    rq_lookup_addr_par;

  logic [WD-1:0]                 wq_valid;
  line_addr_t [WD-1:0]           wq_addr;
  logic [WD-1:0]                 wq_issued;
  logic [WD-1:0]                 wq_youngest;
  logic [WD-1:0]                 wq_whole;
  logic                          wq_alloc_ok;
  logic [CFG.WQ_IDX_W-1:0]       wq_alloc_idx;
  logic                          wq_ins_valid;
  line_addr_t                    wq_ins_addr;
  logic [LINE_ADDR_PAR_W-1:0]    wq_ins_addr_par;
  logic [CFG.PORT_W-1:0]         wq_ins_port;
  logic [AXI_QOS_W-1:0]          wq_ins_qos;
  logic                          wq_ins_whole;
  logic [RD-1:0]                 wq_ins_rd_wait;
  logic [WD-1:0]                 wq_ins_wr_wait;
  logic                          wq_ins_supersede_valid;
  logic [CFG.WQ_IDX_W-1:0]       wq_ins_supersede_idx;
  logic                          wq_merge_valid;
  logic [CFG.WQ_IDX_W-1:0]       wq_merge_idx;
  logic [WD-1:0]                 wq_hold;
  logic [WD-1:0]                 wq_fwd_pending;
  logic                          wq_retire_valid;
  logic [CFG.WQ_IDX_W-1:0]       wq_retire_idx;
  logic [WD-1:0]                 wq_pending;
  logic [WD-1:0]                 wq_row_hit;
  logic [WD-1:0][AXI_QOS_W-1:0]  wq_qos;
  logic [WD-1:0][WD-1:0]         wq_older;
  logic [WD-1:0]                 wq_starved;
  logic [CFG.WQ_IDX_W:0]         wq_count;
  logic                          wq_rmw_valid;
  logic [CFG.WQ_IDX_W-1:0]       wq_rmw_idx;
  line_addr_t                    wq_rmw_addr;
  logic [LINE_ADDR_PAR_W-1:0]    wq_rmw_addr_par;
  logic                          wq_whole_set_valid;
  logic [CFG.WQ_IDX_W-1:0]       wq_whole_set_idx;

  logic                          wb_op_valid;
  logic [CFG.WQ_IDX_W-1:0]       wb_op_idx;
  logic                          wb_op_merge;
  logic [CFG.LINE_W-1:0]         wb_op_data;
  logic [CFG.LINE_BYTES-1:0]     wb_op_mask;
  logic [CFG.LINE_BYTES-1:0]     wb_op_par;
  logic [LINE_ADDR_PAR_W-1:0]    wb_op_addr_par;
  logic                          wb_op_poison;
  logic                          wb_op_done;
  logic                          fwd_valid;
  logic [CFG.WQ_IDX_W-1:0]       fwd_idx;
  logic [CFG.PORT_W-1:0]         fwd_port;
  logic [CFG.SLOT_W-1:0]         fwd_slot;
  logic                          fwd_done;
  logic                          fwd_event;
  logic                          admit_hold;  // scheduler's admission throttle

  ard_arb #(
    .CFG(CFG)
  ) u_arb (
    .i_clk                    (i_clk),
    .i_rst_n                  (rst_n),
    .i_qos                    (cfg.qos),
    .i_rd_valid               (rd_req_valid),
    .o_rd_ready               (rd_req_ready),
    .i_rd_addr                (rd_req_addr),
    .i_rd_addr_par            (rd_req_addr_par),
    .i_rd_slot                (rd_req_slot),
    .i_rd_qos                 (rd_req_qos),
    .i_wr_valid               (wr_req_valid),
    .o_wr_ready               (wr_req_ready),
    .i_wr_addr                (wr_req_addr),
    .i_wr_addr_par            (wr_req_addr_par),
    .i_wr_qos                 (wr_req_qos),
    .i_wr_data                (wr_req_data),
    .i_wr_mask                (wr_req_mask),
    .i_wr_par                 (wr_req_par),
    .i_wr_poison              (wr_req_poison),
    .i_rq_valid               (rq_valid),
    .i_rq_addr                (rq_addr),
    .i_rq_alloc_ok            (rq_alloc_ok && !admit_hold),
    .i_rq_alloc_idx           (rq_alloc_idx),
    .o_rq_ins_valid           (rq_ins_valid),
    .o_rq_ins_addr            (rq_ins_addr),
    .o_rq_ins_addr_par        (rq_ins_addr_par),
    .o_rq_ins_port            (rq_ins_port),
    .o_rq_ins_slot            (rq_ins_slot),
    .o_rq_ins_qos             (rq_ins_qos),
    .i_rq_retire_valid        (rq_retire_valid),
    .i_rq_retire_idx          (rq_retire_idx),
    .i_wq_valid               (wq_valid),
    .i_wq_addr                (wq_addr),
    .i_wq_issued              (wq_issued),
    .i_wq_youngest            (wq_youngest),
    .i_wq_whole               (wq_whole),
    .i_wq_alloc_ok            (wq_alloc_ok && !admit_hold),
    .i_wq_alloc_idx           (wq_alloc_idx),
    .o_wq_ins_valid           (wq_ins_valid),
    .o_wq_ins_addr            (wq_ins_addr),
    .o_wq_ins_addr_par        (wq_ins_addr_par),
    .o_wq_ins_port            (wq_ins_port),
    .o_wq_ins_qos             (wq_ins_qos),
    .o_wq_ins_whole           (wq_ins_whole),
    .o_wq_ins_rd_wait         (wq_ins_rd_wait),
    .o_wq_ins_wr_wait         (wq_ins_wr_wait),
    .o_wq_ins_supersede_valid (wq_ins_supersede_valid),
    .o_wq_ins_supersede_idx   (wq_ins_supersede_idx),
    .o_wq_merge_valid         (wq_merge_valid),
    .o_wq_merge_idx           (wq_merge_idx),
    .o_wq_hold                (wq_hold),
    .o_wq_fwd_pending         (wq_fwd_pending),
    .i_wq_retire_valid        (wq_retire_valid),
    .i_wq_retire_idx          (wq_retire_idx),
    .o_wb_op_valid            (wb_op_valid),
    .o_wb_op_idx              (wb_op_idx),
    .o_wb_op_merge            (wb_op_merge),
    .o_wb_op_data             (wb_op_data),
    .o_wb_op_mask             (wb_op_mask),
    .o_wb_op_par              (wb_op_par),
    .o_wb_op_addr_par         (wb_op_addr_par),
    .o_wb_op_poison           (wb_op_poison),
    .i_wb_op_done             (wb_op_done),
    .o_fwd_valid              (fwd_valid),
    .o_fwd_idx                (fwd_idx),
    .o_fwd_port               (fwd_port),
    .o_fwd_slot               (fwd_slot),
    .i_fwd_done               (fwd_done),
    .o_fwd_event              (fwd_event)
  );

  // Scheduler outputs used by the queues
  logic                          rq_issue_valid;
  logic [CFG.RQ_IDX_W-1:0]       rq_issue_idx;
  logic                          wq_issue_valid;
  logic [CFG.WQ_IDX_W-1:0]       wq_issue_idx;
  logic                          row_open_valid;
  logic [GBANK_W-1:0]            row_open_bank;
  logic [ROW_W-1:0]              row_open_row;
  logic                          row_close_valid;
  logic [GBANK_W-1:0]            row_close_bank;
  logic                          row_close_all_valid;
  logic [MAX_RANKS-1:0]          row_close_all_rank;

  ard_rdq #(
    .CFG(CFG)
  ) u_rdq (
    .i_clk                 (i_clk),
    .i_rst_n               (rst_n),
    .i_sched               (cfg.sched),
    .o_alloc_ok            (rq_alloc_ok),
    .o_alloc_idx           (rq_alloc_idx),
    .i_ins_valid           (rq_ins_valid),
    .i_ins_addr            (rq_ins_addr),
    .i_ins_addr_par        (rq_ins_addr_par),
    .i_ins_port            (rq_ins_port),
    .i_ins_slot            (rq_ins_slot),
    .i_ins_qos             (rq_ins_qos),
    .o_ins_hit             (rq_ins_hit),
    .o_mnt_rmw_ok          (rq_mnt_rmw_ok),
    .o_mnt_scrub_ok        (rq_mnt_scrub_ok),
    .i_mnt_ins_valid       (wq_rmw_valid && rq_mnt_rmw_ok),
    .i_mnt_ins_kind        (RD_KIND_RMW),
    .i_mnt_ins_addr        (wq_rmw_addr),
    .i_mnt_ins_addr_par    (wq_rmw_addr_par),
    .i_mnt_ins_wq_idx      (wq_rmw_idx),
    .o_valid               (rq_valid),
    .o_addr                (rq_addr),
    .o_pending             (rq_pending),
    .o_retry               (rq_retry),
    .o_row_hit             (rq_row_hit),
    .o_qos                 (rq_qos),
    .o_older               (rq_older),
    .o_starved             (rq_starved),
    .o_count               (rq_count),
    .i_issue_valid         (rq_issue_valid),
    .i_issue_idx           (rq_issue_idx),
    .i_row_open_valid      (row_open_valid),
    .i_row_open_bank       (row_open_bank),
    .i_row_open_row        (row_open_row),
    .i_row_close_valid     (row_close_valid),
    .i_row_close_bank      (row_close_bank),
    .i_row_close_all_valid (row_close_all_valid),
    .i_row_close_all_rank  (row_close_all_rank),
    .i_lookup_idx          (rq_lookup_idx),
    .o_lookup_kind         (rq_lookup_kind),
    .o_lookup_port         (rq_lookup_port),
    .o_lookup_slot         (rq_lookup_slot),
    .o_lookup_wq_idx       (rq_lookup_wq_idx),
    .o_lookup_addr_par     (rq_lookup_addr_par),
    .i_retire_valid        (rq_retire_valid),
    .i_retire_idx          (rq_retire_idx),
    .i_retry_valid         (rq_retry_valid),
    .i_retry_idx           (rq_retry_idx)
  );

  ard_wrq #(
    .CFG(CFG)
  ) u_wrq (
    .i_clk                 (i_clk),
    .i_rst_n               (rst_n),
    .i_sched               (cfg.sched),
    .o_alloc_ok            (wq_alloc_ok),
    .o_alloc_idx           (wq_alloc_idx),
    .i_ins_valid           (wq_ins_valid),
    .i_ins_addr            (wq_ins_addr),
    .i_ins_addr_par        (wq_ins_addr_par),
    .i_ins_port            (wq_ins_port),
    .i_ins_qos             (wq_ins_qos),
    .i_ins_whole           (wq_ins_whole),
    .i_ins_rd_wait         (wq_ins_rd_wait),
    .i_ins_wr_wait         (wq_ins_wr_wait),
    .i_ins_supersede_valid (wq_ins_supersede_valid),
    .i_ins_supersede_idx   (wq_ins_supersede_idx),
    .i_merge_valid         (wq_merge_valid),
    .i_merge_idx           (wq_merge_idx),
    .i_hold                (wq_hold),
    .i_fwd_pending         (wq_fwd_pending),
    .i_whole_set_valid     (wq_whole_set_valid),
    .i_whole_set_idx       (wq_whole_set_idx),
    .o_valid               (wq_valid),
    .o_addr                (wq_addr),
    .o_issued              (wq_issued),
    .o_youngest            (wq_youngest),
    .o_whole               (wq_whole),
    .o_pending             (wq_pending),
    .o_row_hit             (wq_row_hit),
    .o_qos                 (wq_qos),
    .o_older               (wq_older),
    .o_starved             (wq_starved),
    .o_count               (wq_count),
    .i_issue_valid         (wq_issue_valid),
    .i_issue_idx           (wq_issue_idx),
    .i_row_open_valid      (row_open_valid),
    .i_row_open_bank       (row_open_bank),
    .i_row_open_row        (row_open_row),
    .i_row_close_valid     (row_close_valid),
    .i_row_close_bank      (row_close_bank),
    .i_row_close_all_valid (row_close_all_valid),
    .i_row_close_all_rank  (row_close_all_rank),
    .o_rmw_valid           (wq_rmw_valid),
    .i_rmw_ready           (rq_mnt_rmw_ok),
    .o_rmw_idx             (wq_rmw_idx),
    .o_rmw_addr            (wq_rmw_addr),
    .o_rmw_addr_par        (wq_rmw_addr_par),
    .i_rd_retire_valid     (rq_retire_valid),
    .i_rd_retire_idx       (rq_retire_idx),
    .o_retire_valid        (wq_retire_valid),
    .o_retire_idx          (wq_retire_idx)
  );

  // ---------------------------------------------------------------------------------------------
  // Scheduler, timing engine, DFI command stage
  // ---------------------------------------------------------------------------------------------
  phase_ok_t [NB-1:0]                    tm_act_ok;
  phase_ok_t [NB-1:0]                    tm_pre_ok;
  phase_ok_t [NB-1:0]                    tm_rd_ok;
  phase_ok_t [NB-1:0]                    tm_wr_ok;
  phase_ok_t [NR-1:0][NUM_RANK_CMDS-1:0] tm_rank_ok;
  row_cmd_t                              row_cmd;
  col_cmd_t                              col_cmd;
  logic [NUM_MNT-1:0]                    mnt_valid;
  row_cmd_t [NUM_MNT-1:0]                mnt_cmd;
  logic [NUM_MNT-1:0]                    mnt_urgent;
  logic [NUM_MNT-1:0]                    mnt_ack;
  logic                                  rd_credit_return;
  logic                                  row_hit_event;

  // Maintenance requesters (refresh manager, DFI sequencer, recovery) are not yet built.
  assign mnt_valid  = '0;
  assign mnt_cmd    = '0;
  assign mnt_urgent = '0;

  ard_sched #(
    .CFG(CFG)
  ) u_sched (
    .i_clk                 (i_clk),
    .i_rst_n               (rst_n),
    .i_sched               (cfg.sched),
    .i_tim                 (cfg.tim),
    .i_dfi                 (cfg.dfi),
    .i_rq_pending          (rq_pending),
    .i_rq_retry            (rq_retry),
    .i_rq_row_hit          (rq_row_hit),
    .i_rq_addr             (rq_addr),
    .i_rq_qos              (rq_qos),
    .i_rq_older            (rq_older),
    .i_rq_starved          (rq_starved),
    .i_rq_count            (rq_count),
    .i_rq_ins_valid        (rq_ins_valid),
    .i_rq_ins_idx          (rq_alloc_idx),
    .i_rq_ins_addr         (rq_ins_addr),
    .i_rq_ins_hit          (rq_ins_hit),
    .i_wq_pending          (wq_pending),
    .i_wq_row_hit          (wq_row_hit),
    .i_wq_addr             (wq_addr),
    .i_wq_qos              (wq_qos),
    .i_wq_older            (wq_older),
    .i_wq_starved          (wq_starved),
    .i_wq_count            (wq_count),
    .i_act_ok              (tm_act_ok),
    .i_pre_ok              (tm_pre_ok),
    .i_rd_ok               (tm_rd_ok),
    .i_wr_ok               (tm_wr_ok),
    .i_rank_ok             (tm_rank_ok),
    .i_mnt_valid           (mnt_valid),
    .i_mnt_cmd             (mnt_cmd),
    .i_mnt_urgent          (mnt_urgent),
    .o_mnt_ack             (mnt_ack),
    .i_halt                (1'b0),
    .i_rd_credit_return    (rd_credit_return),
    .o_row_cmd             (row_cmd),
    .o_col_cmd             (col_cmd),
    .o_rq_issue_valid      (rq_issue_valid),
    .o_rq_issue_idx        (rq_issue_idx),
    .o_wq_issue_valid      (wq_issue_valid),
    .o_wq_issue_idx        (wq_issue_idx),
    .o_row_open_valid      (row_open_valid),
    .o_row_open_bank       (row_open_bank),
    .o_row_open_row        (row_open_row),
    .o_row_close_valid     (row_close_valid),
    .o_row_close_bank      (row_close_bank),
    .o_row_close_all_valid (row_close_all_valid),
    .o_row_close_all_rank  (row_close_all_rank),
    .o_row_hit_event       (row_hit_event),
    .o_admit_hold          (admit_hold)
  );

  ard_timing #(
    .CFG(CFG)
  ) u_timing (
    .i_clk     (i_clk),
    .i_rst_n   (rst_n),
    .i_tim     (cfg.tim),
    .i_dfi     (cfg.dfi),
    .i_row_cmd (row_cmd),
    .i_col_cmd (col_cmd),
    .o_act_ok  (tm_act_ok),
    .o_pre_ok  (tm_pre_ok),
    .o_rd_ok   (tm_rd_ok),
    .o_wr_ok   (tm_wr_ok),
    .o_rank_ok (tm_rank_ok)
  );

  ard_dfi_cmd #(
    .CFG(CFG)
  ) u_dfi_cmd (
    .i_clk             (i_clk),
    .i_rst_n           (rst_n),
    .i_dfi             (cfg.dfi),
    .i_tim             (cfg.tim),
    .i_row_cmd         (row_cmd),
    .i_col_cmd         (col_cmd),
    .i_cke             ({NR{1'b1}}),  // power manager not yet built: CKE held high
    .i_reset_n         (1'b1),        // DFI sequencer not yet built: RESET_n held high
    .o_dfi_address     (o_dfi_address),
    .o_dfi_bank        (o_dfi_bank),
    .o_dfi_bg          (o_dfi_bg),
    .o_dfi_act_n       (o_dfi_act_n),
    .o_dfi_ras_n       (o_dfi_ras_n),
    .o_dfi_cas_n       (o_dfi_cas_n),
    .o_dfi_we_n        (o_dfi_we_n),
    .o_dfi_cs_n        (o_dfi_cs_n),
    .o_dfi_cke         (o_dfi_cke),
    .o_dfi_odt         (o_dfi_odt),
    .o_dfi_reset_n     (o_dfi_reset_n),
    .o_dfi_parity_in   (o_dfi_parity_in),
    .o_dfi_rddata_en   (o_dfi_rddata_en),
    .o_dfi_rddata_cs_n (o_dfi_rddata_cs_n)
  );

  // ---------------------------------------------------------------------------------------------
  // Write path and read return path
  // ---------------------------------------------------------------------------------------------
  logic                          fwd_line_valid;
  logic                          fwd_line_ready;
  logic [CFG.PORT_W-1:0]         fwd_line_port;
  logic [CFG.SLOT_W-1:0]         fwd_line_slot;
  logic [CFG.LINE_W-1:0]         fwd_line_data;
  logic                          fwd_line_err;
  logic                          rmw_valid;
  logic                          rmw_ready;
  logic [CFG.WQ_IDX_W-1:0]       rmw_idx;
  logic [CFG.LINE_W-1:0]         rmw_data;
  logic                          rmw_ue;
  logic                          wbuf_ce;
  logic                          wbuf_ue;
  logic                          enc_par_err;
  logic [3:0]                    wr_beats;
  logic                          err_valid;
  err_class_e                    err_class;
  line_addr_t                    err_addr;
  logic [NUM_CHECK_SYM-1:0][SYM_W-1:0] err_syndrome;
  logic                          ecc_ce;
  logic                          ecc_ue;
  logic                          ecc_addr;
  logic                          rd_valid_err;
  logic [3:0]                    rd_beats;

  ard_wrpath #(
    .CFG(CFG)
  ) u_wrpath (
    .i_clk             (i_clk),
    .i_rst_n           (rst_n),
    .i_dfi             (cfg.dfi),
    .i_ecc             (cfg.ecc),
    .i_inject          (cfg.inject),
    .i_op_valid        (wb_op_valid),
    .i_op_idx          (wb_op_idx),
    .i_op_merge        (wb_op_merge),
    .i_op_data         (wb_op_data),
    .i_op_mask         (wb_op_mask),
    .i_op_par          (wb_op_par),
    .i_op_addr_par     (wb_op_addr_par),
    .i_op_poison       (wb_op_poison),
    .o_op_done         (wb_op_done),
    .i_fwd_valid       (fwd_valid),
    .i_fwd_idx         (fwd_idx),
    .i_fwd_port        (fwd_port),
    .i_fwd_slot        (fwd_slot),
    .o_fwd_done        (fwd_done),
    .o_fwd_line_valid  (fwd_line_valid),
    .i_fwd_line_ready  (fwd_line_ready),
    .o_fwd_line_port   (fwd_line_port),
    .o_fwd_line_slot   (fwd_line_slot),
    .o_fwd_line_data   (fwd_line_data),
    .o_fwd_line_err    (fwd_line_err),
    .i_rmw_valid       (rmw_valid),
    .o_rmw_ready       (rmw_ready),
    .i_rmw_idx         (rmw_idx),
    .i_rmw_data        (rmw_data),
    .i_rmw_ue          (rmw_ue),
    .o_whole_set_valid (wq_whole_set_valid),
    .o_whole_set_idx   (wq_whole_set_idx),
    .i_col_cmd         (col_cmd),
    .i_retire_valid    (wq_retire_valid),
    .i_retire_idx      (wq_retire_idx),
    .o_dfi_wrdata      (o_dfi_wrdata),
    .o_dfi_wrdata_en   (o_dfi_wrdata_en),
    .o_dfi_wrdata_cs_n (o_dfi_wrdata_cs_n),
    .o_wbuf_ce         (wbuf_ce),
    .o_wbuf_ue         (wbuf_ue),
    .o_enc_par_err     (enc_par_err),
    .o_wr_beats        (wr_beats)
  );

  ard_rdret #(
    .CFG(CFG)
  ) u_rdret (
    .i_clk              (i_clk),
    .i_rst_n            (rst_n),
    .i_dfi              (cfg.dfi),
    .i_ecc              (cfg.ecc),
    .i_col_cmd          (col_cmd),
    .o_lookup_idx       (rq_lookup_idx),
    .i_lookup_kind      (rq_lookup_kind),
    .i_lookup_port      (rq_lookup_port),
    .i_lookup_slot      (rq_lookup_slot),
    .i_lookup_wq_idx    (rq_lookup_wq_idx),
    .i_lookup_addr_par  (rq_lookup_addr_par),
    .i_dfi_rddata       (i_dfi_rddata),
    .i_dfi_rddata_valid (i_dfi_rddata_valid),
    .i_fwd_valid        (fwd_line_valid),
    .o_fwd_ready        (fwd_line_ready),
    .i_fwd_port         (fwd_line_port),
    .i_fwd_slot         (fwd_line_slot),
    .i_fwd_data         (fwd_line_data),
    .i_fwd_err          (fwd_line_err),
    .o_rob_wr_valid     (rob_wr_valid),
    .o_rob_wr_slot      (rob_wr_slot),
    .o_rob_wr_data      (rob_wr_data),
    .o_rob_wr_err       (rob_wr_err),
    .o_rmw_valid        (rmw_valid),
    .i_rmw_ready        (rmw_ready),
    .o_rmw_idx          (rmw_idx),
    .o_rmw_data         (rmw_data),
    .o_rmw_ue           (rmw_ue),
    .o_rq_retire_valid  (rq_retire_valid),
    .o_rq_retire_idx    (rq_retire_idx),
    .o_rq_retry_valid   (rq_retry_valid),
    .o_rq_retry_idx     (rq_retry_idx),
    .o_rd_credit_return (rd_credit_return),
    .o_err_valid        (err_valid),
    .o_err_class        (err_class),
    .o_err_addr         (err_addr),
    .o_err_syndrome     (err_syndrome),
    .o_ecc_ce           (ecc_ce),
    .o_ecc_ue           (ecc_ue),
    .o_ecc_addr         (ecc_addr),
    .o_rd_valid_err     (rd_valid_err),
    .o_rd_beats         (rd_beats)
  );

  // ---------------------------------------------------------------------------------------------
  // Events to the register file
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    event_s              = '0;
    event_s.rd_beats     = rd_beats;
    event_s.wr_beats     = wr_beats;
    event_s.act          = row_cmd.valid && (row_cmd.cmd == CMD_ACT);
    event_s.pre          = (row_cmd.valid && ((row_cmd.cmd == CMD_PRE) || (row_cmd.cmd == CMD_PREA)))
                        || (col_cmd.valid && ((col_cmd.cmd == CMD_RDA) || (col_cmd.cmd == CMD_WRA)));
    event_s.rd           = col_cmd.valid && is_rd_cmd(col_cmd.cmd);
    event_s.wr           = col_cmd.valid && is_wr_cmd(col_cmd.cmd);
    event_s.row_hit      = row_hit_event;
    event_s.fwd          = fwd_event;
    event_s.ecc_ce       = ecc_ce;
    event_s.ecc_ue       = ecc_ue;
    event_s.ecc_addr     = ecc_addr;
    event_s.wbuf_ce      = wbuf_ce;
    event_s.wbuf_ue      = wbuf_ue;
    event_s.enc_par_err  = enc_par_err;
    event_s.port_par_err = |port_par_err;
    event_s.rd_valid_err = rd_valid_err;
  end

  // ---------------------------------------------------------------------------------------------
  // Unit-owned registers: each unit returns zero outside its own addresses
  // ---------------------------------------------------------------------------------------------
  assign ureg_rdata = cim_reg_rdata | refresh_reg_rdata | scrub_reg_rdata | safety_reg_rdata;

  // ---------------------------------------------------------------------------------------------
  // Interfaces of units not yet built, held idle (listed in README.md): their registers read as
  // their reset values
  // ---------------------------------------------------------------------------------------------
  assign cim_reg_rdata = (cim_reg_access(ureg_addr) inside {ACC_NONE, ACC_WO}) ? '0
                       : cim_reg_reset(ureg_addr);
  assign refresh_reg_rdata = (refresh_reg_access(ureg_addr) inside {ACC_NONE, ACC_WO}) ? '0
                           : refresh_reg_reset(ureg_addr);
  assign scrub_reg_rdata = (scrub_reg_access(ureg_addr) inside {ACC_NONE, ACC_WO}) ? '0
                         : scrub_reg_reset(ureg_addr);
  assign safety_reg_rdata = (safety_reg_access(ureg_addr) inside {ACC_NONE, ACC_WO}) ? '0
                          : safety_reg_reset(ureg_addr);
  assign unit_irq = '0;
  assign o_dfi_init_start       = 1'b0;
  assign o_dfi_ctrlupd_req      = 1'b0;
  assign o_dfi_phyupd_ack       = 1'b0;
  assign o_dfi_lp_ctrl_req      = 1'b0;
  assign o_dfi_lp_data_req      = 1'b0;
  assign o_dfi_lp_wakeup        = '0;
  assign o_dfi_dram_clk_disable = 1'b0;
  assign o_quiesce_ack          = 1'b0;
  assign o_fault_ce             = 1'b0;
  assign o_fault_ue             = 1'b0;
  assign o_fault_fatal          = 1'b0;

  // ---------------------------------------------------------------------------------------------
  // Elaboration checks
  // ---------------------------------------------------------------------------------------------
  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_ddrc: unsupported configuration");
  end

endmodule
