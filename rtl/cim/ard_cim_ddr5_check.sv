// ard_cim_ddr5_check: the DDR5 checks and the blocking of the command integrity monitor (one
// subchannel).
// Function: checks the row-slot and the column-slot command of this cycle against the
// registered shadow state (ard_cim_ddr5_state) and against each other in phase order (the
// later command sees the earlier one as issued only if the earlier one is not blocked),
// reports the first violated rule of each in the priority of doc/units/cim_ddr5.rst ("Rule
// priority"), and with blocking on clears the valid of a violating command (a deselect on its
// phases). Each command's rule list is formed twice in parallel: against the shadow state
// alone and as seen after an issued earlier command of the other slot; the other command's
// shadow-state verdict selects between them as the last step, so the two checks are side by
// side, not in series.
// Latency: combinational (per-phase verdict selects, a multiplexer over the banks and a
// priority encoder per command, then the final select).
// Handshakes: none.
module ard_cim_ddr5_check
  import ard_cim_pkg::*;
  import ard_ddr5_pkg::*;
  import ard_ddr5_cmd_pkg::*;
  import ard_cim_ddr5_pkg::*;
#(
  parameter ddr5_cfg_t CFG = CFG_SERVER_DDR5
) (
  // Settings
  input  logic                                             i_check_en,
  input  logic                                             i_block_en,
  input  logic      [CFG.NUM_RANKS-1:0]                    i_rank_en,
  // verilator lint_off UNUSEDSIGNAL
  // (the checks read the counters' verdicts; only the same-cycle pair rules read delays)
  input  cim5_dly_t                                        i_dly,
  // Shadow state (registered)
  input  bank5_st_t [CFG.NUM_RANKS*CFG.BANKS_PER_RANK-1:0] i_bank,
  input  bg5_st_t   [CFG.NUM_RANKS-1:0][CFG.NUM_BG-1:0]    i_bg,
  input  rank5_st_t [CFG.NUM_RANKS-1:0]                    i_rank,
  input  logic                                             i_ph0_busy,
  // Commands to check
  input  d5_row_cmd_t                                      i_row,
  input  d5_col_cmd_t                                      i_col,
  // verilator lint_on UNUSEDSIGNAL
  // Results
  output logic                                             o_row_viol,
  output rule5_t                                           o_row_rule,
  output logic                                             o_col_viol,
  output rule5_t                                           o_col_rule,
  output d5_row_cmd_t                                      o_row,  // valid: not blocked
  output d5_col_cmd_t                                      o_col   // valid: not blocked
);

  if (!ddr5_cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_cim_ddr5_check: unsupported configuration");
  end

  localparam int unsigned NR = CFG.NUM_RANKS;
  localparam int unsigned BPR = CFG.BANKS_PER_RANK;
  localparam int unsigned BPG = CFG.BANKS_PER_BG;
  localparam int unsigned NB = NR * BPR;
  localparam int unsigned BIDX_W = $clog2(NB);
  localparam int unsigned GIDX_W = D5_RANK_W + D5_BG_W + D5_BA_W;
  localparam int unsigned NUM_VER = 2;  // version 0: shadow state alone; 1: after the other

  if ((BPR != (1 << (D5_BG_W + D5_BA_W))) || (NR > (1 << D5_RANK_W))) begin : g_idx_check
    $error("ard_cim_ddr5_check: the bank index {rank, bg, ba} does not fit the configuration");
  end

  // ---------------------------------------------------------------------------------------------
  // Selection of the state of each command's rank, bank group and bank
  // ---------------------------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // (the upper bits of the global index name no bank with fewer ranks: the rank rule flags
  // them; each command reads the fields of the state that its rules need)
  function automatic logic [BIDX_W-1:0] bidx_of(
      input logic [D5_RANK_W-1:0] rank, input logic [D5_BG_W-1:0] bg, input logic [D5_BA_W-1:0] ba);
    logic [GIDX_W-1:0] g;
    g = {rank, bg, ba};
    return g[BIDX_W-1:0];
  endfunction

  logic              row_rank_ok;
  logic              col_rank_ok;
  logic [BIDX_W-1:0] row_bidx;
  logic [BIDX_W-1:0] col_bidx;
  bank5_st_t         rb;
  bank5_st_t         cb;
  bg5_st_t           rg;
  bg5_st_t           cg;
  rank5_st_t         rr;
  rank5_st_t         cr;
  // verilator lint_on UNUSEDSIGNAL
  logic [D5_PHASE_W-1:0] rp;
  logic [D5_PHASE_W-1:0] cp;

  always_comb begin
    row_rank_ok = 1'b0;
    col_rank_ok = 1'b0;
    rr          = i_rank[0];
    cr          = i_rank[0];
    rg          = i_bg[0][0];
    cg          = i_bg[0][0];
    for (int r = 0; r < NR; r++) begin
      if (i_row.rank == D5_RANK_W'(r)) begin
        row_rank_ok = i_rank_en[r];
        rr          = i_rank[r];
        rg          = i_bg[r][i_row.bg];
      end
      if (i_col.rank == D5_RANK_W'(r)) begin
        col_rank_ok = i_rank_en[r];
        cr          = i_rank[r];
        cg          = i_bg[r][i_col.bg];
      end
    end
    row_bidx = bidx_of(i_row.rank, i_row.bg, i_row.ba);
    col_bidx = bidx_of(i_col.rank, i_col.bg, i_col.ba);
    rb       = i_bank[row_bidx];
    cb       = i_bank[col_bidx];
    rp       = i_row.phase;
    cp       = i_col.phase;
  end

  function automatic logic at(input busy_t busy, input logic [D5_PHASE_W-1:0] phase);
    return busy[phase];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Precharge of the banks a row command covers: per-bank verdicts at the row phase, then the
  // OR over the covered banks (PREpb: its bank; PREab: the rank; PREsb: bank BA of every
  // group). A bank closed by RDA/WRA is in its access period until the auto-precharge starts:
  // a precharge before that is early by tRAS, tRTP (RDA) or tWR (WRA). A bank closed by an RDA
  // takes no tWR check (the write recovery of an earlier WR does not delay the RDA's
  // auto-precharge; an RDA inside it is flagged itself), one closed by a WRA no tRTP check
  // (doc/units/cim.rst, "Auto-precharge, write recovery and PRE to a closed bank"). The _xcol
  // terms leave out the column command's bank, for a precharge after an issued RDA/WRA of the
  // same cycle, which closes that bank before the precharge as a later cycle sees it.
  // ---------------------------------------------------------------------------------------------
  logic [NB-1:0] pre_cover;
  logic [NB-1:0] col_bank;     // one-hot: the column command's bank
  logic [NB-1:0] b_ras;
  logic [NB-1:0] b_wr;
  logic [NB-1:0] b_rtp;
  logic          pre_ras_bad;
  logic          pre_wr_bad;
  logic          pre_rtp_bad;
  logic          pre_wr_xcol;  // pre_wr_bad without the column command's bank
  logic          pre_rtp_xcol;
  logic          col_covered;  // the column command's bank is covered by the row precharge

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      pre_cover[b] = (((i_row.cmd == D5_PREPB) && (row_bidx == BIDX_W'(b))) ||
                  ((i_row.cmd == D5_PREAB) && (int'(i_row.rank) == (b / BPR))) ||
                  ((i_row.cmd == D5_PRESB) && (int'(i_row.rank) == (b / BPR)) &&
                   (int'(i_row.ba) == (b % BPG))));
      col_bank[b] = (col_bidx == BIDX_W'(b));
      b_ras[b] = (i_bank[b].open || i_bank[b].ap) && at(i_bank[b].ras, rp);
      b_wr[b]  = (i_bank[b].open || (i_bank[b].ap && !i_bank[b].ap_rd)) && at(i_bank[b].wr, rp);
      b_rtp[b] = (i_bank[b].open || (i_bank[b].ap && i_bank[b].ap_rd)) && at(i_bank[b].rtp, rp);
    end
    pre_ras_bad  = |(pre_cover & b_ras);
    pre_wr_bad   = |(pre_cover & b_wr);
    pre_rtp_bad  = |(pre_cover & b_rtp);
    pre_wr_xcol  = |(pre_cover & b_wr & ~col_bank);
    pre_rtp_xcol = |(pre_cover & b_rtp & ~col_bank);
    col_covered  = pre_cover[col_bidx] && col_rank_ok;
  end

  // ---------------------------------------------------------------------------------------------
  // Pair terms of one cycle
  // ---------------------------------------------------------------------------------------------
  logic  both;
  logic  row_first;
  logic  col_first;
  logic  same_phase;
  logic  same_rank;
  logic  same_bank;
  logic  r_act;
  logic  r_pre;
  logic  r_mrw;
  logic  r_two;
  logic  r_code_ok;
  logic  r_mrd_cmd;
  logic  c_rd;
  logic  c_rda;
  logic  c_ap;
  logic  c_code_ok;
  nck_t  gap_rc;      // nCK from the row command to the column command (row first)
  nck_t  gap_cr;      // nCK from the column command to the row command (column first)

  always_comb begin
    both       = i_row.valid && i_col.valid;
    row_first  = both && (rp < cp);
    col_first  = both && (cp < rp);
    same_phase = both && (rp == cp);
    same_rank  = (i_row.rank == i_col.rank);
    same_bank  = same_rank && (i_row.bg == i_col.bg) && (i_row.ba == i_col.ba);
    r_act      = (i_row.cmd == D5_ACT);
    r_pre      = d5_is_pre(i_row.cmd);
    r_mrw      = (i_row.cmd == D5_MRW);
    r_two      = d5_is_row_cmd(i_row.cmd) && d5_is_two_cycle(i_row.cmd);
    r_code_ok  = d5_is_row_cmd(i_row.cmd);
    r_mrd_cmd  = d5_waits_mrd(i_row.cmd);
    c_rd       = (i_col.cmd == D5_RD) || (i_col.cmd == D5_RDA);
    c_rda      = (i_col.cmd == D5_RDA);
    c_ap       = (i_col.cmd == D5_RDA) || (i_col.cmd == D5_WRA);
    c_code_ok  = d5_is_col_cmd(i_col.cmd);
    gap_rc     = nck_t'(cp) - nck_t'(rp);
    gap_cr     = nck_t'(rp) - nck_t'(cp);
  end

  // ---------------------------------------------------------------------------------------------
  // Row command: head (slot, rank, phase 0), then version 0 (shadow state alone) and version 1
  // (after an issued column command on an earlier phase of this cycle).
  // ---------------------------------------------------------------------------------------------
  logic   row_head_viol;
  rule5_t row_head_rule;

  always_comb begin
    row_head_viol = 1'b1;
    row_head_rule = RULE5_NONE;
    if (!r_code_ok) begin
      row_head_rule = RULE5_CMD_CODE;
    end else if (!row_rank_ok) begin
      row_head_rule = RULE5_RANK;
    end else if ((rp == '0) && i_ph0_busy) begin
      row_head_rule = RULE5_PH_SPILL;
    end else begin
      row_head_viol = 1'b0;
    end
  end

  logic   [NUM_VER-1:0] row_v_viol;
  rule5_t [NUM_VER-1:0] row_v_rule;
  logic   [NUM_VER-1:0] col_v_viol;
  rule5_t [NUM_VER-1:0] col_v_rule;

  for (genvar v = 0; v < NUM_VER; v++) begin : g_row_ver
    localparam bit AFTER = (v == 1);
    logic held;      // the row command starts on the column command's second phase
    logic ap_close;  // the column command auto-precharges the ACT's bank before it
    logic ap_pre;    // the column command auto-precharges a bank the precharge covers
    logic act_rp;    // ACT too early for tRP
    logic pre_wr;    // precharge in the write recovery of a WR (the column command's too)
    logic pre_rtp;   // precharge too early for a RD (the column command's too)

    always_comb begin
      held     = AFTER && (rp == cp + D5_PHASE_W'(1));
      ap_close = AFTER && same_bank && c_ap && col_rank_ok;
      ap_pre   = AFTER && col_covered && c_ap;
      act_rp   = at(rb.act_rp, rp) ||
                 (ap_close && ((at(rb.ras_rp, rp) ||
                                ((c_rd ? i_dly.rtp_rp : i_dly.wr_rp) > gap_cr))));
      pre_wr   = ((ap_pre && c_rd) ? pre_wr_xcol : pre_wr_bad) ||
                 (AFTER && col_covered && !c_rd && (i_dly.wr > gap_cr));
      pre_rtp  = ((ap_pre && !c_rd) ? pre_rtp_xcol : pre_rtp_bad) ||
                 (AFTER && col_covered && c_rd && (i_dly.rtp > gap_cr));
    end

    always_comb begin
      row_v_viol[v] = 1'b1;
      row_v_rule[v] = RULE5_NONE;
      if (held) begin
        row_v_rule[v] = RULE5_PH_HELD;
      end else if (r_act && rb.open && !ap_close) begin
        row_v_rule[v] = RULE5_ACT_OPEN;
      end else if (r_mrd_cmd && at(rr.mrd, rp)) begin
        row_v_rule[v] = RULE5_TMRD;
      end else if (r_mrw && at(rr.mrw, rp)) begin
        row_v_rule[v] = RULE5_TMRW;
      end else if (r_act && at(rb.act_rc, rp)) begin
        row_v_rule[v] = RULE5_TRC;
      end else if (r_act && act_rp) begin
        row_v_rule[v] = RULE5_TRP;
      end else if (r_act && at(rg.act, rp)) begin
        row_v_rule[v] = RULE5_TRRD_L;
      end else if (r_act && at(rr.act, rp)) begin
        row_v_rule[v] = RULE5_TRRD_S;
      end else if (r_act && at(rr.faw, rp)) begin
        row_v_rule[v] = RULE5_TFAW;
      end else if (r_pre && at(rr.ppd, rp)) begin
        row_v_rule[v] = RULE5_TPPD;
      end else if (r_pre && pre_ras_bad) begin
        row_v_rule[v] = RULE5_TRAS;
      end else if (r_pre && pre_wr) begin
        row_v_rule[v] = RULE5_TWR;
      end else if (r_pre && pre_rtp) begin
        row_v_rule[v] = RULE5_TRTP;
      end else begin
        row_v_viol[v] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Column command: head (slot, rank, phase 0, same phase as the row command), version 0
  // (shadow state alone) and version 1 (after an issued row command on an earlier phase), and
  // the tail (rank, bank-group and bus timing), which no row command of the cycle changes.
  // ---------------------------------------------------------------------------------------------
  logic   col_head_viol;
  rule5_t col_head_rule;

  always_comb begin
    col_head_viol = 1'b1;
    col_head_rule = RULE5_NONE;
    if (!c_code_ok) begin
      col_head_rule = RULE5_CMD_CODE;
    end else if (!col_rank_ok) begin
      col_head_rule = RULE5_RANK;
    end else if ((cp == '0) && i_ph0_busy) begin
      col_head_rule = RULE5_PH_SPILL;
    end else if (same_phase) begin
      col_head_rule = RULE5_SAME_PHASE;
    end else begin
      col_head_viol = 1'b0;
    end
  end

  for (genvar v = 0; v < NUM_VER; v++) begin : g_col_ver
    localparam bit AFTER = (v == 1);
    logic held;    // the column command starts on the row command's second phase
    logic s_act;   // the row command opens the column command's bank
    logic s_pre;   // the row command precharges it
    logic s_mrw;   // the row command is an MRW of the column command's rank
    logic closed;
    logic rcd;
    logic mrd;

    always_comb begin
      held   = AFTER && r_two && (cp == rp + D5_PHASE_W'(1));
      s_act  = AFTER && same_bank && r_act;
      s_pre  = AFTER && col_covered;
      s_mrw  = AFTER && same_rank && r_mrw;
      closed = s_pre || (!s_act && !cb.open);
      rcd    = s_act ? (i_dly.rcd > gap_rc) : at(cb.rcd, cp);
      mrd    = at(cr.mrd, cp) || (s_mrw && (i_dly.mrd > gap_rc));
    end

    always_comb begin
      col_v_viol[v] = 1'b1;
      col_v_rule[v] = RULE5_NONE;
      if (held) begin
        col_v_rule[v] = RULE5_PH_HELD;
      end else if (closed) begin
        col_v_rule[v] = RULE5_COL_CLOSED;
      end else if (rcd) begin
        col_v_rule[v] = RULE5_TRCD;
      end else if (mrd) begin
        col_v_rule[v] = RULE5_TMRD;
      end else begin
        col_v_viol[v] = 1'b0;
      end
    end
  end

  logic   col_tail_viol;
  rule5_t col_tail_rule;

  always_comb begin
    col_tail_viol = 1'b1;
    col_tail_rule = RULE5_NONE;
    if (c_rda && at(cb.wr_rda, cp)) begin
      col_tail_rule = RULE5_TWR;
    end else if (c_rd && at(cg.wtr, cp)) begin
      col_tail_rule = RULE5_TWTR_L;
    end else if (c_rd && at(cr.wtr, cp)) begin
      col_tail_rule = RULE5_TWTR_S;
    end else if (c_rd && at(cg.ccd, cp)) begin
      col_tail_rule = RULE5_TCCD_L;
    end else if (c_rd && at(cr.ccd, cp)) begin
      col_tail_rule = RULE5_TCCD_S;
    end else if (!c_rd && at(cg.ccd_wr, cp)) begin
      col_tail_rule = RULE5_TCCD_L_WR;
    end else if (!c_rd && at(cr.ccd_wr, cp)) begin
      col_tail_rule = RULE5_TCCD_S_WR;
    end else if (!c_rd && at(cr.rtw, cp)) begin
      col_tail_rule = RULE5_RTW;
    end else if (c_rd ? at(cr.rsw_rd, cp) : at(cr.rsw_wr, cp)) begin
      col_tail_rule = RULE5_RANK_SW;
    end else begin
      col_tail_viol = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Verdicts of each version, then the select by the other command's shadow-state verdict
  // ---------------------------------------------------------------------------------------------
  logic   [NUM_VER-1:0] row_viol;
  rule5_t [NUM_VER-1:0] row_rule;
  logic   [NUM_VER-1:0] col_viol;
  rule5_t [NUM_VER-1:0] col_rule;
  logic                 row_pass_first;  // the row command comes first and is issued
  logic                 col_pass_first;  // the column command comes first and is issued

  always_comb begin
    for (int v = 0; v < NUM_VER; v++) begin
      row_viol[v] = i_check_en && i_row.valid && (row_head_viol || row_v_viol[v]);
      row_rule[v] = !row_viol[v] ? RULE5_NONE : (row_head_viol ? row_head_rule : row_v_rule[v]);
      col_viol[v] = i_check_en && i_col.valid &&
                    (col_head_viol || col_v_viol[v] || col_tail_viol);
      col_rule[v] = RULE5_NONE;
      if (col_viol[v]) begin
        col_rule[v] = col_head_viol ? col_head_rule :
                      (col_v_viol[v] ? col_v_rule[v] : col_tail_rule);
      end
    end
    // The first command of a pair sees only the shadow state, so its version 0 is final.
    row_pass_first = row_first && !(i_block_en && row_viol[0]);
    col_pass_first = col_first && !(i_block_en && col_viol[0]);
  end

  always_comb begin
    o_row_viol  = col_pass_first ? row_viol[1] : row_viol[0];
    o_row_rule  = col_pass_first ? row_rule[1] : row_rule[0];
    o_col_viol  = row_pass_first ? col_viol[1] : col_viol[0];
    o_col_rule  = row_pass_first ? col_rule[1] : col_rule[0];
    o_row       = i_row;
    o_row.valid = i_row.valid && !(i_block_en && o_row_viol);
    o_col       = i_col;
    o_col.valid = i_col.valid && !(i_block_en && o_col_viol);
  end

endmodule
