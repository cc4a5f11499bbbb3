// ard_timing_cfg: derived delay set of the timing engine.
// Function: forms the command-to-command delays in nCK that the counters load from the timing
// registers, which the register file keeps within their legal maxima (the timing engine's unit
// page; asserted here): CAS latencies, write recovery, turnarounds, rank switches and the
// write-CRC burst. The CA parity latency PL delays every command inside the device by the same
// amount and so cancels in every command-to-command delay; it is not used here.
// Latency: one cycle (registered); the registers are expected to change only while no command
// is issued.
// Handshakes: none.
module ard_timing_cfg
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_timing_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic     i_clk,
  input  logic     i_rst_n,
  // Registers
  // verilator lint_off UNUSEDSIGNAL
  // (refi belongs to the refresh manager; pl cancels in every command-to-command delay)
  input  tim_cfg_t i_tim,
  // verilator lint_on UNUSEDSIGNAL
  input  logic     i_wr_crc_en,
  // Derived delays
  output tdly_t    o_dly
);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_timing_cfg: unsupported configuration");
  end

  // Intermediate width: wide enough for every sum of values within their maxima (the largest,
  // 2047 nCK, fits in 11 bits).
  localparam int unsigned SUM_W = RANK_CNT_W;
  typedef logic [SUM_W-1:0] sum_t;

  localparam sum_t BURST_NCK = sum_t'(BURST_BEATS / 2);  // 4 nCK of one BL8 burst
  localparam sum_t MIN_COL_GAP = sum_t'(BURST_BEATS / 2);  // data bus: one burst per 4 nCK
  localparam sum_t RTW_BUS_GAP = sum_t'(2);  // read-to-write bus turnaround (nCK)

  // Conversions to the counter widths, saturating (the legal maxima keep every value below the
  // top of its width; the saturation only guards against a wrap).
  localparam sum_t BANK_DLY_MAX = sum_t'((1 << BANK_CNT_W) - 1 - CYCLE_NCK);
  localparam sum_t GRP_DLY_MAX = sum_t'((1 << GRP_CNT_W) - 1 - CYCLE_NCK);

  function automatic logic [BANK_CNT_W-1:0] to_bank(input sum_t value);
    return (value > BANK_DLY_MAX) ? BANK_CNT_W'(BANK_DLY_MAX) : value[BANK_CNT_W-1:0];
  endfunction

  function automatic logic [GRP_CNT_W-1:0] to_grp(input sum_t value);
    return (value > GRP_DLY_MAX) ? GRP_CNT_W'(GRP_DLY_MAX) : value[GRP_CNT_W-1:0];
  endfunction

  function automatic sum_t at_least(input sum_t value, input sum_t min);
    return (value < min) ? min : value;
  endfunction

  // Registers at the intermediate width
  sum_t cl;
  sum_t cwl;
  sum_t al;
  sum_t rcd;
  sum_t rp;
  sum_t ras;
  sum_t rc;
  sum_t rtp;
  sum_t wr;
  sum_t ccd_s;
  sum_t ccd_l;
  sum_t rrd_s;
  sum_t rrd_l;
  sum_t wtr_s;
  sum_t wtr_l;
  sum_t faw;
  sum_t rfc;
  sum_t xp;
  sum_t xs;
  sum_t mrd;
  sum_t mod;
  sum_t zqcs;
  sum_t zqcl;
  sum_t cke;
  sum_t cksre;
  sum_t cksrx;
  sum_t rtr_rd;
  sum_t rtr_wr;
  sum_t rtw_extra;
  sum_t wr_crc_dm;
  sum_t crc_nck;  // one more nCK of write burst with write CRC (10 beats)
  sum_t rd_pre;  // one more nCK for a 2 nCK read preamble
  sum_t wr_pre;  // one more nCK for a 2 nCK write preamble

  always_comb begin
    cl        = sum_t'(i_tim.cl);
    cwl       = sum_t'(i_tim.cwl);
    al        = sum_t'(i_tim.al);
    rcd       = sum_t'(i_tim.rcd);
    rp        = sum_t'(i_tim.rp);
    ras       = sum_t'(i_tim.ras);
    rc        = sum_t'(i_tim.rc);
    rtp       = sum_t'(i_tim.rtp);
    wr        = sum_t'(i_tim.wr);
    ccd_s     = sum_t'(i_tim.ccd_s);
    ccd_l     = sum_t'(i_tim.ccd_l);
    rrd_s     = sum_t'(i_tim.rrd_s);
    rrd_l     = sum_t'(i_tim.rrd_l);
    wtr_s     = sum_t'(i_tim.wtr_s);
    wtr_l     = sum_t'(i_tim.wtr_l);
    faw       = sum_t'(i_tim.faw);
    rfc       = sum_t'(i_tim.rfc);
    xp        = sum_t'(i_tim.xp);
    xs        = sum_t'(i_tim.xs);
    mrd       = sum_t'(i_tim.mrd);
    mod       = sum_t'(i_tim.mod);
    zqcs      = sum_t'(i_tim.zqcs);
    zqcl      = sum_t'(i_tim.zqcl);
    cke       = sum_t'(i_tim.cke);
    cksre     = sum_t'(i_tim.cksre);
    cksrx     = sum_t'(i_tim.cksrx);
    rtr_rd    = sum_t'(i_tim.rtr_rd);
    rtr_wr    = sum_t'(i_tim.rtr_wr);
    rtw_extra = sum_t'(i_tim.rtw_extra);
    wr_crc_dm = i_wr_crc_en ? sum_t'(i_tim.wr_crc_dm) : '0;
    crc_nck   = i_wr_crc_en ? sum_t'(1) : '0;
    rd_pre    = i_tim.rd_pre2 ? sum_t'(1) : '0;
    wr_pre    = i_tim.wr_pre2 ? sum_t'(1) : '0;
  end

  // Bank delays. Posted CAS: a RD/WR may follow its ACT by tRCD - AL; the internal read and
  // write happen AL later, so read-to-precharge is AL + tRTP and write recovery counts from
  // the end of the write burst at AL + CWL + 4 (+1 with CRC). An auto-precharge starts at the
  // same time as the equivalent PRE would be legal; the next ACT waits tRP from there (the tRAS
  // part of the auto-precharge start is covered by the tRC counter of the ACT).
  sum_t act2col;
  sum_t rd2pre;
  sum_t wr2pre;
  sum_t wr2rda;

  // Read with auto-precharge inside a write recovery: the auto-precharge of an RDA starts at
  // the later of RDA + AL + tRTP and ACT + tRAS and does not wait for the write recovery of an
  // earlier WR to the bank (the DDR4 standard, "Read with Auto Precharge"), so the controller
  // must not issue the RDA before WR + wr2pre - rd2pre = WR + CWL + 4 (+1) + tWR (+wr_crc_dm)
  // - tRTP (AL cancels). The RD and RDA share one answer, so every read of the bank waits; the
  // ACT + tRAS term is not used (conservative). The hold exceeds the bank group's WR-to-RD
  // delay (CWL + 4 (+1) + tWTR_L (+wr_crc_dm)) only when tWR > tWTR_L + tRTP.
  always_comb begin
    act2col = (rcd > al) ? rcd - al : sum_t'(1);
    rd2pre  = al + rtp;
    wr2pre  = al + cwl + BURST_NCK + crc_nck + wr + wr_crc_dm;
    wr2rda  = (wr2pre > rd2pre) ? wr2pre - rd2pre : '0;
  end

  // Column turnarounds. Write to read in one rank counts tWTR from the end of the write
  // burst (AL cancels); with write CRC on, tWTR_S/L grow by the CRC adder as tWR does (the
  // test plan applies the standard's CRC-with-DM adders whenever write CRC is on); across ranks only the data bus matters: the read burst (with its
  // preamble) may start rtr_rd nCK after the write burst ends. Read to write:
  // RL + 4 + 2 - WL = CL + 6 - CWL, plus the preamble nCK.
  sum_t wr2rd_s;
  sum_t wr2rd_l;
  sum_t wr2rd_r_sum;
  sum_t wr2rd_r;
  sum_t rd2wr_sum;
  sum_t rd2wr;

  always_comb begin
    wr2rd_s     = cwl + BURST_NCK + crc_nck + wtr_s + wr_crc_dm;
    wr2rd_l     = cwl + BURST_NCK + crc_nck + wtr_l + wr_crc_dm;
    wr2rd_r_sum = cwl + BURST_NCK + crc_nck + rtr_rd + rd_pre;
    wr2rd_r     = (wr2rd_r_sum > cl + MIN_COL_GAP) ? wr2rd_r_sum - cl : MIN_COL_GAP;
    rd2wr_sum   = cl + BURST_NCK + RTW_BUS_GAP + rtw_extra + rd_pre + wr_pre;
    rd2wr       = (rd2wr_sum > cwl + MIN_COL_GAP) ? rd2wr_sum - cwl : MIN_COL_GAP;
  end

  // Registered delay set
  tdly_t dly_nxt;
  tdly_t dly_r;

  always_comb begin
    dly_nxt.act2act = to_bank(rc);
    dly_nxt.pre2act = to_bank(rp);
    dly_nxt.act2pre = to_bank(ras);
    dly_nxt.act2col = to_bank(act2col);
    dly_nxt.rd2pre  = to_bank(rd2pre);
    dly_nxt.wr2pre  = to_bank(wr2pre);
    dly_nxt.rda2act = to_bank(rd2pre + rp);
    dly_nxt.wra2act = to_bank(wr2pre + rp);
    dly_nxt.wr2rda  = to_bank(wr2rda);
    dly_nxt.rrd_s   = to_grp(rrd_s);
    dly_nxt.rrd_l   = to_grp(rrd_l);
    dly_nxt.faw     = to_grp(faw);
    dly_nxt.rd2rd_s = to_grp(at_least(ccd_s, MIN_COL_GAP));
    dly_nxt.rd2rd_l = to_grp(at_least(ccd_l, MIN_COL_GAP));
    dly_nxt.wr2wr_s = to_grp(at_least(ccd_s, MIN_COL_GAP + crc_nck));
    dly_nxt.wr2wr_l = to_grp(at_least(ccd_l, MIN_COL_GAP + crc_nck));
    dly_nxt.wr2rd_s = to_grp(wr2rd_s);
    dly_nxt.wr2rd_l = to_grp(wr2rd_l);
    dly_nxt.rd2rd_r = to_grp(BURST_NCK + rtr_rd + rd_pre);
    dly_nxt.wr2wr_r = to_grp(BURST_NCK + crc_nck + rtr_wr + wr_pre);
    dly_nxt.wr2rd_r = to_grp(wr2rd_r);
    dly_nxt.rd2wr   = to_grp(rd2wr);
    dly_nxt.cke_min = to_grp(cke);
    dly_nxt.sre2srx = to_grp((cke + sum_t'(1) > cksre + cksrx) ? cke + sum_t'(1) :
                                                                     cksre + cksrx);
    dly_nxt.rfc     = rfc;
    dly_nxt.xs      = xs;
    dly_nxt.xp      = xp;
    dly_nxt.mrd     = mrd;
    dly_nxt.mod     = mod;
    dly_nxt.zqcs    = zqcs;
    dly_nxt.zqcl    = zqcl;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dly_r <= '0;
    end else begin
      dly_r <= dly_nxt;
    end
  end

  assign o_dly = dly_r;

`ifndef SYNTHESIS
  // The register file stores every timing value as at most its legal maximum; the delays and
  // counter widths above rely on it.
  a_tim_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tim_in_range(i_tim))
  else $error("ard_timing_cfg: a timing register above its legal maximum");
`endif

endmodule
