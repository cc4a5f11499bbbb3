// ard_refresh_regs_pkg: registers owned by the refresh and power manager (ard_refresh):
// addresses, access types and reset values. The refresh settings of REF_CTRL .. REF_SR_IDLE are
// configuration registers of the register file (ard_csr_pkg::ref_cfg_t); this package holds the
// unit's own status, command and further setting registers.
// Function: constants and functions only. The register file refuses or accepts an access by
// refresh_reg_access; the owning unit decodes the register write stream and returns read data
// for its addresses (zero for any other address). Addresses free for this unit's registers:
// 0x600-0x6FC.
package ard_refresh_regs_pkg;

  import ard_pkg::*;
  import ard_csr_pkg::*;

  // verilator lint_off UNUSEDSIGNAL
  // (no register of this unit is defined yet: the functions read no address bit)
  function automatic reg_access_e refresh_reg_access(input reg_addr_t addr);
    return ACC_NONE;
  endfunction

  function automatic reg_data_t refresh_reg_reset(input reg_addr_t addr);
    return '0;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
