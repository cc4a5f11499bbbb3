// tb_ecc_dec_pkg: the classes of the decoder unit testbench (one per file).
package tb_ecc_dec_pkg;
  `include "ecc_dec_vec.svh"
  `include "ecc_dec_driver.svh"
  `include "ecc_dec_checker.svh"
  `include "ecc_dec_env.svh"
endpackage
