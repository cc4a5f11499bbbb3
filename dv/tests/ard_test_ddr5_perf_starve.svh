// ard_test_ddr5_perf_starve: starvation bound at server-ddr5 (architecture page, server-ddr5
// targets: with a starvation cap of 128, no request waits more than 160 cycles), with the
// load, the register setting and the verdicts of the DDR4 perf_starve (ard_test_perf_starve:
// four ports, random single-line reads and writes with random AxQOS, every port saturating,
// 4,096 preloaded lines per port, which the DDR5 map spreads over both subchannels;
// starve_cap = 128 written and read back). A line's wait runs to its column command on its
// subchannel's DFI, less the cycles its rank spends in refresh, from the AXI handshake and from
// the insertion into its subchannel's queue (ard_starve5_mon), taken once the DFI is idle; the
// largest of each over both subchannels is a PERF figure. "CHECK starve" (handshake) and
// "CHECK starve_queue" (queue) fail above 160 cycles or when a wait was not measured; the
// test fails when no wait was measured or an insert was never matched by a column command.
class ard_test_ddr5_perf_starve extends ard_test_perf_starve;

  ard_starve5_mon mon;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  virtual function void configure();
    if (!ard_tb_cfg_pkg::TB_IS_DDR5) fail("a server-ddr5 test run in another configuration");
  endfunction

  virtual task body();
    bit complete;
    mon = new(env.dfi5_vif[0], env.dfi5_vif[ard_tb_cfg_pkg::TB_NUM_SUBCH-1], env.ctrl,
              env.d5_tim.rfc);
    for (int p = 0; p < NP; p++) env.mon[p].add_listener(mon);
    fork
      mon.run();
    join_none
    send_traffic();
    $display("PERF-INFO starvation (server-ddr5): %0d inserts, %0d queue waits measured, %0d %s",
             mon.n_ins, mon.n_wait, mon.n_pending(), "inserts without a column command");
    $display("PERF-INFO %0d AXI line requests, %0d waits measured, %0d never served, %0d %s",
             mon.n_axi_req, mon.n_axi_wait, mon.n_axi_open(), mon.n_axi_unmapped,
             "outside the map");
    $display("PERF-INFO %0d column commands, %0d without an insert of their line; %0d REFab, %s",
             mon.n_col, mon.n_col_unmatched, mon.n_refab,
             $sformatf("%0d REFsb, %0d illegal commands decoded", mon.n_refsb, mon.n_illegal));
    $display("PERF-INFO largest wait from the AXI handshake of a read %0d, of a write %0d cycles",
             mon.max_axi_wait_rd, mon.max_axi_wait_wr);
    $display("PERF-INFO largest wait from the AXI handshake in subchannel 0 %0d, in 1 %0d cycles",
             mon.max_axi_wait_sc[0], mon.max_axi_wait_sc[1]);
    $display("PERF-INFO %0d AXI line waits matched with another open request of their line %s%0d",
             mon.n_axi_shared, "and direction; largest wait of the others ", mon.max_axi_wait_sole);
    $display("PERF-INFO largest queue wait of a read %0d, of a write %0d cycles", mon.max_wait_rd,
             mon.max_wait_wr);
    $display("PERF-INFO largest queue wait in subchannel 0 %0d, in subchannel 1 %0d cycles",
             mon.max_wait_sc[0], mon.max_wait_sc[1]);
    if (mon.n_axi_wait == 0) fail("no AXI line wait was measured");
    if (mon.n_wait == 0) fail("no queue wait was measured");
    if (mon.n_pending() != 0) begin
      fail($sformatf("%0d queue inserts never had a column command", mon.n_pending()));
    end
    complete = (mon.n_pending() == 0);
    check_bound(
        "starve", "max_wait_ddr5", mon.max_axi_wait,
        complete && (mon.n_axi_wait > 0) && (mon.n_axi_open() == 0) && (mon.n_axi_unmapped == 0),
        "largest wait from the AXI handshake");
    check_bound("starve_queue", "max_queue_wait_ddr5", mon.max_wait, complete && (mon.n_wait > 0),
                "largest wait from the queue insertion");
  endtask

endclass
