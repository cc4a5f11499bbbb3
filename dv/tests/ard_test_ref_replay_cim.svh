// ard_test_ref_replay_cim: the command integrity monitor's REF count of the 2x / 4x mode after
// a recovery that re-issued a REF which the device had ignored. In the mode of +FGR (2x by
// default) a REF of rank 0 gets an inverted CA parity (INJ_CTRL kind 3 with CIM_INJ_SEL =
// REF): the device ignores it and raises ALERT_n, the recovery re-issues it, so the device has
// executed it once and the monitor has let it pass twice. The REF count of the rank is aligned
// so that the refresh manager's count, which is the device's here, is a multiple of the mode
// at the self-refresh entry that follows: the device needs no extra REF after the exit, and the
// monitor, counting the REFs it let pass, would ask for them. Checks: one CA parity error in the
// device model, one alert, the recovery and the re-issue (the REF twice on the DFI); the
// monitor flags (and with +BLOCK=1 blocks) no command of the traffic after the exit, which
// reaches every rank with ACTs (the monitor is never stricter than the standard: after such a
// recovery the rank's count is uncertain, so the extra REFs are not required); the refresh
// manager sends the extra REFs of the mode after that exit (cim and refresh pages: after a
// recovery that re-issued a REF of the rank, the next SRX is followed by the extra REFs, as for
// a count that is not a multiple); the scoreboard checks every read, the device model every
// timing and refresh rule. The device model's refresh rules count the REFs sent on the bus,
// the ignored one included: it asks for the extra REFs at this exit as well.
class ard_test_ref_replay_cim extends ard_test_ref_replay_base;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
    fgr = 2;
  endfunction

  virtual task body();
    int          rk;
    int          debt;
    int unsigned grp;
    bit          pend;
    bit [31:0]   alerts0;
    bit [31:0]   replays0;
    bit [31:0]   mnt0;
    bit [31:0]   v;
    bit [31:0]   st;
    int unsigned par0;
    int unsigned refs0;
    int unsigned dev0;
    int          n;
    int          want;
    rk = 0;
    refi_cyc = env.dcfg.refi / 4 / fgr;
    $display("ref_replay_cim: mode %0dx, interval %0d cycles, blocking %0d", fgr, refi_cyc, block);
    preload();
    traffic(8);
    env.drain(drain_cycles);
    check_monitor_quiet("traffic before the alert");
    // The scenario: every rank pulls in a few REFs, the count one short of a multiple of the
    // mode, then the REF whose CA parity is inverted.
    pull_in();
    align_count(rk, fgr - 1);
    rd_reg(A_ALERT_COUNT, alerts0);
    rd_reg(A_REPLAY_COUNT, replays0);
    rd_reg(A_REPLAY_MNT_COUNT, mnt0);
    par0  = env.ddr.n_par_err;
    refs0 = obs.count(rk, ard_ref_obs::EV_REF);
    dev0  = env.ddr.rk[rk].grp_n;
    env.ddr.par_err_fatal = 1'b0;
    wr_reg(A_CIM_INJ_SEL, 32'h0000_0008);  // command REF (8), n - 1 = 0
    wr_reg(A_INJ_CTRL, 32'h0000_0033);  // enable, once, kind CA parity (3)
    wr_reg(A_REF_CMD, 32'h1 << rk);
    wait_recovery(replays0);
    wr_reg(A_INJ_CTRL, 32'h0);
    env.ddr.par_err_fatal = 1'b1;
    rd_reg(A_ALERT_COUNT, v);
    if (v != alerts0 + 1) fail($sformatf("%0d ALERT_n pulses counted, 1 expected", v - alerts0));
    rd_reg(A_REPLAY_MNT_COUNT, v);
    if (v < mnt0 + 1) fail("the recovery re-issued no REF");
    if (env.ddr.n_par_err != par0 + 1) begin
      fail($sformatf(
           "the device model saw %0d CA parity errors, 1 expected", env.ddr.n_par_err - par0));
    end
    if (obs.count(rk, ard_ref_obs::EV_REF) != refs0 + 2) begin
      fail($sformatf(
           "rank %0d: %0d REFs on the DFI, the REF and its re-issue expected",
           rk,
           obs.count(
               rk, ard_ref_obs::EV_REF
           ) - refs0
           ));
    end
    rd_reg(A_CIM_STATUS, st);
    if (!st[3] || st[5] || st[6] || st[7]) begin
      fail($sformatf("CIM_STATUS %08h: CA parity alert expected, no gap, limit or timeout", st));
    end
    rank_state(rk, debt, grp, pend);
    $display("ref_replay_cim: after the recovery rank %0d: refresh manager count %0d", rk, grp,
             ", REFs sent since the mode change %0d", env.ddr.rk[rk].grp_n);
    if ((grp % fgr) != 0) begin
      fail($sformatf(
           "rank %0d: refresh manager's REF count %0d, a multiple of %0d expected", rk, grp, fgr));
    end
    if (env.ddr.rk[rk].grp_n != dev0 + 2) begin
      fail($sformatf(
           "rank %0d: %0d REFs sent, the REF and its re-issue expected",
           rk,
           env.ddr.rk[rk].grp_n - dev0
           ));
    end
    check_monitor_quiet("the recovery");
    wr_reg(A_CIM_STATUS, 32'h0000_03ff);
    // Self-refresh with the device's count a multiple of the mode, then traffic on every rank.
    self_refresh();
    traffic(12);
    env.drain(drain_cycles);
    if (sr_debt[rk] > 0) begin
      fail($sformatf(
           "rank %0d: debt %0d at the entry: postponed REFs would follow the exit", rk, sr_debt[rk]
           ));
    end
    n    = refs_after_srx(rk, t_srx);
    want = fgr + ((sr_debt[rk] > 0) ? sr_debt[rk] : 0);
    $display("ref_replay_cim: rank %0d: %0d REFs between SRX and ZQ (debt %0d in self-refresh)",
             rk, n, sr_debt[rk]);
    if (n < want || n > want + 1) begin
      fail($sformatf(
           "rank %0d: %0d REFs between SRX and ZQ, %0d expected (%0d extra, debt %0d)",
           rk,
           n,
           want,
           fgr,
           sr_debt[rk]
           ));
    end
    check_monitor_quiet("traffic after the self-refresh exit");
  endtask

endclass
