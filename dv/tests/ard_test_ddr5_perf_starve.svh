// ard_test_ddr5_perf_starve: starvation bound at server-ddr5 (architecture page, server-ddr5
// targets: with a starvation cap of 128, no request waits more than 160 cycles), with the
// load and the register setting of the DDR4 perf_starve (ard_test_perf_starve: four ports,
// random single-line reads and writes with random AxQOS, every port saturating, 4,096
// preloaded lines per port, which the DDR5 map spreads over both subchannels; starve_cap = 128
// written and read back). The wait of a line is from its insertion into its subchannel's read
// or write queue to its column command on that subchannel's DFI, less the cycles its rank
// spends in refresh (ard_starve5_mon), taken once the DFI is idle; the largest over both
// subchannels is the PERF figure. The test fails above 160 cycles, when no wait was measured,
// or when an insert was never matched by a column command.
class ard_test_ddr5_perf_starve extends ard_test_perf_starve;

  ard_starve5_mon mon;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  virtual function void configure();
    if (!ard_tb_cfg_pkg::TB_IS_DDR5) fail("a server-ddr5 test run in another configuration");
  endfunction

  virtual task body();
    mon = new(env.dfi5_vif[0], env.dfi5_vif[ard_tb_cfg_pkg::TB_NUM_SUBCH-1], env.ctrl,
              env.d5_tim.rfc);
    fork
      mon.run();
    join_none
    send_traffic();
    $display("PERF-INFO starvation (server-ddr5): %0d inserts, %0d queue waits measured, %0d %s",
             mon.n_ins, mon.n_wait, mon.n_pending(), "inserts without a column command");
    $display("PERF-INFO %0d column commands, %0d without an insert of their line; %0d REFab, %s",
             mon.n_col, mon.n_col_unmatched, mon.n_refab,
             $sformatf("%0d REFsb, %0d illegal commands decoded", mon.n_refsb, mon.n_illegal));
    $display("PERF-INFO largest queue wait of a read %0d, of a write %0d cycles", mon.max_wait_rd,
             mon.max_wait_wr);
    $display("PERF-INFO largest queue wait in subchannel 0 %0d, in subchannel 1 %0d cycles",
             mon.max_wait_sc[0], mon.max_wait_sc[1]);
    if (mon.n_wait == 0) fail("no queue wait was measured");
    if (mon.n_pending() != 0) begin
      fail($sformatf("%0d queue inserts never had a column command", mon.n_pending()));
    end
    check_perf("max_queue_wait_ddr5", real'(mon.max_wait), "cycles", "<=", 160.0);
  endtask

endclass
