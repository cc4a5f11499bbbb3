// ard_ddrc_server_ddr5: Arbor-DDRC top level for server-ddr5: four 256-bit AXI ports, one DDR5
// RDIMM channel of two 40-bit subchannels (32 data and 8 check pins) of x4 devices, two ranks of
// 32 banks in 8 bank groups, BL16, 32-entry queues per subchannel, 64 reads and 32 writes
// outstanding per port.
// Function: fixes the configuration of ard_ddrc (CFG_SERVER_DDR5_CTRL, one channel module per
// subchannel); AXI, APB, clock, reset, quiesce, interrupt and fault ports are those of
// ard_ddrc_server_rdimm; the DFI has one interface per subchannel (doc/units/ddr5.rst, "Top
// level of server-ddr5").
// Latency and handshakes: those of ard_ddrc (doc/integration.rst).
module ard_ddrc_server_ddr5
  import ard_pkg::*;
  import ard_ddr5_pkg::CFG_SERVER_DDR5_CTRL;
  import ard_ddr5_cmd_pkg::D5_CA_W;
#(
  parameter cfg_t CFG = CFG_SERVER_DDR5_CTRL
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
  // DFI of each subchannel c (index [c], outermost); one RESET_n and one initialization
  // handshake for the RDIMM. Command interface, per phase: the DDR5 CA word, chip selects per
  // rank, CA parity, ALERT_n.
  output logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0][D5_CA_W-1:0]       o_dfi_address,
  output logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0][CFG.NUM_RANKS-1:0] o_dfi_cs_n,
  output logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0]                    o_dfi_parity_in,
  output logic [DFI_PHASES-1:0]                                    o_dfi_reset_n,
  input  logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0]                    i_dfi_alert_n,
  // Write data: 8 beats x 40 pins per controller cycle
  output logic [CFG.NUM_CH-1:0][CFG.DFI_DATA_W-1:0]                o_dfi_wrdata,
  output logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0]                    o_dfi_wrdata_en,
  output logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0][CFG.NUM_RANKS-1:0] o_dfi_wrdata_cs_n,
  // Read data: 8 beats x 40 pins per controller cycle
  output logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0]                    o_dfi_rddata_en,
  output logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0][CFG.NUM_RANKS-1:0] o_dfi_rddata_cs_n,
  input  logic [CFG.NUM_CH-1:0][CFG.DFI_DATA_W-1:0]                i_dfi_rddata,
  input  logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0]                    i_dfi_rddata_valid,
  // Initialization (one); controller and PHY update, low-power handshakes per subchannel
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

  // DDR4 pins of ard_ddrc's DFI (bank, bank group, ACT_n, RAS_n, CAS_n, WE_n, CKE, ODT): a DDR5
  // channel drives them inactive, and the RDIMM has no such pins.
  // verilator lint_off UNUSEDSIGNAL
  logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0][BA_W-1:0]          ddr4_bank;
  logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0][BG_W-1:0]          ddr4_bg;
  logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0]                    ddr4_act_n;
  logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0]                    ddr4_ras_n;
  logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0]                    ddr4_cas_n;
  logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0]                    ddr4_we_n;
  logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0][CFG.NUM_RANKS-1:0] ddr4_cke;
  logic [CFG.NUM_CH-1:0][DFI_PHASES-1:0][CFG.NUM_RANKS-1:0] ddr4_odt;
  // verilator lint_on UNUSEDSIGNAL

  ard_ddrc #(
    .CFG(CFG)
  ) u_ddrc (
    .i_aclk                 (i_aclk),
    .i_aresetn              (i_aresetn),
    .i_awid                 (i_awid),
    .i_awaddr               (i_awaddr),
    .i_awlen                (i_awlen),
    .i_awsize               (i_awsize),
    .i_awburst              (i_awburst),
    .i_awlock               (i_awlock),
    .i_awcache              (i_awcache),
    .i_awprot               (i_awprot),
    .i_awqos                (i_awqos),
    .i_awaddr_par           (i_awaddr_par),
    .i_awvalid              (i_awvalid),
    .o_awready              (o_awready),
    .i_wdata                (i_wdata),
    .i_wstrb                (i_wstrb),
    .i_wdata_par            (i_wdata_par),
    .i_wlast                (i_wlast),
    .i_wvalid               (i_wvalid),
    .o_wready               (o_wready),
    .o_bid                  (o_bid),
    .o_bresp                (o_bresp),
    .o_bvalid               (o_bvalid),
    .i_bready               (i_bready),
    .i_arid                 (i_arid),
    .i_araddr               (i_araddr),
    .i_arlen                (i_arlen),
    .i_arsize               (i_arsize),
    .i_arburst              (i_arburst),
    .i_arlock               (i_arlock),
    .i_arcache              (i_arcache),
    .i_arprot               (i_arprot),
    .i_arqos                (i_arqos),
    .i_araddr_par           (i_araddr_par),
    .i_arvalid              (i_arvalid),
    .o_arready              (o_arready),
    .o_rid                  (o_rid),
    .o_rdata                (o_rdata),
    .o_rdata_par            (o_rdata_par),
    .o_rresp                (o_rresp),
    .o_rlast                (o_rlast),
    .o_rvalid               (o_rvalid),
    .i_rready               (i_rready),
    .i_pclk                 (i_pclk),
    .i_presetn              (i_presetn),
    .i_paddr                (i_paddr),
    .i_psel                 (i_psel),
    .i_penable              (i_penable),
    .i_pwrite               (i_pwrite),
    .i_pwdata               (i_pwdata),
    .i_pstrb                (i_pstrb),
    .i_pprot                (i_pprot),
    .o_prdata               (o_prdata),
    .o_pready               (o_pready),
    .o_pslverr              (o_pslverr),
    .i_clk                  (i_clk),
    .i_rst_n                (i_rst_n),
    .o_dfi_address          (o_dfi_address),
    .o_dfi_bank             (ddr4_bank),
    .o_dfi_bg               (ddr4_bg),
    .o_dfi_act_n            (ddr4_act_n),
    .o_dfi_ras_n            (ddr4_ras_n),
    .o_dfi_cas_n            (ddr4_cas_n),
    .o_dfi_we_n             (ddr4_we_n),
    .o_dfi_cs_n             (o_dfi_cs_n),
    .o_dfi_cke              (ddr4_cke),
    .o_dfi_odt              (ddr4_odt),
    .o_dfi_reset_n          (o_dfi_reset_n),
    .o_dfi_parity_in        (o_dfi_parity_in),
    .i_dfi_alert_n          (i_dfi_alert_n),
    .o_dfi_wrdata           (o_dfi_wrdata),
    .o_dfi_wrdata_en        (o_dfi_wrdata_en),
    .o_dfi_wrdata_cs_n      (o_dfi_wrdata_cs_n),
    .o_dfi_rddata_en        (o_dfi_rddata_en),
    .o_dfi_rddata_cs_n      (o_dfi_rddata_cs_n),
    .i_dfi_rddata           (i_dfi_rddata),
    .i_dfi_rddata_valid     (i_dfi_rddata_valid),
    .o_dfi_init_start       (o_dfi_init_start),
    .i_dfi_init_complete    (i_dfi_init_complete),
    .o_dfi_ctrlupd_req      (o_dfi_ctrlupd_req),
    .i_dfi_ctrlupd_ack      (i_dfi_ctrlupd_ack),
    .i_dfi_phyupd_req       (i_dfi_phyupd_req),
    .i_dfi_phyupd_type      (i_dfi_phyupd_type),
    .o_dfi_phyupd_ack       (o_dfi_phyupd_ack),
    .o_dfi_lp_ctrl_req      (o_dfi_lp_ctrl_req),
    .o_dfi_lp_data_req      (o_dfi_lp_data_req),
    .o_dfi_lp_wakeup        (o_dfi_lp_wakeup),
    .i_dfi_lp_ack           (i_dfi_lp_ack),
    .o_dfi_dram_clk_disable (o_dfi_dram_clk_disable),
    .i_quiesce_req          (i_quiesce_req),
    .o_quiesce_ack          (o_quiesce_ack),
    .o_irq                  (o_irq),
    .o_fault_ce             (o_fault_ce),
    .o_fault_ue             (o_fault_ue),
    .o_fault_fatal          (o_fault_fatal)
  );

  // The wrapper exists for one configuration only.
  if (CFG != CFG_SERVER_DDR5_CTRL) begin : g_cfg_check
    $error("ard_ddrc_server_ddr5: CFG must be CFG_SERVER_DDR5_CTRL");
  end

endmodule
