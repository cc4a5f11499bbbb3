// ard_test_sched_rsv: the limits of the read-queue reservations in SCHED_CTRL (doc/registers.rst,
// "Scheduler"): [23:20] RMW and [27:24] scrub reserved entries are each stored as at least 1,
// and their sum as at most the read queue's entries less one, so that a port read always finds
// an entry of an empty queue; above that the RMW field is kept up to the limit less one and the
// scrub field takes what is left. Writes of both fields 0, both 15, one 0 and one large, and
// random pairs are read back against that rule (typed from the page, with the read-queue depth
// of HWCFG1[7:0]); the other fields keep their value. After the write of both 15 and after the
// write of both 0, every port sends random reads and writes with partial strobes (RMW reads
// through the reserved entries) over preloaded regions, which must all be answered (the
// scoreboard checks every response; the read queue's reservation assertions run).
class ard_test_sched_rsv extends ard_test_base;

  // Register description (doc/registers.rst), typed here
  localparam bit [11:0] A_HWCFG1 = 12'h00C;
  localparam bit [11:0] A_SCHED_CTRL = 12'h344;
  localparam int unsigned RSV_RMW_LSB = 20;
  localparam int unsigned RSV_SCRUB_LSB = 24;
  localparam int unsigned RSV_MAX = 15;  // 4-bit fields
  localparam bit [31:0] RSV_MASK = 32'h0FF0_0000;
  localparam int unsigned N_TXN = 40;
  localparam int unsigned N_RANDOM = 12;

  int unsigned rdq_depth;
  bit [31:0]   ctrl_reset;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  // The stored pair of a written pair, by the page's rule.
  function void expect_pair(int unsigned w_rmw, int unsigned w_scrub, output int unsigned rmw,
                            output int unsigned scrub);
    int unsigned lim;
    int unsigned hi;
    lim = rdq_depth - 1;
    hi = (lim - 1 < RSV_MAX) ? lim - 1 : RSV_MAX;
    rmw = (w_rmw < 1) ? 1 : ((w_rmw > hi) ? hi : w_rmw);
    hi = (lim - rmw < RSV_MAX) ? lim - rmw : RSV_MAX;
    scrub = (w_scrub < 1) ? 1 : ((w_scrub > hi) ? hi : w_scrub);
  endfunction

  task write_pair(int unsigned w_rmw, int unsigned w_scrub);
    bit [31:0] v;
    bit [31:0] exp;
    int unsigned rmw;
    int unsigned scrub;
    bit e;
    bit ok;
    v = (ctrl_reset & ~RSV_MASK) | (32'(w_rmw) << RSV_RMW_LSB) | (32'(w_scrub) << RSV_SCRUB_LSB);
    env.apb.write(A_SCHED_CTRL, v, e);
    if (e) fail("PSLVERR on a write of SCHED_CTRL");
    expect_pair(w_rmw, w_scrub, rmw, scrub);
    exp = (ctrl_reset & ~RSV_MASK) | (32'(rmw) << RSV_RMW_LSB) | (32'(scrub) << RSV_SCRUB_LSB);
    env.apb.check(A_SCHED_CTRL, exp, 32'hffff_ffff, ok, $sformatf(
                  "SCHED_CTRL written with RMW %0d, scrub %0d", w_rmw, w_scrub));
    $display("sched_rsv: written RMW %0d scrub %0d, expected stored %0d %0d: %s", w_rmw, w_scrub,
             rmw, scrub, ok ? "read back" : "MISMATCH");
    if (!ok) begin
      fail($sformatf(
           "SCHED_CTRL written with reservations %0d, %0d: not stored as %0d, %0d",
           w_rmw,
           w_scrub,
           rmw,
           scrub
           ));
    end
  endtask

  // Random reads and writes with partial strobes on every port, all answered.
  function int unsigned n_resp();
    int unsigned n;
    n = env.sb.n_r_beats;
    foreach (env.sb.n_b_by_resp[i]) n += env.sb.n_b_by_resp[i];
    return n;
  endfunction

  task traffic(string what);
    int unsigned n0;
    n0 = n_resp();
    random_traffic(N_TXN, 1'b0, 50, 7, 40);
    env.drain(drain_cycles);
    $display("sched_rsv: traffic %s: %0d R beats and B responses", what, n_resp() - n0);
    if (n_resp() == n0) fail($sformatf("traffic %s: no response", what));
  endtask

  virtual task body();
    bit [31:0] hw;
    bit e;
    env.apb.read(A_HWCFG1, hw, e);
    rdq_depth = int'(hw[7:0]);
    ctrl_reset = env.regs.regs[env.regs.find_reg("SCHED_CTRL")].reset;
    $display("sched_rsv: read queue of %0d entries: reservations sum to at most %0d", rdq_depth,
             rdq_depth - 1);
    if (rdq_depth < 3) begin
      fail($sformatf("HWCFG1 gives a read queue of %0d entries", rdq_depth));
      return;
    end
    for (int p = 0; p < NP; p++)
      env.preload_range(region_base(p), int'(region_size / 40'(LINE_BYTES)));
    write_pair(15, 15);
    traffic("after both 15");
    write_pair(0, 0);
    traffic("after both 0");
    write_pair(0, 9);
    write_pair(9, 0);
    write_pair(RSV_MAX, 1);
    write_pair(1, RSV_MAX);
    for (int i = 0; i < int'(N_RANDOM); i++) begin
      write_pair($urandom_range(RSV_MAX), $urandom_range(RSV_MAX));
    end
    traffic("after random settings");
    write_pair(ctrl_reset[RSV_RMW_LSB+:4], ctrl_reset[RSV_SCRUB_LSB+:4]);
  endtask

endclass
