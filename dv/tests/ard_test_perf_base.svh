// ard_test_perf_base: common frame of the performance tests of the test plan: fixed DDR4-3200
// timing set, refresh on, ECC and folding on; a utilization window that opens 2,000 controller
// cycles after the first DFI data phase and closes when the last AXI request of the test is
// accepted, at least min_window cycles long; results printed as PERF lines, and a missed
// target fails the test (check_perf).
class ard_test_perf_base extends ard_test_base;

  longint unsigned min_window = 20000;
  longint unsigned warmup     = 2000;
  int unsigned     outstanding = 16;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
    watchdog_cycles = 600000;
    region_size = 40'h100_0000;  // 16 MiB per port
  endfunction

  // Opens the window once data has flowed for the warm-up time.
  task open_window();
    while (env.perf.first_data_cycle < 0) wait_cycles(1);
    while (env.perf.cycle < env.perf.first_data_cycle + longint'(warmup)) wait_cycles(1);
    env.perf.start_window();
  endtask

  function bit window_long_enough();
    return env.perf.win_open && (env.perf.cycle - env.perf.win_start_cycle >= min_window);
  endfunction

  // Closes the window when every driver has handed over its last address.
  task close_window();
    bit busy;
    forever begin
      busy = 1'b0;
      for (int p = 0; p < NP; p++) begin
        busy |= (env.drv[p].aw_q.size() != 0) || (env.drv[p].ar_q.size() != 0) ||
                env.axi_vif[p].arvalid || env.axi_vif[p].awvalid;
      end
      if (!busy) break;
      wait_cycles(1);
    end
    env.perf.stop_window();
  endtask

  function void limit_outstanding();
    for (int p = 0; p < NP; p++) begin
      env.drv[p].max_rd = outstanding;
      env.drv[p].max_wr = outstanding;
    end
  endfunction

  // Reads of never-written memory are uncorrectable lines (retried, then SLVERR), which would
  // measure retries instead of reads: the read traffic of the performance tests stays inside
  // lines preloaded through the backdoor (preload_lines per port from the region base, the
  // sequential streams wrapping inside them).
  int unsigned preload_lines = 8192;

  function void preload_stream(bit [39:0] base);
    env.preload_range(base, preload_lines);
  endfunction

  // Next address of a stream of 256-byte transactions that wraps inside the preloaded lines.
  function bit [39:0] stream_next(bit [39:0] base, bit [39:0] a);
    bit [39:0] span;
    span = 40'(preload_lines) * 40'(LINE_BYTES);
    return base + ((a - base + 40'd256) % span);
  endfunction

  // Prints the figure as a PERF line and fails the test when it misses its target.
  function void check_perf(string name, real value, string unit, string op, real target,
                           bit force_missed = 1'b0);
    if (!ard_perf_mon::print_perf(name, value, unit, op, target, force_missed)) begin
      fail($sformatf("%s %0.2f %s misses the target %s %0.2f", name, value, unit, op, target));
    end
  endfunction

  function void print_util(string pname, real target);
    $display("PERF-INFO %s window %0d cycles, row-hit rate %0.3f", pname, env.perf.win_cycles,
             env.perf.row_hit_rate);
    check_perf(pname, 100.0 * env.perf.util, "%", ">=", target);
  endfunction

endclass
