// ard_test_seq_ctrlupd_race: a controller update withdrawn at its timeout in the cycle in
// which the PHY raises the acknowledge (doc/units/safety.rst, "PHY and controller updates":
// the sequencer holds dfi_ctrlupd_req until the acknowledge or TMO_CTRLUPD, withdraws it and
// resumes when the acknowledge has dropped). TMO_CTRLUPD = TMO with tmo_ctrlupd at CE
// severity (no fail-safe), CTRLUPD_INTERVAL = INTERVAL under continuous random traffic; the
// DFI agent keeps the acknowledge ACK_OFF cycles after the request falls and answers each
// request after a delay swept over TMO - 4 .. TMO + 6 cycles, so that one delay puts the
// acknowledge into the cycle of the withdrawal. Checks: no command and no data enable on the
// DFI while dfi_ctrlupd_ack is high (the test's monitor and the device model's DFI rules),
// every read answered (scoreboard), no fault source but tmo_ctrlupd; at least one update must
// have had its acknowledge rise in the cycle of the withdrawal (else the check did not run,
// which fails).
class ard_test_seq_ctrlupd_race extends ard_test_seq_base;

  localparam int unsigned TMO = 40;
  localparam int unsigned INTERVAL = 400;
  localparam int unsigned ACK_OFF = 8;
  localparam int unsigned ROUNDS = 22;
  localparam int unsigned SWEEP = 11;

  bit          stop_traffic;
  longint      req_fall[$];
  longint      ack_rise[$];
  int unsigned n_race;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
    watchdog_cycles = 600000;
  endfunction

  virtual function void configure();
    env.dcfg.ctrlupd_ack_off = ACK_OFF;
    env.dcfg.ctrlupd_ack_max = 0;
    env.dcfg.ctrlupd_ack_delay = int'(TMO) - 4;
  endfunction

  task watch_edges();
    bit prev_req;
    bit prev_ack;
    prev_req = 1'b0;
    prev_ack = 1'b0;
    forever begin
      @(posedge env.ctrl.clk);
      if ((env.dfi_vif.dfi_ctrlupd_req !== 1'b1) && prev_req) req_fall.push_back(env.ctrl.cycle);
      if ((env.dfi_vif.dfi_ctrlupd_ack === 1'b1) && !prev_ack) ack_rise.push_back(env.ctrl.cycle);
      prev_req = (env.dfi_vif.dfi_ctrlupd_req === 1'b1);
      prev_ack = (env.dfi_vif.dfi_ctrlupd_ack === 1'b1);
    end
  endtask

  task traffic_loop();
    while (!stop_traffic) random_traffic(4, 1'b1, 50, 3);
  endtask

  virtual task body();
    bit [31:0] v;
    for (int p = 0; p < NP; p++) begin
      env.preload_range(region_base(p), int'(region_size / 40'(LINE_BYTES)));
    end
    write_region(16);
    // tmo_ctrlupd (source 19, FAULT_SEV1[7:6]) at CE, every other source at its reset severity
    wr_reg(A_FAULT_SEV1, 32'h000a_aa2a);
    wr_reg(A_TMO_CTRLUPD, TMO);
    fork
      begin
        fork
          watch_updates();
          watch_edges();
          traffic_loop();
          begin
            wr_reg(A_CTRLUPD_INTERVAL, INTERVAL);
            for (int unsigned rnd = 0; rnd < ROUNDS; rnd++) begin
              int unsigned n0;
              env.dcfg.ctrlupd_ack_delay = int'(TMO) - 4 + int'(rnd % SWEEP);
              n0 = req_fall.size();
              while (req_fall.size() == n0) wait_cycles(1);
              wait_cycles(ACK_OFF + 8);
              foreach (ack_rise[i]) if (ack_rise[i] == req_fall[n0]) n_race++;
              $display("seq_ctrlupd_race test: round %0d: acknowledge delay %0d, request fell %0d",
                       rnd, env.dcfg.ctrlupd_ack_delay, req_fall[n0]);
            end
            wr_reg(A_CTRLUPD_INTERVAL, 0);
            stop_traffic = 1'b1;
          end
        join_any
        wait (stop_traffic);
        wait_idle();
        disable fork;
      end
    join
    if (n_bus_busy != 0) begin
      fail($sformatf("%0d cycles with a command or data enable during an update", n_bus_busy));
    end
    if (n_race == 0) fail("no acknowledge rose in the cycle of a withdrawal at the timeout");
    rd_reg(A_FAULT_SRC_STATUS, v);
    if ((v & ~(32'h1 << SRC_TMO_CTRLUPD)) != 0) begin
      fail($sformatf("FAULT_SRC_STATUS %08h: a source other than tmo_ctrlupd", v));
    end
    $display("seq_ctrlupd_race test: %0d controller updates, %0d acknowledges in the cycle %s",
             n_ctrlupd_seen, n_race, "of a withdrawal");
  endtask

endclass
