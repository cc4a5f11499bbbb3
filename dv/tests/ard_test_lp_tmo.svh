// ard_test_lp_tmo: the low-power acknowledge timeout at the top level. The DFI agent withholds
// dfi_lp_ack; REF_LP[31:16] holds a random timeout T. Expected from the register description:
// the request is withdrawn and fault source tmo_lp (21) is reported T to T + FAULT_LAT cycles
// after the request rose, with the source's programmed severity on o_fault_*, FAULT_STATUS,
// FAULT_SRC_STATUS, REF_FAULT[0], IRQ_STATUS.fault and o_irq; the ranks stay in power-down
// without a new request until they wake; traffic then runs (scoreboard-checked) and W1C
// clears every report. Phases: (1) reset severity (fatal); (2) severity programmed to UE;
// (3) timeout 0 (no check): the request stays unanswered, no fault, a read withdraws it;
// (4) the agent answers again within T: no fault; (5) the agent acknowledges but never drops
// dfi_lp_ack after the request falls: fault source 21 T to T + FAULT_LAT cycles after the
// request fell, REF_FAULT[2], no command and no CKE rise while the acknowledge stays high (the
// device model checks both), the ranks stay in power-down; once the agent drops it the waiting
// traffic runs.
class ard_test_lp_tmo extends ard_test_lp_base;

  localparam int unsigned PD_IDLE = 48;

  int unsigned tmo;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
    watchdog_cycles = 600000;
  endfunction

  virtual function void configure();
    env.dcfg.lp_ack_missing = 1'b1;
    env.dcfg.lp_ack_off_max = 8;
    tmo = $urandom_range(64, 600);
  endfunction

  task wait_req(string what, output longint t_req);
    int unsigned k;
    k = 0;
    while (env.dfi_vif.dfi_lp_ctrl_req !== 1'b1 && k < 40000) begin
      @(posedge env.ctrl.clk);
      k++;
    end
    if (env.dfi_vif.dfi_lp_ctrl_req !== 1'b1) begin
      fail({what, ": no low-power request when idle"});
      t_req = -1;
    end else begin
      t_req = lp_req_rise[$];
    end
  endtask

  // One missing acknowledge with the severity `sev` programmed for tmo_lp.
  task timeout_phase(string what, int unsigned sev);
    longint      t_req;
    longint      t_fall;
    longint      t_flt;
    int unsigned n_fall;
    int unsigned n_rise;
    int unsigned n_flt;
    int unsigned kind;
    bit [31:0]   v;
    kind = (sev == SEV_FATAL) ? E_FATAL : (sev == SEV_UE) ? E_UE : E_CE;
    set_sev(SRC_TMO_LP, sev);
    wr_reg(A_REF_PD_IDLE, PD_IDLE);
    traffic(10, 50);
    env.drain(drain_cycles);
    n_flt = n_edges(kind);
    wait_req(what, t_req);
    if (t_req < 0) return;
    n_fall = n_edges(E_REQ_FALL);
    n_rise = n_edges(E_REQ_RISE);
    wait_edge(E_REQ_FALL, n_fall, tmo + 2 * FAULT_LAT, t_fall);
    wait_edge(kind, n_flt, 2 * FAULT_LAT, t_flt);
    if (t_fall < 0) begin
      fail($sformatf(
           "%s: request not withdrawn within %0d cycles (timeout %0d)",
           what,
           tmo + 2 * FAULT_LAT,
           tmo
           ));
    end else if (t_fall - t_req < tmo || t_fall - t_req > tmo + FAULT_LAT) begin
      fail($sformatf(
           "%s: request withdrawn %0d cycles after it rose, timeout %0d", what, t_fall - t_req, tmo
           ));
    end
    if (t_flt < 0) begin
      fail($sformatf("%s: no fault output of severity %0d", what, sev));
    end else if (t_flt - t_req < tmo || t_flt - t_req > tmo + FAULT_LAT) begin
      fail($sformatf("%s: fault %0d cycles after the request, timeout %0d", what, t_flt - t_req, tmo
           ));
    end
    $display("lp_tmo test: %s: request withdrawn after %0d, fault after %0d cycles (T = %0d)",
             what, t_fall - t_req, t_flt - t_req, tmo);
    expect_fault(what, SRC_TMO_LP, sev);
    rd_reg(A_REF_FAULT, v);
    if (v != 32'h1) fail($sformatf("%s: REF_FAULT %08h, expected 1", what, v));
    // No new request in the same low-power period; the ranks stay in power-down.
    wait_cycles(2 * tmo);
    if (n_edges(E_REQ_RISE) != n_rise) fail({what, ": request raised again after the timeout"});
    for (int r = 0; r < NR; r++) begin
      if (!env.ddr.rk[r].in_pd && !env.ddr.rk[r].in_sr) begin
        fail($sformatf("%s: rank %0d left power-down without a wake-up need", what, r));
      end
    end
    // Recovery: traffic runs and is checked by the scoreboard (power-down off, so that no new
    // low-power period times out before the reports are cleared).
    wr_reg(A_REF_PD_IDLE, 0);
    traffic(10, 50);
    env.drain(drain_cycles);
    clear_faults(what);
    wait_cycles(2 * tmo);
    expect_no_fault({what, " after W1C"});
  endtask

  // The fail-safe state after a fatal fault (FAILSAFE_CTRL.en, reset on) is switched off: this
  // test checks the low-power timeouts' reports with the controller serving on after each; the fail-safe reaction is checked by the failsafe_* tests (common to every fatal source).
  localparam bit [11:0] A_FAILSAFE_CTRL = 12'hb40;

  virtual task program_extra();
    super.program_extra();
    wr_reg(A_FAILSAFE_CTRL, 32'h0);
  endtask

  virtual task body();
    longint t_req;
    preload_all();
    start_observers();
    wr_reg(A_IRQ_ENABLE, 32'h1 << IRQ_FAULT_BIT);
    wr_reg(A_REF_LP, (32'(tmo) << 16) | 32'h0000_0082);
    wr_reg(A_REF_CTRL, REF_CTRL_RESET | REF_CTRL_LP_PD);
    timeout_phase("fatal", SEV_FATAL);
    timeout_phase("ue", SEV_UE);
    set_sev(SRC_TMO_LP, SEV_FATAL);
    // (3) No check: the request stays up without an answer and without a fault.
    wr_reg(A_REF_LP, 32'h0000_0082);
    wr_reg(A_REF_PD_IDLE, PD_IDLE);
    traffic(10, 50);
    env.drain(drain_cycles);
    wait_req("no check", t_req);
    wait_cycles(tmo + 4 * FAULT_LAT);
    if (env.dfi_vif.dfi_lp_ctrl_req !== 1'b1) fail("no check: request withdrawn without a need");
    expect_no_fault("no check");
    traffic(10, 50);
    env.drain(drain_cycles);
    // (4) The agent answers within the timeout again.
    env.dcfg.lp_ack_missing = 1'b0;
    env.dcfg.lp_ack_delay   = 1;
    env.dcfg.lp_ack_max     = (tmo > 32) ? tmo - 32 : 1;
    wr_reg(A_REF_LP, (32'(tmo) << 16) | 32'h0000_0082);
    for (int i = 0; i < 3; i++) begin
      traffic(10, 50);
      env.drain(drain_cycles);
      wait_req("answered", t_req);
      wait_cycles(tmo + 2 * FAULT_LAT);
      if (env.dfi_vif.dfi_lp_ack !== 1'b1) fail("answered: request not acknowledged");
    end
    traffic(10, 50);
    env.drain(drain_cycles);
    expect_no_fault("answered");
    drop_phase();
    wr_reg(A_REF_PD_IDLE, 0);
    wr_reg(A_REF_CTRL, REF_CTRL_RESET);
  endtask

  // (5) dfi_lp_ack held high after the request falls.
  task drop_phase();
    longint      t_req;
    longint      t_ack;
    longint      t_fall;
    longint      t_flt;
    int unsigned n_ack;
    int unsigned n_fall;
    int unsigned n_flt;
    int unsigned n_cmd;
    bit [31:0]   v;
    traffic(10, 50);
    env.drain(drain_cycles);
    wait_req("ack held", t_req);
    if (t_req < 0) return;
    // The acknowledge of this request: the first rise from its own rise on (a request of the
    // previous idle period may have been acknowledged after this phase began).
    n_ack = 0;
    while (n_ack < n_edges(E_ACK_RISE) && edge_at(E_ACK_RISE, n_ack) < t_req) n_ack++;
    wait_edge(E_ACK_RISE, n_ack, tmo, t_ack);
    if (t_ack < 0) begin
      fail("ack held: request not acknowledged");
      return;
    end
    env.dcfg.lp_ack_stuck = 1'b1;
    wait_cycles(20);
    n_fall = n_edges(E_REQ_FALL);
    n_flt  = n_edges(E_FATAL);
    // A read wakes the ranks: the request falls, the acknowledge stays.
    fork
      env.drv[0].submit(lp_txn(0, 0));
    join_none
    wait_edge(E_REQ_FALL, n_fall, 400, t_fall);
    if (t_fall < 0) begin
      fail("ack held: request not withdrawn for a read");
      env.dcfg.lp_ack_stuck = 1'b0;
      return;
    end
    n_cmd = cmds_total();
    wait_edge(E_FATAL, n_flt, tmo + 2 * FAULT_LAT, t_flt);
    if (t_flt < 0) begin
      fail($sformatf(
           "ack held: no fault within %0d cycles of the withdrawal (T = %0d)",
           tmo + 2 * FAULT_LAT,
           tmo
           ));
    end else if (t_flt - t_fall < tmo || t_flt - t_fall > tmo + FAULT_LAT) begin
      fail($sformatf("ack held: fault %0d cycles after the withdrawal, T = %0d", t_flt - t_fall, tmo
           ));
    end
    $display("lp_tmo test: ack held: request %0d, acknowledge %0d, fell %0d, fault %0d cycles %s",
             t_req, t_ack, t_fall, t_flt - t_fall, $sformatf("after it (T = %0d)", tmo));
    expect_fault("ack held", SRC_TMO_LP, SEV_FATAL);
    rd_reg(A_REF_FAULT, v);
    if (v != 32'h4) fail($sformatf("ack held: REF_FAULT %08h, expected 4", v));
    wait_cycles(2 * tmo);
    if (cmds_total() != n_cmd) begin
      fail($sformatf("ack held: %0d commands while dfi_lp_ack stayed high", cmds_total() - n_cmd));
    end
    if (env.dfi_vif.dfi_lp_ack !== 1'b1) fail("ack held: the agent dropped the acknowledge");
    for (int r = 0; r < NR; r++) begin
      if (!env.ddr.rk[r].in_pd && !env.ddr.rk[r].in_sr) begin
        fail($sformatf("ack held: rank %0d left power-down with the acknowledge high", r));
      end
    end
    // The PHY drops the acknowledge: the read and the traffic run.
    env.dcfg.lp_ack_stuck = 1'b0;
    wr_reg(A_REF_PD_IDLE, 0);
    env.drain(drain_cycles);
    traffic(10, 50);
    env.drain(drain_cycles);
    clear_faults("ack held");
    wait_cycles(2 * tmo);
    expect_no_fault("ack held after W1C");
  endtask

endclass
