// cim5r_tb_pkg: classes of the unit bench of ard_cim at server-ddr5: the bench's own conversion
// between the DDR5 commands of the rules bench and the controller's generic commands, and the
// reference of the command history and the recovery sequence.
package cim5r_tb_pkg;

  import ard_pkg::*;
  import ard_ddr5_cmd_pkg::*;
  import cim5_tb_pkg::*;

  `include "cim5r_tb_conv.svh"
  `include "cim5r_tb_rec_ref.svh"

endpackage
