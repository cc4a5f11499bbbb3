// ard_timing_ddr5_cfg: derived delay set of the DDR5 timing engine (one subchannel).
// Function: forms the command-to-command delays in nCK that the counters load from the DDR5
// timing registers, which the register file keeps within their legal maxima (the unit page's
// table; asserted here): write recovery,
// auto-precharge, write-to-read and read-to-write turnarounds from CL, CWL, the BL16 burst
// (8 nCK) and the preambles, and the rank switches. Every delay counts from the first cycle of
// a two-cycle command.
// Latency: one cycle (registered); the registers are expected to change only while no command
// is issued.
// Handshakes: none.
module ard_timing_ddr5_cfg
  import ard_ddr5_tim_pkg::*;
  import ard_timing_ddr5_pkg::*;
(
  input  logic        i_clk,
  input  logic        i_rst_n,
  // Registers
  // verilator lint_off UNUSEDSIGNAL
  // (tRFCsb, tREFSBRD and tREFI belong to the same-bank refresh and the refresh manager, which
  // this engine does not build yet)
  input  d5_tim_cfg_t i_tim,
  // verilator lint_on UNUSEDSIGNAL
  // Derived delays
  output d5_tdly_t    o_dly
);

  // Intermediate width: wide enough for every sum of values within their maxima.
  localparam int unsigned SUM_W = D5_RANK_CNT_W;
  typedef logic [SUM_W-1:0] sum_t;

  // Legal maxima of the timing registers (nCK), for the width check below.
  localparam sum_t MAX_SHORT = sum_t'(D5_TIM_MAX_SHORT);  // latencies, tRCD, tRP, tWR, ...
  localparam sum_t MAX_MID = sum_t'(D5_TIM_MAX_MID);  // tRAS, tRC, tFAW
  localparam sum_t BURST_NCK = sum_t'(D5_BURST_NCK);  // one BL16 burst: 8 nCK
  localparam sum_t MIN_COL_GAP = sum_t'(D5_BURST_NCK);  // data bus: one burst per 8 nCK
  localparam sum_t RTW_BUS_GAP = sum_t'(2);  // read-to-write bus turnaround (nCK)

  // The derived delays of the legal maxima fit their widths with room for the phase.
  localparam sum_t BANK_DLY_MAX = sum_t'((1 << D5_BANK_CNT_W) - 1 - 4);
  localparam sum_t GRP_DLY_MAX = sum_t'((1 << D5_GRP_CNT_W) - 1 - 4);
  if ((3 * MAX_SHORT + BURST_NCK + 1 > BANK_DLY_MAX) ||
      (2 * MAX_SHORT + BURST_NCK + RTW_BUS_GAP + 2 > GRP_DLY_MAX) ||
      (MAX_MID > GRP_DLY_MAX)) begin : g_width_check
    $error("ard_timing_ddr5_cfg: a derived delay of the legal maxima exceeds its counter width");
  end

  // Conversions to the counter widths, saturating (the legal maxima keep every value below the
  // top of its width, see the check above; the saturation only guards against a wrap).
  function automatic logic [D5_BANK_CNT_W-1:0] to_bank(input sum_t value);
    return (value > BANK_DLY_MAX) ? D5_BANK_CNT_W'(BANK_DLY_MAX) : value[D5_BANK_CNT_W-1:0];
  endfunction

  function automatic logic [D5_GRP_CNT_W-1:0] to_grp(input sum_t value);
    return (value > GRP_DLY_MAX) ? D5_GRP_CNT_W'(GRP_DLY_MAX) : value[D5_GRP_CNT_W-1:0];
  endfunction

  function automatic sum_t at_least(input sum_t value, input sum_t min);
    return (value < min) ? min : value;
  endfunction

  function automatic sum_t max2(input sum_t a, input sum_t b);
    return (a > b) ? a : b;
  endfunction

  // Registers at the intermediate width
  sum_t cl;
  sum_t cwl;
  sum_t rcd;
  sum_t rp;
  sum_t ras;
  sum_t rc;
  sum_t rtp;
  sum_t wr;
  sum_t ccd_s;
  sum_t ccd_l;
  sum_t ccd_l_wr;
  sum_t ccd_s_wr;
  sum_t wtr_s;
  sum_t wtr_l;
  sum_t rtw_extra;
  sum_t rrd_s;
  sum_t rrd_l;
  sum_t faw;
  sum_t ppd;
  sum_t rtr_rd;
  sum_t rtr_wr;
  sum_t rfc;
  sum_t mrd;
  sum_t mrw;
  sum_t rd_pre;  // one more nCK for a 2 nCK read preamble
  sum_t wr_pre;  // one more nCK for a 2 nCK write preamble

  always_comb begin
    cl        = sum_t'(i_tim.cl);
    cwl       = sum_t'(i_tim.cwl);
    rcd       = sum_t'(i_tim.rcd);
    rp        = sum_t'(i_tim.rp);
    ras       = sum_t'(i_tim.ras);
    rc        = sum_t'(i_tim.rc);
    rtp       = sum_t'(i_tim.rtp);
    wr        = sum_t'(i_tim.wr);
    ccd_s     = sum_t'(i_tim.ccd_s);
    ccd_l     = sum_t'(i_tim.ccd_l);
    ccd_l_wr  = sum_t'(i_tim.ccd_l_wr);
    ccd_s_wr  = sum_t'(i_tim.ccd_s_wr);
    wtr_s     = sum_t'(i_tim.wtr_s);
    wtr_l     = sum_t'(i_tim.wtr_l);
    rtw_extra = sum_t'(i_tim.rtw_extra);
    rrd_s     = sum_t'(i_tim.rrd_s);
    rrd_l     = sum_t'(i_tim.rrd_l);
    faw       = sum_t'(i_tim.faw);
    ppd       = sum_t'(i_tim.ppd);
    rtr_rd    = sum_t'(i_tim.rtr_rd);
    rtr_wr    = sum_t'(i_tim.rtr_wr);
    rfc       = sum_t'(i_tim.rfc);
    mrd       = sum_t'(i_tim.mrd);
    mrw       = sum_t'(i_tim.mrw);
    rd_pre    = i_tim.rd_pre2 ? sum_t'(1) : '0;
    wr_pre    = i_tim.wr_pre2 ? sum_t'(1) : '0;
  end

  // Bank delays. DDR5 has no additive latency: a RD or WR may follow its ACT by tRCD, read to
  // precharge is tRTP, write recovery counts from the end of the write burst at CWL + 8. An
  // auto-precharge starts when the equivalent PRE would be legal and at the earliest tRAS after
  // the ACT; the next ACT waits tRP from there. The ACT-to-ACT delay of a bank is therefore
  // max(tRC, tRAS + tRP): the bank is precharged in between, at the earliest tRAS after the ACT.
  sum_t wr2pre;
  sum_t wr2rda;

  // Read with auto-precharge inside a write recovery: the auto-precharge of an RDA starts at
  // RDA + tRTP (or ACT + tRAS) and does not wait for the write recovery of an earlier WR to the
  // bank, so the controller must not issue the RDA before WR + CWL + 8 + tWR - tRTP. RD and RDA
  // share one answer, so every read of the bank waits (the ACT + tRAS term, which could allow
  // an earlier RDA, is not used: conservative).
  always_comb begin
    wr2pre = cwl + BURST_NCK + wr;
    wr2rda = (wr2pre > rtp) ? wr2pre - rtp : '0;
  end

  // Column turnarounds. Write to read in one rank counts tWTR from the end of the write burst;
  // across ranks only the data bus matters: the read burst (with its preamble) may start rtr_rd
  // nCK after the write burst ends. Read to write: RL + 8 + 2 - WL = CL + 10 - CWL, plus the
  // extra gap and the preamble nCK. Every column command is one burst (8 nCK) after the last.
  sum_t wr2rd_s;
  sum_t wr2rd_l;
  sum_t wr2rd_r_sum;
  sum_t wr2rd_r;
  sum_t rd2wr_sum;
  sum_t rd2wr;

  always_comb begin
    wr2rd_s     = cwl + BURST_NCK + wtr_s;
    wr2rd_l     = cwl + BURST_NCK + wtr_l;
    wr2rd_r_sum = cwl + BURST_NCK + rtr_rd + rd_pre;
    wr2rd_r     = (wr2rd_r_sum > cl + MIN_COL_GAP) ? wr2rd_r_sum - cl : MIN_COL_GAP;
    rd2wr_sum   = cl + BURST_NCK + RTW_BUS_GAP + rtw_extra + rd_pre + wr_pre;
    rd2wr       = (rd2wr_sum > cwl + MIN_COL_GAP) ? rd2wr_sum - cwl : MIN_COL_GAP;
  end

  // Registered delay set
  d5_tdly_t dly_nxt;
  d5_tdly_t dly_r;

  always_comb begin
    dly_nxt.act2act = to_bank(max2(rc, ras + rp));
    dly_nxt.pre2act = to_bank(rp);
    dly_nxt.act2pre = to_bank(ras);
    dly_nxt.act2col = to_bank(rcd);
    dly_nxt.rd2pre  = to_bank(rtp);
    dly_nxt.wr2pre  = to_bank(wr2pre);
    dly_nxt.rda2act = to_bank(rtp + rp);
    dly_nxt.wra2act = to_bank(wr2pre + rp);
    dly_nxt.wr2rda  = to_bank(wr2rda);
    dly_nxt.rrd_l   = to_grp(rrd_l);
    dly_nxt.rd2rd_l = to_grp(at_least(ccd_l, MIN_COL_GAP));
    dly_nxt.wr2wr_l = to_grp(at_least(ccd_l_wr, MIN_COL_GAP));
    dly_nxt.wr2rd_l = to_grp(wr2rd_l);
    dly_nxt.rrd_s   = to_grp(rrd_s);
    dly_nxt.faw     = to_grp(faw);
    dly_nxt.ppd     = to_grp(ppd);
    dly_nxt.rd2rd_s = to_grp(at_least(ccd_s, MIN_COL_GAP));
    dly_nxt.wr2wr_s = to_grp(at_least(ccd_s_wr, MIN_COL_GAP));
    dly_nxt.wr2rd_s = to_grp(wr2rd_s);
    dly_nxt.rd2wr   = to_grp(rd2wr);
    dly_nxt.rd2rd_r = to_grp(BURST_NCK + rtr_rd + rd_pre);
    dly_nxt.wr2wr_r = to_grp(BURST_NCK + rtr_wr + wr_pre);
    dly_nxt.wr2rd_r = to_grp(wr2rd_r);
    dly_nxt.rfc     = rfc;
    dly_nxt.mrd     = mrd;
    dly_nxt.mrw     = mrw;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) d5_tim_in_range(i_tim))
  else $error("ard_timing_ddr5_cfg: a timing register above its legal maximum");
`endif

endmodule
