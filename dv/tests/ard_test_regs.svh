// ard_test_regs: every register of doc/registers.rst: reset value after reset, write and read
// back of random values (writable bits only, the rest as documented, timing values above their
// legal maximum as the maximum, registers of units not yet built keep their reset value), byte
// strobes (only the strobed bytes change), PPROT (unprivileged writes refused with PSLVERR and
// no effect, the other PPROT bits ignored, reads at any PPROT), read-only registers (PSLVERR on
// write), W1C through IRQ_TEST and IRQ_STATUS, and unmapped addresses, unaligned ones included
// (PSLVERR on read and write).
class ard_test_regs extends ard_test_base;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
    program_regs = 1'b0;
  endfunction

  function bit mapped(bit [11:0] a);
    foreach (env.regs.regs[i]) if (env.regs.regs[i].addr == (a & ~12'h3)) return 1'b1;
    return 1'b0;
  endfunction

  virtual task body();
    ard_reg_model rm;
    bit [31:0] d;
    bit [31:0] v;
    bit [31:0] exp;
    bit [31:0] bm;
    bit [3:0] strb;
    bit e;
    bit ok;
    bit [11:0] a;
    int n_unmapped;
    rm = env.regs;
    if (rm.regs.size() == 0) begin
      fail("register map not available (doc/registers.rst)");
      return;
    end
    // Reset values.
    foreach (rm.regs[i]) begin
      env.apb.check(rm.regs[i].addr, rm.regs[i].reset, rm.regs[i].rmask, ok, {
                    rm.regs[i].name, " reset value"});
    end
    // Write / read back of the writable registers, full and partial strobes; an unprivileged
    // write is refused; PPROT[1] and PPROT[2] are ignored. Refresh is off meanwhile (random
    // tRFC or tREFI values must not reach REF commands to the device model); REF_CTRL's own
    // write and read back turn it on again at the end.
    env.apb.write(12'h400, rm.regs[rm.find_reg("REF_CTRL")].reset & ~32'h1, e);
    foreach (rm.regs[i]) begin
      if (rm.regs[i].acc != ard_reg_model::ACC_RW) continue;
      exp = rm.regs[i].reset;
      if (rm.regs[i].name == "DEV_MARK") env.apb.write(12'h8a8, 32'h1, e);
      for (int k = 0; k < 3; k++) begin
        v = $urandom();
        // Fields whose legal range depends on the queue depth keep their reset value (the
        // reserved read entries and the write watermarks must fit the queues).
        if (rm.regs[i].name == "SCHED_CTRL") v[27:20] = rm.regs[i].reset[27:20];
        if (rm.regs[i].name == "SCHED_WM") v[14:0] = rm.regs[i].reset[14:0];
        // The refresh mode must match the devices' mode register (the test writes no MRS).
        if (rm.regs[i].name == "REF_CTRL") v[13:12] = rm.regs[i].reset[13:12];
        // DEV_MARK refuses a value with more marked devices than the code can erase: one device
        // at a time here (bits 0..4 exist in both configurations). At automotive-x8 that one
        // mark leaves no margin for detection and needs DEV_MARK_CTRL.nomargin_en, set below.
        if (rm.regs[i].name == "DEV_MARK") v = 32'(1) << $urandom_range(0, 4);
        // The patrol scrub stays off: it would read and write back memory the test never wrote.
        if (rm.regs[i].name == "SCRUB_CTRL") v[0] = 1'b0;
        // init_skip ends the initialization list (done for good, IRQ_INIT_DONE): it keeps its
        // reset value, so that the interrupt checks below see only IRQ_TEST.
        if (rm.regs[i].name == "DFI_CTRL") v[3] = rm.regs[i].reset[3];
        strb = (k == 0) ? 4'hf : 4'($urandom_range(1, 15));
        env.apb.write(rm.regs[i].addr, v, e, strb, (k == 2) ? 7 : 1);
        if (e) fail($sformatf("PSLVERR on a write of %s", rm.regs[i].name));
        for (int b = 0; b < 4; b++) bm[b*8+:8] = {8{strb[b]}};
        exp = rm.stored_value(i, (exp & ~(bm & rm.regs[i].wmask)) | (v & bm & rm.regs[i].wmask));
        env.apb.check(rm.regs[i].addr, exp, rm.regs[i].rmask, ok, {rm.regs[i].name, " read back"});
      end
      env.apb.write(rm.regs[i].addr, ~exp, e, 4'hf, 0);
      if (!e) fail($sformatf("no PSLVERR on an unprivileged write of %s", rm.regs[i].name));
      env.apb.check(rm.regs[i].addr, exp, rm.regs[i].rmask, ok, {
                    rm.regs[i].name, " after a refused unprivileged write"});
      // Back to the reset value.
      env.apb.write(rm.regs[i].addr, rm.regs[i].reset, e, 4'hf, 1);
      // The no-margin marks of DEV_MARK (automotive-x8) raised IRQ_DEGRADED and, through the
      // fault source dev_degraded, IRQ_FAULT: both are cleared for the interrupt checks below.
      if (rm.regs[i].name == "DEV_MARK") begin
        env.apb.write(12'h8a8, 32'h0, e);
        wait_cycles(10);
        env.apb.write(12'h020, 32'h0004_0100, e);
      end
    end
    // W1C through the interrupt test register: IRQ_TEST sets IRQ_STATUS bits, a write of 1
    // clears them (only under the strobes).
    env.apb.write(12'h028, 32'h0000_00a5, e);
    if (e) fail("PSLVERR on a write of IRQ_TEST");
    env.apb.check(12'h028, 32'h0, 32'hffff_ffff, ok, "IRQ_TEST reads 0");
    env.apb.check(12'h020, 32'h0000_00a5, 32'hffff_ffff, ok, "IRQ_STATUS set by IRQ_TEST");
    env.apb.write(12'h020, 32'h0000_0021, e);
    env.apb.check(12'h020, 32'h0000_0084, 32'hffff_ffff, ok, "IRQ_STATUS after W1C");
    env.apb.write(12'h020, 32'h0000_00ff, e, 4'h0);
    env.apb.check(12'h020, 32'h0000_0084, 32'hffff_ffff, ok, "IRQ_STATUS after unstrobed W1C");
    env.apb.write(12'h020, 32'h0000_00ff, e);
    env.apb.check(12'h020, 32'h0, 32'hffff_ffff, ok, "IRQ_STATUS cleared");
    // The upper half of the status (unit interrupts 16 and up, reserved bits): set and cleared
    // the same way, each byte under its own strobe.
    env.apb.write(12'h028, 32'h8a05_0000, e);
    env.apb.check(12'h020, 32'h8a05_0000, 32'hffff_ffff, ok, "IRQ_STATUS upper bits by IRQ_TEST");
    env.apb.write(12'h020, 32'hffff_ffff, e, 4'h4);
    env.apb.check(12'h020, 32'h8a00_0000, 32'hffff_ffff, ok, "IRQ_STATUS after byte-2 W1C");
    env.apb.write(12'h020, 32'hffff_ffff, e);
    env.apb.check(12'h020, 32'h0, 32'hffff_ffff, ok, "IRQ_STATUS upper bits cleared");
    // Reads are allowed at every PPROT.
    env.apb.read(12'h000, d, e, 0);
    if (e || d != 32'h4152_4443) fail("unprivileged read of ID refused or wrong");
    // Read-only registers refuse writes.
    foreach (rm.regs[i]) begin
      if (rm.regs[i].acc != ard_reg_model::ACC_RO) continue;
      env.apb.read(rm.regs[i].addr, d, e);
      env.apb.write(rm.regs[i].addr, ~d, e);
      if (!e) fail($sformatf("no PSLVERR on a write of read-only %s", rm.regs[i].name));
    end
    // Unmapped addresses.
    n_unmapped = 0;
    for (int k = 0; k < 64 && n_unmapped < 16; k++) begin
      a = 12'($urandom());
      if (k < 4) a = 12'h010 | 12'(k);  // unaligned addresses of a mapped register
      if (a[1:0] == 2'b00 && mapped(a)) continue;
      n_unmapped++;
      env.apb.read(a, d, e);
      if (!e) fail($sformatf("no PSLVERR on a read of unmapped %03h", a));
      env.apb.write(a, $urandom(), e);
      if (!e) fail($sformatf("no PSLVERR on a write of unmapped %03h", a));
    end
  endtask

endclass
