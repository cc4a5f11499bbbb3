// ard_model_pkg: DPI-C imports of the C++ transaction model (dv/model/ard_model.cpp): address
// map, RS codec (encode, syndromes, decoder and classification with marked devices, self-checks
// against the galois vectors), the decoder fields of an error-log record, and the memory model
// with its byte candidates. Lines and bursts are passed at the widest configuration's size (512
// and 576 bits); the model uses the low NUM_DQ x 8 and NUM_PINS x 8 bits.
package ard_model_pkg;

  typedef bit [511:0] model_line_t;
  typedef bit [575:0] model_burst_t;

  // Model error classes (as ard_pkg::err_class_e) and byte-check flags.
  localparam int MODEL_ERR_NONE = 0;
  localparam int MODEL_ERR_CE = 1;
  localparam int MODEL_ERR_ADDR = 2;
  localparam int MODEL_ERR_POISON = 3;
  localparam int MODEL_ERR_UE = 4;
  localparam int FLAG_ERR_OK = 1;  // an error response is acceptable for the byte
  localparam int FLAG_DATA_OK = 2;  // some data value is possible for the byte

  import "DPI-C" function void ard_model_init(
    input int num_dq,
    input int dev_w,
    input int num_ranks
  );
  import "DPI-C" function void ard_model_set_sel(
    input int line_bit,
    input int sel
  );
  import "DPI-C" function void ard_model_set_xor(
    input int which,
    input int mask
  );
  import "DPI-C" function void ard_model_set_window(
    input int base,
    input int limit
  );
  import "DPI-C" function void ard_model_set_fold(input int en);
  // Fail-safe of the specification (ard_model.h): entry at a fatal fault, response class of a
  // transaction (MODEL_FS_*), release by the software re-initialization.
  localparam int MODEL_FS_NORMAL = 0;
  localparam int MODEL_FS_EITHER = 1;
  localparam int MODEL_FS_SLVERR = 2;
  import "DPI-C" function void ard_model_failsafe_enter(
    input longint t_fault,
    input longint drain,
    input longint margin
  );
  import "DPI-C" function int ard_model_failsafe_resp(
    input longint t_acc,
    input longint t_resp
  );
  import "DPI-C" function void ard_model_failsafe_release(input longint t);
  import "DPI-C" function int ard_model_map(
    input longint axi_addr,
    output int line_addr
  );
  import "DPI-C" function void ard_model_encode(
    input model_line_t line,
    input int line_addr,
    input int poison,
    output model_burst_t burst
  );
  import "DPI-C" function void ard_model_syndromes(
    input model_burst_t burst,
    input int line_addr,
    output bit [63:0] syn
  );
  import "DPI-C" function int ard_model_classify(
    input model_burst_t burst,
    input int line_addr
  );
  // Marked devices applied by the model's decoder (bit k of valid: mark k; x8 uses mark 0).
  import "DPI-C" function void ard_model_set_marks(
    input int valid,
    input int dev0,
    input int dev1
  );
  // Device marking policy of the error log (threshold, no-margin enable, CE counters, marks):
  // ard_model_mark_ce returns 0 nothing, 1 device marked, 2 mark refused (no margin without the
  // enable), 3 no free mark; ard_model_mark_sw returns 1 when a DEV_MARK write is taken.
  import "DPI-C" function void ard_model_mark_cfg(
    input int threshold,
    input int nomargin_en
  );
  import "DPI-C" function int ard_model_mark_ce(
    input int rank,
    input int dev
  );
  import "DPI-C" function int ard_model_mark_sw(input int bits);
  import "DPI-C" function void ard_model_mark_clear_counters();
  import "DPI-C" function void ard_model_mark_clear_refused();
  import "DPI-C" function int ard_model_mark_bits();
  import "DPI-C" function int ard_model_mark_margin();
  import "DPI-C" function int ard_model_mark_counter(
    input int rank,
    input int dev
  );
  import "DPI-C" function int ard_model_mark_refused(
    output int dev,
    output int rank,
    output int count
  );
  // Class of a received burst read at line_addr with the model's marks; line gets the data
  // delivered (corrected for CLEAN and CE), addr_rx the reconstructed received address.
  import "DPI-C" function int ard_model_decode(
    input model_burst_t burst,
    input int line_addr,
    output model_line_t line,
    output int addr_rx
  );
  // Decoder fields of the error-log record of a received burst read at line_addr with the
  // model's marks: class (returned), reconstructed address, device of the located errors (CE;
  // else -1), corrected code positions (bit p: position p), syndromes ([7:0] S1) and the number
  // of located errors outside the erasures.
  import "DPI-C" function int ard_model_decode_rec(
    input model_burst_t burst,
    input int line_addr,
    output int addr_rx,
    output int err_dev,
    output bit [95:0] pos,
    output bit [63:0] syn,
    output int num_located
  );
  import "DPI-C" function void ard_model_extract(
    input model_burst_t burst,
    output model_line_t line
  );
  import "DPI-C" function void ard_model_preload(
    input int line_addr,
    input model_line_t line
  );
  import "DPI-C" function int ard_model_wr_begin(input longint t);
  import "DPI-C" function void ard_model_wr_touch(
    input int h,
    input int line_addr
  );
  import "DPI-C" function void ard_model_wr_byte(
    input int h,
    input int line_addr,
    input int offs,
    input int val
  );
  import "DPI-C" function void ard_model_wr_poison(
    input int h,
    input int line_addr
  );
  import "DPI-C" function void ard_model_wr_end(
    input int h,
    input longint t,
    input int definite
  );
  import "DPI-C" function void ard_model_abandon_open(input longint t);
  // Exclusive accesses: answers of ard_model_excl_write.
  localparam int MODEL_EXCL_FAIL = 0;  // OKAY: a write was certainly ordered in between
  localparam int MODEL_EXCL_PASS = 1;  // EXOKAY: no write can have been ordered in between
  localparam int MODEL_EXCL_EITHER = 2;  // the order is not known from the AXI handshakes
  import "DPI-C" function void ard_model_excl_init(input int entries);
  import "DPI-C" function void ard_model_excl_read(
    input int port,
    input int id,
    input longint addr,
    input int size,
    input int len,
    input longint t_ar,
    input longint t_r
  );
  import "DPI-C" function int ard_model_excl_write(
    input int port,
    input int id,
    input longint addr,
    input int size,
    input int len,
    input int h,
    input longint t_aw,
    input longint t_b
  );
  import "DPI-C" function int ard_model_check_byte(
    input int line_addr,
    input int offs,
    input int val,
    input longint t_ar,
    input longint t_now,
    output int flags
  );
  import "DPI-C" function int ard_model_expect_byte(
    input int line_addr,
    input int offs,
    input longint t_ar,
    input longint t_now
  );
  import "DPI-C" function void ard_model_dump_byte(
    input int line_addr,
    input int offs
  );
  import "DPI-C" function int ard_model_num_lines();
  import "DPI-C" function int ard_model_line_at(input int i);
  import "DPI-C" function int ard_model_rs_selfcheck(
    input string path,
    input int num_dq
  );
  import "DPI-C" function int ard_model_dec_selfcheck(
    input string path,
    input int num_dq,
    input int dev_w
  );

  // DDR5 codeword (server-ddr5) self-check of the model against the galois vector file, and
  // the model's subchannel of a line index.
  import "DPI-C" function int ard_model_ddr5_selfcheck(input string path);
  import "DPI-C" function int ard_model_ddr5_subch(
    input longint line_index,
    input int sel,
    input longint xor_mask
  );

  // DDR5 address map and two-codeword line (server-ddr5): line address of an AXI address (-1
  // outside the map), check symbols of both halves, decoding of both halves and the line's
  // class, and the model's self-test of both.
  typedef bit [127:0] model_ddr5_check_t;
  import "DPI-C" function int ard_model_ddr5_map(
    input longint axi_addr,
    input int sel,
    input int hash
  );
  import "DPI-C" function void ard_model_ddr5_encode(
    input model_line_t line,
    input int line_addr,
    input int poison,
    output model_ddr5_check_t check
  );
  import "DPI-C" function int ard_model_ddr5_decode(
    input model_line_t line,
    input model_ddr5_check_t check,
    input int line_addr,
    input int mvalid,
    input int mdev0,
    input int mdev1,
    output int cls0,
    output int cls1
  );
  import "DPI-C" function int ard_model_ddr5_line_selftest();
  // Server-ddr5 memory model: 64-byte lines, ard_model_map by the DDR5 map (line addresses in
  // the ddr5_line_addr_t layout) with its subchannel select bit and hash mask.
  import "DPI-C" function void ard_model_init_ddr5(input int num_ranks);
  import "DPI-C" function void ard_model_ddr5_set_map(
    input int sel,
    input int hash
  );
endpackage
