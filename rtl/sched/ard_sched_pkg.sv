// ard_sched_pkg: types and functions of the scheduler for the commands in flight.
// Function: the timing engine's answers do not yet include the two commands that the scheduler
// has in flight (its output register and the command it is picking). The scheduler applies
// their constraints itself: a constraint of T nCK from a command on phase pa, d cycles before
// the target cycle, allows the target on phase pb >= T - 4d + pa. The values T - 4d are
// precomputed from the timing registers, clipped to -4..4 and stored with an offset of 4
// (kp = 0..8), so a floor is kp + pa - 4 (below 0: no constraint, above 3: blocked).
// Constraints of 12 nCK or more (tRCD, tRP, tRAS, tRC, tRTP, tWR, tWTR, tRFC, tMOD, ...) always
// block at distances 1 and 2; they are applied as same-bank or same-rank masks. The floors come
// from the DDR4 timing registers (kp_table) or, at DDR5, from the DDR5 ones (kp_table_d5, BL16).
// Banks are named by the global bank index; its rank and bank group come from the
// configuration's bank organization (gb_rank, gb_group), never from the rank or bg field.
package ard_sched_pkg;

  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_ddr5_tim_pkg::*;

  localparam int unsigned KP_W = 4;

  // Floors of the short constraints between two commands, for one distance.
  typedef struct packed {
    logic [KP_W-1:0] rr_sbg;  // RD -> RD, same rank and bank group (tCCD_L)
    logic [KP_W-1:0] rr_sr;   // RD -> RD, same rank (tCCD_S)
    logic [KP_W-1:0] rr_dr;   // RD -> RD, other rank (burst plus rank switch)
    logic [KP_W-1:0] rw;      // RD -> WR, any rank (read-to-write turnaround)
    logic [KP_W-1:0] wr_sbg;  // WR -> RD, same rank and bank group (tWTR_L)
    logic [KP_W-1:0] wr_sr;   // WR -> RD, same rank (tWTR_S)
    logic [KP_W-1:0] wr_dr;   // WR -> RD, other rank (data bus turnaround)
    logic [KP_W-1:0] ww_sbg;  // WR -> WR, same rank and bank group (tCCD_L, CRC burst)
    logic [KP_W-1:0] ww_sr;   // WR -> WR, same rank (tCCD_S, CRC burst)
    logic [KP_W-1:0] ww_dr;   // WR -> WR, other rank (burst plus rank switch)
    logic [KP_W-1:0] aa_sbg;  // ACT -> ACT, same rank and bank group (tRRD_L)
    logic [KP_W-1:0] aa_sr;   // ACT -> ACT, same rank (tRRD_S)
    logic [KP_W-1:0] pp_sr;   // PRE -> PRE, same rank (DDR5 tPPD; no constraint at DDR4)
  } kp_tab_t;

  // Command class of the target of an in-flight check.
  typedef enum logic [2:0] {
    TGT_ACT  = 3'd0,
    TGT_PRE  = 3'd1,
    TGT_RD   = 3'd2,
    TGT_WR   = 3'd3,
    TGT_RANK = 3'd4   // rank-level command (REF, MRS, ZQ, PREA, power-down, self-refresh)
  } tgt_e;

  function automatic int max2(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  // kp = clip(t - 4 * dist, -4, 4) + 4
  function automatic logic [KP_W-1:0] kp_of(input int t, input int distance);
    int k;
    k = t - 4 * distance;
    if (k < -4) begin
      k = -4;
    end
    if (k > 4) begin
      k = 4;
    end
    return KP_W'(k + 4);
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // (only the values of the short constraints are read)
  // The short constraints from the timing registers, in nCK, for a command distance cycles back.
  function automatic kp_tab_t kp_table(input tim_cfg_t tim, input logic crc, input int distance);
    kp_tab_t kt;
    int      wburst;  // write burst on the bus: 4 nCK, 5 with the CRC beats
    int      cl;
    int      cwl;
    int      rl_wl;   // AL and PL: they delay read and write data alike
    wburst    = crc ? 5 : 4;
    cl        = int'(tim.cl);
    cwl       = int'(tim.cwl);
    rl_wl     = int'(tim.al) + int'(tim.pl);
    kt.rr_sbg = kp_of(int'(tim.ccd_l), distance);
    kt.rr_sr  = kp_of(int'(tim.ccd_s), distance);
    kt.rr_dr  = kp_of(max2(int'(tim.ccd_s), 4 + int'(tim.rtr_rd) + int'(tim.rd_pre2)), distance);
    // Read data end to write data start, with the rank-switch gap even on the same rank.
    kt.rw     = kp_of(cl - cwl + 6 + int'(tim.rtw_extra) + int'(tim.wr_pre2) +
                      int'(tim.rtr_wr), distance);
    kt.wr_sbg = kp_of(cwl + rl_wl + wburst + int'(tim.wtr_l), distance);
    kt.wr_sr  = kp_of(cwl + rl_wl + wburst + int'(tim.wtr_s), distance);
    // Write data end to read data start on another rank, plus the rank-switch gap and 2 nCK.
    kt.wr_dr  = kp_of(cwl - cl + wburst + max2(int'(tim.rtr_rd), int'(tim.rtr_wr)) +
                      int'(tim.rd_pre2) + 2, distance);
    kt.ww_sbg = kp_of(max2(int'(tim.ccd_l), wburst), distance);
    kt.ww_sr  = kp_of(max2(int'(tim.ccd_s), wburst), distance);
    kt.ww_dr  = kp_of(max2(int'(tim.ccd_s), wburst + int'(tim.rtr_wr) + int'(tim.wr_pre2)),
                      distance);
    kt.aa_sbg = kp_of(int'(tim.rrd_l), distance);
    kt.aa_sr  = kp_of(int'(tim.rrd_s), distance);
    kt.pp_sr  = kp_of(0, distance);
    return kt;
  endfunction

  // The same floors from the DDR5 timing registers of one subchannel (server-ddr5), with the
  // rules of the DDR5 timing engine: every column command is at least one burst (burst nCK,
  // 8 for BL16) after the last one on the data bus; write to read counts tWTR from the end of
  // the write burst, and across ranks the read data may start rtr_rd nCK (and the preamble
  // nCK) after the write data end; read to write is RL + burst + 2 - WL plus the extra gap and
  // the preamble nCK in any rank; tCCD_L_WR and tCCD_S_WR for writes; tPPD between two
  // precharges of a rank. DDR5 has no additive or parity latency and no write-CRC beats here.
  function automatic kp_tab_t kp_table_d5(input d5_tim_cfg_t tim, input int burst,
                                          input int distance);
    kp_tab_t kt;
    int      cl;
    int      cwl;
    int      rd_pre;  // one more nCK for a 2 nCK read preamble
    int      wr_pre;  // one more nCK for a 2 nCK write preamble
    cl        = int'(tim.cl);
    cwl       = int'(tim.cwl);
    rd_pre    = tim.rd_pre2 ? 1 : 0;
    wr_pre    = tim.wr_pre2 ? 1 : 0;
    kt.rr_sbg = kp_of(max2(int'(tim.ccd_l), burst), distance);
    kt.rr_sr  = kp_of(max2(int'(tim.ccd_s), burst), distance);
    kt.rr_dr  = kp_of(burst + int'(tim.rtr_rd) + rd_pre, distance);
    kt.rw     = kp_of(max2(cl + burst + 2 + int'(tim.rtw_extra) + rd_pre + wr_pre - cwl, burst),
                      distance);
    kt.wr_sbg = kp_of(cwl + burst + int'(tim.wtr_l), distance);
    kt.wr_sr  = kp_of(cwl + burst + int'(tim.wtr_s), distance);
    kt.wr_dr  = kp_of(max2(cwl + burst + int'(tim.rtr_rd) + rd_pre - cl, burst), distance);
    kt.ww_sbg = kp_of(max2(int'(tim.ccd_l_wr), burst), distance);
    kt.ww_sr  = kp_of(max2(int'(tim.ccd_s_wr), burst), distance);
    kt.ww_dr  = kp_of(burst + int'(tim.rtr_wr) + wr_pre, distance);
    kt.aa_sbg = kp_of(int'(tim.rrd_l), distance);
    kt.aa_sr  = kp_of(int'(tim.rrd_s), distance);
    kt.pp_sr  = kp_of(int'(tim.ppd), distance);
    return kt;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_off UNUSEDSIGNAL
  // (the functions read the bank fields of a command and a few fields of the configuration)
  // Global bank index of a row command (its fields {rank, bg, ba} hold it in both protocols)
  // and of a column command's line address.
  function automatic logic [GBANK_W-1:0] row_gb(input row_cmd_t rc);
    return {rc.rank, rc.bg, rc.ba};
  endfunction
  function automatic logic [GBANK_W-1:0] col_gb(input col_cmd_t cc);
    return gbank_of(cc.addr);
  endfunction

  // Rank of a global bank as an index below NUM_RANKS (rank bits above it are zero).
  function automatic int unsigned rank_idx(input cfg_t cfg, input logic [GBANK_W-1:0] gb);
    logic [RANK_W-1:0] r;
    r = gb_rank(cfg, gb) & RANK_W'(cfg.NUM_RANKS - 1);
    return int'(r);
  endfunction

  // Bank group over all ranks {rank, bg} of a global bank as an index below
  // NUM_RANKS x NUM_BG.
  function automatic int unsigned grp_idx(input cfg_t cfg, input logic [GBANK_W-1:0] gb);
    logic [GBANK_W-BA_W-1:0] g;
    g = gb_group(gb) & (GBANK_W - BA_W)'((cfg.NUM_RANKS * cfg.NUM_BG) - 1);
    return int'(g);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // DDR5: CA phases that a row-slot command takes: PREpb, PREab and REFab one, ACT and MRW
  // two (the others have no DDR5 form and are counted as two). Column commands take two.
  function automatic logic [PHASE_W:0] d5_row_width(input cmd_e cmd);
    return ((cmd == CMD_PRE) || (cmd == CMD_PREA) || (cmd == CMD_REF)) ? 3'd1 : 3'd2;
  endfunction

  function automatic bit is_rank_cmd(input cmd_e cmd);
    return (cmd != CMD_ACT) && (cmd != CMD_PRE) && !is_col_cmd(cmd) && (cmd != CMD_NOP);
  endfunction

  function automatic bit is_ap_cmd(input cmd_e cmd);
    return (cmd == CMD_RDA) || (cmd == CMD_WRA);
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // (the row address and the entry index of the commands in flight are not needed)
  // Earliest phase of a target command (class tgt at rank/bg/ba) allowed by one pair of
  // in-flight commands (row and column command of one cycle), with the floors of their
  // distance.
  function automatic phase_ok_t inflight(input cfg_t cfg, input tgt_e tgt,
                                         input logic [GBANK_W-1:0] gb, input row_cmd_t rc,
                                         input col_cmd_t cc, input kp_tab_t kt);
    phase_ok_t       res;
    logic            blocked;
    logic [KP_W-1:0] fl;
    logic [KP_W-1:0] k;
    logic            sr;
    logic            sbg;
    logic            sb;
    blocked = 1'b0;
    fl      = '0;
    k       = '0;
    // Row command in flight
    sr      = gb_rank(cfg, row_gb(rc)) == gb_rank(cfg, gb);
    sbg     = gb_group(row_gb(rc)) == gb_group(gb);
    sb      = row_gb(rc) == gb;
    if (rc.valid) begin
      if (is_rank_cmd(rc.cmd)) begin
        blocked |= sr;
      end else begin
        blocked |= sb || ((tgt == TGT_RANK) && sr);
        if ((rc.cmd == CMD_ACT) && (tgt == TGT_ACT) && sr) begin
          k  = sbg ? kt.aa_sbg : kt.aa_sr;
          fl = k + KP_W'(rc.phase);
        end
        if ((rc.cmd == CMD_PRE) && (tgt == TGT_PRE) && sr) begin
          fl = kt.pp_sr + KP_W'(rc.phase);
        end
      end
    end
    // Column command in flight
    sr  = gb_rank(cfg, col_gb(cc)) == gb_rank(cfg, gb);
    sbg = gb_group(col_gb(cc)) == gb_group(gb);
    sb  = col_gb(cc) == gb;
    if (cc.valid) begin
      blocked |= ((tgt == TGT_ACT) || (tgt == TGT_PRE)) && sb;
      blocked |= (tgt == TGT_RANK) && sr;
      blocked |= ((tgt == TGT_RD) || (tgt == TGT_WR)) && sb && is_ap_cmd(cc.cmd);
      if ((tgt == TGT_RD) || (tgt == TGT_WR)) begin
        if (is_rd_cmd(cc.cmd)) begin
          if (tgt == TGT_RD) begin
            k = sbg ? kt.rr_sbg : (sr ? kt.rr_sr : kt.rr_dr);
          end else begin
            k = kt.rw;
          end
        end else begin
          if (tgt == TGT_RD) begin
            k = sbg ? kt.wr_sbg : (sr ? kt.wr_sr : kt.wr_dr);
          end else begin
            k = sbg ? kt.ww_sbg : (sr ? kt.ww_sr : kt.ww_dr);
          end
        end
        if (k + KP_W'(cc.phase) > fl) begin
          fl = k + KP_W'(cc.phase);
        end
      end
    end
    // fl = floor + 4: below 4 no constraint, above 7 not in this cycle.
    res.blocked = blocked || (fl > KP_W'(7));
    res.phase   = (fl < KP_W'(4)) ? '0 : PHASE_W'(fl - KP_W'(4));
    return res;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // The same floors resolved for each phase of the in-flight command (index: its phase) into
  // an answer (blocked, or the earliest phase), rounded for gear-down: a floor register holds
  // them, so the target's answer is a selection by relation and phase, without an adder or a
  // compare in the cycle that uses it. Rounding commutes with "later", so an answer combined
  // from rounded parts is rounded.
  typedef phase_ok_t [DFI_PHASES-1:0] fl_row_t;

  typedef struct packed {
    fl_row_t rr_sbg;
    fl_row_t rr_sr;
    fl_row_t rr_dr;
    fl_row_t rw;
    fl_row_t wr_sbg;
    fl_row_t wr_sr;
    fl_row_t wr_dr;
    fl_row_t ww_sbg;
    fl_row_t ww_sr;
    fl_row_t ww_dr;
    fl_row_t aa_sbg;
    fl_row_t aa_sr;
    fl_row_t pp_sr;
  } fl_tab_t;

  // Later of two answers.
  function automatic phase_ok_t later(input phase_ok_t a, input phase_ok_t b);
    phase_ok_t res;
    res.blocked = a.blocked || b.blocked;
    res.phase   = (a.phase > b.phase) ? a.phase : b.phase;
    return res;
  endfunction

  // Gear-down: commands on even nCK only (phases 0 and 2).
  function automatic phase_ok_t gear_down(input phase_ok_t a, input logic gd);
    phase_ok_t res;
    res = a;
    if (gd && a.phase[0]) begin
      res.blocked = a.blocked || (a.phase == 2'd3);
      res.phase   = (a.phase == 2'd3) ? 2'd0 : 2'd2;
    end
    return res;
  endfunction

  // Answer of one floor kp (offset 4) for an in-flight command on phase p, rounded.
  function automatic phase_ok_t fl_of(input logic [KP_W-1:0] kp, input logic [PHASE_W-1:0] p,
                                      input logic gd);
    phase_ok_t       res;
    logic [KP_W-1:0] fl;
    fl          = kp + KP_W'(p);
    res.blocked = fl > KP_W'(7);
    res.phase   = (fl < KP_W'(4)) ? '0 : PHASE_W'(fl - KP_W'(4));
    return gear_down(res, gd);
  endfunction

  function automatic fl_row_t fl_row(input logic [KP_W-1:0] kp, input logic gd);
    fl_row_t res;
    for (int p = 0; p < DFI_PHASES; p++) begin
      res[p] = fl_of(kp, PHASE_W'(p), gd);
    end
    return res;
  endfunction

  function automatic fl_tab_t fl_table(input kp_tab_t kt, input logic gd);
    fl_tab_t ft;
    ft.rr_sbg = fl_row(kt.rr_sbg, gd);
    ft.rr_sr  = fl_row(kt.rr_sr, gd);
    ft.rr_dr  = fl_row(kt.rr_dr, gd);
    ft.rw     = fl_row(kt.rw, gd);
    ft.wr_sbg = fl_row(kt.wr_sbg, gd);
    ft.wr_sr  = fl_row(kt.wr_sr, gd);
    ft.wr_dr  = fl_row(kt.wr_dr, gd);
    ft.ww_sbg = fl_row(kt.ww_sbg, gd);
    ft.ww_sr  = fl_row(kt.ww_sr, gd);
    ft.ww_dr  = fl_row(kt.ww_dr, gd);
    ft.aa_sbg = fl_row(kt.aa_sbg, gd);
    ft.aa_sr  = fl_row(kt.aa_sr, gd);
    ft.pp_sr  = fl_row(kt.pp_sr, gd);
    return ft;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // (the row address and the entry index of the commands in flight are not needed)
  // inflight() with a resolved floor table: the answer that one pair of in-flight commands
  // allows for the target, rounded for gear-down when the table is. Only an ACT in flight
  // constrains an ACT and only a column command a column command, so one table row applies.
  function automatic phase_ok_t inflight_fl(input cfg_t cfg, input tgt_e tgt,
                                            input logic [GBANK_W-1:0] gb, input row_cmd_t rc,
                                            input col_cmd_t cc, input fl_tab_t ft);
    phase_ok_t res;
    logic      blocked;
    logic      sr;
    logic      sbg;
    logic      sb;
    blocked = 1'b0;
    res     = '0;
    // Row command in flight
    sr      = gb_rank(cfg, row_gb(rc)) == gb_rank(cfg, gb);
    sbg     = gb_group(row_gb(rc)) == gb_group(gb);
    sb      = row_gb(rc) == gb;
    if (rc.valid) begin
      if (is_rank_cmd(rc.cmd)) begin
        blocked |= sr;
      end else begin
        blocked |= sb || ((tgt == TGT_RANK) && sr);
        if ((rc.cmd == CMD_ACT) && (tgt == TGT_ACT) && sr) begin
          res = sbg ? ft.aa_sbg[rc.phase] : ft.aa_sr[rc.phase];
        end
        if ((rc.cmd == CMD_PRE) && (tgt == TGT_PRE) && sr) begin
          res = ft.pp_sr[rc.phase];
        end
      end
    end
    // Column command in flight
    sr  = gb_rank(cfg, col_gb(cc)) == gb_rank(cfg, gb);
    sbg = gb_group(col_gb(cc)) == gb_group(gb);
    sb  = col_gb(cc) == gb;
    if (cc.valid) begin
      blocked |= ((tgt == TGT_ACT) || (tgt == TGT_PRE)) && sb;
      blocked |= (tgt == TGT_RANK) && sr;
      blocked |= ((tgt == TGT_RD) || (tgt == TGT_WR)) && sb && is_ap_cmd(cc.cmd);
      if (tgt == TGT_RD) begin
        if (is_rd_cmd(cc.cmd)) begin
          res = sbg ? ft.rr_sbg[cc.phase] : (sr ? ft.rr_sr[cc.phase] : ft.rr_dr[cc.phase]);
        end else begin
          res = sbg ? ft.wr_sbg[cc.phase] : (sr ? ft.wr_sr[cc.phase] : ft.wr_dr[cc.phase]);
        end
      end else if (tgt == TGT_WR) begin
        if (is_rd_cmd(cc.cmd)) begin
          res = ft.rw[cc.phase];
        end else begin
          res = sbg ? ft.ww_sbg[cc.phase] : (sr ? ft.ww_sr[cc.phase] : ft.ww_dr[cc.phase]);
        end
      end
    end
    res.blocked = res.blocked || blocked;
    return res;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Rank-level class of a maintenance command.
  function automatic rank_cmd_e rank_class(input cmd_e cmd);
    unique case (cmd)
      CMD_REF:             return RCMD_REF;
      CMD_MRS:             return RCMD_MRS;
      CMD_ZQCS, CMD_ZQCL:  return RCMD_ZQ;
      CMD_SRE:             return RCMD_SRE;
      CMD_SRX:             return RCMD_SRX;
      CMD_PDE:             return RCMD_PDE;
      CMD_PDX:             return RCMD_PDX;
      default:             return RCMD_PREA;
    endcase
  endfunction

  // Maintenance commands that need every bank of their rank precharged.
  function automatic bit needs_idle(input cmd_e cmd);
    return (cmd == CMD_REF) || (cmd == CMD_MRS) || (cmd == CMD_ZQCS) || (cmd == CMD_ZQCL) ||
           (cmd == CMD_SRE) || (cmd == CMD_PDE);
  endfunction

endpackage
