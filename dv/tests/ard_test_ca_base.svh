// ard_test_ca_base: common part of the command/address error tests: CA errors from the device
// model applied under traffic until they took effect, their records sampled into the coverage,
// and a scan of the device storage after each error window. The scan decodes every line the
// C++ model knows at its own address: a clean codeword of wrong data is a write escape, a line
// that does not decode cleanly is damaged (detectable); both are counted and printed, and
// repair() writes the expected line back through the backdoor so that later reads check the
// controller's recovery and not the damage left by an escape.
class ard_test_ca_base extends ard_test_base;

  int unsigned rec_seen;
  int unsigned n_escapes;       // write escapes over all scans
  int unsigned n_damaged;       // detectable damaged lines over all scans
  int unsigned n_unrepairable;  // lines whose expected value was not unique

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  // Every CA error record of the device model not yet sampled goes to the coverage.
  function void sample_records();
    while (rec_seen < env.ddr.ca_inj_log.size()) begin
      env.cov.sample_ca(env.ddr.ca_inj_log[rec_seen]);
      rec_seen++;
    end
  endfunction

  // CA errors on `count` commands of `kind` (the device model's filter) under full-line traffic
  // with wr_pct % writes; returns 1 when all were applied. Error responses are accepted inside
  // the window; the traffic is drained and the DFI idle at the end.
  task ca_window(int unsigned npins, string kind, int unsigned count, int wr_pct,
                 output bit applied);
    env.sb.fault_window++;
    env.ddr.inject_ca_error(npins, kind, count);
    for (int i = 0; i < 30 && env.ddr.ca_inj_pending() != 0; i++) begin
      random_traffic(4, 1'b1, wr_pct, 3);
    end
    applied = env.ddr.ca_inj_pending() == 0;
    env.ddr.clear_faults();
    env.drain(drain_cycles);
    env.wait_dram_idle();
    env.sb.fault_window--;
    sample_records();
  endtask

  // Scans the device storage; with fix = 1 repairs the lines found wrong. Returns the number of
  // escapes and damaged lines of this scan.
  function void scan(bit fix, output int unsigned esc, output int unsigned dmg);
    int                                     la;
    int                                     flags;
    int                                     v;
    bit                                     bad;
    bit                                     err_ok;
    bit                                     uniq;
    logic [8*ard_tb_cfg_pkg::TB_NUM_PINS-1:0] raw;
    ard_model_pkg::model_burst_t            burst;
    ard_model_pkg::model_line_t             line;
    ard_model_pkg::model_line_t             want;
    longint                                 now;
    esc = 0;
    dmg = 0;
    now = longint'($time) + 1;
    for (int i = 0; i < ard_model_pkg::ard_model_num_lines(); i++) begin
      la = ard_model_pkg::ard_model_line_at(i);
      if (!env.ddr.peek(la, raw)) continue;
      burst = '0;
      burst[8*ard_tb_cfg_pkg::TB_NUM_PINS-1:0] = raw;
      err_ok = 1'b0;
      uniq = 1'b1;
      want = '0;
      for (int b = 0; b < int'(LINE_BYTES); b++) begin
        void'(ard_model_pkg::ard_model_check_byte(la, b, 0, now, now, flags));
        if ((flags & ard_model_pkg::FLAG_ERR_OK) != 0) err_ok = 1'b1;
        v = ard_model_pkg::ard_model_expect_byte(la, b, now, now);
        if (v < 0) uniq = 1'b0;
        else want[b*8+:8] = 8'(v);
      end
      bad = 1'b0;
      if (ard_model_pkg::ard_model_classify(burst, la) == ard_model_pkg::MODEL_ERR_NONE) begin
        ard_model_pkg::ard_model_extract(burst, line);
        for (int b = 0; b < int'(LINE_BYTES); b++) begin
          if (ard_model_pkg::ard_model_check_byte(la, b, int'(line[b*8+:8]), now, now, flags) == 0)
            bad = 1'b1;
        end
        if (bad) esc++;
      end else if (!err_ok) begin
        bad = 1'b1;
        dmg++;
      end
      if (bad && fix) begin
        if (!uniq) begin
          n_unrepairable++;
          continue;
        end
        ard_model_pkg::ard_model_encode(want, la, 0, burst);
        env.ddr.poke(la, burst[8*ard_tb_cfg_pkg::TB_NUM_PINS-1:0]);
      end
    end
    n_escapes += esc;
    n_damaged += dmg;
  endfunction

endclass
