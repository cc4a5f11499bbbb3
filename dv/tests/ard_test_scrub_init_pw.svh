// ard_test_scrub_init_pw: ECC initialization followed at once by partial writes, from
// doc/units/scrub.rst ("ECC initialization"). The box is never written before: its lines hold
// the device model's pseudo-random content (uncorrectable). ECC_INIT_CTRL[0] fills it; as soon
// as SCRUB_INFO[3] is seen, every port sends partial writes (random strobes, narrow and
// unaligned) to lines of the box, while the fill writes may still be queued, then reads them
// back. No read-modify-write may find a poisoned or uncorrectable old line: every B and R is
// OKAY, the scoreboard checks the data (zero where no byte was written), the error log stays
// empty (no CE, ADDR, POISON, UE record), and every line of the box is stored as a clean
// codeword of the model's data.
class ard_test_scrub_init_pw extends ard_test_scrub_base;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  virtual task body();
    bit [31:0] d;
    scrub_setup();
    set_box();
    clear_log();
    wr(ECC_INIT_CTRL, 32'h1);
    // The model learns the fill as the lines' value before any later write can be seen.
    for (int unsigned i = 0; i < N_BOX; i++)
      ard_model_pkg::ard_model_preload(int'(box_line_at(i)), '0);
    for (int unsigned n = 0; n < 40000; n += 20) begin
      rd(SCRUB_INFO, d);
      if (d[3]) break;
      wait_cycles(20);
    end
    if (!d[3]) fail($sformatf("ECC initialization did not finish: SCRUB_INFO = %08h", d));
    // Partial writes from every port right after the fill, then reads of the same lines.
    fork
      begin
        for (int p = 0; p < NP; p++) begin
          automatic int pp = p;
          fork
            begin
              ard_axi_txn wt;
              bit [31:0] wl;
              // One beat inside one line: a narrow or full-width partial write.
              for (int k = 0; k < 12; k++) begin
                wl = box_line_at($urandom_range(N_BOX - 1));
                wt = make_txn(1'b1, 16'(k % 4), box_axi(wl) + 40'($urandom_range(LINE_BYTES - 1)),
                              0, $urandom_range($clog2(STRB_W)), 1);
                wt.strb[0] &= STRB_W'($urandom());
                env.drv[pp].submit(wt);
              end
            end
          join_none
        end
        wait fork;
      end
    join
    env.drain(drain_cycles);
    for (int unsigned i = 0; i < N_BOX; i += 3)
      env.drv[i%NP].submit(make_txn(
                           1'b0, 16'(i % 4), box_axi(box_line_at(i)), LINE_BYTES / STRB_W - 1));
    env.drain(drain_cycles);
    env.wait_dram_idle(500);
    if (env.sb.n_b_by_resp[2] != 0 || env.sb.n_r_by_resp[2] != 0)
      fail($sformatf(
           "error responses after the fill: B SLVERR %0d, R SLVERR %0d",
           env.sb.n_b_by_resp[2],
           env.sb.n_r_by_resp[2]
           ));
    expect_reg(ELOG_IRQ_STATUS, 32'h0, 32'h1fe, "no decoder or write-path error after the fill");
    elog.check_empty("after the fill and the partial writes");
    for (int unsigned i = 0; i < N_BOX; i++) expect_clean_stored(box_line_at(i), "box line");
    elog_verdict();
  endtask

endclass
