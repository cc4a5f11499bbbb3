// ard_dfi_seq: DFI sequencer: PHY initialization handshake and the register-programmed DRAM
// initialization list (ard_dfi_seq_list, registers in ard_dfi_seq_regs), software mode-register
// writes and the maintenance requests (ard_dfi_seq_mnt), PHY / controller update handshakes
// (ard_dfi_seq_upd) and the MPR read (ard_dfi_seq_mpr); doc/units/safety.rst.
// Function: after reset dfi_init_start until dfi_init_complete, then the 16-step list from step
// 0: RESET_n and CKE levels, waits, MRS and RDIMM control words per rank of a mask, ZQCL, DFI
// handshakes. init_skip ends the list at a step boundary, INIT_CTRL.start restarts it; queue
// issue is held until it is done. After it, INIT_CTRL.mrs issues MRS_CMD (INIT_STATUS.mrs_ack)
// and INIT_CTRL.mpr runs an MPR read. Per channel (CFG.NUM_CH): a maintenance port and an update
// engine, whose holds reach that channel only; a list command goes to every channel and ends
// when all have acknowledged it; a software MRS goes to the channels of MRS_CMD[29:28] (0: all).
// At DDR5 the MRS steps are MRW, ZQCL and CKE steps end at once, and an MPR read is refused
// (INIT_STATUS.mpr_refused).
// Latency: a step takes one fetch cycle plus its own time; a maintenance command is requested
// in the cycle after the step is fetched.
// Handshakes: maintenance valid/ack per channel (valid and command held until ack, valid low
// in the cycle after); DFI init_start/init_complete; register write stream and read mux.
module ard_dfi_seq
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_safety_regs_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  // Configuration (init_skip, rank_en, DFI latencies; tMOD and tRFC for the MPR read)
  input  dfi_cfg_t                 i_dfi,
  input  tim_cfg_t                 i_tim,
  // Register write stream and read multiplexer
  input  logic                     i_reg_wr_valid,
  input  reg_addr_t                i_reg_wr_addr,
  input  reg_data_t                i_reg_wr_data,
  input  reg_strb_t                i_reg_wr_strb,
  input  reg_addr_t                i_ureg_addr,
  output reg_data_t                o_reg_rdata,
  // DFI initialization interface (one) and update interfaces (one per channel)
  output logic                     o_dfi_init_start,
  input  logic                     i_dfi_init_complete,
  input  logic [CFG.NUM_CH-1:0]    i_dfi_phyupd_req,
  input  logic [CFG.NUM_CH-1:0][1:0] i_dfi_phyupd_type,
  output logic [CFG.NUM_CH-1:0]    o_dfi_phyupd_ack,
  output logic [CFG.NUM_CH-1:0]    o_dfi_ctrlupd_req,
  input  logic [CFG.NUM_CH-1:0]    i_dfi_ctrlupd_ack,
  input  logic [CFG.NUM_CH-1:0]    i_ctrlupd_tmo,    // supervisor: ctrlupd_ack timeout
  // Maintenance request port of each channel's scheduler (requester MNT_DFI_SEQ)
  output logic [CFG.NUM_CH-1:0]    o_mnt_valid,
  output row_cmd_t [CFG.NUM_CH-1:0] o_mnt_cmd,
  output logic [CFG.NUM_CH-1:0]    o_mnt_urgent,
  input  logic [CFG.NUM_CH-1:0]    i_mnt_ack,
  // Command observation (the schedulers' registered outputs; REF and its rank: channel 0)
  input  logic [CFG.NUM_CH-1:0]    i_row_srx,        // SRX in the row slot
  input  logic                     i_row_ref,        // REF in channel 0's row slot
  input  logic [RANK_W-1:0]        i_row_rank,       // rank of channel 0's row-slot command
  input  logic [CFG.NUM_CH-1:0]    i_col_valid,      // column command in the column slot
  // Refresh manager of each channel: ranks in power-down or self-refresh (no PREA before a PHY
  // update: every bank is closed, and the rank takes no command until its exit)
  input  logic [CFG.NUM_CH-1:0][CFG.NUM_RANKS-1:0] i_rank_pd_sr,
  // MPR read (DDR4, channel 0): RD to the DFI command stage, read data
  output logic                     o_mpr_rd_valid,
  output col_cmd_t                 o_mpr_rd_cmd,
  input  logic                     i_mpr_rd_ack,     // the RD is in the DFI command stage
  input  logic [CFG.DFI_DATA_W-1:0] i_dfi_rddata,
  input  logic [DFI_PHASES-1:0]    i_dfi_rddata_valid,
  output logic [CFG.NUM_CH-1:0]    o_refresh_hold,   // hold the refresh manager's requests
  output logic                     o_mpr_rd_window,  // read data valid is the MPR read's
  // Levels to the DFI command stages
  output logic                     o_reset_n,
  output logic [CFG.NUM_RANKS-1:0] o_cke,
  // Status
  output logic [CFG.NUM_CH-1:0]    o_halt,           // hold queue issue of each channel
  output logic                     o_init_done,      // list done or skipped
  output logic                     o_irq_init_done   // pulse: the list is done or skipped
);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_dfi_seq: unsupported configuration");
  end

  localparam int unsigned NR = CFG.NUM_RANKS;
  localparam int unsigned NCH = CFG.NUM_CH;
  localparam bit DDR5 = (CFG.PROTO == PROTO_DDR5);
  localparam int unsigned STEP_W = $clog2(INIT_STEPS);
  localparam int unsigned OP_W = 13;  // stored INIT_STEP_OP bits [12:0]
  localparam int unsigned ARG_W = 24;  // stored INIT_STEP_ARG bits [23:0]
  // Stored MRS_CMD bits: [25:0], and the channel mask [29:28] with more than one channel.
  localparam int unsigned MRS_W = (NCH > 1) ? (MRS_CMD_CH_LSB + MAX_CH) : 26;
  localparam int unsigned MPR_W = 26;  // stored MPR_CMD bits [25:0]

  // ---------------------------------------------------------------------------------------------
  // Registers: the list, MRS_CMD, MPR_CMD, UPD_CTRL, CTRLUPD_INTERVAL; read multiplexer
  // ---------------------------------------------------------------------------------------------
  logic [INIT_STEPS-1:0][OP_W-1:0]  step_op;
  logic [INIT_STEPS-1:0][ARG_W-1:0] step_arg;
  logic [MRS_W-1:0]                 mrs_cmd;
  logic [MPR_W-1:0]                 mpr_cmd;
  logic [4:0]                       upd_ctrl;
  logic [31:0]                      ctrlupd_intv;
  logic                             start_cmd;
  logic                             mrs_start;
  logic                             mpr_start;
  reg_data_t                        init_status;
  reg_data_t                        mpr_data;

  ard_dfi_seq_regs #(
    .STEP_W(STEP_W),
    .OP_W  (OP_W),
    .ARG_W (ARG_W),
    .MRS_W (MRS_W),
    .MPR_W (MPR_W)
  ) u_regs (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_reg_wr_valid (i_reg_wr_valid),
    .i_reg_wr_addr  (i_reg_wr_addr),
    .i_reg_wr_data  (i_reg_wr_data),
    .i_reg_wr_strb  (i_reg_wr_strb),
    .i_ureg_addr    (i_ureg_addr),
    .o_reg_rdata    (o_reg_rdata),
    .i_init_status  (init_status),
    .i_mpr_data     (mpr_data),
    .o_step_op      (step_op),
    .o_step_arg     (step_arg),
    .o_mrs_cmd      (mrs_cmd),
    .o_mpr_cmd      (mpr_cmd),
    .o_upd_ctrl     (upd_ctrl),
    .o_ctrlupd_intv (ctrlupd_intv),
    .o_start        (start_cmd),
    .o_mrs          (mrs_start),
    .o_mpr          (mpr_start)
  );

  // ---------------------------------------------------------------------------------------------
  // Initialization list
  // ---------------------------------------------------------------------------------------------
  logic [NR-1:0]     populated;
  logic              done;
  logic              done_pulse;
  logic              skipped;
  logic              phy_done;
  logic [STEP_W-1:0] step;
  logic              reset_n;
  logic [NR-1:0]     cke;
  logic              list_mnt_req;
  logic [RANK_W-1:0] list_rank;
  init_op_e          list_op;
  logic [2:0]        list_mr;
  logic [17:0]       list_arg;
  logic              mnt_ack_list;   // every channel has acknowledged the step's rank

  assign populated = i_dfi.rank_en[NR-1:0];

  ard_dfi_seq_list #(
    .DDR5  (DDR5),
    .NR    (NR),
    .STEP_W(STEP_W),
    .OP_W  (OP_W),
    .ARG_W (ARG_W)
  ) u_list (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_populated     (populated),
    .i_skip          (i_dfi.init_skip),
    .i_start         (start_cmd),
    .i_step_op       (step_op),
    .i_step_arg      (step_arg),
    .o_init_start    (o_dfi_init_start),
    .i_init_complete (i_dfi_init_complete),
    .o_mnt_req       (list_mnt_req),
    .o_mnt_rank      (list_rank),
    .o_op            (list_op),
    .o_op_mr         (list_mr),
    .o_arg           (list_arg),
    .i_mnt_ack       (mnt_ack_list),
    .o_reset_n       (reset_n),
    .o_cke           (cke),
    .o_done          (done),
    .o_done_pulse    (done_pulse),
    .o_skipped       (skipped),
    .o_phy_done      (phy_done),
    .o_step          (step)
  );

  // ---------------------------------------------------------------------------------------------
  // Software MRS: the channels of MRS_CMD's mask (0: every channel), taken when no software MRS
  // is in progress on any channel
  // ---------------------------------------------------------------------------------------------
  logic [NCH-1:0] mrs_busy_ch;
  logic [NCH-1:0] mrs_ack_ch;
  logic [NCH-1:0] mrs_refused_ch;
  logic [NCH-1:0] mrs_sel;        // channels of the MRS_CMD in the register
  logic [NCH-1:0] mrs_sel_r;      // channels of the last accepted software MRS
  logic [NCH-1:0] mrs_start_ch;
  logic           mrs_busy;
  logic           mrs_ack;
  logic           mrs_refused;

  if (NCH > 1) begin : g_mrs_mask
    logic [NCH-1:0] mask;
    assign mask    = mrs_cmd[MRS_CMD_CH_LSB+:NCH];
    assign mrs_sel = (mask == '0) ? '1 : mask;
  end else begin : g_mrs_one
    assign mrs_sel = 1'b1;
  end

  assign mrs_busy     = |mrs_busy_ch;
  assign mrs_start_ch = (mrs_start && !mrs_busy) ? mrs_sel : '0;
  assign mrs_ack      = ((mrs_ack_ch | ~mrs_sel_r) == '1);
  assign mrs_refused  = |mrs_refused_ch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mrs_sel_r <= '1;
    end else if (mrs_start && !mrs_busy) begin
      mrs_sel_r <= mrs_sel;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // MPR read (DDR4, channel 0): after done, with no software MRS pending; it waits for updates
  // to end and keeps new ones from starting (the update engines' enable is low while it is
  // busy). At DDR5 a start is refused (INIT_STATUS.mpr_refused until the next start).
  // ---------------------------------------------------------------------------------------------
  logic [NCH-1:0]    upd_hold;
  // verilator lint_off UNUSEDSIGNAL
  // (the MPR read runs on channel 0 and waits for that channel's safe point)
  logic [NCH-1:0]    upd_safe;
  // verilator lint_on UNUSEDSIGNAL
  logic [NCH-1:0]    phyupd_active;
  logic [NCH-1:0]    ctrlupd_active;
  logic              mpr_busy;
  logic              mpr_hold;
  logic              mpr_mnt_req;
  logic [17:0]       mpr_mnt_op;
  logic [RANK_W-1:0] mpr_mnt_rank;
  logic              mnt_ack_mpr;
  logic              mpr_mode;
  logic              mpr_refused_r;

  ard_dfi_seq_mpr #(
    .CFG(CFG)
  ) u_mpr (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_tim              (i_tim),
    .i_mpr_cmd          (mpr_cmd),
    .i_start            (mpr_start && !DDR5),
    .i_enable           (done && !mrs_busy),
    .i_upd_busy         (|upd_hold),
    .i_safe             (upd_safe[0]),
    .i_row_ref          (i_row_ref),
    .i_row_rank         (i_row_rank),
    .o_mnt_req          (mpr_mnt_req),
    .o_mnt_op           (mpr_mnt_op),
    .o_mnt_rank         (mpr_mnt_rank),
    .i_mnt_ack          (mnt_ack_mpr),
    .o_rd_valid         (o_mpr_rd_valid),
    .o_rd_cmd           (o_mpr_rd_cmd),
    .i_rd_ack           (i_mpr_rd_ack),
    .i_dfi_rddata       (i_dfi_rddata),
    .i_dfi_rddata_valid (i_dfi_rddata_valid),
    .o_busy             (mpr_busy),
    .o_hold             (mpr_hold),
    .o_mode             (mpr_mode),
    .o_rd_window        (o_mpr_rd_window),
    .o_data             (mpr_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mpr_refused_r <= 1'b0;
    end else if (mpr_start) begin
      mpr_refused_r <= DDR5;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Command steps of the list: to every channel; the step's rank is acknowledged to the list
  // when every channel has acknowledged it (a channel that has answered asks no more meanwhile)
  // ---------------------------------------------------------------------------------------------
  logic [NCH-1:0] list_ack_ch;
  logic [NCH-1:0] list_acked_r;
  logic [NCH-1:0] list_req_ch;
  logic [NCH-1:0] mpr_ack_ch;

  assign list_req_ch  = list_mnt_req ? ~list_acked_r : '0;
  assign mnt_ack_list = list_mnt_req && ((list_acked_r | list_ack_ch) == '1);
  assign mnt_ack_mpr  = |mpr_ack_ch;  // only channel 0 is asked

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_acked_r <= '0;
    end else if (mnt_ack_list) begin
      list_acked_r <= '0;
    end else begin
      list_acked_r <= list_acked_r | list_ack_ch;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Per channel: PHY and controller updates, maintenance requests (list, update PREA, MPR MRS
  // on channel 0, software MRS)
  // ---------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NCH; c++) begin : g_ch
    logic upd_prea_req;
    logic upd_prea_done;

    ard_dfi_seq_upd #(
      .CFG(CFG)
    ) u_upd (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_dfi              (i_dfi),
      .i_prea_type        (upd_ctrl[UPD_CTRL_PREA_LSB+:4]),
      .i_upd_srx          (upd_ctrl[UPD_CTRL_SRX_BIT]),
      .i_ctrlupd_interval (ctrlupd_intv),
      .i_enable           (done && !mrs_busy && !mpr_busy),
      .i_row_srx          (i_row_srx[c]),
      .i_col_valid        (i_col_valid[c]),
      .i_dfi_phyupd_req   (i_dfi_phyupd_req[c]),
      .i_dfi_phyupd_type  (i_dfi_phyupd_type[c]),
      .o_dfi_phyupd_ack   (o_dfi_phyupd_ack[c]),
      .o_dfi_ctrlupd_req  (o_dfi_ctrlupd_req[c]),
      .i_dfi_ctrlupd_ack  (i_dfi_ctrlupd_ack[c]),
      .i_ctrlupd_tmo      (i_ctrlupd_tmo[c]),
      .o_prea_req         (upd_prea_req),
      .i_prea_done        (upd_prea_done),
      .o_hold             (upd_hold[c]),
      .o_safe             (upd_safe[c]),
      .o_phyupd_active    (phyupd_active[c]),
      .o_ctrlupd_active   (ctrlupd_active[c])
    );

    ard_dfi_seq_mnt #(
      .CFG  (CFG),
      .NR   (NR),
      .MRS_W(MRS_W)
    ) u_mnt (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_populated  (populated),
      .i_rank_pd_sr (i_rank_pd_sr[c]),
      .i_done       (done),
      .i_upd_hold   (upd_hold[c]),
      .i_mpr_busy   (mpr_busy),
      .i_mrs_cmd    (mrs_cmd),
      .i_mrs_start  (mrs_start_ch[c]),
      .i_list_req   (list_req_ch[c]),
      .i_list_rank  (list_rank),
      .i_list_op    (list_op),
      .i_list_mr    (list_mr),
      .i_list_arg   (list_arg),
      .o_list_ack   (list_ack_ch[c]),
      .i_prea_req   (upd_prea_req),
      .o_prea_done  (upd_prea_done),
      .i_mpr_req    (mpr_mnt_req && (c == 0)),
      .i_mpr_op     (mpr_mnt_op),
      .i_mpr_rank   (mpr_mnt_rank),
      .o_mpr_ack    (mpr_ack_ch[c]),
      .o_mnt_valid  (o_mnt_valid[c]),
      .o_mnt_cmd    (o_mnt_cmd[c]),
      .o_mnt_urgent (o_mnt_urgent[c]),
      .i_mnt_ack    (i_mnt_ack[c]),
      .o_mrs_busy   (mrs_busy_ch[c]),
      .o_mrs_ack    (mrs_ack_ch[c]),
      .o_mrs_refused(mrs_refused_ch[c])
    );

    assign o_halt[c] = !done || upd_hold[c] || mpr_hold;
    // The refresh manager's maintenance requests wait while a rank is in MPR mode (the standard
    // allows only MRS, RD, WR and REF there) and from the start of the channel's PHY or
    // controller update to its end (the DFI update protocol allows no command while it is
    // acknowledged; the hold starts at the drain, so no REF of the refresh manager is in the
    // command pipeline at the acknowledge).
    assign o_refresh_hold[c] = mpr_mode || upd_hold[c];
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs and status
  // ---------------------------------------------------------------------------------------------
  logic irq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= done_pulse;
    end
  end

  assign o_reset_n        = reset_n;
  assign o_cke            = cke;
  assign o_init_done      = done;
  assign o_irq_init_done  = irq_r;

  always_comb begin
    init_status                                = '0;
    init_status[INIT_ST_DONE_BIT]              = done;
    init_status[INIT_ST_BUSY_BIT]              = !done;
    init_status[INIT_ST_SKIPPED_BIT]           = skipped;
    init_status[INIT_ST_PHY_BIT]               = phy_done;
    init_status[INIT_ST_STEP_LSB+:STEP_W]      = step;
    init_status[INIT_ST_MRS_BUSY_BIT]          = mrs_busy;
    init_status[INIT_ST_MRS_ACK_BIT]           = mrs_ack;
    init_status[INIT_ST_PHYUPD_BIT]            = |phyupd_active;
    init_status[INIT_ST_CTRLUPD_BIT]           = |ctrlupd_active;
    init_status[INIT_ST_RESET_N_BIT]           = reset_n;
    init_status[INIT_ST_MPR_BUSY_BIT]          = mpr_busy;
    init_status[INIT_ST_MPR_DONE_BIT]          = mpr_data[MPR_DATA_VALID_BIT];
    init_status[INIT_ST_MRS_REFUSED_BIT]       = mrs_refused;
    init_status[INIT_ST_CKE_LSB+:NR]           = cke;
    init_status[INIT_ST_MPR_REFUSED_BIT]       = mpr_refused_r;
  end

`ifndef SYNTHESIS
  // Queue issue is held until the list is done.
  a_halt_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !done |-> (o_halt == '1));
  // An MPR read holds issue while its rank is in MPR mode.
  a_halt_mpr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mpr_mode |-> (o_halt == '1));
  // A list step's rank is acknowledged once, after every channel has acknowledged it.
  a_list_ack_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((list_acked_r & list_ack_ch) == '0));
  // No MPR read at DDR5.
  if (DDR5) begin : g_ddr5_chk
    a_no_mpr_ddr5 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !mpr_busy);
  end
`endif

endmodule
