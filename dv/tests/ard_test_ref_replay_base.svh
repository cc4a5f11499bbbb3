// ard_test_ref_replay_base: common part of the tests of the REF count of the 2x / 4x refresh mode
// after an ALERT_n recovery that re-issued a REF (ref_replay_cim, ref_replay_srx). JEDEC DDR4 SDRAM
// standard: "Command/Address Parity" (commands around the failing one may or may not have been
// executed) and "Fine Granularity Refresh Mode", self-refresh entry and exit (a REF count since the
// last SRX or mode change that is not a multiple of 2 (4) at SRE asks for 2 (4) extra REFs after
// the SRX). CA parity on (PL 0, as cim_recovery), the mode set by the run-time mode change of the
// refresh page, REF_LIMIT at 8 REFs of the mode (so that extra REFs that the device does not need
// stay far from the standard's pull-in limit) and REF_IDLE at its maximum: no REF is pulled in on
// idle, so every REF of a scenario is a software one (every rank first pulls in a few REFs by
// software, so that neither an urgent REF nor a postponed REF after the exit falls into it). The
// subclass plants the alert; the base gives the helpers: the rank state registers, software REFs
// that wait for the REF on the DFI, the count alignment, the self-refresh period, the REFs between
// an SRX and its ZQ (ard_ref_obs) and traffic on every rank. +BLOCK=1 turns blocking on (CIM_CTRL =
// 3), +FGR=2|4 overrides the subclass's mode.
class ard_test_ref_replay_base extends ard_test_base;

  localparam int unsigned NR = ard_tb_cfg_pkg::TB_NUM_RANKS;
  localparam bit [11:0] A_REF_CTRL = 12'h400;
  localparam bit [11:0] A_REF_RFC = 12'h410;
  localparam bit [11:0] A_REF_IDLE = 12'h41c;
  localparam bit [11:0] A_REF_LIMIT = 12'h424;
  localparam bit [11:0] A_REF_STATUS = 12'h600;
  localparam bit [11:0] A_REF_CMD = 12'h604;
  localparam bit [11:0] A_REF_PWR_CTRL = 12'h608;
  localparam bit [11:0] A_REF_RANK_BASE = 12'h620;
  localparam bit [11:0] A_SCHED_RETIRE = 12'h348;
  localparam bit [11:0] A_INJ_CTRL = 12'h440;
  localparam bit [11:0] A_CIM_CTRL = 12'h8c0;
  localparam bit [11:0] A_CIM_STATUS = 12'h8c4;
  localparam bit [11:0] A_CIM_VIOL_INFO = 12'h8c8;
  localparam bit [11:0] A_CIM_VIOL_COUNT = 12'h8d0;
  localparam bit [11:0] A_CIM_BLOCK_COUNT = 12'h8d4;
  localparam bit [11:0] A_CIM_ALERT_WIN = 12'h8dc;
  localparam bit [11:0] A_CIM_INJ_SEL = 12'h8e0;
  localparam bit [11:0] A_ALERT_COUNT = 12'h900;
  localparam bit [11:0] A_REPLAY_COUNT = 12'h904;
  localparam bit [11:0] A_REPLAY_MNT_COUNT = 12'h918;
  localparam bit [31:0] REF_CTRL_BASE = 32'h0003_0881;  // reset value: 8 / 8, ZQ on
  localparam int unsigned PRELOAD_LINES = 128;
  localparam bit [39:0] PRELOAD_SPAN = 40'(PRELOAD_LINES * LINE_BYTES);
  localparam int unsigned WAIT_MAX = 20000;  // cycles allowed for one step of a scenario
  // Debt (REFs of the mode) that every rank pulls in to before a scenario: with REF_LIMIT at 8
  // the alignment and the scenario's REF stay within the limit.
  localparam int PULL_DEBT = -4;

  ard_ref_obs  obs;
  int unsigned fgr;          // refresh mode of the test: 2 or 4
  bit          block;        // CIM_CTRL = 3 (blocking) instead of 1
  int unsigned alert_win;    // CIM_ALERT_WIN[7:0] (cycles); 0 keeps the reset value
  int unsigned refi_cyc;     // interval of the mode in controller cycles
  int          sr_debt[NR];  // debt of each rank read in the last self-refresh period
  longint      t_srx;        // the last self-refresh period: cycle of the exit request

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
    watchdog_cycles = 600000;
    fgr = 2;
    if (!$value$plusargs("BLOCK=%d", block)) block = 1'b0;
    alert_win = 0;
  endfunction

  // The mode of +FGR, if given (the subclass sets its default in its constructor).
  function void fgr_plusarg();
    int unsigned f;
    if ($value$plusargs("FGR=%d", f)) fgr = f;
    if (fgr != 2 && fgr != 4) fail($sformatf("+FGR=%0d: the test runs the 2x or 4x mode", fgr));
  endfunction

  virtual function void configure();
    fgr_plusarg();
    env.dcfg.ca_parity_en  = 1'b1;
    env.dcfg.pl            = 0;
    env.dcfg.set_dfi_latencies();
    env.dcfg.check_refresh = 1'b1;
    env.dcfg.fgr_from_mr   = 1'b1;  // the mode of the MR3 written at the change
  endfunction

  task wr_reg(bit [11:0] a, bit [31:0] d);
    bit e;
    env.apb.write(a, d, e);
    if (e) fail($sformatf("PSLVERR on a write of %03h", a));
  endtask

  task rd_reg(bit [11:0] a, output bit [31:0] d);
    bit e;
    env.apb.read(a, d, e);
    if (e) fail($sformatf("PSLVERR on a read of %03h", a));
  endtask

  // The refresh mode by the mode change of the refresh page (hold, MR3 on every rank,
  // REF_CMD[16]), the limits, no idle REF, the monitor's settings, then the observer.
  virtual task program_extra();
    bit [31:0] v;
    bit [17:0] op;
    int unsigned n;
    wr_reg(A_REF_RFC, (32'(env.dcfg.rfc4) << 16) | 32'(env.dcfg.rfc2));
    wr_reg(A_REF_LIMIT, 32'h0808_0808);
    wr_reg(A_REF_IDLE, 32'h0000_ffff);
    wr_reg(A_REF_CTRL, REF_CTRL_BASE | (32'((fgr == 2) ? 1 : 2) << 12));
    n = 0;
    do begin
      wait_cycles(16);
      rd_reg(A_REF_STATUS, v);
      n++;
    end while (v[13] && !v[14] && n < 400);
    if (!v[14]) fail($sformatf("refresh mode %0dx: ranks not held (REF_STATUS %08h)", fgr, v));
    op = '0;
    op[3] = env.dcfg.gear_down_en;
    op[8:6] = (fgr == 2) ? 3'b001 : 3'b010;
    for (int r = 0; r < NR; r++) begin
      wr_reg(12'ha08, (32'(r) << 24) | (32'd3 << 18) | 32'(op));  // MRS_CMD
      wr_reg(12'ha00, 32'h2);  // INIT_CTRL.mrs
      n = 0;
      do begin
        wait_cycles(20);
        rd_reg(12'ha04, v);  // INIT_STATUS, [9] mrs_ack
        n++;
      end while (!v[9] && n < 400);
      if (!v[9]) fail($sformatf("MR3 of rank %0d not acknowledged", r));
    end
    wr_reg(A_REF_CMD, 32'h1 << 16);
    wait_cycles(8);
    rd_reg(A_REF_STATUS, v);
    if (v[13]) fail($sformatf("refresh mode %0dx not applied (REF_STATUS %08h)", fgr, v));
    if (alert_win != 0) begin
      // A longer CA parity window, and the write retire delay at least as long (a shorter one
      // would be a replay gap by itself).
      rd_reg(A_CIM_ALERT_WIN, v);
      wr_reg(A_CIM_ALERT_WIN, {v[31:8], 8'(alert_win)});
      rd_reg(A_SCHED_RETIRE, v);
      wr_reg(A_SCHED_RETIRE, {v[31:12], 12'(alert_win + 32)});
    end
    wr_reg(A_CIM_CTRL, block ? 32'h3 : 32'h1);
    obs = new(env.dfi_vif);
    obs.on = 1'b1;
    fork
      obs.run();
    join_none
  endtask

  // -------------------------------------------------------------------------------------------
  // Rank state (REF_RANK r STATE): debt [14:8], software REF pending [23], REF count of the
  // mode since the last SRX or mode change modulo 4 [26:25]
  // -------------------------------------------------------------------------------------------
  task rank_state(int r, output int debt, output int unsigned grp, output bit sw_pend);
    bit [31:0] d;
    rd_reg(A_REF_RANK_BASE + 12'(16 * r), d);
    debt    = int'($signed(d[14:8]));
    grp     = int'(d[26:25]);
    sw_pend = d[23];
  endtask

  // One software REF on each rank of `mask`, returned once every one is on the DFI and the
  // rank's tRFC of the mode has passed.
  task sw_refs(bit [NR-1:0] mask);
    int unsigned n0[NR];
    int unsigned k;
    bit          done;
    for (int r = 0; r < NR; r++) n0[r] = obs.count(r, ard_ref_obs::EV_REF);
    wr_reg(A_REF_CMD, 32'(mask));
    k    = 0;
    done = 1'b0;
    while (!done && k < WAIT_MAX) begin
      done = 1'b1;
      for (int r = 0; r < NR; r++) begin
        if (mask[r] && obs.count(r, ard_ref_obs::EV_REF) == n0[r]) done = 1'b0;
      end
      if (!done) begin
        wait_cycles(1);
        k++;
      end
    end
    if (!done) fail($sformatf("software REFs of ranks %b not on the DFI", mask));
    wait_cycles((((fgr == 2) ? env.dcfg.rfc2 : env.dcfg.rfc4) + 3) / 4 + 4);
  endtask

  task sw_ref(int r);
    sw_refs(NR'(1) << r);
  endtask

  // Every rank's debt to PULL_DEBT or below with software REFs (pulled in, within REF_LIMIT),
  // so that no urgent REF and no postponed REF after an exit comes for several intervals.
  task pull_in();
    bit [NR-1:0] mask;
    for (int k = 0; k < 60; k++) begin
      mask = '0;
      for (int r = 0; r < NR; r++) begin
        int          debt;
        int unsigned grp;
        bit          pend;
        rank_state(r, debt, grp, pend);
        mask[r] = (debt > PULL_DEBT);
      end
      if (mask == '0) break;
      sw_refs(mask);
    end
    if (mask != '0) fail($sformatf("ranks %b: debt not brought to %0d", mask, PULL_DEBT));
  endtask

  // Software REFs on rank r until its REF count of the mode is `target` modulo the mode.
  task align_count(int r, int unsigned target);
    int          debt;
    int unsigned grp;
    bit          pend;
    rank_state(r, debt, grp, pend);
    for (int k = 0; k < 4 && (grp % fgr) != target; k++) begin
      sw_ref(r);
      rank_state(r, debt, grp, pend);
    end
    if ((grp % fgr) != target) begin
      fail($sformatf("rank %0d: REF count %0d, not %0d modulo %0d", r, grp, target, fgr));
    end
  endtask

  // Waits until the recovery that the subclass started has finished (REPLAY_COUNT above n0).
  task wait_recovery(bit [31:0] n0);
    bit [31:0]   v;
    int unsigned k;
    k = 0;
    do begin
      wait_cycles(16);
      rd_reg(A_REPLAY_COUNT, v);
      k += 16;
    end while (v <= n0 && k < WAIT_MAX);
    if (v <= n0) fail("the recovery did not finish");
    wait_cycles(16);
  endtask

  // Software self-refresh of every rank: entry, each rank's debt read while it stands still,
  // exit; t_srx is the cycle of the exit request.
  task self_refresh();
    longint t0;
    bit     all;
    t0 = obs.cyc;
    wr_reg(A_REF_PWR_CTRL, 32'h1);
    all = 1'b0;
    for (int n = 0; n < WAIT_MAX && !all; n += 16) begin
      all = 1'b1;
      for (int r = 0; r < NR; r++) all &= (obs.count(r, ard_ref_obs::EV_SRE, t0) > 0);
      if (!all) wait_cycles(16);
    end
    if (!all) fail("not every rank entered self-refresh");
    wait_cycles(64);
    for (int r = 0; r < NR; r++) begin
      int unsigned grp;
      bit          pend;
      rank_state(r, sr_debt[r], grp, pend);
    end
    wait_cycles(200);
    t_srx = obs.cyc;
    wr_reg(A_REF_PWR_CTRL, 32'h0);
  endtask

  // REFs of rank r between its first SRX after t and the ZQ that follows it (-1: no SRX, or a
  // command other than REF before the ZQ).
  function int refs_after_srx(int r, longint t);
    foreach (obs.evs[r][i]) begin
      int n;
      if (obs.evs[r][i].cyc <= t || obs.evs[r][i].ev != ard_ref_obs::EV_SRX) continue;
      n = 0;
      for (int j = i + 1; j < obs.evs[r].size(); j++) begin
        if (obs.evs[r][j].ev == ard_ref_obs::EV_REF) begin
          n++;
        end else if (obs.evs[r][j].ev == ard_ref_obs::EV_ZQCS ||
                     obs.evs[r][j].ev == ard_ref_obs::EV_ZQCL) begin
          return n;
        end else begin
          return -1;
        end
      end
      return -1;
    end
    return -1;
  endfunction

  function bit [39:0] rank_addr(int unsigned r, int unsigned p, bit [39:0] offs);
    bit [39:0] span;
    span = ard_tb_cfg_pkg::TB_IS_AUTOMOTIVE ? 40'h1_0000_0000 : 40'h10_0000_0000;
    return 40'(r) * (span / 40'(NR)) + region_base(p) + offs;
  endfunction

  task preload();
    for (int r = 0; r < NR; r++) begin
      for (int p = 0; p < NP; p++) env.preload_range(rank_addr(r, p, 0), PRELOAD_LINES);
    end
  endtask

  // n random transactions on every port over every rank, inside the preloaded lines (a multiple
  // of 4 KB, so that a burst keeps its offset in its page and crosses no 4 KB boundary).
  task traffic(int unsigned n);
    fork
      begin
        for (int p = 0; p < NP; p++) begin
          automatic int pp = p;
          fork
            for (int unsigned i = 0; i < n; i++) begin
              ard_axi_txn t;
              int unsigned rk;
              rk = (i < NR) ? i : $urandom_range(NR - 1);
              t = rand_txn(pp, 1'b1, 40, 3);
              t.addr = rank_addr(rk, pp, (t.addr - region_base(pp)) % PRELOAD_SPAN);
              env.drv[pp].submit(t);
            end
          join_none
        end
        wait fork;
      end
    join
  endtask

  // The monitor flagged and blocked nothing since the last status clear (and counted nothing
  // since reset).
  task check_monitor_quiet(string when);
    bit [31:0] st;
    bit [31:0] v;
    bit [31:0] info;
    rd_reg(A_CIM_STATUS, st);
    rd_reg(A_CIM_VIOL_COUNT, v);
    rd_reg(A_CIM_VIOL_INFO, info);
    if (st[0] || v != 0) begin
      fail($sformatf(
           "%s: the monitor flagged %0d cycles (CIM_STATUS %08h, CIM_VIOL_INFO %08h)",
           when,
           v,
           st,
           info
           ));
    end
    rd_reg(A_CIM_BLOCK_COUNT, v);
    if (st[1] || v != 0) fail($sformatf("%s: the monitor blocked %0d cycles", when, v));
  endtask

endclass
