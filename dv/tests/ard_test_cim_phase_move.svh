// ard_test_cim_phase_move: the monitor's early-phase injection (CIM_INJ_SEL[15]) with checking
// only (doc/units/cim.rst, "Rules": two commands on one phase, the column command is flagged and
// ard_dfi_cmd gives the phase to the row command; "Injection"). Reads only, from preloaded lines,
// with the open page policy: with checking only nothing recovers a dropped column command, and
// a dropped RD leaves no bank state behind (a dropped RDA would leave its bank open).
// In each round the n-th ACT after the arming (n from 6 to 29) is moved CIM_INJ_XOR[1:0] phases
// earlier (1 in three rounds of four, else 2 or 3). Where the scheduler had put the ACT right
// after a column command of its cycle (the row command gives way on a shared phase), the moved
// ACT meets that command's phase: the simulation must go on (no assertion on the moved commands), the monitor must flag the column
// command (RULE_SAME_PHASE, not blocked), the DFI must carry the ACT, and the read that lost its
// RD must be retried and answered with correct data (scoreboard; no error response). Elsewhere
// the moved ACT is flagged by its timing rule and reaches the DRAM: the controller's row timing
// (tRP, tRC, tRRD_S, tRRD_L, tFAW, tRFC) is programmed 3 nCK above the device model's, so that
// the DRAM accepts an ACT up to 3 nCK early (the model checks its own values), and periodic ZQ
// is off. The rounds go on until three ended with the column command flagged on the row
// command's phase, or 200 rounds; if none did, the test fails.
class ard_test_cim_phase_move extends ard_test_seq_base;

  localparam int unsigned SLACK = 3;  // nCK
  localparam int unsigned ROUNDS = 200;
  localparam int unsigned ENOUGH_HITS = 3;
  localparam bit [11:0] A_REF_CTRL = 12'h400;
  localparam int unsigned REF_CTRL_ZQ_EN_BIT = 16;
  localparam bit [7:0] RULE_SAME_PHASE = ard_cim_regs_pkg::RULE_SAME_PHASE;
  localparam bit [3:0] CODE_ACT = ard_pkg::CMD_ACT;
  localparam bit [31:0] INJ_MON_RULE_ONCE = 32'h0000_0073;  // enable, once, kind 7

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
    watchdog_cycles = 2_000_000;
  endfunction

  virtual task program_extra();
    bit [31:0] v;
    wr_reg(A_CIM_CTRL, 32'h1);  // checking only
    env.regs.set_field("page_policy", 0);  // open: no RDA
    env.regs.set_field("rp", env.dcfg.rp + SLACK);
    env.regs.set_field("rc", env.dcfg.rc + SLACK);
    env.regs.set_field("rrd_s", env.dcfg.rrd_s + SLACK);
    env.regs.set_field("rrd_l", env.dcfg.rrd_l + SLACK);
    env.regs.set_field("faw", env.dcfg.faw + SLACK);
    env.regs.set_field("rfc", env.dcfg.rfc + SLACK);
    rd_reg(A_REF_CTRL, v);
    wr_reg(A_REF_CTRL, v & ~(32'd1 << REF_CTRL_ZQ_EN_BIT));
  endtask

  virtual task body();
    bit [31:0]   sel;
    bit [31:0]   st;
    bit [31:0]   vi;
    bit [31:0]   nv;
    int unsigned hits;
    int unsigned moved;
    int unsigned slv0;
    for (int p = 0; p < NP; p++) begin
      env.preload_range(region_base(p), int'(region_size / 40'(LINE_BYTES)));
    end
    slv0  = env.sb.n_err_accepted;
    hits  = 0;
    moved = 0;
    for (int k = 0; k < ROUNDS && hits < ENOUGH_HITS; k++) begin
      wr_reg(A_CIM_STATUS, 32'hffff_ffff);
      sel = '0;
      sel[ard_cim_regs_pkg::IS_CMD_LSB+:4] = CODE_ACT;
      sel[ard_cim_regs_pkg::IS_N_LSB+:8] = 8'(5 + $urandom_range(23));
      sel[ard_cim_regs_pkg::IS_EARLY_BIT] = 1'b1;
      wr_reg(A_CIM_INJ_SEL, sel);
      wr_reg(A_CIM_INJ_XOR, (k % 4 == 3) ? 32'(2 + (k / 4) % 2) : 32'd1);
      wr_reg(A_INJ_CTRL, INJ_MON_RULE_ONCE);
      random_traffic(16, 1'b1, 0, 7);
      wait_idle();
      wr_reg(A_INJ_CTRL, 32'h0);
      rd_reg(A_CIM_STATUS, st);
      rd_reg(A_CIM_VIOL_INFO, vi);
      if (st[0]) moved++;
      if (st[1] || (st[7:5] != 3'b000))
        fail($sformatf("round %0d: CIM_STATUS %08h: blocked, gap, limit or timeout", k, st));
      if (st[0] && vi[31] && vi[22] && !vi[23] && vi[11:4] == RULE_SAME_PHASE) begin
        hits++;
        $display("cim_phase_move: round %0d: %s (CIM_VIOL_INFO %08h)", k,
                 "column command flagged on the moved ACT's phase", vi);
      end
    end
    rd_reg(A_CIM_VIOL_COUNT, nv);
    $display("cim_phase_move: %0d rounds with a flagged command, %0d %s, %0d violations", moved,
             hits, "on the row command's phase", nv);
    if (hits == 0)
      fail($sformatf("no round in %0d put a column command on the moved ACT's phase", ROUNDS));
    if (env.sb.n_err_accepted != slv0)
      fail($sformatf("%0d error responses", env.sb.n_err_accepted - slv0));
    wr_reg(A_CIM_STATUS, 32'hffff_ffff);
    random_traffic(8, 1'b1, 50, 7);
    wait_idle();
    rd_reg(A_CIM_STATUS, st);
    if (st[1:0] != 2'b00) fail($sformatf("CIM_STATUS %08h after the injections", st));
  endtask

endclass
