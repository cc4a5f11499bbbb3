// ard_test_ddr5_perf_seq: sequential reads from four ports at server-ddr5 (test plan), as the
// DDR4 perf_seq: INCR bursts of 8 x 32 B, each port streaming up through its own 16 MiB
// region inside lines preloaded through the backdoor, up to 16 transactions outstanding per
// port. Sequential lines alternate the subchannels. The window opens 2,000 cycles after the
// first DFI data phase and closes when the last request is accepted, at least 20,000 cycles;
// figure: data phases of both subchannels over the window (ard_perf5_mon); target: data on at
// least 90 % of cycles over both subchannels (architecture page, server-ddr5 targets).
class ard_test_ddr5_perf_seq extends ard_test_perf_base;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  virtual function void configure();
    if (!ard_tb_cfg_pkg::TB_IS_DDR5) fail("a server-ddr5 test run in another configuration");
  endfunction

  task open_window5();
    while (env.perf5.first_data_cycle < 0) wait_cycles(1);
    while (env.perf5.cycle < env.perf5.first_data_cycle + longint'(warmup)) wait_cycles(1);
    env.perf5.start_window();
  endtask

  function bit window_long_enough5();
    return env.perf5.win_open && (env.perf5.cycle - env.perf5.win_start_cycle >= min_window);
  endfunction

  task close_window5();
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
    env.perf5.stop_window();
  endtask

  virtual task body();
    bit stop;
    limit_outstanding();
    for (int p = 0; p < NP; p++) preload_stream(region_base(p));
    stop = 1'b0;
    fork
      begin
        fork
          begin
            open_window5();
            while (!window_long_enough5()) wait_cycles(16);
            stop = 1'b1;
          end
        join_none
        for (int p = 0; p < NP; p++) begin
          automatic int pp = p;
          fork
            begin
              bit [39:0] a;
              a = region_base(pp);
              while (!stop) begin
                env.drv[pp].submit(make_txn(1'b0, 16'(a[11:8]), a, 7, 5));
                a = stream_next(region_base(pp), a);
              end
            end
          join_none
        end
        wait fork;
      end
    join
    close_window5();
    $display("PERF-INFO seq_read_util_ddr5 window %0d cycles, subchannel 0 %0.3f, 1 %0.3f",
             env.perf5.win_cycles, env.perf5.util_sc[0], env.perf5.util_sc[1]);
    check_perf("seq_read_util_ddr5", 100.0 * env.perf5.util, "%", ">=", 90.0);
  endtask

endclass
