// wrrd5_tb_pkg: the classes of the write-path and read-return-path unit testbench at server-ddr5
// (one per file) and the DPI-C functions of its reference: the C++ model's DDR5 encoder and
// decoder (ard::Ddr5Codec through the entry points of dv/unit/dpath5/dpath5_model.cpp).
package wrrd5_tb_pkg;
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_ddr5_pkg::*;

  // Expected BL16 burst (bit beat * 40 + pin) of a line written at the fold addresses addr0 /
  // addr1 (ddr5_line_addr_t, half bit 0; they differ only under an address injection).
  import "DPI-C" function void dpath5_encode(
    input bit [511:0] line,
    input int addr0,
    input int addr1,
    input int poison,
    input int fold_en,
    output bit [639:0] burst
  );
  // Expected decode of a received burst read at fold address addr; returns the line's class.
  import "DPI-C" function int dpath5_decode(
    input bit [639:0] burst,
    input int addr,
    input int fold_en,
    input int mvalid,
    input int mdev0,
    input int mdev1,
    output bit [511:0] line,
    output bit [127:0] syn,
    output int cls0,
    output int cls1,
    output int worse,
    output int addr_rx0,
    output int addr_rx1,
    output int dev0,
    output int dev1,
    output bit [75:0] pos0,
    output bit [75:0] pos1
  );

  typedef virtual wrrd5_if vif_t;

  localparam int unsigned PAIR_W = 80;  // two beats of 40 pins on one DFI phase
  localparam int unsigned BURST_PHASES = 8;  // BL16 over 8 phases
  localparam int unsigned NUM_DEV = 10;  // x4 devices of a 40-pin subchannel
  localparam int unsigned WBUF_DEPTH = 32;  // write-buffer rows of CFG_SERVER_DDR5_CTRL
  localparam int unsigned RQ_DEPTH = 32;  // read-queue entries
  localparam int NUM_FAULTS = 8;  // read fault kinds (wrrd5_rd)
  localparam int unsigned RDEN_HISTORY = 16;  // cycles of ard_rdret_rden_ddr5's delay line

  // The fold layout of half 0 of a controller line address, as the model takes it.
  function automatic int fold0(line_addr_t a);
    return int'(d5_fold_addr(a, 1'b0));
  endfunction

  function automatic bit [63:0] byte_par(bit [511:0] d);
    bit [63:0] p;
    for (int k = 0; k < 64; k++) p[k] = ^d[8*k+:8];
    return p;
  endfunction

  `include "wrrd5_round.svh"
  `include "wrrd5_wr.svh"
  `include "wrrd5_req.svh"
  `include "wrrd5_rd.svh"
  `include "wrrd5_dfi.svh"
  `include "wrrd5_sb.svh"
  `include "wrrd5_env.svh"
endpackage
