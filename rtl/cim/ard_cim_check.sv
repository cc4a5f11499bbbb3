// ard_cim_check: the checks and the blocking of the command integrity monitor.
// Function: checks the row and the column command of this cycle against the registered shadow
// state (ard_cim_state) and against each other (in phase order: the later command sees the
// earlier one as issued only if the earlier one is not blocked), reports the first violated
// rule of each (doc/units/cim.rst, "Rules"), and with blocking on clears the valid of a
// violating command. A column command on the phase of a row command is not on the bus (the
// row command takes the phase in ard_dfi_cmd): o_col_bus is the column command as the DRAM
// gets it, for the shadow state. A rank in MPR mode takes only MRS, REF and the DFI
// sequencer's MPR read (i_col_seq) with every bank closed.
// Latency: combinational (compares against registered state and a multiplexer per command).
// Handshakes: none.
module ard_cim_check
  import ard_pkg::*;
  import ard_cim_regs_pkg::*;
  import ard_cim_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  // Settings
  input  logic                                    i_check_en,
  input  logic                                    i_block_en,
  input  logic                                    i_pre_idle_en,   // flag PRE to an idle bank
  input  logic     [MAX_RANKS-1:0]                i_rank_en,
  // verilator lint_off UNUSEDSIGNAL
  // (the checks compare with the counters; only the same-cycle pair rules read delays)
  input  cim_dly_t                                i_dly,
  // verilator lint_on UNUSEDSIGNAL
  // Shadow state (registered)
  input  bank_st_t [CFG.NUM_GBANKS-1:0]           i_bank,
  input  bg_st_t   [CFG.NUM_RANKS-1:0][NUM_BG-1:0] i_bg,
  input  rank_st_t [CFG.NUM_RANKS-1:0]            i_rank,
  // Commands to check
  input  row_cmd_t                                i_row,
  input  col_cmd_t                                i_col,
  input  logic                                    i_col_seq,       // i_col: the MPR read
  // Results
  output logic                                    o_row_viol,
  output rule_t                                   o_row_rule,
  output logic                                    o_col_viol,
  output rule_t                                   o_col_rule,
  output row_cmd_t                                o_row,           // valid: not blocked
  output col_cmd_t                                o_col,           // valid: not blocked
  output col_cmd_t                                o_col_bus        // valid: on the bus
);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_cim_check: unsupported configuration");
  end

  localparam int unsigned NR = CFG.NUM_RANKS;
  localparam int unsigned NB = CFG.NUM_GBANKS;
  localparam int unsigned BIDX_W = $clog2(NB);

  // ---------------------------------------------------------------------------------------------
  // Selection of the state of each command's rank, bank group and bank
  // ---------------------------------------------------------------------------------------------
  logic                      row_rank_ok;
  logic                      col_rank_ok;
  logic [BIDX_W-1:0]         row_bidx;
  logic [BIDX_W-1:0]         col_bidx;
  // verilator lint_off UNUSEDSIGNAL
  // (each command reads the fields of the state that its rules need)
  bank_st_t                  rb;
  bank_st_t                  cb;
  bg_st_t                    rg;
  bg_st_t                    cg;
  rank_st_t                  rr;
  rank_st_t                  cr;
  // verilator lint_on UNUSEDSIGNAL
  logic [PHASE_W-1:0]        rp;
  logic [PHASE_W-1:0]        cp;

  // verilator lint_off UNUSEDSIGNAL
  // (with fewer than four ranks the upper rank bits select no bank: the rank check flags them)
  function automatic logic [BIDX_W-1:0] bidx_of(
      input logic [RANK_W-1:0] rank, input logic [BG_W-1:0] bg, input logic [BA_W-1:0] ba);
    logic [GBANK_W-1:0] g;
    g = {rank, bg, ba};
    return g[BIDX_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    row_rank_ok = 1'b0;
    col_rank_ok = 1'b0;
    rr          = i_rank[0];
    cr          = i_rank[0];
    rg          = i_bg[0][0];
    cg          = i_bg[0][0];
    for (int r = 0; r < NR; r++) begin
      if (i_row.rank == RANK_W'(r)) begin
        row_rank_ok = i_rank_en[r];
        rr          = i_rank[r];
        rg          = i_bg[r][i_row.bg];
      end
      if (i_col.addr.rank == RANK_W'(r)) begin
        col_rank_ok = i_rank_en[r];
        cr          = i_rank[r];
        cg          = i_bg[r][i_col.addr.bg];
      end
    end
    row_bidx = bidx_of(i_row.rank, i_row.bg, i_row.ba);
    col_bidx = bidx_of(i_col.addr.rank, i_col.addr.bg, i_col.addr.ba);
    rb       = i_bank[row_bidx];
    cb       = i_bank[col_bidx];
    rp       = i_row.phase;
    cp       = i_col.phase;
  end

  // Per-phase verdicts at the commands' phases: every bank's bits are selected by the phase
  // first (one multiplexer per command, not per bank), then by the bank.
  function automatic logic at(input busy_t busy, input logic [PHASE_W-1:0] phase);
    return busy[phase];
  endfunction

  logic [NB-1:0] b_act_rc;   // ACT too early for tRC
  logic [NB-1:0] b_act_rp;   // ACT too early for tRP
  logic [NB-1:0] b_ras;      // PRE of an open bank too early for tRAS
  logic [NB-1:0] b_wr;       // ... for tWR
  logic [NB-1:0] b_rtp;      // ... for tRTP
  logic          prea_ras_bad;
  logic          prea_twr_bad;
  logic          prea_rtp_bad;
  logic          prea_twr_xcol;  // prea_twr_bad without the column command's bank
  logic          prea_rtp_xcol;

  always_comb begin
    prea_ras_bad  = 1'b0;
    prea_twr_bad  = 1'b0;
    prea_rtp_bad  = 1'b0;
    prea_twr_xcol = 1'b0;
    prea_rtp_xcol = 1'b0;
    for (int b = 0; b < NB; b++) begin
      b_act_rc[b] = at(i_bank[b].act_rc, rp);
      b_act_rp[b] = at(i_bank[b].act_rp, rp);
      // A bank closed by RDA/WRA is still in its access period until the auto-precharge
      // starts (DDR4 SDRAM standard: a PRE is allowed to an idle bank or one whose row is
      // already precharging). The auto-precharge of an RDA starts at the later of AL + tRTP
      // after it and ACT + tRAS, that of a WRA at the later of its write recovery end and
      // ACT + tRAS: a PRE before that start is early by tRTP (tWR) or tRAS. The write recovery
      // of a WR before an RDA does not delay the RDA's auto-precharge (an RDA inside it is a
      // tWR violation of the RDA), so a PRE after the start is no violation.
      b_ras[b]    = (i_bank[b].open || i_bank[b].ap) && at(i_bank[b].ras, rp);
      b_wr[b]     = (i_bank[b].open || (i_bank[b].ap && !i_bank[b].ap_rd)) &&
                    at(i_bank[b].wr, rp);
      b_rtp[b]    = (i_bank[b].open || (i_bank[b].ap && i_bank[b].ap_rd)) &&
                    at(i_bank[b].rtp, rp);
      if ((b / BANKS_PER_RANK) == int'(i_row.rank)) begin
        prea_ras_bad |= b_ras[b];
        prea_twr_bad |= b_wr[b];
        prea_rtp_bad |= b_rtp[b];
        if (col_bidx != BIDX_W'(b)) begin
          prea_twr_xcol |= b_wr[b];
          prea_rtp_xcol |= b_rtp[b];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Row command against the shadow state. Priority of the reported rule (doc/units/cim.rst,
  // "Rule priority"): slot and rank, power state, bank state, then the timing rules from the
  // rank-wide ones to the bank's own. Every reported rule is one the command violates.
  // ---------------------------------------------------------------------------------------------
  logic  r_act;
  logic  r_pre;
  logic  r_prea;
  logic  r_idle_cmd;  // REF, MRS, ZQCS, ZQCL, SRE: rank idle and tRP after precharge
  logic  r_cke_cmd;   // PDE, PDX, SRE, SRX
  logic  r_exit;      // PDX, SRX
  logic  r_mod_cmd;   // every command but MRS, PDX, SRX waits for tMOD
  logic  r_code_ok;
  logic  r_mpr_ok;    // allowed in MPR mode: MRS, REF
  logic  row_early_viol;  // every rule of the row command before tWR and tRTP
  rule_t row_early_rule;
  logic  row_base_viol;   // against the shadow state alone
  rule_t row_base_rule;
  logic  row_ap_viol;     // after an issued RDA/WRA of this cycle that the precharge covers
  rule_t row_ap_rule;

  always_comb begin
    r_act      = (i_row.cmd == CMD_ACT);
    r_pre      = (i_row.cmd == CMD_PRE);
    r_prea     = (i_row.cmd == CMD_PREA);
    r_idle_cmd = (i_row.cmd == CMD_REF) || (i_row.cmd == CMD_MRS) ||
                 (i_row.cmd == CMD_ZQCS) || (i_row.cmd == CMD_ZQCL) || (i_row.cmd == CMD_SRE);
    r_cke_cmd  = (i_row.cmd == CMD_PDE) || (i_row.cmd == CMD_PDX) ||
                 (i_row.cmd == CMD_SRE) || (i_row.cmd == CMD_SRX);
    r_exit     = (i_row.cmd == CMD_PDX) || (i_row.cmd == CMD_SRX);
    // tMOD: every command but MRS, PDX and SRX (PDE too: the standard's tMRSPDEN is tMOD).
    r_mod_cmd  = !r_exit && (i_row.cmd != CMD_MRS);
    r_code_ok  = !is_col_cmd(i_row.cmd) && (i_row.cmd != CMD_NOP);
    r_mpr_ok   = (i_row.cmd == CMD_MRS) || (i_row.cmd == CMD_REF);
  end

  always_comb begin
    row_early_viol = 1'b1;
    row_early_rule = RULE_NONE;
    if (!r_code_ok) begin
      row_early_rule = RULE_CMD_CODE;
    end else if (!row_rank_ok) begin
      row_early_rule = RULE_RANK_EN;
    end else if (i_dly.gear_down && rp[0]) begin
      row_early_rule = RULE_GEAR_DOWN;
    end else if ((rr.sr && (i_row.cmd != CMD_SRX)) ||
                 (!rr.sr && !rr.pd && (i_row.cmd == CMD_SRX))) begin
      // An SRX in power-down is a command in power-down (the next rule).
      row_early_rule = RULE_SR_STATE;
    end else if ((rr.pd && (i_row.cmd != CMD_PDX)) || (!rr.pd && (i_row.cmd == CMD_PDX))) begin
      row_early_rule = RULE_PD_STATE;
    end else if (rr.mpr && !r_mpr_ok) begin
      row_early_rule = RULE_MPR;
    end else if (r_act && rb.open) begin
      row_early_rule = RULE_ACT_OPEN;
    end else if (r_idle_cmd && rr.open_any) begin
      row_early_rule = RULE_IDLE_OPEN;
    end else if (r_pre && !rb.open && i_pre_idle_en) begin
      row_early_rule = RULE_PRE_IDLE;
    end else if ((i_row.cmd == CMD_SRE) && rr.sre_ref) begin
      row_early_rule = RULE_SRE_REF;
    end else if (r_act && rr.srx_ref) begin
      row_early_rule = RULE_SRX_REF;
    end else if (r_cke_cmd && at(rr.cke, rp)) begin
      row_early_rule = RULE_TCKE;
    end else if (!r_exit && at(rr.rfc, rp)) begin
      row_early_rule = RULE_TRFC;
    end else if (!r_exit && (i_row.cmd != CMD_PDE) && at(rr.xs, rp)) begin
      row_early_rule = RULE_TXS;
    end else if (!r_exit && (i_row.cmd != CMD_PDE) && at(rr.xp, rp)) begin
      row_early_rule = RULE_TXP;
    end else if (!r_exit && (i_row.cmd != CMD_PDE) && at(rr.zq, rp)) begin
      row_early_rule = RULE_TZQ;
    end else if ((i_row.cmd == CMD_MRS) && at(rr.mrd, rp)) begin
      row_early_rule = RULE_TMRD;
    end else if (r_mod_cmd && at(rr.mod, rp)) begin
      row_early_rule = RULE_TMOD;
    end else if ((i_row.cmd == CMD_PDE) && (at(rr.pden_rd, rp) || at(rr.pden_wr, rp))) begin
      row_early_rule = RULE_PDEN;
    end else if (r_idle_cmd && at(rr.idle, rp)) begin
      row_early_rule = RULE_TRP;
    end else if (r_act && b_act_rc[row_bidx]) begin
      row_early_rule = RULE_TRC;
    end else if (r_act && b_act_rp[row_bidx]) begin
      row_early_rule = RULE_TRP;
    end else if (r_act && at(rg.act, rp)) begin
      row_early_rule = RULE_TRRD_L;
    end else if (r_act && at(rr.act, rp)) begin
      row_early_rule = RULE_TRRD_S;
    end else if (r_act && at(rr.faw, rp)) begin
      row_early_rule = RULE_TFAW;
    end else if ((r_pre && b_ras[row_bidx]) || (r_prea && prea_ras_bad)) begin
      row_early_rule = RULE_TRAS;
    end else begin
      row_early_viol = 1'b0;
    end
    if (!i_row.valid) begin
      row_early_viol = 1'b0;
      row_early_rule = RULE_NONE;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Column command against the shadow state, and the pair of one cycle. Only the bank part of
  // its rule list (pair rule, bank state, row, tRCD) depends on the row command of the cycle,
  // and only when the row command comes first and is issued. The bank part is formed twice in
  // parallel, without a row command before the column command (solo) and with an issued one
  // (seq); the row command's verdict selects at the end, so the row check and the column check
  // are not in series. The row pair rule reads the solo verdict: when the column command comes
  // first, no row command precedes it.
  // ---------------------------------------------------------------------------------------------
  logic  same_rank;
  logic  same_bank;
  logic  row_first;
  logic  col_first;
  logic  same_phase;
  logic  row_pass_first;  // the row command comes first and is issued
  logic  col_pass_first;  // the column command comes first and is issued
  logic  c_rd;
  logic  c_code_ok;
  logic  col_head_viol;   // slot, rank, gear-down, phase, power state
  rule_t col_head_rule;
  logic  c_rda;
  logic  c_ap;            // RDA or WRA
  logic  col_tail_viol;   // rank, bank group and bus timing, the RDA's write recovery
  rule_t col_tail_rule;
  logic  col_solo_viol;   // bank part, no issued row command before the column command
  rule_t col_solo_rule;
  logic  col_seq_viol;    // bank part, the row command of this cycle before it and issued
  rule_t col_seq_rule;
  logic  col_bank_viol;
  rule_t col_bank_rule;
  logic  col_alone_viol;  // the whole column check without an issued row command before it
  logic  col_base_viol;
  rule_t col_base_rule;
  logic  col_viol;
  rule_t col_rule;
  logic  row_pair_viol;
  rule_t row_pair_rule;

  always_comb begin
    same_rank  = (i_row.rank == i_col.addr.rank);
    same_bank  = same_rank && (i_row.bg == i_col.addr.bg) && (i_row.ba == i_col.addr.ba);
    row_first  = i_row.valid && i_col.valid && (rp < cp);
    col_first  = i_row.valid && i_col.valid && (cp < rp);
    same_phase = i_row.valid && i_col.valid && (rp == cp);
    c_rd       = is_rd_cmd(i_col.cmd);
    c_rda      = (i_col.cmd == CMD_RDA);
    c_ap       = (i_col.cmd == CMD_RDA) || (i_col.cmd == CMD_WRA);
    c_code_ok  = is_col_cmd(i_col.cmd);
    // The first command of a pair sees only the shadow state, so its base result is final.
    row_pass_first = row_first && !(i_check_en && i_block_en && row_base_viol);
  end

  always_comb begin
    col_head_viol = 1'b1;
    col_head_rule = RULE_NONE;
    if (!c_code_ok) begin
      col_head_rule = RULE_CMD_CODE;
    end else if (!col_rank_ok) begin
      col_head_rule = RULE_RANK_EN;
    end else if (i_dly.gear_down && cp[0]) begin
      col_head_rule = RULE_GEAR_DOWN;
    end else if (same_phase) begin
      col_head_rule = RULE_SAME_PHASE;
    end else if (cr.sr) begin
      col_head_rule = RULE_SR_STATE;
    end else if (cr.pd) begin
      col_head_rule = RULE_PD_STATE;
    end else begin
      col_head_viol = 1'b0;
    end
  end

  // Bank part: the row compares of both versions are formed beside each other.
  logic s_act;       // seq: the row command opens the column command's bank
  logic s_pre;       // seq: the row command precharges it
  logic s_rank;      // seq: the row command is a rank command of the same rank
  logic row_eq_sh;   // the line's row is the shadow open row
  logic row_eq_act;  // the line's row is the row of this cycle's ACT
  logic rcd_pair;    // the ACT of this cycle is less than tRCD - AL before the column command
  logic mpr_bad;     // MPR mode: not the sequencer's read, or a bank open

  always_comb begin
    s_act      = same_bank && (i_row.cmd == CMD_ACT);
    s_pre      = same_bank && (i_row.cmd == CMD_PRE);
    s_rank     = same_rank && (i_row.cmd != CMD_ACT) && (i_row.cmd != CMD_PRE);
    row_eq_sh  = (cb.row == i_col.addr.row);
    row_eq_act = (i_row.row == i_col.addr.row);
    rcd_pair   = (i_dly.rcd > nck_t'(cp) - nck_t'(rp));
    // In MPR mode the standard allows RD/RDA (and MPR writes, which this controller does not
    // issue) with every bank closed; a queue read would return MPR data instead of the line.
    mpr_bad    = !c_rd || !i_col_seq || cr.open_any;
  end

  always_comb begin
    col_solo_viol = 1'b1;
    col_solo_rule = RULE_NONE;
    if (cr.mpr) begin
      if (mpr_bad) begin
        col_solo_rule = RULE_MPR;
      end else if (cr.srx_ref) begin
        col_solo_rule = RULE_SRX_REF;
      end else begin
        col_solo_viol = 1'b0;
      end
    end else if (!cb.open) begin
      col_solo_rule = RULE_COL_CLOSED;
    end else if (!row_eq_sh) begin
      col_solo_rule = RULE_COL_ROW;
    end else if (cr.srx_ref) begin
      col_solo_rule = RULE_SRX_REF;
    end else if (at(cb.rcd, cp)) begin
      col_solo_rule = RULE_TRCD;
    end else begin
      col_solo_viol = 1'b0;
    end
  end

  always_comb begin
    col_seq_viol = 1'b1;
    col_seq_rule = RULE_NONE;
    if (cr.mpr && (mpr_bad || s_act)) begin
      col_seq_rule = RULE_MPR;
    end else if (s_rank) begin
      col_seq_rule = RULE_PAIR;
    end else if (cr.mpr && cr.srx_ref) begin
      col_seq_rule = RULE_SRX_REF;
    end else if (cr.mpr) begin
      col_seq_viol = 1'b0;
    end else if (s_pre || (!s_act && !cb.open)) begin
      col_seq_rule = RULE_COL_CLOSED;
    end else if (s_act ? !row_eq_act : !row_eq_sh) begin
      col_seq_rule = RULE_COL_ROW;
    end else if (cr.srx_ref) begin
      col_seq_rule = RULE_SRX_REF;
    end else if (s_act ? rcd_pair : at(cb.rcd, cp)) begin
      col_seq_rule = RULE_TRCD;
    end else begin
      col_seq_viol = 1'b0;
    end
  end

  always_comb begin
    col_tail_viol = 1'b1;
    col_tail_rule = RULE_NONE;
    if (at(cr.rfc, cp)) begin
      col_tail_rule = RULE_TRFC;
    end else if (at(cr.xs, cp)) begin
      col_tail_rule = RULE_TXS;
    end else if (c_rd && at(cr.xsdll, cp)) begin
      col_tail_rule = RULE_TXSDLL;
    end else if (at(cr.xp, cp)) begin
      col_tail_rule = RULE_TXP;
    end else if (at(cr.zq, cp)) begin
      col_tail_rule = RULE_TZQ;
    end else if (at(cr.mod, cp)) begin
      col_tail_rule = RULE_TMOD;
    end else if (c_rda && !cr.mpr && at(cb.wr_rda, cp)) begin
      col_tail_rule = RULE_TWR;
    end else if (c_rd && at(cg.wtr, cp)) begin
      col_tail_rule = RULE_TWTR_L;
    end else if (c_rd && at(cr.wtr, cp)) begin
      col_tail_rule = RULE_TWTR_S;
    end else if (c_rd ? at(cg.ccd, cp) : at(cg.ccd_wr, cp)) begin
      col_tail_rule = RULE_TCCD_L;
    end else if (c_rd ? at(cr.ccd, cp) : at(cr.ccd_wr, cp)) begin
      col_tail_rule = RULE_TCCD_S;
    end else if (c_rd ? at(cr.bus_rd, cp) : at(cr.bus_wr, cp)) begin
      col_tail_rule = RULE_BUS;
    end else begin
      col_tail_viol = 1'b0;
    end
  end

  // Priority: head, bank part, tail (doc/units/cim.rst, "Rule priority").
  always_comb begin
    col_bank_viol  = row_pass_first ? col_seq_viol : col_solo_viol;
    col_bank_rule  = row_pass_first ? col_seq_rule : col_solo_rule;
    col_alone_viol = i_col.valid && (col_head_viol || col_solo_viol || col_tail_viol);
    col_base_viol  = i_col.valid && (col_head_viol || col_bank_viol || col_tail_viol);
    col_base_rule  = RULE_NONE;
    if (!i_col.valid) begin
      col_base_rule = RULE_NONE;
    end else if (col_head_viol) begin
      col_base_rule = col_head_rule;
    end else if (col_bank_viol) begin
      col_base_rule = col_bank_rule;
    end else if (col_tail_viol) begin
      col_base_rule = col_tail_rule;
    end
  end

  assign col_viol = col_base_viol;
  assign col_rule = col_base_rule;

  // Row command after an issued column command of the same cycle
  always_comb begin
    // col_first excludes row_pass_first, so the solo verdict is the column's own verdict here.
    col_pass_first = col_first && !(i_check_en && i_block_en && col_alone_viol);
    row_pair_viol  = 1'b0;
    row_pair_rule  = RULE_NONE;
    if (col_pass_first && same_rank && (i_row.cmd != CMD_ACT) && (i_row.cmd != CMD_PRE)) begin
      row_pair_viol = 1'b1;
      row_pair_rule = RULE_PAIR;
    end else if (col_pass_first && same_bank && (i_row.cmd == CMD_ACT)) begin
      row_pair_viol = 1'b1;
      row_pair_rule = RULE_PAIR;
    end else if (col_pass_first && same_bank && (i_row.cmd == CMD_PRE) &&
                 ((c_rd ? i_dly.rtp : i_dly.wr) > nck_t'(rp) - nck_t'(cp))) begin
      row_pair_viol = 1'b1;
      row_pair_rule = c_rd ? RULE_TRTP : RULE_TWR;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // tWR and tRTP of a PRE or PREA, against the shadow state alone (base), and after an issued
  // RDA/WRA of this cycle on an earlier phase to a bank that the precharge covers (ap): that
  // bank is then closed by the auto-precharge, as a later cycle sees it, and takes no tWR check
  // after an RDA and no tRTP check after a WRA ("Auto-precharge, write recovery and PRE to a
  // closed bank" of doc/units/cim.rst); the column command's own tRTP / tWR is the pair rule.
  // Both are formed beside each other and the column command's verdict selects at the end
  // (ap_pre), so the column check is not in series with the row check; row_pass_first reads
  // the base verdict (ap_pre needs the column command first).
  // ---------------------------------------------------------------------------------------------
  logic ap_pre;    // the column command comes first, is issued and is an RDA/WRA to a bank
                   // that the row precharge covers
  logic pre_wr0;
  logic pre_rtp0;
  logic pre_wr1;
  logic pre_rtp1;

  always_comb begin
    pre_wr0  = r_pre ? b_wr[row_bidx] : (r_prea && prea_twr_bad);
    pre_rtp0 = r_pre ? b_rtp[row_bidx] : (r_prea && prea_rtp_bad);
    pre_wr1  = r_pre ? (b_wr[row_bidx] && !c_rd) :
               (r_prea && (c_rd ? prea_twr_xcol : prea_twr_bad));
    pre_rtp1 = r_pre ? (b_rtp[row_bidx] && c_rd) :
               (r_prea && (c_rd ? prea_rtp_bad : prea_rtp_xcol));
  end

  always_comb begin
    row_base_viol = i_row.valid && (row_early_viol || pre_wr0 || pre_rtp0);
    row_base_rule = RULE_NONE;
    if (!i_row.valid) begin
      row_base_rule = RULE_NONE;
    end else if (row_early_viol) begin
      row_base_rule = row_early_rule;
    end else if (pre_wr0) begin
      row_base_rule = RULE_TWR;
    end else if (pre_rtp0) begin
      row_base_rule = RULE_TRTP;
    end
  end

  always_comb begin
    ap_pre      = col_pass_first && c_ap && ((r_pre && same_bank) || (r_prea && same_rank));
    row_ap_viol = i_row.valid && (row_early_viol || pre_wr1 || pre_rtp1);
    row_ap_rule = RULE_NONE;
    if (!i_row.valid) begin
      row_ap_rule = RULE_NONE;
    end else if (row_early_viol) begin
      row_ap_rule = row_early_rule;
    end else if (pre_wr1) begin
      row_ap_rule = RULE_TWR;
    end else if (pre_rtp1) begin
      row_ap_rule = RULE_TRTP;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Results and blocking
  // ---------------------------------------------------------------------------------------------
  logic row_blk;
  logic col_blk;

  always_comb begin
    if (ap_pre) begin
      o_row_viol = i_check_en && (row_ap_viol || row_pair_viol);
      o_row_rule = row_ap_viol ? row_ap_rule : row_pair_rule;
    end else begin
      o_row_viol = i_check_en && (row_base_viol || row_pair_viol);
      o_row_rule = row_base_viol ? row_base_rule : row_pair_rule;
    end
    o_col_viol = i_check_en && col_viol;
    o_col_rule = col_rule;
    if (!o_row_viol) begin
      o_row_rule = RULE_NONE;
    end
    if (!o_col_viol) begin
      o_col_rule = RULE_NONE;
    end
    row_blk         = i_block_en && o_row_viol;
    col_blk         = i_block_en && o_col_viol;
    o_row           = i_row;
    o_row.valid     = i_row.valid && !row_blk;
    o_col           = i_col;
    o_col.valid     = i_col.valid && !col_blk;
    o_col_bus       = o_col;
    o_col_bus.valid = o_col.valid && !(o_row.valid && (rp == cp));
  end

endmodule
