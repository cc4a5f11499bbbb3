// cim5_tb_ref: independent reference of the DDR5 monitor's rules, written from the DDR5
// standard's command and timing rules as the unit page states them, not from the RTL.
// Function: keeps, in absolute nCK, the time of every command that reached the bus (per bank
// its ACT, last precharge, last RD and WR, the WRs of its current activation, the start of its
// auto-precharge; per bank group and per rank the last ACT, RD, WR; per rank the last four
// ACTs, the last precharge and the last MRW; the nCK held by the second cycle of the last
// two-cycle command) and judges a command by testing every rule on its own, giving the set of
// violated rules (a bit per rule code); the expected report is the first rule of that set in
// the priority of the unit page. process() takes one cycle's two commands in phase order with
// the monitor's blocking semantics (a blocked command does not reach the bus).
class cim5_tb_ref;

  localparam longint NEVER = -64'sd1000000000;
  localparam int unsigned NB = 64;
  localparam int unsigned NBG = 8;
  localparam int unsigned BURST = 8;  // BL16: 8 nCK of data

  int unsigned nr;
  // Timing set (nCK)
  int cl, cwl, rcd, rp, ras, rc, rtp, wr, ccd_s, ccd_l, ccd_l_wr, ccd_s_wr, wtr_s, wtr_l;
  int rtw_extra, rrd_s, rrd_l, faw, ppd, rtr_rd, rtr_wr, mrd, mrw, rpre, wpre;
  // Bank state
  bit     open[NB];
  int     ap[NB];        // 0: not closed by an auto-precharge, 1: by RDA, 2: by WRA
  longint ap_start[NB];  // when its auto-precharge starts
  longint t_act[NB];
  longint t_pre[NB];     // last precharge command that covered the bank
  longint t_rd[NB];
  longint t_wr[NB];
  longint t_wr_act[NB];  // last WR of the current activation
  // Bank group and rank state
  longint g_act[2][NBG];
  longint g_rd[2][NBG];
  longint g_wr[2][NBG];
  longint k_act[2][4];   // last four ACTs of the rank, [0] the oldest
  longint k_pre[2];
  longint k_mrw[2];
  longint k_rd[2];
  longint k_wr[2];
  longint held_nck;      // nCK of the second cycle of the last two-cycle command

  function new(int unsigned nr);
    this.nr = nr;
    reset();
  endfunction

  function cim5_tb_ref copy();
    cim5_tb_ref c;
    c = new this;
    return c;
  endfunction

  function void reset();
    for (int b = 0; b < NB; b++) begin
      open[b]     = 1'b0;
      ap[b]       = 0;
      ap_start[b] = NEVER;
      t_act[b]    = NEVER;
      t_pre[b]    = NEVER;
      t_rd[b]     = NEVER;
      t_wr[b]     = NEVER;
      t_wr_act[b] = NEVER;
    end
    for (int r = 0; r < 2; r++) begin
      for (int g = 0; g < NBG; g++) begin
        g_act[r][g] = NEVER;
        g_rd[r][g]  = NEVER;
        g_wr[r][g]  = NEVER;
      end
      for (int k = 0; k < 4; k++) k_act[r][k] = NEVER;
      k_pre[r] = NEVER;
      k_mrw[r] = NEVER;
      k_rd[r]  = NEVER;
      k_wr[r]  = NEVER;
    end
    held_nck = NEVER;
  endfunction

  // The register values as the timing page gives them to every unit ("Legal ranges", DDR5
  // timing engine): a value above its maximum is the maximum (127, 255 for tRAS, tRC and tFAW).
  static function int lim(int v, int m);
    return (v > m) ? m : v;
  endfunction

  function void set_tim(d5_tim_cfg_t t);
    cl        = lim(int'(t.cl), 127);
    cwl       = lim(int'(t.cwl), 127);
    rcd       = lim(int'(t.rcd), 127);
    rp        = lim(int'(t.rp), 127);
    ras       = lim(int'(t.ras), 255);
    rc        = lim(int'(t.rc), 255);
    rtp       = lim(int'(t.rtp), 127);
    wr        = lim(int'(t.wr), 127);
    ccd_s     = lim(int'(t.ccd_s), 127);
    ccd_l     = lim(int'(t.ccd_l), 127);
    ccd_l_wr  = lim(int'(t.ccd_l_wr), 127);
    ccd_s_wr  = lim(int'(t.ccd_s_wr), 127);
    wtr_s     = lim(int'(t.wtr_s), 127);
    wtr_l     = lim(int'(t.wtr_l), 127);
    rtw_extra = lim(int'(t.rtw_extra), 127);
    rrd_s     = lim(int'(t.rrd_s), 127);
    rrd_l     = lim(int'(t.rrd_l), 127);
    faw       = lim(int'(t.faw), 255);
    ppd       = lim(int'(t.ppd), 127);
    rtr_rd    = lim(int'(t.rtr_rd), 127);
    rtr_wr    = lim(int'(t.rtr_wr), 127);
    mrd       = lim(int'(t.mrd), 127);
    mrw       = lim(int'(t.mrw), 127);
    rpre      = t.rd_pre2 ? 1 : 0;
    wpre      = t.wr_pre2 ? 1 : 0;
  endfunction

  static function int imax(int a, int b);
    return (a > b) ? a : b;
  endfunction

  static function bit is_row_code(d5_cmd_e c);
    return (c == D5_NOP) || (c == D5_ACT) || (c == D5_PREPB) || (c == D5_PREAB) ||
        (c == D5_PRESB) || (c == D5_REFAB) || (c == D5_REFSB) || (c == D5_MRW) || (c == D5_MRR);
  endfunction

  static function bit is_col_code(d5_cmd_e c);
    return (c == D5_RD) || (c == D5_RDA) || (c == D5_WR) || (c == D5_WRA);
  endfunction

  static function bit is_pre(d5_cmd_e c);
    return (c == D5_PREPB) || (c == D5_PREAB) || (c == D5_PRESB);
  endfunction

  // Banks a precharge covers: PREpb its bank, PREab every bank of the rank, PREsb bank BA of
  // every bank group of the rank.
  function bit covers(cim5_tb_cmd c, int unsigned b);
    if (b / 32 != c.rank) return 1'b0;
    case (c.cmd)
      D5_PREPB: return (b % 32) == (c.bg * 4 + c.ba);
      D5_PREAB: return 1'b1;
      D5_PRESB: return (b % 4) == c.ba;
      default:  return 1'b0;
    endcase
  endfunction

  // Every violated rule of command c (a bit per rule code). other: the other slot's command of
  // this cycle, blocked or not (a column command on its phase is a same-phase violation).
  function bit [63:0] judge(cim5_tb_cmd c, cim5_tb_cmd other);
    bit [63:0] m;
    longint    t;
    int        r;
    int        b;
    bit        rd;
    m = '0;
    t = c.nck();
    if (c.col_slot ? !is_col_code(c.cmd) : !is_row_code(c.cmd)) begin
      m[RULE5_CMD_CODE] = 1'b1;
      return m;
    end
    if (c.rank >= nr) begin
      m[RULE5_RANK] = 1'b1;
      return m;
    end
    r = int'(c.rank);
    b = int'(c.bidx());
    // Command bus: one CA word per phase
    if (t == held_nck) begin
      if ((t % 4) == 0) m[RULE5_PH_SPILL] = 1'b1;
      else m[RULE5_PH_HELD] = 1'b1;
    end
    if (c.col_slot && (other != null) && (other.phase == c.phase)) m[RULE5_SAME_PHASE] = 1'b1;
    // Mode registers
    if ((c.cmd != D5_MRW) && (c.cmd != D5_NOP) && (t - k_mrw[r] < mrd)) m[RULE5_TMRD] = 1'b1;
    if ((c.cmd == D5_MRW) && (t - k_mrw[r] < mrw)) m[RULE5_TMRW] = 1'b1;
    if (c.cmd == D5_ACT) begin
      if (open[b]) m[RULE5_ACT_OPEN] = 1'b1;
      if (t - t_act[b] < rc) m[RULE5_TRC] = 1'b1;
      if (t - t_pre[b] < rp) m[RULE5_TRP] = 1'b1;
      if ((ap[b] != 0) && (t - ap_start[b] < rp)) m[RULE5_TRP] = 1'b1;
      if (t - g_act[r][c.bg] < rrd_l) m[RULE5_TRRD_L] = 1'b1;
      for (int g = 0; g < NBG; g++) begin
        if ((g != int'(c.bg)) && (t - g_act[r][g] < rrd_s)) m[RULE5_TRRD_S] = 1'b1;
      end
      if (t - k_act[r][0] < faw) m[RULE5_TFAW] = 1'b1;
    end
    if (is_pre(c.cmd)) begin
      if (t - k_pre[r] < ppd) m[RULE5_TPPD] = 1'b1;
      for (int k = 0; k < NB; k++) begin
        if (covers(c, k) && (open[k] || (ap[k] != 0))) begin
          if (t - t_act[k] < ras) m[RULE5_TRAS] = 1'b1;
          if ((open[k] || (ap[k] == 2)) && (t - t_wr[k] < cwl + BURST + wr)) begin
            m[RULE5_TWR] = 1'b1;
          end
          if ((open[k] || (ap[k] == 1)) && (t - t_rd[k] < rtp)) m[RULE5_TRTP] = 1'b1;
        end
      end
    end
    if (c.col_slot) begin
      rd = (c.cmd == D5_RD) || (c.cmd == D5_RDA);
      if (!open[b]) m[RULE5_COL_CLOSED] = 1'b1;
      if (t - t_act[b] < rcd) m[RULE5_TRCD] = 1'b1;
      // RDA: its auto-precharge (tRTP after it, not before ACT + tRAS) inside the write
      // recovery of a WR of this activation
      if ((c.cmd == D5_RDA) && (t_wr_act[b] != NEVER) &&
          ((t + rtp > t_act[b] + ras ? t + rtp : t_act[b] + ras) < t_wr_act[b] + cwl + BURST + wr))
        m[RULE5_TWR] = 1'b1;
      for (int g = 0; g < NBG; g++) begin
        bit same;
        same = (g == int'(c.bg));
        if (rd) begin
          if (t - g_wr[r][g] < cwl + BURST + (same ? wtr_l : wtr_s)) begin
            m[same?RULE5_TWTR_L : RULE5_TWTR_S] = 1'b1;
          end
          if (t - g_rd[r][g] < imax(same ? ccd_l : ccd_s, BURST)) begin
            m[same?RULE5_TCCD_L : RULE5_TCCD_S] = 1'b1;
          end
        end else begin
          if (t - g_wr[r][g] < imax(same ? ccd_l_wr : ccd_s_wr, BURST)) begin
            m[same?RULE5_TCCD_L_WR : RULE5_TCCD_S_WR] = 1'b1;
          end
        end
      end
      for (int k = 0; k < int'(nr); k++) begin
        if (!rd && (t - k_rd[k] < imax(cl + BURST + rtw_extra + rpre - cwl, 1))) begin
          m[RULE5_RTW] = 1'b1;
        end
        if (k != r) begin
          if (rd && (t - k_rd[k] < BURST + rtr_rd + rpre)) m[RULE5_RANK_SW] = 1'b1;
          if (rd && (t - k_wr[k] < imax(cwl + BURST + rtr_rd + wpre - cl, 1))) begin
            m[RULE5_RANK_SW] = 1'b1;
          end
          if (!rd && (t - k_wr[k] < BURST + rtr_wr + wpre)) m[RULE5_RANK_SW] = 1'b1;
        end
      end
    end
    return m;
  endfunction

  // The command reaches the bus. Its CA words hold the command bus whatever the rank (a
  // column-slot command takes two cycles, a row-slot command with a code of the other slot is
  // sent as a NOP); only a rank of the configuration changes state, and a column-slot code
  // other than RD/RDA/WR/WRA is sent as a WR.
  function void apply(cim5_tb_cmd c);
    longint  t;
    int      r;
    int      b;
    d5_cmd_e k;
    t = c.nck();
    if (c.col_slot || (is_row_code(c.cmd) && c.two_cycle())) held_nck = t + 1;
    if (!c.col_slot && !is_row_code(c.cmd)) return;
    if (c.rank >= nr) return;
    r = int'(c.rank);
    b = int'(c.bidx());
    k = (c.col_slot && !is_col_code(c.cmd)) ? D5_WR : c.cmd;
    case (k)
      D5_ACT: begin
        open[b]     = 1'b1;
        ap[b]       = 0;
        t_act[b]    = t;
        t_wr_act[b] = NEVER;
        g_act[r][c.bg] = t;
        for (int k = 0; k < 3; k++) k_act[r][k] = k_act[r][k+1];
        k_act[r][3] = t;
      end
      D5_PREPB, D5_PREAB, D5_PRESB: begin
        for (int k = 0; k < NB; k++) begin
          if (covers(c, k)) begin
            open[k]  = 1'b0;
            t_pre[k] = t;
          end
        end
        k_pre[r] = t;
      end
      D5_MRW: k_mrw[r] = t;
      D5_RD, D5_RDA: begin
        t_rd[b]       = t;
        g_rd[r][c.bg] = t;
        k_rd[r]       = t;
        if (k == D5_RDA) begin
          open[b]     = 1'b0;
          ap[b]       = 1;
          ap_start[b] = (t + rtp > t_act[b] + ras) ? t + rtp : t_act[b] + ras;
        end
      end
      D5_WR, D5_WRA: begin
        t_wr[b]       = t;
        t_wr_act[b]   = t;
        g_wr[r][c.bg] = t;
        k_wr[r]       = t;
        if (k == D5_WRA) begin
          open[b]     = 1'b0;
          ap[b]       = 2;
          ap_start[b] = (t + cwl + BURST + wr > t_act[b] + ras) ? t + cwl + BURST + wr :
              t_act[b] + ras;
        end
      end
      default: ;  // REFab, REFsb, MRR, NOP: no state of the rules built here
    endcase
  endfunction

  // Priority of the report (unit page, "Rule priority")
  static function int unsigned first_rule(bit [63:0] m, bit col_slot);
    cim5_rule_e row_pri[$] = '{RULE5_CMD_CODE, RULE5_RANK, RULE5_PH_SPILL, RULE5_PH_HELD,
        RULE5_ACT_OPEN, RULE5_TMRD, RULE5_TMRW, RULE5_TRC, RULE5_TRP, RULE5_TRRD_L, RULE5_TRRD_S,
        RULE5_TFAW, RULE5_TPPD, RULE5_TRAS, RULE5_TWR, RULE5_TRTP};
    cim5_rule_e col_pri[$] = '{RULE5_CMD_CODE, RULE5_RANK, RULE5_PH_SPILL, RULE5_SAME_PHASE,
        RULE5_PH_HELD, RULE5_COL_CLOSED, RULE5_TRCD, RULE5_TMRD, RULE5_TWR, RULE5_TWTR_L,
        RULE5_TWTR_S, RULE5_TCCD_L, RULE5_TCCD_S, RULE5_TCCD_L_WR, RULE5_TCCD_S_WR, RULE5_RTW,
        RULE5_RANK_SW};
    if (col_slot) begin
      foreach (col_pri[i]) if (m[col_pri[i]]) return int'(col_pri[i]);
    end else begin
      foreach (row_pri[i]) if (m[row_pri[i]]) return int'(row_pri[i]);
    end
    return (m != '0) ? 999 : 0;  // 999: a rule outside the priority list (a bench defect)
  endfunction

  // One cycle: the expected rule of each command (0: legal) and whether it reaches the bus.
  function void process(cim5_tb_cmd row, cim5_tb_cmd col, bit check_en, bit block_en,
                        output int unsigned row_rule, output int unsigned col_rule,
                        output bit row_pass, output bit col_pass);
    bit [63:0] m;
    row_rule = 0;
    col_rule = 0;
    row_pass = (row != null);
    col_pass = (col != null);
    if ((row != null) && (col != null) && (row.phase == col.phase)) begin
      row_rule = check_en ? first_rule(judge(row, null), 1'b0) : 0;
      col_rule = check_en ? first_rule(judge(col, row), 1'b1) : 0;
      row_pass = !(block_en && (row_rule != 0));
      col_pass = !(block_en && (col_rule != 0));
      if (row_pass) apply(row);
      if (col_pass) apply(col);
    end else if ((col != null) && ((row == null) || (col.phase < row.phase))) begin
      col_rule = check_en ? first_rule(judge(col, row), 1'b1) : 0;
      col_pass = !(block_en && (col_rule != 0));
      if (col_pass) apply(col);
      if (row != null) begin
        row_rule = check_en ? first_rule(judge(row, null), 1'b0) : 0;
        row_pass = !(block_en && (row_rule != 0));
        if (row_pass) apply(row);
      end
    end else if (row != null) begin
      row_rule = check_en ? first_rule(judge(row, null), 1'b0) : 0;
      row_pass = !(block_en && (row_rule != 0));
      if (row_pass) apply(row);
      if (col != null) begin
        col_rule = check_en ? first_rule(judge(col, row), 1'b1) : 0;
        col_pass = !(block_en && (col_rule != 0));
        if (col_pass) apply(col);
      end
    end
  endfunction

  function int unsigned open_count();
    int unsigned n = 0;
    for (int b = 0; b < int'(nr) * 32; b++) n += open[b];
    return n;
  endfunction

endclass
