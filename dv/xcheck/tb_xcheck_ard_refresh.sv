// tb_xcheck_ard_refresh: start-from-X check of the automotive-x8 ard_refresh netlist (the
// routed netlist of make pnr UNIT=ard_refresh) in Icarus Verilog, the unit-level step of
// tb_xcheck.
// Function: every flop of the netlist (ASAP7 cell models) starts at X. The bench holds i_rst_n
// low for RESET_CYCLES cycles of i_clk with every input at its idle value (settings and timing
// 0, rank 0 enabled, empty queues, ports idle, no register write, no quiesce request), releases
// it, raises i_dram_ready READY_CYCLES cycles later and checks at each falling edge of i_clk,
// from the first cycle after the release for +CYCLES=<n> cycles (default 2000), that every
// control output (port gate, maintenance valid and urgency, CKE, rank block, rank power-down
// or self-refresh state, the DFI low-power requests and DRAM clock disable, the quiesce acknowledge, the two fault events) is
// 0 or 1. Stubs answer the handshakes: the scheduler acknowledges a maintenance request one
// cycle after its valid (valid is held until the acknowledge), the PHY acknowledges a
// low-power request one cycle after it, and the ports report quiet one cycle after the gate.
// An X request gives an X answer, so an X is not hidden by a stub. With settings 0 no
// maintenance request is made within 2,000 cycles (the end line prints the count), so the
// stubs' answers are not exercised there. The read multiplexer, the
// maintenance command, tRFC and the low-power wakeup time (data) are counted and printed, not
// checked.
// +XCHECK_NO_RESET keeps i_rst_n high from time 0: the control run, which must report X.
// Result: one line 'TEST PASSED' or 'TEST FAILED'.
`timescale 1ps / 1ps

module tb_xcheck_ard_refresh;

  // Port widths of ard_refresh at automotive-x8 (flattened structures of the netlist)
  localparam integer REF_CFG_W = 232;  // ref_cfg_t
  localparam integer TIM_CFG_W = 514;  // tim_cfg_t
  localparam integer ROW_CMD_W = 31;  // row_cmd_t
  localparam integer TIM_W = 16;  // a timing value (o_rfc)
  localparam integer ADDR_W = 32;  // line_addr_t
  localparam integer RDQ_DEPTH = 8;  // CFG.RDQ_DEPTH
  localparam integer WRQ_DEPTH = 8;  // CFG.WRQ_DEPTH
  localparam integer NP = 2;  // AXI ports
  localparam integer NUM_RANKS = 1;  // CFG.NUM_RANKS
  localparam integer REG_ADDR_W = 12;
  localparam integer REG_DATA_W = 32;
  localparam integer CLK_HALF_PS = 1250;  // 400 MHz
  localparam integer RESET_CYCLES = 16;
  localparam integer READY_CYCLES = 32;
  localparam integer NUM_CTRL = 12;
  localparam integer NUM_DATA = 4;
  localparam integer XBITS_W = 1024;
  localparam integer SETTLE_CYCLES = 0;

  reg rst_n;
  reg dram_ready;

  `include "tb_xcheck_loop.svh"

  // Outputs
  wire                  port_gate;
  wire                  mnt_valid;
  wire [ ROW_CMD_W-1:0] mnt_cmd;
  wire                  mnt_urgent;
  wire [ NUM_RANKS-1:0] cke;
  wire [     TIM_W-1:0] rfc;
  wire [ NUM_RANKS-1:0] rank_block;
  wire [ NUM_RANKS-1:0] rank_pd_sr;
  wire                  dfi_lp_ctrl_req;
  wire                  dfi_lp_data_req;
  wire [           3:0] dfi_lp_wakeup;
  wire                  dfi_dram_clk_disable;
  wire                  quiesce_ack;
  wire                  fault_tmo_lp;
  wire                  fault_tmo_quiesce;
  wire [REG_DATA_W-1:0] reg_rdata;

  // Stubs: scheduler (maintenance acknowledge), PHY (low-power acknowledge), ports (quiet)
  reg                   mnt_ack;
  reg                   dfi_lp_ack;
  reg  [        NP-1:0] port_quiet;

  always @(posedge clk) begin
    if (!rst_n) begin
      mnt_ack    <= 1'b0;
      dfi_lp_ack <= 1'b0;
      port_quiet <= {NP{1'b0}};
    end else begin
      mnt_ack    <= mnt_valid && !mnt_ack;
      dfi_lp_ack <= dfi_lp_ctrl_req || dfi_lp_data_req;
      port_quiet <= {NP{port_gate}};
    end
  end

  ard_refresh u_dut (
    .i_clk                 (clk),
    .i_rst_n               (rst_n),
    // Settings
    .i_cfg                 ({REF_CFG_W{1'b0}}),
    .i_tim                 ({TIM_CFG_W{1'b0}}),
    .i_rank_en             ({NUM_RANKS{1'b1}}),
    .i_dram_ready          (dram_ready),
    // Queue view
    .i_rq_valid            ({RDQ_DEPTH{1'b0}}),
    .i_rq_addr             ({RDQ_DEPTH * ADDR_W{1'b0}}),
    .i_wq_valid            ({WRQ_DEPTH{1'b0}}),
    .i_wq_addr             ({WRQ_DEPTH * ADDR_W{1'b0}}),
    // Ports
    .i_port_busy           ({NP{1'b0}}),
    .i_port_quiet          (port_quiet),
    .o_port_gate           (port_gate),
    // Maintenance request
    .o_mnt_valid           (mnt_valid),
    .o_mnt_cmd             (mnt_cmd),
    .o_mnt_urgent          (mnt_urgent),
    .i_mnt_ack             (mnt_ack),
    // CKE, tRFC, rank block
    .o_cke                 (cke),
    .o_rfc                 (rfc),
    .o_rank_block          (rank_block),
    .o_rank_pd_sr          (rank_pd_sr),
    .i_ref_unsure          ({NUM_RANKS{1'b0}}),
    .i_rec_busy            (1'b0),
    .i_dfi_row_cmd         ({ROW_CMD_W{1'b0}}),
    // DFI low-power interface
    .o_dfi_lp_ctrl_req     (dfi_lp_ctrl_req),
    .o_dfi_lp_data_req     (dfi_lp_data_req),
    .o_dfi_lp_wakeup       (dfi_lp_wakeup),
    .i_dfi_lp_ack          (dfi_lp_ack),
    .o_dfi_dram_clk_disable(dfi_dram_clk_disable),
    // Quiesce handshake
    .i_quiesce_req         (1'b0),
    .o_quiesce_ack         (quiesce_ack),
    // Faults
    .o_fault_tmo_lp        (fault_tmo_lp),
    .o_fault_tmo_quiesce   (fault_tmo_quiesce),
    // Registers
    .i_reg_wr_valid        (1'b0),
    .i_reg_wr_addr         ({REG_ADDR_W{1'b0}}),
    .i_reg_wr_data         ({REG_DATA_W{1'b0}}),
    .i_reg_wr_strb         (4'b0000),
    .i_ureg_addr           ({REG_ADDR_W{1'b0}}),
    .o_reg_rdata           (reg_rdata)
  );

  integer mnt_count;  // maintenance requests acknowledged in the window

  // -------------------------------------------------------------------------------------------
  // Hooks of the shared reset sequence and check loop (tb_xcheck_loop.svh)
  // -------------------------------------------------------------------------------------------
  task automatic set_resets(input reg level);
    begin
      rst_n = level;
    end
  endtask

  task automatic bench_setup;
    begin
      ctrl_name[0] = "o_port_gate";
      ctrl_name[1] = "o_mnt_valid";
      ctrl_name[2] = "o_mnt_urgent";
      ctrl_name[3] = "o_cke[0]";
      ctrl_name[4] = "o_rank_block[0]";
      ctrl_name[5] = "o_dfi_lp_ctrl_req";
      ctrl_name[6] = "o_dfi_lp_data_req";
      ctrl_name[7] = "o_dfi_dram_clk_disable";
      ctrl_name[8] = "o_quiesce_ack";
      ctrl_name[9] = "o_fault_tmo_lp";
      ctrl_name[10] = "o_fault_tmo_quiesce";
      ctrl_name[11] = "o_rank_pd_sr[0]";
      data_name[0] = "o_reg_rdata";
      data_name[1] = "o_mnt_cmd";
      data_name[2] = "o_rfc";
      data_name[3] = "o_dfi_lp_wakeup";
      mnt_count  = 0;
      dram_ready = 1'b0;
    end
  endtask

  task automatic bench_sample;
    begin
      note_ctrl(0, xbits(port_gate, 1));
      note_ctrl(1, xbits(mnt_valid, 1));
      note_ctrl(2, xbits(mnt_urgent, 1));
      note_ctrl(3, xbits(cke[0], 1));
      note_ctrl(4, xbits(rank_block[0], 1));
      note_ctrl(5, xbits(dfi_lp_ctrl_req, 1));
      note_ctrl(6, xbits(dfi_lp_data_req, 1));
      note_ctrl(7, xbits(dfi_dram_clk_disable, 1));
      note_ctrl(8, xbits(quiesce_ack, 1));
      note_ctrl(9, xbits(fault_tmo_lp, 1));
      note_ctrl(10, xbits(fault_tmo_quiesce, 1));
      note_ctrl(11, xbits(rank_pd_sr[0], 1));
      note_data(0, xbits(reg_rdata, REG_DATA_W));
      note_data(1, xbits(mnt_cmd, ROW_CMD_W));
      note_data(2, xbits(rfc, TIM_W));
      note_data(3, xbits(dfi_lp_wakeup, 4));
      if (mnt_valid === 1'b1 && mnt_ack === 1'b1) mnt_count = mnt_count + 1;
    end
  endtask

  task automatic bench_cycle(input integer n);
    begin
      if (n == READY_CYCLES) dram_ready = 1'b1;
    end
  endtask

  task automatic bench_report;
    begin
      $display("XCHECK %0d maintenance request(s) acknowledged in the window", mnt_count);
    end
  endtask

endmodule
