// ard_test_ecc_mark: whole-device data faults after the device is marked failed through the
// DEV_MARK register. server-rdimm: one marked x4 device with a whole-device fault plus a pin
// fault in another device (4 erasures and one error: CE), then two marked devices with
// whole-device faults (8 erasures: CE). automotive-x8: one marked x8 device with a whole-device
// fault (8 erasures: CE). The model predicts every line's class with the marks; CE lines must
// be answered OKAY with corrected data. The marks are cleared at the end, and the faults
// removed, so later reads are clean.
class ard_test_ecc_mark extends ard_test_ecc_base;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  virtual task body();
    int unsigned d0;
    int unsigned d1;
    int unsigned d2;
    ecc_setup();
    for (int p = 0; p < NP; p++)
      env.preload_range(region_base(p), int'(region_size / 40'(LINE_BYTES)));
    d0 = $urandom_range(NUM_DEV - 1);
    d1 = (d0 + $urandom_range(1, NUM_DEV - 1)) % NUM_DEV;
    set_marks(2'b01, d0);
    rd_fault(1'b1, d0, 8'($urandom_range(1, 255)));
    if (DEV_W == 4) begin
      rd_fault(1'b0, pin_of(d1, $urandom_range(DEV_W - 1)), 8'($urandom_range(1, 255)));
      faulted_traffic(40, ard_cov::ES_RD_DATA, ard_cov::SH_DEV_PIN);
      // Two marked devices, both faulty.
      d2 = (d0 + $urandom_range(1, NUM_DEV - 1)) % NUM_DEV;
      set_marks(2'b11, d0, d2);
      rd_fault(1'b1, d0, 8'hff);
      rd_fault(1'b1, d2, 8'($urandom_range(1, 255)));
      faulted_traffic(40, ard_cov::ES_RD_DATA, ard_cov::SH_DEV2);
    end else begin
      faulted_traffic(40, ard_cov::ES_RD_DATA, ard_cov::SH_DEV);
      set_marks(2'b01, d1);
      rd_fault(1'b1, d1, 8'hff);
      faulted_traffic(40, ard_cov::ES_RD_DATA, ard_cov::SH_DEV);
    end
    // A marked device without a fault: clean lines stay clean.
    random_traffic(20, 1'b1, 0, 3);
    env.drain(drain_cycles);
    require_pred(ard_model_pkg::MODEL_ERR_CE, "marked-device faults");
    set_marks(2'b00, 0, 0);
    random_traffic(20, 1'b1, 30, 3);
  endtask

endclass
