// ard_cmd_path_syn: synthesis wrapper of the joined command path, for timing only.
// Function: the scheduler's output register with its address read by entry index
// (ard_sched_out), the command integrity monitor (ard_cim) and the DFI command stage
// (ard_dfi_cmd), connected as in ard_ddrc (the DFI sequencer's MPR read joins the column slot
// in front of the monitor; a WR that the monitor blocks drops its write data), so that the
// path from the output register through the address read, the monitor's checks, the CA parity
// and the deselect select into the DFI output register is timed in one run instead of per unit
// with 500 ps reserved on either side. It holds no logic of its own besides those two
// connection terms, which are the top level's; it is not instantiated in the design.
// Latency: as the three units. Handshakes: as the three units.
module ard_cmd_path_syn
  import ard_pkg::*;
  import ard_csr_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                                          i_clk,
  input  logic                                          i_rst_n,
  // Settings
  input  dfi_cfg_t                                      i_dfi,
  input  tim_cfg_t                                      i_tim,
  input  inject_cfg_t                                   i_inject,
  // Register bus of the monitor
  input  logic                                          i_reg_wr_valid,
  input  reg_addr_t                                     i_reg_wr_addr,
  input  reg_data_t                                     i_reg_wr_data,
  input  reg_strb_t                                     i_reg_wr_strb,
  input  reg_addr_t                                     i_ureg_addr,
  output reg_data_t                                     o_reg_rdata,
  // The scheduler's picks (into its output register) and the queues' stored addresses
  input  row_cmd_t                                      i_row_nxt,
  input  logic                                          i_row_from_q,
  input  logic                                          i_row_q_wr,
  input  logic [5:0]                                    i_row_qidx,
  input  col_cmd_t                                      i_col_nxt,
  input  line_addr_t [CFG.RDQ_DEPTH-1:0]                i_rq_addr,
  input  line_addr_t [CFG.WRQ_DEPTH-1:0]                i_wq_addr,
  output row_cmd_t                                      o_row_reg,
  output col_cmd_t                                      o_col_reg,
  // DFI sequencer's MPR read
  input  logic                                          i_seq_mpr_rd_valid,
  input  col_cmd_t                                      i_seq_mpr_rd_cmd,
  input  logic                                          i_seq_hold,
  output logic                                          o_seq_mpr_rd_ack,
  // Monitor: alert, recovery, faults
  input  logic [DFI_PHASES-1:0]                         i_dfi_alert_n,
  output logic                                          o_halt,
  output logic                                          o_mnt_valid,
  output row_cmd_t                                      o_mnt_cmd,
  output logic                                          o_mnt_urgent,
  input  logic                                          i_mnt_ack,
  output logic                                          o_wq_repend_valid,
  output logic [CFG.WQ_IDX_W-1:0]                       o_wq_repend_idx,
  output logic                                          o_wq_retire_hold,
  output logic [CFG.NUM_RANKS-1:0]                      o_ref_unsure,
  output logic                                          o_irq_alert,
  output logic                                          o_irq_cim,
  output logic                                          o_fault_ca_alert,
  output logic                                          o_fault_crc_alert,
  output logic                                          o_fault_cim_viol,
  output logic                                          o_fault_replay_gap,
  output logic                                          o_fault_alert_limit,
  output logic                                          o_fault_alert_tmo,
  output logic                                          o_fault_tim_copy_par,
  // DFI command stage
  input  logic [CFG.NUM_RANKS-1:0]                      i_cke,
  input  logic                                          i_reset_n,
  output logic [DFI_PHASES-1:0][DFI_ADDR_W-1:0]         o_dfi_address,
  output logic [DFI_PHASES-1:0][BA_W-1:0]               o_dfi_bank,
  output logic [DFI_PHASES-1:0][BG_W-1:0]               o_dfi_bg,
  output logic [DFI_PHASES-1:0]                         o_dfi_act_n,
  output logic [DFI_PHASES-1:0]                         o_dfi_ras_n,
  output logic [DFI_PHASES-1:0]                         o_dfi_cas_n,
  output logic [DFI_PHASES-1:0]                         o_dfi_we_n,
  output logic [DFI_PHASES-1:0][CFG.NUM_RANKS-1:0]      o_dfi_cs_n,
  output logic [DFI_PHASES-1:0][CFG.NUM_RANKS-1:0]      o_dfi_cke,
  output logic [DFI_PHASES-1:0][CFG.NUM_RANKS-1:0]      o_dfi_odt,
  output logic [DFI_PHASES-1:0]                         o_dfi_reset_n,
  output logic [DFI_PHASES-1:0]                         o_dfi_parity_in,
  output logic [DFI_PHASES-1:0]                         o_dfi_rddata_en,
  output logic [DFI_PHASES-1:0][CFG.NUM_RANKS-1:0]      o_dfi_rddata_cs_n,
  output logic [DFI_PHASES-1:0]                         o_wrdata_mask
);

  row_cmd_t              row_cmd;
  col_cmd_t              col_cmd;
  col_cmd_t              cim_in_col_cmd;
  row_cmd_t              cim_row_cmd;
  col_cmd_t              cim_col_cmd;
  logic [DFI_PHASES-1:0] cim_par_inv;

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_cmd_path_syn: unsupported configuration");
  end

  ard_sched_out #(
    .CFG(CFG)
  ) u_out (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_row_nxt    (i_row_nxt),
    .i_row_from_q (i_row_from_q),
    .i_row_q_wr   (i_row_q_wr),
    .i_row_qidx   (i_row_qidx),
    .i_col_nxt    (i_col_nxt),
    .i_rq_addr    (i_rq_addr),
    .i_wq_addr    (i_wq_addr),
    .o_row_reg    (o_row_reg),
    .o_col_reg    (o_col_reg),
    .o_row_cmd    (row_cmd),
    .o_col_cmd    (col_cmd)
  );

  // As in ard_ddrc: the MPR read takes a cycle without scheduler commands.
  assign o_seq_mpr_rd_ack = i_seq_mpr_rd_valid && !row_cmd.valid && !col_cmd.valid;
  assign cim_in_col_cmd   = o_seq_mpr_rd_ack ? i_seq_mpr_rd_cmd : col_cmd;

  ard_cim #(
    .CFG(CFG)
  ) u_cim (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_reg_wr_valid       (i_reg_wr_valid),
    .i_reg_wr_addr        (i_reg_wr_addr),
    .i_reg_wr_data        (i_reg_wr_data),
    .i_reg_wr_strb        (i_reg_wr_strb),
    .i_ureg_addr          (i_ureg_addr),
    .o_reg_rdata          (o_reg_rdata),
    .i_inject             (i_inject),
    .i_row_cmd            (row_cmd),
    .i_col_cmd            (cim_in_col_cmd),
    .i_col_seq            (o_seq_mpr_rd_ack),
    .i_seq_hold           (i_seq_hold),
    .o_row_cmd            (cim_row_cmd),
    .o_col_cmd            (cim_col_cmd),
    .o_par_inv            (cim_par_inv),
    .i_dfi_alert_n        (i_dfi_alert_n),
    .o_halt               (o_halt),
    .o_mnt_valid          (o_mnt_valid),
    .o_mnt_cmd            (o_mnt_cmd),
    .o_mnt_urgent         (o_mnt_urgent),
    .i_mnt_ack            (i_mnt_ack),
    .o_wq_repend_valid    (o_wq_repend_valid),
    .o_wq_repend_idx      (o_wq_repend_idx),
    .o_wq_retire_hold     (o_wq_retire_hold),
    .o_ref_unsure         (o_ref_unsure),
    .o_irq_alert          (o_irq_alert),
    .o_irq_cim            (o_irq_cim),
    .o_fault_ca_alert     (o_fault_ca_alert),
    .o_fault_crc_alert    (o_fault_crc_alert),
    .o_fault_cim_viol     (o_fault_cim_viol),
    .o_fault_replay_gap   (o_fault_replay_gap),
    .o_fault_alert_limit  (o_fault_alert_limit),
    .o_fault_alert_tmo    (o_fault_alert_tmo),
    .o_fault_tim_copy_par (o_fault_tim_copy_par)
  );

  ard_dfi_cmd #(
    .CFG(CFG)
  ) u_dfi_cmd (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_dfi             (i_dfi),
    .i_tim             (i_tim),
    .i_row_cmd         (cim_row_cmd),
    .i_col_cmd         (cim_col_cmd),
    .i_par_inv         (cim_par_inv),
    .i_wr_drop         (col_cmd.valid && is_wr_cmd(col_cmd.cmd) && !cim_col_cmd.valid),
    .i_wr_drop_phase   (col_cmd.phase),
    .i_cke             (i_cke),
    .i_reset_n         (i_reset_n),
    .o_dfi_address     (o_dfi_address),
    .o_dfi_bank        (o_dfi_bank),
    .o_dfi_bg          (o_dfi_bg),
    .o_dfi_act_n       (o_dfi_act_n),
    .o_dfi_ras_n       (o_dfi_ras_n),
    .o_dfi_cas_n       (o_dfi_cas_n),
    .o_dfi_we_n        (o_dfi_we_n),
    .o_dfi_cs_n        (o_dfi_cs_n),
    .o_dfi_cke         (o_dfi_cke),
    .o_dfi_odt         (o_dfi_odt),
    .o_dfi_reset_n     (o_dfi_reset_n),
    .o_dfi_parity_in   (o_dfi_parity_in),
    .o_dfi_rddata_en   (o_dfi_rddata_en),
    .o_dfi_rddata_cs_n (o_dfi_rddata_cs_n),
    .o_wrdata_mask     (o_wrdata_mask)
  );

endmodule
