// ard_scrub_regs_pkg: registers owned by the scrub unit and the error log (ard_scrub,
// ard_errlog): addresses, access types and reset values.
// Function: constants and functions only. The register file refuses or accepts an access by
// scrub_reg_access; the owning unit decodes the register write stream and returns read data
// for its addresses (zero for any other address). Addresses free for this unit's registers:
// 0x848-0x87C, 0x894-0x89C, 0x8A4-0x8BC, 0x94C-0x9FC.
package ard_scrub_regs_pkg;

  import ard_pkg::*;
  import ard_csr_pkg::*;

  localparam reg_addr_t REG_ELOG_FIRST_ADDR = 12'h820;
  localparam reg_addr_t REG_ELOG_FIRST_SYN0 = 12'h824;
  localparam reg_addr_t REG_ELOG_FIRST_SYN1 = 12'h828;
  localparam reg_addr_t REG_ELOG_FIRST_INFO = 12'h82C;
  localparam reg_addr_t REG_ELOG_LAST_ADDR = 12'h830;
  localparam reg_addr_t REG_ELOG_LAST_SYN0 = 12'h834;
  localparam reg_addr_t REG_ELOG_LAST_SYN1 = 12'h838;
  localparam reg_addr_t REG_ELOG_LAST_INFO = 12'h83C;
  localparam reg_addr_t REG_ELOG_OVERFLOW = 12'h840;
  localparam reg_addr_t REG_ELOG_CTRL = 12'h844;
  localparam reg_addr_t REG_DEV_CE_BASE = 12'h880;  // 5 registers, 4 devices of 8 bits each
  localparam int unsigned DEV_CE_REGS = 5;
  localparam reg_addr_t REG_DEV_CE_LAST = REG_DEV_CE_BASE + reg_addr_t'(4 * (DEV_CE_REGS - 1));
  localparam reg_addr_t REG_DEV_MARK = 12'h8A0;
  localparam reg_addr_t REG_SCRUB_CTRL = 12'h940;
  localparam reg_addr_t REG_SCRUB_INTERVAL = 12'h944;
  localparam reg_addr_t REG_SCRUB_STATUS = 12'h948;

  function automatic reg_access_e scrub_reg_access(input reg_addr_t addr);
    reg_access_e acc;
    acc = ACC_NONE;
    if (addr[1:0] != 2'b00) begin
      acc = ACC_NONE;
    end else if (((addr >= REG_ELOG_FIRST_ADDR) && (addr <= REG_ELOG_OVERFLOW)) ||
                 ((addr >= REG_DEV_CE_BASE) && (addr <= REG_DEV_CE_LAST)) ||
                 (addr == REG_SCRUB_STATUS)) begin
      acc = ACC_RO;
    end else if (addr == REG_ELOG_CTRL) begin
      acc = ACC_WO;
    end else if ((addr == REG_DEV_MARK) || (addr == REG_SCRUB_CTRL) ||
                 (addr == REG_SCRUB_INTERVAL)) begin
      acc = ACC_RW;
    end
    return acc;
  endfunction

  function automatic reg_data_t scrub_reg_reset(input reg_addr_t addr);
    reg_data_t val;
    val = '0;
    if (addr == REG_SCRUB_INTERVAL) begin
      val = 32'h0001_0000;  // cycles between patrol-scrub reads
    end
    return val;
  endfunction

endpackage
