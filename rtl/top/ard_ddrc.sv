// ard_ddrc: Arbor-DDRC top level.
// Function: N AXI4 ports (one clock domain each), APB4 registers (own domain), controller and
// DFI 1:4 in the controller domain. Connects the port front-ends, the collision/QoS arbiter,
// the registers, the error log, the DFI sequencer and the safety supervisor to the back end of
// each channel (ard_channel: queues, scheduler, timing engine, refresh and power manager,
// command integrity monitor, DFI command stage, write path, read return path, scrub walker),
// and synchronizes each domain's reset.
// Latency: see doc/architecture.rst (idle row-hit read budget).
// Handshakes: AXI4, APB4, DFI 1:4 (see doc/integration.rst).
// The DFI sequencer and the safety supervisor run initialization, DFI updates, timeouts,
// watchdogs and the fault outputs; the command integrity monitor checks every command and runs
// the ALERT_n recovery; the refresh and power manager issues refreshes, ZQ calibration and
// power-down and self-refresh and answers the low-power and quiesce handshakes; the scrub unit
// runs the patrol and demand scrub and the ECC initialization; the error log keeps the error
// records and the device marks that the decoder applies, under the margin policy.
module ard_ddrc
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_regs_map_pkg::*;
  import ard_cim_regs_pkg::*;
  import ard_refresh_regs_pkg::*;
  import ard_scrub_regs_pkg::*;
  import ard_safety_regs_pkg::*;
  import ard_ddr5_cmd_pkg::D5_CA_W;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM,
  // DFI command word of a phase: A17..A0 (DDR4) or CA[13:0] (DDR5)
  localparam int unsigned DFI_CMD_W = (CFG.PROTO == PROTO_DDR5) ? D5_CA_W : DFI_ADDR_W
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
  // DFI of each channel (index [c], outermost; one channel in the DDR4 configurations)
  // Command interface, per phase: the command word is A17..A0 at DDR4 and CA[13:0] at DDR5;
  // bank, bank group, ACT_n, RAS_n, CAS_n, WE_n, CKE and ODT are DDR4 pins (inactive at DDR5).
  output logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0][DFI_CMD_W-1:0]     o_dfi_address,
  output logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0][BA_W-1:0]          o_dfi_bank,
  output logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0][BG_W-1:0]          o_dfi_bg,
  output logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0]                    o_dfi_act_n,
  output logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0]                    o_dfi_ras_n,
  output logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0]                    o_dfi_cas_n,
  output logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0]                    o_dfi_we_n,
  output logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0][CFG.NUM_RANKS-1:0] o_dfi_cs_n,
  output logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0][CFG.NUM_RANKS-1:0] o_dfi_cke,
  output logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0][CFG.NUM_RANKS-1:0] o_dfi_odt,
  output logic [DFI_PHASES-1:0]                                    o_dfi_reset_n,
  output logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0]                    o_dfi_parity_in,
  input  logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0]                    i_dfi_alert_n,
  // Write data of each channel
  output logic [CFG.NUM_CH-1:0][CFG.DFI_DATA_W-1:0]                o_dfi_wrdata,
  output logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0]                    o_dfi_wrdata_en,
  output logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0][CFG.NUM_RANKS-1:0] o_dfi_wrdata_cs_n,
  // Read data of each channel
  output logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0]                    o_dfi_rddata_en,
  output logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0][CFG.NUM_RANKS-1:0] o_dfi_rddata_cs_n,
  input  logic [CFG.NUM_CH-1:0][CFG.DFI_DATA_W-1:0]                i_dfi_rddata,
  input  logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0]                    i_dfi_rddata_valid,
  // Initialization handshake (one for the block); update and low-power handshakes per channel
  output logic                                                     o_dfi_init_start,
  input  logic                                                     i_dfi_init_complete,
  output logic [CFG.NUM_CH-1:0]                                    o_dfi_ctrlupd_req,
  input  logic [CFG.NUM_CH-1:0]                                    i_dfi_ctrlupd_ack,
  input  logic [CFG.NUM_CH-1:0]                                    i_dfi_phyupd_req,
  input  logic [CFG.NUM_CH-1:0][1:0]                               i_dfi_phyupd_type,
  output logic [CFG.NUM_CH-1:0]                                    o_dfi_phyupd_ack,
  output logic [CFG.NUM_CH-1:0]                                    o_dfi_lp_ctrl_req,
  output logic [CFG.NUM_CH-1:0]                                    o_dfi_lp_data_req,
  output logic [CFG.NUM_CH-1:0][3:0]                               o_dfi_lp_wakeup,
  input  logic [CFG.NUM_CH-1:0]                                    i_dfi_lp_ack,
  output logic [CFG.NUM_CH-1:0]                                    o_dfi_dram_clk_disable,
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
  localparam int unsigned NR = CFG.NUM_RANKS;
  localparam int unsigned NCH = CFG.NUM_CH;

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

  // Back-end reset: the controller reset, or the fail-safe's soft reset of the back end (the
  // software re-initialization, doc/units/safety.rst "Fail-safe"): the arbiter, every channel
  // (queues, scheduler, timing engine, refresh manager, command monitor and recovery, DFI
  // command stage, write path, read return path, scrub unit) and the DFI sequencer. The ports,
  // the registers, the error log and the supervisor keep their state.
  logic fs_stop;      // fatal fault: queue issue and port grants stop
  logic fs_active;    // fail-safe: the ports answer every transaction SLVERR
  logic fs_soft_rst;  // soft reset of the back end in progress
  logic be_rst_n;

  logic fs_clr;       // the ports drop their frozen requests, a cycle into the soft reset

  // fs_soft_rst comes from a register of the supervisor (reset by rst_n), so the AND is of two
  // reset-domain flops: the back end is in reset whenever the controller reset is.
  assign be_rst_n = rst_n && !fs_soft_rst;

  // The arbiter is in reset when the requests fall, so that its request-stability checks
  // never see a request withdrawn while it is running.
  always_ff @(posedge i_clk) begin
    if (!rst_n) fs_clr <= 1'b0;
    else fs_clr <= fs_soft_rst;
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  csr_cfg_t   cfg;
  csr_event_t [NCH-1:0]    event_s;       // counter events of each channel
  logic                    reg_wr_valid;
  logic [NCH-1:0]          reg_wr_ch_valid;  // the write pulse as each channel's units see it
  logic [UNIT_CH_W-1:0]    ureg_ch;          // channel of the unit registers (CTRL.UNIT_CH)
  logic [APB_ADDR_W-1:0]   reg_wr_addr;
  logic [APB_DATA_W-1:0]   reg_wr_data;
  logic [APB_DATA_W/8-1:0] reg_wr_strb;
  reg_addr_t               ureg_addr;
  reg_data_t               ureg_rdata;
  reg_data_t [NCH-1:0]     ch_reg_rdata;  // monitor, refresh and scrub unit of each channel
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
    .o_ureg_ch      (ureg_ch),
    .o_reg_wr_ch_valid (reg_wr_ch_valid),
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
  logic [NCH-1:0][P-1:0]                 rob_wr_valid;  // reorder-buffer writes of each channel
  logic [NCH-1:0][CFG.SLOT_W-1:0]        rob_wr_slot;
  logic [NCH-1:0][CFG.LINE_W-1:0]        rob_wr_data;
  logic [NCH-1:0]                        rob_wr_err;
  logic [P-1:0][NCH-1:0]                 rob_wr_valid_port;  // the fills of port p, per channel
  logic [P-1:0]                          port_par_err;
  logic [P-1:0]                          port_busy;
  logic                                  wdog_tick;
  logic [P-1:0]                          wdog_fire;
  logic [P-1:0]                          wdog_fire_wr;
  logic [P-1:0][AXI_ID_W-1:0]            wdog_fire_id;
  logic                                  refresh_port_gate;  // quiesce: ports stop
  logic [NCH-1:0]                        ch_port_gate;       // quiesce gate of each channel
  logic [P-1:0]                          port_quiet;         // quiesce: port has stopped
  logic [P-1:0]                          port_fs_rd;         // fail-safe answered a read
  logic [P-1:0]                          port_fs_wr;         // fail-safe answered a write
  // Exclusive monitor and secure-region filters (ard_arb_excl, ard_port_sec, ard_port_regs)
  excl_req_t [P-1:0]                     rd_req_excl;
  excl_req_t [P-1:0]                     wr_req_excl;
  logic [P-1:0]                          excl_resp_valid;
  logic                                  excl_resp_ok;
  logic                                  excl_pass;
  logic                                  excl_fail;
  ard_port_regs_pkg::sec_cfg_t           sec_cfg;
  logic [P-1:0]                          deny_rd_valid;
  logic [P-1:0]                          deny_wr_valid;
  logic [P-1:0][AXI_ID_W-1:0]            deny_rd_id;
  logic [P-1:0][AXI_ID_W-1:0]            deny_wr_id;
  logic [P-1:0][AXI_ADDR_W-1:0]          deny_rd_addr;
  logic [P-1:0][AXI_ADDR_W-1:0]          deny_wr_addr;
  logic [P-1:0][AXI_PROT_W-1:0]          deny_rd_prot;
  logic [P-1:0][AXI_PROT_W-1:0]          deny_wr_prot;
  logic                                  sec_deny;
  reg_data_t                             port_reg_rdata;

  // Every channel fills the reorder buffers in parallel: a port takes one fill per channel per
  // cycle (doc/units/port.rst, "Reorder buffer").
  always_comb begin : c_rob_wr_port
    for (int p = 0; p < P; p++) begin
      for (int c = 0; c < NCH; c++) begin
        rob_wr_valid_port[p][c] = rob_wr_valid[c][p];
      end
    end
  end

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
      .i_d5_amap         (cfg.d5_amap),
      .i_sec             (sec_cfg),
      .i_inject          (cfg.inject),
      .o_rd_req_valid    (rd_req_valid[p]),
      .i_rd_req_ready    (rd_req_ready[p]),
      .o_rd_req_addr     (rd_req_addr[p]),
      .o_rd_req_addr_par (rd_req_addr_par[p]),
      .o_rd_req_slot     (rd_req_slot[p]),
      .o_rd_req_qos      (rd_req_qos[p]),
      .o_rd_req_excl     (rd_req_excl[p]),
      .o_wr_req_valid    (wr_req_valid[p]),
      .i_wr_req_ready    (wr_req_ready[p]),
      .o_wr_req_addr     (wr_req_addr[p]),
      .o_wr_req_addr_par (wr_req_addr_par[p]),
      .o_wr_req_qos      (wr_req_qos[p]),
      .o_wr_req_data     (wr_req_data[p]),
      .o_wr_req_mask     (wr_req_mask[p]),
      .o_wr_req_par      (wr_req_par[p]),
      .o_wr_req_poison   (wr_req_poison[p]),
      .o_wr_req_excl     (wr_req_excl[p]),
      .i_excl_resp_valid (excl_resp_valid[p]),
      .i_excl_resp_ok    (excl_resp_ok),
      .o_deny_rd_valid   (deny_rd_valid[p]),
      .o_deny_wr_valid   (deny_wr_valid[p]),
      .o_deny_rd_id      (deny_rd_id[p]),
      .o_deny_wr_id      (deny_wr_id[p]),
      .o_deny_rd_addr    (deny_rd_addr[p]),
      .o_deny_wr_addr    (deny_wr_addr[p]),
      .o_deny_rd_prot    (deny_rd_prot[p]),
      .o_deny_wr_prot    (deny_wr_prot[p]),
      .i_rob_wr_valid    (rob_wr_valid_port[p]),
      .i_rob_wr_slot     (rob_wr_slot),
      .i_rob_wr_data     (rob_wr_data),
      .i_rob_wr_err      (rob_wr_err),
      .o_par_err         (port_par_err[p]),
      .o_busy            (port_busy[p]),
      .i_wdog_tick       (wdog_tick),
      .o_wdog_fire       (wdog_fire[p]),
      .o_wdog_fire_wr    (wdog_fire_wr[p]),
      .o_wdog_fire_id    (wdog_fire_id[p]),
      .i_quiesce         (refresh_port_gate),
      .o_quiet           (port_quiet[p]),
      .i_fs              (fs_active),
      .i_fs_clr          (fs_clr),
      .o_fs_rd           (port_fs_rd[p]),
      .o_fs_wr           (port_fs_wr[p])
    );
  end

  // Secure-region settings, denial log, exclusive counters (registers 0xC00-0xCFC).
  ard_port_regs #(
    .CFG(CFG)
  ) u_port_regs (
    .i_clk           (i_clk),
    .i_rst_n         (rst_n),
    .i_reg_wr_valid  (reg_wr_valid),
    .i_reg_wr_addr   (reg_wr_addr),
    .i_reg_wr_data   (reg_wr_data),
    .i_reg_wr_strb   (reg_wr_strb),
    .i_ureg_addr     (ureg_addr),
    .o_reg_rdata     (port_reg_rdata),
    .o_sec           (sec_cfg),
    .i_deny_rd_valid (deny_rd_valid),
    .i_deny_wr_valid (deny_wr_valid),
    .i_deny_rd_id    (deny_rd_id),
    .i_deny_wr_id    (deny_wr_id),
    .i_deny_rd_addr  (deny_rd_addr),
    .i_deny_wr_addr  (deny_wr_addr),
    .i_deny_rd_prot  (deny_rd_prot),
    .i_deny_wr_prot  (deny_wr_prot),
    .i_excl_pass     (excl_pass),
    .i_excl_fail     (excl_fail),
    .o_deny          (sec_deny)
  );

  // ---------------------------------------------------------------------------------------------
  // Arbiter and the channels' queue interfaces
  // ---------------------------------------------------------------------------------------------
  logic [NCH-1:0][RD-1:0]                rq_valid;
  line_addr_t [NCH-1:0][RD-1:0]          rq_addr;
  logic [NCH-1:0]                        rq_alloc_ok;
  logic [NCH-1:0][CFG.RQ_IDX_W-1:0]      rq_alloc_idx;
  logic [NCH-1:0]                        rq_ins_valid;
  line_addr_t [NCH-1:0]                  rq_ins_addr;
  logic [NCH-1:0][LINE_ADDR_PAR_W-1:0]   rq_ins_addr_par;
  logic [NCH-1:0][CFG.PORT_W-1:0]        rq_ins_port;
  logic [NCH-1:0][CFG.SLOT_W-1:0]        rq_ins_slot;
  logic [NCH-1:0][AXI_QOS_W-1:0]         rq_ins_qos;
  logic [NCH-1:0]                        rq_retire_valid;
  logic [NCH-1:0][CFG.RQ_IDX_W-1:0]      rq_retire_idx;

  logic [NCH-1:0][WD-1:0]                wq_valid;
  line_addr_t [NCH-1:0][WD-1:0]          wq_addr;
  logic [NCH-1:0][WD-1:0]                wq_issued;
  logic [NCH-1:0][WD-1:0]                wq_youngest;
  logic [NCH-1:0][WD-1:0]                wq_whole;
  logic [NCH-1:0]                        wq_alloc_ok;
  logic [NCH-1:0][CFG.WQ_IDX_W-1:0]      wq_alloc_idx;
  logic [NCH-1:0]                        wq_ins_valid;
  line_addr_t [NCH-1:0]                  wq_ins_addr;
  logic [NCH-1:0][LINE_ADDR_PAR_W-1:0]   wq_ins_addr_par;
  logic [NCH-1:0][CFG.PORT_W-1:0]        wq_ins_port;
  logic [NCH-1:0][AXI_QOS_W-1:0]         wq_ins_qos;
  logic [NCH-1:0]                        wq_ins_whole;
  logic [NCH-1:0][RD-1:0]                wq_ins_rd_wait;
  logic [NCH-1:0][WD-1:0]                wq_ins_wr_wait;
  logic [NCH-1:0]                        wq_ins_supersede_valid;
  logic [NCH-1:0][CFG.WQ_IDX_W-1:0]      wq_ins_supersede_idx;
  logic [NCH-1:0]                        wq_merge_valid;
  logic [NCH-1:0][CFG.WQ_IDX_W-1:0]      wq_merge_idx;
  logic [NCH-1:0][WD-1:0]                wq_hold;
  logic [NCH-1:0][WD-1:0]                wq_fwd_pending;
  logic [NCH-1:0]                        wq_retire_valid;
  logic [NCH-1:0][CFG.WQ_IDX_W-1:0]      wq_retire_idx;

  logic [NCH-1:0]                        wb_op_valid;
  logic [NCH-1:0][CFG.WQ_IDX_W-1:0]      wb_op_idx;
  logic [NCH-1:0]                        wb_op_merge;
  logic [NCH-1:0][CFG.LINE_W-1:0]        wb_op_data;
  logic [NCH-1:0][CFG.LINE_BYTES-1:0]    wb_op_mask;
  logic [NCH-1:0][CFG.LINE_BYTES-1:0]    wb_op_par;
  logic [NCH-1:0][LINE_ADDR_PAR_W-1:0]   wb_op_addr_par;
  logic [NCH-1:0]                        wb_op_poison;
  logic [NCH-1:0]                        wb_op_done;
  logic [NCH-1:0]                        fwd_valid;
  logic [NCH-1:0][CFG.WQ_IDX_W-1:0]      fwd_idx;
  logic [NCH-1:0][CFG.PORT_W-1:0]        fwd_port;
  logic [NCH-1:0][CFG.SLOT_W-1:0]        fwd_slot;
  logic [NCH-1:0]                        fwd_done;
  logic                                  fwd_event;
  logic [NCH-1:0]                        admit_hold;  // scheduler's admission throttle
  // Maintenance writes (scrub write-back, ECC initialization) and the arbiter's write snoop
  logic [NCH-1:0]                        mw_valid;
  logic [NCH-1:0]                        mw_ready;
  line_addr_t [NCH-1:0]                  mw_addr;
  logic [NCH-1:0][LINE_ADDR_PAR_W-1:0]   mw_addr_par;
  logic [NCH-1:0][CFG.LINE_W-1:0]        mw_data;
  logic [NCH-1:0][CFG.LINE_BYTES-1:0]    mw_par;
  logic [NCH-1:0]                        mw_poison;
  logic [NCH-1:0]                        mw_weak;
  logic [NCH-1:0]                        mw_drop;
  logic [NCH-1:0]                        wr_done;
  logic [NCH-1:0]                        port_hold;
  logic [NCH-1:0]                        wr_snoop_valid;
  line_addr_t [NCH-1:0]                  wr_snoop_addr;

  // The arbiter serves the queues of every channel, each line those of its channel
  // (doc/units/arb.rst, "Channels").
  ard_arb #(
    .CFG(CFG)
  ) u_arb (
    .i_clk                    (i_clk),
    .i_rst_n                  (be_rst_n),
    .i_qos                    (cfg.qos),
    .i_rd_valid               (rd_req_valid),
    .o_rd_ready               (rd_req_ready),
    .i_rd_addr                (rd_req_addr),
    .i_rd_addr_par            (rd_req_addr_par),
    .i_rd_slot                (rd_req_slot),
    .i_rd_qos                 (rd_req_qos),
    .i_rd_excl                (rd_req_excl),
    .i_wr_valid               (wr_req_valid),
    .o_wr_ready               (wr_req_ready),
    .i_wr_addr                (wr_req_addr),
    .i_wr_addr_par            (wr_req_addr_par),
    .i_wr_qos                 (wr_req_qos),
    .i_wr_data                (wr_req_data),
    .i_wr_mask                (wr_req_mask),
    .i_wr_par                 (wr_req_par),
    .i_wr_poison              (wr_req_poison),
    .i_wr_excl                (wr_req_excl),
    .o_excl_resp_valid        (excl_resp_valid),
    .o_excl_resp_ok           (excl_resp_ok),
    .o_excl_pass              (excl_pass),
    .o_excl_fail              (excl_fail),
    .i_mw_valid               (mw_valid),
    .o_mw_ready               (mw_ready),
    .i_mw_addr                (mw_addr),
    .i_mw_addr_par            (mw_addr_par),
    .i_mw_data                (mw_data),
    .i_mw_par                 (mw_par),
    .i_mw_poison              (mw_poison),
    .i_mw_weak                (mw_weak),
    // After a fatal fault no port request is granted (fail-safe, doc/units/safety.rst).
    .i_port_hold              (port_hold | {NCH{fs_stop}}),
    .o_mw_drop                (mw_drop),
    .o_wr_done                (wr_done),
    .o_wr_snoop_valid         (wr_snoop_valid),
    .o_wr_snoop_addr          (wr_snoop_addr),
    .i_rq_valid               (rq_valid),
    .i_rq_addr                (rq_addr),
    .i_rq_alloc_ok            (rq_alloc_ok & ~admit_hold),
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
    .i_wq_alloc_ok            (wq_alloc_ok & ~admit_hold),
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

  // ---------------------------------------------------------------------------------------------
  // Channels: the back end of each channel (ard_channel)
  // ---------------------------------------------------------------------------------------------
  // Channel state and reports toward the shared units
  csr_event_t [NCH-1:0]                  ch_event;
  fault_src_t [NCH-1:0]                  ch_fault_src;
  logic [NCH-1:0]                        ch_irq_alert;
  logic [NCH-1:0]                        ch_irq_cim;
  logic [NCH-1:0]                        ch_irq_scrub_done;
  logic [NCH-1:0]                        ch_irq_ecc_init_done;
  logic [NCH-1:0]                        ch_queued;
  logic [NCH-1:0]                        ch_quiesce_ack;
  dec_report_t [NCH-1:0]                 dec_report;    // one report per decoded line
  dev_mark_t [NCH-1:0]                   dev_mark;      // devices marked failed, per channel
  // verilator lint_off UNUSEDSIGNAL
  // (the supervisor watches the row commands' fields that name a command and its rank)
  row_cmd_t [NCH-1:0]                    row_cmd;       // the scheduler's commands
  col_cmd_t [NCH-1:0]                    col_cmd;
  // verilator lint_on UNUSEDSIGNAL
  // The DFI sequencer: its requester in the row slot and its MPR read in the column slot
  logic                                  seq_init_done;
  logic [NCH-1:0]                        seq_mnt_valid;     // one maintenance port per channel
  row_cmd_t [NCH-1:0]                    seq_mnt_cmd;
  logic [NCH-1:0]                        seq_mnt_urgent;
  logic [NCH-1:0]                        seq_mnt_ack;
  logic [NCH-1:0]                        seq_refresh_hold;
  logic [NCH-1:0][NR-1:0]                ch_rank_pd_sr;     // ranks in power-down or self-refresh
  logic                                  seq_reset_n;
  logic [NR-1:0]                         seq_cke;
  col_cmd_t                              seq_mpr_rd_cmd;
  logic                                  seq_mpr_rd_valid;
  // verilator lint_off UNUSEDSIGNAL
  // (the MPR read is DDR4's and runs on channel 0 only)
  logic [NCH-1:0]                        seq_mpr_rd_ack;
  // verilator lint_on UNUSEDSIGNAL
  logic                                  seq_mpr_rd_window;
  logic [NCH-1:0]                        halt_seq;          // the sequencer holds issue
  logic                                  halt_fault;
  logic [NCH-1:0]                        port_wr_grant;  // a port write granted to channel c
  // DFI outputs of each channel
  // A DDR5 channel drives its DDR4 address bus inactive; the top level sends its CA word.
  // verilator lint_off UNUSEDSIGNAL
  logic [NCH-1:0][DFI_PHASES-1:0][DFI_ADDR_W-1:0] ch_dfi_address;
  // verilator lint_on UNUSEDSIGNAL
  logic [NCH-1:0][DFI_PHASES-1:0][BA_W-1:0]       ch_dfi_bank;
  logic [NCH-1:0][DFI_PHASES-1:0][BG_W-1:0]       ch_dfi_bg;
  logic [NCH-1:0][DFI_PHASES-1:0]                 ch_dfi_act_n;
  logic [NCH-1:0][DFI_PHASES-1:0]                 ch_dfi_ras_n;
  logic [NCH-1:0][DFI_PHASES-1:0]                 ch_dfi_cas_n;
  logic [NCH-1:0][DFI_PHASES-1:0]                 ch_dfi_we_n;
  logic [NCH-1:0][DFI_PHASES-1:0][NR-1:0]         ch_dfi_cs_n;
  logic [NCH-1:0][DFI_PHASES-1:0][NR-1:0]         ch_dfi_cke;
  logic [NCH-1:0][DFI_PHASES-1:0][NR-1:0]         ch_dfi_odt;
  logic [NCH-1:0][DFI_PHASES-1:0]                 ch_dfi_reset_n;
  logic [NCH-1:0][DFI_PHASES-1:0]                 ch_dfi_parity_in;
  logic [NCH-1:0][CFG.DFI_DATA_W-1:0]             ch_dfi_wrdata;
  logic [NCH-1:0][DFI_PHASES-1:0]                 ch_dfi_wrdata_en;
  logic [NCH-1:0][DFI_PHASES-1:0][NR-1:0]         ch_dfi_wrdata_cs_n;
  logic [NCH-1:0][DFI_PHASES-1:0]                 ch_dfi_rddata_en;
  logic [NCH-1:0][DFI_PHASES-1:0][NR-1:0]         ch_dfi_rddata_cs_n;
  logic [NCH-1:0]                                 ch_dfi_lp_ctrl_req;
  logic [NCH-1:0]                                 ch_dfi_lp_data_req;
  logic [NCH-1:0][3:0]                            ch_dfi_lp_wakeup;
  logic [NCH-1:0]                                 ch_dfi_dram_clk_disable;
  // The DDR5 CA word of each channel (zero at DDR4, where the command word is the address).
  // verilator lint_off UNUSEDSIGNAL
  // (at DDR4 the CA word is not sent)
  logic [NCH-1:0][DFI_PHASES-1:0][D5_CA_W-1:0]    ch_dfi_ca;
  // verilator lint_on UNUSEDSIGNAL

  // The scrub unit of channel c counts the writes granted to its channel's queues: a port
  // write goes to the channel of its line's channel-select bit (one channel at DDR4).
  always_comb begin : c_port_wr_grant
    for (int c = 0; c < NCH; c++) begin
      port_wr_grant[c] = 1'b0;
      for (int p = 0; p < P; p++) begin
        port_wr_grant[c] |= wr_req_valid[p] && wr_req_ready[p]
                         && ((NCH == 1) || (wr_req_addr[p][CH_SEL_BIT] == c[0]));
      end
    end
  end

  // The settings, the unit register bus, the supervisor's hooks, the DFI sequencer's levels and
  // the DFI inputs reach every channel; the shared units take channel 0's interfaces (the DDR4
  // configurations have one channel, the elaboration check below).
  for (genvar c = 0; c < NCH; c++) begin : g_ch
    ard_channel #(
      .CFG    (CFG),
      .CH_IDX (c)
    ) u_channel (
      .i_clk                    (i_clk),
      .i_rst_n                  (be_rst_n),
      .i_cfg                    (cfg),
      .i_reg_wr_valid           (reg_wr_ch_valid[c]),
      .i_reg_wr_addr            (reg_wr_addr),
      .i_reg_wr_data            (reg_wr_data),
      .i_reg_wr_strb            (reg_wr_strb),
      .i_ureg_addr              (ureg_addr),
      .o_reg_rdata              (ch_reg_rdata[c]),
      .o_event                  (ch_event[c]),
      .o_irq_alert              (ch_irq_alert[c]),
      .o_irq_cim                (ch_irq_cim[c]),
      .o_irq_scrub_done         (ch_irq_scrub_done[c]),
      .o_irq_ecc_init_done      (ch_irq_ecc_init_done[c]),
      .o_rq_valid               (rq_valid[c]),
      .o_rq_addr                (rq_addr[c]),
      .o_rq_alloc_ok            (rq_alloc_ok[c]),
      .o_rq_alloc_idx           (rq_alloc_idx[c]),
      .o_admit_hold             (admit_hold[c]),
      .i_rq_ins_valid           (rq_ins_valid[c]),
      .i_rq_ins_addr            (rq_ins_addr[c]),
      .i_rq_ins_addr_par        (rq_ins_addr_par[c]),
      .i_rq_ins_port            (rq_ins_port[c]),
      .i_rq_ins_slot            (rq_ins_slot[c]),
      .i_rq_ins_qos             (rq_ins_qos[c]),
      .o_rq_retire_valid        (rq_retire_valid[c]),
      .o_rq_retire_idx          (rq_retire_idx[c]),
      .o_wq_valid               (wq_valid[c]),
      .o_wq_addr                (wq_addr[c]),
      .o_wq_issued              (wq_issued[c]),
      .o_wq_youngest            (wq_youngest[c]),
      .o_wq_whole               (wq_whole[c]),
      .o_wq_alloc_ok            (wq_alloc_ok[c]),
      .o_wq_alloc_idx           (wq_alloc_idx[c]),
      .i_wq_ins_valid           (wq_ins_valid[c]),
      .i_wq_ins_addr            (wq_ins_addr[c]),
      .i_wq_ins_addr_par        (wq_ins_addr_par[c]),
      .i_wq_ins_port            (wq_ins_port[c]),
      .i_wq_ins_qos             (wq_ins_qos[c]),
      .i_wq_ins_whole           (wq_ins_whole[c]),
      .i_wq_ins_rd_wait         (wq_ins_rd_wait[c]),
      .i_wq_ins_wr_wait         (wq_ins_wr_wait[c]),
      .i_wq_ins_supersede_valid (wq_ins_supersede_valid[c]),
      .i_wq_ins_supersede_idx   (wq_ins_supersede_idx[c]),
      .i_wq_merge_valid         (wq_merge_valid[c]),
      .i_wq_merge_idx           (wq_merge_idx[c]),
      .i_wq_hold                (wq_hold[c]),
      .i_wq_fwd_pending         (wq_fwd_pending[c]),
      .o_wq_retire_valid        (wq_retire_valid[c]),
      .o_wq_retire_idx          (wq_retire_idx[c]),
      .i_wb_op_valid            (wb_op_valid[c]),
      .i_wb_op_idx              (wb_op_idx[c]),
      .i_wb_op_merge            (wb_op_merge[c]),
      .i_wb_op_data             (wb_op_data[c]),
      .i_wb_op_mask             (wb_op_mask[c]),
      .i_wb_op_par              (wb_op_par[c]),
      .i_wb_op_addr_par         (wb_op_addr_par[c]),
      .i_wb_op_poison           (wb_op_poison[c]),
      .o_wb_op_done             (wb_op_done[c]),
      .i_fwd_valid              (fwd_valid[c]),
      .i_fwd_idx                (fwd_idx[c]),
      .i_fwd_port               (fwd_port[c]),
      .i_fwd_slot               (fwd_slot[c]),
      .o_fwd_done               (fwd_done[c]),
      .o_mw_valid               (mw_valid[c]),
      .i_mw_ready               (mw_ready[c]),
      .o_mw_addr                (mw_addr[c]),
      .o_mw_addr_par            (mw_addr_par[c]),
      .o_mw_data                (mw_data[c]),
      .o_mw_par                 (mw_par[c]),
      .o_mw_poison              (mw_poison[c]),
      .o_mw_weak                (mw_weak[c]),
      .o_port_hold              (port_hold[c]),
      .i_mw_drop                (mw_drop[c]),
      .i_wr_done                (wr_done[c]),
      .i_port_wr_grant          (port_wr_grant[c]),
      .i_wr_snoop_valid         (wr_snoop_valid[c]),
      .i_wr_snoop_addr          (wr_snoop_addr[c]),
      .o_rob_wr_valid           (rob_wr_valid[c]),
      .o_rob_wr_slot            (rob_wr_slot[c]),
      .o_rob_wr_data            (rob_wr_data[c]),
      .o_rob_wr_err             (rob_wr_err[c]),
      .i_port_busy              (port_busy),
      .i_port_quiet             (port_quiet),
      .o_port_gate              (ch_port_gate[c]),
      .o_dec_report             (dec_report[c]),
      .i_dev_mark               (dev_mark[c]),
      .o_fault_src              (ch_fault_src[c]),
      .i_halt_fault             (halt_fault),
      .i_fs_stop                (fs_stop),
      .i_fault_fatal            (o_fault_fatal),
      .o_row_cmd                (row_cmd[c]),
      .o_col_cmd                (col_cmd[c]),
      .o_queued                 (ch_queued[c]),
      .i_seq_halt               (halt_seq[c]),
      .i_seq_refresh_hold       (seq_refresh_hold[c]),
      .i_seq_init_done          (seq_init_done),
      .i_seq_reset_n            (seq_reset_n),
      .i_seq_cke                (seq_cke),
      .i_seq_mnt_valid          (seq_mnt_valid[c]),
      .i_seq_mnt_cmd            (seq_mnt_cmd[c]),
      .i_seq_mnt_urgent         (seq_mnt_urgent[c]),
      .o_seq_mnt_ack            (seq_mnt_ack[c]),
      .i_seq_mpr_rd_valid       (seq_mpr_rd_valid && (c == 0)),
      .i_seq_mpr_rd_cmd         (seq_mpr_rd_cmd),
      .o_seq_mpr_rd_ack         (seq_mpr_rd_ack[c]),
      .i_seq_mpr_rd_window      (seq_mpr_rd_window && (c == 0)),
      .o_rank_pd_sr             (ch_rank_pd_sr[c]),
      .o_dfi_address            (ch_dfi_address[c]),
      .o_dfi_ca                 (ch_dfi_ca[c]),
      .o_dfi_bank               (ch_dfi_bank[c]),
      .o_dfi_bg                 (ch_dfi_bg[c]),
      .o_dfi_act_n              (ch_dfi_act_n[c]),
      .o_dfi_ras_n              (ch_dfi_ras_n[c]),
      .o_dfi_cas_n              (ch_dfi_cas_n[c]),
      .o_dfi_we_n               (ch_dfi_we_n[c]),
      .o_dfi_cs_n               (ch_dfi_cs_n[c]),
      .o_dfi_cke                (ch_dfi_cke[c]),
      .o_dfi_odt                (ch_dfi_odt[c]),
      .o_dfi_reset_n            (ch_dfi_reset_n[c]),
      .o_dfi_parity_in          (ch_dfi_parity_in[c]),
      .i_dfi_alert_n            (i_dfi_alert_n[c]),
      .o_dfi_wrdata             (ch_dfi_wrdata[c]),
      .o_dfi_wrdata_en          (ch_dfi_wrdata_en[c]),
      .o_dfi_wrdata_cs_n        (ch_dfi_wrdata_cs_n[c]),
      .o_dfi_rddata_en          (ch_dfi_rddata_en[c]),
      .o_dfi_rddata_cs_n        (ch_dfi_rddata_cs_n[c]),
      .i_dfi_rddata             (i_dfi_rddata[c]),
      .i_dfi_rddata_valid       (i_dfi_rddata_valid[c]),
      .o_dfi_lp_ctrl_req        (ch_dfi_lp_ctrl_req[c]),
      .o_dfi_lp_data_req        (ch_dfi_lp_data_req[c]),
      .o_dfi_lp_wakeup          (ch_dfi_lp_wakeup[c]),
      .i_dfi_lp_ack             (i_dfi_lp_ack[c]),
      .o_dfi_dram_clk_disable   (ch_dfi_dram_clk_disable[c]),
      .i_quiesce_req            (i_quiesce_req),
      .o_quiesce_ack            (ch_quiesce_ack[c])
    );
  end

  // DFI of each channel. The command word is the channel's DDR4 address bus, or its DDR5 CA.
  for (genvar c = 0; c < NCH; c++) begin : g_ch_dfi
    if (CFG.PROTO == PROTO_DDR5) begin : g_ca
      assign o_dfi_address[c] = ch_dfi_ca[c];
    end else begin : g_addr
      assign o_dfi_address[c] = ch_dfi_address[c];
    end
  end
  assign o_dfi_bank             = ch_dfi_bank;
  assign o_dfi_bg               = ch_dfi_bg;
  assign o_dfi_act_n            = ch_dfi_act_n;
  assign o_dfi_ras_n            = ch_dfi_ras_n;
  assign o_dfi_cas_n            = ch_dfi_cas_n;
  assign o_dfi_we_n             = ch_dfi_we_n;
  assign o_dfi_cs_n             = ch_dfi_cs_n;
  assign o_dfi_cke              = ch_dfi_cke;
  assign o_dfi_odt              = ch_dfi_odt;
  assign o_dfi_parity_in        = ch_dfi_parity_in;
  assign o_dfi_wrdata           = ch_dfi_wrdata;
  assign o_dfi_wrdata_en        = ch_dfi_wrdata_en;
  assign o_dfi_wrdata_cs_n      = ch_dfi_wrdata_cs_n;
  assign o_dfi_rddata_en        = ch_dfi_rddata_en;
  assign o_dfi_rddata_cs_n      = ch_dfi_rddata_cs_n;
  assign o_dfi_lp_ctrl_req      = ch_dfi_lp_ctrl_req;
  assign o_dfi_lp_data_req      = ch_dfi_lp_data_req;
  assign o_dfi_lp_wakeup        = ch_dfi_lp_wakeup;
  assign o_dfi_dram_clk_disable = ch_dfi_dram_clk_disable;
  // One RESET_n for the DRAM (the RDIMM at DDR5): every channel drives the DFI sequencer's
  // level, so channel 0's is the block's (assertion below).
  assign o_dfi_reset_n          = ch_dfi_reset_n[0];

  // Quiesce: the ports stop while any channel drains; acknowledged when every channel has.
  assign refresh_port_gate = |ch_port_gate;
  assign o_quiesce_ack     = &ch_quiesce_ack;

  // ---------------------------------------------------------------------------------------------
  // Error log, device CE counters and device marks (the reports of every channel)
  // ---------------------------------------------------------------------------------------------
  logic [NCH-1:0]                elog_wbuf_ce;
  logic [NCH-1:0]                elog_wbuf_ue;
  logic [NCH-1:0]                elog_enc_par;
  logic [NCH-1:0]                elog_rd_valid;
  logic [NCH-1:0]                elog_ca_alert;
  logic [NCH-1:0]                elog_crc_alert;
  logic [NCH-1:0]                elog_cim_viol;
  logic                          errlog_fault_dev_mark;
  reg_data_t                     errlog_reg_rdata;
  logic                          errlog_irq_elog;
  logic                          errlog_irq_dev_mark;
  logic                          errlog_fault_degraded;
  logic                          errlog_irq_mark_refused;
  logic                          errlog_irq_degraded;
  always_comb begin
    for (int c = 0; c < NCH; c++) begin
      elog_wbuf_ce[c]   = ch_fault_src[c].wbuf_ce;
      elog_wbuf_ue[c]   = ch_fault_src[c].wbuf_ue;
      elog_enc_par[c]   = ch_fault_src[c].enc_par;
      elog_rd_valid[c]  = ch_fault_src[c].rd_valid;
      elog_ca_alert[c]  = ch_fault_src[c].ca_alert;
      elog_crc_alert[c] = ch_fault_src[c].crc_alert;
      elog_cim_viol[c]  = ch_fault_src[c].cim_viol;
    end
  end

  ard_errlog #(
    .CFG(CFG)
  ) u_errlog (
    .i_clk            (i_clk),
    .i_rst_n          (rst_n),
    .i_ce_threshold   (cfg.ecc.ce_threshold),
    .i_reg_wr_valid   (reg_wr_valid),
    .i_reg_wr_addr    (reg_wr_addr),
    .i_reg_wr_data    (reg_wr_data),
    .i_reg_wr_strb    (reg_wr_strb),
    .i_ureg_addr      (ureg_addr),
    .i_ureg_ch        (ureg_ch),
    .o_reg_rdata      (errlog_reg_rdata),
    .i_dec_report     (dec_report),
    .i_wbuf_ce        (elog_wbuf_ce),
    .i_wbuf_ue        (elog_wbuf_ue),
    .i_enc_par_err    (elog_enc_par),
    .i_port_par_err   (port_par_err),
    .i_rd_valid_err   (elog_rd_valid),
    .i_ca_alert       (elog_ca_alert),
    .i_crc_alert      (elog_crc_alert),
    .i_cim_viol       (elog_cim_viol),
    .o_dev_mark       (dev_mark),
    .o_fault_dev_mark (errlog_fault_dev_mark),
    .o_fault_degraded (errlog_fault_degraded),
    .o_irq_elog       (errlog_irq_elog),
    .o_irq_dev_mark   (errlog_irq_dev_mark),
    .o_irq_mark_refused (errlog_irq_mark_refused),
    .o_irq_degraded   (errlog_irq_degraded)
  );

  // ---------------------------------------------------------------------------------------------
  // DFI sequencer and safety supervisor
  // ---------------------------------------------------------------------------------------------
  logic          seq_irq_init_done;
  reg_data_t     seq_reg_rdata;
  reg_data_t     sup_reg_rdata;
  logic          sup_irq_fault;
  logic          sup_irq_failsafe;
  logic          sup_tmo_init;
  logic          sup_tmo_ctrlupd;
  logic          sup_tmo_phyupd;
  logic          sup_wdog_port;
  logic          sup_wdog_refresh;
  logic          sup_wdog_progress;
  fault_src_t    fault_src;
  // DFI update handshakes, the channels' commands and their watch, per channel (the DFI ports
  // of this top level are channel 0's)
  logic [NCH-1:0]       dfi_ctrlupd_req;
  logic [NCH-1:0]       dfi_ctrlupd_ack;
  logic [NCH-1:0]       dfi_phyupd_req;
  logic [NCH-1:0][1:0]  dfi_phyupd_type;
  logic [NCH-1:0]       dfi_phyupd_ack;
  logic [NCH-1:0]       sup_tmo_ctrlupd_ch;
  logic [NCH-1:0]       seq_row_srx;
  logic [NCH-1:0]       seq_col_valid;
  tim_cfg_t             sup_tim;            // tREFI of the protocol for the refresh watchdog

  assign dfi_ctrlupd_ack    = i_dfi_ctrlupd_ack;
  assign dfi_phyupd_req     = i_dfi_phyupd_req;
  assign dfi_phyupd_type    = i_dfi_phyupd_type;
  assign o_dfi_ctrlupd_req  = dfi_ctrlupd_req;
  assign o_dfi_phyupd_ack   = dfi_phyupd_ack;
  // The supervisor's acknowledge timeout withdraws the controller update of every channel.
  assign sup_tmo_ctrlupd_ch = {NCH{sup_tmo_ctrlupd}};

  always_comb begin
    for (int c = 0; c < NCH; c++) begin
      seq_row_srx[c]   = row_cmd[c].valid && (row_cmd[c].cmd == CMD_SRX);
      seq_col_valid[c] = col_cmd[c].valid;
    end
    sup_tim = cfg.tim;
    if (CFG.PROTO == PROTO_DDR5) begin
      sup_tim.refi = cfg.d5_tim.refi;
    end
  end

  ard_dfi_seq #(
    .CFG(CFG)
  ) u_dfi_seq (
    .i_clk               (i_clk),
    .i_rst_n             (be_rst_n),
    .i_dfi               (cfg.dfi),
    .i_tim               (cfg.tim),
    .i_reg_wr_valid      (reg_wr_valid),
    .i_reg_wr_addr       (reg_wr_addr),
    .i_reg_wr_data       (reg_wr_data),
    .i_reg_wr_strb       (reg_wr_strb),
    .i_ureg_addr         (ureg_addr),
    .o_reg_rdata         (seq_reg_rdata),
    .o_dfi_init_start    (o_dfi_init_start),
    .i_dfi_init_complete (i_dfi_init_complete),
    .i_dfi_phyupd_req    (dfi_phyupd_req),
    .i_dfi_phyupd_type   (dfi_phyupd_type),
    .o_dfi_phyupd_ack    (dfi_phyupd_ack),
    .o_dfi_ctrlupd_req   (dfi_ctrlupd_req),
    .i_dfi_ctrlupd_ack   (dfi_ctrlupd_ack),
    .i_ctrlupd_tmo       (sup_tmo_ctrlupd_ch),
    .o_mnt_valid         (seq_mnt_valid),
    .o_mnt_cmd           (seq_mnt_cmd),
    .o_mnt_urgent        (seq_mnt_urgent),
    .i_mnt_ack           (seq_mnt_ack),
    .i_row_srx           (seq_row_srx),
    .i_row_ref           (row_cmd[0].valid && (row_cmd[0].cmd == CMD_REF)),
    .i_row_rank          (row_cmd[0].rank),
    .i_col_valid         (seq_col_valid),
    .i_rank_pd_sr        (ch_rank_pd_sr),
    .o_mpr_rd_valid      (seq_mpr_rd_valid),
    .o_mpr_rd_cmd        (seq_mpr_rd_cmd),
    .i_mpr_rd_ack        (seq_mpr_rd_ack[0]),
    .i_dfi_rddata        (i_dfi_rddata[0]),
    .i_dfi_rddata_valid  (i_dfi_rddata_valid[0]),
    .o_refresh_hold      (seq_refresh_hold),
    .o_mpr_rd_window     (seq_mpr_rd_window),
    .o_reset_n           (seq_reset_n),
    .o_cke               (seq_cke),
    .o_halt              (halt_seq),
    .o_init_done         (seq_init_done),
    .o_irq_init_done     (seq_irq_init_done)
  );

  // Fault sources of every unit: those of the channels' units, and the shared units'.
  always_comb begin
    fault_src = '0;
    for (int c = 0; c < NCH; c++) begin
      fault_src = fault_src | ch_fault_src[c];
    end
    fault_src.port_par      = |port_par_err;
    fault_src.dev_mark      = errlog_fault_dev_mark;
    fault_src.tmo_init      = sup_tmo_init;
    fault_src.tmo_ctrlupd   = sup_tmo_ctrlupd;
    fault_src.tmo_phyupd    = sup_tmo_phyupd;
    fault_src.wdog_port     = sup_wdog_port;
    fault_src.wdog_refresh  = sup_wdog_refresh;
    fault_src.wdog_progress = sup_wdog_progress;
    fault_src.dev_degraded  = errlog_fault_degraded;  // pulse on entry into no margin
    fault_src.sec_deny      = sec_deny;
  end

  ard_safety #(
    .CFG(CFG)
  ) u_safety (
    .i_clk               (i_clk),
    .i_rst_n             (rst_n),
    .i_tim               (sup_tim),
    .i_dfi               (cfg.dfi),
    .i_reg_wr_valid      (reg_wr_valid),
    .i_reg_wr_addr       (reg_wr_addr),
    .i_reg_wr_data       (reg_wr_data),
    .i_reg_wr_strb       (reg_wr_strb),
    .i_ureg_addr         (ureg_addr),
    .o_reg_rdata         (sup_reg_rdata),
    .i_fault_src         (fault_src),
    .i_dfi_init_start    (o_dfi_init_start),
    .i_dfi_init_complete (i_dfi_init_complete),
    .i_dfi_ctrlupd_req   (dfi_ctrlupd_req),
    .i_dfi_ctrlupd_ack   (dfi_ctrlupd_ack),
    .i_dfi_phyupd_req    (dfi_phyupd_req),
    .i_dfi_phyupd_type   (dfi_phyupd_type),
    .i_dfi_phyupd_ack    (dfi_phyupd_ack),
    .i_row_cmd           (row_cmd),
    .i_col_valid         (seq_col_valid),
    .i_queued            ((|ch_queued) || (|port_busy)),
    .i_ch_queued         (ch_queued),
    .i_seq_hold          (halt_seq),
    .i_init_done         (seq_init_done),
    .o_port_tick         (wdog_tick),
    .i_port_fire         (wdog_fire),
    .i_port_fire_wr      (wdog_fire_wr),
    .i_port_fire_id      (wdog_fire_id),
    .o_tmo_init          (sup_tmo_init),
    .o_tmo_ctrlupd       (sup_tmo_ctrlupd),
    .o_tmo_phyupd        (sup_tmo_phyupd),
    .o_wdog_port         (sup_wdog_port),
    .o_wdog_refresh      (sup_wdog_refresh),
    .o_wdog_progress     (sup_wdog_progress),
    .o_fault_ce          (o_fault_ce),
    .o_fault_ue          (o_fault_ue),
    .o_fault_fatal       (o_fault_fatal),
    .o_irq_fault         (sup_irq_fault),
    .o_halt              (halt_fault),
    .i_ports_idle        (!(|port_busy)),
    .i_fs_answered       ({port_fs_wr, port_fs_rd}),
    .o_fs_stop           (fs_stop),
    .o_fs_active         (fs_active),
    .o_fs_soft_rst       (fs_soft_rst),
    .o_irq_failsafe      (sup_irq_failsafe)
  );

  assign safety_reg_rdata = seq_reg_rdata | sup_reg_rdata;

  // ---------------------------------------------------------------------------------------------
  // Events to the register file: each channel's, with the arbiter's and ports' in channel 0's
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < NCH; c++) begin
      event_s[c]              = ch_event[c];
      event_s[c].fwd          = 1'b0;
      event_s[c].port_par_err = 1'b0;
    end
    event_s[0].fwd          = fwd_event;
    event_s[0].port_par_err = |port_par_err;
  end

  // ---------------------------------------------------------------------------------------------
  // Unit-owned registers: each unit returns zero outside its own addresses; of the channels'
  // units, those of the channel in CTRL.UNIT_CH
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    ureg_rdata = errlog_reg_rdata | safety_reg_rdata | port_reg_rdata;
    for (int c = 0; c < NCH; c++) begin
      if (int'(ureg_ch) == c) begin
        ureg_rdata = ureg_rdata | ch_reg_rdata[c];
      end
    end
  end

  // Unit interrupt pulses.
  always_comb begin
    unit_irq                                  = '0;
    unit_irq[IRQ_FAULT - NUM_EVENT_IRQ]       = sup_irq_fault;
    unit_irq[IRQ_ELOG - NUM_EVENT_IRQ]        = errlog_irq_elog;
    unit_irq[IRQ_DEV_MARK - NUM_EVENT_IRQ]    = errlog_irq_dev_mark;
    unit_irq[IRQ_SCRUB_DONE - NUM_EVENT_IRQ]  = |ch_irq_scrub_done;
    unit_irq[IRQ_ECC_INIT_DONE - NUM_EVENT_IRQ] = |ch_irq_ecc_init_done;
    unit_irq[IRQ_INIT_DONE - NUM_EVENT_IRQ]   = seq_irq_init_done;
    unit_irq[IRQ_ALERT - NUM_EVENT_IRQ]       = |ch_irq_alert;
    unit_irq[IRQ_CIM - NUM_EVENT_IRQ]         = |ch_irq_cim;
    unit_irq[IRQ_FAILSAFE - NUM_EVENT_IRQ]    = sup_irq_failsafe;
    unit_irq[IRQ_MARK_REFUSED - NUM_EVENT_IRQ] = errlog_irq_mark_refused;
    unit_irq[IRQ_DEGRADED - NUM_EVENT_IRQ]    = errlog_irq_degraded;
    unit_irq[IRQ_SEC_DENY - NUM_EVENT_IRQ]    = sec_deny;
  end

  // ---------------------------------------------------------------------------------------------
  // Elaboration checks
  // ---------------------------------------------------------------------------------------------
  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_ddrc: unsupported configuration");
  end
  // One channel at DDR4; two subchannels at DDR5, where the arbiter routes each line by its
  // channel-select bit (doc/units/channel.rst).
  if (((CFG.PROTO == PROTO_DDR4) && (NCH != 1)) || ((CFG.PROTO == PROTO_DDR5) && (NCH != 2)))
  begin : g_ch_check
    $error("ard_ddrc: one channel at DDR4, two at DDR5");
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Every channel drives the DFI sequencer's RESET_n level, so one channel's stands for all.
  for (genvar c = 1; c < NCH; c++) begin : g_reset_n_chk
    assert property (@(posedge i_clk) disable iff (!rst_n) ch_dfi_reset_n[c] == ch_dfi_reset_n[0]);
  end
`endif

endmodule
