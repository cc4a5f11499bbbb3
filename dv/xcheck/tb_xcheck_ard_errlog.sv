// tb_xcheck_ard_errlog: start-from-X check of the automotive-x8 ard_errlog netlist (the routed
// netlist of make pnr UNIT=ard_errlog) in Icarus Verilog, the unit-level step of tb_xcheck.
// Function: every flop of the netlist (ASAP7 cell models) starts at X. The bench holds i_rst_n
// low for RESET_CYCLES cycles of i_clk with every input at 0 (no register write, no decoder
// report, no error pulse), releases it and checks at each falling edge of i_clk, from the first
// cycle after the release for +CYCLES=<n> cycles (default 2000), that every control output
// (the two device-mark valid bits, the two fault events and the four interrupt pulses) is 0 or
// 1. o_reg_rdata and the marked device indices (data, meaningful only with their valid bits)
// are counted and printed, not checked.
// +XCHECK_NO_RESET keeps i_rst_n high from time 0: the control run, which must report X.
// Result: one line 'TEST PASSED' or 'TEST FAILED'.
`timescale 1ps / 1ps

module tb_xcheck_ard_errlog;

  // Port widths of ard_errlog at automotive-x8 (flattened structures of the netlist)
  localparam integer REPORT_W = 240;  // dec_report_t
  localparam integer MAX_MARKS = 2;  // dev_mark_t: valid bits above the device indices
  localparam integer DEV_IDX_W = 5;
  localparam integer MARK_W = MAX_MARKS * (1 + DEV_IDX_W);
  localparam integer NP = 2;  // AXI ports
  localparam integer REG_ADDR_W = 12;
  localparam integer REG_DATA_W = 32;
  localparam integer CLK_HALF_PS = 1250;  // 400 MHz
  localparam integer RESET_CYCLES = 16;
  localparam integer NUM_CTRL = 8;
  localparam integer NUM_DATA = 2;
  localparam integer XBITS_W = REG_DATA_W;
  localparam integer SETTLE_CYCLES = 0;

  reg rst_n;

  `include "tb_xcheck_loop.svh"

  // Outputs
  wire [REG_DATA_W-1:0] reg_rdata;
  wire [    MARK_W-1:0] dev_mark;
  wire                  fault_dev_mark;
  wire                  fault_degraded;
  wire                  irq_elog;
  wire                  irq_dev_mark;
  wire                  irq_mark_refused;
  wire                  irq_degraded;

  ard_errlog u_dut (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_ce_threshold    (8'd0),
    // Register write stream and read multiplexer
    .i_reg_wr_valid    (1'b0),
    .i_reg_wr_addr     ({REG_ADDR_W{1'b0}}),
    .i_reg_wr_data     ({REG_DATA_W{1'b0}}),
    .i_reg_wr_strb     (4'b0000),
    .i_ureg_addr       ({REG_ADDR_W{1'b0}}),
    .o_reg_rdata       (reg_rdata),
    // Decoder report
    .i_dec_report      ({REPORT_W{1'b0}}),
    // Error pulses of the other units
    .i_wbuf_ce         (1'b0),
    .i_wbuf_ue         (1'b0),
    .i_enc_par_err     (1'b0),
    .i_port_par_err    ({NP{1'b0}}),
    .i_rd_valid_err    (1'b0),
    .i_ca_alert        (1'b0),
    .i_crc_alert       (1'b0),
    .i_cim_viol        (1'b0),
    // Device marks, fault events
    .o_dev_mark        (dev_mark),
    .o_fault_dev_mark  (fault_dev_mark),
    .o_fault_degraded  (fault_degraded),
    // Interrupt pulses
    .o_irq_elog        (irq_elog),
    .o_irq_dev_mark    (irq_dev_mark),
    .o_irq_mark_refused(irq_mark_refused),
    .o_irq_degraded    (irq_degraded)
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
      ctrl_name[0] = "o_dev_mark.valid[0]";
      ctrl_name[1] = "o_dev_mark.valid[1]";
      ctrl_name[2] = "o_fault_dev_mark";
      ctrl_name[3] = "o_fault_degraded";
      ctrl_name[4] = "o_irq_elog";
      ctrl_name[5] = "o_irq_dev_mark";
      ctrl_name[6] = "o_irq_mark_refused";
      ctrl_name[7] = "o_irq_degraded";
      data_name[0] = "o_reg_rdata";
      data_name[1] = "o_dev_mark.dev";
    end
  endtask

  task automatic bench_sample;
    begin
      note_ctrl(0, xbits(dev_mark[MARK_W-MAX_MARKS], 1));
      note_ctrl(1, xbits(dev_mark[MARK_W-MAX_MARKS+1], 1));
      note_ctrl(2, xbits(fault_dev_mark, 1));
      note_ctrl(3, xbits(fault_degraded, 1));
      note_ctrl(4, xbits(irq_elog, 1));
      note_ctrl(5, xbits(irq_dev_mark, 1));
      note_ctrl(6, xbits(irq_mark_refused, 1));
      note_ctrl(7, xbits(irq_degraded, 1));
      note_data(0, xbits(reg_rdata, REG_DATA_W));
      note_data(1, xbits(dev_mark, MAX_MARKS * DEV_IDX_W));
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
