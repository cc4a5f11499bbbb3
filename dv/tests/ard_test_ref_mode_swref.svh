// ard_test_ref_mode_swref: a software REF pending at the pull-in limit when a refresh mode
// change begins. The 2x mode by the driver's procedure (REF_CTRL, mode_hold, MR3 on every rank,
// REF_CMD.mode_done), the reset limits (16 REF2x pulled in at most) and the reset idle time;
// the controller idle until rank +RANK (0 by default) has pulled in 16 REF2x with an even REF
// count of the mode, then REF_CMD with the rank's bit (the REF waits for the next tick: REF_CMD,
// "waits while the pull-in limit is reached") and, a random 20 to 120 cycles later, REF_CTRL to
// 1x, REF_STATUS polled, the driver's MR3 writes and mode_done. Refresh page, "Mode change at
// run time": a pending software REF is served during the change (issued at the next tick, the
// count then completed again), so the hold comes within HOLD_BOUND cycles of REF_CMD: two
// intervals of 2x of the test plan's tREFI (the software REF at the next tick, the aligning REF
// at the tick after it) plus the 256 cycles that a rank waits after its last REF before it is
// ready, plus HOLD_SLACK for the polling. Checks: the hold within that bound (the test waits
// on up to HOLD_WAIT_MAX to report when it came), a REF of the rank on the DFI between REF_CMD
// and the hold, its software-REF bit (REF_RANKr_STATE[23]) clear in the hold, no REF in the
// hold, at every rank's MR3 to 1x an even number of REFs since its MR3 to 2x (from the DFI),
// the change complete (mode_pend clear, every device's MR3 in 1x), the device model's rules
// (the FGR rule at the MR3 included), traffic on every rank afterwards checked by the scoreboard.
class ard_test_ref_mode_swref extends ard_test_refresh_mode;

  localparam int unsigned REFI_NCK = 12480;  // tREFI of the test plan's fixed timing set
  localparam int unsigned REFI_2X_CYC = REFI_NCK / 2 / 4;  // interval of 2x, controller cycles
  localparam int unsigned READY_WAIT = 256;  // cycles after a rank's last REF before it is ready
  localparam int unsigned HOLD_SLACK = 64;  // REF_STATUS poll period and APB read
  localparam int unsigned HOLD_BOUND = 2 * REFI_2X_CYC + READY_WAIT + HOLD_SLACK;
  localparam int unsigned HOLD_WAIT_MAX = 30000;  // how long the test waits to report the hold
  localparam int PULL_2X = -16;  // REF_LIMIT reset: 16 REF2x pulled in at most
  localparam int unsigned LIMIT_WAIT_MAX = 20 * REFI_2X_CYC;
  localparam int unsigned RS_SW_REF = 23;

  int unsigned rank;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
    watchdog_cycles = 400000;
    if (!$value$plusargs("RANK=%d", rank)) rank = 0;
  endfunction

  virtual function void configure();
    super.configure();
    if (rank >= NR) fail($sformatf("+RANK=%0d: the configuration has %0d ranks", rank, NR));
    if (env.dcfg.refi != REFI_NCK) begin
      fail($sformatf("tREFI %0d nCK, the test plan's %0d expected", env.dcfg.refi, REFI_NCK));
    end
  endfunction

  task rank_state(int r, output bit [31:0] d);
    rd_reg(A_REF_RANK_BASE + 12'(16 * r), d);
  endtask

  // Cycle of the last MRS of rank r on the DFI (-1: none); the test writes no MR but MR3.
  function longint last_mrs(int r);
    longint t;
    t = -1;
    foreach (obs.evs[r][i]) if (obs.evs[r][i].ev == ard_ref_obs::EV_MRS) t = obs.evs[r][i].cyc;
    return t;
  endfunction

  virtual task body();
    bit [31:0]   v;
    bit [31:0]   st;
    int unsigned n;
    int unsigned gap;
    int unsigned refs_cmd;
    int unsigned refs_hold[NR];
    longint      t_cmd;
    longint      t_hold;
    longint      t_mr3_2x[NR];
    bit          done;
    for (int r = 0; r < NR; r++) begin
      for (int p = 0; p < NP; p++) env.preload_range(rank_addr(r, p, 0), PRELOAD_LINES);
    end
    change_mode(2);
    for (int r = 0; r < NR; r++) t_mr3_2x[r] = last_mrs(r);
    // Idle until the rank has pulled in to its limit with an even count of the mode (each tick
    // lets one more REF in and turns the parity).
    n = 0;
    done = 1'b0;
    while (!done && n < LIMIT_WAIT_MAX) begin
      rank_state(rank, st);
      done = (int'($signed(st[14:8])) == PULL_2X) && !st[25] && !st[3] && !st[RS_SW_REF] &&
          (st[29:27] == 3'd0);
      if (!done) begin
        wait_cycles(32);
        n += 32;
      end
    end
    if (!done) begin
      fail($sformatf(
           "rank %0d: not at the pull-in limit of 2x with an even count (STATE %08h)", rank, st));
      return;
    end
    $display("ref_mode_swref: rank %0d REF_RANK_STATE %08h at cycle %0d", rank, st, obs.cyc);
    refs_cmd = obs.count(rank, ard_ref_obs::EV_REF);
    wr_reg(A_REF_CMD, 32'h1 << rank);
    t_cmd = obs.cyc;
    gap = $urandom_range(120, 20);
    wait_cycles(gap);
    rank_state(rank, st);
    if (!st[RS_SW_REF] && obs.count(rank, ard_ref_obs::EV_REF) == refs_cmd) begin
      fail($sformatf("rank %0d: REF_CMD left no software REF pending (STATE %08h)", rank, st));
    end
    $display("ref_mode_swref: REF_CMD at cycle %0d, REF_CTRL to 1x %0d cycles later", t_cmd, gap);
    wr_reg(A_REF_CTRL, ctrl_of(1));
    n = 0;
    do begin
      wait_cycles(16);
      rd_reg(A_REF_STATUS, v);
      n += 16;
    end while (!v[ST_MODE_HOLD] && n < HOLD_WAIT_MAX);
    t_hold = obs.cyc;
    if (!v[ST_MODE_HOLD]) begin
      rank_state(rank, st);
      fail($sformatf(
           "no mode_hold %0d cycles after REF_CMD (REF_STATUS %08h, rank %0d STATE %08h)",
           t_hold - t_cmd,
           v,
           rank,
           st
           ));
      return;
    end
    $display("ref_mode_swref: mode_hold at cycle %0d, %0d cycles after REF_CMD (bound %0d)",
             t_hold, t_hold - t_cmd, HOLD_BOUND);
    if (t_hold - t_cmd > HOLD_BOUND) begin
      fail($sformatf(
           "mode_hold %0d cycles after REF_CMD, bound %0d (2 intervals of 2x + %0d + %0d)",
           t_hold - t_cmd,
           HOLD_BOUND,
           READY_WAIT,
           HOLD_SLACK
           ));
    end
    rank_state(rank, st);
    if (st[RS_SW_REF]) begin
      fail($sformatf("rank %0d: software REF still pending in the hold (STATE %08h)", rank, st));
    end
    if (obs.count(rank, ard_ref_obs::EV_REF, t_cmd, t_hold) == 0) begin
      fail($sformatf("rank %0d: no REF on the DFI between REF_CMD and mode_hold", rank));
    end
    for (int r = 0; r < NR; r++) refs_hold[r] = obs.count(r, ard_ref_obs::EV_REF);
    mr3_all(1);
    for (int r = 0; r < NR; r++) begin
      int unsigned k;
      longint      t_mr3;
      if (obs.count(r, ard_ref_obs::EV_REF) != refs_hold[r]) begin
        fail($sformatf("rank %0d: REF between mode_hold and the MR3 writes", r));
      end
      t_mr3 = last_mrs(r);
      if (t_mr3 <= t_hold || t_mr3_2x[r] < 0) begin
        fail($sformatf("rank %0d: its MR3 writes not seen on the DFI", r));
        continue;
      end
      // DDR4 standard, "Fine Granularity Refresh Mode": an even count of REF2x since the MR3
      // that set 2x (no self-refresh in this test).
      k = obs.count(r, ard_ref_obs::EV_REF, t_mr3_2x[r], t_mr3);
      $display("ref_mode_swref: rank %0d: %0d REFs of 2x between its MR3 writes", r, k);
      if (obs.count(r, ard_ref_obs::EV_SRX, t_mr3_2x[r], t_mr3) != 0) begin
        fail($sformatf("rank %0d: SRX in the 2x mode", r));
      end
      if ((k % 2) != 0) fail($sformatf("rank %0d: MR3 to 1x after %0d REFs of 2x", r, k));
    end
    wr_reg(A_REF_CMD, 32'h1 << 16);
    wait_cycles(8);
    rd_reg(A_REF_STATUS, v);
    if (v[ST_MODE_PEND] || v[ST_MODE_HOLD]) begin
      fail($sformatf("mode 1x not applied after mode_done (REF_STATUS %08h)", v));
    end
    if (env.ddr.err_count.exists("FGR")) begin
      fail($sformatf("the device model reported %0d FGR violations", env.ddr.err_count["FGR"]));
    end
    traffic_on = 1'b1;
    fork
      traffic_loop();
    join_none
    wait_cycles(2 * REFI_2X_CYC);
    traffic_on = 1'b0;
    env.drain(drain_cycles);
    rd_reg(12'h8d0, v);  // CIM_VIOL_COUNT
    if (v != 0) fail($sformatf("the command integrity monitor flagged %0d legal commands", v));
  endtask

endclass
