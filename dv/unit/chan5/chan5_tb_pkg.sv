// chan5_tb_pkg: classes of the unit bench of the channel module's DDR5 parts: the DFI agent's
// DDR5 command decoder (ard_ddr5_decode, written from the DDR5 standard) and the scrub walk
// reference (chan5_walk_ref).
package chan5_tb_pkg;
  `include "agents/dfi/ard_ddr5_decode.svh"
  `include "unit/chan5/chan5_walk_ref.svh"
endpackage
