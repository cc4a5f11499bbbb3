// ard_test_ecc_ca_rd: command/address errors on RD commands from the device model. Directed,
// one read at a time in an idle controller: a flipped column pin (A3..A9) makes the device
// return another line of the open row, whose codeword carries another address: the model
// decodes it as ADDR; the read must be retried (two or more DFI reads) and answered with the
// correct data (the retry has no error). Then random 1-pin, 2-pin and all-pin errors on RD under
// random read traffic of every port: every read returns correct data or SLVERR, never OKAY with
// wrong data. Lines that a corrupted command may have damaged (an all-pin error can turn RD into
// ACT or WR) are accepted as detectably bad in the end-of-test storage check.
class ard_test_ecc_ca_rd extends ard_test_ecc_base;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  virtual task body();
    bit [39:0] a;
    int la;
    int lb;
    int unsigned pin;
    int unsigned n_rd;
    int cls;
    logic [NUM_PINS*8-1:0] raw;
    ard_model_pkg::model_burst_t burst;
    ard_model_pkg::model_line_t line;
    int arx;
    int unsigned okay0;
    ecc_setup();
    for (int p = 0; p < NP; p++)
      env.preload_range(region_base(p), int'(region_size / 40'(LINE_BYTES)));
    for (int i = 0; i < 8; i++) begin
      a = region_base(0) + 40'($urandom_range(int'(region_size / 40'(LINE_BYTES)) - 1)) *
          40'(LINE_BYTES);
      la = line_of(a);
      // Open the row first, so that the erroneous RD reaches an open bank.
      single_read(a, n_rd);
      pin = 3 + (i % 7);
      lb = la ^ (1 << (pin - 3));
      void'(env.ddr.peek(lb, raw));
      burst = '0;
      burst[NUM_PINS*8-1:0] = raw;
      cls = ard_model_pkg::ard_model_decode(burst, la, line, arx);
      if (cls != ard_model_pkg::MODEL_ERR_ADDR || arx != lb) begin
        fail($sformatf(
             "model: line %08h read at %08h decodes as class %0d address %08h", lb, la, cls, arx));
      end
      env.cov.sample_ecc(cls, ard_cov::ES_CA_RD, ard_cov::SH_ADDR, 0);
      okay0 = okay_of(la);
      env.ddr.inject_ca_error_mask(24'(1) << pin, "RD", 1);
      env.cov.sample_err(ard_cov::ET_CA_1PIN, ard_cov::EC_RD, 0);
      single_read(a, n_rd);
      env.ddr.clear_faults();
      if (n_rd < 2)
        fail($sformatf("line %08h: CA error on A%0d: %0d DFI reads (no retry)", la, pin, n_rd));
      if (okay_of(la) - okay0 != LINE_BYTES / STRB_W) begin
        fail($sformatf("line %08h: CA error on A%0d: not answered OKAY", la, pin));
      end
    end
    // Random CA errors on RD under traffic.
    env.expect_write_faults = 1'b1;
    env.sb.fault_window++;
    for (int k = 0; k < 3; k++) begin
      env.ddr.inject_ca_error((k == 2) ? 0 : k + 1, "RD", 4);
      env.cov.sample_err(
          (k == 0) ? ard_cov::ET_CA_1PIN : ((k == 1) ? ard_cov::ET_CA_2PIN : ard_cov::ET_CA_ALL),
          ard_cov::EC_RD, 0);
      random_traffic(20, 1'b1, 0, 3);
      env.drain(drain_cycles);
      env.ddr.clear_faults();
    end
    random_traffic(20, 1'b1, 0, 3);
    env.drain(drain_cycles);
    env.sb.fault_window--;
  endtask

endclass
