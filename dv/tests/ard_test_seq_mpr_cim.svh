// ard_test_seq_mpr_cim: the command monitor's MPR mode (doc/units/cim.rst, "MPR mode") with the
// DFI sequencer's MPR read, checking and blocking on, the controller idle and periodic ZQ off
// (a ZQCS of a rank left in MPR mode would be blocked and replayed).
// ACT in MPR mode: the monitor's injection turns the MPR read's second MRS (MR3 A2 = 0, the
// exit) into an ACT of the same rank and bank. The rank is in MPR mode, so the ACT must be
// flagged under the MPR rule and blocked (CIM_VIOL_INFO: ACT, row slot, rank, blocked), the
// recovery must run (its PREA skips the rank in MPR mode) and the DRAM must see no ACT; the
// recovery re-issues the exit MRS as the sequencer made it (REPLAY_MNT_COUNT one up), so the
// device model must have left MPR mode, and a second MPR read (entry, RD, exit) must return
// MPR0..3 data and leave it again.
// MPR read turned into a WR: the injection turns the MPR read's RD into a WR. A WR in MPR mode
// is flagged and blocked, the read returns no data (MPR_DATA: valid and timeout), the recovery
// runs and re-pends no write-queue entry (the history does not take the sequencer's command),
// and the DRAM sees no WR and no MPR read. The cim_viol fault source fires in both cases.
// Afterwards a clean MPR read of every location on every rank passes the monitor unflagged and
// checked traffic follows (scoreboard).
class ard_test_seq_mpr_cim extends ard_test_seq_base;

  localparam bit [7:0] MPR_PAGE0[4] = '{8'h55, 8'h33, 8'h0f, 8'h00};
  localparam bit [11:0] A_REF_CTRL = 12'h400;
  localparam int unsigned REF_CTRL_ZQ_EN_BIT = 16;
  localparam int unsigned SRC_CIM_VIOL = 13;
  localparam bit [7:0] RULE_MPR = 8'd39;  // CIM_VIOL_INFO[11:4]: command not allowed in MPR mode
  localparam bit [3:0] CODE_ACT = 4'd1;
  localparam bit [3:0] CODE_RD = 4'd4;
  localparam bit [3:0] CODE_WR = 4'd6;
  localparam bit [3:0] CODE_MRS = 4'd9;
  localparam bit [2:0] FIELD_CMD = 3'd5;  // CIM_INJ_SEL[14:12]: command code
  localparam bit [31:0] INJ_MON_RULE_ONCE = 32'h0000_0073;  // enable, once, kind 7
  localparam bit [11:0] A_REPLAY_MNT_COUNT = 12'h918;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  virtual task program_extra();
    wr_reg(A_CIM_CTRL, 32'h3);  // checking and blocking on
  endtask

  // One MPR read of rank r, location loc; returns MPR_DATA.
  task mpr_read(int unsigned r, int unsigned loc, output bit [31:0] data);
    bit [31:0] mr3;
    mr3 = 32'(env.dcfg.gear_down_en) << 3;
    wr_reg(A_MPR_CMD, (32'(r) << 24) | (32'(loc) << 20) | mr3);
    wr_reg(A_INIT_CTRL, 32'h4);
    poll_status(ST_MPR_DONE, 1'b1, 200, $sformatf("MPR read rank %0d location %0d", r, loc));
    rd_reg(A_MPR_DATA, data);
  endtask

  task expect_mpr_data(int unsigned r, int unsigned loc, string what);
    bit [31:0] v;
    mpr_read(r, loc, v);
    if (v != (32'h8000_0000 | 32'(MPR_PAGE0[loc]))) begin
      fail($sformatf(
           "%s: MPR read rank %0d location %0d: MPR_DATA %08h, expected %08h",
           what,
           r,
           loc,
           v,
           32'h8000_0000 | 32'(MPR_PAGE0[loc])
           ));
    end
  endtask

  // Arms the monitor's injection: the first command of code `code` after the write, n-th
  // occurrence (n >= 1), command code XOR `pattern`.
  task arm(bit [3:0] code, int unsigned n, bit [31:0] pattern);
    bit [31:0] sel;
    sel = '0;
    sel[3:0] = code;
    sel[11:4] = 8'(n - 1);
    sel[14:12] = FIELD_CMD;
    wr_reg(A_CIM_INJ_SEL, sel);
    wr_reg(A_CIM_INJ_XOR, pattern);
    wr_reg(A_INJ_CTRL, INJ_MON_RULE_ONCE);
  endtask

  task wait_recovery(bit [31:0] rc0, string what);
    bit [31:0] rc;
    int unsigned n;
    n = 0;
    do begin
      wait_cycles(20);
      rd_reg(A_REPLAY_COUNT, rc);
      n++;
    end while (rc == rc0 && n < 500);
    if (rc != rc0 + 1) fail($sformatf("%s: %0d recoveries, expected 1", what, rc - rc0));
  endtask

  // The first violation since the status clear: blocked, code, slot, rank, MPR rule.
  task expect_viol(bit [3:0] code, bit col, int unsigned r, string what);
    bit [31:0] st;
    bit [31:0] vi;
    rd_reg(A_CIM_STATUS, st);
    rd_reg(A_CIM_VIOL_INFO, vi);
    $display("seq_mpr_cim: %s: CIM_STATUS %08h, CIM_VIOL_INFO %08h", what, st, vi);
    if (!st[0] || !st[1] || !st[9])
      fail($sformatf("%s: CIM_STATUS %08h (violation, block, injection expected)", what, st));
    if (!vi[31] || !vi[23] || vi[22] != col || vi[11:4] != RULE_MPR || vi[3:0] != code ||
        vi[13:12] != 2'(r)) begin
      fail($sformatf(
           "%s: CIM_VIOL_INFO %08h, expected a blocked %s %s of rank %0d, rule %0d",
           what,
           vi,
           col ? "column" : "row",
           (code == CODE_ACT) ? "ACT" : "WR",
           r,
           RULE_MPR
           ));
    end
  endtask

  task act_in_mpr_mode(int unsigned r);
    bit [31:0] rc0;
    bit [31:0] mc0;
    bit [31:0] mc1;
    bit [31:0] v;
    int unsigned n_act0;
    int unsigned n_mpr0;
    wr_reg(A_CIM_STATUS, 32'hffff_ffff);
    rd_reg(A_REPLAY_COUNT, rc0);
    rd_reg(A_REPLAY_MNT_COUNT, mc0);
    n_act0 = env.ddr.n_act;
    n_mpr0 = env.ddr.n_mpr_rd;
    // MRS 1: MR3 A2 = 1 (entry); MRS 2: MR3 A2 = 0 (exit), turned into an ACT (9 ^ 8 = 1).
    arm(CODE_MRS, 2, 32'h8);
    mpr_read(r, 1, v);
    if (v != (32'h8000_0000 | 32'(MPR_PAGE0[1])))
      fail($sformatf("ACT in MPR mode: MPR_DATA %08h (the read came before the exit)", v));
    wait_recovery(rc0, "ACT in MPR mode");
    wr_reg(A_INJ_CTRL, 32'h0);
    expect_viol(CODE_ACT, 1'b0, r, "ACT in MPR mode");
    if (env.ddr.n_act != n_act0)
      fail($sformatf("ACT in MPR mode: %0d ACT reached the DRAM", env.ddr.n_act - n_act0));
    if (env.ddr.n_mpr_rd != n_mpr0 + 1)
      fail($sformatf("ACT in MPR mode: %0d MPR reads, expected 1", env.ddr.n_mpr_rd - n_mpr0));
    rd_reg(A_REPLAY_MNT_COUNT, mc1);
    if (mc1 != mc0 + 1)
      fail($sformatf("ACT in MPR mode: %0d commands re-issued, expected the exit MRS", mc1 - mc0));
    if (env.ddr.mpr_mode[r])
      fail("ACT in MPR mode: the DRAM is still in MPR mode (the exit MRS was not re-issued)");
    // A second MPR read enters and leaves MPR mode again.
    expect_mpr_data(r, 2, "after the blocked exit");
    if (env.ddr.mpr_mode[r]) fail("after the blocked exit: rank still in MPR mode");
    expect_src(32'd1 << SRC_CIM_VIOL, "ACT in MPR mode");
    clear_faults("ACT in MPR mode");
  endtask

  task wr_in_mpr_mode(int unsigned r);
    bit [31:0] rc0;
    bit [31:0] rw0;
    bit [31:0] rw1;
    bit [31:0] v;
    int unsigned n_wr0;
    int unsigned n_mpr0;
    wr_reg(A_CIM_STATUS, 32'hffff_ffff);
    rd_reg(A_REPLAY_COUNT, rc0);
    rd_reg(A_REPLAY_WR_COUNT, rw0);
    n_wr0  = env.ddr.n_wr;
    n_mpr0 = env.ddr.n_mpr_rd;
    arm(CODE_RD, 1, 32'h2);  // RD (4) ^ 2 = WR (6)
    mpr_read(r, 0, v);
    if (v != 32'h8000_0200)
      fail($sformatf("RD turned into a WR: MPR_DATA %08h, expected valid and timeout", v));
    wait_recovery(rc0, "RD turned into a WR");
    wr_reg(A_INJ_CTRL, 32'h0);
    expect_viol(CODE_WR, 1'b1, r, "RD turned into a WR");
    rd_reg(A_REPLAY_WR_COUNT, rw1);
    if (rw1 != rw0)
      fail($sformatf("RD turned into a WR: %0d write-queue entries re-pended", rw1 - rw0));
    if (env.ddr.n_wr != n_wr0)
      fail($sformatf("RD turned into a WR: %0d WR reached the DRAM", env.ddr.n_wr - n_wr0));
    if (env.ddr.n_mpr_rd != n_mpr0)
      fail($sformatf(
           "RD turned into a WR: %0d MPR reads reached the DRAM", env.ddr.n_mpr_rd - n_mpr0));
    if (env.ddr.mpr_mode[r]) fail("RD turned into a WR: rank left in MPR mode");
    expect_src(32'd1 << SRC_CIM_VIOL, "RD turned into a WR");
    clear_faults("RD turned into a WR");
  endtask

  virtual task body();
    bit [31:0] ref_ctrl;
    bit [31:0] nv;
    int unsigned r;
    for (int p = 0; p < NP; p++) begin
      env.preload_range(region_base(p), int'(region_size / 40'(LINE_BYTES)));
    end
    write_region(16);
    random_traffic(10, 1'b1, 50, 7);
    wait_idle();
    env.wait_dram_idle();
    rd_reg(A_REF_CTRL, ref_ctrl);
    wr_reg(A_REF_CTRL, ref_ctrl & ~(32'd1 << REF_CTRL_ZQ_EN_BIT));
    r = NR - 1;
    act_in_mpr_mode(r);
    wr_in_mpr_mode(r);
    wr_reg(A_REF_CTRL, ref_ctrl);
    // Clean MPR reads: nothing flagged.
    wr_reg(A_CIM_STATUS, 32'hffff_ffff);
    rd_reg(A_CIM_VIOL_COUNT, nv);
    for (int k = 0; k < NR; k++) begin
      for (int loc = 0; loc < 4; loc++) expect_mpr_data(k, loc, "clean");
    end
    begin
      bit [31:0] st;
      bit [31:0] nv1;
      rd_reg(A_CIM_STATUS, st);
      rd_reg(A_CIM_VIOL_COUNT, nv1);
      if (st[1:0] != 2'b00 || nv1 != nv)
        fail($sformatf("clean MPR reads: CIM_STATUS %08h, %0d violations", st, nv1 - nv));
    end
    random_traffic(20, 1'b1, 50, 7);
    wait_idle();
    expect_src(0, "after the MPR cases");
  endtask

endclass
