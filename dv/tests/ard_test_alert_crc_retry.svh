// ard_test_alert_crc_retry: the test plan's corner case "ALERT_n during the write-CRC beats of
// the next write while a read retry is queued". Each round injects a device fault on the next
// read burst (uncorrectable: the read is retried) and a transmission error on a CRC beat of the
// next write, then sends a single-line read on one port and a four-line write (back-to-back
// WR commands) on another; the device model's tCRC_ALERT is set to its shortest value (3 nCK),
// so that ALERT_n falls while the next write's CRC beats are on the bus. The write must be
// re-issued (no damaged line, no escape in the storage scan), the read must return correct data
// or an error response, and clean reads afterwards OKAY with the model's data. The device model
// counts the alerts that fell during a later write's CRC beats; none fails the test.
class ard_test_alert_crc_retry extends ard_test_ca_base;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
    watchdog_cycles = 2_000_000;
  endfunction

  virtual function void configure();
    env.dcfg.wr_crc_en     = 1'b1;
    env.dcfg.crc_alert_lat = 3;
  endfunction

  virtual task body();
    int unsigned esc;
    int unsigned dmg;
    int unsigned beats;
    int unsigned ndev;
    int unsigned pw;
    beats = LINE_BYTES / STRB_W;
    ndev  = ard_tb_cfg_pkg::TB_NUM_PINS / ard_tb_cfg_pkg::TB_DEV_W;
    pw    = (NP > 1) ? NP - 1 : 0;
    for (int p = 0; p < NP; p++)
      env.preload_range(region_base(p), int'(region_size / 40'(LINE_BYTES)));
    env.ddr.crc_err_fatal = 1'b0;
    for (int i = 0; i < 24; i++) begin
      env.sb.fault_window++;
      env.ddr.inject_data_fault(1'b1, $urandom_range(ndev - 1), 8'hff, 1'b1, 1'b0);
      env.ddr.inject_wr_bus_error($urandom_range(ard_tb_cfg_pkg::TB_NUM_PINS - 1), 8, 1);
      env.drv[0].submit(
          make_txn(
          1'b0, 16'(i % 4), region_base(0) + 40'($urandom_range(1000)) * LINE_BYTES, beats - 1));
      env.drv[pw].submit(
          make_txn(1'b1, 16'(4 + i % 4), region_base(pw) + 40'(4 * i) * LINE_BYTES, 4 * beats - 1));
      env.drain(drain_cycles);
      env.wait_dram_idle();
      env.ddr.clear_faults();
      env.sb.fault_window--;
      scan(1'b0, esc, dmg);
      if (esc != 0 || dmg != 0) begin
        fail($sformatf(
             "round %0d: %0d write escapes, %0d damaged lines (write not re-issued)", i, esc, dmg));
      end
      random_traffic(2, 1'b1, 0, 3);
      env.drain(drain_cycles);
    end
    $display("CORNER ALERT/CRC/RETRY: CRC alerts %0d, of them during a later write's CRC beats %0d",
             env.ddr.n_crc_err, env.ddr.n_crc_alert_on_crc);
    if (env.ddr.n_crc_alert_on_crc == 0) begin
      fail("ALERT_n never fell during the CRC beats of a later write: the corner was not reached");
    end
  endtask

endclass
