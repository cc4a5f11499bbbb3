// ard_cim_regs_pkg: registers owned by the command integrity monitor and the alert recovery
// (ard_cim): addresses, access types and reset values.
// Function: constants and functions only. The register file refuses or accepts an access by
// cim_reg_access; the owning unit decodes the register write stream and returns read data for
// its addresses (zero for any other address). Addresses free for this unit's registers:
// 0x8CC-0x8FC, 0x910-0x93C.
package ard_cim_regs_pkg;

  import ard_pkg::*;
  import ard_csr_pkg::*;

  localparam reg_addr_t REG_CIM_CTRL = 12'h8C0;
  localparam reg_addr_t REG_CIM_STATUS = 12'h8C4;
  localparam reg_addr_t REG_CIM_VIOL_INFO = 12'h8C8;
  localparam reg_addr_t REG_ALERT_COUNT = 12'h900;
  localparam reg_addr_t REG_REPLAY_COUNT = 12'h904;
  localparam reg_addr_t REG_ALERT_LIMIT = 12'h908;
  localparam reg_addr_t REG_ALERT_TIMEOUT = 12'h90C;

  function automatic reg_access_e cim_reg_access(input reg_addr_t addr);
    reg_access_e acc;
    acc = ACC_NONE;
    if (addr[1:0] != 2'b00) begin
      acc = ACC_NONE;
    end else if ((addr == REG_CIM_VIOL_INFO) || (addr == REG_ALERT_COUNT) ||
                 (addr == REG_REPLAY_COUNT)) begin
      acc = ACC_RO;
    end else if (addr == REG_CIM_STATUS) begin
      acc = ACC_W1C;
    end else if ((addr == REG_CIM_CTRL) || (addr == REG_ALERT_LIMIT) ||
                 (addr == REG_ALERT_TIMEOUT)) begin
      acc = ACC_RW;
    end
    return acc;
  endfunction

  function automatic reg_data_t cim_reg_reset(input reg_addr_t addr);
    reg_data_t val;
    val = '0;
    unique case (addr)
      REG_CIM_CTRL:      val = 32'h0000_0001;  // checking on, blocking off
      REG_ALERT_LIMIT:   val = 32'h0000_0010;  // 16 alerts in a row: fatal
      REG_ALERT_TIMEOUT: val = 32'h0000_0400;  // cycles for ALERT_n to rise
      default:           val = '0;
    endcase
    return val;
  endfunction

endpackage
