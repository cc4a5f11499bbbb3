// ard_test_cim_block_dep: the test plan's corner case "the monitor blocking a row command in
// the same cycle that the scheduler issues the column command that depends on it". With
// checking and blocking on, the monitor's diagnostic injection (INJ_CTRL kind "monitor rule",
// CIM_INJ_SEL / CIM_INJ_XOR) changes the n-th ACT: its bank, its bank group, its row, or moves
// it one phase earlier. The changed ACT or the column commands that depend on the original one
// are illegal for the monitor's shadow state and must leave as deselects, and the recovery must
// follow (REPLAY_COUNT advances). The device model checks the stream as sent: a column command
// that reaches a closed bank or a row other than the one the controller believes open is a
// model error; the scoreboard checks the data of every read.
class ard_test_cim_block_dep extends ard_test_base;

  // Register addresses and fields of the monitor (its register package, doc/registers.rst) and
  // of the injection control (register map and configuration packages).
  localparam bit [11:0] CIM_CTRL = ard_cim_regs_pkg::REG_CIM_CTRL;
  localparam bit [11:0] CIM_STATUS = ard_cim_regs_pkg::REG_CIM_STATUS;
  localparam bit [11:0] CIM_VIOL_INFO = ard_cim_regs_pkg::REG_CIM_VIOL_INFO;
  localparam bit [11:0] CIM_INJ_SEL = ard_cim_regs_pkg::REG_CIM_INJ_SEL;
  localparam bit [11:0] CIM_INJ_XOR = ard_cim_regs_pkg::REG_CIM_INJ_XOR;
  localparam bit [11:0] REPLAY_COUNT = ard_cim_regs_pkg::REG_REPLAY_COUNT;
  localparam bit [11:0] INJ_CTRL = ard_regs_map_pkg::REG_INJ_CTRL;
  localparam bit [3:0] INJ_KIND_MON_RULE = ard_csr_pkg::INJ_MON_RULE;
  localparam bit [3:0] CMD_ACT = ard_pkg::CMD_ACT;
  localparam int unsigned ST_INJ_DONE = ard_cim_regs_pkg::CIM_ST_INJ_DONE_BIT;
  localparam int unsigned ST_BLOCKED = ard_cim_regs_pkg::CIM_ST_BLOCKED_BIT;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
    watchdog_cycles = 2_000_000;
  endfunction

  task apb_wr(bit [11:0] addr, bit [31:0] data);
    bit err;
    env.apb.write(addr, data, err);
    if (err) fail($sformatf("PSLVERR writing %03h", addr));
  endtask

  task apb_rd(bit [11:0] addr, output bit [31:0] data);
    bit err;
    env.apb.read(addr, data, err);
    if (err) fail($sformatf("PSLVERR reading %03h", addr));
  endtask

  virtual task program_extra();
    apb_wr(CIM_CTRL, 32'h3);  // checking and blocking on
  endtask

  virtual task body();
    bit [31:0] sel;
    bit [31:0] rc0;
    bit [31:0] rc1;
    bit [31:0] st;
    bit [31:0] vi;
    // field: 0 bank address, 1 bank group, 3 row; 8: one phase earlier
    int unsigned fields[4] = '{0, 1, 3, 8};
    for (int p = 0; p < NP; p++)
      env.preload_range(region_base(p), int'(region_size / 40'(LINE_BYTES)));
    random_traffic(10, 1'b1, 30, 3);
    env.drain(drain_cycles);
    foreach (fields[i]) begin
      apb_rd(REPLAY_COUNT, rc0);
      apb_wr(CIM_STATUS, 32'hffff_ffff);
      sel = '0;
      sel[ard_cim_regs_pkg::IS_CMD_LSB+:4] = CMD_ACT;
      sel[ard_cim_regs_pkg::IS_N_LSB+:8] = 8'(10 + 7 * i);
      if (fields[i] == 8) sel[ard_cim_regs_pkg::IS_EARLY_BIT] = 1'b1;
      else sel[ard_cim_regs_pkg::IS_FIELD_LSB+:3] = 3'(fields[i]);
      apb_wr(CIM_INJ_SEL, sel);
      apb_wr(CIM_INJ_XOR, (fields[i] == 3) ? 32'h0000_0004 : 32'h0000_0001);
      apb_wr(INJ_CTRL, {24'h0, INJ_KIND_MON_RULE, 4'b0011});  // enable, once, monitor rule
      env.sb.fault_window++;
      random_traffic(12, 1'b1, 40, 3);
      env.drain(drain_cycles);
      env.wait_dram_idle();
      env.sb.fault_window--;
      apb_wr(INJ_CTRL, 32'h0);
      apb_rd(CIM_STATUS, st);
      apb_rd(CIM_VIOL_INFO, vi);
      apb_rd(REPLAY_COUNT, rc1);
      $display(
          "CIM BLOCK: injection field %0d: CIM_STATUS %08h, CIM_VIOL_INFO %08h, recoveries %0d",
          fields[i], st, vi, rc1 - rc0);
      if (!st[ST_INJ_DONE])
        fail($sformatf("injection field %0d was not applied (CIM_STATUS %08h)", fields[i], st));
      if (!st[ST_BLOCKED])
        fail($sformatf("injection field %0d: no command blocked (CIM_STATUS %08h)", fields[i], st));
      if (rc1 == rc0)
        fail($sformatf("injection field %0d: no recovery after the block", fields[i]));
      // After the recovery, clean reads return OKAY with the model's data.
      random_traffic(8, 1'b1, 0, 3);
      env.drain(drain_cycles);
    end
  endtask

endclass
