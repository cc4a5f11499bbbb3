// ard_test_ddr5_perf_idle_lat: idle row-hit read latency at server-ddr5 (test plan), as the
// DDR4 perf_idle_lat: open-page policy, a line written and read once (its row is left open),
// the controller idle, then single-line reads of it on port 0, 200 cycles apart. Latency = AR
// handshake to the first R beat, less the PHY read latency (the RD command's first phase to
// the first dfi_rddata_valid phase), in controller cycles rounded up
// (ard_test_ddr5_perf_lat_mon). A read counts as an idle row hit only if the device models
// executed no ACT during it (a refresh in between closes the row); at least two of the four
// clean reads must count. Target: at most 13 cycles (architecture page, server-ddr5 targets:
// the 12 of server-rdimm and the burst's second cycle). Then a corrected line: one x4 device
// of the line's subchannel flipped on all 16 beats of the next read (both codewords CE, the
// C++ model's prediction), answered OKAY with the written data; target: at most 8 cycles more,
// 21 cycles.
class ard_test_ddr5_perf_idle_lat extends ard_test_ddr5_perf_base;

  localparam int unsigned BEATS_PER_LINE = LINE_BYTES / STRB_W;
  localparam int unsigned CLEAN_READS = 4;
  localparam real CLEAN_TARGET = 13.0;
  localparam real CORR_TARGET = 21.0;

  ard_test_ddr5_perf_lat_mon lat_mon;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  virtual task program_extra();
    env.regs.set_field("page_policy", 0);
  endtask

  function int unsigned act_count();
    return env.ddr5.sc[0].n_act + env.ddr5.sc[1].n_act;
  endfunction

  // One read of line a on port 0 on the idle controller; lat < 0 if it was not measured,
  // row_hit: no ACT while it ran.
  task one_read(bit [39:0] a, output real lat, output bit row_hit);
    int unsigned act0;
    act0 = act_count();
    lat_mon.clear_result();
    env.drv[0].submit(make_txn(1'b0, 16'h1, a, BEATS_PER_LINE - 1));
    env.drain(20000);
    lat = lat_mon.last_lat;
    row_hit = (act_count() == act0);
  endtask

  virtual task body();
    real         lat;
    real         lat_min;
    real         lat_corr;
    bit          row_hit;
    int unsigned n_hits;
    bit [39:0]   a;
    int          la;
    int unsigned c;
    int unsigned okay0;
    int unsigned faults0;
    int          cls;
    lat_mon = new(env.dfi5_vif[0], env.dfi5_vif[1], real'(env.ctrl.clk_ps));
    env.mon[0].add_listener(lat_mon);
    fork
      lat_mon.run();
    join_none
    a = 40'h2000;
    env.drv[0].submit(make_txn(1'b1, 16'h1, a, BEATS_PER_LINE - 1));
    env.drain(20000);
    one_read(a, lat, row_hit);
    lat_min = 1.0e9;
    n_hits = 0;
    for (int i = 0; i < CLEAN_READS; i++) begin
      wait_cycles(200);
      one_read(a, lat, row_hit);
      $display("PERF-INFO idle row-hit read %0d: %0.2f cycles beyond the PHY read latency%s", i,
               lat, row_hit ? "" : " (not a row hit: an ACT ran, not counted)");
      $display(
          "PERF-INFO   AR to DFI RD %0.2f, PHY read latency %0.2f, first valid to first R %0.2f",
          lat_mon.last_ar_to_rd, lat_mon.last_phy_lat, lat_mon.last_valid_to_r);
      if (lat < 0) fail("the latency of the read was not measured");
      if (row_hit && lat >= 0) begin
        n_hits++;
        if (lat < lat_min) lat_min = lat;
      end
    end
    if (n_hits < 2) begin
      fail($sformatf("only %0d of %0d reads were idle row hits", n_hits, CLEAN_READS));
    end
    check_perf("idle_rowhit_read_latency_ddr5", $ceil(lat_min), "cycles", "<=", CLEAN_TARGET);
    // Corrected line: one x4 device flipped on both codewords of the next read.
    if (ard_model_pkg::ard_model_map(longint'(a), la) == 0) fail("the line is outside the map");
    c       = ard_scoreboard::subch_of(la);
    okay0   = env.sb.line_okay.exists(la) ? env.sb.line_okay[la] : 0;
    faults0 = env.ddr5.sc[c].n_data_faults;
    wait_cycles(200);
    env.ddr5.sc[c].inject_data_fault(ard_ddr5_model_t::DF_FLIP, 1'b1, 3, 16'hffff, 1'b0);
    env.sb.add_rd5_fault(0, 1'b1, 3, 16'hffff, 1'b0);
    cls = env.sb.predict_line5(la);
    one_read(a, lat_corr, row_hit);
    env.sb.clear_rd_faults();
    $display("PERF-INFO corrected-line read: %0.2f cycles beyond the PHY read latency (%0.2f more",
             lat_corr, lat_corr - lat_min);
    $display("PERF-INFO   than the clean read), model class %0d, row hit %0d", cls, row_hit);
    if (cls != ard_model_pkg::MODEL_ERR_CE) fail($sformatf("the model classes the fault %0d", cls));
    if (env.ddr5.sc[c].n_data_faults == faults0) fail("the device fault was not applied");
    if ((env.sb.line_okay.exists(la) ? env.sb.line_okay[la] : 0) != okay0 + BEATS_PER_LINE) begin
      // Answered otherwise than OKAY with the corrected data: the target is missed.
      $display("PERF-INFO corrected-line read not answered OKAY on every beat");
      check_perf("corrected_read_latency_ddr5", $ceil(lat_corr), "cycles", "<=", CORR_TARGET, 1'b1);
    end else if (lat_corr < 0) begin
      fail("the latency of the corrected read was not measured");
    end else begin
      check_perf("corrected_read_latency_ddr5", $ceil(lat_corr), "cycles", "<=", CORR_TARGET);
    end
  endtask

endclass
