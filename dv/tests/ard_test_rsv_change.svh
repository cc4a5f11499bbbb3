// ard_test_rsv_change: the read queue's reservations (SCHED_CTRL rsv_rmw and rsv_scrub, the
// entries kept for RMW and scrub reads) rewritten at run time under traffic. Every port sends
// random reads and writes with partial strobes (RMW reads through the reserved entries) over
// preloaded regions while the test writes new reservations every 50 to 300 cycles, each
// between 1 and half the read queue (so both together never exceed it). Checks: every
// response against the model (scoreboard), the drain (no deadlock of a partial write against
// the read queue), the read queue's assertions and the bound reservation checker
// (dv/formal/ard_rdq_props.sv: a port read never takes a reserved entry, whatever the
// changes; the full accounting from the next empty queue on). The test fails unless at least
// MIN_BUSY of the changes came while reads were in the queue (a DRAM read within 32 cycles
// after the write) and the traffic held partial writes.
class ard_test_rsv_change extends ard_test_base;

  // Register description (doc/registers.rst, SCHED_CTRL), typed here
  localparam string REG_NAME = "SCHED_CTRL";
  localparam int unsigned RSV_RMW_LSB = 20;
  localparam int unsigned RSV_SCRUB_LSB = 24;
  localparam int unsigned RSV_W = 4;
  localparam int unsigned BUSY_WINDOW = 32;
  localparam int unsigned MIN_BUSY = 8;
  localparam int unsigned N_TXN = 120;

  int unsigned n_changes;
  int unsigned n_busy;
  int unsigned n_partial;  // writes with a beat whose strobe is not all ones (RMW of a line)
  bit          traffic_done;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  task write_rsv(int unsigned rmw, int unsigned scrub);
    int r;
    bit [31:0] v;
    bit [31:0] m;
    bit e;
    r = env.regs.find_reg(REG_NAME);
    if (r < 0) begin
      fail({REG_NAME, " is not in the register map"});
      return;
    end
    if (!env.regs.shadow.exists(REG_NAME)) env.regs.shadow[REG_NAME] = env.regs.regs[r].reset;
    m = (32'((1 << RSV_W) - 1) << RSV_RMW_LSB) | (32'((1 << RSV_W) - 1) << RSV_SCRUB_LSB);
    v = (env.regs.shadow[REG_NAME] & ~m) | (32'(rmw) << RSV_RMW_LSB) |
        (32'(scrub) << RSV_SCRUB_LSB);
    env.regs.shadow[REG_NAME] = v;
    env.regs.apb.write(env.regs.regs[r].addr, v, e);
    if (e) fail({"PSLVERR writing ", REG_NAME});
  endtask

  // New reservations until the traffic has drained; counts the changes made while reads were
  // queued.
  task change_loop();
    int unsigned rsv_max;
    longint unsigned n_rd0;
    rsv_max = ard_tb_cfg_pkg::TB_CFG.RDQ_DEPTH / 2;
    if (rsv_max > (1 << RSV_W) - 1) rsv_max = (1 << RSV_W) - 1;
    while (!traffic_done) begin
      wait_cycles($urandom_range(300, 50));
      if (traffic_done) break;
      write_rsv($urandom_range(rsv_max, 1), $urandom_range(rsv_max, 1));
      n_changes++;
      n_rd0 = env.ddr.n_rd;
      wait_cycles(BUSY_WINDOW);
      if (env.ddr.n_rd != n_rd0) n_busy++;
    end
  endtask

  // Random reads and writes (narrow, partial strobes) on every port; counts the partial writes.
  task traffic(int unsigned n);
    fork
      begin
        for (int p = 0; p < NP; p++) begin
          automatic int pp = p;
          fork
            begin
              ard_axi_txn t;
              for (int unsigned i = 0; i < n; i++) begin
                t = rand_txn(pp, 1'b0, 50, 7, 40);
                if (t.is_write) begin
                  foreach (t.strb[k]) begin
                    if (t.strb[k] != '1) begin
                      n_partial++;
                      break;
                    end
                  end
                end
                env.drv[pp].submit(t);
              end
            end
          join_none
        end
        wait fork;
      end
    join
  endtask

  virtual task body();
    longint unsigned n_wr0;
    for (int p = 0; p < NP; p++)
      env.preload_range(region_base(p), int'(region_size / 40'(LINE_BYTES)));
    n_wr0 = env.ddr.n_wr;
    traffic_done = 1'b0;
    fork
      begin
        traffic(N_TXN);
        env.drain(drain_cycles);
        traffic_done = 1'b1;
      end
      change_loop();
    join
    // Back to the reset reservations on an idle queue; then one more checked round.
    write_rsv((ard_tb_cfg_pkg::TB_CFG.RDQ_DEPTH >= 16) ? 2 : 1, 1);
    traffic(20);
    env.drain(drain_cycles);
    $display("rsv_change: %0d reservation changes, %0d with reads queued, %0d partial writes",
             n_changes, n_busy, n_partial);
    $display("rsv_change: %0d DRAM writes", env.ddr.n_wr - n_wr0);
    if (n_busy < MIN_BUSY) begin
      fail($sformatf(
           "only %0d reservation changes while reads were queued (at least %0d)", n_busy, MIN_BUSY
           ));
    end
    if (n_partial == 0) fail("no partial write in the traffic (no RMW read)");
  endtask

endclass
