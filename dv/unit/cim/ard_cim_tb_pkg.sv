// ard_cim_tb_pkg: classes of the command integrity monitor's unit testbench: the command item,
// the reference (on the DDR4 device model's checkers) and the independent command generator.
package ard_cim_tb_pkg;

  import ard_pkg::*;
  import ard_cim_regs_pkg::*;
  import ard_dfi_agent_pkg::*;

  `include "ard_cim_tb_cmd.svh"
  `include "ard_cim_tb_ref.svh"
  `include "ard_cim_tb_gen.svh"

endpackage
