// ard_test_cim_pwr_block: a blocked power-down or self-refresh entry (doc/units/cim.rst,
// "Recovery" steps 4 to 6). Checking and blocking on, every rank populated. The monitor's
// injection turns the first entry after it is armed into the matching exit (command code XOR
// 1), which the monitor must flag (an exit outside power-down or self-refresh) and block.
// Cases, in this order (+CIM_CASE=<name> runs one alone):
//  pde: REF_PD_IDLE = 40 with no traffic: the first PDE becomes a PDX;
//  sre: REF_PWR_CTRL.sr_req set: the first SRE becomes an SRX; the request is held for two
//       refresh intervals, then withdrawn.
// In each case the recovery must end (REPLAY_COUNT one up, CIM_STATE idle), and the device
// model's power state of every rank must then agree with the refresh manager's (REF_STATUS
// power-down and self-refresh bits, which the scheduler's timing follows): the blocked entry is
// re-issued. Then reads and writes are answered with correct data (scoreboard) while the ranks
// leave power-down or self-refresh, with no further violation or recovery; cim_viol is the
// only fault source. The device model checks every power-state rule and the refresh debt.
class ard_test_cim_pwr_block extends ard_test_seq_base;

  localparam bit [11:0] A_REF_PD_IDLE = 12'h408;
  localparam bit [11:0] A_REF_STATUS = 12'h600;
  localparam bit [11:0] A_REF_PWR_CTRL = 12'h608;
  localparam bit [11:0] A_CIM_STATE = ard_cim_regs_pkg::REG_CIM_STATE;
  localparam int unsigned REF_ST_PD_LSB = 16;
  localparam int unsigned REF_ST_SR_LSB = 20;
  localparam int unsigned SRC_CIM_VIOL = 13;
  localparam bit [7:0] RULE_PD_STATE = ard_cim_regs_pkg::RULE_PD_STATE;
  localparam bit [7:0] RULE_SR_STATE = ard_cim_regs_pkg::RULE_SR_STATE;
  localparam bit [3:0] CODE_PDE = ard_pkg::CMD_PDE;
  localparam bit [3:0] CODE_PDX = ard_pkg::CMD_PDX;
  localparam bit [3:0] CODE_SRE = ard_pkg::CMD_SRE;
  localparam bit [3:0] CODE_SRX = ard_pkg::CMD_SRX;
  localparam bit [2:0] FIELD_CMD = ard_cim_regs_pkg::INJF_CMD;
  localparam bit [31:0] INJ_MON_RULE_ONCE = 32'h0000_0073;  // enable, once, kind 7
  localparam int unsigned PD_IDLE = 40;
  localparam int unsigned WAIT_POLLS = 200;  // 20 cycles each

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
    watchdog_cycles = 1_500_000;
  endfunction

  virtual function void configure();
    env.dcfg.check_refresh      = 1'b1;
    env.dcfg.check_zq_after_srx = 1'b1;
  endfunction

  virtual task program_extra();
    wr_reg(A_CIM_CTRL, 32'h3);  // checking and blocking on
  endtask

  task arm(bit [3:0] code);
    bit [31:0] sel;
    sel = '0;
    sel[ard_cim_regs_pkg::IS_CMD_LSB+:4] = code;
    sel[ard_cim_regs_pkg::IS_FIELD_LSB+:3] = FIELD_CMD;
    wr_reg(A_CIM_INJ_SEL, sel);
    wr_reg(A_CIM_INJ_XOR, 32'h1);  // PDE (12) ^ 1 = PDX, SRE (14) ^ 1 = SRX
    wr_reg(A_INJ_CTRL, INJ_MON_RULE_ONCE);
  endtask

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

  // The power state of every rank in the device model equals the refresh manager's. A rank may
  // change state between the register read and the model's view (the refresh manager's state
  // leads the DFI by a few cycles): a difference must persist over three reads to fail.
  task expect_agree(string what);
    bit [31:0] st;
    bit        same;
    for (int k = 0; k < 3; k++) begin
      rd_reg(A_REF_STATUS, st);
      same = 1'b1;
      for (int r = 0; r < NR; r++) begin
        same &= (env.ddr.rk[r].in_pd == st[REF_ST_PD_LSB+r]) &&
                (env.ddr.rk[r].in_sr == st[REF_ST_SR_LSB+r]);
      end
      if (same) return;
      wait_cycles(16);
    end
    for (int r = 0; r < NR; r++) begin
      if (env.ddr.rk[r].in_pd != st[REF_ST_PD_LSB+r] || env.ddr.rk[r].in_sr != st[REF_ST_SR_LSB+r])
      begin
        fail($sformatf(
             {
               "%s: rank %0d: device model power-down %0b self-refresh %0b, refresh ",
               "manager %0b %0b (REF_STATUS %08h)"
             },
             what,
             r,
             env.ddr.rk[r].in_pd,
             env.ddr.rk[r].in_sr,
             st[REF_ST_PD_LSB+r],
             st[REF_ST_SR_LSB+r],
             st
             ));
      end
    end
  endtask

  task one_case(bit sr, string what);
    bit [31:0]   rc0;
    bit [31:0]   nv0;
    bit [31:0]   st;
    bit [31:0]   vi;
    bit [31:0]   v;
    bit          ok;
    int unsigned r;
    int unsigned n;
    wr_reg(A_CIM_STATUS, 32'hffff_ffff);
    rd_reg(A_REPLAY_COUNT, rc0);
    rd_reg(A_CIM_VIOL_COUNT, nv0);
    arm(sr ? CODE_SRE : CODE_PDE);
    if (sr) wr_reg(A_REF_PWR_CTRL, 32'h1);
    else wr_reg(A_REF_PD_IDLE, PD_IDLE);
    wait_recovery(rc0, what, ok);
    wr_reg(A_INJ_CTRL, 32'h0);
    rd_reg(A_CIM_STATUS, st);
    rd_reg(A_CIM_VIOL_INFO, vi);
    $display("cim_pwr_block: %s: CIM_STATUS %08h, CIM_VIOL_INFO %08h", what, st, vi);
    if (!ok) begin
      rd_reg(A_REF_STATUS, v);
      $display("cim_pwr_block: %s: REF_STATUS %08h", what, v);
      return;
    end
    if (!st[0] || !st[1] || !st[9] || (st[7:5] != 3'b000))
      fail($sformatf(
           "%s: CIM_STATUS %08h (violation, block, injection; no gap, limit, timeout)", what, st));
    if (!vi[31] || !vi[23] || vi[22] || vi[3:0] != (sr ? CODE_SRX : CODE_PDX) ||
        vi[11:4] != (sr ? RULE_SR_STATE : RULE_PD_STATE)) begin
      fail($sformatf(
           "%s: CIM_VIOL_INFO %08h, expected a blocked %s outside %s",
           what,
           vi,
           sr ? "SRX" : "PDX",
           sr ? "self-refresh" : "power-down"
           ));
    end
    r = vi[13:12];
    rd_reg(A_CIM_STATE, v);
    if (v[2:0] != 3'd0) fail($sformatf("%s: CIM_STATE %08h after the recovery", what, v));
    // The blocked rank is in the entered state everywhere.
    wait_cycles(40);
    rd_reg(A_REF_STATUS, st);
    if (!st[(sr?REF_ST_SR_LSB : REF_ST_PD_LSB)+r])
      fail($sformatf(
           "%s: rank %0d not in %s for the refresh manager (REF_STATUS %08h)",
           what,
           r,
           sr ? "self-refresh" : "power-down",
           st
           ));
    if (!(sr ? env.ddr.rk[r].in_sr : env.ddr.rk[r].in_pd))
      fail($sformatf(
           "%s: rank %0d not in %s in the device model", what, r, sr ? "self-refresh" : "power-down"
           ));
    expect_agree({what, ": after the recovery"});
    if (sr) begin
      // Every rank in self-refresh, held for two refresh intervals.
      n = 0;
      do begin
        wait_cycles(20);
        rd_reg(A_REF_STATUS, st);
        n++;
      end while (st[REF_ST_SR_LSB+:4] != 4'((1 << NR) - 1) && n < WAIT_POLLS);
      if (st[REF_ST_SR_LSB+:4] != 4'((1 << NR) - 1))
        fail($sformatf("%s: REF_STATUS %08h: not every rank in self-refresh", what, st));
      wait_cycles(2 * env.dcfg.refi / 4);
      expect_agree({what, ": in self-refresh"});
      wr_reg(A_REF_PWR_CTRL, 32'h0);
    end
    random_traffic(8, 1'b1, 50, 7);
    wait_idle(4000);
    if (!sr) wr_reg(A_REF_PD_IDLE, 32'h0);
    wait_cycles(400);
    expect_agree({what, ": after the traffic"});
    rd_reg(A_CIM_VIOL_COUNT, v);
    if (v != nv0 + 1)
      fail($sformatf("%s: %0d violations flagged, expected only the changed command", what, v - nv0
           ));
    rd_reg(A_REPLAY_COUNT, v);
    if (v != rc0 + 1) fail($sformatf("%s: %0d recoveries, expected 1", what, v - rc0));
    expect_src(32'd1 << SRC_CIM_VIOL, what);
    clear_faults(what);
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
    if (all || cs == "pde") one_case(1'b0, "pde");
    if (all || cs == "sre") one_case(1'b1, "sre");
    random_traffic(10, 1'b1, 50, 7);
    wait_idle();
  endtask

endclass
