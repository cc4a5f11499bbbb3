// ard_ddr4_rank: bank state and timing checks of one DDR4 rank, on the command stream as the
// controller sent it (before any injected CA error).
// Function: cmd() checks one decoded command at DRAM clock t (nCK) against the bank state
// (ACT to an open bank, RD/WR to a closed bank, REF/MRS/ZQ/SRE with a bank open, commands in
// power-down, self-refresh, tRFC, tXS, tZQ) and against every per-bank, per-bank-group and
// per-rank timing of the test plan, then updates the state. Violations are queued in viol_q as
// "<rule>: <text>" for the device model to report; the data-bus rules between ranks are checked
// by the model.
class ard_ddr4_rank;

  localparam longint NEVER = -(64'sd1 <<< 40);
  localparam int unsigned NBANK = 16;

  ard_ddr4_cfg cfg;
  int unsigned rank;
  string       viol_q[$];

  // Bank state
  bit          open[NBANK];
  int unsigned row[NBANK];
  longint      t_act[NBANK];   // last ACT
  longint      t_pre[NBANK];   // last precharge (PRE, PREA or the internal auto-precharge)
  longint      t_rd[NBANK];    // last RD / RDA
  longint      t_wr[NBANK];    // last WR / WRA
  // Bank group and rank history
  longint      t_act_bg[4];
  longint      t_act_any;
  longint      t_rdc_bg[4];    // last read per bank group (for tCCD_L)
  longint      t_wrc_bg[4];    // last write per bank group (for tWTR and tCCD_L)
  longint      t_wrc_any;
  longint      t_rdc_any;      // last read of the rank (for tCCD_S and power-down entry)
  longint      act_hist[$];    // the last four ACT times (tFAW)
  longint      t_ref_end;      // REF + tRFC
  longint      t_last_ref;
  longint      t_mrs;
  longint      t_zq_end;
  longint      t_xp_end;
  longint      t_xs_end;
  longint      t_cke;          // last CKE change
  bit          in_pd;
  bit          in_sr;
  // Refresh debt in quarters of a 1x refresh (a REF in mode 1x/2x/4x pays 4/2/1)
  longint      ref_acc;        // time outside self-refresh since the start
  longint      t_ref_acc;      // time of the last accrual
  longint      ref_paid_q;
  bit          ref_over;       // beyond the postponement limit (reported once)
  bit          gap_over;       // more than 9 intervals since the last REF (reported once)
  bit          lost;           // the rank lost its data (the model clears it)
  longint      t_xsdll_end;
  bit          need_zq;
  // Fine granularity refresh around self-refresh and mode changes (JEDEC DDR4 SDRAM standard,
  // "Fine Granularity Refresh Mode"): REFs since the last SRX or mode change, the mode they
  // were counted in, extra REFs owed after SRX, a REF since the last SRX (needed before SRE).
  int unsigned grp_n;
  int unsigned grp_fgr;
  int unsigned srx_extra;
  int unsigned n_srx_extra;    // SRXs that asked for extra REFs (for the tests)
  bit          srx_seen;
  bit          ref_since_srx;
  // Mode registers as written by MRS (MR0..MR7)
  bit [17:0]   mr[8];

  function new(ard_ddr4_cfg cfg, int unsigned rank);
    this.cfg  = cfg;
    this.rank = rank;
    reset();
  endfunction

  function void reset();
    for (int b = 0; b < NBANK; b++) begin
      open[b]  = 1'b0;
      row[b]   = 0;
      t_act[b] = NEVER;
      t_pre[b] = NEVER;
      t_rd[b]  = NEVER;
      t_wr[b]  = NEVER;
    end
    for (int g = 0; g < 4; g++) begin
      t_act_bg[g] = NEVER;
      t_rdc_bg[g] = NEVER;
      t_wrc_bg[g] = NEVER;
    end
    t_act_any  = NEVER;
    t_wrc_any  = NEVER;
    t_rdc_any  = NEVER;
    act_hist.delete();
    t_ref_end  = NEVER;
    t_last_ref = NEVER;
    t_mrs      = NEVER;
    t_zq_end   = NEVER;
    t_xp_end   = NEVER;
    t_xs_end   = NEVER;
    t_cke      = NEVER;
    in_pd      = 1'b0;
    in_sr      = 1'b0;
    ref_acc    = 0;
    t_ref_acc  = NEVER;
    ref_paid_q = 0;
    ref_over   = 1'b0;
    gap_over   = 1'b0;
    lost       = 1'b0;
    t_xsdll_end = NEVER;
    need_zq    = 1'b0;
    grp_n      = 0;
    grp_fgr    = 1;
    srx_extra  = 0;
    n_srx_extra = 0;
    srx_seen   = 1'b0;
    ref_since_srx = 1'b0;
  endfunction

  // The count of REFs of a 2x (4x) mode must be a multiple of 2 (4) when the mode changes.
  local function void fgr_change(int unsigned new_fgr, longint t);
    if (new_fgr == grp_fgr) return;
    if (grp_fgr > 1 && (grp_n % grp_fgr) != 0) begin
      viol("FGR", $sformatf(
           "refresh mode %0dx -> %0dx after %0d REFs of the %0dx mode (a multiple of %0d needed)",
           grp_fgr,
           new_fgr,
           grp_n,
           grp_fgr,
           grp_fgr
           ), t);
    end
    grp_n   = 0;
    grp_fgr = new_fgr;
  endfunction

  // Extra REFs owed after SRX come before any ACT or column command of the rank.
  local function void extra_check(longint t, string name);
    if (srx_extra > 0) begin
      viol("FGR", $sformatf(
           "%s with %0d extra REFs of the %0dx mode still owed after SRX", name, srx_extra, grp_fgr
           ), t);
      srx_extra = 0;
    end
  endfunction

  // Restarts the refresh debt at t (a test that turns check_refresh on after earlier REFs).
  function void restart_refresh(longint t);
    ref_acc    = 0;
    t_ref_acc  = t;
    ref_paid_q = 0;
    ref_over   = 1'b0;
    gap_over   = 1'b0;
    t_last_ref = NEVER;
  endfunction

  // Fine granularity refresh mode (1, 2 or 4).
  function int unsigned fgr();
    if (cfg.fgr_from_mr) begin
      case (mr[3][8:6])
        3'b001, 3'b101: return 2;
        3'b010, 3'b110: return 4;
        default:        return 1;
      endcase
    end
    return (cfg.fgr_mode == 2 || cfg.fgr_mode == 4) ? cfg.fgr_mode : 1;
  endfunction

  function int unsigned trfc();
    case (fgr())
      2:       return cfg.rfc2;
      4:       return cfg.rfc4;
      default: return cfg.rfc;
    endcase
  endfunction

  // Refresh debt at t, in 1x refreshes times 4 (positive: postponed): the refresh intervals
  // of the mode in force (tREFI / fgr) that have ended, less the REFs issued. An interval in
  // progress is not due yet: its REF may come anywhere inside it.
  function longint debt_q(longint t);
    longint acc;
    longint n;
    acc = ref_acc;
    if (!in_sr && t_ref_acc != NEVER && t > t_ref_acc) acc += t - t_ref_acc;
    n = longint'(fgr());
    return ((acc * n) / refi_1x()) * (4 / n) - ref_paid_q;
  endfunction

  // tREFI of the 1x mode at the device's temperature (nCK).
  function longint refi_1x();
    return cfg.temp_2x ? longint'(cfg.refi) / 2 : longint'(cfg.refi);
  endfunction

  local function void accrue(longint t);
    if (t_ref_acc == NEVER) t_ref_acc = t;
    if (!in_sr && t > t_ref_acc) ref_acc += t - t_ref_acc;
    t_ref_acc = t;
  endfunction

  local function void viol(string rule, string text, longint t);
    viol_q.push_back($sformatf("%s: rank %0d nCK %0d: %s", rule, rank, t, text));
  endfunction

  // Minimum distance: t must be at least `ref_t + min`.
  local function void need(longint t, longint ref_t, longint min, string rule, string text);
    if (ref_t != NEVER && t < ref_t + min) begin
      viol(rule, $sformatf("%s (%0d nCK after, %0d required)", text, t - ref_t, min), t);
    end
  endfunction

  local function bit any_open();
    for (int b = 0; b < NBANK; b++) if (open[b]) return 1'b1;
    return 1'b0;
  endfunction

  local function longint last_pre();
    longint m = NEVER;
    for (int b = 0; b < NBANK; b++) if (t_pre[b] > m) m = t_pre[b];
    return m;
  endfunction

  // Rank-level waits that every command (other than DES) observes.
  local function void rank_checks(longint t, string name, bit is_mrs);
    if (in_pd) viol("STATE", {name, " in power-down"}, t);
    if (in_sr) viol("STATE", {name, " in self-refresh"}, t);
    need(t, t_ref_end, 0, "tRFC", {name, " inside tRFC"});
    need(t, t_xp_end, 0, "tXP", {name, " inside tXP"});
    need(t, t_xs_end, 0, "tXS", {name, " inside tXS"});
    need(t, t_zq_end, 0, "tZQ", {name, " inside tZQCS/tZQCL"});
    if (is_mrs) need(t, t_mrs, cfg.mrd, "tMRD", {name, " after MRS"});
    else need(t, t_mrs, cfg.mod, "tMOD", {name, " after MRS"});
  endfunction

  // All banks idle and precharged for tRP (REF, MRS, ZQ, SRE).
  local function void idle_checks(longint t, string name);
    if (any_open()) viol("STATE", {name, " with a bank open"}, t);
    need(t, last_pre(), cfg.rp, "tRP", {name, " after precharge"});
  endfunction

  // Checks of a precharge of bank b at time t (explicit PRE / PREA).
  local function void pre_checks(int b, longint t, string name);
    need(t, t_act[b], cfg.ras, "tRAS", {name, " after ACT"});
    if (t_rd[b] > t_act[b]) need(t, t_rd[b], cfg.al + cfg.rtp, "tRTP", {name, " after RD"});
    if (t_wr[b] > t_act[b]) begin
      need(t, t_wr[b], cfg.wl_cmd() + 4 + cfg.wr + cfg.crc_add(), "tWR", {name, " after WR"});
    end
  endfunction

  function void do_act(int bg, int ba, int unsigned r, longint t);
    int b = bg * 4 + ba;
    rank_checks(t, "ACT", 1'b0);
    extra_check(t, "ACT");
    if (open[b]) viol("STATE", $sformatf("ACT to open bank %0d", b), t);
    need(t, t_pre[b], cfg.rp, "tRP", "ACT after precharge");
    need(t, t_act[b], cfg.rc, "tRC", "ACT after ACT of the bank");
    need(t, t_act_bg[bg], cfg.rrd_l, "tRRD_L", "ACT after ACT of the bank group");
    need(t, t_act_any, cfg.rrd_s, "tRRD_S", "ACT after ACT of the rank");
    if (act_hist.size() == 4) need(t, act_hist[0], cfg.faw, "tFAW", "fifth ACT");
    open[b]      = 1'b1;
    row[b]       = r;
    t_act[b]     = t;
    t_act_bg[bg] = t;
    t_act_any    = t;
    act_hist.push_back(t);
    if (act_hist.size() > 4) void'(act_hist.pop_front());
  endfunction

  function void do_col(bit is_wr, bit ap, int bg, int ba, longint t);
    int b = bg * 4 + ba;
    string name = is_wr ? (ap ? "WRA" : "WR") : (ap ? "RDA" : "RD");
    longint wr_end;
    longint t_ap;
    rank_checks(t, name, 1'b0);
    extra_check(t, name);
    if (!is_wr) need(t, t_xsdll_end, 0, "tXSDLL", {name, " before the DLL locked after SRX"});
    if (cfg.check_zq_after_srx && need_zq) begin
      viol("ZQ", {name, " without ZQ calibration after self-refresh exit"}, t);
      need_zq = 1'b0;
    end
    if (!open[b]) viol("STATE", $sformatf("%s to closed bank %0d", name, b), t);
    else need(t, t_act[b], longint'(cfg.rcd) - longint'(cfg.al), "tRCD", {name, " after ACT"});
    // tCCD_S / tCCD_L hold between two reads and between two writes; a write after a read waits
    // for the read-to-write turnaround (the bus checks), a read after a write for tWTR.
    if (is_wr) begin
      need(t, t_wrc_bg[bg], cfg.ccd_l, "tCCD_L", {name, " after a WR of the BG"});
      need(t, t_wrc_any, cfg.ccd_s, "tCCD_S", {name, " after a WR of the rank"});
    end else begin
      need(t, t_rdc_bg[bg], cfg.ccd_l, "tCCD_L", {name, " after a RD of the BG"});
      need(t, t_rdc_any, cfg.ccd_s, "tCCD_S", {name, " after a RD of the rank"});
    end
    if (!is_wr) begin
      wr_end = cfg.wl_cmd() + 4 + cfg.crc_add();
      need(t, t_wrc_bg[bg], wr_end + cfg.wtr_l, "tWTR_L", "RD after WR of the bank group");
      need(t, t_wrc_any, wr_end + cfg.wtr_s, "tWTR_S", "RD after WR of the rank");
    end
    if (is_wr) begin
      t_wr[b]      = t;
      t_wrc_bg[bg] = t;
      t_wrc_any    = t;
    end else begin
      t_rd[b]      = t;
      t_rdc_bg[bg] = t;
      t_rdc_any    = t;
    end
    if (ap && open[b]) begin
      // Internal precharge: RDA after tRTP (and not before tRAS), WRA after the write recovery.
      if (is_wr) t_ap = t + cfg.wl_cmd() + 4 + cfg.wr + cfg.crc_add();
      else t_ap = t + cfg.al + cfg.rtp;
      if (t_ap < t_act[b] + cfg.ras) t_ap = t_act[b] + cfg.ras;
      // JEDEC DDR4 SDRAM standard, "Read with Auto Precharge": the internal precharge of an
      // RDA waits for tRTP and tRAS only, not for the write recovery of an earlier WR to the
      // bank, which must have ended by then (WR to precharge: WL + BL/2 + tWR).
      if (!is_wr && t_wr[b] > t_act[b] &&
          t_ap < t_wr[b] + cfg.wl_cmd() + 4 + cfg.wr + cfg.crc_add()) begin
        viol("tWR", $sformatf(
             "RDA's auto-precharge %0d nCK after WR (write recovery %0d nCK)",
             t_ap - t_wr[b],
             cfg.wl_cmd() + 4 + cfg.wr + cfg.crc_add()
             ), t);
      end
      open[b]  = 1'b0;
      t_pre[b] = t_ap;
    end
  endfunction

  // A PRE or PREA to an idle bank, or to one whose auto-precharge has started, is a no-operation
  // for its row, but the precharge period of the bank is counted from the last precharge
  // command to it (JEDEC DDR4 SDRAM standard, "Precharge Command"): tRP starts again. An
  // auto-precharge that has not started yet (t_pre in the future) keeps its later end.
  function void do_pre(bit all, int bg, int ba, longint t);
    int b = bg * 4 + ba;
    rank_checks(t, all ? "PREA" : "PRE", 1'b0);
    for (int i = 0; i < NBANK; i++) begin
      if (!(all || i == b)) continue;
      if (open[i]) begin
        pre_checks(i, t, all ? "PREA" : "PRE");
        open[i]  = 1'b0;
        t_pre[i] = t;
      end else if (t > t_pre[i]) begin
        t_pre[i] = t;
      end
    end
  endfunction

  function void do_ref(longint t);
    rank_checks(t, "REF", 1'b0);
    idle_checks(t, "REF");
    accrue(t);
    t_ref_end  = t + trfc();
    t_last_ref = t;
    gap_over   = 1'b0;
    fgr_change(fgr(), t);
    grp_n++;
    ref_since_srx = 1'b1;
    // The extra REFs after SRX are outside the average refresh interval: they pay no debt.
    if (srx_extra > 0) srx_extra--;
    else ref_paid_q += 4 / fgr();
    // JEDEC DDR4 SDRAM standard, "Refresh Command": at most 8 REFs may be issued in advance,
    // on top of the regular REF of the interval in progress. debt_q counts whole intervals
    // only (the interval in progress is not due yet), so the regular REF of the current
    // interval (4 / fgr quarters) is not a pulled-in one.
    if (cfg.check_refresh && debt_q(t) < -(32 + 4 / longint'(fgr()))) begin
      viol("tREFI", $sformatf(
           "more than 8 refreshes pulled in (debt %0d/4 in %0dx mode)", debt_q(t), fgr()), t);
    end
  endfunction

  function void do_mrs(int bg, int ba, bit [17:0] op, longint t);
    rank_checks(t, "MRS", 1'b1);
    idle_checks(t, "MRS");
    mr[(bg%2)*4+ba] = op;
    t_mrs = t;
    if (cfg.fgr_from_mr && (bg % 2) * 4 + ba == 3) fgr_change(fgr(), t);
  endfunction

  function void do_zq(bit long_cal, longint t);
    rank_checks(t, long_cal ? "ZQCL" : "ZQCS", 1'b0);
    idle_checks(t, long_cal ? "ZQCL" : "ZQCS");
    t_zq_end = t + (long_cal ? cfg.zqcl : cfg.zqcs);
    need_zq  = 1'b0;
  endfunction

  // CKE falling with REF (self-refresh) or with DES (power-down).
  function void do_cke_low(bit self_refresh, longint t);
    need(t, t_cke, cfg.cke, "tCKE", "CKE low after CKE high");
    if (self_refresh) begin
      rank_checks(t, "SRE", 1'b0);
      idle_checks(t, "SRE");
      // JEDEC DDR4 SDRAM standard, "Self-Refresh Operation": at least one REF between a
      // self-refresh exit and the next entry.
      if (srx_seen && !ref_since_srx) viol("SRE", "self-refresh entry without a REF since SRX", t);
      fgr_change(fgr(), t);
      accrue(t);
      in_sr = 1'b1;
    end else begin
      // Power-down entry after the read and write bursts (tRDPDEN, tWRPDEN).
      need(t, t_rdc_any, cfg.rl() + 4 + 1, "tRDPDEN", "PDE after RD");
      need(t, t_wrc_any, cfg.wl() + 4 + cfg.wr + cfg.crc_add(), "tWRPDEN", "PDE after WR");
      need(t, t_ref_end, 0, "tRFC", "PDE inside tRFC");
      in_pd = 1'b1;
    end
    t_cke = t;
  endfunction

  // CKE rising with DES: exit of self-refresh (tXS) or power-down (tXP).
  function void do_cke_high(longint t);
    if (in_sr) begin
      need(t, t_cke, cfg.cke + 1, "tCKE", "SRX after SRE (tCKESR)");
      accrue(t);
      in_sr      = 1'b0;
      // 2x (4x): a REF count since the last SRX or mode change that was not a multiple of 2
      // (4) at SRE asks for 2 (4) extra REFs after the exit.
      srx_extra  = (grp_fgr > 1 && (grp_n % grp_fgr) != 0) ? grp_fgr : 0;
      if (srx_extra > 0) n_srx_extra++;
      grp_n      = 0;
      srx_seen   = 1'b1;
      ref_since_srx = 1'b0;
      t_xs_end   = t + cfg.xs;
      t_xsdll_end = t + cfg.dllk;
      t_last_ref = t;
      need_zq    = 1'b1;
    end else begin
      need(t, t_cke, cfg.cke, "tCKE", "PDX after PDE");
      if (in_pd && t > t_cke + 9 * refi_1x()) begin
        viol("tPD", "power-down longer than 9 x tREFI", t);
      end
      t_xp_end = t + cfg.xp;
    end
    in_pd = 1'b0;
    t_cke = t;
  endfunction

  // Refresh debt: more than 8 refreshes (of the 1x mode) postponed outside self-refresh. Once
  // beyond the limit the rank is reported once and, with refresh_loss, loses its data. The
  // refresh intervals start when the rank is initialized (`initialized`: the power-up
  // sequence is done, or skipped): before that the DRAM holds no data and needs no REF (JEDEC
  // DDR4 SDRAM standard, "Power-up and Initialization" and "Refresh Command").
  function void check_refi(longint t, bit initialized);
    if (!initialized) begin
      restart_refresh(t);
      return;
    end
    if (!cfg.check_refresh) return;
    if (t_ref_acc == NEVER) t_ref_acc = t;
    // JEDEC DDR4 SDRAM standard, "Refresh Command" and "Fine Granularity Refresh Mode": at
    // most 9 x tREFI between two surrounding REFs, however many were pulled in before; in 2x
    // and 4x (16 and 32 REFs postponed) 17 x tREFI/2 and 33 x tREFI/4, the same 8 x tREFI of
    // postponement plus one interval of the mode; self-refresh excluded (an exit counts as the
    // earlier REF). The first REF after initialization is bounded by the debt alone.
    if (!in_sr && !gap_over && t_last_ref != NEVER &&
        t > t_last_ref + (8 * longint'(fgr()) + 1) * refi_1x() / longint'(fgr())) begin
      viol("tREFI", $sformatf(
           "more than %0d intervals (%0dx mode) since the last REF", 8 * fgr() + 1, fgr()), t);
      gap_over = 1'b1;
    end
    if (debt_q(t) > 32) begin
      if (!ref_over) begin
        viol("tREFI", $sformatf(
             "more than 8 refreshes postponed (debt %0d/4 in %0dx mode)", debt_q(t), fgr()), t);
        if (cfg.refresh_loss) lost = 1'b1;
      end
      ref_over = 1'b1;
    end else begin
      ref_over = 1'b0;
    end
  endfunction

endclass
