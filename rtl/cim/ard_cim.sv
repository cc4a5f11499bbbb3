// ard_cim: command integrity monitor, CA parity injection and ALERT_n recovery.
// Function: checks the scheduler's row and column command of every cycle against its own shadow
// bank and rank state and its own timing counters (fed only from the commands it lets pass and
// from its parity-protected copy of the timing registers), flags each violation and, with
// blocking on, turns the command into a deselect; recovers from ALERT_n and from blocks (halt,
// wait, PREA of every rank, re-pend the writes and re-issue REF/MRS/ZQ of the alert window from
// a 16-entry command history); owns the CIM and alert registers; injects diagnostic faults.
// Latency: i_row_cmd / i_col_cmd to o_row_cmd / o_col_cmd and o_par_inv is combinational (a
// compare and a multiplexer in front of ard_dfi_cmd's output register); the shadow state of a
// command is visible to the checks of the next cycle. Register writes take effect in the cycle
// after the write pulse; o_reg_rdata is combinational from i_ureg_addr.
// Handshakes: MNT_RECOVERY request valid/ack (o_mnt_valid and o_mnt_cmd held until i_mnt_ack,
// valid dropped in the cycle after); o_halt is a level; o_wq_repend is a pulse with an index;
// o_wq_retire_hold is a level; the fault and interrupt outputs are one-cycle pulses.
module ard_cim
  import ard_pkg::*;
  import ard_csr_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  // Register write stream (every accepted APB write, one pulse) and unit read multiplexer
  input  logic                          i_reg_wr_valid,
  input  reg_addr_t                     i_reg_wr_addr,
  input  reg_data_t                     i_reg_wr_data,
  input  reg_strb_t                     i_reg_wr_strb,
  input  reg_addr_t                     i_ureg_addr,
  output reg_data_t                     o_reg_rdata,     // zero outside this unit's addresses
  // Diagnostic injection settings of the register file (INJ_CTRL)
  input  inject_cfg_t                   i_inject,
  // Commands from the scheduler (its registered outputs)
  input  row_cmd_t                      i_row_cmd,
  input  col_cmd_t                      i_col_cmd,
  // Final commands to ard_dfi_cmd (after injection and blocking) and CA parity inversion
  output row_cmd_t                      o_row_cmd,
  output col_cmd_t                      o_col_cmd,
  output logic     [DFI_PHASES-1:0]     o_par_inv,       // invert the CA parity of a phase
  // DFI ALERT_n, per phase (low: CA parity or write CRC error)
  input  logic     [DFI_PHASES-1:0]     i_dfi_alert_n,
  // Recovery: scheduler halt and the MNT_RECOVERY maintenance request
  output logic                          o_halt,          // no queue commands
  output logic                          o_mnt_valid,
  output row_cmd_t                      o_mnt_cmd,       // PREA, REF, MRS, ZQCS, ZQCL
  output logic                          o_mnt_urgent,
  input  logic                          i_mnt_ack,
  // Recovery: write queue
  output logic                          o_wq_repend_valid,  // entry back to pending
  output logic     [CFG.WQ_IDX_W-1:0]   o_wq_repend_idx,
  output logic                          o_wq_retire_hold,   // no write retires
  // Interrupt pulses (IRQ_ALERT: a recovery finished; IRQ_CIM: a violation)
  output logic                          o_irq_alert,
  output logic                          o_irq_cim,
  // Fault pulses (fault_src_t fields of the same names)
  output logic                          o_fault_ca_alert,
  output logic                          o_fault_crc_alert,
  output logic                          o_fault_cim_viol,
  output logic                          o_fault_replay_gap,
  output logic                          o_fault_alert_limit,
  output logic                          o_fault_alert_tmo,
  output logic                          o_fault_tim_copy_par
);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_cim: unsupported configuration");
  end

  // Interface placeholder: commands pass unchanged until the monitor body lands.
  assign o_reg_rdata          = '0;
  assign o_row_cmd            = i_row_cmd;
  assign o_col_cmd            = i_col_cmd;
  assign o_par_inv            = '0;
  assign o_halt               = 1'b0;
  assign o_mnt_valid          = 1'b0;
  assign o_mnt_cmd            = '0;
  assign o_mnt_urgent         = 1'b0;
  assign o_wq_repend_valid    = 1'b0;
  assign o_wq_repend_idx      = '0;
  assign o_wq_retire_hold     = 1'b0;
  assign o_irq_alert          = 1'b0;
  assign o_irq_cim            = 1'b0;
  assign o_fault_ca_alert     = 1'b0;
  assign o_fault_crc_alert    = 1'b0;
  assign o_fault_cim_viol     = 1'b0;
  assign o_fault_replay_gap   = 1'b0;
  assign o_fault_alert_limit  = 1'b0;
  assign o_fault_alert_tmo    = 1'b0;
  assign o_fault_tim_copy_par = 1'b0;

endmodule
