// ard_regs: APB4 register slave and register file.
// Function: APB4 slave in the APB domain (ard_apb_slave); each access crosses into the
// controller domain through a request/acknowledge bundle crossing and its response crosses
// back through a second one, with PREADY low meanwhile. The register file (ard_regfile) applies
// the access rules of doc/registers.rst (PSLVERR and no effect on an unmapped or unaligned
// address, on a write to a read-only register and on a write with PPROT[0] = 0; reads at any
// PPROT; PSTRB selects the bytes written) and drives the configuration struct, the register
// write stream for the command monitor's timing copy, interrupt status/enable and o_irq; the
// performance counters (ard_perf_counters) count the events of every channel (they add). With
// more than one channel, CTRL.UNIT_CH selects the channel of the unit registers of the command
// monitor, refresh manager, scrub unit and error-log device counters (o_ureg_ch, and the
// per-channel write pulse o_reg_wr_ch_valid).
// Latency: an APB read or write completes in about 5 APB plus 6 controller cycles (request
// crossing 1 APB + 3 controller cycles, register file 2, response crossing 1 controller + 3
// APB cycles, PREADY 1 APB cycle).
// Handshakes: APB4; o_reg_wr_valid is a single-cycle pulse per accepted register write, and
// o_reg_wr_ch_valid[c] the same pulse for the channels that the write reaches.
module ard_regs
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_regs_map_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  // APB clock domain
  input  logic                    i_pclk,
  input  logic                    i_prst_n,        // synchronized to i_pclk
  input  logic [  APB_ADDR_W-1:0] i_paddr,
  input  logic                    i_psel,
  input  logic                    i_penable,
  input  logic                    i_pwrite,
  input  logic [  APB_DATA_W-1:0] i_pwdata,
  input  logic [APB_DATA_W/8-1:0] i_pstrb,
  input  logic [             2:0] i_pprot,
  output logic [  APB_DATA_W-1:0] o_prdata,
  output logic                    o_pready,
  output logic                    o_pslverr,
  // Controller clock domain
  input  logic                    i_clk,
  input  logic                    i_rst_n,         // synchronized to i_clk
  output csr_cfg_t                o_cfg,
  // Register write stream (for the command monitor's parity-protected timing copy)
  output logic                    o_reg_wr_valid,
  output logic [  APB_ADDR_W-1:0] o_reg_wr_addr,
  output logic [  APB_DATA_W-1:0] o_reg_wr_data,
  output logic [APB_DATA_W/8-1:0] o_reg_wr_strb,
  // Unit-owned registers: address of the access in progress and the units' read data
  output logic [  APB_ADDR_W-1:0] o_ureg_addr,
  input  logic [  APB_DATA_W-1:0] i_ureg_rdata,
  // Channel of the unit registers (CTRL.UNIT_CH) and the write pulse of each channel
  output logic [   UNIT_CH_W-1:0] o_ureg_ch,
  output logic [  CFG.NUM_CH-1:0] o_reg_wr_ch_valid,
  // Events (one struct per channel) and interrupt
  input  csr_event_t [CFG.NUM_CH-1:0] i_event,
  input  logic [NUM_UNIT_IRQ-1:0] i_unit_irq,
  output logic                    o_irq
);

  // Request bundle: address, write, data, strobes, privilege.
  typedef struct packed {
    reg_addr_t addr;
    logic      write;
    reg_data_t wdata;
    reg_strb_t strb;
    logic      priv;
  } req_bundle_t;

  // Response bundle: read data and error.
  typedef struct packed {
    reg_data_t rdata;
    logic      slverr;
  } rsp_bundle_t;

  // -----------------------------------------------------------------------------------------
  // APB domain
  // -----------------------------------------------------------------------------------------
  logic        apb_req_valid;
  logic        apb_req_ready;
  req_bundle_t apb_req;
  logic        apb_rsp_valid;
  rsp_bundle_t apb_rsp;

  ard_apb_slave u_apb_slave (
    .i_pclk      (i_pclk),
    .i_prst_n    (i_prst_n),
    .i_paddr     (i_paddr),
    .i_psel      (i_psel),
    .i_penable   (i_penable),
    .i_pwrite    (i_pwrite),
    .i_pwdata    (i_pwdata),
    .i_pstrb     (i_pstrb),
    .i_pprot     (i_pprot),
    .o_prdata    (o_prdata),
    .o_pready    (o_pready),
    .o_pslverr   (o_pslverr),
    .o_req_valid (apb_req_valid),
    .i_req_ready (apb_req_ready),
    .o_req_addr  (apb_req.addr),
    .o_req_write (apb_req.write),
    .o_req_wdata (apb_req.wdata),
    .o_req_strb  (apb_req.strb),
    .o_req_priv  (apb_req.priv),
    .i_rsp_valid (apb_rsp_valid),
    .i_rsp_rdata (apb_rsp.rdata),
    .i_rsp_slverr(apb_rsp.slverr)
  );

  // -----------------------------------------------------------------------------------------
  // Crossings
  // -----------------------------------------------------------------------------------------
  logic        ctl_req_valid;
  req_bundle_t ctl_req;
  logic        ctl_rsp_valid;
  logic        ctl_rsp_ready;
  rsp_bundle_t ctl_rsp;

  ard_bundle_cdc #(
    .WIDTH($bits(req_bundle_t))
  ) u_req_cdc (
    .i_sclk  (i_pclk),
    .i_srst_n(i_prst_n),
    .i_svalid(apb_req_valid),
    .o_sready(apb_req_ready),
    .i_sdata (apb_req),
    .i_dclk  (i_clk),
    .i_drst_n(i_rst_n),
    .o_dvalid(ctl_req_valid),
    .o_ddata (ctl_req)
  );

  // The response crossing is always free when a response is ready: the APB slave sends the
  // next request only after this response has arrived, and the acknowledge of a response
  // returns before the next request can have crossed and been answered.
  ard_bundle_cdc #(
    .WIDTH($bits(rsp_bundle_t))
  ) u_rsp_cdc (
    .i_sclk  (i_clk),
    .i_srst_n(i_rst_n),
    .i_svalid(ctl_rsp_valid),
    .o_sready(ctl_rsp_ready),
    .i_sdata (ctl_rsp),
    .i_dclk  (i_pclk),
    .i_drst_n(i_prst_n),
    .o_dvalid(apb_rsp_valid),
    .o_ddata (apb_rsp)
  );

  // -----------------------------------------------------------------------------------------
  // Controller domain: register file, counters
  // -----------------------------------------------------------------------------------------
  logic                          perf_freeze;
  logic                          perf_clear;
  logic                          perf_snap;
  logic     [NUM_PERF-1:0][31:0] perf_snapshot;
  logic     [NUM_EVENT_IRQ-1:0]  irq_event;

  ard_regfile #(
    .CFG(CFG)
  ) u_regfile (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_req_valid    (ctl_req_valid),
    .i_req_addr     (ctl_req.addr),
    .i_req_write    (ctl_req.write),
    .i_req_wdata    (ctl_req.wdata),
    .i_req_strb     (ctl_req.strb),
    .i_req_priv     (ctl_req.priv),
    .o_rsp_valid    (ctl_rsp_valid),
    .o_rsp_rdata    (ctl_rsp.rdata),
    .o_rsp_slverr   (ctl_rsp.slverr),
    .o_cfg          (o_cfg),
    .o_reg_wr_valid (o_reg_wr_valid),
    .o_reg_wr_addr  (o_reg_wr_addr),
    .o_reg_wr_data  (o_reg_wr_data),
    .o_reg_wr_strb  (o_reg_wr_strb),
    .o_ureg_addr    (o_ureg_addr),
    .i_ureg_rdata   (i_ureg_rdata),
    .o_ureg_ch      (o_ureg_ch),
    .o_reg_wr_ch_valid (o_reg_wr_ch_valid),
    .o_perf_freeze  (perf_freeze),
    .o_perf_clear   (perf_clear),
    .o_perf_snap    (perf_snap),
    .i_perf_snapshot(perf_snapshot),
    .i_irq_event    (irq_event),
    .i_unit_irq     (i_unit_irq),
    .o_irq          (o_irq)
  );

  ard_perf_counters #(
    .NCH(CFG.NUM_CH)
  ) u_perf_counters (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_event   (i_event),
    .i_freeze  (perf_freeze),
    .i_clear   (perf_clear),
    .i_snap    (perf_snap),
    .o_snapshot(perf_snapshot),
    .o_err_event(irq_event)
  );

  // -----------------------------------------------------------------------------------------
  // Elaboration checks
  // -----------------------------------------------------------------------------------------
  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_regs: unsupported configuration");
  end

`ifndef SYNTHESIS
  a_rsp_cdc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctl_rsp_valid |-> ctl_rsp_ready)
  else $error("ard_regs: response crossing busy, response lost");
`endif

endmodule
