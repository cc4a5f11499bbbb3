// tb_xcheck_ard_safety: start-from-X check of the automotive-x8 ard_safety netlist (the routed
// netlist of make pnr UNIT=ard_safety) in Icarus Verilog, the unit-level step of tb_xcheck.
// Function: every flop of the netlist (ASAP7 cell models) starts at X. The bench holds i_rst_n
// low for RESET_CYCLES cycles of i_clk with every input at 0 (no register write, no fault
// source, no handshake), releases it and checks at each falling edge of i_clk, from the first
// cycle after the release for +CYCLES=<n> cycles (default 2000), that every control output
// (the twelve one-bit outputs: port tick, timeout and watchdog events, fault outputs,
// interrupt, halt) is 0 or 1. o_reg_rdata (the register read multiplexer, data) is counted and
// printed, not checked.
// +XCHECK_NO_RESET keeps i_rst_n high from time 0: the control run, which must report X.
// Result: one line 'TEST PASSED' or 'TEST FAILED'.
`timescale 1ps / 1ps

module tb_xcheck_ard_safety;

  // Port widths of ard_safety at automotive-x8 (flattened structures of the netlist)
  localparam integer TIM_W = 514;  // tim_cfg_t
  localparam integer DFI_W = 88;  // dfi_cfg_t
  localparam integer SRC_W = 28;  // fault_src_t
  localparam integer ROW_CMD_W = 31;  // row_cmd_t
  localparam integer NP = 2;  // AXI ports
  localparam integer ID_W = 16;
  localparam integer REG_ADDR_W = 12;
  localparam integer REG_DATA_W = 32;
  localparam integer CLK_HALF_PS = 1250;  // 400 MHz
  localparam integer RESET_CYCLES = 16;
  localparam integer NUM_CTRL = 12;
  localparam integer NUM_DATA = 1;
  localparam integer XBITS_W = REG_DATA_W;
  localparam integer SETTLE_CYCLES = 0;

  reg rst_n;

  `include "tb_xcheck_loop.svh"

  // Outputs
  wire [REG_DATA_W-1:0] reg_rdata;
  wire                  port_tick;
  wire                  tmo_init;
  wire                  tmo_ctrlupd;
  wire                  tmo_phyupd;
  wire                  wdog_port;
  wire                  wdog_refresh;
  wire                  wdog_progress;
  wire                  fault_ce;
  wire                  fault_ue;
  wire                  fault_fatal;
  wire                  irq_fault;
  wire                  halt;

  ard_safety u_dut (
    .i_clk              (clk),
    .i_rst_n            (rst_n),
    // Configuration
    .i_tim              ({TIM_W{1'b0}}),
    .i_dfi              ({DFI_W{1'b0}}),
    // Register write stream and read multiplexer
    .i_reg_wr_valid     (1'b0),
    .i_reg_wr_addr      ({REG_ADDR_W{1'b0}}),
    .i_reg_wr_data      ({REG_DATA_W{1'b0}}),
    .i_reg_wr_strb      (4'b0000),
    .i_ureg_addr        ({REG_ADDR_W{1'b0}}),
    .o_reg_rdata        (reg_rdata),
    // Fault sources
    .i_fault_src        ({SRC_W{1'b0}}),
    // DFI handshake pins
    .i_dfi_init_start   (1'b0),
    .i_dfi_init_complete(1'b0),
    .i_dfi_ctrlupd_req  (1'b0),
    .i_dfi_ctrlupd_ack  (1'b0),
    .i_dfi_phyupd_req   (1'b0),
    .i_dfi_phyupd_type  (2'b00),
    .i_dfi_phyupd_ack   (1'b0),
    // Command stream and queue state
    .i_row_cmd          ({ROW_CMD_W{1'b0}}),
    .i_col_valid        (1'b0),
    .i_queued           (1'b0),
    .i_seq_hold         (1'b0),
    .i_init_done        (1'b0),
    // Port watchdogs
    .o_port_tick        (port_tick),
    .i_port_fire        ({NP{1'b0}}),
    .i_port_fire_wr     ({NP{1'b0}}),
    .i_port_fire_id     ({NP * ID_W{1'b0}}),
    // Supervisor events
    .o_tmo_init         (tmo_init),
    .o_tmo_ctrlupd      (tmo_ctrlupd),
    .o_tmo_phyupd       (tmo_phyupd),
    .o_wdog_port        (wdog_port),
    .o_wdog_refresh     (wdog_refresh),
    .o_wdog_progress    (wdog_progress),
    // Fault outputs, interrupt, halt
    .o_fault_ce         (fault_ce),
    .o_fault_ue         (fault_ue),
    .o_fault_fatal      (fault_fatal),
    .o_irq_fault        (irq_fault),
    .o_halt             (halt)
  );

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
      ctrl_name[0] = "o_tmo_init";
      ctrl_name[1] = "o_tmo_ctrlupd";
      ctrl_name[2] = "o_tmo_phyupd";
      ctrl_name[3] = "o_wdog_port";
      ctrl_name[4] = "o_wdog_refresh";
      ctrl_name[5] = "o_wdog_progress";
      ctrl_name[6] = "o_fault_ce";
      ctrl_name[7] = "o_fault_ue";
      ctrl_name[8] = "o_fault_fatal";
      ctrl_name[9] = "o_irq_fault";
      ctrl_name[10] = "o_halt";
      ctrl_name[11] = "o_port_tick";
      data_name[0] = "o_reg_rdata";
    end
  endtask

  task automatic bench_sample;
    begin
      note_ctrl(0, xbits(tmo_init, 1));
      note_ctrl(1, xbits(tmo_ctrlupd, 1));
      note_ctrl(2, xbits(tmo_phyupd, 1));
      note_ctrl(3, xbits(wdog_port, 1));
      note_ctrl(4, xbits(wdog_refresh, 1));
      note_ctrl(5, xbits(wdog_progress, 1));
      note_ctrl(6, xbits(fault_ce, 1));
      note_ctrl(7, xbits(fault_ue, 1));
      note_ctrl(8, xbits(fault_fatal, 1));
      note_ctrl(9, xbits(irq_fault, 1));
      note_ctrl(10, xbits(halt, 1));
      note_ctrl(11, xbits(port_tick, 1));
      note_data(0, xbits(reg_rdata, REG_DATA_W));
    end
  endtask

  task automatic bench_cycle(input integer n);
    begin
    end
  endtask

  task automatic bench_report;
    begin
    end
  endtask

endmodule
