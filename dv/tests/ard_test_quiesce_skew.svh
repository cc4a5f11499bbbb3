// ard_test_quiesce_skew: the quiesce gate's clock crossing into the ports under skew of the
// quiesce state register (doc/units/refresh.rst, "Quiesce" step 1: the ports drop ARREADY at
// once and take no request while the quiesce is requested or acknowledged). Every port keeps
// reads pending all the time; rounds of quiesce request, acknowledge, a short hold and release.
// tb_top makes every change of the refresh manager's quiesce state register in more than one
// bit pass through the codes between the old and the new value, one bit at a time, each for a
// third of a port clock period after the controller clock edge (u_ctrl.q_skew_*): a physical
// register whose flops have unequal clock-to-Q delays does the same. A port clock edge inside
// such a window samples what the intermediate code drives into the crossing. Checks: no AR
// handshake on any port from GATE_LAT controller cycles after the request rose until it falls
// (the gate's latency bound), none while acknowledged, the reads answered (scoreboard), no
// fault; and at least MIN_EDGES port clock edges fell inside skew windows (else the check did
// not run, which fails). At RTL this shows a gate that is a decode of the state register (it
// passes through the intermediate codes); it cannot show glitches of the synthesized logic
// or of a flop's own output, nor skew of registers other than the quiesce state.
class ard_test_quiesce_skew extends ard_test_lp_base;

  localparam int unsigned ROUNDS = 48;
  localparam int unsigned GATE_LAT = 12;  // controller cycles: request to every ARREADY low
  localparam int unsigned MIN_EDGES = 20;
  localparam int unsigned ACK_MAX = 20000;

  bit          stop_reads;
  bit          gated;       // the request has been high for GATE_LAT cycles
  int unsigned n_ar_gated[NP];
  int unsigned n_quiesced;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
    watchdog_cycles = 900000;
  endfunction

  task port_reads(int unsigned p);
    while (!stop_reads) begin
      env.drv[p].submit(lp_txn(p, 0));
      wait_cycles($urandom_range(1, 4));
    end
  endtask

  task watch_ar(int unsigned p);
    forever begin
      @(posedge env.axi_vif[p].aclk);
      if (gated && env.axi_vif[p].arvalid && env.axi_vif[p].arready) n_ar_gated[p]++;
    end
  endtask

  task round(string what);
    int unsigned k;
    int unsigned hs0;
    env.ctrl.quiesce_req <= 1'b1;
    wait_cycles(GATE_LAT);
    gated = 1'b1;
    k = 0;
    while (env.ctrl.quiesce_ack !== 1'b1 && k < ACK_MAX) begin
      @(posedge env.ctrl.clk);
      k++;
    end
    if (env.ctrl.quiesce_ack !== 1'b1) begin
      fail($sformatf("%s: no acknowledge within %0d cycles", what, ACK_MAX));
    end else begin
      n_quiesced++;
    end
    hs0 = 0;
    for (int p = 0; p < NP; p++) hs0 += n_hs_acked[p];
    wait_cycles($urandom_range(20, 120));
    for (int p = 0; p < NP; p++) hs0 -= n_hs_acked[p];
    if (hs0 != 0) fail($sformatf("%s: AXI requests taken while acknowledged", what));
    gated = 1'b0;
    env.ctrl.quiesce_req <= 1'b0;
    k = 0;
    while (env.ctrl.quiesce_ack !== 1'b0 && k < 5000) begin
      @(posedge env.ctrl.clk);
      k++;
    end
    if (env.ctrl.quiesce_ack !== 1'b0) fail({what, ": acknowledge still high after the release"});
    wait_cycles($urandom_range(40, 200));
  endtask

  virtual task body();
    int unsigned n_gated;
    int unsigned skew_ps;
    preload_all();
    start_observers();
    for (int p = 0; p < NP; p++) begin
      automatic int pp = p;
      fork
        watch_ar(pp);
      join_none
    end
    // A third of the slowest port clock per intermediate code, at most two codes (three bits)
    // inside the controller cycle.
    skew_ps = 0;
    for (int p = 0; p < NP; p++) begin
      if (env.ctrl.aclk_ps[p] / 3 > skew_ps) skew_ps = env.ctrl.aclk_ps[p] / 3;
    end
    if (2 * skew_ps + 200 > env.ctrl.clk_ps) skew_ps = (env.ctrl.clk_ps - 200) / 2;
    env.ctrl.q_skew_ps = skew_ps;
    env.ctrl.q_skew_en = 1'b1;
    stop_reads = 1'b0;
    for (int p = 0; p < NP; p++) begin
      automatic int pp = p;
      fork
        port_reads(pp);
      join_none
    end
    wait_cycles(200);
    for (int unsigned rnd = 0; rnd < ROUNDS; rnd++) round($sformatf("round %0d", rnd));
    stop_reads = 1'b1;
    env.ctrl.q_skew_en = 1'b0;
    env.drain(drain_cycles);
    n_gated = 0;
    for (int p = 0; p < NP; p++) begin
      n_gated += n_ar_gated[p];
      if (n_ar_gated[p] != 0) begin
        fail($sformatf("port %0d: %0d AR taken while the quiesce gate was on", p, n_ar_gated[p]));
      end
    end
    if (env.ctrl.q_skew_edges < MIN_EDGES) begin
      fail($sformatf(
           "%0d port clock edges inside skew windows (at least %0d needed)",
           env.ctrl.q_skew_edges,
           MIN_EDGES
           ));
    end
    if (n_quiesced != ROUNDS) fail($sformatf("%0d quiesces acknowledged", n_quiesced));
    expect_no_fault("end");
    $display("quiesce_skew test: %0d rounds, %0d skewed state changes of %0d ps, %0d port %s",
             ROUNDS, env.ctrl.q_skew_n, skew_ps, env.ctrl.q_skew_edges,
             $sformatf("clock edges inside them, %0d AR taken while gated", n_gated));
  endtask

endclass
