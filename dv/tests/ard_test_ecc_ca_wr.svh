// ard_test_ecc_ca_wr: command/address errors on WR commands. Directed, one write at a time in an
// idle controller: a flipped column pin (A3..A9) makes the device store the line (its codeword
// folded with address A) at line B of the same row. A later read of B finds an address error:
// it must be retried (1 + retry_max DFI reads) and answered SLVERR. A later read of A returns the
// stale line, a valid codeword of A: this write escape is counted and printed (the specification
// counts escapes on writes); the scoreboard accepts the old value because the write was at risk.
// Then random 1-pin and 2-pin errors on WR under write and read traffic: every read returns
// correct data or an error response, never OKAY with data no write left there.
class ard_test_ecc_ca_wr extends ard_test_ecc_base;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  virtual task body();
    bit [39:0] a;
    bit [39:0] b;
    int la;
    int lb;
    int unsigned pin;
    int unsigned n_rd;
    int unsigned slv0;
    int unsigned esc0;
    ecc_setup();
    for (int p = 0; p < NP; p++)
      env.preload_range(region_base(p), int'(region_size / 40'(LINE_BYTES)));
    env.expect_write_faults = 1'b1;
    for (int i = 0; i < 6; i++) begin
      a = region_base(0) + 40'($urandom_range(int'(region_size / 40'(LINE_BYTES)) - 1)) *
          40'(LINE_BYTES);
      la = line_of(a);
      pin = 3 + $urandom_range(6);
      lb = la ^ (1 << (pin - 3));
      b = axi_of_line(0, lb);
      if (b == '1) begin
        fail($sformatf("no AXI address of line %08h in the region of port 0", lb));
        continue;
      end
      // Open the row, then the write with the CA error.
      single_read(a, n_rd);
      env.sb.wr_at_risk++;
      env.ddr.inject_ca_error_mask(24'(1) << pin, "WR", 1);
      env.cov.sample_err(ard_cov::ET_CA_1PIN, ard_cov::EC_WR, 0);
      single_write(a);
      env.wait_dram_idle(500);
      env.ddr.clear_faults();
      env.sb.wr_at_risk--;
      // The overwritten line: ADDR on every read, so SLVERR after the retries.
      env.sb.fault_window++;
      slv0 = slverr_of(lb);
      single_read(b, n_rd, 16'h7);
      env.sb.fault_window--;
      env.cov.sample_ecc(ard_pkg::ERR_ADDR, ard_cov::ES_CA_WR, ard_cov::SH_ADDR, 0);
      if (slverr_of(lb) - slv0 != LINE_BYTES / STRB_W) begin
        fail($sformatf(
             "line %08h overwritten by a write to %08h (A%0d flipped): not SLVERR", lb, la, pin));
      end
      if (n_rd != 1 + RETRY_MAX) begin
        fail($sformatf(
             "line %08h (address error): %0d DFI reads, expected %0d", lb, n_rd, 1 + RETRY_MAX));
      end
      // The intended line holds its old codeword: a write escape when read OKAY.
      esc0 = env.sb.n_wr_escapes;
      single_read(a, n_rd, 16'h8);
      if (env.sb.n_wr_escapes == esc0) begin
        $display("ECC: line %08h: the write that missed it was not read as stale", la);
      end
      // Restore both lines with clean writes for the rest of the test.
      single_write(a);
      single_write(b);
    end
    // Random CA errors on WR under traffic.
    env.sb.fault_window++;
    for (int k = 0; k < 2; k++) begin
      env.sb.wr_at_risk++;
      env.ddr.inject_ca_error(k + 1, "WR", 4);
      env.cov.sample_err((k == 0) ? ard_cov::ET_CA_1PIN : ard_cov::ET_CA_2PIN, ard_cov::EC_WR, 0);
      random_traffic(20, 1'b1, 60, 3);
      env.drain(drain_cycles);
      env.wait_dram_idle(500);
      env.ddr.clear_faults();
      env.sb.wr_at_risk--;
    end
    random_traffic(30, 1'b1, 0, 3);
    env.drain(drain_cycles);
    env.sb.fault_window--;
    $display("ECC: write escapes (stale lines read OKAY after a CA error on WR): %0d",
             env.sb.n_wr_escapes);
  endtask

endclass
