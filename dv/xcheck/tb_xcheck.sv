// tb_xcheck: start-from-X check of the synthesized automotive-x8 netlist in Icarus Verilog.
// Function: every flop and latch of the gate-level netlist (ASAP7 cell models) starts at X, as
// Icarus leaves it. The bench holds every reset low for RESET_PS with all clocks running, with
// every input at its idle value, releases the resets and then checks at each falling edge of
// i_clk, from SETTLE_PS after the release for +CYCLES=<n> controller cycles (default 2000), that
// every control output is 0 or 1. A PHY stub answers the initialization, the controller update
// and nothing else, so the initialization list runs during the window. Data outputs (DFI
// address, bank, write data, CA parity, AXI IDs, data and responses, APB read data and
// PSLVERR), which are only meaningful with their qualifiers, are counted and printed but not
// checked.
// +XCHECK_NO_RESET keeps every reset high from time 0 (the flops are never reset): the control
// run, which must report X on control outputs; it shows that the check can fail.
// Result: one line 'TEST PASSED' or 'TEST FAILED' (first X time and bit count per output).
`timescale 1ps / 1ps

module tb_xcheck;

  // Configuration automotive-x8 (ard_pkg::CFG_AUTOMOTIVE_X8) and the package widths
  localparam integer NP = 2;  // AXI ports
  localparam integer ID_W = 16;
  localparam integer ADDR_W = 40;
  localparam integer ADDR_PAR_W = ADDR_W / 8;
  localparam integer LEN_W = 8;
  localparam integer SIZE_W = 3;
  localparam integer BURST_W = 2;
  localparam integer CACHE_W = 4;
  localparam integer PROT_W = 3;
  localparam integer QOS_W = 4;
  localparam integer RESP_W = 2;
  localparam integer DATA_W = 128;
  localparam integer STRB_W = DATA_W / 8;
  localparam integer PADDR_W = 12;
  localparam integer PDATA_W = 32;
  localparam integer PH = 4;  // DFI phases
  localparam integer DFI_A_W = 18;
  localparam integer BA_W = 2;
  localparam integer BG_W = 2;
  localparam integer RANKS = 1;
  localparam integer DFI_DATA_W = (32 + 8) * 8;  // 8 beats of 40 pins

  // Clocks (ps) and the reset window
  localparam integer CLK_HALF_PS = 1250;  // 400 MHz
  localparam integer ACLK_HALF_PS = 1000;  // 500 MHz
  localparam integer PCLK_HALF_PS = 5000;  // 100 MHz
  localparam integer RESET_CYCLES = 80;  // 200 ns: 20 APB cycles
  // After the release: the reset synchronizers (two flops) of the slowest domain, with margin
  localparam integer SETTLE_CYCLES = 20;  // 50 ns
  localparam integer NUM_CTRL = 31;  // control outputs checked
  localparam integer NUM_DATA = 1;  // the data outputs, counted together
  localparam integer XBITS_W = 1024;

  // -------------------------------------------------------------------------------------------
  // Clocks and resets
  // -------------------------------------------------------------------------------------------
  // clk, the reset sequence and the check loop: tb_xcheck_loop.svh
  `include "tb_xcheck_loop.svh"

  reg  [NP-1:0] aclk;
  reg           pclk;
  reg           rst_n;
  reg  [NP-1:0] aresetn;
  reg           presetn;

  initial begin
    pclk = 1'b0;
    aclk = {NP{1'b0}};
  end
  always #(PCLK_HALF_PS) pclk = ~pclk;
  // The port clocks run at the same rate with a phase offset between them
  always #(ACLK_HALF_PS) aclk[0] = ~aclk[0];
  initial begin
    #(ACLK_HALF_PS / 3);
    forever #(ACLK_HALF_PS) aclk[1] = ~aclk[1];
  end

  // -------------------------------------------------------------------------------------------
  // Inputs at their idle values
  // -------------------------------------------------------------------------------------------
  wire [     NP*ID_W-1:0] awid = {NP * ID_W{1'b0}};
  wire [   NP*ADDR_W-1:0] awaddr = {NP * ADDR_W{1'b0}};
  wire [    NP*LEN_W-1:0] awlen = {NP * LEN_W{1'b0}};
  wire [   NP*SIZE_W-1:0] awsize = {NP * SIZE_W{1'b0}};
  wire [  NP*BURST_W-1:0] awburst = {NP * BURST_W{1'b0}};
  wire [          NP-1:0] awlock = {NP{1'b0}};
  wire [  NP*CACHE_W-1:0] awcache = {NP * CACHE_W{1'b0}};
  wire [   NP*PROT_W-1:0] awprot = {NP * PROT_W{1'b0}};
  wire [    NP*QOS_W-1:0] awqos = {NP * QOS_W{1'b0}};
  wire [NP*ADDR_PAR_W-1:0] awaddr_par = {NP * ADDR_PAR_W{1'b0}};
  wire [          NP-1:0] awvalid = {NP{1'b0}};
  wire [   NP*DATA_W-1:0] wdata = {NP * DATA_W{1'b0}};
  wire [   NP*STRB_W-1:0] wstrb = {NP * STRB_W{1'b0}};
  wire [   NP*STRB_W-1:0] wdata_par = {NP * STRB_W{1'b0}};
  wire [          NP-1:0] wlast = {NP{1'b0}};
  wire [          NP-1:0] wvalid = {NP{1'b0}};
  wire [          NP-1:0] bready = {NP{1'b1}};
  wire [     NP*ID_W-1:0] arid = {NP * ID_W{1'b0}};
  wire [   NP*ADDR_W-1:0] araddr = {NP * ADDR_W{1'b0}};
  wire [    NP*LEN_W-1:0] arlen = {NP * LEN_W{1'b0}};
  wire [   NP*SIZE_W-1:0] arsize = {NP * SIZE_W{1'b0}};
  wire [  NP*BURST_W-1:0] arburst = {NP * BURST_W{1'b0}};
  wire [          NP-1:0] arlock = {NP{1'b0}};
  wire [  NP*CACHE_W-1:0] arcache = {NP * CACHE_W{1'b0}};
  wire [   NP*PROT_W-1:0] arprot = {NP * PROT_W{1'b0}};
  wire [    NP*QOS_W-1:0] arqos = {NP * QOS_W{1'b0}};
  wire [NP*ADDR_PAR_W-1:0] araddr_par = {NP * ADDR_PAR_W{1'b0}};
  wire [          NP-1:0] arvalid = {NP{1'b0}};
  wire [          NP-1:0] rready = {NP{1'b1}};
  wire [     PADDR_W-1:0] paddr = {PADDR_W{1'b0}};
  wire                    psel = 1'b0;
  wire                    penable = 1'b0;
  wire                    pwrite = 1'b0;
  wire [     PDATA_W-1:0] pwdata = {PDATA_W{1'b0}};
  wire [   PDATA_W/8-1:0] pstrb = {PDATA_W / 8{1'b0}};
  wire [             2:0] pprot = 3'b000;
  wire [          PH-1:0] dfi_alert_n = {PH{1'b1}};
  wire [  DFI_DATA_W-1:0] dfi_rddata = {DFI_DATA_W{1'b0}};
  wire [          PH-1:0] dfi_rddata_valid = {PH{1'b0}};
  wire                    dfi_phyupd_req = 1'b0;
  wire [             1:0] dfi_phyupd_type = 2'b00;
  wire                    dfi_lp_ack = 1'b0;
  wire                    quiesce_req = 1'b0;

  // PHY stub: initialization complete 16 cycles after the start request, controller update
  // acknowledged one cycle after its request. An X request gives an X answer (so an X is not
  // hidden by the stub).
  reg  [             4:0] init_cnt;
  reg                     dfi_init_complete;
  reg                     dfi_ctrlupd_ack;

  // -------------------------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------------------------
  wire [          NP-1:0] awready;
  wire [          NP-1:0] wready;
  wire [     NP*ID_W-1:0] bid;
  wire [   NP*RESP_W-1:0] bresp;
  wire [          NP-1:0] bvalid;
  wire [          NP-1:0] arready;
  wire [     NP*ID_W-1:0] rid;
  wire [   NP*DATA_W-1:0] rdata;
  wire [   NP*STRB_W-1:0] rdata_par;
  wire [   NP*RESP_W-1:0] rresp;
  wire [          NP-1:0] rlast;
  wire [          NP-1:0] rvalid;
  wire [     PDATA_W-1:0] prdata;
  wire                    pready;
  wire                    pslverr;
  wire [  PH*DFI_A_W-1:0] dfi_address;
  wire [     PH*BA_W-1:0] dfi_bank;
  wire [     PH*BG_W-1:0] dfi_bg;
  wire [          PH-1:0] dfi_act_n;
  wire [          PH-1:0] dfi_ras_n;
  wire [          PH-1:0] dfi_cas_n;
  wire [          PH-1:0] dfi_we_n;
  wire [    PH*RANKS-1:0] dfi_cs_n;
  wire [    PH*RANKS-1:0] dfi_cke;
  wire [    PH*RANKS-1:0] dfi_odt;
  wire [          PH-1:0] dfi_reset_n;
  wire [          PH-1:0] dfi_parity_in;
  wire [  DFI_DATA_W-1:0] dfi_wrdata;
  wire [          PH-1:0] dfi_wrdata_en;
  wire [    PH*RANKS-1:0] dfi_wrdata_cs_n;
  wire [          PH-1:0] dfi_rddata_en;
  wire [    PH*RANKS-1:0] dfi_rddata_cs_n;
  wire                    dfi_init_start;
  wire                    dfi_ctrlupd_req;
  wire                    dfi_phyupd_ack;
  wire                    dfi_lp_ctrl_req;
  wire                    dfi_lp_data_req;
  wire [             3:0] dfi_lp_wakeup;
  wire                    dfi_dram_clk_disable;
  wire                    quiesce_ack;
  wire                    irq;
  wire                    fault_ce;
  wire                    fault_ue;
  wire                    fault_fatal;

  // -------------------------------------------------------------------------------------------
  // Netlist under check
  // -------------------------------------------------------------------------------------------
  ard_ddrc_automotive_x8 u_dut (
    // AXI ports
    .i_aclk                (aclk),
    .i_aresetn             (aresetn),
    .i_awid                (awid),
    .i_awaddr              (awaddr),
    .i_awlen               (awlen),
    .i_awsize              (awsize),
    .i_awburst             (awburst),
    .i_awlock              (awlock),
    .i_awcache             (awcache),
    .i_awprot              (awprot),
    .i_awqos               (awqos),
    .i_awaddr_par          (awaddr_par),
    .i_awvalid             (awvalid),
    .o_awready             (awready),
    .i_wdata               (wdata),
    .i_wstrb               (wstrb),
    .i_wdata_par           (wdata_par),
    .i_wlast               (wlast),
    .i_wvalid              (wvalid),
    .o_wready              (wready),
    .o_bid                 (bid),
    .o_bresp               (bresp),
    .o_bvalid              (bvalid),
    .i_bready              (bready),
    .i_arid                (arid),
    .i_araddr              (araddr),
    .i_arlen               (arlen),
    .i_arsize              (arsize),
    .i_arburst             (arburst),
    .i_arlock              (arlock),
    .i_arcache             (arcache),
    .i_arprot              (arprot),
    .i_arqos               (arqos),
    .i_araddr_par          (araddr_par),
    .i_arvalid             (arvalid),
    .o_arready             (arready),
    .o_rid                 (rid),
    .o_rdata               (rdata),
    .o_rdata_par           (rdata_par),
    .o_rresp               (rresp),
    .o_rlast               (rlast),
    .o_rvalid              (rvalid),
    .i_rready              (rready),
    // APB
    .i_pclk                (pclk),
    .i_presetn             (presetn),
    .i_paddr               (paddr),
    .i_psel                (psel),
    .i_penable             (penable),
    .i_pwrite              (pwrite),
    .i_pwdata              (pwdata),
    .i_pstrb               (pstrb),
    .i_pprot               (pprot),
    .o_prdata              (prdata),
    .o_pready              (pready),
    .o_pslverr             (pslverr),
    // Controller clock, reset, test enable
    .i_clk                 (clk),
    .i_rst_n               (rst_n),
    // DFI command
    .o_dfi_address         (dfi_address),
    .o_dfi_bank            (dfi_bank),
    .o_dfi_bg              (dfi_bg),
    .o_dfi_act_n           (dfi_act_n),
    .o_dfi_ras_n           (dfi_ras_n),
    .o_dfi_cas_n           (dfi_cas_n),
    .o_dfi_we_n            (dfi_we_n),
    .o_dfi_cs_n            (dfi_cs_n),
    .o_dfi_cke             (dfi_cke),
    .o_dfi_odt             (dfi_odt),
    .o_dfi_reset_n         (dfi_reset_n),
    .o_dfi_parity_in       (dfi_parity_in),
    .i_dfi_alert_n         (dfi_alert_n),
    // DFI write and read data
    .o_dfi_wrdata          (dfi_wrdata),
    .o_dfi_wrdata_en       (dfi_wrdata_en),
    .o_dfi_wrdata_cs_n     (dfi_wrdata_cs_n),
    .o_dfi_rddata_en       (dfi_rddata_en),
    .o_dfi_rddata_cs_n     (dfi_rddata_cs_n),
    .i_dfi_rddata          (dfi_rddata),
    .i_dfi_rddata_valid    (dfi_rddata_valid),
    // DFI initialization, update and low-power handshakes
    .o_dfi_init_start      (dfi_init_start),
    .i_dfi_init_complete   (dfi_init_complete),
    .o_dfi_ctrlupd_req     (dfi_ctrlupd_req),
    .i_dfi_ctrlupd_ack     (dfi_ctrlupd_ack),
    .i_dfi_phyupd_req      (dfi_phyupd_req),
    .i_dfi_phyupd_type     (dfi_phyupd_type),
    .o_dfi_phyupd_ack      (dfi_phyupd_ack),
    .o_dfi_lp_ctrl_req     (dfi_lp_ctrl_req),
    .o_dfi_lp_data_req     (dfi_lp_data_req),
    .o_dfi_lp_wakeup       (dfi_lp_wakeup),
    .i_dfi_lp_ack          (dfi_lp_ack),
    .o_dfi_dram_clk_disable(dfi_dram_clk_disable),
    // Quiesce, interrupt and faults
    .i_quiesce_req         (quiesce_req),
    .o_quiesce_ack         (quiesce_ack),
    .o_irq                 (irq),
    .o_fault_ce            (fault_ce),
    .o_fault_ue            (fault_ue),
    .o_fault_fatal         (fault_fatal)
  );

  // -------------------------------------------------------------------------------------------
  // PHY stub
  // -------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      init_cnt          <= 5'd0;
      dfi_init_complete <= 1'b0;
      dfi_ctrlupd_ack   <= 1'b0;
    end else begin
      dfi_ctrlupd_ack <= dfi_ctrlupd_req;
      if (dfi_init_start === 1'bx || dfi_init_start === 1'bz) begin
        dfi_init_complete <= 1'bx;
      end else if (dfi_init_start && init_cnt != 5'd16) begin
        init_cnt <= init_cnt + 5'd1;
      end else if (dfi_init_start) begin
        dfi_init_complete <= 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Hooks of the shared reset sequence and check loop (tb_xcheck_loop.svh): every reset at once,
  // control outputs one entry each (its unknown bits and the time of its first X), data outputs
  // counted together
  // -------------------------------------------------------------------------------------------
  task automatic set_resets(input reg level);
    begin
      rst_n   = level;
      aresetn = {NP{level}};
      presetn = level;
    end
  endtask

  task automatic bench_setup;
    begin
      ctrl_name[0] = "o_awready";
      ctrl_name[1] = "o_wready";
      ctrl_name[2] = "o_bvalid";
      ctrl_name[3] = "o_arready";
      ctrl_name[4] = "o_rvalid";
      ctrl_name[5] = "o_rlast";
      ctrl_name[6] = "o_pready";
      ctrl_name[7] = "o_dfi_act_n";
      ctrl_name[8] = "o_dfi_ras_n";
      ctrl_name[9] = "o_dfi_cas_n";
      ctrl_name[10] = "o_dfi_we_n";
      ctrl_name[11] = "o_dfi_cs_n";
      ctrl_name[12] = "o_dfi_cke";
      ctrl_name[13] = "o_dfi_odt";
      ctrl_name[14] = "o_dfi_reset_n";
      ctrl_name[15] = "o_dfi_wrdata_en";
      ctrl_name[16] = "o_dfi_wrdata_cs_n";
      ctrl_name[17] = "o_dfi_rddata_en";
      ctrl_name[18] = "o_dfi_rddata_cs_n";
      ctrl_name[19] = "o_dfi_init_start";
      ctrl_name[20] = "o_dfi_ctrlupd_req";
      ctrl_name[21] = "o_dfi_phyupd_ack";
      ctrl_name[22] = "o_dfi_lp_ctrl_req";
      ctrl_name[23] = "o_dfi_lp_data_req";
      ctrl_name[24] = "o_dfi_lp_wakeup";
      ctrl_name[25] = "o_dfi_dram_clk_disable";
      ctrl_name[26] = "o_quiesce_ack";
      ctrl_name[27] = "o_irq";
      ctrl_name[28] = "o_fault_ce";
      ctrl_name[29] = "o_fault_ue";
      ctrl_name[30] = "o_fault_fatal";
      data_name[0] = "data outputs";
    end
  endtask

  task automatic bench_sample;
    begin
      note_ctrl(0, xbits(awready, NP));
      note_ctrl(1, xbits(wready, NP));
      note_ctrl(2, xbits(bvalid, NP));
      note_ctrl(3, xbits(arready, NP));
      note_ctrl(4, xbits(rvalid, NP));
      note_ctrl(5, xbits(rlast, NP));
      note_ctrl(6, xbits(pready, 1));
      note_ctrl(7, xbits(dfi_act_n, PH));
      note_ctrl(8, xbits(dfi_ras_n, PH));
      note_ctrl(9, xbits(dfi_cas_n, PH));
      note_ctrl(10, xbits(dfi_we_n, PH));
      note_ctrl(11, xbits(dfi_cs_n, PH * RANKS));
      note_ctrl(12, xbits(dfi_cke, PH * RANKS));
      note_ctrl(13, xbits(dfi_odt, PH * RANKS));
      note_ctrl(14, xbits(dfi_reset_n, PH));
      note_ctrl(15, xbits(dfi_wrdata_en, PH));
      note_ctrl(16, xbits(dfi_wrdata_cs_n, PH * RANKS));
      note_ctrl(17, xbits(dfi_rddata_en, PH));
      note_ctrl(18, xbits(dfi_rddata_cs_n, PH * RANKS));
      note_ctrl(19, xbits(dfi_init_start, 1));
      note_ctrl(20, xbits(dfi_ctrlupd_req, 1));
      note_ctrl(21, xbits(dfi_phyupd_ack, 1));
      note_ctrl(22, xbits(dfi_lp_ctrl_req, 1));
      note_ctrl(23, xbits(dfi_lp_data_req, 1));
      note_ctrl(24, xbits(dfi_lp_wakeup, 4));
      note_ctrl(25, xbits(dfi_dram_clk_disable, 1));
      note_ctrl(26, xbits(quiesce_ack, 1));
      note_ctrl(27, xbits(irq, 1));
      note_ctrl(28, xbits(fault_ce, 1));
      note_ctrl(29, xbits(fault_ue, 1));
      note_ctrl(30, xbits(fault_fatal, 1));
      note_data(0, xbits(dfi_address, PH * DFI_A_W) + xbits(dfi_bank, PH * BA_W) + xbits(
                dfi_bg, PH * BG_W) + xbits(dfi_parity_in, PH) + xbits(dfi_wrdata, DFI_DATA_W
                ) + xbits(bid, NP * ID_W) + xbits(bresp, NP * RESP_W) + xbits(rid, NP * ID_W
                ) + xbits(rdata, NP * DATA_W) + xbits(rdata_par, NP * STRB_W) + xbits(
                rresp, NP * RESP_W) + xbits(prdata, PDATA_W) + xbits(pslverr, 1));
    end
  endtask

  task automatic bench_cycle(input integer n);
    begin
    end
  endtask

  task automatic bench_report;
    begin
      $display("XCHECK o_dfi_init_start=%b o_dfi_reset_n=%b o_dfi_cke=%b at the end",
               dfi_init_start, dfi_reset_n, dfi_cke);
    end
  endtask

endmodule
