// ard_cim_tb_gen: command generator of the monitor's unit testbench. It keeps its own bank,
// rank and data-bus state and its own DDR4 timing rules (written apart from the device model's
// checkers, from the test plan's rule list), and for every controller cycle proposes at most one
// row-slot and one column-slot command on different phases.
// Function: legal mode picks random legal commands (ACT, PRE, PREA, RD, RDA, WR, WRA, REF, MRS,
// ZQCS, ZQCL, PDE/PDX, SRE/SRX over ranks, bank groups and banks). plant(rule) asks for one
// command that violates that rule (a timing rule short by 1..kmax nCK); the generator takes the
// first cycle in which a candidate violates the rule and, where it can, nothing else.
// judge() gives the generator's own verdict of a candidate, which the testbench compares with the
// reference; apply() advances the state with a command the monitor let pass (or, with blocking
// off, with every command). Rank maintenance (refresh, mode registers, ZQ, power-down and
// self-refresh) runs as per-rank intents: the rank stops opening banks, closes them, and issues
// the command when it is legal.
class ard_cim_tb_gen;

  localparam longint NEG = -(64'sd1 <<< 40);
  localparam int unsigned NB = 16;

  typedef enum int {
    INT_NONE,
    INT_REF,
    INT_MRS,
    INT_ZQCS,
    INT_ZQCL,
    INT_PD,
    INT_SR
  } intent_e;

  ard_ddr4_cfg cfg;
  int unsigned num_ranks;
  bit [MAX_RANKS-1:0] rank_en;
  int unsigned kmax = 4;          // largest shortfall of a planted timing violation
  int unsigned rng;
  bit          no_maint;          // no new rank maintenance intents (recovery, end of test)
  intent_e     boost = INT_NONE;  // an intent made more frequent (a test waiting for it)

  // Bank state
  bit          open[MAX_RANKS][NB];
  int unsigned orow[MAX_RANKS][NB];
  longint      t_act[MAX_RANKS][NB];
  longint      t_pre[MAX_RANKS][NB];
  longint      t_rd[MAX_RANKS][NB];
  longint      t_wr[MAX_RANKS][NB];
  longint      ap_until[MAX_RANKS][NB];  // start of the auto-precharge of a RDA/WRA
  bit          ap_wr[MAX_RANKS][NB];
  // Rank state
  longint      t_act_bg[MAX_RANKS][4];
  longint      t_act_rk[MAX_RANKS];
  longint      faw_q[MAX_RANKS][$];
  longint      t_rdc_bg[MAX_RANKS][4];  // last RD/RDA of the bank group (tCCD_L)
  longint      t_wrc_bg[MAX_RANKS][4];  // last WR/WRA of the bank group (tCCD_L, tWTR_L)
  longint      t_wrc_rk[MAX_RANKS];
  longint      t_rdc_rk[MAX_RANKS];
  longint      t_rd_any;               // last RD/RDA of any rank
  longint      t_ref[MAX_RANKS];
  longint      t_mrs[MAX_RANKS];
  longint      zq_end[MAX_RANKS];
  longint      xp_end[MAX_RANKS];
  longint      xs_end[MAX_RANKS];
  longint      dll_end[MAX_RANKS];
  longint      t_cke[MAX_RANKS];
  bit          pd[MAX_RANKS];
  bit          sr[MAX_RANKS];
  intent_e     intent[MAX_RANKS];
  longint      stay_until[MAX_RANKS];  // cycle at which a power-down or self-refresh ends
  bit          ref_since_srx[MAX_RANKS];  // a REF since the last SRX (DDR4: before the next SRE)
  // Fine granularity refresh around self-refresh (DDR4 SDRAM standard, "Fine Granularity
  // Refresh Mode"): REFs since the last SRX, and the extra REFs of the 2x / 4x mode owed after
  // an SRX whose count was not a multiple of 2 / 4 (before any ACT or column command).
  int unsigned ref_cnt[MAX_RANKS];
  int unsigned extra_owed[MAX_RANKS];
  // Data bursts [s, e) of the recent column commands
  longint      b_s[$];
  longint      b_e[$];
  bit          b_wr[$];
  int unsigned b_rank[$];
  // Focus of the traffic (a few ranks at a time, so that tFAW and bank-group rules are reached)
  int unsigned focus;
  longint      focus_until;
  // Pending plant
  int unsigned plant_rule;
  longint      plant_since;
  // Mode register values written by MRS (test plan's MR3, MR6, MR5, MR4, MR2, MR1, MR0)
  int unsigned mr_sel[7] = '{3, 6, 5, 4, 2, 1, 0};
  int unsigned mr_val[7] = '{'h0, 'h800, 'h0, 'h0, 'h28, 'h1, 'hd50};

  function new(ard_ddr4_cfg cfg, int unsigned num_ranks, int unsigned seed);
    this.cfg       = cfg;
    this.num_ranks = num_ranks;
    rank_en        = MAX_RANKS'((1 << num_ranks) - 1);
    rng            = (seed == 0) ? 32'h1f2e_3d4c : seed * 32'h9e37_79b9 + 1;
    // MR3 A8:A6 carries the fine-granularity refresh mode (001: 2x, 010: 4x).
    mr_val[0]      = (cfg.fgr_mode == 2) ? 'h40 : (cfg.fgr_mode == 4) ? 'h80 : 'h0;
    reset();
  endfunction

  function void reset();
    for (int r = 0; r < MAX_RANKS; r++) begin
      for (int b = 0; b < NB; b++) begin
        open[r][b]  = 1'b0;
        orow[r][b]  = 0;
        t_act[r][b] = NEG;
        t_pre[r][b] = NEG;
        t_rd[r][b]  = NEG;
        t_wr[r][b]  = NEG;
        ap_until[r][b] = NEG;
        ap_wr[r][b] = 1'b0;
      end
      for (int g = 0; g < 4; g++) begin
        t_act_bg[r][g] = NEG;
        t_rdc_bg[r][g] = NEG;
        t_wrc_bg[r][g] = NEG;
      end
      faw_q[r].delete();
      t_act_rk[r] = NEG;
      t_wrc_rk[r] = NEG;
      t_rdc_rk[r] = NEG;
      t_ref[r]    = NEG;
      t_mrs[r]    = NEG;
      zq_end[r]   = NEG;
      xp_end[r]   = NEG;
      xs_end[r]   = NEG;
      dll_end[r]  = NEG;
      t_cke[r]    = NEG;
      pd[r]       = 1'b0;
      sr[r]       = 1'b0;
      intent[r]   = INT_NONE;
      stay_until[r] = 0;
      ref_since_srx[r] = 1'b1;
      ref_cnt[r]    = 0;
      extra_owed[r] = 0;
    end
    b_s.delete();
    b_e.delete();
    b_wr.delete();
    b_rank.delete();
    t_rd_any    = NEG;
    focus       = 0;
    focus_until = 0;
    plant_rule  = 0;
    no_maint    = 1'b0;
  endfunction

  function int unsigned rand32();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function int unsigned urand(int unsigned lo, int unsigned hi);
    return lo + rand32() % (hi - lo + 1);
  endfunction

  function bit chance(int unsigned per_mille);
    return (rand32() % 1000) < per_mille;
  endfunction

  function bit usable(int unsigned r);
    return r < num_ranks && rank_en[r];
  endfunction

  function bit any_open(int unsigned r);
    for (int b = 0; b < NB; b++) if (open[r][b]) return 1'b1;
    return 1'b0;
  endfunction

  // tRFC of the fine-granularity refresh mode (DDR4 SDRAM standard, "Fine Granularity Refresh
  // Mode": tRFC1, tRFC2 or tRFC4 after a REF in 1x, 2x or 4x mode).
  function longint trfc();
    case (cfg.fgr_mode)
      2:       return cfg.rfc2;
      4:       return cfg.rfc4;
      default: return cfg.rfc;
    endcase
  endfunction

  function longint last_pre(int unsigned r);
    longint m = NEG;
    for (int b = 0; b < NB; b++) if (t_pre[r][b] > m) m = t_pre[r][b];
    return m;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Rules (the generator's own): rules[i] is violated, short[i] nCK too early (0: a state rule)
  // -------------------------------------------------------------------------------------------
  local function void add(ref int unsigned rules[$], ref longint short[$], input int unsigned rule,
                          input longint s);
    foreach (rules[i]) begin
      if (rules[i] == rule) begin
        if (s > short[i]) short[i] = s;
        return;
      end
    end
    rules.push_back(rule);
    short.push_back(s);
  endfunction

  // n must be at least ref_t + d.
  local function void need(ref int unsigned rules[$], ref longint short[$], input longint n,
                           input longint ref_t, input longint d, input int unsigned rule);
    if (ref_t != NEG && n < ref_t + d) add(rules, short, rule, ref_t + d - n);
  endfunction

  // Gap in idle nCK between an earlier burst (wr_a, rank_a) and a later one (wr_b, rank_b).
  function longint bus_gap(bit wr_a, int unsigned rank_a, bit wr_b, int unsigned rank_b);
    if (wr_a == wr_b) begin
      if (rank_a == rank_b) return 0;
      return wr_a ? cfg.rtr_wr + cfg.wr_pre2 : cfg.rtr_rd + cfg.rd_pre2;
    end
    if (!wr_a) return 2 + cfg.rtw_extra + cfg.wr_pre2;  // read, then write
    return (rank_a == rank_b) ? 0 : cfg.rtr_rd + cfg.rd_pre2;  // write, then read
  endfunction

  function void judge(ard_cim_tb_cmd c, ref int unsigned rules[$], ref longint short[$]);
    longint      n;
    int unsigned r;
    int unsigned b;
    int unsigned g;
    bit          is_wr;
    longint      s;
    longint      e;
    longint      wend;
    rules.delete();
    short.delete();
    n = c.nck();
    r = c.rank;
    b = c.bank();
    g = c.bg;
    if (!usable(r)) begin
      add(rules, short, RULE_RANK_EN, 0);
      return;
    end
    if (c.col_slot != ard_cim_tb_ref::is_col(c.cmd)) begin
      add(rules, short, RULE_CMD_CODE, 0);
      return;
    end
    if (cfg.gear_down_en && n[0]) add(rules, short, RULE_GEAR_DOWN, 0);
    // Power states: only the matching exit is allowed.
    if (c.cmd == CMD_PDX) begin
      if (!pd[r]) add(rules, short, sr[r] ? RULE_SR_STATE : RULE_PD_STATE, 0);
      else need(rules, short, n, t_cke[r], cfg.cke, RULE_TCKE);
      return;
    end
    if (c.cmd == CMD_SRX) begin
      if (!sr[r]) add(rules, short, pd[r] ? RULE_PD_STATE : RULE_SR_STATE, 0);
      else need(rules, short, n, t_cke[r], cfg.cke + 1, RULE_TCKE);
      return;
    end
    if (pd[r]) add(rules, short, RULE_PD_STATE, 0);
    if (sr[r]) add(rules, short, RULE_SR_STATE, 0);
    if (c.cmd == CMD_PDE) begin
      // Precharge power-down entry: after the read and write bursts, and (this generator's
      // own restriction) with every bank closed, outside tRFC, tMOD, tZQ, tXP and tXS.
      need(rules, short, n, t_cke[r], cfg.cke, RULE_TCKE);
      need(rules, short, n, t_rdc_rk[r], cfg.rl() + 5, RULE_PDEN);
      need(rules, short, n, t_wrc_rk[r], cfg.wl() + 4 + cfg.wr + cfg.crc_add(), RULE_PDEN);
      if (any_open(r)) add(rules, short, RULE_NONE, 0);
      if ((t_ref[r] != NEG && n < t_ref[r] + trfc()) || n < zq_end[r] || n < xp_end[r] ||
          n < xs_end[r]) begin
        add(rules, short, RULE_NONE, 0);
      end
      // MRS to power-down entry: tMRSPDEN = tMOD.
      need(rules, short, n, t_mrs[r], cfg.mod, RULE_TMOD);
      return;
    end
    // The extra REFs of the 2x / 4x mode after SRX come before any ACT or column command.
    if ((c.cmd == CMD_ACT || ard_cim_tb_ref::is_col(c.cmd)) && extra_owed[r] != 0) begin
      add(rules, short, RULE_SRX_REF, 0);
    end
    // A REF between a self-refresh exit and the next entry.
    if (c.cmd == CMD_SRE && !ref_since_srx[r]) add(rules, short, RULE_SRE_REF, 0);
    // Rank-level waits of every other command.
    need(rules, short, n, t_ref[r], trfc(), RULE_TRFC);
    need(rules, short, n, xp_end[r], 0, RULE_TXP);
    need(rules, short, n, xs_end[r], 0, RULE_TXS);
    need(rules, short, n, zq_end[r], 0, RULE_TZQ);
    if (c.cmd == CMD_MRS) need(rules, short, n, t_mrs[r], cfg.mrd, RULE_TMRD);
    else need(rules, short, n, t_mrs[r], cfg.mod, RULE_TMOD);
    case (c.cmd)
      CMD_ACT: begin
        if (open[r][b]) add(rules, short, RULE_ACT_OPEN, 0);
        need(rules, short, n, t_pre[r][b], cfg.rp, RULE_TRP);
        need(rules, short, n, t_act[r][b], cfg.rc, RULE_TRC);
        need(rules, short, n, t_act_bg[r][g], cfg.rrd_l, RULE_TRRD_L);
        need(rules, short, n, t_act_rk[r], cfg.rrd_s, RULE_TRRD_S);
        if (faw_q[r].size() == 4) need(rules, short, n, faw_q[r][0], cfg.faw, RULE_TFAW);
      end
      CMD_RD, CMD_RDA, CMD_WR, CMD_WRA: begin
        is_wr = c.cmd == CMD_WR || c.cmd == CMD_WRA;
        // Reads wait for the DLL to lock after SRX (tXSDLL).
        if (!is_wr) need(rules, short, n, dll_end[r], 0, RULE_TXSDLL);
        if (!open[r][b]) add(rules, short, RULE_COL_CLOSED, 0);
        else begin
          if (orow[r][b] != c.row) add(rules, short, RULE_COL_ROW, 0);
          need(rules, short, n, t_act[r][b], cfg.rcd, RULE_TRCD);
          // The auto-precharge of an RDA starts AL + tRTP after it (not before ACT + tRAS) and
          // does not wait for the write recovery of an earlier WR to the bank.
          if (c.cmd == CMD_RDA && t_wr[r][b] > t_act[r][b]) begin
            wend = n + cfg.al + cfg.rtp;
            if (wend < t_act[r][b] + cfg.ras) wend = t_act[r][b] + cfg.ras;
            need(rules, short, wend, t_wr[r][b], cfg.wl_cmd() + 4 + cfg.wr + cfg.crc_add(),
                 RULE_TWR);
          end
        end
        // tCCD_S / tCCD_L: RD to RD and WR to WR (doc/units/cim.rst, "Rules"); a WR after a RD
        // is held by the read-to-write rule below, a RD after a WR by tWTR.
        if (is_wr) begin
          need(rules, short, n, t_wrc_bg[r][g], cfg.ccd_l, RULE_TCCD_L);
          need(rules, short, n, t_wrc_rk[r], cfg.ccd_s, RULE_TCCD_S);
        end else begin
          need(rules, short, n, t_rdc_bg[r][g], cfg.ccd_l, RULE_TCCD_L);
          need(rules, short, n, t_rdc_rk[r], cfg.ccd_s, RULE_TCCD_S);
        end
        if (!is_wr) begin
          wend = cfg.wl_cmd() + 4 + cfg.crc_add();
          need(rules, short, n, t_wrc_bg[r][g], wend + cfg.wtr_l, RULE_TWTR_L);
          need(rules, short, n, t_wrc_rk[r], wend + cfg.wtr_s, RULE_TWTR_S);
        end
        // Read to write, any rank, as a command distance (test plan, "Data-bus rules": RD to
        // WR >= RL + 4 + 2 - WL, with rtw_extra and the write preamble): a WR never puts its
        // burst ahead of the burst of an earlier RD, even where the bursts would not overlap.
        if (is_wr) begin
          need(rules, short, n, t_rd_any,
               longint'(cfg.rl() + 4 + 2 + cfg.rtw_extra + cfg.wr_pre2) - longint'(cfg.wl()),
               RULE_BUS);
        end
        s = n + (is_wr ? cfg.wl() : cfg.rl());
        e = s + (is_wr ? cfg.wr_burst_nck() : 4);
        foreach (b_s[i]) begin
          if (b_s[i] <= s) begin
            if (s < b_e[i] + bus_gap(b_wr[i], b_rank[i], is_wr, r)) begin
              add(rules, short, RULE_BUS, b_e[i] + bus_gap(b_wr[i], b_rank[i], is_wr, r) - s);
            end
          end else if (b_s[i] < e + bus_gap(is_wr, r, b_wr[i], b_rank[i])) begin
            add(rules, short, RULE_BUS, 0);
          end
        end
      end
      CMD_PRE, CMD_PREA: begin
        for (int i = 0; i < NB; i++) begin
          if (c.cmd == CMD_PRE && i != b) continue;
          // A bank closed by RDA/WRA takes no PRE until its auto-precharge starts (DDR4 SDRAM
          // standard, "Precharge Command": only an idle or precharging bank).
          if (!open[r][i] && n < ap_until[r][i]) begin
            need(rules, short, n, t_act[r][i], cfg.ras, RULE_TRAS);
            if (ap_wr[r][i]) begin
              need(rules, short, n, t_wr[r][i], cfg.wl_cmd() + 4 + cfg.wr + cfg.crc_add(),
                   RULE_TWR);
            end else begin
              need(rules, short, n, t_rd[r][i], cfg.al + cfg.rtp, RULE_TRTP);
            end
          end
          if (!open[r][i]) continue;
          need(rules, short, n, t_act[r][i], cfg.ras, RULE_TRAS);
          if (t_rd[r][i] > t_act[r][i]) need(rules, short, n, t_rd[r][i], cfg.rtp, RULE_TRTP);
          if (t_wr[r][i] > t_act[r][i]) begin
            need(rules, short, n, t_wr[r][i], cfg.wl_cmd() + 4 + cfg.wr + cfg.crc_add(), RULE_TWR);
          end
        end
      end
      CMD_REF, CMD_MRS, CMD_ZQCS, CMD_ZQCL, CMD_SRE: begin
        if (any_open(r)) add(rules, short, RULE_IDLE_OPEN, 0);
        need(rules, short, n, last_pre(r), cfg.rp, RULE_TRP);
        if (c.cmd == CMD_SRE) need(rules, short, n, t_cke[r], cfg.cke, RULE_TCKE);
      end
      default: add(rules, short, RULE_CMD_CODE, 0);
    endcase
  endfunction

  // -------------------------------------------------------------------------------------------
  // State update with a command that took effect
  // -------------------------------------------------------------------------------------------
  function void apply(ard_cim_tb_cmd c);
    longint      n;
    int unsigned r;
    int unsigned b;
    int unsigned g;
    bit          is_wr;
    longint      ap;
    n = c.nck();
    r = c.rank;
    b = c.bank();
    g = c.bg;
    if (!usable(r)) return;
    case (c.cmd)
      CMD_ACT: begin
        extra_owed[r]  = 0;
        open[r][b]     = 1'b1;
        orow[r][b]     = c.row;
        t_act[r][b]    = n;
        t_act_bg[r][g] = n;
        t_act_rk[r]    = n;
        faw_q[r].push_back(n);
        if (faw_q[r].size() > 4) void'(faw_q[r].pop_front());
      end
      CMD_RD, CMD_RDA, CMD_WR, CMD_WRA: begin
        is_wr          = c.cmd == CMD_WR || c.cmd == CMD_WRA;
        extra_owed[r]  = 0;
        if (is_wr) begin
          t_wr[r][b]     = n;
          t_wrc_bg[r][g] = n;
          t_wrc_rk[r]    = n;
        end else begin
          t_rd[r][b]     = n;
          t_rdc_bg[r][g] = n;
          t_rdc_rk[r]    = n;
          t_rd_any       = n;
        end
        b_s.push_back(n + (is_wr ? cfg.wl() : cfg.rl()));
        b_e.push_back(b_s[$] + (is_wr ? cfg.wr_burst_nck() : 4));
        b_wr.push_back(is_wr);
        b_rank.push_back(r);
        while (b_s.size() > 8) begin
          void'(b_s.pop_front());
          void'(b_e.pop_front());
          void'(b_wr.pop_front());
          void'(b_rank.pop_front());
        end
        if ((c.cmd == CMD_RDA || c.cmd == CMD_WRA) && open[r][b]) begin
          ap = is_wr ? n + cfg.wl_cmd() + 4 + cfg.wr + cfg.crc_add() : n + cfg.rtp;
          if (ap < t_act[r][b] + cfg.ras) ap = t_act[r][b] + cfg.ras;
          open[r][b]  = 1'b0;
          t_pre[r][b] = ap;
          ap_until[r][b] = ap;
          ap_wr[r][b] = is_wr;
        end
      end
      CMD_PRE, CMD_PREA: begin
        // DDR4 SDRAM standard, "Precharge Command": the precharge period of a bank counts from
        // the last precharge command to it, also to an idle or precharging bank.
        for (int i = 0; i < NB; i++) begin
          if (c.cmd == CMD_PREA || i == b) begin
            open[r][i] = 1'b0;
            if (n > t_pre[r][i]) t_pre[r][i] = n;
          end
        end
      end
      CMD_REF: begin
        t_ref[r] = n;
        ref_since_srx[r] = 1'b1;
        ref_cnt[r]++;
        if (extra_owed[r] != 0) extra_owed[r]--;
      end
      CMD_MRS:  t_mrs[r] = n;
      CMD_ZQCS: zq_end[r] = n + cfg.zqcs;
      CMD_ZQCL: zq_end[r] = n + cfg.zqcl;
      CMD_PDE: begin
        pd[r]    = 1'b1;
        t_cke[r] = n;
      end
      CMD_SRE: begin
        sr[r]    = 1'b1;
        t_cke[r] = n;
      end
      CMD_PDX: begin
        pd[r]     = 1'b0;
        t_cke[r]  = n;
        xp_end[r] = n + cfg.xp;
      end
      CMD_SRX: begin
        // Only an exit from self-refresh restarts the DRAM's refresh count (an SRX planted
        // outside self-refresh is a CKE rise that the DRAM does not act on).
        if (sr[r]) begin
          ref_since_srx[r] = 1'b0;
          extra_owed[r] = (cfg.fgr_mode > 1 && ref_cnt[r] % cfg.fgr_mode != 0) ? cfg.fgr_mode : 0;
          ref_cnt[r] = 0;
        end
        sr[r]     = 1'b0;
        t_cke[r]  = n;
        xs_end[r] = n + cfg.xs;
        dll_end[r] = n + cfg.dllk;
      end
      default: ;
    endcase
  endfunction

  // -------------------------------------------------------------------------------------------
  // Candidates of one cycle
  // -------------------------------------------------------------------------------------------
  local function ard_cim_tb_cmd mk(bit col_slot, cmd_e cmd, int unsigned r, int unsigned b,
                                   int unsigned row, longint cyc, int unsigned ph);
    ard_cim_tb_cmd c;
    c       = new(col_slot, cmd, r, b / 4, b % 4, row, col_slot ? urand(0, 127) : 0);
    c.cyc   = cyc;
    c.phase = ph;
    c.qidx  = urand(0, 63);
    return c;
  endfunction

  local function int unsigned new_row();
    return urand(0, (cfg.dev_w == 4) ? 'h1_ffff : 'hffff);
  endfunction

  // Row-slot candidates of rank r: per bank ACT or PRE, and the rank commands.
  local function void row_cands(int unsigned r, longint cyc, int unsigned ph,
                                ref ard_cim_tb_cmd q[$], input bit wide);
    int unsigned m;
    for (int b = 0; b < NB; b++) begin
      if (!open[r][b] || wide) q.push_back(mk(0, CMD_ACT, r, b, new_row(), cyc, ph));
      if (open[r][b] || wide) q.push_back(mk(0, CMD_PRE, r, b, 0, cyc, ph));
    end
    q.push_back(mk(0, CMD_PREA, r, 0, 0, cyc, ph));
    m = urand(0, 6);
    q.push_back(mk(0, CMD_REF, r, 0, 0, cyc, ph));
    q.push_back(mk(0, CMD_MRS, r, mr_sel[m] / 4 * 4 + mr_sel[m] % 4, mr_val[m], cyc, ph));
    q.push_back(mk(0, CMD_ZQCS, r, 0, 0, cyc, ph));
    q.push_back(mk(0, CMD_ZQCL, r, 0, 0, cyc, ph));
    q.push_back(mk(0, CMD_PDE, r, 0, 0, cyc, ph));
    q.push_back(mk(0, CMD_PDX, r, 0, 0, cyc, ph));
    q.push_back(mk(0, CMD_SRE, r, 0, 0, cyc, ph));
    q.push_back(mk(0, CMD_SRX, r, 0, 0, cyc, ph));
  endfunction

  // Column-slot candidates of rank r: per open bank one column command of a random kind; with
  // `wide`, also to closed banks and to another row.
  local function void col_cands(int unsigned r, longint cyc, int unsigned ph,
                                ref ard_cim_tb_cmd q[$], input bit wide);
    cmd_e k;
    for (int b = 0; b < NB; b++) begin
      if (!open[r][b] && !wide) continue;
      case (urand(
          0, 7
      ))
        0:       k = CMD_RDA;
        1:       k = CMD_WRA;
        2, 3, 4: k = CMD_WR;
        default: k = CMD_RD;
      endcase
      q.push_back(mk(1, k, r, b, orow[r][b], cyc, ph));
      if (wide) q.push_back(mk(1, k, r, b, orow[r][b] ^ (1 << urand(0, 15)), cyc, ph));
    end
  endfunction

  // Weight of a legal row command in legal traffic.
  local function int unsigned row_weight(ard_cim_tb_cmd c);
    int unsigned r;
    r = c.rank;
    case (c.cmd)
      CMD_ACT:  return (intent[r] == INT_NONE) ? 40 : 0;
      CMD_PRE:  return (intent[r] != INT_NONE) ? 60 : 12;
      CMD_PREA: return (intent[r] != INT_NONE) ? 30 : 1;
      CMD_REF:  return (intent[r] == INT_REF) ? 500 : 0;
      CMD_MRS:  return (intent[r] == INT_MRS) ? 500 : 0;
      CMD_ZQCS: return (intent[r] == INT_ZQCS) ? 500 : 0;
      CMD_ZQCL: return (intent[r] == INT_ZQCL) ? 500 : 0;
      CMD_PDE:  return (intent[r] == INT_PD) ? 500 : 0;
      CMD_SRE:  return (intent[r] == INT_SR) ? 500 : 0;
      CMD_PDX:  return (c.cyc >= stay_until[r]) ? 500 : 0;
      CMD_SRX:  return (c.cyc >= stay_until[r]) ? 500 : 0;
      default:  return 0;
    endcase
  endfunction

  // Updates the per-rank intents at the start of a cycle.
  // The DDR4 standard requires a REF between a self-refresh exit and the next entry, and in
  // 2x / 4x the extra REFs after an exit before the next ACT or column command: an intent of
  // rank r that needs one becomes a REF, unless a pending plant of that rule needs the state
  // (SRE_REF an SRE with no REF since the exit, SRX_REF an exit with REFs owed). Applied to
  // every intent in every cycle, so an intent stays reachable when the plant has ended.
  local function void keep_reachable(int unsigned r);
    if (intent[r] == INT_SR && !ref_since_srx[r] && plant_rule != RULE_SRE_REF) begin
      intent[r] = INT_REF;
    end
    if (extra_owed[r] != 0 && plant_rule != RULE_SRX_REF && !pd[r] && !sr[r]) begin
      intent[r] = INT_REF;
    end
  endfunction

  local function void intents(longint cyc);
    for (int unsigned r = 0; r < num_ranks; r++) begin
      keep_reachable(r);
      if (!usable(r) || intent[r] != INT_NONE || pd[r] || sr[r] || no_maint) continue;
      if (plant_rule != 0 && chance(20)) begin
        // A pending plant that needs a rank state gets it sooner.
        case (plant_rule)
          RULE_TRFC:                                         intent[r] = INT_REF;
          RULE_TMRD, RULE_TMOD:                              intent[r] = INT_MRS;
          RULE_TZQ:                                          intent[r] = INT_ZQCS;
          RULE_TXS, RULE_SR_STATE, RULE_SRE_REF, RULE_SRX_REF, RULE_TXSDLL: intent[r] = INT_SR;
          RULE_TXP, RULE_PD_STATE, RULE_TCKE, RULE_PDEN:     intent[r] = INT_PD;
          default:                                           ;
        endcase
      end
      if (boost != INT_NONE && chance(20)) intent[r] = boost;
      if (intent[r] == INT_NONE && chance(4)) begin
        case (urand(
            0, 19
        ))
          0, 1, 2, 3, 4, 5: intent[r] = INT_REF;
          6, 7:             intent[r] = INT_MRS;
          8, 9:             intent[r] = INT_ZQCS;
          10:               intent[r] = INT_ZQCL;
          11, 12, 13, 14:   intent[r] = INT_PD;
          15, 16:           intent[r] = INT_SR;
          default:          intent[r] = INT_REF;
        endcase
      end
      // A pending SRX_REF plant needs a REF count at the entry that is not a multiple of the
      // mode: one more REF first when it is.
      if (intent[r] == INT_SR && plant_rule == RULE_SRX_REF && cfg.fgr_mode > 1 &&
          ref_cnt[r] % cfg.fgr_mode == 0) begin
        intent[r] = INT_REF;
      end
      keep_reachable(r);
    end
    if (cyc >= focus_until) begin
      focus       = urand(0, num_ranks - 1);
      focus_until = cyc + urand(20, 120);
    end
  endfunction

  // Marks an intent done when its command took effect.
  function void done(ard_cim_tb_cmd c);
    int unsigned r = c.rank;
    if (r >= MAX_RANKS) return;
    case (c.cmd)
      CMD_REF:  if (intent[r] == INT_REF) intent[r] = INT_NONE;
      CMD_MRS:  if (intent[r] == INT_MRS) intent[r] = INT_NONE;
      CMD_ZQCS: if (intent[r] == INT_ZQCS) intent[r] = INT_NONE;
      CMD_ZQCL: if (intent[r] == INT_ZQCL) intent[r] = INT_NONE;
      CMD_PDE: begin
        if (intent[r] == INT_PD) intent[r] = INT_NONE;
        stay_until[r] = c.cyc + urand(2, 30);
      end
      CMD_SRE: begin
        if (intent[r] == INT_SR) intent[r] = INT_NONE;
        stay_until[r] = c.cyc + urand(8, 80);
      end
      default: ;
    endcase
  endfunction

  // Ends every intent (recovery, or before a section that needs idle ranks).
  function void drop_intents();
    for (int r = 0; r < MAX_RANKS; r++) intent[r] = INT_NONE;
  endfunction

  function bit is_legal(ard_cim_tb_cmd c);
    int unsigned rules[$];
    longint      short[$];
    judge(c, rules, short);
    return rules.size() == 0;
  endfunction

  // Ranks whose candidates are looked at this cycle: the focus rank and one other.
  local function void pick_ranks(ref int unsigned rs[$]);
    int unsigned o;
    rs.delete();
    if (usable(focus)) rs.push_back(focus);
    o = urand(0, num_ranks - 1);
    if (o != focus && usable(o)) rs.push_back(o);
    // Ranks in power-down or self-refresh must be able to leave.
    for (int unsigned r = 0; r < num_ranks; r++) begin
      if ((pd[r] || sr[r]) && usable(r) && r != focus && r != o) rs.push_back(r);
    end
  endfunction

  // Legal traffic of one cycle: row and col (null when none), on different phases. The
  // commands are judged in phase order, the later one with the earlier one applied, and are
  // not applied here (the testbench applies what the monitor lets pass).
  function void legal_cycle(longint cyc, output ard_cim_tb_cmd row, output ard_cim_tb_cmd col,
                            input bit allow_row = 1'b1, input bit allow_col = 1'b1);
    ard_cim_tb_cmd q[$];
    ard_cim_tb_cmd pick;
    ard_cim_tb_cmd first;
    int unsigned   rs[$];
    int unsigned   w[$];
    int unsigned   tot;
    int unsigned   x;
    int unsigned   ph;
    bit            row_first;
    ard_cim_tb_gen snap;
    row = null;
    col = null;
    intents(cyc);
    pick_ranks(rs);
    row_first = chance(500);
    for (int pass = 0; pass < 2; pass++) begin
      bit want_row;
      want_row = (pass == 0) == row_first;
      if (want_row && (!allow_row || !chance(600))) continue;
      if (!want_row && (!allow_col || !chance(750))) continue;
      first = want_row ? col : row;
      q.delete();
      w.delete();
      tot = 0;
      // A second command goes on a later phase than the first (judged after it).
      for (int p = 0; p < 4; p++) begin
        ph = p;
        if (first != null && ph <= first.phase) continue;
        foreach (rs[i]) begin
          if (want_row) row_cands(rs[i], cyc, ph, q, 1'b0);
          else col_cands(rs[i], cyc, ph, q, 1'b0);
        end
      end
      if (first != null) begin
        snap = new this;
        apply(first);
      end
      foreach (q[i]) begin
        x = is_legal(q[i]) ? (want_row ? row_weight(q[i]) : 10) : 0;
        w.push_back(x);
        tot += x;
      end
      if (first != null) restore(snap);
      if (tot == 0) continue;
      x = urand(0, tot - 1);
      pick = null;
      foreach (q[i]) begin
        if (x < w[i]) begin
          pick = q[i];
          break;
        end
        x -= w[i];
      end
      if (want_row) row = pick;
      else col = pick;
    end
  endfunction

  // Copies the state of a snapshot back (after a trial application).
  function void restore(ard_cim_tb_gen s);
    open     = s.open;
    orow     = s.orow;
    t_act    = s.t_act;
    t_pre    = s.t_pre;
    t_rd     = s.t_rd;
    t_wr     = s.t_wr;
    ap_until = s.ap_until;
    ap_wr    = s.ap_wr;
    t_act_bg = s.t_act_bg;
    t_act_rk = s.t_act_rk;
    for (int r = 0; r < MAX_RANKS; r++) faw_q[r] = s.faw_q[r];
    t_rdc_bg = s.t_rdc_bg;
    t_wrc_bg = s.t_wrc_bg;
    t_wrc_rk = s.t_wrc_rk;
    t_rdc_rk = s.t_rdc_rk;
    t_rd_any = s.t_rd_any;
    t_ref    = s.t_ref;
    t_mrs    = s.t_mrs;
    zq_end   = s.zq_end;
    xp_end   = s.xp_end;
    xs_end   = s.xs_end;
    dll_end  = s.dll_end;
    t_cke    = s.t_cke;
    pd       = s.pd;
    sr       = s.sr;
    ref_since_srx = s.ref_since_srx;
    ref_cnt  = s.ref_cnt;
    extra_owed = s.extra_owed;
    b_s      = s.b_s;
    b_e      = s.b_e;
    b_wr     = s.b_wr;
    b_rank   = s.b_rank;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Planted violations
  // -------------------------------------------------------------------------------------------
  function void plant(int unsigned rule, longint cyc);
    plant_rule  = rule;
    plant_since = cyc;
  endfunction

  function bit plant_pending();
    return plant_rule != 0;
  endfunction

  // Timing rules are planted short by 1..kmax nCK; the state rules coded after them (pair, MPR
  // mode, the REFs around self-refresh) have no shortfall.
  local function bit is_timing(int unsigned rule);
    return rule >= RULE_TRCD && rule != RULE_BUS && rule != RULE_PAIR && rule != RULE_MPR &&
           rule != RULE_SRE_REF && rule != RULE_SRX_REF;
  endfunction

  // One planted command for the pending rule in this cycle, or null. A candidate qualifies when
  // the rule is among its violations (a timing rule short by 1..kmax nCK); one that violates
  // nothing else is taken first, others only after 300 cycles without one.
  function ard_cim_tb_cmd plant_cycle(longint cyc);
    ard_cim_tb_cmd q[$];
    ard_cim_tb_cmd best;
    int unsigned   rules[$];
    longint        short[$];
    int unsigned   rs[$];
    bit            rowk;
    bit            colk;
    int            hit;
    ard_cim_tb_cmd singles[$];
    ard_cim_tb_cmd multis[$];
    if (plant_rule == 0) return null;
    intents(cyc);
    rowk = plant_rule != RULE_COL_CLOSED && plant_rule != RULE_COL_ROW &&
           plant_rule != RULE_TRCD && plant_rule != RULE_TCCD_S && plant_rule != RULE_TCCD_L &&
           plant_rule != RULE_TWTR_S && plant_rule != RULE_TWTR_L && plant_rule != RULE_BUS;
    colk = !rowk || plant_rule == RULE_PD_STATE || plant_rule == RULE_SR_STATE ||
           plant_rule == RULE_TRFC || plant_rule == RULE_TXP || plant_rule == RULE_TXS ||
           plant_rule == RULE_TZQ || plant_rule == RULE_TMOD || plant_rule == RULE_GEAR_DOWN ||
           plant_rule == RULE_TWR || plant_rule == RULE_SRX_REF;
    // tXSDLL holds reads only.
    if (plant_rule == RULE_TXSDLL) begin
      rowk = 1'b0;
      colk = 1'b1;
    end
    for (int unsigned r = 0; r < num_ranks; r++) if (usable(r)) rs.push_back(r);
    for (int p = 0; p < 4; p++) begin
      foreach (rs[i]) begin
        if (rowk) row_cands(rs[i], cyc, p, q, 1'b1);
        if (colk) col_cands(rs[i], cyc, p, q, 1'b1);
      end
    end
    singles.delete();
    multis.delete();
    foreach (q[i]) begin
      judge(q[i], rules, short);
      hit = -1;
      foreach (rules[j]) if (rules[j] == plant_rule) hit = j;
      if (hit < 0) continue;
      if (is_timing(plant_rule) && (short[hit] < 1 || short[hit] > kmax)) continue;
      if (plant_rule == RULE_BUS && short[hit] > kmax) continue;
      // A generator-only restriction (code 0) makes the verdict unclear: skip.
      foreach (rules[j]) if (rules[j] == RULE_NONE) hit = -1;
      if (hit < 0) continue;
      q[i].plant_rule  = plant_rule;
      q[i].plant_short = int'(short[hit]);
      if (rules.size() == 1) singles.push_back(q[i]);
      else multis.push_back(q[i]);
    end
    best = null;
    if (singles.size() > 0) best = singles[urand(0, singles.size()-1)];
    else if (multis.size() > 0 && cyc - plant_since > 300) best = multis[urand(0, multis.size()-1)];
    if (best != null) plant_rule = 0;
    return best;
  endfunction

endclass
