// ard_test_rd_fault: data faults injected by the device model on returned read data, each
// persistent for a stretch of random reads of every port, no device marked (threshold marking
// off): one pin, two pins of one device and a whole x4 device (at automotive-x8, where a whole
// unmarked device, 8 symbols, is beyond the code's capacity: four pins of one device). The C++
// model predicts each line's class from the burst the device returns; all of these are CE and
// the scoreboard requires OKAY with the corrected (original) data on every beat of every such
// line, and at least one CE line. A single-shot pin fault follows: the one read that meets it
// must be corrected too (no error response is accepted), then clean traffic.
class ard_test_rd_fault extends ard_test_ecc_base;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  virtual task body();
    int unsigned d;
    int unsigned j0;
    int unsigned j1;
    ecc_setup();
    for (int p = 0; p < NP; p++)
      env.preload_range(region_base(p), int'(region_size / 40'(LINE_BYTES)));
    random_traffic(20, 1'b1, 0, 3);
    env.drain(drain_cycles);
    // One pin.
    rd_fault(1'b0, $urandom_range(NUM_PINS - 1), 8'($urandom_range(1, 255)));
    faulted_traffic(30, ard_cov::ES_RD_DATA, ard_cov::SH_PIN1);
    // Two pins of one device.
    d  = $urandom_range(NUM_DEV - 1);
    j0 = $urandom_range(DEV_W - 1);
    j1 = (j0 + $urandom_range(1, DEV_W - 1)) % DEV_W;
    rd_fault(1'b0, pin_of(d, j0), 8'($urandom_range(1, 255)));
    rd_fault(1'b0, pin_of(d, j1), 8'($urandom_range(1, 255)));
    faulted_traffic(30, ard_cov::ES_RD_DATA, ard_cov::SH_PIN2);
    // A whole device (x8: four of its pins), random pattern and all ones.
    for (int k = 0; k < 2; k++) begin
      d = $urandom_range(NUM_DEV - 1);
      if (DEV_W == 4) begin
        rd_fault(1'b1, d, (k == 0) ? 8'($urandom_range(1, 255)) : 8'hff);
      end else begin
        for (int j = 0; j < 4; j++) begin
          rd_fault(1'b0, pin_of(d, (j * 2 + k) % DEV_W), (k == 0) ? 8'($urandom_range(1, 255
                   )) : 8'hff);
        end
      end
      faulted_traffic(30, ard_cov::ES_RD_DATA, ard_cov::SH_DEV);
    end
    require_pred(ard_model_pkg::MODEL_ERR_CE, "correctable faults");
    // A single-shot pin fault: the first read that meets it is corrected (one symbol: CE), so
    // every read is answered OKAY with correct data.
    env.ddr.inject_data_fault(1'b0, $urandom_range(NUM_PINS - 1), 8'h5a, 1'b1, 1'b0);
    random_traffic(10, 1'b1, 0, 3);
    env.drain(drain_cycles);
    env.ddr.clear_faults();
    // After the faults are cleared every read is clean again.
    random_traffic(30, 1'b1, 30, 3);
  endtask

endclass
