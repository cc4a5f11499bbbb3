// ard_reg_model: the register map as the testbench knows it, typed from doc/registers.rst:
// every register with its address, reset value, writable bits and access type, and the
// configuration fields the tests program by name. Nothing comes from the design's register-map
// package, so the regs test checks the register file against the document. Access rules of the
// document: PSLVERR on unmapped addresses (also PADDR[1:0] != 0), on writes to RO registers and
// on every write with PPROT[0] = 0; registers of units not yet built keep their reset value.
class ard_reg_model;

  typedef enum int {
    ACC_RW,
    ACC_RO,
    ACC_W1C,
    ACC_WO
  } acc_e;

  typedef struct {
    string     name;
    bit [11:0] addr;
    bit [31:0] reset;
    bit [31:0] wmask;   // bits that hold what is written (RW)
    bit [31:0] rmask;   // bits whose read value is defined (compared)
    acc_e      acc;
  } reg_t;

  typedef struct {
    string       name;
    string       reg_name;
    int unsigned lsb;
    int unsigned width;
  } field_t;

  // Legal maxima of the timing registers in register order (doc/registers.rst, "DRAM timing";
  // the timing engine's page, "Legal ranges"): a larger value is stored as the maximum. PL and
  // tREFI keep the whole field.
  int unsigned tim_max[32];
  localparam int unsigned RFC_MAX = 2047;  // tRFC2 and tRFC4 of REF_RFC
  ard_apb_driver apb;
  // server-ddr5: the DDR5 timing set of the device model and its dfi_rddata_en to valid
  // latency (set by the environment), from which program_all takes the DFI latencies.
  ard_ddr5_tim_pkg::d5_tim_cfg_t d5_tim = ard_ddr5_tim_pkg::D5_TIM_3200;
  int unsigned   d5_tphy_rdlat = 8;
  reg_t          regs[$];
  field_t        fields[$];
  bit [31:0]     shadow[string];
  int unsigned   errors;

  function new(ard_apb_driver apb_drv);
    apb = apb_drv;
    errors = 0;
    build_table();
  endfunction

  function void fail(string msg);
    errors++;
    apb.errors++;
    $display("ERROR: REGS: %s", msg);
  endfunction

  function void add_reg(string name, bit [11:0] addr, bit [31:0] reset, bit [31:0] wmask,
                        bit [31:0] rmask, acc_e acc);
    reg_t r;
    r.name   = name;
    r.addr   = addr;
    r.reset  = reset;
    r.wmask  = wmask;
    r.rmask  = rmask;
    r.acc    = acc;
    regs.push_back(r);
  endfunction

  function void add_field(string name, string reg_name, int unsigned lsb, int unsigned width);
    field_t f;
    f.name     = name;
    f.reg_name = reg_name;
    f.lsb      = lsb;
    f.width    = width;
    fields.push_back(f);
  endfunction

  // The register map. Reset values are the test plan's DDR4-3200 timing set and DFI latencies
  // and the default address map (BG bits right above the line offset, then column, BA, row and
  // rank bits), typed here for the configuration under test.
  function void build_table();
    localparam int unsigned NR = ard_tb_cfg_pkg::TB_NUM_RANKS;
    localparam bit X4 = (ard_tb_cfg_pkg::TB_DEV_W == 4);
    int unsigned tim_reset[32];
    string       tim_name[32];
    int unsigned sel[31];
    int unsigned pos;
    int unsigned row_bits;
    bit [31:0]   v;
    bit [31:0]   init_op_reset[16];
    bit [31:0]   init_arg_reset[16];
    // Default initialization list: DDR4 power-up with the test plan's mode registers.
    init_op_reset = '{32'h1, 32'h7, 32'h2, 32'h7, 32'h4, 32'h1007, 32'h35, 32'h65, 32'h55,
                      32'h45, 32'h25, 32'h15, 32'h05, 32'h06, 32'h1007, 32'h9};
    init_arg_reset = '{32'h0, 32'h1_3880, 32'h0, 32'h3_0d40, 32'h0, 32'h240, 32'h0, 32'h1000,
                       32'h0, 32'h0, 32'h28, 32'h1, 32'hd50, 32'h0, 32'h400, 32'h1};
    tim_name = '{"cl", "cwl", "al", "pl", "rcd", "rp", "ras", "rc", "rtp", "wr", "ccd_s",
                 "ccd_l", "rrd_s", "rrd_l", "wtr_s", "wtr_l", "faw", "rfc", "refi", "xp", "xs",
                 "mrd", "mod", "zqcs", "zqcl", "cke", "cksre", "cksrx", "rtr_rd", "rtr_wr",
                 "rtw_extra", "wr_crc_dm"};
    tim_reset = '{22, 16, 0, 6, 22, 22, 52, 74, 12, 24, 4, 8, 4, 8, 4, 12, X4 ? 16 : 34, 560,
                  12480, 10, 576, 10, 24, 128, 512, 8, 16, 16, 2, 2, 0, 6};
    tim_max = '{63, 63, 63, 16'hffff, 63, 63, 255, 255, 63, 63, 63, 63, 63, 63, 63, 63, 127, 2047,
                16'hffff, 63, 2047, 63, 255, 255, 2047, 63, 63, 63, 63, 63, 63, 63};
    // Identification and control.
    add_reg("ID", 12'h000, 32'h4152_4443, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("VERSION", 12'h004, 32'h0001_0000, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("HWCFG0", 12'h008, X4 ? 32'h2040_0444 : 32'h1020_0812, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("HWCFG1", 12'h00c, X4 ? 32'h4040_4040 : 32'h0810_0808, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("CTRL", 12'h010, 32'h0, 32'h1, 32'hffff_ffff, ACC_RW);
    add_reg("IRQ_STATUS", 12'h020, 32'h0, 32'h0, 32'hfff0_0000, ACC_W1C);
    add_reg("IRQ_ENABLE", 12'h024, 32'h0, 32'hffff_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("IRQ_TEST", 12'h028, 32'h0, 32'h0, 32'hffff_ffff, ACC_WO);
    for (int i = 0; i < 9; i++) begin
      add_reg($sformatf("PERF%0d", i), 12'h040 + 12'(4 * i), 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    end
    // Address map.
    for (int i = 0; i < 31; i++) sel[i] = 63;
    row_bits = X4 ? 17 : 16;
    pos = $clog2(ard_tb_cfg_pkg::TB_LINE_BYTES);
    for (int i = 0; i < 2; i++) sel[27+i] = pos++;
    for (int i = 0; i < 7; i++) sel[i] = pos++;
    for (int i = 0; i < 2; i++) sel[25+i] = pos++;
    for (int i = 0; i < int'(row_bits); i++) sel[7+i] = pos++;
    for (int i = 0; i < $clog2(NR); i++) sel[29+i] = pos++;
    for (int k = 0; k < 7; k++) begin
      v = '0;
      for (int j = 0; j < 5 && 5 * k + j < 31; j++) v[6*j+:6] = 6'(sel[5*k+j]);
      add_reg($sformatf("AMAP_SEL%0d", k), 12'h100 + 12'(4 * k), v,
              (k == 6) ? 32'h3f : 32'h3fff_ffff, 32'hffff_ffff, ACC_RW);
    end
    add_reg("AMAP_BG_XOR0", 12'h120, 32'h2_aaaa, 32'h3_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("AMAP_BG_XOR1", 12'h124, 32'h1_5555, 32'h3_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("AMAP_RANK_XOR0", 12'h128, 32'h0, 32'h3_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("AMAP_RANK_XOR1", 12'h12c, 32'h0, 32'h3_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("AMAP_WIN_BASE", 12'h130, 32'h0, 32'hf_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("AMAP_WIN_LIMIT", 12'h134, (32'd1 << (pos - 20)) - 1, 32'hf_ffff, 32'hffff_ffff,
            ACC_RW);
    add_reg("AMAP_BA_XOR0", 12'h138, 32'h1_5555, 32'h3_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("AMAP_BA_XOR1", 12'h13c, 32'h2_aaaa, 32'h3_ffff, 32'hffff_ffff, ACC_RW);
    // DRAM timing, one value in nCK per register.
    for (int i = 0; i < 32; i++) begin
      add_reg($sformatf("TIM_%s", tim_name[i]), 12'h200 + 12'(4 * i), 32'(tim_reset[i]), 32'hffff,
              32'hffff_ffff, ACC_RW);
      add_field(tim_name[i], $sformatf("TIM_%s", tim_name[i]), 0, 16);
    end
    add_reg("TIM_PREAMBLE", 12'h280, 32'h0, 32'h3, 32'hffff_ffff, ACC_RW);
    add_field("rd_pre2", "TIM_PREAMBLE", 0, 1);
    add_field("wr_pre2", "TIM_PREAMBLE", 1, 1);
    // DFI.
    add_reg("DFI_TPHY_WRLAT", 12'h300, 32'd14, 32'hffff, 32'hffff_ffff, ACC_RW);
    add_reg("DFI_TRDDATA_EN", 12'h304, 32'd20, 32'hffff, 32'hffff_ffff, ACC_RW);
    add_reg("DFI_TPHY_RDLAT", 12'h308, 32'd8, 32'hffff, 32'hffff_ffff, ACC_RW);
    add_reg("DFI_ODT", 12'h30c, 32'h0000_8421, 32'hffff_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("DFI_CTRL", 12'h310, 32'((1 << NR) - 1) << 8, 32'hf0f, 32'hffff_ffff, ACC_RW);
    add_field("tphy_wrlat", "DFI_TPHY_WRLAT", 0, 16);
    add_field("trddata_en", "DFI_TRDDATA_EN", 0, 16);
    add_field("tphy_rdlat", "DFI_TPHY_RDLAT", 0, 16);
    add_field("ca_parity_en", "DFI_CTRL", 0, 1);
    add_field("wr_crc_en", "DFI_CTRL", 1, 1);
    add_field("gear_down_en", "DFI_CTRL", 2, 1);
    add_field("init_skip", "DFI_CTRL", 3, 1);
    add_field("rank_en", "DFI_CTRL", 8, 4);
    // Scheduler.
    v = {
      1'b0,
      7'(ard_tb_cfg_pkg::TB_CFG.WRQ_DEPTH / 2),
      1'b0,
      7'(ard_tb_cfg_pkg::TB_CFG.RDQ_DEPTH),
      1'b0,
      7'(ard_tb_cfg_pkg::TB_CFG.WRQ_DEPTH / 8),
      1'b0,
      7'(ard_tb_cfg_pkg::TB_CFG.WRQ_DEPTH * 3 / 4)
    };
    add_reg("SCHED_WM", 12'h340, v, 32'h7f7f_7f7f, 32'hffff_ffff, ACC_RW);
    v = {
      4'd0, 4'd1, (ard_tb_cfg_pkg::TB_CFG.RDQ_DEPTH >= 16) ? 4'd2 : 4'd1, 4'd2, 2'd0, 2'd2, 12'd128
    };
    add_reg("SCHED_CTRL", 12'h344, v, 32'h0fff_3fff, 32'hffff_ffff, ACC_RW);
    add_reg("SCHED_RETIRE", 12'h348, 32'h0060_0010, 32'h0fff_0fff, 32'hffff_ffff, ACC_RW);
    add_field("wr_hi_wm", "SCHED_WM", 0, 7);
    add_field("wr_lo_wm", "SCHED_WM", 8, 7);
    add_field("rd_min_batch", "SCHED_WM", 16, 7);
    add_field("wr_min_batch", "SCHED_WM", 24, 7);
    add_field("starve_cap", "SCHED_CTRL", 0, 12);
    add_field("page_policy", "SCHED_CTRL", 12, 2);
    add_field("page_hist_thr", "SCHED_CTRL", 16, 4);
    // QoS.
    add_reg("QOS_CTRL", 12'h380, 32'h0010_0000, 32'h01ff_ffff, 32'hffff_ffff, ACC_RW);
    for (int p = 0; p < 4; p++) begin
      add_reg($sformatf("QOS_CREDIT%0d", p), 12'h390 + 12'(4 * p), 32'h0100_0010, 32'h0fff_00ff,
              32'hffff_ffff, ACC_RW);
    end
    add_field("credit_en", "QOS_CTRL", 24, 1);
    // ECC, refresh, injection.
    add_reg("ECC_CTRL", 12'h3c0, 32'h0000_1023, 32'hfff7, 32'hffff_ffff, ACC_RW);
    add_field("ecc_en", "ECC_CTRL", 0, 1);
    add_field("addr_fold_en", "ECC_CTRL", 1, 1);
    add_field("demand_scrub_en", "ECC_CTRL", 2, 1);
    add_field("retry_max", "ECC_CTRL", 4, 4);
    add_reg("REF_CTRL", 12'h400, 32'h0003_0881, 32'h0137_7ff1, 32'hffff_ffff, ACC_RW);
    add_field("ref_en", "REF_CTRL", 0, 1);
    add_field("ref_postpone_max", "REF_CTRL", 4, 4);
    add_field("ref_pullin_max", "REF_CTRL", 8, 4);
    add_field("fgr_mode", "REF_CTRL", 12, 2);
    add_field("temp_2x", "REF_CTRL", 14, 1);
    add_field("zq_en", "REF_CTRL", 16, 1);
    add_field("zq_srx_long", "REF_CTRL", 17, 1);
    add_field("sr_clk_dis", "REF_CTRL", 18, 1);
    add_field("lp_pd_en", "REF_CTRL", 20, 1);
    add_field("lp_sr_en", "REF_CTRL", 21, 1);
    add_field("quiesce_sr", "REF_CTRL", 24, 1);
    add_reg("REF_ZQ_INTERVAL", 12'h404, 32'd51_200_000, 32'hffff_ffff, 32'hffff_ffff, ACC_RW);
    add_field("zq_interval", "REF_ZQ_INTERVAL", 0, 32);
    add_reg("REF_PD_IDLE", 12'h408, 32'h0, 32'hffff, 32'hffff_ffff, ACC_RW);
    add_field("pd_idle", "REF_PD_IDLE", 0, 16);
    add_reg("REF_SR_IDLE", 12'h40c, 32'h0, 32'hff_ffff, 32'hffff_ffff, ACC_RW);
    add_field("sr_idle", "REF_SR_IDLE", 0, 24);
    add_reg("REF_RFC", 12'h410, 32'h0100_01a0, 32'hffff_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("REF_LP", 12'h414, 32'h0100_0082, 32'hffff_00ff, 32'hffff_ffff, ACC_RW);
    add_field("lp_tmo", "REF_LP", 16, 16);
    add_reg("REF_QUIESCE_TMO", 12'h418, 32'd400_000, 32'hffff_ffff, 32'hffff_ffff, ACC_RW);
    add_field("quiesce_tmo", "REF_QUIESCE_TMO", 0, 32);
    add_reg("REF_IDLE", 12'h41c, 32'h100, 32'hffff, 32'hffff_ffff, ACC_RW);
    add_field("ref_idle", "REF_IDLE", 0, 16);
    add_reg("REF_XSDLL", 12'h420, 32'd1024, 32'hffff, 32'hffff_ffff, ACC_RW);
    add_field("xsdll", "REF_XSDLL", 0, 16);
    // Refresh and power manager status and commands; counters and per-rank state change on
    // their own (not compared), ranks beyond the configuration read 0.
    add_reg("REF_STATUS", 12'h600, 32'h0, 32'h0, 32'h0000_1fff, ACC_RO);
    add_reg("REF_CMD", 12'h604, 32'h0, 32'h0, 32'hffff_ffff, ACC_WO);
    add_reg("REF_PWR_CTRL", 12'h608, 32'h0, 32'h1, 32'hffff_ffff, ACC_RW);
    add_field("sr_req", "REF_PWR_CTRL", 0, 1);
    add_reg("REF_FAULT", 12'h60c, 32'h0, 32'h0, 32'hffff_ffff, ACC_W1C);
    add_reg("REF_TICK", 12'h610, 32'h0, 32'h0, 32'h0, ACC_RO);
    add_reg("REF_ZQ_TIMER", 12'h614, 32'h0, 32'h0, 32'h0, ACC_RO);
    add_reg("REF_LP_TIMER", 12'h618, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("REF_Q_TIMER", 12'h61c, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    for (int r = 0; r < 4; r++) begin
      add_reg($sformatf("REF_RANK%0d_STATE", r), 12'h620 + 12'(16 * r), 32'h0, 32'h0,
              (r < NR) ? 32'h0 : 32'hffff_ffff, ACC_RO);
      add_reg($sformatf("REF_RANK%0d_IDLE", r), 12'h624 + 12'(16 * r), 32'h0, 32'h0,
              (r < NR) ? 32'h0 : 32'hffff_ffff, ACC_RO);
      add_reg($sformatf("REF_RANK%0d_REF_CNT", r), 12'h628 + 12'(16 * r), 32'h0, 32'h0,
              (r < NR) ? 32'h0 : 32'hffff_ffff, ACC_RO);
      add_reg($sformatf("REF_RANK%0d_BUSY", r), 12'h62c + 12'(16 * r), 32'h0, 32'h0,
              (r < NR) ? 32'h0 : 32'hffff_ffff, ACC_RO);
    end
    add_reg("INJ_CTRL", 12'h440, 32'h0, 32'hff1f_7ff7, 32'hffff_ffff, ACC_RW);
    add_reg("INJ_ADDR", 12'h444, 32'h0, 32'h7fff_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("INJ_SKIP", 12'h448, 32'h0, 32'h0000_ffff, 32'hffff_ffff, ACC_RW);
    // Fault collector (ard_safety).
    add_reg("FAULT_STATUS", 12'h800, 32'h0, 32'h0, 32'hffff_ffff, ACC_W1C);
    add_reg("FAULT_ENABLE", 12'h804, 32'h7, 32'h7, 32'hffff_ffff, ACC_RW);
    add_reg("FAULT_SRC_STATUS", 12'h808, 32'h0, 32'h0, 32'hffff_ffff, ACC_W1C);
    add_reg("FAULT_SRC_ENABLE", 12'h80c, 32'h1fff_ffff, 32'h1fff_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("FAULT_SEV0", 12'h810, 32'h9411_5454, 32'hffff_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("FAULT_SEV1", 12'h814, 32'h011a_aaaa, 32'h03ff_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("FAULT_TEST", 12'h818, 32'h0, 32'h0, 32'hffff_ffff, ACC_WO);
    add_reg("FAULT_CTRL", 12'h81c, 32'h0, 32'h1, 32'hffff_ffff, ACC_RW);
    // Error log, device CE counters and marks.
    for (int i = 0; i < 9; i++) begin
      add_reg($sformatf("ELOG%0d", i), 12'h820 + 12'(4 * i), 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    end
    add_reg("ELOG_CTRL", 12'h844, 32'h0, 32'h0, 32'hffff_ffff, ACC_WO);
    for (int i = 0; i < 12; i++) begin
      add_reg($sformatf("ELOG_EXT%0d", i), 12'h848 + 12'(4 * i), 32'h0, 32'h0, 32'hffff_ffff,
              ACC_RO);
    end
    add_reg("ELOG_IRQ_STATUS", 12'h878, 32'h0, 32'h0, 32'hffff_ffff, ACC_W1C);
    add_reg("ELOG_IRQ_ENABLE", 12'h87c, 32'h7ffe, 32'h7ffe, 32'hffff_ffff, ACC_RW);
    for (int i = 0; i < 5; i++) begin
      add_reg($sformatf("DEV_CE_CNT%0d", i), 12'h880 + 12'(4 * i), 32'h0, 32'h0, 32'hffff_ffff,
              ACC_RO);
    end
    add_reg("DEV_CE_SEL", 12'h894, 32'h0, 32'h3, 32'hffff_ffff, ACC_RW);
    add_reg("DEV_CE_LEAK", 12'h898, 32'h0, 32'hffff_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("DEV_CE_CTRL", 12'h89c, 32'h0, 32'h0, 32'hffff_ffff, ACC_WO);
    add_reg("DEV_MARK", 12'h8a0, 32'h0, X4 ? 32'h3_ffff : 32'h1f, 32'hffff_ffff, ACC_RW);
    add_reg("DEV_MARK_STATUS", 12'h8a4, X4 ? 32'h0200_0000 : 32'h0100_0000, 32'h0, 32'hffff_ffff,
            ACC_RO);
    add_reg("DEV_MARK_CTRL", 12'h8a8, 32'h0, 32'h1, 32'hffff_ffff, ACC_RW);
    add_reg("DEV_MARK_MARGIN", 12'h8ac, 32'h80, 32'h0, 32'hffff_ffff, ACC_W1C);
    // Command integrity monitor and alert recovery (doc/registers.rst)
    add_reg("CIM_CTRL", 12'h8c0, 32'h1, 32'hf, 32'hffff_ffff, ACC_RW);
    add_reg("CIM_STATUS", 12'h8c4, 32'h0, 32'h0, 32'hffff_ffff, ACC_W1C);
    add_reg("CIM_VIOL_INFO", 12'h8c8, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("CIM_VIOL_ADDR", 12'h8cc, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("CIM_VIOL_COUNT", 12'h8d0, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("CIM_BLOCK_COUNT", 12'h8d4, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("CIM_STATE", 12'h8d8, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("CIM_ALERT_WIN", 12'h8dc, 32'h000c_100c, 32'hff_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("CIM_INJ_SEL", 12'h8e0, 32'h0, 32'hffff, 32'hffff_ffff, ACC_RW);
    add_reg("CIM_INJ_XOR", 12'h8e4, 32'h0, 32'h3_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("ALERT_COUNT", 12'h900, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("REPLAY_COUNT", 12'h904, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("ALERT_LIMIT", 12'h908, 32'h10, 32'hff, 32'hffff_ffff, ACC_RW);
    add_reg("ALERT_TIMEOUT", 12'h90c, 32'h400, 32'hffff, 32'hffff_ffff, ACC_RW);
    add_reg("ALERT_CRC_COUNT", 12'h910, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("REPLAY_WR_COUNT", 12'h914, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("REPLAY_MNT_COUNT", 12'h918, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("REPLAY_GAP_COUNT", 12'h91c, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("ALERT_QUIET", 12'h920, 32'h1000, 32'hffff, 32'hffff_ffff, ACC_RW);
    add_reg("SCRUB_CTRL", 12'h940, 32'h0, 32'hf, 32'hffff_ffff, ACC_RW);
    add_reg("SCRUB_INTERVAL", 12'h944, 32'h0001_0000, 32'hffff_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("SCRUB_STATUS", 12'h948, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("SCRUB_START", 12'h94c, 32'h0, 32'h7fff_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("SCRUB_END", 12'h950, 32'h1fff_ffff, 32'h7fff_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("SCRUB_RANKS", 12'h954, 32'hf, 32'hf, 32'hffff_ffff, ACC_RW);
    for (int i = 0; i < 4; i++) begin
      add_reg($sformatf("SCRUB_RO%0d", i), 12'h958 + 12'(4 * i), 32'h0, 32'h0, 32'hffff_ffff,
              ACC_RO);
    end
    add_reg("ECC_INIT_CTRL", 12'h968, 32'h0, 32'h0, 32'hffff_ffff, ACC_WO);
    add_reg("SCRUB_PASS_TIME", 12'h96c, 32'h0, 32'hffff_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("SCRUB_DEMAND_CNT", 12'h970, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    // DFI sequencer and safety supervisor (ard_dfi_seq, ard_safety). INIT_STATUS is read while
    // the list waits in step 1 (RESET_n low for 200 us): busy and PHY handshake done.
    add_reg("INIT_CTRL", 12'ha00, 32'h0, 32'h0, 32'hffff_ffff, ACC_WO);
    add_reg("INIT_STATUS", 12'ha04, 32'ha, 32'h0, 32'h0000_000f, ACC_RO);
    // MRS_CMD: [17:0] op code, [20:18] mode register, [25:24] rank, with two channels [29:28]
    // the channel mask; the other bits read 0.
    add_reg("MRS_CMD", 12'ha08, 32'h0, ard_tb_cfg_pkg::TB_IS_DDR5 ? 32'h331f_ffff : 32'h031f_ffff,
            32'hffff_ffff, ACC_RW);
    add_reg("UPD_CTRL", 12'ha0c, 32'h10, 32'h1f, 32'hffff_ffff, ACC_RW);
    add_reg("TMO_INIT", 12'ha10, 32'h0010_0000, 32'hff_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("TMO_CTRLUPD", 12'ha14, 32'h1000, 32'hff_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("TMO_PHYUPD", 12'ha18, 32'h1000, 32'hff_ffff, 32'hffff_ffff, ACC_RW);
    // 0xA1C is reserved: REF_LP[31:16] is the low-power acknowledge timeout.
    add_reg("TMO_PHYUPD1", 12'ha20, 32'h1000, 32'hff_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("TMO_PHYUPD2", 12'ha24, 32'h1000, 32'hff_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("TMO_PHYUPD3", 12'ha28, 32'h1000, 32'hff_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("TMO_PHYUPD_RESP", 12'ha2c, 32'h200, 32'hff_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("CTRLUPD_INTERVAL", 12'ha30, 32'h0, 32'hffff_ffff, 32'hffff_ffff, ACC_RW);
    // MPR_CMD: [17:0] MR3 op code, [21:20] MPR location, [25:24] rank; MPR_DATA reads 0 until
    // the first MPR read.
    add_reg("MPR_CMD", 12'ha34, 32'h0, 32'h0333_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("MPR_DATA", 12'ha38, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    // INIT_STEP_OPn: [3:0] operation, [6:4] mode register, [11:8] rank mask, [12] nCK; bit 7
    // and [31:13] read 0.
    for (int n = 0; n < 16; n++) begin
      add_reg($sformatf("INIT_STEP_OP%0d", n), 12'ha80 + 12'(8 * n), init_op_reset[n], 32'h1f7f,
              32'hffff_ffff, ACC_RW);
      add_reg($sformatf("INIT_STEP_ARG%0d", n), 12'ha84 + 12'(8 * n), init_arg_reset[n],
              32'hff_ffff, 32'hffff_ffff, ACC_RW);
    end
    add_reg("WDOG_PORT", 12'hb00, 32'h0010_0000, 32'hff_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("WDOG_REFRESH", 12'hb04, 32'h8000, 32'hff_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("WDOG_PROGRESS", 12'hb08, 32'h0010_0000, 32'hff_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("WDOG_PORT_INFO", 12'hb0c, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    // Fail-safe (ard_safety_failsafe). FAILSAFE reads ports idle (bit 4) without traffic.
    add_reg("FAILSAFE_CTRL", 12'hb40, 32'h1, 32'h1, 32'hffff_ffff, ACC_RW);
    add_reg("FAILSAFE_DRAIN", 12'hb44, 32'h400, 32'hff_ffff, 32'hffff_ffff, ACC_RW);
    add_reg("FAILSAFE_CMD", 12'hb48, 32'h0, 32'h0, 32'hffff_ffff, ACC_WO);
    add_reg("FAILSAFE", 12'hb4c, 32'h10, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("FAILSAFE_TIME", 12'hb50, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("FAILSAFE_COUNT", 12'hb54, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    // Secure regions and exclusive monitor (doc/registers.rst, "Secure regions and exclusive
    // monitor"). SEC_LOCK is write-only: writing it locks the settings until reset, so the
    // regs test, which writes no write-only register, never locks them; the sec tests do.
    add_reg("SEC_CTRL", 12'hc00, 32'h0000_00f0, 32'h0000_00f3, 32'hffff_ffff, ACC_RW);
    add_reg("SEC_LOCK", 12'hc04, 32'h0, 32'h0, 32'hffff_ffff, ACC_WO);
    add_reg("SEC_STATUS", 12'hc08, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("SEC_DENY_COUNT", 12'hc0c, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("SEC_FIRST_INFO", 12'hc10, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("SEC_FIRST_ADDR_LO", 12'hc14, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("SEC_FIRST_ADDR_HI", 12'hc18, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("SEC_LOG_CTRL", 12'hc1c, 32'h0, 32'h0, 32'hffff_ffff, ACC_WO);
    add_reg("SEC_LAST_INFO", 12'hc20, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("SEC_LAST_ADDR_LO", 12'hc24, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("SEC_LAST_ADDR_HI", 12'hc28, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("EXCL_PASS_COUNT", 12'hc30, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    add_reg("EXCL_FAIL_COUNT", 12'hc34, 32'h0, 32'h0, 32'hffff_ffff, ACC_RO);
    // Eight regions in the map; those above the configuration's count read 0, ignore writes.
    for (int r = 0; r < 8; r++) begin
      bit impl;
      impl = (r < int'(ard_tb_cfg_pkg::TB_SEC_REGIONS));
      add_reg($sformatf("SEC_RGN%0d_BASE", r), 12'hc80 + 12'(16 * r), 32'h0,
              impl ? 32'h0fff_ffff : 32'h0, 32'hffff_ffff, ACC_RW);
      add_reg($sformatf("SEC_RGN%0d_LIMIT", r), 12'hc84 + 12'(16 * r), 32'h0,
              impl ? 32'h0fff_ffff : 32'h0, 32'hffff_ffff, ACC_RW);
      add_reg($sformatf("SEC_RGN%0d_ATTR", r), 12'hc88 + 12'(16 * r), 32'h0,
              impl ? (32'h1f | (32'((1 << ard_tb_cfg_pkg::TB_NUM_PORTS) - 1) << 8)) : 32'h0,
              32'hffff_ffff, ACC_RW);
    end
  endfunction

  static function int unsigned sat(int unsigned v, int unsigned max);
    return (v > max) ? max : v;
  endfunction

  // Value that a write of v (merged under its strobes) leaves in register r, by the page: timing
  // values above their maximum are stored as the maximum (TIM_*, both halves of REF_RFC); the
  // read-queue reservations of SCHED_CTRL ([23:20] RMW, [27:24] scrub) are each at least 1 and
  // together at most the read-queue entries less one, the RMW field kept up to that limit less
  // one and the scrub field taking what is left.
  function bit [31:0] stored_value(int r, bit [31:0] v);
    int unsigned lim;
    int unsigned rmw;
    int unsigned scrub;
    if (regs[r].addr >= 12'h200 && regs[r].addr <= 12'h27c) begin
      return 32'(sat(int'(v[15:0]), tim_max[(regs[r].addr-12'h200)/4])) | (v & ~32'hffff);
    end
    if (regs[r].name == "REF_RFC") begin
      return {16'(sat(int'(v[31:16]), RFC_MAX)), 16'(sat(int'(v[15:0]), RFC_MAX))};
    end
    if (regs[r].name == "SCHED_CTRL") begin
      lim   = ard_tb_cfg_pkg::TB_CFG.RDQ_DEPTH - 1;
      rmw   = (v[23:20] == 0) ? 1 : sat(int'(v[23:20]), sat(lim - 1, 15));
      scrub = (v[27:24] == 0) ? 1 : sat(int'(v[27:24]), sat(lim - rmw, 15));
      v[23:20] = 4'(rmw);
      v[27:24] = 4'(scrub);
    end
    return v;
  endfunction

  function int find_reg(string name);
    foreach (regs[i]) if (regs[i].name == name) return i;
    return -1;
  endfunction

  function int find_field(string name);
    foreach (fields[i]) if (fields[i].name == name) return i;
    return -1;
  endfunction

  // Read-modify-write of one field through the shadow copy of its register.
  task set_field(string name, longint unsigned value);
    int f;
    int r;
    bit [31:0] v;
    bit [31:0] m;
    bit e;
    f = find_field(name);
    if (f < 0) begin
      fail($sformatf("field %s is not in the register map", name));
      return;
    end
    r = find_reg(fields[f].reg_name);
    if (!shadow.exists(regs[r].name)) shadow[regs[r].name] = regs[r].reset;
    m = ((fields[f].width >= 32) ? 32'hffff_ffff : ((32'd1 << fields[f].width) - 1))
        << fields[f].lsb;
    v = (shadow[regs[r].name] & ~m) | ((32'(value) << fields[f].lsb) & m);
    shadow[regs[r].name] = v;
    apb.write(regs[r].addr, v, e);
    if (e) fail($sformatf("PSLVERR writing %s (%s)", regs[r].name, name));
  endtask

  // Timing, DFI latencies and modes from the device model's configuration, then init_skip
  // (1: the DRAM counts as initialized outside the controller: the sequencer ends its list and
  // releases traffic; 0: the test runs the initialization list itself).
  // At server-ddr5 the DDR4 timing set is not programmed: the DDR5 timing registers keep their
  // reset value (the test plan's DDR5-3200 set, as the device model's d5_tim unless a test
  // changes both), and the DFI latencies follow the DDR5 device model (program_ddr5).
  task program_all(ard_dfi_agent_pkg::ard_ddr4_cfg c, bit init_skip = 1'b1);
    int unsigned tv[32];
    if (regs.size() == 0) begin
      fail("register map not available");
      return;
    end
    if (ard_tb_cfg_pkg::TB_IS_DDR5) begin
      program_ddr5(init_skip);
      return;
    end
    tv = '{
        c.cl,
        c.cwl,
        c.al,
        c.pl,
        c.rcd,
        c.rp,
        c.ras,
        c.rc,
        c.rtp,
        c.wr,
        c.ccd_s,
        c.ccd_l,
        c.rrd_s,
        c.rrd_l,
        c.wtr_s,
        c.wtr_l,
        c.faw,
        c.rfc,
        c.refi,
        c.xp,
        c.xs,
        c.mrd,
        c.mod,
        c.zqcs,
        c.zqcl,
        c.cke,
        c.cksre,
        c.cksrx,
        c.rtr_rd,
        c.rtr_wr,
        c.rtw_extra,
        c.wr_crc_dm
    };
    for (int i = 0; i < 32; i++) set_field(fields[i].name, tv[i]);
    set_field("rd_pre2", c.rd_pre2);
    set_field("wr_pre2", c.wr_pre2);
    set_field("tphy_wrlat", c.tphy_wrlat);
    set_field("trddata_en", c.trddata_en);
    set_field("tphy_rdlat", c.tphy_rdlat);
    set_field("ca_parity_en", c.ca_parity_en);
    set_field("wr_crc_en", c.wr_crc_en);
    set_field("gear_down_en", c.gear_down_en);
    set_field("init_skip", init_skip);
  endtask

  // server-ddr5: the device model has no PHY delay: write data WR + CWL, read data valid
  // RD + CL with dfi_rddata_en tphy_rdlat phases before it. CA parity and write CRC off.
  task program_ddr5(bit init_skip);
    set_field("tphy_wrlat", d5_tim.cwl);
    set_field("trddata_en", d5_tim.cl - d5_tphy_rdlat);
    set_field("tphy_rdlat", d5_tphy_rdlat);
    set_field("ca_parity_en", 0);
    set_field("wr_crc_en", 0);
    set_field("gear_down_en", 0);
    set_field("init_skip", init_skip);
  endtask

endclass
