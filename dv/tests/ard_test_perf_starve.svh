// ard_test_perf_starve: starvation bound (test plan): four ports, random single-line reads and
// writes with random AxQOS, every port saturating, starve_cap = 128. The wait of a line is from
// its insertion into the read or write queue (the wait that the starvation cap bounds) to its
// DFI column command, less the cycles its rank spends in refresh; the largest wait must not
// exceed 160 cycles. The wait from the AXI handshake (AR, or the last W beat) is printed beside
// it for information.
class ard_test_perf_starve extends ard_test_perf_base;

  int unsigned n_txn = 1500;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
    region_size = 40'h10_0000;
  endfunction

  virtual task program_extra();
    env.regs.set_field("starve_cap", 128);
  endtask

  virtual task body();
    int unsigned beats;
    beats = LINE_BYTES / STRB_W;
    for (int p = 0; p < NP; p++) env.preload_range(region_base(p), 4096);
    env.perf.track_lines = 1'b1;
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
    $display("PERF-INFO starvation: %0d queue waits, %0d AXI line waits measured",
             env.perf.n_queue_wait, env.perf.n_line_wait);
    $display("PERF-INFO largest line wait from the AXI handshake: %0d cycles",
             env.perf.max_line_wait);
    $display("PERF-INFO largest queue wait of a read %0d, of a write %0d cycles",
             env.perf.max_queue_wait_rd, env.perf.max_queue_wait_wr);
    if (env.perf.n_queue_wait == 0) fail("no queue wait was measured");
    check_perf("max_queue_wait", real'(env.perf.max_queue_wait), "cycles", "<=", 160.0);
  endtask

endclass
