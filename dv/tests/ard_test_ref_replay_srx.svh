// ard_test_ref_replay_srx: the refresh manager's extra REFs of the 2x / 4x mode after a recovery
// that re-issued a REF which the device had executed. In the mode of +FGR (4x by default) a
// software REF of rank a is followed by a software ZQCS of rank b whose CA parity is inverted
// (INJ_CTRL kind 3 with CIM_INJ_SEL = ZQCS): at server-rdimm a = 1 and b = 0, and the device
// ignores rank 0's commands only; at automotive-x8 a = b = 0 and the ZQCS comes tRFC of the mode
// after the REF. CIM_ALERT_WIN[7:0] is raised to cover the time from the REF to the alert
// (SCHED_RETIRE with it). The REF lies in the alert window: the device executed it and the recovery
// re-issues it, so the device has one REF more than the refresh manager acknowledged. The refresh
// manager's count is aligned so that it is a multiple of the mode at the self-refresh entry that
// follows: the device's count is then not, and it needs the extra REFs after the exit. Checks: the
// alert, the recovery and both re-issues happened; the device model's count of the REFs sent (here
// the device's) is one above the refresh manager's; at the exit the device model asked for the
// extra REFs; the refresh manager sends them (the REFs between SRX and ZQ), before any ACT (the
// device model checks it with every timing and refresh rule); the command integrity monitor, whose
// count follows the commands it let pass, flags nothing (after such a recovery it does not require
// the extra REFs); the scoreboard checks every read.
class ard_test_ref_replay_srx extends ard_test_ref_replay_base;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
    fgr = 4;
  endfunction

  virtual function void configure();
    super.configure();
    // The REF and the ZQCS are an APB write apart, at one rank at least tRFC of the mode (and a
    // few cycles of the refresh manager and the scheduler); the alert is seen at most 12
    // cycles after the ZQCS.
    alert_win = (((fgr == 2) ? env.dcfg.rfc2 : env.dcfg.rfc4) + 3) / 4 + 64;
  endfunction

  virtual task body();
    int          ra;
    int          rb;
    int          debt;
    int unsigned grp;
    bit          pend;
    bit [31:0]   alerts0;
    bit [31:0]   replays0;
    bit [31:0]   mnt0;
    bit [31:0]   v;
    bit [31:0]   st;
    int unsigned par0;
    int unsigned extra0;
    int unsigned refs0;
    int unsigned dev0;
    int          n;
    int          want;
    ra = (NR > 1) ? 1 : 0;
    rb = 0;
    refi_cyc = env.dcfg.refi / 4 / fgr;
    $display("ref_replay_srx: mode %0dx, interval %0d cycles, REF rank %0d, ZQCS rank %0d", fgr,
             refi_cyc, ra, rb, ", CA parity window %0d cycles", alert_win);
    preload();
    traffic(8);
    env.drain(drain_cycles);
    check_monitor_quiet("traffic before the alert");
    // The scenario: every rank pulls in a few REFs, rank a's count one short of a multiple of
    // the mode, then its REF and the ZQCS whose CA parity is inverted.
    pull_in();
    align_count(ra, fgr - 1);
    rd_reg(A_ALERT_COUNT, alerts0);
    rd_reg(A_REPLAY_COUNT, replays0);
    rd_reg(A_REPLAY_MNT_COUNT, mnt0);
    par0  = env.ddr.n_par_err;
    refs0 = obs.count(ra, ard_ref_obs::EV_REF);
    dev0  = env.ddr.rk[ra].grp_n;
    env.ddr.par_err_fatal = 1'b0;
    wr_reg(A_CIM_INJ_SEL, 32'h0000_000a);  // command ZQCS (10), n - 1 = 0
    wr_reg(A_INJ_CTRL, 32'h0000_0033);  // enable, once, kind CA parity (3)
    // The REF first (on the DFI), then the ZQCS; at one rank the ZQCS waits for tRFC.
    wr_reg(A_REF_CMD, 32'h1 << ra);
    for (int k = 0; k < WAIT_MAX && obs.count(ra, ard_ref_obs::EV_REF) == refs0; k++) begin
      wait_cycles(1);
    end
    wr_reg(A_REF_CMD, 32'h1 << (8 + rb));
    wait_recovery(replays0);
    wr_reg(A_INJ_CTRL, 32'h0);
    env.ddr.par_err_fatal = 1'b1;
    rd_reg(A_ALERT_COUNT, v);
    if (v != alerts0 + 1) fail($sformatf("%0d ALERT_n pulses counted, 1 expected", v - alerts0));
    rd_reg(A_REPLAY_MNT_COUNT, v);
    if (v < mnt0 + 2) begin
      fail($sformatf("the recovery re-issued %0d commands, the REF and the ZQCS expected", v - mnt0
           ));
    end
    if (env.ddr.n_par_err != par0 + 1) begin
      fail($sformatf(
           "the device model saw %0d CA parity errors, 1 expected", env.ddr.n_par_err - par0));
    end
    if (obs.count(ra, ard_ref_obs::EV_REF) != refs0 + 2) begin
      fail($sformatf(
           "rank %0d: %0d REFs on the DFI, the REF and its re-issue expected",
           ra,
           obs.count(
               ra, ard_ref_obs::EV_REF
           ) - refs0
           ));
    end
    rd_reg(A_CIM_STATUS, st);
    if (!st[3] || st[5] || st[6] || st[7]) begin
      fail($sformatf("CIM_STATUS %08h: CA parity alert expected, no gap, limit or timeout", st));
    end
    rank_state(ra, debt, grp, pend);
    $display("ref_replay_srx: after the recovery rank %0d: refresh manager count %0d, device %0d",
             ra, grp, env.ddr.rk[ra].grp_n);
    if (env.ddr.rk[ra].grp_n != dev0 + 2) begin
      fail($sformatf(
           "rank %0d: the device executed %0d REFs, the REF and its re-issue expected",
           ra,
           env.ddr.rk[ra].grp_n - dev0
           ));
    end
    if ((grp % fgr) != 0 || (env.ddr.rk[ra].grp_n % fgr) != 1) begin
      fail($sformatf(
           "rank %0d: REF counts %0d (refresh manager) and %0d (device), %s",
           ra,
           grp,
           env.ddr.rk[ra].grp_n,
           "a multiple of the mode and one more expected"
           ));
    end
    check_monitor_quiet("the recovery");
    wr_reg(A_CIM_STATUS, 32'h0000_03ff);
    // Self-refresh with the device's count not a multiple of the mode, then traffic on every
    // rank.
    extra0 = env.ddr.rk[ra].n_srx_extra;
    self_refresh();
    traffic(12);
    env.drain(drain_cycles);
    if (env.ddr.rk[ra].n_srx_extra != extra0 + 1) begin
      fail($sformatf("rank %0d: the device model did not ask for the extra REFs after the exit", ra
           ));
    end
    if (sr_debt[ra] > 0) begin
      fail($sformatf(
           "rank %0d: debt %0d at the entry: postponed REFs would follow the exit", ra, sr_debt[ra]
           ));
    end
    n    = refs_after_srx(ra, t_srx);
    want = fgr + ((sr_debt[ra] > 0) ? sr_debt[ra] : 0);
    $display("ref_replay_srx: rank %0d: %0d REFs between SRX and ZQ (debt %0d in self-refresh)",
             ra, n, sr_debt[ra]);
    if (n < want || n > want + 1) begin
      fail($sformatf(
           "rank %0d: %0d REFs between SRX and ZQ, %0d expected (%0d extra, debt %0d)",
           ra,
           n,
           want,
           fgr,
           sr_debt[ra]
           ));
    end
    check_monitor_quiet("traffic after the self-refresh exit");
  endtask

endclass
