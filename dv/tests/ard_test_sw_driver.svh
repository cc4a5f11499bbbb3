// ard_test_sw_driver: the shipped C driver (sw/ard_driver.c) against the RTL. The driver runs
// the flow of dv/sw/ard_sw_flow.c in its own thread; its register accesses run on the APB
// agent (ard_sw_host); at each sync point of the flow this test acts and compares the values
// the flow reported with the device model's, the scoreboard's or the specification's figures.
// Header: every register address of the RTL register packages (and the fields named below)
// against the header's table (dv/sw/ard_regs_table.c); a missing or different value fails,
// and so does a header register that no RTL register matched.
// Flow: the common register programming is skipped (program_regs = 0): ard_init (ID, HWCFG0,
// timing, DFI latencies, ranks, interrupts, counters), the recommended address map (the C++
// model keeps the same map) and ard_dram_init (the DDR4 power-up list; the device model checks
// the sequence, its waits and every mode register, with its reset and CKE figures set to the
// list's short waits). Then checked AXI traffic, the performance counters against the model's
// command counts and the testbench's cycle count, one run-time MRS per rank (the value the
// DRAM received), the MPR page-0 reads (the model's pattern), a single-pin read fault (a CE)
// and its error-log record (predicted by ard_elog_sb from the stored line), the fault and
// interrupt service, and a software device mark. The flow's status counts the driver return
// codes that differed from ARD_OK. +SW_MODES=<n> runs the flow and the device model with CA
// parity ([0]), write CRC ([1]) and gear-down ([2]).
// The testbench's own counts of the performance counters' events, from the register
// description: PERF_PRE counts PRE, PREA, RDA and WRA commands (decoded on the DFI),
// PERF_ROW_HIT the column commands whose bank had no ACT since its previous column command or
// precharge, PERF_FWD the read lines answered on AXI less the DRAM reads (every read line of
// the traffic is served once, from the DRAM or from the write buffer: no partial write, retry
// or scrub read happens before the counters are read).
class ard_test_sw_driver extends ard_test_base;

  localparam int unsigned NR = ard_tb_cfg_pkg::TB_NUM_RANKS;
  localparam int unsigned DEV_W = ard_tb_cfg_pkg::TB_DEV_W;
  localparam int unsigned NUM_PINS = ard_tb_cfg_pkg::TB_NUM_PINS;
  localparam int unsigned NUM_SYNC = 8;
  localparam int unsigned BURST_BEATS = 8;
  // Specification figures (doc/registers.rst) typed here
  localparam bit [11:0] A_CTRL = 12'h010;
  localparam bit [31:0] CTRL_CLEAR = 32'h2;
  localparam bit [31:0] CTRL_SNAP = 32'h4;
  localparam bit [31:0] IRQ_ECC_CE = 32'h1;
  localparam bit [31:0] IRQ_FAULT = 32'h100;
  localparam bit [31:0] IRQ_ELOG = 32'h200;
  localparam bit [31:0] IRQ_INIT_DONE = 32'h2000;
  localparam bit [31:0] FSRC_ECC_CE = 32'h1;
  localparam bit [31:0] FAULT_CE = 32'h1;
  // Sync points of the flow (ard_sw_tb.h)
  localparam int unsigned SYNC_INIT_DONE = 1;
  localparam int unsigned SYNC_PERF = 2;
  localparam int unsigned SYNC_MRS = 3;
  localparam int unsigned SYNC_MPR = 4;
  localparam int unsigned SYNC_INJECT = 5;
  localparam int unsigned SYNC_ELOG = 6;
  localparam int unsigned SYNC_SERVICE = 7;
  localparam int unsigned SYNC_MARK = 8;
  // The flow's initialization waits (controller cycles) in nCK for the device model
  localparam int unsigned FLOW_RESET_LOW_NCK = 4 * 40;
  localparam int unsigned FLOW_CKE_WAIT_NCK = 4 * 100;

  ard_sw_pkg::ard_sw_host host;
  ard_elog_sb      elog;
  bit [31:0]       rep[string];
  bit              const_used[int];
  bit [2:0]        modes;  // +SW_MODES: [0] CA parity, [1] write CRC, [2] gear-down
  int unsigned     n_sync;
  int unsigned     n_mrs0;
  int unsigned     n_mpr0;
  int unsigned     n_faults0;
  int unsigned     n_pred_ce0;
  bit [31:0]       inj_la;
  int unsigned     inj_pin;
  // DFI command observation for the counters (controller cycles of the events)
  longint          pre_cyc[$];
  longint          hit_cyc[$];
  bit              act_own[NR][16];  // an ACT not yet followed by a column command
  ard_elog_sb::rec_t inj_exp;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
    program_regs = 1'b0;
  endfunction

  virtual function void configure();
    if (!$value$plusargs("SW_MODES=%d", modes)) modes = 0;
    env.dcfg.ca_parity_en = modes[0];
    env.dcfg.wr_crc_en = modes[1];
    env.dcfg.gear_down_en = modes[2];
    env.dcfg.set_dfi_latencies();
    env.dcfg.init_skip = 1'b0;
    env.dcfg.t_reset_l = FLOW_RESET_LOW_NCK;
    env.dcfg.t_cke_wait = FLOW_CKE_WAIT_NCK;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Header constants against the RTL packages
  // -------------------------------------------------------------------------------------------
  function void chk(string name, longint unsigned exp);
    int i;
    i = ard_sw_pkg::ard_sw_const_find(name);
    if (i < 0) begin
      fail($sformatf("register header: %s is missing (RTL value %0h)", name, exp));
      return;
    end
    const_used[i] = 1'b1;
    if (32'(ard_sw_pkg::ard_sw_const_value(i)) != 32'(exp)) begin
      fail($sformatf(
           "register header: %s = %0h, the RTL has %0h",
           name,
           32'(ard_sw_pkg::ard_sw_const_value(
               i
           )),
           exp
           ));
    end
  endfunction

  function void chk_addresses();
    string tn[32];
    string pn[9];
    string d5n[27];
    tn = '{"CL", "CWL", "AL", "PL", "RCD", "RP", "RAS", "RC", "RTP", "WR", "CCD_S", "CCD_L",
           "RRD_S", "RRD_L", "WTR_S", "WTR_L", "FAW", "RFC", "REFI", "XP", "XS", "MRD", "MOD",
           "ZQCS", "ZQCL", "CKE", "CKSRE", "CKSRX", "RTR_RD", "RTR_WR", "RTW_EXTRA", "WR_CRC_DM"};
    d5n = '{"CL", "CWL", "RCD", "RP", "RAS", "RC", "RTP", "WR", "CCD_S", "CCD_L", "CCD_L_WR",
            "CCD_S_WR", "WTR_S", "WTR_L", "RTW_EXTRA", "RRD_S", "RRD_L", "FAW", "PPD", "RTR_RD",
            "RTR_WR", "RFC", "RFCSB", "REFSBRD", "REFI", "MRD", "MRW"};
    pn = '{"CYCLES", "RD_BEATS", "WR_BEATS", "ACT", "PRE", "RD", "WR", "ROW_HIT", "FWD"};
    // Register file (ard_regs_map_pkg)
    chk("ARD_REG_ID", ard_regs_map_pkg::REG_ID);
    chk("ARD_REG_VERSION", ard_regs_map_pkg::REG_VERSION);
    chk("ARD_REG_HWCFG0", ard_regs_map_pkg::REG_HWCFG0);
    chk("ARD_REG_HWCFG1", ard_regs_map_pkg::REG_HWCFG1);
    chk("ARD_REG_CTRL", ard_regs_map_pkg::REG_CTRL);
    chk("ARD_REG_IRQ_STATUS", ard_regs_map_pkg::REG_IRQ_STATUS);
    chk("ARD_REG_IRQ_ENABLE", ard_regs_map_pkg::REG_IRQ_ENABLE);
    chk("ARD_REG_IRQ_TEST", ard_regs_map_pkg::REG_IRQ_TEST);
    for (int i = 0; i < int'(ard_regs_map_pkg::NUM_PERF); i++) begin
      chk({"ARD_REG_PERF_", pn[i]}, ard_regs_map_pkg::REG_PERF_BASE + 4 * i);
    end
    for (int k = 0; k < 7; k++) begin
      chk($sformatf("ARD_REG_AMAP_SEL(%0d)", k), ard_regs_map_pkg::REG_AMAP_SEL_BASE + 4 * k);
    end
    chk("ARD_REG_AMAP_BG_XOR(0)", ard_regs_map_pkg::REG_AMAP_BG_XOR0);
    chk("ARD_REG_AMAP_BG_XOR(1)", ard_regs_map_pkg::REG_AMAP_BG_XOR1);
    chk("ARD_REG_AMAP_RANK_XOR(0)", ard_regs_map_pkg::REG_AMAP_RANK_XOR0);
    chk("ARD_REG_AMAP_RANK_XOR(1)", ard_regs_map_pkg::REG_AMAP_RANK_XOR1);
    chk("ARD_REG_AMAP_WIN_BASE", ard_regs_map_pkg::REG_AMAP_WIN_BASE);
    chk("ARD_REG_AMAP_WIN_LIMIT", ard_regs_map_pkg::REG_AMAP_WIN_LIMIT);
    chk("ARD_REG_AMAP_BA_XOR(0)", ard_regs_map_pkg::REG_AMAP_BA_XOR0);
    chk("ARD_REG_AMAP_BA_XOR(1)", ard_regs_map_pkg::REG_AMAP_BA_XOR1);
    for (int i = 0; i < int'(ard_regs_map_pkg::NUM_TIM); i++) begin
      chk({"ARD_REG_TIM_", tn[i]}, ard_regs_map_pkg::REG_TIM_BASE + 4 * i);
    end
    chk("ARD_REG_TIM_PREAMBLE", ard_regs_map_pkg::REG_TIM_PREAMBLE);
    for (int i = 0; i < int'(ard_regs_map_pkg::NUM_D5_TIM); i++) begin
      chk({"ARD_REG_D5_TIM_", d5n[i]}, ard_regs_map_pkg::REG_D5_TIM_BASE + 4 * i);
    end
    chk("ARD_REG_D5_TIM_PREAMBLE", ard_regs_map_pkg::REG_D5_TIM_PREAMBLE);
    for (int k = 0; k < int'(ard_regs_map_pkg::D5_AMAP_SEL_REGS); k++) begin
      chk($sformatf("ARD_REG_D5_AMAP_SEL(%0d)", k), ard_regs_map_pkg::REG_D5_AMAP_BASE + 4 * k);
    end
    chk("ARD_REG_D5_AMAP_SUBCH_SEL", ard_regs_map_pkg::REG_D5_AMAP_SUBCH_SEL);
    chk("ARD_REG_D5_AMAP_SUBCH_XOR", ard_regs_map_pkg::REG_D5_AMAP_SUBCH_XOR);
    for (int b = 0; b < 3; b++) begin
      chk($sformatf("ARD_REG_D5_AMAP_BG_XOR(%0d)", b),
          ard_regs_map_pkg::REG_D5_AMAP_BG_XOR0 + 4 * b);
    end
    for (int b = 0; b < 2; b++) begin
      chk($sformatf("ARD_REG_D5_AMAP_BA_XOR(%0d)", b),
          ard_regs_map_pkg::REG_D5_AMAP_BA_XOR0 + 4 * b);
    end
    chk("ARD_REG_D5_AMAP_RANK_XOR", ard_regs_map_pkg::REG_D5_AMAP_RANK_XOR);
    chk("ARD_REG_D5_AMAP_WIN_BASE", ard_regs_map_pkg::REG_D5_AMAP_WIN_BASE);
    chk("ARD_REG_D5_AMAP_WIN_LIMIT", ard_regs_map_pkg::REG_D5_AMAP_WIN_LIMIT);
    chk("ARD_REG_DFI_TPHY_WRLAT", ard_regs_map_pkg::REG_DFI_TPHY_WRLAT);
    chk("ARD_REG_DFI_TRDDATA_EN", ard_regs_map_pkg::REG_DFI_TRDDATA_EN);
    chk("ARD_REG_DFI_TPHY_RDLAT", ard_regs_map_pkg::REG_DFI_TPHY_RDLAT);
    chk("ARD_REG_DFI_ODT", ard_regs_map_pkg::REG_DFI_ODT);
    chk("ARD_REG_DFI_CTRL", ard_regs_map_pkg::REG_DFI_CTRL);
    chk("ARD_REG_SCHED_WM", ard_regs_map_pkg::REG_SCHED_WM);
    chk("ARD_REG_SCHED_CTRL", ard_regs_map_pkg::REG_SCHED_CTRL);
    chk("ARD_REG_SCHED_RETIRE", ard_regs_map_pkg::REG_SCHED_RETIRE);
    chk("ARD_REG_QOS_CTRL", ard_regs_map_pkg::REG_QOS_CTRL);
    for (int p = 0; p < int'(ard_pkg::MAX_PORTS); p++) begin
      chk($sformatf("ARD_REG_QOS_CREDIT(%0d)", p), ard_regs_map_pkg::REG_QOS_CREDIT_BASE + 4 * p);
    end
    chk("ARD_REG_ECC_CTRL", ard_regs_map_pkg::REG_ECC_CTRL);
    chk("ARD_REG_REF_CTRL", ard_regs_map_pkg::REG_REF_CTRL);
    chk("ARD_REG_REF_ZQ_INTERVAL", ard_regs_map_pkg::REG_REF_ZQ_INTERVAL);
    chk("ARD_REG_REF_PD_IDLE", ard_regs_map_pkg::REG_REF_PD_IDLE);
    chk("ARD_REG_REF_SR_IDLE", ard_regs_map_pkg::REG_REF_SR_IDLE);
    chk("ARD_REG_REF_RFC", ard_regs_map_pkg::REG_REF_RFC);
    chk("ARD_REG_REF_LP", ard_regs_map_pkg::REG_REF_LP);
    chk("ARD_REG_REF_QUIESCE_TMO", ard_regs_map_pkg::REG_REF_QUIESCE_TMO);
    chk("ARD_REG_REF_IDLE", ard_regs_map_pkg::REG_REF_IDLE);
    chk("ARD_REG_REF_XSDLL", ard_regs_map_pkg::REG_REF_XSDLL);
    chk("ARD_REG_INJ_CTRL", ard_regs_map_pkg::REG_INJ_CTRL);
    chk("ARD_REG_INJ_ADDR", ard_regs_map_pkg::REG_INJ_ADDR);
    chk("ARD_REG_INJ_SKIP", ard_regs_map_pkg::REG_INJ_SKIP);
    // Refresh and power manager (ard_refresh_regs_pkg)
    chk("ARD_REG_REF_STATUS", ard_refresh_regs_pkg::REG_REF_STATUS);
    chk("ARD_REG_REF_CMD", ard_refresh_regs_pkg::REG_REF_CMD);
    chk("ARD_REG_REF_PWR_CTRL", ard_refresh_regs_pkg::REG_REF_PWR_CTRL);
    chk("ARD_REG_REF_FAULT", ard_refresh_regs_pkg::REG_REF_FAULT);
    chk("ARD_REG_REF_TICK", ard_refresh_regs_pkg::REG_REF_TICK);
    chk("ARD_REG_REF_ZQ_TIMER", ard_refresh_regs_pkg::REG_REF_ZQ_TIMER);
    chk("ARD_REG_REF_LP_TIMER", ard_refresh_regs_pkg::REG_REF_LP_TIMER);
    chk("ARD_REG_REF_Q_TIMER", ard_refresh_regs_pkg::REG_REF_Q_TIMER);
    for (int r = 0; r < int'(ard_pkg::MAX_RANKS); r++) begin
      longint unsigned b;
      b = ard_refresh_regs_pkg::REG_REF_RANK_BASE + r * ard_refresh_regs_pkg::REF_RANK_STRIDE;
      chk($sformatf("ARD_REG_REF_RANK_STATE(%0d)", r), b + ard_refresh_regs_pkg::REF_RANK_STATE);
      chk($sformatf("ARD_REG_REF_RANK_IDLE(%0d)", r), b + ard_refresh_regs_pkg::REF_RANK_IDLE);
      chk($sformatf("ARD_REG_REF_RANK_REF_CNT(%0d)", r),
          b + ard_refresh_regs_pkg::REF_RANK_REF_CNT);
      chk($sformatf("ARD_REG_REF_RANK_BUSY(%0d)", r), b + ard_refresh_regs_pkg::REF_RANK_BUSY);
    end
    // Fault collector, sequencer, timeouts, watchdogs (ard_safety_regs_pkg)
    chk("ARD_REG_FAULT_STATUS", ard_safety_regs_pkg::REG_FAULT_STATUS);
    chk("ARD_REG_FAULT_ENABLE", ard_safety_regs_pkg::REG_FAULT_ENABLE);
    chk("ARD_REG_FAULT_SRC_STATUS", ard_safety_regs_pkg::REG_FAULT_SRC_STATUS);
    chk("ARD_REG_FAULT_SRC_ENABLE", ard_safety_regs_pkg::REG_FAULT_SRC_ENABLE);
    chk("ARD_REG_FAULT_SEV(0)", ard_safety_regs_pkg::REG_FAULT_SEV0);
    chk("ARD_REG_FAULT_SEV(1)", ard_safety_regs_pkg::REG_FAULT_SEV1);
    chk("ARD_REG_FAULT_TEST", ard_safety_regs_pkg::REG_FAULT_TEST);
    chk("ARD_REG_FAULT_CTRL", ard_safety_regs_pkg::REG_FAULT_CTRL);
    chk("ARD_REG_INIT_CTRL", ard_safety_regs_pkg::REG_INIT_CTRL);
    chk("ARD_REG_INIT_STATUS", ard_safety_regs_pkg::REG_INIT_STATUS);
    chk("ARD_REG_MRS_CMD", ard_safety_regs_pkg::REG_MRS_CMD);
    chk("ARD_REG_UPD_CTRL", ard_safety_regs_pkg::REG_UPD_CTRL);
    chk("ARD_REG_TMO_INIT", ard_safety_regs_pkg::REG_TMO_INIT);
    chk("ARD_REG_TMO_CTRLUPD", ard_safety_regs_pkg::REG_TMO_CTRLUPD);
    chk("ARD_REG_TMO_PHYUPD", ard_safety_regs_pkg::REG_TMO_PHYUPD);
    chk("ARD_REG_TMO_PHYUPD_T(0)", ard_safety_regs_pkg::REG_TMO_PHYUPD);
    chk("ARD_REG_TMO_PHYUPD_T(1)", ard_safety_regs_pkg::REG_TMO_PHYUPD1);
    chk("ARD_REG_TMO_PHYUPD_T(2)", ard_safety_regs_pkg::REG_TMO_PHYUPD2);
    chk("ARD_REG_TMO_PHYUPD_T(3)", ard_safety_regs_pkg::REG_TMO_PHYUPD3);
    chk("ARD_REG_TMO_PHYUPD_RESP", ard_safety_regs_pkg::REG_TMO_PHYUPD_RESP);
    chk("ARD_REG_CTRLUPD_INTERVAL", ard_safety_regs_pkg::REG_CTRLUPD_INTERVAL);
    chk("ARD_REG_MPR_CMD", ard_safety_regs_pkg::REG_MPR_CMD);
    chk("ARD_REG_MPR_DATA", ard_safety_regs_pkg::REG_MPR_DATA);
    for (int n = 0; n < int'(ard_safety_regs_pkg::INIT_STEPS); n++) begin
      chk($sformatf("ARD_REG_INIT_STEP_OP(%0d)", n),
          ard_safety_regs_pkg::REG_INIT_STEP_BASE + 8 * n);
      chk($sformatf("ARD_REG_INIT_STEP_ARG(%0d)", n),
          ard_safety_regs_pkg::REG_INIT_STEP_BASE + 8 * n + 4);
    end
    chk("ARD_REG_WDOG_PORT", ard_safety_regs_pkg::REG_WDOG_PORT);
    chk("ARD_REG_WDOG_REFRESH", ard_safety_regs_pkg::REG_WDOG_REFRESH);
    chk("ARD_REG_WDOG_PROGRESS", ard_safety_regs_pkg::REG_WDOG_PROGRESS);
    chk("ARD_REG_WDOG_PORT_INFO", ard_safety_regs_pkg::REG_WDOG_PORT_INFO);
    chk("ARD_REG_FAILSAFE_CTRL", ard_safety_regs_pkg::REG_FAILSAFE_CTRL);
    chk("ARD_REG_FAILSAFE_DRAIN", ard_safety_regs_pkg::REG_FAILSAFE_DRAIN);
    chk("ARD_REG_FAILSAFE_CMD", ard_safety_regs_pkg::REG_FAILSAFE_CMD);
    chk("ARD_REG_FAILSAFE", ard_safety_regs_pkg::REG_FAILSAFE);
    chk("ARD_REG_FAILSAFE_TIME", ard_safety_regs_pkg::REG_FAILSAFE_TIME);
    chk("ARD_REG_FAILSAFE_COUNT", ard_safety_regs_pkg::REG_FAILSAFE_COUNT);
    // Error log, device counters and marks, scrub (ard_scrub_regs_pkg)
    chk("ARD_REG_ELOG_FIRST_ADDR", ard_scrub_regs_pkg::REG_ELOG_FIRST_ADDR);
    chk("ARD_REG_ELOG_FIRST_SYN0", ard_scrub_regs_pkg::REG_ELOG_FIRST_SYN0);
    chk("ARD_REG_ELOG_FIRST_SYN1", ard_scrub_regs_pkg::REG_ELOG_FIRST_SYN1);
    chk("ARD_REG_ELOG_FIRST_INFO", ard_scrub_regs_pkg::REG_ELOG_FIRST_INFO);
    chk("ARD_REG_ELOG_LAST_ADDR", ard_scrub_regs_pkg::REG_ELOG_LAST_ADDR);
    chk("ARD_REG_ELOG_LAST_SYN0", ard_scrub_regs_pkg::REG_ELOG_LAST_SYN0);
    chk("ARD_REG_ELOG_LAST_SYN1", ard_scrub_regs_pkg::REG_ELOG_LAST_SYN1);
    chk("ARD_REG_ELOG_LAST_INFO", ard_scrub_regs_pkg::REG_ELOG_LAST_INFO);
    chk("ARD_REG_ELOG_OVERFLOW", ard_scrub_regs_pkg::REG_ELOG_OVERFLOW);
    chk("ARD_REG_ELOG_CTRL", ard_scrub_regs_pkg::REG_ELOG_CTRL);
    chk("ARD_REG_ELOG_FIRST_ADDR_RX", ard_scrub_regs_pkg::REG_ELOG_FIRST_ADDR_RX);
    chk("ARD_REG_ELOG_FIRST_POS(0)", ard_scrub_regs_pkg::REG_ELOG_FIRST_POS0);
    chk("ARD_REG_ELOG_FIRST_POS(1)", ard_scrub_regs_pkg::REG_ELOG_FIRST_POS1);
    chk("ARD_REG_ELOG_FIRST_POS(2)", ard_scrub_regs_pkg::REG_ELOG_FIRST_POS2);
    chk("ARD_REG_ELOG_FIRST_TIME", ard_scrub_regs_pkg::REG_ELOG_FIRST_TIME);
    chk("ARD_REG_ELOG_FIRST_SRC", ard_scrub_regs_pkg::REG_ELOG_FIRST_SRC);
    chk("ARD_REG_ELOG_LAST_ADDR_RX", ard_scrub_regs_pkg::REG_ELOG_LAST_ADDR_RX);
    chk("ARD_REG_ELOG_LAST_POS(0)", ard_scrub_regs_pkg::REG_ELOG_LAST_POS0);
    chk("ARD_REG_ELOG_LAST_POS(1)", ard_scrub_regs_pkg::REG_ELOG_LAST_POS1);
    chk("ARD_REG_ELOG_LAST_POS(2)", ard_scrub_regs_pkg::REG_ELOG_LAST_POS2);
    chk("ARD_REG_ELOG_LAST_TIME", ard_scrub_regs_pkg::REG_ELOG_LAST_TIME);
    chk("ARD_REG_ELOG_LAST_SRC", ard_scrub_regs_pkg::REG_ELOG_LAST_SRC);
    chk("ARD_REG_ELOG_IRQ_STATUS", ard_scrub_regs_pkg::REG_ELOG_IRQ_STATUS);
    chk("ARD_REG_ELOG_IRQ_ENABLE", ard_scrub_regs_pkg::REG_ELOG_IRQ_ENABLE);
    for (int k = 0; k < int'(ard_scrub_regs_pkg::DEV_CE_REGS); k++) begin
      chk($sformatf("ARD_REG_DEV_CE_CNT(%0d)", k), ard_scrub_regs_pkg::REG_DEV_CE_BASE + 4 * k);
    end
    chk("ARD_REG_DEV_CE_SEL", ard_scrub_regs_pkg::REG_DEV_CE_SEL);
    chk("ARD_REG_DEV_CE_LEAK", ard_scrub_regs_pkg::REG_DEV_CE_LEAK);
    chk("ARD_REG_DEV_CE_CTRL", ard_scrub_regs_pkg::REG_DEV_CE_CTRL);
    chk("ARD_REG_DEV_MARK", ard_scrub_regs_pkg::REG_DEV_MARK);
    chk("ARD_REG_DEV_MARK_STATUS", ard_scrub_regs_pkg::REG_DEV_MARK_STATUS);
    chk("ARD_REG_DEV_MARK_CTRL", ard_scrub_regs_pkg::REG_DEV_MARK_CTRL);
    chk("ARD_REG_DEV_MARK_MARGIN", ard_scrub_regs_pkg::REG_DEV_MARK_MARGIN);
    chk("ARD_REG_SCRUB_CTRL", ard_scrub_regs_pkg::REG_SCRUB_CTRL);
    chk("ARD_REG_SCRUB_INTERVAL", ard_scrub_regs_pkg::REG_SCRUB_INTERVAL);
    chk("ARD_REG_SCRUB_STATUS", ard_scrub_regs_pkg::REG_SCRUB_STATUS);
    chk("ARD_REG_SCRUB_START", ard_scrub_regs_pkg::REG_SCRUB_START);
    chk("ARD_REG_SCRUB_END", ard_scrub_regs_pkg::REG_SCRUB_END);
    chk("ARD_REG_SCRUB_RANKS", ard_scrub_regs_pkg::REG_SCRUB_RANKS);
    chk("ARD_REG_SCRUB_INFO", ard_scrub_regs_pkg::REG_SCRUB_INFO);
    chk("ARD_REG_SCRUB_CUR", ard_scrub_regs_pkg::REG_SCRUB_CUR);
    chk("ARD_REG_SCRUB_WB_CNT", ard_scrub_regs_pkg::REG_SCRUB_WB_CNT);
    chk("ARD_REG_SCRUB_ERR_CNT", ard_scrub_regs_pkg::REG_SCRUB_ERR_CNT);
    chk("ARD_REG_ECC_INIT_CTRL", ard_scrub_regs_pkg::REG_ECC_INIT_CTRL);
    chk("ARD_REG_SCRUB_PASS_TIME", ard_scrub_regs_pkg::REG_SCRUB_PASS_TIME);
    chk("ARD_REG_SCRUB_DEMAND_CNT", ard_scrub_regs_pkg::REG_SCRUB_DEMAND_CNT);
    // Command integrity monitor and alert recovery (ard_cim_regs_pkg)
    chk("ARD_REG_CIM_CTRL", ard_cim_regs_pkg::REG_CIM_CTRL);
    chk("ARD_REG_CIM_STATUS", ard_cim_regs_pkg::REG_CIM_STATUS);
    chk("ARD_REG_CIM_VIOL_INFO", ard_cim_regs_pkg::REG_CIM_VIOL_INFO);
    chk("ARD_REG_CIM_VIOL_ADDR", ard_cim_regs_pkg::REG_CIM_VIOL_ADDR);
    chk("ARD_REG_CIM_VIOL_COUNT", ard_cim_regs_pkg::REG_CIM_VIOL_COUNT);
    chk("ARD_REG_CIM_BLOCK_COUNT", ard_cim_regs_pkg::REG_CIM_BLOCK_COUNT);
    chk("ARD_REG_CIM_STATE", ard_cim_regs_pkg::REG_CIM_STATE);
    chk("ARD_REG_CIM_ALERT_WIN", ard_cim_regs_pkg::REG_CIM_ALERT_WIN);
    chk("ARD_REG_CIM_INJ_SEL", ard_cim_regs_pkg::REG_CIM_INJ_SEL);
    chk("ARD_REG_CIM_INJ_XOR", ard_cim_regs_pkg::REG_CIM_INJ_XOR);
    chk("ARD_REG_ALERT_COUNT", ard_cim_regs_pkg::REG_ALERT_COUNT);
    chk("ARD_REG_REPLAY_COUNT", ard_cim_regs_pkg::REG_REPLAY_COUNT);
    chk("ARD_REG_ALERT_LIMIT", ard_cim_regs_pkg::REG_ALERT_LIMIT);
    chk("ARD_REG_ALERT_TIMEOUT", ard_cim_regs_pkg::REG_ALERT_TIMEOUT);
    chk("ARD_REG_ALERT_CRC_COUNT", ard_cim_regs_pkg::REG_ALERT_CRC_COUNT);
    chk("ARD_REG_REPLAY_WR_COUNT", ard_cim_regs_pkg::REG_REPLAY_WR_COUNT);
    chk("ARD_REG_REPLAY_MNT_COUNT", ard_cim_regs_pkg::REG_REPLAY_MNT_COUNT);
    chk("ARD_REG_REPLAY_GAP_COUNT", ard_cim_regs_pkg::REG_REPLAY_GAP_COUNT);
    chk("ARD_REG_ALERT_QUIET", ard_cim_regs_pkg::REG_ALERT_QUIET);
    // Secure regions and exclusive monitor (ard_port_regs_pkg)
    chk("ARD_REG_SEC_CTRL", ard_port_regs_pkg::REG_SEC_CTRL);
    chk("ARD_REG_SEC_LOCK", ard_port_regs_pkg::REG_SEC_LOCK);
    chk("ARD_REG_SEC_STATUS", ard_port_regs_pkg::REG_SEC_STATUS);
    chk("ARD_REG_SEC_DENY_COUNT", ard_port_regs_pkg::REG_SEC_DENY_COUNT);
    chk("ARD_REG_SEC_FIRST_INFO", ard_port_regs_pkg::REG_SEC_FIRST_INFO);
    chk("ARD_REG_SEC_FIRST_ADDR_LO", ard_port_regs_pkg::REG_SEC_FIRST_ADDR_LO);
    chk("ARD_REG_SEC_FIRST_ADDR_HI", ard_port_regs_pkg::REG_SEC_FIRST_ADDR_HI);
    chk("ARD_REG_SEC_LOG_CTRL", ard_port_regs_pkg::REG_SEC_LOG_CTRL);
    chk("ARD_REG_SEC_LAST_INFO", ard_port_regs_pkg::REG_SEC_LAST_INFO);
    chk("ARD_REG_SEC_LAST_ADDR_LO", ard_port_regs_pkg::REG_SEC_LAST_ADDR_LO);
    chk("ARD_REG_SEC_LAST_ADDR_HI", ard_port_regs_pkg::REG_SEC_LAST_ADDR_HI);
    chk("ARD_REG_EXCL_PASS_COUNT", ard_port_regs_pkg::REG_EXCL_PASS_COUNT);
    chk("ARD_REG_EXCL_FAIL_COUNT", ard_port_regs_pkg::REG_EXCL_FAIL_COUNT);
    for (int r = 0; r < 8; r += 7) begin
      longint unsigned b;
      b = ard_port_regs_pkg::REG_SEC_REGION_BASE + r * ard_port_regs_pkg::SEC_REGION_STRIDE;
      chk($sformatf("ARD_REG_SEC_RGN_BASE(%0d)", r), b + ard_port_regs_pkg::SEC_RGN_BASE);
      chk($sformatf("ARD_REG_SEC_RGN_LIMIT(%0d)", r), b + ard_port_regs_pkg::SEC_RGN_LIMIT);
      chk($sformatf("ARD_REG_SEC_RGN_ATTR(%0d)", r), b + ard_port_regs_pkg::SEC_RGN_ATTR);
    end
  endfunction

  function void chk_fields();
    longint unsigned one = 1;
    chk("ARD_ID_VALUE", ard_regs_map_pkg::ARD_ID);
    chk("ARD_CTRL_PERF_FREEZE", one << ard_regs_map_pkg::CTRL_PERF_FREEZE_BIT);
    chk("ARD_CTRL_PERF_CLEAR", one << ard_regs_map_pkg::CTRL_PERF_CLEAR_BIT);
    chk("ARD_CTRL_PERF_SNAP", one << ard_regs_map_pkg::CTRL_PERF_SNAP_BIT);
    chk("ARD_IRQ_ECC_CE", one << ard_regs_map_pkg::IRQ_ECC_CE);
    chk("ARD_IRQ_ECC_UE", one << ard_regs_map_pkg::IRQ_ECC_UE);
    chk("ARD_IRQ_ECC_ADDR", one << ard_regs_map_pkg::IRQ_ECC_ADDR);
    chk("ARD_IRQ_WBUF_CE", one << ard_regs_map_pkg::IRQ_WBUF_CE);
    chk("ARD_IRQ_WBUF_UE", one << ard_regs_map_pkg::IRQ_WBUF_UE);
    chk("ARD_IRQ_ENC_PAR", one << ard_regs_map_pkg::IRQ_ENC_PAR);
    chk("ARD_IRQ_PORT_PAR", one << ard_regs_map_pkg::IRQ_PORT_PAR);
    chk("ARD_IRQ_RD_VALID", one << ard_regs_map_pkg::IRQ_RD_VALID);
    chk("ARD_IRQ_FAULT", one << ard_regs_map_pkg::IRQ_FAULT);
    chk("ARD_IRQ_ELOG", one << ard_regs_map_pkg::IRQ_ELOG);
    chk("ARD_IRQ_DEV_MARK", one << ard_regs_map_pkg::IRQ_DEV_MARK);
    chk("ARD_IRQ_SCRUB_DONE", one << ard_regs_map_pkg::IRQ_SCRUB_DONE);
    chk("ARD_IRQ_ECC_INIT_DONE", one << ard_regs_map_pkg::IRQ_ECC_INIT_DONE);
    chk("ARD_IRQ_INIT_DONE", one << ard_regs_map_pkg::IRQ_INIT_DONE);
    chk("ARD_SEC_CTRL_EN", one << ard_port_regs_pkg::SEC_CTRL_EN_BIT);
    chk("ARD_SEC_CTRL_DECERR", one << ard_port_regs_pkg::SEC_CTRL_DECERR_BIT);
    chk("ARD_SEC_CTRL_BG_SHIFT", ard_port_regs_pkg::SEC_CTRL_BG_LSB);
    chk("ARD_SEC_ST_LOCKED", one << ard_port_regs_pkg::SEC_ST_LOCKED_BIT);
    chk("ARD_SEC_LOG_CLEAR", one << ard_port_regs_pkg::SEC_LOG_CLR_BIT);
    chk("ARD_SEC_EXCL_CLEAR", one << ard_port_regs_pkg::SEC_EXCL_CLR_BIT);
    chk("ARD_SEC_INFO_PORT_SHIFT", ard_port_regs_pkg::SEC_INFO_PORT_LSB);
    chk("ARD_SEC_INFO_WRITE", one << ard_port_regs_pkg::SEC_INFO_WR_BIT);
    chk("ARD_SEC_INFO_PROT_SHIFT", ard_port_regs_pkg::SEC_INFO_PROT_LSB);
    chk("ARD_SEC_ATTR_PERM_SHIFT", ard_port_regs_pkg::SEC_ATTR_PERM_LSB);
    chk("ARD_SEC_ATTR_PORTS_SHIFT", ard_port_regs_pkg::SEC_ATTR_PORTS_LSB);
    chk("ARD_IRQ_ALERT", one << ard_regs_map_pkg::IRQ_ALERT);
    chk("ARD_IRQ_CIM", one << ard_regs_map_pkg::IRQ_CIM);
    chk("ARD_IRQ_SEC_DENY", one << ard_regs_map_pkg::IRQ_SEC_DENY);
    chk("ARD_IRQ_MARK_REFUSED", one << ard_regs_map_pkg::IRQ_MARK_REFUSED);
    chk("ARD_IRQ_DEGRADED", one << ard_regs_map_pkg::IRQ_DEGRADED);
    chk("ARD_IRQ_FAILSAFE", one << ard_regs_map_pkg::IRQ_FAILSAFE);
    chk("ARD_NUM_IRQ", ard_regs_map_pkg::NUM_IRQ);
    chk("ARD_NUM_PERF", ard_regs_map_pkg::NUM_PERF);
    chk("ARD_AMAP_SEL_PER_REG", ard_regs_map_pkg::AMAP_SEL_PER_REG);
    chk("ARD_AMAP_SEL_W", ard_regs_map_pkg::AMAP_SEL_W);
    chk("ARD_DFI_CTRL_CA_PARITY", one << ard_regs_map_pkg::DFI_CTRL_CA_PARITY_BIT);
    chk("ARD_DFI_CTRL_WR_CRC", one << ard_regs_map_pkg::DFI_CTRL_WR_CRC_BIT);
    chk("ARD_DFI_CTRL_GEAR_DOWN", one << ard_regs_map_pkg::DFI_CTRL_GEAR_DOWN_BIT);
    chk("ARD_DFI_CTRL_INIT_SKIP", one << ard_regs_map_pkg::DFI_CTRL_INIT_SKIP_BIT);
    chk("ARD_DFI_CTRL_RANK_EN_SHIFT", ard_regs_map_pkg::DFI_CTRL_RANK_EN_LSB);
    chk("ARD_NUM_FAULT_SRC", ard_pkg::NUM_FAULT_SRC);
    chk("ARD_FAULT_SEV_CE", ard_safety_regs_pkg::SEV_CE);
    chk("ARD_FAULT_SEV_UE", ard_safety_regs_pkg::SEV_UE);
    chk("ARD_FAULT_SEV_FATAL", ard_safety_regs_pkg::SEV_FATAL);
    chk("ARD_ERR_NONE", ard_scrub_regs_pkg::LOG_NONE);
    chk("ARD_ERR_CE", ard_scrub_regs_pkg::LOG_CE);
    chk("ARD_ERR_ADDR", ard_scrub_regs_pkg::LOG_ADDR);
    chk("ARD_ERR_POISON", ard_scrub_regs_pkg::LOG_POISON);
    chk("ARD_ERR_UE", ard_scrub_regs_pkg::LOG_UE);
    chk("ARD_ERR_WBUF_CE", ard_scrub_regs_pkg::LOG_WBUF_CE);
    chk("ARD_ERR_WBUF_UE", ard_scrub_regs_pkg::LOG_WBUF_UE);
    chk("ARD_ERR_ENC_PAR", ard_scrub_regs_pkg::LOG_ENC_PAR);
    chk("ARD_ERR_PORT_PAR", ard_scrub_regs_pkg::LOG_PORT_PAR);
    chk("ARD_ERR_CA_ALERT", ard_scrub_regs_pkg::LOG_CA_ALERT);
    chk("ARD_ERR_CRC_ALERT", ard_scrub_regs_pkg::LOG_CRC_ALERT);
    chk("ARD_ERR_CIM_VIOL", ard_scrub_regs_pkg::LOG_CIM_VIOL);
    chk("ARD_ERR_DEV_MARK", ard_scrub_regs_pkg::LOG_DEV_MARK);
    chk("ARD_ERR_RD_VALID", ard_scrub_regs_pkg::LOG_RD_VALID);
    chk("ARD_ERR_MARK_REFUSED", ard_scrub_regs_pkg::LOG_MARK_REFUSED);
    chk("ARD_DEV_MARK_CTRL_NOMARGIN_EN", one << ard_scrub_regs_pkg::DEV_MARK_CTRL_NOMARGIN_EN_BIT);
    chk("ARD_DEV_MARK_MARGIN_DEGRADED", one << ard_scrub_regs_pkg::DEV_MARK_MARGIN_DEGRADED_BIT);
    chk("ARD_DEV_MARK_MARGIN_REFUSED", one << ard_scrub_regs_pkg::DEV_MARK_MARGIN_REFUSED_BIT);
    chk("ARD_DEV_MARK_MARGIN_SW_REFUSED",
        one << ard_scrub_regs_pkg::DEV_MARK_MARGIN_SW_REFUSED_BIT);
    chk("ARD_ELOG_SRC_PORT", ard_scrub_regs_pkg::LOG_SRC_PORT);
    chk("ARD_ELOG_SRC_RMW", ard_scrub_regs_pkg::LOG_SRC_RMW);
    chk("ARD_ELOG_SRC_SCRUB", ard_scrub_regs_pkg::LOG_SRC_SCRUB);
    chk("ARD_ELOG_SRC_OTHER", ard_scrub_regs_pkg::LOG_SRC_OTHER);
    chk("ARD_CIM_CTRL_CHECK", one << ard_cim_regs_pkg::CIM_CTRL_CHECK_BIT);
    chk("ARD_CIM_CTRL_BLOCK", one << ard_cim_regs_pkg::CIM_CTRL_BLOCK_BIT);
    chk("ARD_CIM_CTRL_REC_OFF", one << ard_cim_regs_pkg::CIM_CTRL_REC_OFF_BIT);
    chk("ARD_CIM_CTRL_PRE_IDLE", one << ard_cim_regs_pkg::CIM_CTRL_PRE_IDLE_BIT);
    chk("ARD_CIM_STATUS_VIOLATION", one << ard_cim_regs_pkg::CIM_ST_VIOL_BIT);
    chk("ARD_CIM_STATUS_BLOCKED", one << ard_cim_regs_pkg::CIM_ST_BLOCKED_BIT);
    chk("ARD_CIM_STATUS_COPY_PARITY", one << ard_cim_regs_pkg::CIM_ST_TCOPY_PAR_BIT);
    chk("ARD_CIM_STATUS_CA_ALERT", one << ard_cim_regs_pkg::CIM_ST_CA_ALERT_BIT);
    chk("ARD_CIM_STATUS_CRC_ALERT", one << ard_cim_regs_pkg::CIM_ST_CRC_ALERT_BIT);
    chk("ARD_CIM_STATUS_REPLAY_GAP", one << ard_cim_regs_pkg::CIM_ST_GAP_BIT);
    chk("ARD_CIM_STATUS_ALERT_LIMIT", one << ard_cim_regs_pkg::CIM_ST_LIMIT_BIT);
    chk("ARD_CIM_STATUS_ALERT_TIMEOUT", one << ard_cim_regs_pkg::CIM_ST_TMO_BIT);
    chk("ARD_CIM_STATUS_VIOL_OVERFLOW", one << ard_cim_regs_pkg::CIM_ST_VIOL_OVF_BIT);
    chk("ARD_CIM_STATUS_INJ_DONE", one << ard_cim_regs_pkg::CIM_ST_INJ_DONE_BIT);
    chk("ARD_REF_STATUS_Q_ACK", one << ard_refresh_regs_pkg::REF_ST_Q_ACK_BIT);
    chk("ARD_REF_STATUS_LP_STATE_SHIFT", ard_refresh_regs_pkg::REF_ST_LP_STATE_LSB);
    chk("ARD_REF_STATUS_LP_REQ", one << ard_refresh_regs_pkg::REF_ST_LP_REQ_BIT);
    chk("ARD_REF_STATUS_LP_ACK", one << ard_refresh_regs_pkg::REF_ST_LP_ACK_BIT);
    chk("ARD_REF_STATUS_CLK_DIS", one << ard_refresh_regs_pkg::REF_ST_CLK_DIS_BIT);
    chk("ARD_REF_STATUS_PORT_GATE", one << ard_refresh_regs_pkg::REF_ST_PORT_GATE_BIT);
    chk("ARD_REF_STATUS_PORTS_QUIET", one << ard_refresh_regs_pkg::REF_ST_PORTS_QUIET_BIT);
    chk("ARD_REF_STATUS_PD_SHIFT", ard_refresh_regs_pkg::REF_ST_PD_LSB);
    chk("ARD_REF_STATUS_SR_SHIFT", ard_refresh_regs_pkg::REF_ST_SR_LSB);
    chk("ARD_REF_STATUS_CKE_LOW_SHIFT", ard_refresh_regs_pkg::REF_ST_CKE_LOW_LSB);
    chk("ARD_REF_STATUS_OCC_SHIFT", ard_refresh_regs_pkg::REF_ST_OCC_LSB);
    chk("ARD_REF_PWR_CTRL_SR_REQ", one << ard_refresh_regs_pkg::REF_PWR_SR_REQ_BIT);
    chk("ARD_REF_FAULT_LP_TMO", one << ard_refresh_regs_pkg::REF_FLT_LP_TMO_BIT);
    chk("ARD_REF_FAULT_Q_TMO", one << ard_refresh_regs_pkg::REF_FLT_Q_TMO_BIT);
    chk("ARD_REF_RANK_REQ", one << ard_refresh_regs_pkg::REF_RS_REQ_BIT);
    chk("ARD_REF_RANK_CMD_SHIFT", ard_refresh_regs_pkg::REF_RS_CMD_LSB);
    chk("ARD_REF_RANK_DEBT_SHIFT", ard_refresh_regs_pkg::REF_RS_DEBT_LSB);
    chk("ARD_REF_RANK_GAP_SHIFT", ard_refresh_regs_pkg::REF_RS_GAP_LSB);
    chk("ARD_REF_RANK_URGENT", one << ard_refresh_regs_pkg::REF_RS_URGENT_BIT);
    chk("ARD_SCRUB_CTRL_PATROL", one << ard_scrub_regs_pkg::SCRUB_CTRL_EN_BIT);
    chk("ARD_SCRUB_CTRL_ONCE", one << ard_scrub_regs_pkg::SCRUB_CTRL_ONCE_BIT);
    chk("ARD_SCRUB_CTRL_POISON_UE", one << ard_scrub_regs_pkg::SCRUB_CTRL_POISON_BIT);
    chk("ARD_SCRUB_CTRL_PASS_TIME", one << ard_scrub_regs_pkg::SCRUB_CTRL_PASS_TIME_BIT);
    chk("ARD_CTRL_UNIT_CH_SHIFT", ard_regs_map_pkg::CTRL_UNIT_CH_LSB);
    chk("ARD_HWCFG0_PROTO_SHIFT", ard_regs_map_pkg::HWCFG0_PROTO_LSB);
    chk("ARD_HWCFG0_CH_M1_SHIFT", ard_regs_map_pkg::HWCFG0_CH_LSB);
    chk("ARD_INIT_CTRL_START", one << ard_safety_regs_pkg::INIT_CTRL_START_BIT);
    chk("ARD_INIT_CTRL_MRS", one << ard_safety_regs_pkg::INIT_CTRL_MRS_BIT);
    chk("ARD_INIT_CTRL_MPR", one << ard_safety_regs_pkg::INIT_CTRL_MPR_BIT);
    chk("ARD_INIT_STATUS_DONE", one << ard_safety_regs_pkg::INIT_ST_DONE_BIT);
    chk("ARD_INIT_STATUS_BUSY", one << ard_safety_regs_pkg::INIT_ST_BUSY_BIT);
    chk("ARD_INIT_STATUS_SKIPPED", one << ard_safety_regs_pkg::INIT_ST_SKIPPED_BIT);
    chk("ARD_INIT_STATUS_PHY_DONE", one << ard_safety_regs_pkg::INIT_ST_PHY_BIT);
    chk("ARD_INIT_STATUS_STEP_SHIFT", ard_safety_regs_pkg::INIT_ST_STEP_LSB);
    chk("ARD_INIT_STATUS_MRS_BUSY", one << ard_safety_regs_pkg::INIT_ST_MRS_BUSY_BIT);
    chk("ARD_INIT_STATUS_MRS_ACK", one << ard_safety_regs_pkg::INIT_ST_MRS_ACK_BIT);
    chk("ARD_INIT_STATUS_PHYUPD", one << ard_safety_regs_pkg::INIT_ST_PHYUPD_BIT);
    chk("ARD_INIT_STATUS_CTRLUPD", one << ard_safety_regs_pkg::INIT_ST_CTRLUPD_BIT);
    chk("ARD_INIT_STATUS_RESET_N", one << ard_safety_regs_pkg::INIT_ST_RESET_N_BIT);
    chk("ARD_INIT_STATUS_MPR_BUSY", one << ard_safety_regs_pkg::INIT_ST_MPR_BUSY_BIT);
    chk("ARD_INIT_STATUS_MPR_DONE", one << ard_safety_regs_pkg::INIT_ST_MPR_DONE_BIT);
    chk("ARD_INIT_STATUS_MRS_REFUSED", one << ard_safety_regs_pkg::INIT_ST_MRS_REFUSED_BIT);
    chk("ARD_INIT_STATUS_CKE_SHIFT", ard_safety_regs_pkg::INIT_ST_CKE_LSB);
    chk("ARD_MRS_CMD_MR_SHIFT", ard_safety_regs_pkg::MRS_CMD_MR_LSB);
    chk("ARD_MRS_CMD_RANK_SHIFT", ard_safety_regs_pkg::MRS_CMD_RANK_LSB);
    chk("ARD_MRS_CMD_CH_SHIFT", ard_safety_regs_pkg::MRS_CMD_CH_LSB);
    chk("ARD_INIT_STATUS_MPR_REFUSED", one << ard_safety_regs_pkg::INIT_ST_MPR_REFUSED_BIT);
    chk("ARD_ELOG_INFO_CH_SHIFT", ard_scrub_regs_pkg::ELOG_INFO_CH_LSB);
    chk("ARD_UPD_CTRL_PREA_SHIFT", ard_safety_regs_pkg::UPD_CTRL_PREA_LSB);
    chk("ARD_UPD_CTRL_SRX", one << ard_safety_regs_pkg::UPD_CTRL_SRX_BIT);
    chk("ARD_MPR_DATA_DIFF", one << ard_safety_regs_pkg::MPR_DATA_DIFF_BIT);
    chk("ARD_MPR_DATA_TMO", one << ard_safety_regs_pkg::MPR_DATA_TMO_BIT);
    chk("ARD_MPR_DATA_VALID", one << ard_safety_regs_pkg::MPR_DATA_VALID_BIT);
    chk("ARD_INIT_STEPS", ard_safety_regs_pkg::INIT_STEPS);
    chk("ARD_INIT_OP_MR_SHIFT", ard_safety_regs_pkg::INIT_OP_MR_LSB);
    chk("ARD_INIT_OP_RANK_SHIFT", ard_safety_regs_pkg::INIT_OP_RANK_LSB);
    chk("ARD_INIT_OP_NCK", one << ard_safety_regs_pkg::INIT_OP_NCK_BIT);
    chk("ARD_INIT_OP_END", ard_safety_regs_pkg::INIT_OP_END);
    chk("ARD_INIT_OP_RESET_LOW", ard_safety_regs_pkg::INIT_OP_RESET_LOW);
    chk("ARD_INIT_OP_RESET_HIGH", ard_safety_regs_pkg::INIT_OP_RESET_HIGH);
    chk("ARD_INIT_OP_CKE_LOW", ard_safety_regs_pkg::INIT_OP_CKE_LOW);
    chk("ARD_INIT_OP_CKE_HIGH", ard_safety_regs_pkg::INIT_OP_CKE_HIGH);
    chk("ARD_INIT_OP_MRS", ard_safety_regs_pkg::INIT_OP_MRS);
    chk("ARD_INIT_OP_ZQCL", ard_safety_regs_pkg::INIT_OP_ZQCL);
    chk("ARD_INIT_OP_WAIT", ard_safety_regs_pkg::INIT_OP_WAIT);
    chk("ARD_INIT_OP_RCW", ard_safety_regs_pkg::INIT_OP_RCW);
    chk("ARD_INIT_OP_DFI_HS", ard_safety_regs_pkg::INIT_OP_DFI_HS);
    chk("ARD_WDOG_INFO_ID_SHIFT", ard_safety_regs_pkg::WDOG_INFO_ID_LSB);
    chk("ARD_WDOG_INFO_PORT_SHIFT", ard_safety_regs_pkg::WDOG_INFO_PORT_LSB);
    chk("ARD_WDOG_INFO_WRITE", one << ard_safety_regs_pkg::WDOG_INFO_WR_BIT);
    chk("ARD_WDOG_INFO_VALID", one << ard_safety_regs_pkg::WDOG_INFO_VALID_BIT);
  endfunction

  function void check_header();
    int n;
    int n_reg;
    string nm;
    n = ard_sw_pkg::ard_sw_const_count();
    if (n <= 0) begin
      fail("register header table is empty");
      return;
    end
    chk_addresses();
    chk_fields();
    n_reg = 0;
    for (int i = 0; i < n; i++) begin
      nm = ard_sw_pkg::ard_sw_const_name(i);
      if (!const_used.exists(i)) begin
        fail($sformatf("register header: %s has no counterpart in the RTL packages", nm));
      end
      if (nm.substr(0, 7) == "ARD_REG_") n_reg++;
    end
    $display("sw_driver: register header: %0d constants compared (%0d register offsets) of %0d",
             const_used.num(), n_reg, n);
  endfunction

  // -------------------------------------------------------------------------------------------
  // Reported values
  // -------------------------------------------------------------------------------------------
  function bit [31:0] got(string name, int unsigned idx = 0);
    string key;
    key = $sformatf("%s[%0d]", name, idx);
    if (!rep.exists(key)) begin
      fail($sformatf("the driver flow did not report %s", key));
      return 32'hdead_beef;
    end
    return rep[key];
  endfunction

  function void expect_eq(string name, int unsigned idx, bit [31:0] exp, string what = "");
    bit [31:0] v;
    v = got(name, idx);
    if (v != exp) begin
      fail($sformatf(
           "%s[%0d]%s: driver returned %08h, expected %08h",
           name,
           idx,
           (what == "") ? "" : {" (", what, ")"},
           v,
           exp
           ));
    end
  endfunction

  // -------------------------------------------------------------------------------------------
  // Sync points
  // -------------------------------------------------------------------------------------------
  task sync_init_done();
    bit [31:0] v;
    expect_eq("hwcfg_ports", 0, NP, "HWCFG0 ports");
    expect_eq("hwcfg_ranks", 0, NR, "HWCFG0 ranks");
    expect_eq("hwcfg_dev_w", 0, DEV_W, "HWCFG0 device width");
    v = got("init_status");
    if (!v[0] || v[2] || !v[12] || v[16+:NR] != {NR{1'b1}}) begin
      fail($sformatf(
           "INIT_STATUS %08h after ard_dram_init: expected done, not skipped, RESET_n and CKE high",
           v
           ));
    end
    // DFI_CTRL: the modes of the list, init_skip clear, every rank enabled
    expect_eq("dfi_ctrl", 0, (32'((1 << NR) - 1) << 8) | 32'(modes), "DFI_CTRL after the list");
    expect_eq("dfi_lat", 0, env.dcfg.tphy_wrlat, "the test PHY's tphy_wrlat");
    expect_eq("dfi_lat", 1, env.dcfg.trddata_en, "the test PHY's trddata_en");
    expect_eq("dfi_lat", 2, env.dcfg.tphy_rdlat, "the test PHY's tphy_rdlat");
    expect_eq("irq_status_init", 0, IRQ_INIT_DONE, "IRQ_STATUS after the list");
    expect_eq("irq_served_init", 0, 0, "INIT_DONE is not an error interrupt");
    if (env.ddr.n_mrs != 7 * NR)
      fail($sformatf("%0d MRS after ard_dram_init, expected %0d", env.ddr.n_mrs, 7 * NR));
    if (env.ddr.n_zq != NR)
      fail($sformatf("%0d ZQCL after ard_dram_init, expected %0d", env.ddr.n_zq, NR));
    // Checked traffic on every port through the driver's address map
    write_region(32);
    random_traffic(40, 1'b1, 50, 7);
    env.drain(drain_cycles);
    write_then_read(8);
    env.drain(drain_cycles);
    env.wait_dram_idle();
    if (env.sb.n_r_by_resp[0] == 0) fail("no OKAY read beat after ard_dram_init");
    n_mrs0 = env.ddr.n_mrs;
  endtask

  // Decodes every DFI command phase (the performance monitor's decoder) and logs the cycles
  // of the precharge events and the row hits as the register description defines them.
  task observe_cmds();
    ard_dfi_cmd_rec c;
    int unsigned bank;
    foreach (act_own[r, b]) act_own[r][b] = 1'b0;
    forever begin
      @(posedge env.perf.vif.clk);
      for (int p = 0; p < 4; p++) begin
        c = env.perf.decode(p);
        if (c == null) continue;
        bank = c.bg * 4 + c.ba;
        case (c.kind)
          ard_dfi_cmd_rec::DC_ACT: act_own[c.rank][bank] = 1'b1;
          ard_dfi_cmd_rec::DC_PRE: begin
            pre_cyc.push_back(env.ctrl.cycle);
            act_own[c.rank][bank] = 1'b0;
          end
          ard_dfi_cmd_rec::DC_PREA: begin
            pre_cyc.push_back(env.ctrl.cycle);
            for (int b = 0; b < 16; b++) act_own[c.rank][b] = 1'b0;
          end
          default: ;
        endcase
        if (c.is_rd() || c.is_wr()) begin
          if (!act_own[c.rank][bank]) hit_cyc.push_back(env.ctrl.cycle);
          act_own[c.rank][bank] = 1'b0;
          if (c.kind == ard_dfi_cmd_rec::DC_RDA || c.kind == ard_dfi_cmd_rec::DC_WRA) begin
            pre_cyc.push_back(env.ctrl.cycle);
          end
        end
      end
    end
  endtask

  // Events between the clear and the snapshot: an event is counted two cycles after it occurs
  // and both writes reach the counters some cycles after their APB access (the crossing), so an
  // event within EDGE_CYC cycles of either write may or may not be counted. Returns the count
  // of the events that must be counted and of those that may be.
  localparam longint EDGE_CYC = 40;
  function void window_count(const ref longint ev[$], input longint t_clear, input longint t_snap,
                             output int unsigned n_must, output int unsigned n_may);
    n_must = 0;
    n_may = 0;
    foreach (ev[i]) begin
      if (ev[i] + 2 >= t_clear + EDGE_CYC && ev[i] + 2 < t_snap) n_must++;
      if (ev[i] + 2 >= t_clear && ev[i] + 2 < t_snap + EDGE_CYC) n_may++;
    end
  endfunction

  function void expect_window(string name, const ref longint ev[$], input longint t_clear,
                              input longint t_snap, input string what);
    int unsigned n_must;
    int unsigned n_may;
    bit [31:0] v;
    window_count(ev, t_clear, t_snap, n_must, n_may);
    v = got(name);
    $display("sw_driver: %s %0d, the testbench counted %0d (%0d with the events at the edges)",
             name, v, n_must, n_may);
    if (v < n_must || v > n_may) begin
      fail(
          $sformatf(
          "%s: driver returned %0d, the testbench counted %0d..%0d %s", name, v, n_must, n_may, what
          ));
    end
  endfunction

  // Reads that may be forwarded: on every port, n full-line writes each followed, 0..7 x 8
  // cycles later, by a read of the same line (lines 64.. of the port's region).
  task write_then_read(int unsigned n);
    int unsigned beats;
    bit [39:0] a;
    beats = LINE_BYTES / STRB_W;
    for (int unsigned i = 0; i < n; i++) begin
      for (int p = 0; p < NP; p++) begin
        a = region_base(p) + 40'(64 + i) * LINE_BYTES;
        env.drv[p].submit(make_txn(1'b1, 16'(8 + i % 4), a, beats - 1));
      end
      wait_cycles(8 * (i % 8));
      for (int p = 0; p < NP; p++) begin
        a = region_base(p) + 40'(64 + i) * LINE_BYTES;
        env.drv[p].submit(make_txn(1'b0, 16'(12 + i % 4), a, beats - 1));
      end
    end
  endtask

  task sync_perf();
    longint t_clear;
    longint t_snap;
    bit [31:0] cyc;
    bit [31:0] rd_beats;
    bit [31:0] wr_beats;
    int unsigned beats_line;
    int unsigned rd_lines;
    t_clear = host.last_write(A_CTRL, CTRL_CLEAR);
    t_snap = host.last_write(A_CTRL, CTRL_SNAP);
    expect_eq("perf_rd", 0, env.ddr.n_rd, "read bursts at the device model");
    expect_eq("perf_wr", 0, env.ddr.n_wr, "write bursts at the device model");
    expect_eq("perf_act", 0, env.ddr.n_act, "activates at the device model");
    expect_eq("perf_rd_beats", 0, BURST_BEATS * env.ddr.n_rd, "8 beats per read burst");
    expect_eq("perf_wr_beats", 0, BURST_BEATS * env.ddr.n_wr, "8 beats per write burst");
    cyc = got("perf_cycles");
    // Clear and snapshot cross from APB alike: equal delays within a few cycles of jitter.
    if (t_clear < 0 || t_snap < 0) begin
      fail("the driver wrote no PERF_CLEAR or no PERF_SNAP");
    end else if (longint'(cyc) + 16 < t_snap - t_clear ||
                 longint'(cyc) > t_snap - t_clear + 16) begin
      fail($sformatf(
           "PERF_CYCLES %0d, the testbench counted %0d cycles from clear to snapshot",
           cyc,
           t_snap - t_clear
           ));
    end
    rd_beats = got("perf_rd_beats");
    wr_beats = got("perf_wr_beats");
    if (cyc != 0) begin
      expect_eq("perf_util", 0, 32'((64'(rd_beats) + 64'(wr_beats)) * 1000 / (64'(cyc) * 8)),
                "ard_perf_util_permille");
    end
    if (got("perf_row_hit") > got("perf_rd") + got("perf_wr"))
      fail("PERF_ROW_HIT above the column commands");
    if (t_clear >= 0 && t_snap >= 0) begin
      expect_window("perf_pre", pre_cyc, t_clear, t_snap, "PRE, PREA, RDA and WRA commands");
      expect_window("perf_row_hit", hit_cyc, t_clear, t_snap,
                    "column commands without an ACT of their own");
      if (pre_cyc.size() == 0) fail("no precharge observed on the DFI before the snapshot");
      if (hit_cyc.size() == 0) fail("no row hit observed on the DFI before the snapshot");
    end
    // Forwarded reads: every read line of the traffic (full lines only) was answered either
    // from a DRAM read or from the write buffer.
    beats_line = LINE_BYTES / STRB_W;
    if (env.sb.n_r_beats % beats_line != 0) fail("R beats that are not whole lines");
    rd_lines = env.sb.n_r_beats / beats_line;
    if (rd_lines < env.ddr.n_rd) begin
      fail($sformatf("%0d DRAM reads for %0d read lines", env.ddr.n_rd, rd_lines));
    end
    expect_eq("perf_fwd", 0, rd_lines - env.ddr.n_rd, "read lines less DRAM reads");
    $display(
        "sw_driver: PERF cycles %0d RD %0d WR %0d ACT %0d PRE %0d row hits %0d fwd %0d, %0d/1000",
        cyc, got("perf_rd"), got("perf_wr"), got("perf_act"), got("perf_pre"), got("perf_row_hit"),
        got("perf_fwd"), got("perf_util"));
  endtask

  task sync_mrs();
    wait_cycles(20);
    if (env.ddr.n_mrs != n_mrs0 + NR) begin
      fail($sformatf("%0d MRS after ard_mrs_write, expected %0d", env.ddr.n_mrs - n_mrs0, NR));
    end
    for (int r = 0; r < NR; r++) begin
      if (32'(env.ddr.rk[r].mr[6]) != got("mrs_op", r)) begin
        fail($sformatf(
             "rank %0d received MR6 %05h, the driver wrote %05h",
             r,
             env.ddr.rk[r].mr[6],
             got(
                 "mrs_op", r
             )
             ));
      end
    end
    n_mpr0 = env.ddr.n_mpr_rd;
  endtask

  task sync_mpr();
    bit [7:0] v;
    logic [8*NUM_PINS-1:0] d;
    for (int loc = 0; loc < 4; loc++) begin
      // The device model's page-0 pattern: bit 7 is UI0 of DQ0.
      d = env.ddr.mpr_burst(2'(loc));
      for (int ui = 0; ui < 8; ui++) v[7-ui] = d[ui*NUM_PINS];
      for (int r = 0; r < NR; r++) begin
        expect_eq("mpr_data", 4 * r + loc, 32'h8000_0000 | 32'(v), $sformatf(
                  "rank %0d MPR%0d", r, loc));
      end
    end
    if (env.ddr.n_mpr_rd != n_mpr0 + 4 * NR) begin
      fail($sformatf(
           "%0d MPR reads at the device model, expected %0d", env.ddr.n_mpr_rd - n_mpr0, 4 * NR));
    end
    for (int r = 0; r < NR; r++)
      if (env.ddr.mpr_mode[r]) fail($sformatf("rank %0d in MPR mode", r));
  endtask

  // A single-pin read fault (one symbol: a CE in the pin's device) on one read of a written
  // line of port 0, announced to the scoreboard; the error-log record is predicted from the
  // burst the decoder receives.
  task sync_inject(output bit [31:0] la_out);
    bit [39:0] axi;
    bit [7:0] pat;
    int la;
    logic [8*NUM_PINS-1:0] raw;
    expect_eq("elog_n_before", 0, 0, "error-log records before the injection");
    expect_eq("fault_src_before", 0, 0, "fault sources before the injection");
    axi = region_base(0) + 40'(5 * LINE_BYTES);
    if (ard_model_pkg::ard_model_map(longint'(axi), la) == 0)
      fail("line of the injection unmapped");
    if (!env.ddr.peek(la, raw)) fail($sformatf("line %08h is not in the device", la));
    inj_la  = 32'(la);
    inj_pin = $urandom_range(NUM_PINS - 1);
    pat     = 8'($urandom_range(1, 255));
    for (int b = 0; b < 8; b++) raw[b*NUM_PINS+inj_pin] ^= pat[b];
    inj_exp = elog.predict_dec(raw, inj_la, ard_elog_sb::SRC_PORT, 0, 0, 1'b1, 1'b0);
    if (inj_exp.cls != ard_elog_sb::LOG_CE || inj_exp.dev != int'(inj_pin / DEV_W)) begin
      fail($sformatf(
           "pin %0d fault predicted as class %0d device %0d", inj_pin, inj_exp.cls, inj_exp.dev));
    end
    n_faults0 = env.ddr.n_data_faults;
    n_pred_ce0 = env.sb.n_pred[ard_model_pkg::MODEL_ERR_CE];
    env.ddr.inject_data_fault(1'b0, inj_pin, pat, 1'b1, 1'b0);
    env.sb.add_rd_fault(1'b0, inj_pin, pat, 1'b0);
    env.drv[0].submit(make_txn(1'b0, 16'h3c, axi, LINE_BYTES / STRB_W - 1));
    env.drain(drain_cycles);
    env.ddr.clear_faults();
    env.sb.clear_rd_faults();
    if (env.ddr.n_data_faults != n_faults0 + 1) begin
      fail($sformatf("%0d read faults applied, expected 1", env.ddr.n_data_faults - n_faults0));
    end
    if (env.sb.n_pred[ard_model_pkg::MODEL_ERR_CE] != n_pred_ce0 + 1) begin
      fail("the scoreboard did not predict the faulted read as one corrected line");
    end
    wait_cycles(20);
    if (env.ctrl.fault_ce !== 1'b1) fail("o_fault_ce low after a corrected read");
    if (env.ctrl.irq !== 1'b1) fail("o_irq low after a corrected read (ECC_CE enabled)");
    $display("sw_driver: pin %0d pattern %02h on the read of line %08h (device %0d)", inj_pin, pat,
             inj_la, inj_pin / DEV_W);
    la_out = inj_la;
  endtask

  function void check_rec(string name);
    bit [31:0] info;
    expect_eq(name, 0, inj_exp.addr, "expected line address");
    expect_eq(name, 1, inj_exp.syn[31:0], "syndromes S1..S4");
    expect_eq(name, 2, inj_exp.syn[63:32], "syndromes S5..S8");
    info = got(name, 3);
    if (info[3:0] != 4'(inj_exp.cls))
      fail($sformatf("%s class %0d, expected %0d", name, info[3:0], inj_exp.cls));
    if (info[5:4] != 2'(inj_exp.src))
      fail($sformatf("%s source %0d, expected %0d", name, info[5:4], inj_exp.src));
    if (info[7:6] != 2'(inj_exp.port))
      fail($sformatf("%s port %0d, expected %0d", name, info[7:6], inj_exp.port));
    if (info[12:8] != 5'(inj_exp.dev) || !info[13]) begin
      fail($sformatf(
           "%s device %0d (valid %0b), expected %0d", name, info[12:8], info[13], inj_exp.dev));
    end
    if (info[14] != inj_exp.last) fail($sformatf("%s last %0b", name, info[14]));
    if (info[15] != inj_exp.mark_used) fail($sformatf("%s mark used %0b", name, info[15]));
    if (info[22:16] != 7'(inj_exp.low_pos)) begin
      fail($sformatf(
           "%s lowest position %0d, expected %0d (pin %0d)",
           name,
           info[22:16],
           inj_exp.low_pos,
           inj_pin
           ));
    end
    if (info[27:24] != 4'(inj_exp.retry)) fail($sformatf("%s retry %0d", name, info[27:24]));
    if (!info[31]) fail($sformatf("%s not valid", name));
  endfunction

  function void sync_elog();
    expect_eq("elog_n", 0, 2, "valid records after one CE (first and latest)");
    check_rec("elog_first");
    check_rec("elog_last");
    expect_eq("elog_overflow", 0, 0, "ELOG_OVERFLOW");
    expect_eq("elog_n_cleared", 0, 0, "records after ELOG_CTRL clear");
  endfunction

  task sync_service();
    bit [31:0] served;
    expect_eq("fault_src", 0, FSRC_ECC_CE, "FAULT_SRC_STATUS after one CE");
    expect_eq("fault_summary", 0, FAULT_CE, "FAULT_STATUS after one CE");
    expect_eq("fault_wdog", 0, 0, "WDOG_PORT_INFO");
    expect_eq("fault_src_again", 0, 0, "FAULT_SRC_STATUS after the service");
    served = IRQ_ECC_CE | IRQ_FAULT | IRQ_ELOG;
    expect_eq("irq_served", 0, served, "IRQ_STATUS & IRQ_ENABLE after one CE");
    for (int i = 0; i < 32; i++) expect_eq("irq_count", i, 32'(served[i]), "ard_irq_service count");
    expect_eq("irq_served_again", 0, 0, "interrupts after the service");
    wait_cycles(20);
    if (env.ctrl.fault_ce !== 1'b0) fail("o_fault_ce high after ard_fault_service");
    if (env.ctrl.irq !== 1'b0) fail("o_irq high after ard_irq_service");
  endtask

  // One mark without the no-margin permission is taken at x4 (4 check symbols left) and
  // refused at x8 (none left: ARD_ERR_REFUSED, marks unchanged); with the permission it is
  // taken in both, and the driver restores DEV_MARK_CTRL.
  function void sync_mark(int unsigned d);
    expect_eq("mark_plain_rc", 0, (DEV_W == 4) ? 32'd0 : 32'hffff_fffc,
              "ard_dev_mark without the no-margin permission");
    expect_eq("mark_plain", 0, (DEV_W == 4) ? (32'd1 << d) : 32'd0,
              "DEV_MARK after marking without the no-margin permission");
    expect_eq("mark_set", 0, 32'd1 << d, "DEV_MARK after marking");
    expect_eq("mark_ctrl", 0, 0, "DEV_MARK_CTRL restored by the driver");
    expect_eq("mark_clear", 0, 0, "DEV_MARK after unmarking");
  endfunction

  task do_sync(int unsigned phase, int unsigned arg, output int unsigned answer);
    bit [31:0] la;
    answer = 0;
    n_sync++;
    if (phase != n_sync) fail($sformatf("sync point %0d reached where %0d is due", phase, n_sync));
    case (phase)
      SYNC_INIT_DONE: sync_init_done();
      SYNC_PERF: sync_perf();
      SYNC_MRS: sync_mrs();
      SYNC_MPR: sync_mpr();
      SYNC_INJECT: begin
        sync_inject(la);
        answer = la;
      end
      SYNC_ELOG: sync_elog();
      SYNC_SERVICE: sync_service();
      SYNC_MARK: sync_mark(arg);
      default: fail($sformatf("unknown sync point %0d", phase));
    endcase
  endtask

  virtual task body();
    int kind;
    int unsigned addr;
    int unsigned data;
    int unsigned answer;
    int status;
    string text;
    bit done;
    check_header();
    // Every line of every port's region holds a valid codeword (random reads of lines never
    // written would be uncorrectable).
    for (int p = 0; p < NP; p++) begin
      env.preload_range(region_base(p), int'(region_size / 40'(LINE_BYTES)));
    end
    elog = new(env.apb);
    // Class prediction of faulted reads by the scoreboard (from the device model's storage).
    env.sb.ddr = env.ddr;
    env.sb.cov = env.cov;
    env.sb.set_marks(2'b00, 0, 0);
    host = new(env.apb, env.ctrl);
    fork
      observe_cmds();
    join_none
    n_sync = 0;
    if (ard_sw_pkg::ard_sw_start(int'(modes)) != 0) begin
      fail("the driver thread did not start");
      return;
    end
    done = 1'b0;
    while (!done) begin
      host.next(kind, addr, data, text);
      case (kind)
        ard_sw_pkg::REQ_SYNC: begin
          do_sync(addr, data, answer);
          host.answer(answer);
        end
        ard_sw_pkg::REQ_REPORT: begin
          rep[$sformatf("%s[%0d]", text, addr)] = data;
          host.answer(0);
        end
        ard_sw_pkg::REQ_DONE: done = 1'b1;
        default: begin
          fail($sformatf("driver mailbox: request kind %0d", kind));
          done = 1'b1;
        end
      endcase
    end
    status = ard_sw_pkg::ard_sw_join();
    if (status != 0) fail($sformatf("driver flow status %0d (return codes that differed)", status));
    if (n_sync != NUM_SYNC)
      fail($sformatf("driver flow reached %0d of %0d sync points", n_sync, NUM_SYNC));
    if (host.errors != 0)
      fail($sformatf("%0d errors of the driver's register accesses", host.errors));
    $display("sw_driver: driver flow done: %0d register reads, %0d writes, %0d values reported",
             host.n_read, host.n_write, rep.num());
  endtask

endclass
