// ard_test_ecc_poison: poisoned lines. A partial write to a line that was never written merges
// with an uncorrectable old line and is written poisoned (the complement of its address folded
// in). Each such line, read one at a time in an idle controller, must be answered SLVERR after
// exactly one DFI read (POISON is not retried); the model predicts POISON from the stored burst.
// A full-line write then makes the line clean again (OKAY with the new data).
class ard_test_ecc_poison extends ard_test_ecc_base;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  virtual task body();
    bit [39:0] a;
    int la;
    int unsigned n_rd;
    int unsigned slv0;
    int unsigned okay0;
    ard_axi_txn t;
    ecc_setup();
    env.sb.enable_pred();
    env.sb.cov_src = ard_cov::ES_POISON;
    env.sb.cov_shape = ard_cov::SH_ADDR;
    for (int i = 0; i < 8; i++) begin
      a = region_base(0) + 40'(i * 67 + 3) * 40'(LINE_BYTES);
      la = line_of(a);
      // One beat with a partial strobe: the rest of the line is merged from DRAM.
      t = make_txn(1'b1, 16'h3, a, 0);
      t.strb[0] = STRB_W'($urandom()) | STRB_W'(1);
      t.strb[0][STRB_W-1] = 1'b0;
      env.drv[0].submit(t);
      env.drain(drain_cycles);
      env.wait_dram_idle(500);
      slv0 = slverr_of(la);
      single_read(a, n_rd);
      if (slverr_of(la) - slv0 != LINE_BYTES / STRB_W) begin
        fail($sformatf("poisoned line %08h: not answered SLVERR", la));
      end
      if (n_rd != 1)
        fail($sformatf("poisoned line %08h: %0d DFI reads (POISON is not retried)", la, n_rd));
      single_write(a);
      // The scoreboard predicts the class from the DRAM contents at the AR: the full write must
      // be in DRAM first (a read behind a queued write is served from the write buffer).
      env.wait_dram_idle(500);
      okay0 = okay_of(la);
      single_read(a, n_rd);
      if (okay_of(la) - okay0 != LINE_BYTES / STRB_W) begin
        fail($sformatf("line %08h rewritten after poison: not answered OKAY", la));
      end
    end
    require_pred(ard_model_pkg::MODEL_ERR_POISON, "poisoned lines");
  endtask

endclass
