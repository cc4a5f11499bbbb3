// tb_xcheck_ard_dfi_seq: start-from-X check of the automotive-x8 ard_dfi_seq netlist (the
// routed netlist of make pnr UNIT=ard_dfi_seq) in Icarus Verilog, the unit-level step of
// tb_xcheck.
// Function: every flop of the netlist (ASAP7 cell models) starts at X. The bench holds i_rst_n
// low for RESET_CYCLES cycles of i_clk with every input at its idle value (configuration and
// timing 0, no register write, no PHY update request, no observed command, no read data),
// releases it and checks at each falling edge of i_clk, from the first cycle after the release
// for +CYCLES=<n> cycles (default 2000), that every control output (the DFI initialization and
// update handshakes, the maintenance and MPR read valids and urgency, the refresh hold, the MPR
// read window, RESET_n, CKE, halt, init done and its interrupt) is 0 or 1. Stubs answer the
// handshakes: the PHY raises
// init_complete 16 cycles after init_start and acknowledges a controller update one cycle
// after its request; the scheduler acknowledges a maintenance request and the DFI command stage
// an MPR read one cycle after their valids (valid is held until the acknowledge). An X request
// gives an X answer, so an X is not hidden by a stub. With configuration and timing 0 the list
// does not reach init_start within 2,000 cycles (the end line prints init_start, RESET_n, CKE
// and init done), so the stubs' answers are not exercised there. The read multiplexer and the
// command fields (meaningful only with their valids) are counted and printed, not checked.
// +XCHECK_NO_RESET keeps i_rst_n high from time 0: the control run, which must report X.
// Result: one line 'TEST PASSED' or 'TEST FAILED'.
`timescale 1ps / 1ps

module tb_xcheck_ard_dfi_seq;

  // Port widths of ard_dfi_seq at automotive-x8 (flattened structures of the netlist)
  localparam integer TIM_W = 514;  // tim_cfg_t
  localparam integer DFI_W = 88;  // dfi_cfg_t
  localparam integer ROW_CMD_W = 31;  // row_cmd_t
  localparam integer COL_CMD_W = 45;  // col_cmd_t
  localparam integer DFI_DATA_W = 320;  // CFG.DFI_DATA_W
  localparam integer DFI_PHASES = 4;
  localparam integer NUM_RANKS = 1;  // CFG.NUM_RANKS
  localparam integer REG_ADDR_W = 12;
  localparam integer REG_DATA_W = 32;
  localparam integer CLK_HALF_PS = 1250;  // 400 MHz
  localparam integer RESET_CYCLES = 16;
  localparam integer NUM_CTRL = 13;
  localparam integer NUM_DATA = 3;
  localparam integer XBITS_W = 1024;
  localparam integer SETTLE_CYCLES = 0;

  reg rst_n;

  `include "tb_xcheck_loop.svh"

  // Outputs
  wire [REG_DATA_W-1:0] reg_rdata;
  wire                  dfi_init_start;
  wire                  dfi_phyupd_ack;
  wire                  dfi_ctrlupd_req;
  wire                  mnt_valid;
  wire [ ROW_CMD_W-1:0] mnt_cmd;
  wire                  mnt_urgent;
  wire                  mpr_rd_valid;
  wire [ COL_CMD_W-1:0] mpr_rd_cmd;
  wire                  refresh_hold;
  wire                  mpr_rd_window;
  wire                  reset_n;
  wire [ NUM_RANKS-1:0] cke;
  wire                  halt;
  wire                  init_done;
  wire                  irq_init_done;

  // Stubs: PHY (initialization, controller update), scheduler and DFI command stage (acks)
  reg  [           4:0] init_cnt;
  reg                   dfi_init_complete;
  reg                   dfi_ctrlupd_ack;
  reg                   mnt_ack;
  reg                   mpr_rd_ack;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_cnt          <= 5'd0;
      dfi_init_complete <= 1'b0;
      dfi_ctrlupd_ack   <= 1'b0;
      mnt_ack           <= 1'b0;
      mpr_rd_ack        <= 1'b0;
    end else begin
      dfi_ctrlupd_ack <= dfi_ctrlupd_req;
      mnt_ack         <= mnt_valid && !mnt_ack;
      mpr_rd_ack      <= mpr_rd_valid && !mpr_rd_ack;
      if (dfi_init_start === 1'bx || dfi_init_start === 1'bz) begin
        dfi_init_complete <= 1'bx;
      end else if (dfi_init_start && init_cnt != 5'd16) begin
        init_cnt <= init_cnt + 5'd1;
      end else if (dfi_init_start) begin
        dfi_init_complete <= 1'b1;
      end
    end
  end

  ard_dfi_seq u_dut (
    .i_clk              (clk),
    .i_rst_n            (rst_n),
    // Configuration
    .i_dfi              ({DFI_W{1'b0}}),
    .i_tim              ({TIM_W{1'b0}}),
    // Register write stream and read multiplexer
    .i_reg_wr_valid     (1'b0),
    .i_reg_wr_addr      ({REG_ADDR_W{1'b0}}),
    .i_reg_wr_data      ({REG_DATA_W{1'b0}}),
    .i_reg_wr_strb      (4'b0000),
    .i_ureg_addr        ({REG_ADDR_W{1'b0}}),
    .o_reg_rdata        (reg_rdata),
    // DFI initialization and update interfaces
    .o_dfi_init_start   (dfi_init_start),
    .i_dfi_init_complete(dfi_init_complete),
    .i_dfi_phyupd_req   (1'b0),
    .i_dfi_phyupd_type  (2'b00),
    .o_dfi_phyupd_ack   (dfi_phyupd_ack),
    .o_dfi_ctrlupd_req  (dfi_ctrlupd_req),
    .i_dfi_ctrlupd_ack  (dfi_ctrlupd_ack),
    .i_ctrlupd_tmo      (1'b0),
    // Maintenance request port of the scheduler
    .o_mnt_valid        (mnt_valid),
    .o_mnt_cmd          (mnt_cmd),
    .o_mnt_urgent       (mnt_urgent),
    .i_mnt_ack          (mnt_ack),
    // Command observation
    .i_row_srx          (1'b0),
    .i_row_ref          (1'b0),
    .i_row_rank         (2'b00),
    .i_col_valid        (1'b0),
    .i_rank_pd_sr       ({NUM_RANKS{1'b0}}),
    // MPR read
    .o_mpr_rd_valid     (mpr_rd_valid),
    .o_mpr_rd_cmd       (mpr_rd_cmd),
    .i_mpr_rd_ack       (mpr_rd_ack),
    .i_dfi_rddata       ({DFI_DATA_W{1'b0}}),
    .i_dfi_rddata_valid ({DFI_PHASES{1'b0}}),
    .o_refresh_hold     (refresh_hold),
    .o_mpr_rd_window    (mpr_rd_window),
    // Levels to the DFI command stage
    .o_reset_n          (reset_n),
    .o_cke              (cke),
    // Status
    .o_halt             (halt),
    .o_init_done        (init_done),
    .o_irq_init_done    (irq_init_done)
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
      ctrl_name[0] = "o_dfi_init_start";
      ctrl_name[1] = "o_dfi_phyupd_ack";
      ctrl_name[2] = "o_dfi_ctrlupd_req";
      ctrl_name[3] = "o_mnt_valid";
      ctrl_name[4] = "o_mnt_urgent";
      ctrl_name[5] = "o_mpr_rd_valid";
      ctrl_name[6] = "o_refresh_hold";
      ctrl_name[7] = "o_mpr_rd_window";
      ctrl_name[8] = "o_reset_n";
      ctrl_name[9] = "o_cke[0]";
      ctrl_name[10] = "o_halt";
      ctrl_name[11] = "o_init_done";
      ctrl_name[12] = "o_irq_init_done";
      data_name[0] = "o_reg_rdata";
      data_name[1] = "o_mnt_cmd";
      data_name[2] = "o_mpr_rd_cmd";
    end
  endtask

  task automatic bench_sample;
    begin
      note_ctrl(0, xbits(dfi_init_start, 1));
      note_ctrl(1, xbits(dfi_phyupd_ack, 1));
      note_ctrl(2, xbits(dfi_ctrlupd_req, 1));
      note_ctrl(3, xbits(mnt_valid, 1));
      note_ctrl(4, xbits(mnt_urgent, 1));
      note_ctrl(5, xbits(mpr_rd_valid, 1));
      note_ctrl(6, xbits(refresh_hold, 1));
      note_ctrl(7, xbits(mpr_rd_window, 1));
      note_ctrl(8, xbits(reset_n, 1));
      note_ctrl(9, xbits(cke[0], 1));
      note_ctrl(10, xbits(halt, 1));
      note_ctrl(11, xbits(init_done, 1));
      note_ctrl(12, xbits(irq_init_done, 1));
      note_data(0, xbits(reg_rdata, REG_DATA_W));
      note_data(1, xbits(mnt_cmd, ROW_CMD_W));
      note_data(2, xbits(mpr_rd_cmd, COL_CMD_W));
    end
  endtask

  task automatic bench_cycle(input integer n);
    begin
    end
  endtask

  task automatic bench_report;
    begin
      $display("XCHECK o_dfi_init_start=%b o_reset_n=%b o_cke=%b o_init_done=%b at the end",
               dfi_init_start, reset_n, cke, init_done);
    end
  endtask

endmodule
