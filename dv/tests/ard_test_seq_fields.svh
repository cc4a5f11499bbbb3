// ard_test_seq_fields: the DFI sequencer's registers against the access rules of
// doc/registers.rst ("Bits without a field read 0 and ignore writes") and their reset values.
// MPR_DATA is read first, after reset from a random start state of every flop: it must read
// its reset value 0x00000000. Then each read-write register of the sequencer (MRS_CMD,
// UPD_CTRL, CTRLUPD_INTERVAL, MPR_CMD, the 16 INIT_STEP_OP and INIT_STEP_ARG) is written with
// all ones, with random values and with zeros, and must read back the written value under its
// fields (the register model's writable bits, typed from the document), 0 elsewhere; each is
// written back to its reset value at the end. No INIT_CTRL command is written, so nothing is
// issued; the list is done (init_skip) and does not run again.
class ard_test_seq_fields extends ard_test_seq_base;

  localparam int unsigned RANDOM_WRITES = 4;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  task check_reg(string name);
    int          i;
    bit [31:0]   w;
    bit [31:0]   v;
    bit [31:0]   m;
    bit [11:0]   a;
    i = env.regs.find_reg(name);
    if (i < 0) begin
      fail({"register ", name, " is not in the register model"});
      return;
    end
    a = env.regs.regs[i].addr;
    m = env.regs.regs[i].wmask;
    for (int k = 0; k < RANDOM_WRITES + 2; k++) begin
      w = (k == 0) ? 32'hffff_ffff : ((k == 1) ? 32'h0 : $urandom());
      wr_reg(a, w);
      rd_reg(a, v);
      if (v != (w & m)) begin
        fail($sformatf(
             "%s: wrote %08h, read %08h, expected %08h (fields %08h)", name, w, v, w & m, m));
      end
    end
    wr_reg(a, env.regs.regs[i].reset);
    rd_reg(a, v);
    if (v != env.regs.regs[i].reset) begin
      fail($sformatf("%s: reset value %08h written back, read %08h", name, env.regs.regs[i].reset, v
           ));
    end
  endtask

  virtual task body();
    bit [31:0] v;
    int        i;
    i = env.regs.find_reg("MPR_DATA");
    if (i < 0) begin
      fail("MPR_DATA is not in the register model");
    end else begin
      rd_reg(A_MPR_DATA, v);
      if (v != env.regs.regs[i].reset) begin
        fail($sformatf("MPR_DATA after reset %08h, expected %08h", v, env.regs.regs[i].reset));
      end
      $display("seq_fields test: MPR_DATA after reset %08h", v);
    end
    check_reg("MRS_CMD");
    check_reg("UPD_CTRL");
    check_reg("CTRLUPD_INTERVAL");
    check_reg("MPR_CMD");
    for (int n = 0; n < 16; n++) begin
      check_reg($sformatf("INIT_STEP_OP%0d", n));
      check_reg($sformatf("INIT_STEP_ARG%0d", n));
    end
    expect_src(0, "end");
  endtask

endclass
