// ard_test_cim_replay_sched: the command monitor's recovery re-issues a blocked command as the
// scheduler issued it, not as the diagnostic injection changed it (doc/units/cim.rst,
// "Recovery" step 5, "Injection" kind 7). Checking and blocking on, periodic refresh and ZQ off
// during the cases; at server-rdimm only ranks 0 and 1 are populated (DFI_CTRL.rank_en = 3), so
// that a rank changed by XOR 2 is not populated (at automotive-x8 rank 2 does not exist).
// Cases, in this order (+CIM_CASE=<name> runs one alone):
//  ref:  the software REF of rank 0 (REF_CMD) gets rank 0 XOR 2;
//  mrs:  the software MRS of MR6 to rank 0 (MRS_CMD, INIT_CTRL.mrs) gets rank 0 XOR 2;
//  zqcs: the software ZQCS of rank 0 (REF_CMD) gets rank 0 XOR 2;
//  mpr:  an MPR read of rank 0 whose exit MRS (the second MRS) becomes an ACT (code XOR 8).
// In each case the changed command must be flagged (rank not populated; in MPR mode) and
// blocked, the recovery must end (REPLAY_COUNT one up, CIM_STATE idle) having re-issued the
// command once (REPLAY_MNT_COUNT one up) as the scheduler made it: the device model must see
// exactly one such command, on rank 0 (MR6 of rank 0 holds the op code; for mpr, the rank has
// left MPR mode). Reads and writes of rank 0 follow; they must be answered with correct data
// (scoreboard), without another violation or recovery, and cim_viol must be the only fault
// source.
class ard_test_cim_replay_sched extends ard_test_seq_base;

  localparam bit [11:0] A_REF_CTRL = 12'h400;
  localparam bit [11:0] A_REF_CMD = 12'h604;
  localparam bit [11:0] A_CIM_STATE = ard_cim_regs_pkg::REG_CIM_STATE;
  localparam bit [11:0] A_REPLAY_MNT_COUNT = ard_cim_regs_pkg::REG_REPLAY_MNT_COUNT;
  localparam int unsigned REF_CTRL_REF_EN_BIT = 0;
  localparam int unsigned REF_CTRL_ZQ_EN_BIT = 16;
  localparam int unsigned SRC_CIM_VIOL = 13;
  localparam bit [7:0] RULE_RANK_EN = ard_cim_regs_pkg::RULE_RANK_EN;
  localparam bit [7:0] RULE_MPR = ard_cim_regs_pkg::RULE_MPR;
  localparam bit [3:0] CODE_ACT = ard_pkg::CMD_ACT;
  localparam bit [3:0] CODE_REF = ard_pkg::CMD_REF;
  localparam bit [3:0] CODE_MRS = ard_pkg::CMD_MRS;
  localparam bit [3:0] CODE_ZQCS = ard_pkg::CMD_ZQCS;
  localparam bit [2:0] FIELD_RANK = ard_cim_regs_pkg::INJF_RANK;
  localparam bit [2:0] FIELD_CMD = ard_cim_regs_pkg::INJF_CMD;
  localparam bit [31:0] INJ_MON_RULE_ONCE = 32'h0000_0073;  // enable, once, kind 7
  localparam int unsigned RANK_XOR = 2;
  localparam int unsigned WAIT_POLLS = 100;  // 20 cycles each

  bit [31:0] ref_ctrl0;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
    watchdog_cycles = 1_500_000;
  endfunction

  virtual task program_extra();
    wr_reg(A_CIM_CTRL, 32'h3);  // checking and blocking on
    if (NR > 1) env.regs.set_field("rank_en", 3);
  endtask

  // Arms the monitor's injection on the n-th command of `code` (n >= 1): `field` XOR `pattern`.
  task arm(bit [3:0] code, int unsigned n, bit [2:0] field, bit [31:0] pattern);
    bit [31:0] sel;
    sel = '0;
    sel[ard_cim_regs_pkg::IS_CMD_LSB+:4] = code;
    sel[ard_cim_regs_pkg::IS_N_LSB+:8] = 8'(n - 1);
    sel[ard_cim_regs_pkg::IS_FIELD_LSB+:3] = field;
    wr_reg(A_CIM_INJ_SEL, sel);
    wr_reg(A_CIM_INJ_XOR, pattern);
    wr_reg(A_INJ_CTRL, INJ_MON_RULE_ONCE);
  endtask

  // Waits for the recovery to end (REPLAY_COUNT above rc0); returns 0 if it did not.
  task wait_recovery(bit [31:0] rc0, string what, output bit ok);
    bit [31:0] rc;
    bit [31:0] cs;
    int unsigned n;
    n = 0;
    do begin
      wait_cycles(20);
      rd_reg(A_REPLAY_COUNT, rc);
      n++;
    end while (rc == rc0 && n < WAIT_POLLS);
    ok = (rc == rc0 + 1);
    if (!ok) begin
      rd_reg(A_CIM_STATE, cs);
      fail($sformatf(
           "%s: %0d recoveries ended in %0d cycles, expected 1 (CIM_STATE %08h)",
           what,
           rc - rc0,
           20 * n,
           cs
           ));
    end
  endtask

  // The record of the first violation since the status clear: a blocked row command.
  task expect_viol(bit [3:0] code, bit [7:0] rule, int unsigned rank, string what);
    bit [31:0] st;
    bit [31:0] vi;
    rd_reg(A_CIM_STATUS, st);
    rd_reg(A_CIM_VIOL_INFO, vi);
    $display("cim_replay_sched: %s: CIM_STATUS %08h, CIM_VIOL_INFO %08h", what, st, vi);
    if (!st[0] || !st[1] || !st[9] || (st[7:5] != 3'b000))
      fail($sformatf(
           "%s: CIM_STATUS %08h (violation, block, injection; no gap, limit, timeout)", what, st));
    if (!vi[31] || !vi[23] || vi[22] || vi[11:4] != rule || vi[3:0] != code ||
        vi[13:12] != 2'(rank)) begin
      fail($sformatf(
           "%s: CIM_VIOL_INFO %08h, expected a blocked row command %0d, rank %0d, rule %0d",
           what,
           vi,
           code,
           rank,
           rule
           ));
    end
  endtask

  // After the recovery: idle recovery state, one re-issue, the traffic of rank 0 served with no
  // further violation or recovery, cim_viol the only fault source.
  task after_recovery(bit [31:0] rc0, bit [31:0] mc0, bit [31:0] nv0, string what);
    bit [31:0] v;
    rd_reg(A_CIM_STATE, v);
    if (v[2:0] != 3'd0) fail($sformatf("%s: CIM_STATE %08h after the recovery", what, v));
    rd_reg(A_REPLAY_MNT_COUNT, v);
    if (v != mc0 + 1) fail($sformatf("%s: %0d commands re-issued, expected 1", what, v - mc0));
    random_traffic(6, 1'b1, 50, 7);
    wait_idle(4000);
    rd_reg(A_CIM_VIOL_COUNT, v);
    if (v != nv0 + 1)
      fail($sformatf("%s: %0d violations flagged, expected only the changed command", what, v - nv0
           ));
    rd_reg(A_REPLAY_COUNT, v);
    if (v != rc0 + 1) fail($sformatf("%s: %0d recoveries, expected 1", what, v - rc0));
    expect_src(32'd1 << SRC_CIM_VIOL, what);
    clear_faults(what);
  endtask

  task snapshot(output bit [31:0] rc0, output bit [31:0] mc0, output bit [31:0] nv0);
    wr_reg(A_CIM_STATUS, 32'hffff_ffff);
    rd_reg(A_REPLAY_COUNT, rc0);
    rd_reg(A_REPLAY_MNT_COUNT, mc0);
    rd_reg(A_CIM_VIOL_COUNT, nv0);
  endtask

  // REF, MRS or ZQCS of rank 0 with its rank changed.
  task rank_case(bit [3:0] code, string what);
    bit [31:0]   rc0;
    bit [31:0]   mc0;
    bit [31:0]   nv0;
    bit          ok;
    int unsigned n0;
    int unsigned n1;
    bit [17:0]   op;
    longint      t_r0;
    longint      t_r2;
    bit [31:0]   v;
    snapshot(rc0, mc0, nv0);
    n0   = (code == CODE_REF) ? env.ddr.n_ref : (code == CODE_MRS) ? env.ddr.n_mrs : env.ddr.n_zq;
    t_r0 = last_time(code, 0);
    t_r2 = (NR > 2) ? last_time(code, 2) : 0;
    op   = '0;
    op[12:10] = 3'(env.dcfg.ccd_l - 4);
    op[5:0] = 6'(8 + $urandom_range(40));  // a VrefDQ value
    arm(code, 1, FIELD_RANK, RANK_XOR);
    unique case (code)
      CODE_REF:  wr_reg(A_REF_CMD, 32'h1);
      CODE_ZQCS: wr_reg(A_REF_CMD, 32'h100);
      default: begin
        wr_reg(A_MRS_CMD, (32'd6 << 18) | 32'(op));
        wr_reg(A_INIT_CTRL, 32'h2);
      end
    endcase
    wait_recovery(rc0, what, ok);
    wr_reg(A_INJ_CTRL, 32'h0);
    if (!ok) return;
    expect_viol(code, RULE_RANK_EN, RANK_XOR, what);
    if (code == CODE_MRS) begin
      poll_status(ST_MRS_ACK, 1'b1, 50, {what, ": mrs_ack"});
      rd_reg(A_INIT_STATUS, v);
      if (v[ST_MRS_BUSY]) fail($sformatf("%s: MRS still busy (INIT_STATUS %08h)", what, v));
    end
    wait_cycles(50);
    n1 = (code == CODE_REF) ? env.ddr.n_ref : (code == CODE_MRS) ? env.ddr.n_mrs : env.ddr.n_zq;
    if (n1 != n0 + 1)
      fail($sformatf("%s: the device model saw %0d such commands, expected 1", what, n1 - n0));
    if (last_time(code, 0) == t_r0) fail($sformatf("%s: rank 0 did not receive it", what));
    if (NR > 2 && last_time(code, 2) != t_r2) fail($sformatf("%s: rank 2 received it", what));
    if (code == CODE_MRS && env.ddr.rk[0].mr[6] != op)
      fail($sformatf("%s: MR6 of rank 0 is %05h, the MRS wrote %05h", what, env.ddr.rk[0].mr[6], op
           ));
    after_recovery(rc0, mc0, nv0, what);
  endtask

  // Time of the last command of the kind that the device model recorded for rank r.
  function longint last_time(bit [3:0] code, int unsigned r);
    unique case (code)
      CODE_REF:  return env.ddr.rk[r].t_last_ref;
      CODE_MRS:  return env.ddr.rk[r].t_mrs;
      default:   return env.ddr.rk[r].t_zq_end;
    endcase
  endfunction

  // MPR read of rank 0 whose exit MRS becomes an ACT.
  task mpr_case();
    bit [31:0] rc0;
    bit [31:0] mc0;
    bit [31:0] nv0;
    bit [31:0] v;
    bit        ok;
    snapshot(rc0, mc0, nv0);
    arm(CODE_MRS, 2, FIELD_CMD, 32'h8);  // MRS (9) ^ 8 = ACT (1)
    wr_reg(A_MPR_CMD, (32'd1 << 20) | (32'(env.dcfg.gear_down_en) << 3));  // rank 0, MPR1
    wr_reg(A_INIT_CTRL, 32'h4);
    poll_status(ST_MPR_DONE, 1'b1, 200, "mpr: MPR read");
    rd_reg(A_MPR_DATA, v);
    if (v != 32'h8000_0033) fail($sformatf("mpr: MPR_DATA %08h, expected 80000033", v));
    wait_recovery(rc0, "mpr", ok);
    wr_reg(A_INJ_CTRL, 32'h0);
    if (!ok) return;
    expect_viol(CODE_ACT, RULE_MPR, 0, "mpr");
    wait_cycles(50);
    if (env.ddr.mpr_mode[0]) fail("mpr: rank 0 left in MPR mode (its exit MRS not re-issued)");
    after_recovery(rc0, mc0, nv0, "mpr");
  endtask

  virtual task body();
    string cs;
    bit    all;
    if (!$value$plusargs("CIM_CASE=%s", cs)) cs = "";
    all = (cs == "");
    for (int p = 0; p < NP; p++) begin
      env.preload_range(region_base(p), int'(region_size / 40'(LINE_BYTES)));
    end
    write_region(16);
    random_traffic(8, 1'b1, 50, 7);
    wait_idle();
    env.wait_dram_idle();
    rd_reg(A_REF_CTRL, ref_ctrl0);
    wr_reg(A_REF_CTRL,
           ref_ctrl0 & ~((32'd1 << REF_CTRL_REF_EN_BIT) | (32'd1 << REF_CTRL_ZQ_EN_BIT)));
    if (all || cs == "ref") rank_case(CODE_REF, "ref");
    if (all || cs == "mrs") rank_case(CODE_MRS, "mrs");
    if (all || cs == "zqcs") rank_case(CODE_ZQCS, "zqcs");
    if (all || cs == "mpr") mpr_case();
    wr_reg(A_REF_CTRL, ref_ctrl0);
    random_traffic(10, 1'b1, 50, 7);
    wait_idle();
  endtask

endclass
