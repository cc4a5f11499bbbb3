// ard_test_base: base of every top-level test. run() is the common flow: codec self-check
// against the RS vector files (and the DDR5 codeword file at server-ddr5), test-specific DRAM
// timing (configure), environment build and start, reset of every domain, register
// programming (init_skip = 1, timing and DFI latencies from the device model's
// configuration), body(), drain, end checks (responses outstanding, device storage against
// the C++ model) and the verdict line "TEST PASSED" or "TEST FAILED: <reason>". Traffic
// helpers: random and directed transactions per port.
class ard_test_base;

  localparam int unsigned NP = ard_tb_cfg_pkg::TB_NUM_PORTS;
  localparam int unsigned LINE_BYTES = ard_tb_cfg_pkg::TB_LINE_BYTES;
  localparam int unsigned STRB_W = ard_tb_cfg_pkg::TB_STRB_W;

  ard_env          env;
  string           name;
  int unsigned     seed;
  longint unsigned watchdog_cycles = 400000;
  longint unsigned drain_cycles    = 200000;
  string           fail_reason;
  bit              program_regs    = 1'b1;
  // DFI_CTRL.init_skip of the common setup: 1 ends the controller's initialization list (the
  // device model starts initialized); a test that runs the list clears it.
  bit              init_skip       = 1'b1;
  // Region of each port's traffic: port p uses [region_base(p), region_base(p) + region_size).
  bit [39:0]       region_size     = 40'h4_0000;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    env  = env_h;
    name = test_name;
    seed = test_seed;
    fail_reason = "";
  endfunction

  function bit [39:0] region_base(int unsigned p);
    return 40'(p) * region_size;
  endfunction

  function void fail(string reason);
    if (fail_reason == "") fail_reason = reason;
    $display("ERROR: TEST %s: %s", name, reason);
  endfunction

  // DRAM timing and modes of the test, before the environment is built.
  virtual function void configure();
  endfunction

  // Register programming beyond the common setup.
  virtual task program_extra();
  endtask

  virtual task body();
  endtask

  // The RS codec of the C++ model against the vector files of both configurations.
  function void codec_selfcheck();
    int r;
    r = ard_model_pkg::ard_model_rs_selfcheck("dv/tests/cases/rs_server_rdimm.txt", 64);
    if (r != 0) fail($sformatf("RS self-check server_rdimm: %0d (-1: file missing or empty)", r));
    else $display("RS self-check server_rdimm: passed");
    r = ard_model_pkg::ard_model_rs_selfcheck("dv/tests/cases/rs_automotive_x8.txt", 32);
    if (r != 0) fail($sformatf("RS self-check automotive_x8: %0d (-1: file missing or empty)", r));
    else $display("RS self-check automotive_x8: passed");
    // server-ddr5: the two-codeword line against the galois vectors and the map and line
    // self-test of the C++ model.
    if (ard_tb_cfg_pkg::TB_IS_DDR5) begin
      r = ard_model_pkg::ard_model_ddr5_selfcheck("dv/tests/cases/ddr5_cw.txt");
      if (r != 0) fail($sformatf("DDR5 codeword self-check: %0d (-1: file missing or empty)", r));
      else $display("DDR5 codeword self-check: passed");
      r = ard_model_pkg::ard_model_ddr5_line_selftest();
      if (r != 0) fail($sformatf("DDR5 map and line self-test: %0d failed checks", r));
    end
  endfunction

  task run();
    int unsigned n_err;
    $display("TEST %s seed %0d configuration %s", name, seed, ard_tb_cfg_pkg::TB_CFG_NAME);
    codec_selfcheck();
    configure();
    apply_refi_plusarg();
    env.build();
    env.ctrl.watchdog_cycles = watchdog_cycles;
    env.start();
    env.reset_all();
    env.model_default_map();
    if (program_regs) begin
      env.regs.program_all(env.dcfg, init_skip);
      program_extra();
    end
    body();
    env.drain(drain_cycles);
    env.sb.check_drained();
    env.wait_dram_idle();
    env.check_storage();
    env.report();
    n_err = env.total_errors();
    if (n_err != 0 && fail_reason == "") begin
      fail_reason = {
        $sformatf(
            "%0d errors (scoreboard %0d, environment %0d, ", n_err, env.sb.errors, env.errors
        ),
        $sformatf(
            "APB %0d, %s model %0d)",
            env.apb.errors,
            ard_tb_cfg_pkg::TB_IS_DDR5 ? "DDR5" : "DDR4",
            env.dev_errors()
        )
      };
    end
    if (fail_reason == "") $display("TEST PASSED");
    else $display("TEST FAILED: %s", fail_reason);
  endtask

  // +REFI=<nCK>: a shorter tREFI for a test whose checks do not measure refresh, so that its
  // refresh-timed phases end sooner (the CI tier of dv/tests/top_tests.txt); the refresh and
  // performance tests keep the test plan's tREFI and fail with the plusarg.
  function void apply_refi_plusarg();
    int unsigned refi;
    if (!$value$plusargs("REFI=%d", refi)) return;
    if (name.substr(0, 6) == "refresh" || name.substr(0, 3) == "perf") begin
      fail($sformatf("+REFI on %s, which measures refresh or performance", name));
      return;
    end
    if (refi < env.dcfg.rfc + 64) begin
      fail($sformatf("+REFI=%0d below tRFC (%0d nCK) and the command time", refi, env.dcfg.rfc));
      return;
    end
    env.dcfg.refi = refi;
    $display("TEST %s: tREFI %0d nCK (+REFI)", name, refi);
  endfunction

  // -------------------------------------------------------------------------------------------
  // Traffic helpers
  // -------------------------------------------------------------------------------------------
  // A directed transaction: payload random, strobes on the active lanes.
  function ard_axi_txn make_txn(bit is_write, bit [15:0] id, bit [39:0] addr, int unsigned len,
                                int unsigned size = $clog2(STRB_W), int unsigned burst = 1,
                                int unsigned qos = 0);
    ard_axi_txn t = new();
    t.is_write = is_write;
    t.id = id;
    t.addr = addr;
    t.len = 8'(len);
    t.size = 3'(size);
    t.burst = ard_axi_txn::burst_e'(burst);
    t.qos = 4'(qos);
    t.legalize();
    t.fill_payload();
    return t;
  endfunction

  // A randomized transaction of port p inside its region.
  function ard_axi_txn rand_txn(int unsigned p, bit full_line, int wr_pct = 50, int max_len = 15,
                                int partial_pct = 0);
    ard_axi_txn t = new();
    t.addr_lo = region_base(p);
    t.addr_hi = region_base(p) + region_size - 1;
    t.full_line = full_line;
    t.max_len = max_len;
    t.partial_strb_pct = partial_pct;
    t.id_max = 16'd7;
    t.urandomize($urandom_range(99) < wr_pct);
    return t;
  endfunction

  // n random transactions on every port in parallel.
  task random_traffic(int unsigned n, bit full_line, int wr_pct = 50, int max_len = 15,
                      int partial_pct = 0);
    // The inner fork runs in its own process, so that wait fork sees only the port threads.
    fork
      begin
        for (int p = 0; p < NP; p++) begin
          automatic int pp = p;
          fork
            begin
              for (int unsigned i = 0; i < n; i++) begin
                env.drv[pp].submit(rand_txn(pp, full_line, wr_pct, max_len, partial_pct));
              end
            end
          join_none
        end
        wait fork;
      end
    join
  endtask

  // Every port: full-line writes over its first n_lines lines, so that later reads and partial
  // writes find known data.
  task write_region(int unsigned n_lines, int unsigned lines_per_txn = 1);
    int unsigned beats;
    beats = lines_per_txn * LINE_BYTES / STRB_W;
    fork
      begin
        for (int p = 0; p < NP; p++) begin
          automatic int pp = p;
          fork
            begin
              for (int unsigned i = 0; i < n_lines; i += lines_per_txn) begin
                env.drv[pp].submit(
                    make_txn(1'b1, 16'(i % 4), region_base(pp) + 40'(i) * LINE_BYTES, beats - 1));
              end
            end
          join_none
        end
        wait fork;
      end
    join
  endtask

  task wait_cycles(int unsigned n);
    repeat (n) @(posedge env.ctrl.clk);
  endtask

endclass
