// ard_test_perf_starve: starvation bound (test plan): four ports, random single-line reads and
// writes with random AxQOS, every port saturating, starve_cap = 128 written through the
// registers and read back. The wait of a line is from its insertion into the read or write
// queue (the wait that the starvation cap bounds) to its DFI column command, less the cycles
// its rank spends in refresh; the largest wait must not exceed 160 cycles. The figures are
// taken once every posted write has had its column command (the DFI idle), and every queue
// insert must have been matched by a column command (else its wait was not measured). The wait
// from the AXI handshake (AR, or the last W beat) is printed beside it for information.
class ard_test_perf_starve extends ard_test_perf_base;

  int unsigned n_txn = 1500;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
    region_size = 40'h10_0000;
  endfunction

  virtual task program_extra();
    int        r;
    int        f;
    bit [31:0] v;
    bit        e;
    env.regs.set_field("starve_cap", 128);
    r = env.regs.find_reg("SCHED_CTRL");
    f = env.regs.find_field("starve_cap");
    if ((r < 0) || (f < 0)) begin
      fail("SCHED_CTRL.starve_cap is not in the register model");
      return;
    end
    env.apb.read(env.regs.regs[r].addr, v, e);
    v = (v >> env.regs.fields[f].lsb) & ((32'd1 << env.regs.fields[f].width) - 1);
    if (e || (v != 32'd128)) fail($sformatf("starve_cap reads back %0d (PSLVERR %0d)", v, e));
  endtask

  // The load: n_txn random single-line transactions per port, all handed to the drivers at
  // once (each port at its outstanding limits), over 4,096 preloaded lines per port.
  task send_traffic();
    int unsigned beats;
    beats = LINE_BYTES / STRB_W;
    for (int p = 0; p < NP; p++) env.preload_range(region_base(p), 4096);
    fork
      begin
        for (int p = 0; p < NP; p++) begin
          automatic int pp = p;
          fork
            begin
              bit [39:0]   a;
              bit          wr;
              bit [15:0]   id;
              int unsigned qos;
              for (int unsigned i = 0; i < n_txn; i++) begin
                a   = region_base(pp) + 40'($urandom_range(4095)) * LINE_BYTES;
                wr  = 1'($urandom_range(1));
                id  = 16'($urandom_range(15));
                qos = $urandom_range(15);
                env.drv[pp].submit(make_txn(wr, id, a, beats - 1, $clog2(STRB_W), 1, qos));
              end
            end
          join_none
        end
        wait fork;
      end
    join
    env.drain(drain_cycles);
    env.wait_dram_idle();
  endtask

  virtual task body();
    env.perf.track_lines = 1'b1;
    send_traffic();
    $display("PERF-INFO starvation: %0d queue waits, %0d AXI line waits measured, %0d %s",
             env.perf.n_queue_wait, env.perf.n_line_wait, env.perf.queue_reqs.size(),
             "queue inserts without a column command");
    $display("PERF-INFO largest line wait from the AXI handshake: %0d cycles",
             env.perf.max_line_wait);
    $display("PERF-INFO largest queue wait of a read %0d, of a write %0d cycles",
             env.perf.max_queue_wait_rd, env.perf.max_queue_wait_wr);
    if (env.perf.n_queue_wait == 0) fail("no queue wait was measured");
    if (env.perf.queue_reqs.size() != 0) begin
      fail($sformatf("%0d queue inserts never had a column command", env.perf.queue_reqs.size()));
    end
    check_perf("max_queue_wait", real'(env.perf.max_queue_wait), "cycles", "<=", 160.0);
  endtask

endclass
