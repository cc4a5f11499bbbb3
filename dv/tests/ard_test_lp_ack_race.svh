// ard_test_lp_ack_race: a wake-up that withdraws the DFI low-power request in the cycle in
// which the acknowledge rises (doc/units/refresh.rst, "DFI low-power handshake and clock
// disable" and "Acknowledge drop": the exit waits until dfi_lp_ack is low; no CKE rise, no
// exit and no command until the acknowledge falls). REF_CTRL.lp_pd_en with REF_PD_IDLE = 20;
// the DFI agent acknowledges ACK_DELAY cycles after the request and keeps the acknowledge
// ACK_OFF cycles after the request falls. A first round measures the acknowledge delay and
// the read-to-withdrawal latency; then each round submits a read timed so that its wake-up
// withdraws the request around the cycle of the acknowledge, sweeping the submit time over
// cycles -SWEEP..+SWEEP of that estimate. Checks: no CKE rise and no command on the DFI while
// dfi_lp_ack is high (the test's monitor and the device model's DFI rules), the read answered
// (scoreboard), no fault; at least one round must have withdrawn the request in the cycle in
// which the acknowledge rose (else the check did not run, which fails).
class ard_test_lp_ack_race extends ard_test_lp_base;

  localparam int unsigned ACK_DELAY = 70;
  localparam int unsigned ACK_OFF = 10;
  localparam int unsigned PD_IDLE = 20;
  localparam int unsigned ROUNDS = 28;
  localparam int SWEEP = 3;

  int unsigned n_cke_acked;   // CKE rises while dfi_lp_ack is high
  int unsigned n_cmd_acked;   // cycles with a command while dfi_lp_ack is high
  int unsigned n_race;        // rounds with the withdrawal in the cycle of the acknowledge
  int unsigned n_rounds;
  int unsigned n_skipped;     // rounds whose request another wake-up withdrew first
  longint      lat_sum;       // read-to-withdrawal latencies seen (estimate of the next)
  int unsigned lat_n;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
    watchdog_cycles = 600000;
  endfunction

  virtual function void configure();
    env.dcfg.lp_ack_delay   = ACK_DELAY;
    env.dcfg.lp_ack_max     = ACK_DELAY;
    env.dcfg.lp_ack_off_min = ACK_OFF;
    env.dcfg.lp_ack_off_max = ACK_OFF;
  endfunction

  task watch_lp();
    bit [NR-1:0] cke_prev;
    cke_prev = '1;
    forever begin
      @(posedge env.ctrl.clk);
      if (env.dfi_vif.dfi_lp_ack === 1'b1) begin
        if (env.dfi_vif.dfi_cs_n !== '1) n_cmd_acked++;
        for (int r = 0; r < NR; r++) begin
          for (int p = 0; p < 4; p++) begin
            if (env.dfi_vif.dfi_cke[p][r] === 1'b1 && !cke_prev[r]) n_cke_acked++;
          end
        end
      end
      for (int r = 0; r < NR; r++) cke_prev[r] = (env.dfi_vif.dfi_cke[3][r] === 1'b1);
    end
  endtask

  // Waits for the next low-power request (its index in the rise record), from an idle state.
  task wait_request(string what, output int idx);
    int unsigned n0;
    longint      t;
    n0 = n_edges(E_REQ_RISE);
    wait_edge(E_REQ_RISE, n0, 40000, t);
    idx = (t < 0) ? -1 : int'(n0);
    if (t < 0) fail({what, ": no low-power request"});
  endtask

  // One read on a random port at cycle t_sub; lat is the cycles from the submit to the fall
  // of the request, -1 if it did not fall, -2 if it fell before t_sub (another wake-up: a
  // REF at the postponement limit), when no read is sent.
  task wake_at(string what, longint t_sub, output longint t_fall, output longint lat);
    int unsigned p;
    int unsigned n0;
    n0 = n_edges(E_REQ_FALL);
    while (cyc < t_sub && n_edges(E_REQ_FALL) == n0) @(posedge env.ctrl.clk);
    if (n_edges(E_REQ_FALL) != n0) begin
      t_fall = lp_req_fall[n0];
      lat    = -2;
      return;
    end
    p = $urandom_range(NP - 1);
    env.drv[p].submit(lp_txn(p, 0));
    wait_edge(E_REQ_FALL, n0, 2000, t_fall);
    lat = (t_fall < 0) ? -1 : t_fall - t_sub;
    if (t_fall < 0) fail({what, ": request not withdrawn after a read"});
  endtask

  // The acknowledge rise of request `idx` (before the next request), or -1 if it had none.
  function longint ack_of(int idx);
    longint r;
    longint nxt;
    r   = lp_req_rise[idx];
    nxt = (idx + 1 < lp_req_rise.size()) ? lp_req_rise[idx+1] : -1;
    foreach (lp_ack_rise[i]) begin
      if (lp_ack_rise[i] >= r && (nxt < 0 || lp_ack_rise[i] < nxt)) return lp_ack_rise[i];
    end
    return -1;
  endfunction

  virtual task body();
    int     idx;
    longint t_fall;
    longint lat;
    longint ack_dly;
    longint lat_est;
    preload_all();
    start_observers();
    fork
      watch_lp();
    join_none
    wr_reg(A_REF_CTRL, REF_CTRL_RESET | REF_CTRL_LP_PD);
    wr_reg(A_REF_PD_IDLE, PD_IDLE);
    // Calibration: acknowledge delay as seen on the DFI, and the wake-up latency of a read.
    traffic(4, 50, 0);
    env.drain(drain_cycles);
    wait_request("calibration", idx);
    if (idx < 0) return;
    wait_cycles(ACK_DELAY + 20);
    ack_dly = ack_of(idx);
    if (ack_dly < 0) begin
      fail("calibration: request not acknowledged");
      return;
    end
    ack_dly -= lp_req_rise[idx];
    wake_at("calibration", cyc + 1, t_fall, lat);
    if (lat == -2) fail("calibration: request withdrawn before the read");
    if (lat < 0) return;
    lat_sum = lat;
    lat_n   = 1;
    lat_est = lat;
    env.drain(drain_cycles);
    $display("lp_ack_race test: acknowledge %0d cycles after the request, read to withdrawal %0d",
             ack_dly, lat_est);
    for (int unsigned rnd = 0; rnd < ROUNDS; rnd++) begin
      string  what;
      int     off;
      longint t_ack;
      what = $sformatf("round %0d", rnd);
      off  = int'(rnd % (2 * SWEEP + 1)) - SWEEP;
      traffic(2, 50, 0);
      env.drain(drain_cycles);
      wait_request(what, idx);
      if (idx < 0) return;
      wake_at(what, lp_req_rise[idx] + ack_dly - lat_est + longint'(off), t_fall, lat);
      if (lat == -1) return;
      wait_cycles(ACK_OFF + 40);
      t_ack = ack_of(idx);
      if (lat == -2) begin
        n_skipped++;
      end else begin
        n_rounds++;
        if (t_ack == t_fall) n_race++;
        // The latency varies by a cycle or two with the clock phases: aim at its mean.
        lat_sum += lat;
        lat_n++;
        lat_est = (lat_sum + longint'(lat_n / 2)) / longint'(lat_n);
      end
      $display("lp_ack_race test: %s: offset %0d, request %0d, withdrawn %0d, acknowledge %0d",
               what, off, lp_req_rise[idx], t_fall, t_ack);
      env.drain(drain_cycles);
    end
    wr_reg(A_REF_PD_IDLE, 0);
    wr_reg(A_REF_CTRL, REF_CTRL_RESET);
    traffic(6, 50, 10);
    env.drain(drain_cycles);
    if (n_cke_acked != 0) fail($sformatf("%0d CKE rises while dfi_lp_ack was high", n_cke_acked));
    if (n_cmd_acked != 0) begin
      fail($sformatf("%0d cycles with a command while dfi_lp_ack was high", n_cmd_acked));
    end
    if (n_race == 0) fail("no round withdrew the request in the cycle of the acknowledge");
    expect_no_fault("end");
    $display("lp_ack_race test: %0d rounds (%0d more withdrawn by a REF), %0d withdrawals in %s",
             n_rounds, n_skipped, n_race, "the cycle of the acknowledge");
  endtask

endclass
