// ard_test_quiesce_idle: the idle timers while a quiesce without quiesce_sr is acknowledged
// (doc/units/refresh.rst, "Quiesce" step 3: REF and the periodic ZQCS are the only commands
// while acknowledged). REF_SR_IDLE random 300..600, REF_CTRL.quiesce_sr = 0; rounds with
// REF_PD_IDLE = 0 (the request follows the traffic at once, so the ranks are closed by PREA)
// and REF_PD_IDLE = 30 (the request after every rank has entered power-down). Each round holds
// i_quiesce_req HOLD cycles after o_quiesce_ack, longer than REF_SR_IDLE, then releases it.
// Checks while acknowledged: no self-refresh entry, no power-down entry or exit (device model
// rank states), no command but REF and ZQCS, no data enable, no AXI request taken; the
// acknowledge holds until the release; traffic afterwards is answered (scoreboard); no fault.
class ard_test_quiesce_idle extends ard_test_lp_base;

  localparam int unsigned ROUNDS = 4;
  localparam int unsigned HOLD = 3000;
  localparam int unsigned PD_IDLE = 30;
  localparam int unsigned ACK_MAX = 100000;

  bit          watching;
  int unsigned n_sre;        // self-refresh entries while acknowledged (device model)
  int unsigned n_pd_change;  // power-down entries and exits while acknowledged
  int unsigned n_quiesced;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
    watchdog_cycles = 900000;
  endfunction

  // Rank power states of the device model while `watching` (set at the acknowledge).
  task watch_ranks();
    bit [NR-1:0] sr_prev;
    bit [NR-1:0] pd_prev;
    forever begin
      @(posedge env.ctrl.clk);
      for (int r = 0; r < NR; r++) begin
        if (watching && env.ddr.rk[r].in_sr && !sr_prev[r]) n_sre++;
        if (watching && (env.ddr.rk[r].in_pd != pd_prev[r])) n_pd_change++;
        sr_prev[r] = env.ddr.rk[r].in_sr;
        pd_prev[r] = env.ddr.rk[r].in_pd;
      end
    end
  endtask

  task wait_all_pd(string what);
    int unsigned k;
    bit          ok;
    k = 0;
    do begin
      @(posedge env.ctrl.clk);
      k++;
      ok = 1'b1;
      for (int r = 0; r < NR; r++) if (!env.ddr.rk[r].in_pd) ok = 1'b0;
    end while (!ok && k < 5000);
    if (!ok) fail({what, ": ranks not in power-down before the quiesce"});
  endtask

  task round(string what, bit pd);
    int unsigned k;
    int unsigned c0;
    int unsigned ref0;
    int unsigned zq0;
    int unsigned de0;
    int unsigned hs0;
    int unsigned sre0;
    int unsigned pdc0;
    int unsigned d_other;
    traffic(6, 50, 10);
    if (pd) begin
      env.drain(drain_cycles);
      wait_all_pd(what);
    end
    env.ctrl.quiesce_req <= 1'b1;
    k = 0;
    while (env.ctrl.quiesce_ack !== 1'b1 && k < ACK_MAX) begin
      @(posedge env.ctrl.clk);
      k++;
    end
    if (env.ctrl.quiesce_ack !== 1'b1) begin
      fail($sformatf("%s: no acknowledge within %0d cycles", what, ACK_MAX));
      env.ctrl.quiesce_req <= 1'b0;
      return;
    end
    n_quiesced++;
    c0   = cmds_total();
    ref0 = cmds("REF");
    zq0  = cmds("ZQ");
    de0  = n_data_en;
    hs0  = 0;
    for (int p = 0; p < NP; p++) hs0 += n_hs_acked[p];
    sre0 = n_sre;
    pdc0 = n_pd_change;
    watching = 1'b1;
    for (int unsigned i = 0; i < HOLD; i++) begin
      @(posedge env.ctrl.clk);
      if (env.ctrl.quiesce_ack !== 1'b1) begin
        fail($sformatf("%s: acknowledge dropped %0d cycles into the hold", what, i));
        break;
      end
    end
    watching = 1'b0;
    // An SRE decodes as REF on the command pins; the device model's rank states tell it apart.
    d_other = (cmds_total() - c0) - (cmds("REF") - ref0) - (cmds("ZQ") - zq0);
    if (n_sre != sre0) begin
      fail($sformatf("%s: %0d self-refresh entries while acknowledged", what, n_sre - sre0));
    end
    if (n_pd_change != pdc0) begin
      fail($sformatf(
           "%s: %0d power-down entries or exits while acknowledged", what, n_pd_change - pdc0));
    end
    if (d_other != 0) begin
      fail($sformatf("%s: %0d commands other than REF and ZQCS while acknowledged", what, d_other));
    end
    if (n_data_en != de0) fail($sformatf("%s: data enables while acknowledged", what));
    for (int p = 0; p < NP; p++) hs0 -= n_hs_acked[p];
    if (hs0 != 0) fail($sformatf("%s: AXI requests taken while acknowledged", what));
    $display("quiesce_idle test: %s: acknowledge after %0d cycles, %0d REF in %0d cycles", what, k,
             cmds("REF") - ref0, HOLD);
    env.ctrl.quiesce_req <= 1'b0;
    k = 0;
    while (env.ctrl.quiesce_ack !== 1'b0 && k < 5000) begin
      @(posedge env.ctrl.clk);
      k++;
    end
    if (env.ctrl.quiesce_ack !== 1'b0) fail({what, ": acknowledge still high after the release"});
  endtask

  virtual task body();
    int unsigned sr_idle;
    preload_all();
    start_observers();
    fork
      watch_ranks();
    join_none
    wr_reg(A_REF_CTRL, REF_CTRL_RESET);
    for (int unsigned rnd = 0; rnd < ROUNDS; rnd++) begin
      bit pd;
      pd = rnd % 2;
      sr_idle = $urandom_range(300, 600);
      wr_reg(A_REF_SR_IDLE, sr_idle);
      wr_reg(A_REF_PD_IDLE, pd ? PD_IDLE : 0);
      round($sformatf("round %0d (REF_SR_IDLE %0d, REF_PD_IDLE %0d)", rnd, sr_idle, pd ? PD_IDLE : 0
            ), pd);
      env.drain(drain_cycles);
    end
    wr_reg(A_REF_SR_IDLE, 0);
    wr_reg(A_REF_PD_IDLE, 0);
    traffic(6, 50, 10);
    env.drain(drain_cycles);
    expect_no_fault("end");
    if (n_quiesced != ROUNDS) fail($sformatf("%0d quiesces acknowledged", n_quiesced));
  endtask

endclass
