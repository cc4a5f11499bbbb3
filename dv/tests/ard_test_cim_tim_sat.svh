// ard_test_cim_tim_sat: timing registers above their legal maximum and the command integrity
// monitor. The timing page ("Legal ranges") saturates a value above the maximum to the maximum,
// never wrapped: 63 for the bank, bank-group and column fields below, 255 for tRC. The test
// writes TIM_RCD, TIM_RP, TIM_RC, TIM_RTP, TIM_WR, TIM_RRD_S, TIM_RRD_L, TIM_WTR_S and
// TIM_WTR_L (with +CCD=1 also TIM_CCD_S and TIM_CCD_L) above the maximum (seed 1: the
// maximum + 1, seed 2: 0xFFFF, other seeds: random values above the maximum, each field drawn
// alone), while the device model keeps the maxima (the DRAM timing that the saturated registers
// give), with blocking on (CIM_CTRL = 3); then random traffic with reads, full and partial
// writes, and refresh. Checks: the monitor flags and blocks no command (CIM_STATUS, the
// counters), no read is answered SLVERR (scoreboard), the device model finds no timing
// violation. The latencies, tRAS (so that the saturated set keeps tRC >= tRAS + tRP), tFAW and the
// refresh and power-state times keep their reset values.
class ard_test_cim_tim_sat extends ard_test_base;

  localparam bit [11:0] A_TIM_BASE = 12'h200;
  localparam bit [11:0] A_CIM_CTRL = 12'h8c0;
  localparam bit [11:0] A_CIM_STATUS = 12'h8c4;
  localparam bit [11:0] A_CIM_VIOL_INFO = 12'h8c8;
  localparam bit [11:0] A_CIM_VIOL_COUNT = 12'h8d0;
  localparam bit [11:0] A_CIM_BLOCK_COUNT = 12'h8d4;
  localparam int unsigned NF = 11;
  localparam int unsigned F_CCD_S = 5;  // the fields that +CCD=1 adds
  localparam int unsigned F_CCD_L = 6;
  // Register index (TIM_BASE + 4 x index, the order of tim_cfg_t) and the page's maximum
  localparam int unsigned IDX[NF] = '{4, 5, 7, 8, 9, 10, 11, 12, 13, 14, 15};
  localparam int unsigned MAXV[NF] = '{63, 63, 255, 63, 63, 63, 63, 63, 63, 63, 63};
  localparam string NAME[NF] = '{
      "RCD",
      "RP",
      "RC",
      "RTP",
      "WR",
      "CCD_S",
      "CCD_L",
      "RRD_S",
      "RRD_L",
      "WTR_S",
      "WTR_L"
  };

  bit [15:0] value[NF];
  bit        ccd;  // +CCD=1: tCCD_S and tCCD_L above the maximum too

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
    watchdog_cycles = 1000000;
    if (!$value$plusargs("CCD=%d", ccd)) ccd = 1'b0;
  endfunction

  function bit field_on(int unsigned i);
    return ccd || (i != F_CCD_S && i != F_CCD_L);
  endfunction

  // The device model at the maxima, in the order of IDX.
  virtual function void configure();
    env.dcfg.rcd   = MAXV[0];
    env.dcfg.rp    = MAXV[1];
    env.dcfg.rc    = MAXV[2];
    env.dcfg.rtp   = MAXV[3];
    env.dcfg.wr    = MAXV[4];
    if (ccd) begin
      env.dcfg.ccd_s = MAXV[F_CCD_S];
      env.dcfg.ccd_l = MAXV[F_CCD_L];
    end
    env.dcfg.rrd_s = MAXV[7];
    env.dcfg.rrd_l = MAXV[8];
    env.dcfg.wtr_s = MAXV[9];
    env.dcfg.wtr_l = MAXV[10];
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

  // The registers above the maximum (written after the common setup, which wrote the maxima).
  virtual task program_extra();
    for (int i = 0; i < NF; i++) begin
      if (!field_on(i)) continue;
      if (seed == 1) value[i] = 16'(MAXV[i] + 1);
      else if (seed == 2) value[i] = 16'hffff;
      else value[i] = 16'($urandom_range(16'hffff, MAXV[i] + 1));
      wr_reg(A_TIM_BASE + 12'(4 * IDX[i]), 32'(value[i]));
      $display("cim_tim_sat: TIM_%s = 0x%04h (maximum %0d)", NAME[i], value[i], MAXV[i]);
    end
    wr_reg(A_CIM_STATUS, 32'h0000_03ff);
    wr_reg(A_CIM_CTRL, 32'h0000_0003);  // checking and blocking
  endtask

  virtual task body();
    bit [31:0] st;
    bit [31:0] v;
    bit [31:0] info;
    // The regions, their known lines, then reads and writes (partial ones too) over them.
    region_size = 40'(256 * LINE_BYTES);
    for (int p = 0; p < NP; p++) env.preload_range(region_base(p), 256);
    random_traffic(40, 1'b1, 40, 3);
    random_traffic(40, 1'b0, 40, 3, 30);
    env.drain(drain_cycles);
    rd_reg(A_CIM_STATUS, st);
    rd_reg(A_CIM_VIOL_INFO, info);
    rd_reg(A_CIM_VIOL_COUNT, v);
    $display("cim_tim_sat: CIM_STATUS %08h, CIM_VIOL_COUNT %0d, CIM_VIOL_INFO %08h", st, v, info);
    if (st[0] || v != 0) begin
      fail($sformatf(
           "the monitor flagged %0d cycles of legal commands (CIM_VIOL_INFO %08h)", v, info));
    end
    rd_reg(A_CIM_BLOCK_COUNT, v);
    if (st[1] || v != 0) fail($sformatf("the monitor blocked %0d cycles", v));
    if (st[5] || st[6] || st[7]) fail($sformatf("CIM_STATUS %08h: gap, limit or timeout", st));
  endtask

endclass
