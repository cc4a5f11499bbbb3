// tb_xcheck_ard_scrub: start-from-X check of the automotive-x8 ard_scrub netlist (the routed
// netlist of make pnr UNIT=ard_scrub) in Icarus Verilog, the unit-level step of tb_xcheck.
// Function: every flop of the netlist (ASAP7 cell models) starts at X. The bench holds i_rst_n
// low for RESET_CYCLES cycles of i_clk with every input at its idle value (no register write,
// no decoder report, no queued write, no snoop, no quiesce; rank 0 enabled; the read-queue and
// arbiter readies high), releases it and checks at each falling edge of i_clk, from the first
// cycle after the release for +CYCLES=<n> cycles (default 2000), that every control output
// (busy, the patrol read and maintenance write valids, the port hold, the two interrupts and
// the fault event) is 0 or 1. The read multiplexer and the request fields (addresses, parity,
// write data, poison and weak flags, meaningful only with their valids) are counted and
// printed, not checked.
// +XCHECK_NO_RESET keeps i_rst_n high from time 0: the control run, which must report X.
// Result: one line 'TEST PASSED' or 'TEST FAILED'.
`timescale 1ps / 1ps

module tb_xcheck_ard_scrub;

  // Port widths of ard_scrub at automotive-x8 (flattened structures of the netlist)
  localparam integer REPORT_W = 240;  // dec_report_t
  localparam integer LINE_W = 256;  // CFG.LINE_W
  localparam integer LINE_BYTES = 32;  // CFG.LINE_BYTES
  localparam integer ADDR_W = 32;  // line_addr_t
  localparam integer ADDR_PAR_W = 4;  // LINE_ADDR_PAR_W
  localparam integer WRQ_DEPTH = 8;  // CFG.WRQ_DEPTH
  localparam integer MAX_RANKS = 4;
  localparam integer REG_ADDR_W = 12;
  localparam integer REG_DATA_W = 32;
  localparam integer CLK_HALF_PS = 1250;  // 400 MHz
  localparam integer RESET_CYCLES = 16;
  localparam integer NUM_CTRL = 7;
  localparam integer NUM_DATA = 9;
  localparam integer XBITS_W = 1024;
  localparam integer SETTLE_CYCLES = 0;

  reg rst_n;

  `include "tb_xcheck_loop.svh"

  // Outputs
  wire                  busy;
  wire [REG_DATA_W-1:0] reg_rdata;
  wire                  rd_valid;
  wire [    ADDR_W-1:0] rd_addr;
  wire [ADDR_PAR_W-1:0] rd_addr_par;
  wire                  mw_valid;
  wire [    ADDR_W-1:0] mw_addr;
  wire [ADDR_PAR_W-1:0] mw_addr_par;
  wire [    LINE_W-1:0] mw_data;
  wire [LINE_BYTES-1:0] mw_par;
  wire                  mw_poison;
  wire                  mw_weak;
  wire                  port_hold;
  wire                  irq_scrub_done;
  wire                  irq_ecc_init_done;
  wire                  fault_scrub_ue;

  ard_scrub u_dut (
    .i_clk              (clk),
    .i_rst_n            (rst_n),
    .i_demand_scrub_en  (1'b0),
    .i_rank_en          ({{(MAX_RANKS - 1) {1'b0}}, 1'b1}),
    // Quiesce
    .i_quiesce          (1'b0),
    .o_busy             (busy),
    // Register write stream and read multiplexer
    .i_reg_wr_valid     (1'b0),
    .i_reg_wr_addr      ({REG_ADDR_W{1'b0}}),
    .i_reg_wr_data      ({REG_DATA_W{1'b0}}),
    .i_reg_wr_strb      (4'b0000),
    .i_ureg_addr        ({REG_ADDR_W{1'b0}}),
    .o_reg_rdata        (reg_rdata),
    // Decoder report and corrected line
    .i_dec_report       ({REPORT_W{1'b0}}),
    .i_dec_data         ({LINE_W{1'b0}}),
    // Patrol read insert
    .o_rd_valid         (rd_valid),
    .i_rd_ready         (1'b1),
    .o_rd_addr          (rd_addr),
    .o_rd_addr_par      (rd_addr_par),
    // Maintenance writes
    .o_mw_valid         (mw_valid),
    .i_mw_ready         (1'b1),
    .o_mw_addr          (mw_addr),
    .o_mw_addr_par      (mw_addr_par),
    .o_mw_data          (mw_data),
    .o_mw_par           (mw_par),
    .o_mw_poison        (mw_poison),
    .o_mw_weak          (mw_weak),
    .o_port_hold        (port_hold),
    .i_mw_drop          (1'b0),
    .i_wr_done          (1'b0),
    .i_port_wr_grant    (1'b0),
    // Write queue and arbiter snoop
    .i_wq_valid         ({WRQ_DEPTH{1'b0}}),
    .i_wq_addr          ({WRQ_DEPTH * ADDR_W{1'b0}}),
    .i_snoop_valid      (1'b0),
    .i_snoop_addr       ({ADDR_W{1'b0}}),
    // Interrupts and faults
    .o_irq_scrub_done   (irq_scrub_done),
    .o_irq_ecc_init_done(irq_ecc_init_done),
    .o_fault_scrub_ue   (fault_scrub_ue)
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
      ctrl_name[0] = "o_busy";
      ctrl_name[1] = "o_rd_valid";
      ctrl_name[2] = "o_mw_valid";
      ctrl_name[3] = "o_port_hold";
      ctrl_name[4] = "o_irq_scrub_done";
      ctrl_name[5] = "o_irq_ecc_init_done";
      ctrl_name[6] = "o_fault_scrub_ue";
      data_name[0] = "o_reg_rdata";
      data_name[1] = "o_rd_addr";
      data_name[2] = "o_rd_addr_par";
      data_name[3] = "o_mw_addr";
      data_name[4] = "o_mw_addr_par";
      data_name[5] = "o_mw_data";
      data_name[6] = "o_mw_par";
      data_name[7] = "o_mw_poison";
      data_name[8] = "o_mw_weak";
    end
  endtask

  task automatic bench_sample;
    begin
      note_ctrl(0, xbits(busy, 1));
      note_ctrl(1, xbits(rd_valid, 1));
      note_ctrl(2, xbits(mw_valid, 1));
      note_ctrl(3, xbits(port_hold, 1));
      note_ctrl(4, xbits(irq_scrub_done, 1));
      note_ctrl(5, xbits(irq_ecc_init_done, 1));
      note_ctrl(6, xbits(fault_scrub_ue, 1));
      note_data(0, xbits(reg_rdata, REG_DATA_W));
      note_data(1, xbits(rd_addr, ADDR_W));
      note_data(2, xbits(rd_addr_par, ADDR_PAR_W));
      note_data(3, xbits(mw_addr, ADDR_W));
      note_data(4, xbits(mw_addr_par, ADDR_PAR_W));
      note_data(5, xbits(mw_data, LINE_W));
      note_data(6, xbits(mw_par, LINE_BYTES));
      note_data(7, xbits(mw_poison, 1));
      note_data(8, xbits(mw_weak, 1));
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
