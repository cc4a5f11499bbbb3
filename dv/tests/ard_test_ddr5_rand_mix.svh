// ard_test_ddr5_rand_mix: random reads and writes on all four ports of server-ddr5 at once,
// over all ports' regions preloaded through the backdoor, so that reads race other ports'
// writes on both subchannels: first full-line INCR bursts with random data, then every burst
// kind (INCR, WRAP, FIXED, narrow sizes, unaligned starts) with partial strobes on a quarter of
// the write beats (read-modify-write of the line). The scoreboard checks every response
// against the C++ model; the storage check decodes every line of both subchannels.
class ard_test_ddr5_rand_mix extends ard_test_base;

  int unsigned n_full = 120;
  int unsigned n_mixed = 120;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  virtual function void configure();
    if (!ard_tb_cfg_pkg::TB_IS_DDR5) fail("a server-ddr5 test run in another configuration");
  endfunction

  task phase(int unsigned n, bit full_line, int partial_pct);
    fork
      begin
        for (int p = 0; p < NP; p++) begin
          automatic int pp = p;
          fork
            begin
              ard_axi_txn t;
              for (int unsigned i = 0; i < n; i++) begin
                t = new();
                t.addr_lo = 40'h0;
                t.addr_hi = region_base(NP) - 1;
                t.full_line = full_line;
                t.max_len = 15;
                t.id_max = 16'd15;
                t.partial_strb_pct = partial_pct;
                t.urandomize($urandom_range(1, 0) == 1);
                env.drv[pp].submit(t);
              end
            end
          join_none
        end
        wait fork;
      end
    join
  endtask

  virtual task body();
    for (int p = 0; p < NP; p++)
      env.preload_range(region_base(p), int'(region_size / 40'(LINE_BYTES)));
    phase(n_full, 1'b1, 0);
    phase(n_mixed, 1'b0, 25);
  endtask

endclass
