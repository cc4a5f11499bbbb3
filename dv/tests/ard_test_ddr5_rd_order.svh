// ard_test_ddr5_rd_order: a capture order fault of the DDR5 read capture reaches the read
// return path's missing-valid handling. The fault is planted with the diagnostic injection
// (INJ_CTRL kind 9, INJ_RD_ORDER, `device` = the subchannel): the capture keeps half 0 of the
// next read of that subchannel from the syndrome unit, whose half 1 then arrives alone
// (o_order_err of ard_ecc_syn_ddr5). Per subchannel:
// 1. once: the line is retried (two device reads of the subchannel, none of the other) and
//    answered OKAY with its data (scoreboard); FAULT_SRC_STATUS holds rd_valid only (UE by its
//    reset severity: o_fault_ue);
// 2. the other subchannel selected: no effect (one device read, OKAY, no fault source);
// 3. every read (once off): 1 + retry_max device reads, then SLVERR on every beat, rd_valid
//    only; with the injection off the line reads back OKAY.
class ard_test_ddr5_rd_order extends ard_test_ddr5_base;

  localparam bit [11:0] A_INJ_CTRL = 12'h440;
  localparam bit [11:0] A_INJ_SKIP = 12'h448;
  localparam bit [11:0] A_FAULT_STATUS = 12'h800;
  localparam bit [11:0] A_FAULT_SRC_STATUS = 12'h808;
  localparam bit [11:0] A_IRQ_STATUS = 12'h020;
  localparam bit [3:0] KIND_RD_ORDER = 4'd9;  // INJ_CTRL[7:4]
  localparam int unsigned SRC_RD_VALID = 8;
  localparam int unsigned RETRY_MAX = 2;  // ECC_CTRL.retry_max at reset

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  task wr_reg(bit [11:0] a, bit [31:0] v);
    bit e;
    env.apb.write(a, v, e);
    if (e) fail($sformatf("PSLVERR writing %03h", a));
  endtask

  task rd_reg(bit [11:0] a, output bit [31:0] v);
    bit e;
    env.apb.read(a, v, e);
    if (e) fail($sformatf("PSLVERR reading %03h", a));
  endtask

  // INJ_CTRL: enable, once, kind 9, device = subchannel.
  function bit [31:0] inj_ctrl(int unsigned subch, bit once);
    return 32'h1 | (32'(once) << 1) | (32'(KIND_RD_ORDER) << 4) | (32'(subch) << 16);
  endfunction

  task expect_faults(bit [31:0] src, bit ue, string what);
    bit [31:0] v;
    rd_reg(A_FAULT_SRC_STATUS, v);
    if (v != src) fail($sformatf("%s: FAULT_SRC_STATUS %08h, expected %08h", what, v, src));
    wait_cycles(8);
    if ({env.ctrl.fault_ce, env.ctrl.fault_ue, env.ctrl.fault_fatal} !== {1'b0, ue, 1'b0}) begin
      fail($sformatf(
           "%s: fault outputs ce/ue/fatal %b%b%b, expected 0%b0",
           what,
           env.ctrl.fault_ce,
           env.ctrl.fault_ue,
           env.ctrl.fault_fatal,
           ue
           ));
    end
    wr_reg(A_FAULT_SRC_STATUS, 32'hffff_ffff);
    wr_reg(A_FAULT_STATUS, 32'h7);
    wr_reg(A_IRQ_STATUS, 32'hffff_ffff);
  endtask

  // A mapped line of subchannel c among the preloaded ones.
  function bit [39:0] line_in(int unsigned c);
    bit [39:0] a;
    do a = 40'($urandom_range(255)) * LINE_BYTES; while (subch_of(a) != c);
    return a;
  endfunction

  // One read of a line of subchannel c with the injection set to `sel` (once or every read);
  // checks the device reads of both subchannels and the answer.
  task one_case(int unsigned p, int unsigned c, int unsigned sel, bit once, string what);
    bit [39:0]   a;
    int          la;
    int unsigned rd0[2];
    int unsigned ok0;
    int unsigned err0;
    int unsigned d_rd;
    int unsigned d_other;
    int unsigned d_ok;
    int unsigned d_err;
    int unsigned exp_rd;
    bit          hit;
    bit          persistent;
    a = line_in(c);
    la = line_of(a);
    hit = (sel == c);
    persistent = hit && !once;
    exp_rd = !hit ? 1 : (once ? 2 : 1 + RETRY_MAX);
    rd0[0] = dev_reads(0);
    rd0[1] = dev_reads(1);
    ok0 = n_okay(la);
    err0 = n_slverr(la);
    wr_reg(A_INJ_SKIP, 32'h0);
    wr_reg(A_INJ_CTRL, inj_ctrl(sel, once));
    if (persistent) env.sb.fault_window++;
    read_line(p, a, 16'h6);
    if (persistent) env.sb.fault_window--;
    wr_reg(A_INJ_CTRL, 32'h0);
    d_rd = dev_reads(c) - rd0[c];
    d_other = dev_reads(1 - c) - rd0[1-c];
    d_ok = n_okay(la) - ok0;
    d_err = n_slverr(la) - err0;
    $display("ddr5_rd_order: %s: line %08h subchannel %0d, injection on subchannel %0d: %0d %s",
             what, la, c, sel, d_rd, "device reads");
    if (d_rd != exp_rd) begin
      fail($sformatf("%s: line %08h: %0d device reads, expected %0d", what, la, d_rd, exp_rd));
    end
    if (d_other != 0) begin
      fail($sformatf("%s: %0d device reads on the other subchannel", what, d_other));
    end
    if (persistent) begin
      if (d_err != BEATS_PER_LINE || d_ok != 0) begin
        fail($sformatf(
             "%s: line %08h answered %0d SLVERR, %0d OKAY beats (expected SLVERR)",
             what,
             la,
             d_err,
             d_ok
             ));
      end
    end else if (d_ok != BEATS_PER_LINE || d_err != 0) begin
      fail(
          $sformatf(
          "%s: line %08h answered %0d OKAY, %0d SLVERR beats (expected OKAY)", what, la, d_ok, d_err
          ));
    end
    expect_faults(hit ? (32'd1 << SRC_RD_VALID) : 32'd0, hit, what);
    if (persistent) begin
      // The line itself is intact: with the injection off it reads back OKAY (scoreboard).
      ok0 = n_okay(la);
      read_line(p, a, 16'h7);
      if (n_okay(la) - ok0 != BEATS_PER_LINE) begin
        fail($sformatf("%s: line %08h not OKAY after the injection", what, la));
      end
      expect_faults(32'd0, 1'b0, {what, ", read after"});
    end
  endtask

  virtual task body();
    env.preload_range(40'h0, 256);
    for (int unsigned c = 0; c < 2; c++) begin
      one_case(c % NP, c, c, 1'b1, $sformatf("once, subchannel %0d", c));
      one_case((c + 1) % NP, c, 1 - c, 1'b1, $sformatf("other subchannel selected (%0d)", c));
      one_case((c + 2) % NP, c, c, 1'b0, $sformatf("every read, subchannel %0d", c));
    end
    for (int unsigned i = 0; i < 8; i++) read_line(i % NP, 40'(i) * LINE_BYTES);
  endtask

endclass
