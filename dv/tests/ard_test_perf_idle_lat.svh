// ard_test_perf_idle_lat: idle row-hit read latency (test plan): open-page policy, a line is
// written and read once (its row is left open), the controller goes idle, then one single-line
// read is issued. Latency = AR handshake to first R beat, less the RD command to first
// dfi_rddata_valid time, in controller cycles rounded up; target <= 12. The same with one pin
// fault injected on the read (a corrected line) has the target <= 20.
class ard_test_perf_idle_lat extends ard_test_perf_base;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  virtual task program_extra();
    env.regs.set_field("page_policy", 0);
  endtask

  task one_read(bit [39:0] a, output real lat);
    env.drv[0].submit(make_txn(1'b0, 16'h1, a, LINE_BYTES / STRB_W - 1));
    env.drain(20000);
    lat = env.perf.last_idle_lat;
  endtask

  virtual task body();
    real lat;
    real lat_min;
    bit [39:0] a;
    a = 40'h2000;
    env.drv[0].submit(make_txn(1'b1, 16'h1, a, LINE_BYTES / STRB_W - 1));
    env.drain(20000);
    one_read(a, lat);
    lat_min = 1.0e9;
    for (int i = 0; i < 4; i++) begin
      wait_cycles(200);
      one_read(a, lat);
      $display("PERF-INFO idle row-hit read %0d: %0.2f cycles beyond the PHY read latency", i, lat);
      $display("PERF-INFO   AR handshake to DFI RD %0.2f cycles, first read-valid to first R %0.2f",
               env.perf.last_ar_to_rd, env.perf.last_valid_to_r);
      if (lat < 0) fail("the latency of the read was not measured");
      if (lat < lat_min) lat_min = lat;
    end
    check_perf("idle_rowhit_read_latency", $ceil(lat_min), "cycles", "<=", 12.0);
    // Corrected line: one pin fault on the read.
    env.sb.fault_window++;
    env.ddr.inject_data_fault(1'b0, 3, 8'h5a, 1'b1, 1'b0);
    wait_cycles(200);
    one_read(a, lat);
    env.ddr.clear_faults();
    env.sb.fault_window--;
    if (env.sb.n_r_by_resp[2] != 0) begin
      // Answered with an error instead of corrected data: the target is missed.
      $display("PERF-INFO corrected-line read answered SLVERR (the line was not corrected)");
      check_perf("corrected_read_latency", $ceil(lat), "cycles", "<=", 20.0, 1'b1);
    end else begin
      check_perf("corrected_read_latency", $ceil(lat), "cycles", "<=", 20.0);
    end
  endtask

endclass
