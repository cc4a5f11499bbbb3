// ard_test_ref_hold_alert: a CA parity alert during the hold of a refresh mode change, on the
// MR3 write that changes the mode, with the longest alert window. In the mode of +FGR (2x by
// default; 4x with +FGR=4) every rank's REF count is left off a multiple of the mode by
// software REFs, so that the change begins with aligning REFs. Then CIM_ALERT_WIN[7:0] = 255,
// CIM_INJ_SEL = the next MRS, INJ_CTRL = CA parity once, MRS_CMD = rank 0's MR3 of 1x,
// REF_CTRL to 1x, REF_STATUS polled until mode_hold, and the driver's MR3 writes (rank 0
// first, which fails parity and is re-issued by the recovery), then REF_CMD.mode_done.
// +HOLD_TRAFFIC=1 keeps random reads and writes on every port from before the change until the
// recovery has finished, so that more than 16 commands of the history fall in the window (the
// replay gap: the recovery then takes every rank's count as uncertain). JEDEC DDR4 SDRAM
// standard, "Fine Granularity Refresh Mode", changing the refresh rate: the REF count of the
// 2x (4x) mode must be a multiple of 2 (4) when the mode changes; "Command/Address Parity":
// the commands of the alert window may or may not have been executed, the failing one is not.
// Checks: the device model reports nothing (its FGR rule at the MR3 it executes included);
// from the DFI alone (ard_ref_obs, ard_mr3_obs), for every rank at every MR3 that passes
// parity and changes the rank's mode, the REFs of the rank since its previous mode change or
// SRX are a multiple of the old mode, counting every REF and again without the REFs inside
// any alert window (CIM_ALERT_WIN[7:0] cycles back from the monitor's sight of ALERT_n, taken
// from the DFI's ALERT_n with WIN_SLACK cycles more); one alert, one CA parity error, rank 0's
// failing MR3 and its re-issue after the alert; the change completes (mode_pend clear,
// REF_CTRL and every device's MR3 in 1x); the scoreboard checks the traffic before and after.
class ard_test_ref_hold_alert extends ard_test_ref_replay_base;

  localparam int unsigned WIN = 255;  // CIM_ALERT_WIN[7:0], its largest value
  // The monitor sees ALERT_n one cycle after the PHY returns it and the PHY returns it in the
  // cycle after the DFI; a command of cycle s is on the DFI in cycle s + 1. The window in DFI
  // cycles is taken WIN_SLACK cycles longer than that, so no REF of the window is left out.
  localparam int unsigned WIN_SLACK = 4;
  localparam bit [11:0] A_MRS_CMD = 12'ha08;
  localparam bit [11:0] A_INIT_CTRL = 12'ha00;
  localparam bit [11:0] A_INIT_STATUS = 12'ha04;
  localparam bit [11:0] A_REPLAY_GAP_COUNT = 12'h91c;
  localparam int unsigned HOLD_POLLS = 800;  // REF_STATUS polls (16 cycles apart) for the hold

  ard_ref_obs  hobs;  // every REF and SRX from before the first mode change on
  ard_mr3_obs  mobs;  // every MR3 and ALERT_n edge, from the same cycle on
  bit          hold_traffic;
  bit          traffic_on;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
    fgr = 2;
    if (!$value$plusargs("HOLD_TRAFFIC=%d", hold_traffic)) hold_traffic = 1'b0;
  endfunction

  virtual function void configure();
    super.configure();
    alert_win = WIN;
  endfunction

  // Both observers from before the change to the test's mode (so the count of that mode
  // starts at the rank's own MR3), then the base's setup.
  virtual task program_extra();
    hobs    = new(env.dfi_vif);
    hobs.on = 1'b1;
    mobs    = new(env.dfi_vif);
    fork
      hobs.run();
      mobs.run();
    join_none
    super.program_extra();
  endtask

  // REFs of rank r in (t0, t1) of the whole run; with `unexec` only those outside every alert
  // window.
  function int unsigned refs_between(int r, longint t0, longint t1, bit unexec);
    int unsigned n;
    n = 0;
    foreach (hobs.evs[r][i]) begin
      bit in_win;
      if (hobs.evs[r][i].ev != ard_ref_obs::EV_REF) continue;
      if (hobs.evs[r][i].cyc <= t0 || hobs.evs[r][i].cyc >= t1) continue;
      in_win = 1'b0;
      foreach (mobs.alerts[a]) begin
        if (hobs.evs[r][i].cyc >= mobs.alerts[a] - longint'(WIN + WIN_SLACK) &&
            hobs.evs[r][i].cyc <= mobs.alerts[a]) begin
          in_win = 1'b1;
        end
      end
      if (!(unexec && in_win)) n++;
    end
    return n;
  endfunction

  // The standard's rule at every executed MR3 that changes a rank's mode, in both cases of the
  // alert windows. Returns the number of changes from 2x or 4x that were checked.
  function int unsigned check_counts();
    int unsigned n_chk;
    n_chk = 0;
    for (int r = 0; r < NR; r++) begin
      int unsigned mode;
      longint      t_start;
      mode    = 1;  // the device model starts initialized in 1x
      t_start = 0;
      foreach (mobs.mr3s[r][i]) begin
        ard_mr3_obs::mr3_t m;
        m = mobs.mr3s[r][i];
        if (!m.par_ok) continue;  // the device does not execute it
        // An SRX restarts the count (DDR4 standard, self-refresh entry and exit).
        foreach (hobs.evs[r][j]) begin
          if (hobs.evs[r][j].ev == ard_ref_obs::EV_SRX && hobs.evs[r][j].cyc > t_start &&
              hobs.evs[r][j].cyc < m.cyc) begin
            t_start = hobs.evs[r][j].cyc;
          end
        end
        if (m.fgr == mode) continue;
        if (mode > 1) begin
          int unsigned n_all;
          int unsigned n_exec;
          n_all  = refs_between(r, t_start, m.cyc, 1'b0);
          n_exec = refs_between(r, t_start, m.cyc, 1'b1);
          $display("ref_hold_alert: rank %0d MR3 %0dx -> %0dx at cycle %0d: %0d REFs of the", r,
                   mode, m.fgr, m.cyc, n_all, " mode since cycle %0d, %0d of them outside",
                   t_start, n_exec, " the alert windows");
          if ((n_all % mode) != 0) begin
            fail($sformatf(
                 "rank %0d: MR3 %0dx -> %0dx at cycle %0d after %0d REFs of the %0dx mode %s",
                 r,
                 mode,
                 m.fgr,
                 m.cyc,
                 n_all,
                 mode,
                 "(every REF executed): not a multiple of the mode"
                 ));
          end
          if ((n_exec % mode) != 0) begin
            fail($sformatf(
                 "rank %0d: MR3 %0dx -> %0dx at cycle %0d after %0d REFs of the %0dx mode %s",
                 r,
                 mode,
                 m.fgr,
                 m.cyc,
                 n_exec,
                 mode,
                 "(the REFs of the alert windows not executed): not a multiple of the mode"
                 ));
          end
          n_chk++;
        end
        mode    = m.fgr;
        t_start = m.cyc;
      end
    end
    return n_chk;
  endfunction

  task mrs_wait(int r);
    bit [31:0]   v;
    int unsigned n;
    n = 0;
    do begin
      wait_cycles(20);
      rd_reg(A_INIT_STATUS, v);
      n++;
    end while (!v[9] && n < 400);
    if (!v[9]) fail($sformatf("MR3 of rank %0d not acknowledged (INIT_STATUS %08h)", r, v));
  endtask

  // Traffic of the hold: every port submits without a pause (the driver waits at its outstanding
  // limit), mostly full-line writes, over every rank inside the preloaded lines, so that more
  // than 16 writes fall inside one alert window.
  task traffic_loop();
    for (int p = 0; p < NP; p++) begin
      automatic int pp = p;
      fork
        while (traffic_on) begin
          ard_axi_txn t;
          t = rand_txn(pp, 1'b1, 80, 3);
          t.addr = rank_addr($urandom_range(NR - 1), pp, (t.addr - region_base(pp)) % PRELOAD_SPAN);
          env.drv[pp].submit(t);
        end
      join_none
    end
  endtask

  virtual task body();
    bit [31:0]   alerts0;
    bit [31:0]   replays0;
    bit [31:0]   mnt0;
    bit [31:0]   gap0;
    bit [31:0]   v;
    bit [17:0]   op;
    int unsigned par0;
    int unsigned n;
    int unsigned n_alert0;
    int unsigned n_mr3_0;
    longint      t0;
    longint      t_hold;
    refi_cyc = env.dcfg.refi / 4 / fgr;
    $display("ref_hold_alert: mode %0dx, interval %0d cycles, CA parity window %0d cycles%s", fgr,
             refi_cyc, WIN, hold_traffic ? ", traffic in the hold" : "");
    preload();
    traffic(8);
    env.drain(drain_cycles);
    check_monitor_quiet("traffic before the change");
    pull_in();
    // Every rank's count off a multiple of the mode: the change starts with aligning REFs.
    for (int r = 0; r < NR; r++) align_count(r, $urandom_range(fgr - 1, 1));
    rd_reg(A_ALERT_COUNT, alerts0);
    rd_reg(A_REPLAY_COUNT, replays0);
    rd_reg(A_REPLAY_MNT_COUNT, mnt0);
    rd_reg(A_REPLAY_GAP_COUNT, gap0);
    par0 = env.ddr.n_par_err;
    n_alert0 = mobs.alerts.size();
    n_mr3_0 = mobs.mr3s[0].size();
    env.ddr.par_err_fatal = 1'b0;
    t0 = hobs.cyc;
    if (hold_traffic) begin
      traffic_on = 1'b1;
      fork
        traffic_loop();
      join_none
    end
    wr_reg(A_CIM_INJ_SEL, 32'h0000_0009);  // command MRS (9), n - 1 = 0
    wr_reg(A_INJ_CTRL, 32'h0000_0033);  // enable, once, kind CA parity (3)
    op = '0;
    op[3] = env.dcfg.gear_down_en;
    op[8:6] = 3'b000;
    wr_reg(A_MRS_CMD, (32'd3 << 18) | 32'(op));  // rank 0, MR3, 1x
    wr_reg(A_REF_CTRL, REF_CTRL_BASE);
    n = 0;
    do begin
      wait_cycles(16);
      rd_reg(A_REF_STATUS, v);
      n++;
    end while (v[13] && !v[14] && n < HOLD_POLLS);
    t_hold = hobs.cyc;
    if (!v[14]) fail($sformatf("change to 1x: ranks not held (REF_STATUS %08h)", v));
    $display("ref_hold_alert: REF_STATUS %08h at cycle %0d (%0d after the change began)", v,
             t_hold, t_hold - t0);
    wr_reg(A_INIT_CTRL, 32'h2);
    mrs_wait(0);
    for (int r = 1; r < NR; r++) begin
      wr_reg(A_MRS_CMD, (32'(r) << 24) | (32'd3 << 18) | 32'(op));
      wr_reg(A_INIT_CTRL, 32'h2);
      mrs_wait(r);
    end
    wr_reg(A_REF_CMD, 32'h1 << 16);
    wait_recovery(replays0);
    traffic_on = 1'b0;
    wr_reg(A_INJ_CTRL, 32'h0);
    env.drain(drain_cycles);
    env.ddr.par_err_fatal = 1'b1;
    // The alert and its recovery
    rd_reg(A_ALERT_COUNT, v);
    if (v != alerts0 + 1) fail($sformatf("%0d ALERT_n pulses counted, 1 expected", v - alerts0));
    if (env.ddr.n_par_err != par0 + 1) begin
      fail($sformatf(
           "the device model saw %0d CA parity errors, 1 expected", env.ddr.n_par_err - par0));
    end
    if (mobs.alerts.size() != n_alert0 + 1) begin
      fail($sformatf("%0d ALERT_n falls on the DFI, 1 expected", mobs.alerts.size() - n_alert0));
    end
    if (mobs.mr3s[0].size() != n_mr3_0 + 2) begin
      fail($sformatf(
           "rank 0: %0d MR3 writes on the DFI, the failing one and its re-issue expected",
           mobs.mr3s[0].size() - n_mr3_0
           ));
    end else if (mobs.alerts.size() == n_alert0 + 1) begin
      ard_mr3_obs::mr3_t m1;
      ard_mr3_obs::mr3_t m2;
      longint            ta;
      m1 = mobs.mr3s[0][n_mr3_0];
      m2 = mobs.mr3s[0][n_mr3_0+1];
      ta = mobs.alerts[n_alert0];
      $display("ref_hold_alert: rank 0 MR3 at cycle %0d (parity %s), ALERT_n at %0d, MR3 at %0d",
               m1.cyc, m1.par_ok ? "good" : "inverted", ta, m2.cyc, " (parity %s)",
               m2.par_ok ? "good" : "inverted");
      if (m1.par_ok || m1.cyc < t_hold || ta < m1.cyc || ta > m1.cyc + 32) begin
        fail("rank 0: its MR3 in the hold with the inverted parity, ALERT_n after it expected");
      end
      if (!m2.par_ok || m2.cyc < ta || m2.fgr != 1) begin
        fail("rank 0: the re-issue of its MR3 (1x, parity good) after ALERT_n expected");
      end
    end
    rd_reg(A_REPLAY_MNT_COUNT, v);
    if (v < mnt0 + 1) fail("the recovery re-issued no command (the MR3 expected)");
    $display("ref_hold_alert: the recovery re-issued %0d REF, MRS or ZQ commands", v - mnt0);
    rd_reg(A_REPLAY_GAP_COUNT, v);
    $display("ref_hold_alert: %0d replay gaps", v - gap0);
    if (hold_traffic && v == gap0) begin
      fail("traffic in the hold: no replay gap (the window was not overfilled)");
    end
    if (!hold_traffic && v != gap0) fail("a replay gap without traffic in the hold");
    rd_reg(A_CIM_STATUS, v);
    if (!v[3] || v[6] || v[7]) begin
      fail($sformatf("CIM_STATUS %08h: CA parity alert expected, no limit or timeout", v));
    end
    check_monitor_quiet("the recovery");
    wr_reg(A_CIM_STATUS, 32'h0000_03ff);
    // The standard's count at every mode change, both cases of the window.
    n = check_counts();
    if (n != NR) begin
      fail($sformatf("%0d mode changes from %0dx checked, one per rank expected", n, fgr));
    end
    // The change is complete.
    rd_reg(A_REF_STATUS, v);
    if (v[13] || v[14]) fail($sformatf("refresh mode 1x not applied (REF_STATUS %08h)", v));
    rd_reg(A_REF_CTRL, v);
    if (v[13:12] != 2'd0) fail($sformatf("REF_CTRL %08h: mode 1x expected", v));
    for (int r = 0; r < NR; r++) begin
      if (env.ddr.rk[r].mr[3][8:6] != 3'b000) begin
        fail($sformatf(
             "rank %0d: the device's MR3 A8:A6 %03b, 1x expected", r, env.ddr.rk[r].mr[3][8:6]));
      end
    end
    if (env.ddr.err_count.exists("FGR")) begin
      fail($sformatf("the device model reported %0d FGR violations", env.ddr.err_count["FGR"]));
    end
    traffic(12);
    env.drain(drain_cycles);
    check_monitor_quiet("traffic after the mode change");
  endtask

endclass
