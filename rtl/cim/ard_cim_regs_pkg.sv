// ard_cim_regs_pkg: registers owned by the command integrity monitor and the alert recovery
// (ard_cim): addresses, fields, access types and reset values (doc/registers.rst).
// Function: constants and functions only. The register file refuses or accepts an access by
// cim_reg_access; ard_cim decodes the register write stream and returns read data for its
// addresses (zero for any other address). Addresses of this unit: 0x8C0-0x8FC, 0x900-0x93C.
package ard_cim_regs_pkg;

  import ard_pkg::*;
  import ard_csr_pkg::*;

  localparam reg_addr_t REG_CIM_CTRL = 12'h8C0;  // RW  checking, blocking, recovery
  localparam reg_addr_t REG_CIM_STATUS = 12'h8C4;  // W1C sticky events
  localparam reg_addr_t REG_CIM_VIOL_INFO = 12'h8C8;  // RO  first violation since VIOL clear
  localparam reg_addr_t REG_CIM_VIOL_ADDR = 12'h8CC;  // RO  its address (line-address layout)
  localparam reg_addr_t REG_CIM_VIOL_COUNT = 12'h8D0;  // RO  violations (saturating)
  localparam reg_addr_t REG_CIM_BLOCK_COUNT = 12'h8D4;  // RO  blocked commands (saturating)
  localparam reg_addr_t REG_CIM_STATE = 12'h8D8;  // RO  recovery state, history level
  localparam reg_addr_t REG_CIM_ALERT_WIN = 12'h8DC;  // RW  alert windows, pulse threshold
  localparam reg_addr_t REG_CIM_INJ_SEL = 12'h8E0;  // RW  injected command kind, count, field
  localparam reg_addr_t REG_CIM_INJ_XOR = 12'h8E4;  // RW  injected field pattern
  localparam reg_addr_t REG_ALERT_COUNT = 12'h900;  // RO  ALERT_n pulses
  localparam reg_addr_t REG_REPLAY_COUNT = 12'h904;  // RO  recoveries completed
  localparam reg_addr_t REG_ALERT_LIMIT = 12'h908;  // RW  consecutive recoveries: fatal
  localparam reg_addr_t REG_ALERT_TIMEOUT = 12'h90C;  // RW  cycles for ALERT_n to rise
  localparam reg_addr_t REG_ALERT_CRC_COUNT = 12'h910;  // RO  ALERT_n pulses taken as write CRC
  localparam reg_addr_t REG_REPLAY_WR_COUNT = 12'h914;  // RO  writes re-pended
  localparam reg_addr_t REG_REPLAY_MNT_COUNT = 12'h918;  // RO  REF/MRS/ZQ re-issued
  localparam reg_addr_t REG_REPLAY_GAP_COUNT = 12'h91C;  // RO  replay commands lost
  localparam reg_addr_t REG_ALERT_QUIET = 12'h920;  // RW  cycles that end a run of alerts

  // CIM_CTRL fields
  localparam int unsigned CIM_CTRL_CHECK_BIT = 0;  // flag violations
  localparam int unsigned CIM_CTRL_BLOCK_BIT = 1;  // turn a violating command into a deselect
  localparam int unsigned CIM_CTRL_REC_OFF_BIT = 2;  // no recovery on ALERT_n (count only)
  localparam int unsigned CIM_CTRL_PRE_IDLE_BIT = 3;  // flag a PRE to an idle bank

  // CIM_STATUS fields (W1C)
  localparam int unsigned CIM_ST_VIOL_BIT = 0;  // a violation was flagged
  localparam int unsigned CIM_ST_BLOCKED_BIT = 1;  // a command was blocked
  localparam int unsigned CIM_ST_TCOPY_PAR_BIT = 2;  // timing-copy parity error (fatal)
  localparam int unsigned CIM_ST_CA_ALERT_BIT = 3;  // ALERT_n pulse taken as CA parity
  localparam int unsigned CIM_ST_CRC_ALERT_BIT = 4;  // ALERT_n pulse taken as write CRC
  localparam int unsigned CIM_ST_GAP_BIT = 5;  // a window was not covered by the history
  localparam int unsigned CIM_ST_LIMIT_BIT = 6;  // consecutive recoveries beyond ALERT_LIMIT
  localparam int unsigned CIM_ST_TMO_BIT = 7;  // ALERT_n low beyond ALERT_TIMEOUT
  localparam int unsigned CIM_ST_VIOL_OVF_BIT = 8;  // a further violation after the first
  localparam int unsigned CIM_ST_INJ_DONE_BIT = 9;  // an injection was applied
  localparam int unsigned CIM_ST_NUM = 10;

  // CIM_VIOL_INFO fields: [3:0] command (cmd_e), [11:4] rule (cim_rule_e; DDR5: cim5_rule_e),
  // [13:12] rank, [19:16] bank {BG, BA} (DDR4), [21:20] phase, [22] column slot, [23] blocked,
  // [28:24] bank of the rank {BG2..BG0, BA1..BA0} (DDR5), [31] valid.
  localparam int unsigned VI_CMD_LSB = 0;
  localparam int unsigned VI_RULE_LSB = 4;
  localparam int unsigned VI_RANK_LSB = 12;
  localparam int unsigned VI_BANK_LSB = 16;
  localparam int unsigned VI_PHASE_LSB = 20;
  localparam int unsigned VI_COL_BIT = 22;
  localparam int unsigned VI_BLOCKED_BIT = 23;
  localparam int unsigned VI_D5_BANK_LSB = 24;
  localparam int unsigned VI_VALID_BIT = 31;

  // CIM_ALERT_WIN fields (controller cycles): [7:0] CA parity window, [15:8] write-CRC
  // window, [23:16] ALERT_n pulse length from which a pulse is a CA parity alert.
  localparam int unsigned AW_PAR_LSB = 0;
  localparam int unsigned AW_CRC_LSB = 8;
  localparam int unsigned AW_PW_LSB = 16;

  // CIM_INJ_SEL fields: [3:0] command kind (cmd_e) whose n-th occurrence is injected,
  // [11:4] n - 1, [14:12] field (cim_inj_field_e), [15] early: move the command
  // CIM_INJ_XOR[1:0] phases earlier instead of changing a field. The injection kind comes from
  // INJ_CTRL: monitor rule (field or early), CA parity (invert the parity of the command's
  // phase) or timing-copy parity (flip parity bit CIM_INJ_XOR[5:0] of the copy). A write to
  // INJ_CTRL or CIM_INJ_SEL restarts the count.
  localparam int unsigned IS_CMD_LSB = 0;
  localparam int unsigned IS_N_LSB = 4;
  localparam int unsigned IS_FIELD_LSB = 12;
  localparam int unsigned IS_EARLY_BIT = 15;

  // Violated rules (CIM_VIOL_INFO[11:4])
  typedef enum logic [7:0] {
    RULE_NONE       = 8'd0,
    RULE_ACT_OPEN   = 8'd1,   // ACT to an open bank
    RULE_COL_CLOSED = 8'd2,   // RD/WR to a closed bank
    RULE_COL_ROW    = 8'd3,   // RD/WR whose line lies in another row than the open one
    RULE_PRE_IDLE   = 8'd4,   // PRE to an idle bank (only with CIM_CTRL[3])
    RULE_IDLE_OPEN  = 8'd5,   // REF, MRS, ZQ or SRE with a bank open
    RULE_PD_STATE   = 8'd6,   // command in power-down, or PDX outside power-down
    RULE_SR_STATE   = 8'd7,   // command in self-refresh, or SRX outside self-refresh
    RULE_SAME_PHASE = 8'd8,   // two commands on one phase
    RULE_GEAR_DOWN  = 8'd9,   // command on an odd nCK in gear-down mode
    RULE_CMD_CODE   = 8'd10,  // command code not allowed in its slot
    RULE_RANK_EN    = 8'd11,  // command to a rank that is not populated
    RULE_TRCD       = 8'd16,
    RULE_TRP        = 8'd17,  // ACT, REF, MRS, ZQ, SRE after a precharge (auto-precharge too)
    RULE_TRAS       = 8'd18,
    RULE_TRC        = 8'd19,
    RULE_TRTP       = 8'd20,
    RULE_TWR        = 8'd21,
    RULE_TCCD_S     = 8'd22,
    RULE_TCCD_L     = 8'd23,
    RULE_TRRD_S     = 8'd24,
    RULE_TRRD_L     = 8'd25,
    RULE_TWTR_S     = 8'd26,
    RULE_TWTR_L     = 8'd27,
    RULE_TFAW       = 8'd28,
    RULE_TRFC       = 8'd29,
    RULE_TXP        = 8'd30,
    RULE_TXS        = 8'd31,
    RULE_TMRD       = 8'd32,
    RULE_TMOD       = 8'd33,
    RULE_TZQ        = 8'd34,
    RULE_BUS        = 8'd35,  // data-bus turnaround or rank switch
    RULE_TCKE       = 8'd36,
    RULE_PDEN       = 8'd37,  // power-down entry after a read or write burst
    RULE_PAIR       = 8'd38,  // row and column command of one cycle conflict
    RULE_MPR        = 8'd39,  // command not allowed in MPR mode, or MPR read with a bank open
    RULE_SRE_REF    = 8'd40,  // SRE without a REF since the last SRX
    RULE_SRX_REF    = 8'd41,  // ACT, RD or WR before the extra REFs of the 2x / 4x refresh mode
                              // after SRX
    RULE_TXSDLL     = 8'd42   // RD or RDA after SRX before the DLL has locked (tXSDLL)
  } cim_rule_e;

  // Fields an injection may change (CIM_INJ_SEL[14:12]); the pattern is CIM_INJ_XOR.
  typedef enum logic [2:0] {
    INJF_BA   = 3'd0,  // bank address
    INJF_BG   = 3'd1,  // bank group
    INJF_RANK = 3'd2,  // rank
    INJF_ROW  = 3'd3,  // row of an ACT, op code of an MRS, row of a column command's line
    INJF_COL  = 3'd4,  // column of a column command
    INJF_CMD  = 3'd5   // command code (XOR of the low bits, kept inside the slot's commands)
  } cim_inj_field_e;

  function automatic reg_access_e cim_reg_access(input reg_addr_t addr);
    reg_access_e acc;
    acc = ACC_NONE;
    if (addr[1:0] != 2'b00) begin
      acc = ACC_NONE;
    end else if ((addr == REG_CIM_VIOL_INFO) || (addr == REG_CIM_VIOL_ADDR) ||
                 (addr == REG_CIM_VIOL_COUNT) || (addr == REG_CIM_BLOCK_COUNT) ||
                 (addr == REG_CIM_STATE) || (addr == REG_ALERT_COUNT) ||
                 (addr == REG_REPLAY_COUNT) || (addr == REG_ALERT_CRC_COUNT) ||
                 (addr == REG_REPLAY_WR_COUNT) || (addr == REG_REPLAY_MNT_COUNT) ||
                 (addr == REG_REPLAY_GAP_COUNT)) begin
      acc = ACC_RO;
    end else if (addr == REG_CIM_STATUS) begin
      acc = ACC_W1C;
    end else if ((addr == REG_CIM_CTRL) || (addr == REG_ALERT_LIMIT) ||
                 (addr == REG_ALERT_TIMEOUT) || (addr == REG_CIM_ALERT_WIN) ||
                 (addr == REG_CIM_INJ_SEL) || (addr == REG_CIM_INJ_XOR) ||
                 (addr == REG_ALERT_QUIET)) begin
      acc = ACC_RW;
    end
    return acc;
  endfunction

  // Reset values. ALERT windows: see doc/units/cim.rst, "Alert window" (12 cycles back for a CA
  // parity alert, 16 for a write-CRC alert, a pulse of 12 cycles or more is CA parity).
  function automatic reg_data_t cim_reg_reset(input reg_addr_t addr);
    reg_data_t val;
    val = '0;
    unique case (addr)
      REG_CIM_CTRL:      val = 32'h0000_0001;  // checking on, blocking off, recovery on
      REG_CIM_ALERT_WIN: val = 32'h000C_100C;
      REG_ALERT_LIMIT:   val = 32'h0000_0010;  // 16 recoveries in a row: fatal
      REG_ALERT_TIMEOUT: val = 32'h0000_0400;  // cycles for ALERT_n to rise
      REG_ALERT_QUIET:   val = 32'h0000_1000;  // 4096 cycles without recovery end a run
      default:           val = '0;
    endcase
    return val;
  endfunction

endpackage
