// ard_ddr4_cfg: DRAM timing and mode of the DDR4 device model.
// Function: every value in nCK (0.625 ns at DDR4-3200), as fixed in the test plan ("Fixed timing
// set", "DFI latencies of the test PHY"); new() loads the fixed DDR4-3200 set for the given
// channel, randomize_legal() draws a set from the test plan's legal ranges. Field names match
// the controller's timing registers, so a test can program both from one object.
class ard_ddr4_cfg;

  // DRAM timing (nCK)
  int unsigned cl;
  int unsigned cwl;
  int unsigned al;
  int unsigned pl;
  int unsigned rcd;
  int unsigned rp;
  int unsigned ras;
  int unsigned rc;
  int unsigned rtp;
  int unsigned wr;
  int unsigned ccd_s;
  int unsigned ccd_l;
  int unsigned rrd_s;
  int unsigned rrd_l;
  int unsigned wtr_s;
  int unsigned wtr_l;
  int unsigned faw;
  int unsigned rfc;
  int unsigned refi;
  int unsigned xp;
  int unsigned xs;
  int unsigned mrd;
  int unsigned mod;
  int unsigned zqcs;
  int unsigned zqcl;
  int unsigned cke;
  int unsigned cksre;
  int unsigned cksrx;
  int unsigned rtr_rd;
  int unsigned rtr_wr;
  int unsigned rtw_extra;
  int unsigned wr_crc_dm;
  bit          rd_pre2;
  bit          wr_pre2;
  // DFI latencies (phases = nCK)
  int unsigned tphy_wrlat;
  int unsigned trddata_en;
  int unsigned tphy_rdlat;
  // Modes
  bit          ca_parity_en;
  bit          wr_crc_en;
  bit          gear_down_en;
  // Channel
  int unsigned num_ranks;
  int unsigned num_dq;
  int unsigned dev_w;
  // Refresh rules (ard_ddr4_rank::check_refi); off until the refresh manager exists. The debt
  // of a rank (refreshes due by elapsed time outside self-refresh, less refreshes issued) must
  // stay within [-8, 8] tREFI of the 1x mode; self-refresh stops the clock of the debt, so the
  // refreshes postponed before SRE and those due after SRX count together. With refresh_loss a
  // rank that goes beyond the limit loses its data.
  bit          check_refresh;
  bit          refresh_loss;
  // Fine granularity refresh: 1, 2 or 4 (tRFC1/2/4, tREFI, /2, /4); with fgr_from_mr the mode
  // comes from the MR3 the rank received (A8:A6), else from fgr_mode.
  int unsigned fgr_mode;
  bit          fgr_from_mr;
  // Device above 85 degrees C (extended temperature range of the JEDEC DDR4 SDRAM standard):
  // the average refresh interval is halved (tREFI / 2 in every mode).
  bit          temp_2x;
  int unsigned rfc2;
  int unsigned rfc4;
  // Power states: DLL lock after SRX (tXSDLL) and after a DLL reset; ZQ calibration required
  // between SRX and the next column command (check_zq_after_srx).
  int unsigned dllk;
  bit          check_zq_after_srx;
  // Initialization (JESD79-4 power-up): with init_skip the DRAM counts as initialized outside
  // the controller (no checks); otherwise RESET_n low for t_reset_l, CKE high t_cke_wait after
  // RESET_n rises, tXPR to the first MRS, MR3, MR6, MR5, MR4, MR2, MR1, MR0, ZQCL and tZQinit,
  // tDLLK from the DLL reset to the first read; any other command before that is a violation.
  bit          init_skip;
  int unsigned t_reset_l;        // nCK (200 us at power-up)
  int unsigned t_cke_wait;       // nCK (500 us)
  int unsigned xpr;              // tXPR = max(5 nCK, tRFC1 + 10 ns)
  int unsigned zqinit;           // tZQinit
  // ALERT_n figures of the model (DDR4-3200 ranges in the test plan)
  int unsigned par_alert_on;     // tPAR_ALERT_ON beyond PL
  int unsigned par_alert_pw;     // tPAR_ALERT_PW
  int unsigned crc_alert_lat;    // tCRC_ALERT
  int unsigned crc_alert_pw;     // tCRC_ALERT_PW
  // PHY handshakes (controller cycles). An acknowledge delay is drawn per request from
  // [delay, delay_max] (delay_max below delay: the fixed delay); *_missing: never answered.
  int unsigned init_delay;       // dfi_init_start to dfi_init_complete
  bit          init_missing;     // dfi_init_complete never rises
  int unsigned upd_ack_delay;    // default of ctrlupd_ack_delay and lp_ack_delay
  int          ctrlupd_ack_delay;  // dfi_ctrlupd_req to dfi_ctrlupd_ack (-1: upd_ack_delay)
  int unsigned ctrlupd_ack_max;
  bit          ctrlupd_ack_missing;
  int unsigned ctrlupd_ack_off;  // dfi_ctrlupd_ack held this many cycles after the request falls
  int          lp_ack_delay;     // dfi_lp_ctrl_req / dfi_lp_data_req to dfi_lp_ack (-1: default)
  int unsigned lp_ack_max;
  bit          lp_ack_missing;
  int unsigned lp_ack_off_min;   // dfi_lp_ack held off_min..off_max cycles after the request
  int unsigned lp_ack_off_max;   // falls (off_max below off_min: off_min cycles)
  bit          lp_ack_stuck;     // dfi_lp_ack never falls once given (until the knob is cleared)
  // Low-power protocol checks: the ranks that must be in power-down or self-refresh under a
  // request, and (lp_check_wakeup) the dfi_lp_wakeup values programmed for each state.
  bit [3:0]    lp_rank_mask;
  bit          lp_check_wakeup;
  bit [3:0]    lp_wakeup_pd;
  bit [3:0]    lp_wakeup_sr;
  // PHY update requests at random times (phyupd_auto): a request of a type drawn from
  // phyupd_types (bit per type 0..3) is raised phyupd_gap_min..max cycles after the previous
  // one ended and held phyupd_hold[type] cycles after dfi_phyupd_ack.
  bit          phyupd_auto;
  bit [3:0]    phyupd_types;
  int unsigned phyupd_gap_min;
  int unsigned phyupd_gap_max;
  int unsigned phyupd_hold[4];
  // DFI update protocol checks: no command or data enable while an update is acknowledged
  // (dfi_ctrlupd_req with its ack, dfi_phyupd_ack) and dfi_phyupd_ack held until the request
  // drops.
  bit          check_dfi_upd;
  // Read data valid: rd_valid_drop read bursts (the next ones) come back without
  // dfi_rddata_valid; with ignored_rd_no_valid a read that no device executed (dropped for CA
  // parity or decoded as another command) returns no valid either, as a PHY would.
  int unsigned rd_valid_drop;
  bit          ignored_rd_no_valid;
  // The channel is a registered DIMM (x4 devices): MRS to MR7 is a register control word
  // write to the RCD, which does not forward it to the DRAM.
  bit          rdimm;

  function new(int unsigned num_ranks, int unsigned num_dq, int unsigned dev_w);
    this.num_ranks = num_ranks;
    this.num_dq    = num_dq;
    this.dev_w     = dev_w;
    cl             = 22;
    cwl            = 16;
    al             = 0;
    pl             = 6;
    rcd            = 22;
    rp             = 22;
    ras            = 52;
    rc             = 74;
    rtp            = 12;
    wr             = 24;
    ccd_s          = 4;
    ccd_l          = 8;
    rrd_s          = 4;
    rrd_l          = 8;
    wtr_s          = 4;
    wtr_l          = 12;
    faw            = (dev_w == 4) ? 16 : 34;  // page 512 B (x4) or 1 KB (x8)
    rfc            = 560;
    refi           = 12480;
    xp             = 10;
    xs             = 576;
    mrd            = 10;
    mod            = 24;
    zqcs           = 128;
    zqcl           = 512;
    cke            = 8;
    cksre          = 16;
    cksrx          = 16;
    rtr_rd         = 2;
    rtr_wr         = 2;
    rtw_extra      = 0;
    wr_crc_dm      = 6;
    rd_pre2        = 1'b0;
    wr_pre2        = 1'b0;
    tphy_rdlat     = 8;
    ca_parity_en   = 1'b0;
    wr_crc_en      = 1'b0;
    gear_down_en   = 1'b0;
    check_refresh  = 1'b0;
    refresh_loss   = 1'b1;
    fgr_mode       = 1;
    fgr_from_mr    = 1'b0;
    temp_2x        = 1'b0;
    rfc2           = 416;   // 8 Gb: 260 ns
    rfc4           = 256;   // 8 Gb: 160 ns
    dllk           = 1024;  // DDR4-3200
    check_zq_after_srx = 1'b0;
    init_skip      = 1'b1;
    t_reset_l      = 320000;
    t_cke_wait     = 800000;
    xpr            = 576;
    zqinit         = 1024;
    par_alert_on   = 10;
    par_alert_pw   = 128;
    crc_alert_lat  = 8;
    crc_alert_pw   = 8;
    init_delay     = 16;
    init_missing   = 1'b0;
    upd_ack_delay  = 2;
    ctrlupd_ack_delay = -1;
    ctrlupd_ack_max = 0;
    ctrlupd_ack_missing = 1'b0;
    ctrlupd_ack_off     = 0;
    rd_valid_drop       = 0;
    ignored_rd_no_valid = 1'b0;
    rdimm               = (dev_w == 4);
    lp_ack_delay   = -1;
    lp_ack_max     = 0;
    lp_ack_missing = 1'b0;
    lp_ack_off_min = 0;
    lp_ack_off_max = 0;
    lp_ack_stuck   = 1'b0;
    lp_rank_mask   = 4'((1 << num_ranks) - 1);
    lp_check_wakeup = 1'b0;
    lp_wakeup_pd   = 4'd0;
    lp_wakeup_sr   = 4'd0;
    phyupd_auto    = 1'b0;
    phyupd_types   = 4'hf;
    phyupd_gap_min = 2000;
    phyupd_gap_max = 8000;
    foreach (phyupd_hold[i]) phyupd_hold[i] = 16 * (i + 1);
    check_dfi_upd = 1'b1;
    set_dfi_latencies();
  endfunction

  // Read and write latency as the DRAM applies them (CA parity adds PL).
  function int unsigned rl();
    return al + cl + (ca_parity_en ? pl : 0);
  endfunction
  function int unsigned wl();
    return al + cwl + (ca_parity_en ? pl : 0);
  endfunction
  // Write latency between two commands: CA parity delays every command inside the device by PL,
  // so PL cancels in command-to-command rules (tWR, tWTR, auto-precharge); it counts where CKE,
  // which PL does not delay, follows a burst (power-down entry) and for the data on the bus.
  function int unsigned wl_cmd();
    return al + cwl;
  endfunction
  // Write-CRC adder to tWR and tWTR_S/L.
  function int unsigned crc_add();
    return wr_crc_en ? wr_crc_dm : 0;
  endfunction
  // Data-bus length of a write burst in nCK (10 beats with write CRC).
  function int unsigned wr_burst_nck();
    return wr_crc_en ? 5 : 4;
  endfunction

  // DFI latencies of the test PHY (2 nCK in each direction); call after changing CL, CWL, AL,
  // PL or ca_parity_en.
  function void set_dfi_latencies();
    tphy_wrlat = wl() - 2;
    trddata_en = rl() - 2;
  endfunction

  // Uniform draw in [lo, hi] from a 32-bit xorshift state.
  local int unsigned rng;
  local function int unsigned pick(int unsigned lo, int unsigned hi);
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return lo + (rng % (hi - lo + 1));
  endfunction

  // A timing set from the test plan's legal ranges ("Legal ranges of the random-timing tests").
  // The modes (CA parity, write CRC, gear-down) and tREFI are left as they are.
  function void randomize_legal(int unsigned seed);
    rng = (seed == 0) ? 32'h1234_5678 : seed;
    void'(pick(0, 1));
    cl        = pick(22, 26);
    cwl       = pick(16, 20);
    al        = 0;
    rcd       = pick(22, 28);
    rp        = pick(22, 28);
    ras       = pick(52, 64);
    rc        = pick(74, 90);
    if (rc < ras + rp) rc = ras + rp;
    rtp       = pick(12, 16);
    wr        = pick(24, 30);
    ccd_s     = pick(4, 5);
    ccd_l     = pick(8, 10);
    rrd_s     = pick(4, 6);
    rrd_l     = pick(8, 10);
    wtr_s     = pick(4, 6);
    wtr_l     = pick(12, 14);
    faw       = (dev_w == 4) ? pick(16, 24) : pick(34, 40);
    if (faw < 4 * rrd_s) faw = 4 * rrd_s;
    rfc = pick(560, 640);
    if (xs < rfc + 16) xs = rfc + 16;
    xp        = pick(10, 14);
    mrd       = pick(10, 12);
    mod       = pick(24, 28);
    zqcs      = pick(128, 160);
    zqcl      = pick(512, 600);
    cke       = pick(8, 10);
    cksre     = pick(16, 20);
    cksrx     = pick(16, 20);
    rtr_rd    = pick(1, 4);
    rtr_wr    = pick(1, 4);
    rtw_extra = pick(0, 3);
    wr_crc_dm = pick(6, 8);
    set_dfi_latencies();
  endfunction

  function string sprint();
    return $sformatf(
        {
          "CL %0d CWL %0d AL %0d PL %0d RL %0d WL %0d tRCD %0d tRP %0d tRAS %0d ",
          "tRC %0d tRTP %0d tWR %0d tCCD %0d/%0d tRRD %0d/%0d tWTR %0d/%0d ",
          "tFAW %0d tRFC %0d tXP %0d tXS %0d tMRD %0d tMOD %0d rtr %0d/%0d ",
          "rtw+ %0d crc+ %0d wrlat %0d rden %0d rdlat %0d par %0d crc %0d gd %0d"
        },
        cl,
        cwl,
        al,
        pl,
        rl(),
        wl(),
        rcd,
        rp,
        ras,
        rc,
        rtp,
        wr,
        ccd_s,
        ccd_l,
        rrd_s,
        rrd_l,
        wtr_s,
        wtr_l,
        faw,
        rfc,
        xp,
        xs,
        mrd,
        mod,
        rtr_rd,
        rtr_wr,
        rtw_extra,
        wr_crc_dm,
        tphy_wrlat,
        trddata_en,
        tphy_rdlat,
        ca_parity_en,
        wr_crc_en,
        gear_down_en
    );
  endfunction

endclass
