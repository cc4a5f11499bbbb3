// ard_sched_pick: scheduler stage 2 for one queue: the picks across the banks' candidates.
// Function: the candidates of stage 1 (at most one column and one row candidate per bank,
// registered with their bank's class bit) do not know the command picked in the previous
// cycle, which is now in the output register. That command reaches them only through its
// relation to each candidate's bank: same bank, same bank group, same rank or another rank,
// with one answer per relation from the distance-1 floor table (tCCD, rank switch,
// turnarounds, tRRD; same-bank and same-rank masks) and the four-activate window of the rank
// for ACTs, plus the starvation protection (per rank and bank group). Each entry compares its
// own global bank index with that command's (rank and bank group by the configuration's bank
// organization, gb_rank and gb_group); no entry reads per-bank state here. Two age pickers grant
// one column and one row candidate (ACT or PRE) with the priority of the architecture: starved
// oldest first, then urgent QoS oldest first, then oldest (the request vector is narrowed to
// the highest class present, then one age pick over the queue's age matrix). The pick yields
// the entry index and its bank index (the bank index for the row/column conflict and the
// bank's attributes); the command's row and column address are read by the index after the
// output register (ard_sched_out).
// Latency: combinational (the caller registers the result into the output register); the clock
// only samples the assertions. Handshakes: none; grants are one-hot or zero.
module ard_sched_pick
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_sched_pkg::*;
#(
  parameter cfg_t        CFG   = CFG_SERVER_RDIMM,
  parameter int unsigned N     = 64,
  parameter bit          IS_WR = 1'b0
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  // Stage-1 candidates and classes (registered)
  input  logic [N-1:0]                        i_col,
  input  logic [N-1:0]                        i_act,
  input  logic [N-1:0]                        i_pre,
  input  logic [N-1:0]                        i_starved,
  input  logic [N-1:0]                        i_cls_x,     // starved or in retry
  input  logic [N-1:0]                        i_urgent,
  // Queue view (current)
  input  logic [N-1:0]                        i_pending,
  // verilator lint_off UNUSEDSIGNAL
  // (the bank fields of the entries' addresses are read)
  input  line_addr_t [N-1:0]                  i_addr,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [N-1:0][N-1:0]                 i_older,
  // Commands in the output register and their floors at distance 1
  // verilator lint_off UNUSEDSIGNAL
  // (command, phase, validity and bank fields are read)
  input  row_cmd_t                            i_x1_row,
  input  col_cmd_t                            i_x1_col,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                                i_x1_issue_valid,   // this queue's entry
  input  logic [$clog2(N)-1:0]                i_x1_issue_idx,
  // verilator lint_off UNUSEDSIGNAL
  // (only the rows of this queue's column command and of ACT are read)
  input  fl_tab_t                             i_ft1,        // distance-1 answers, rounded
  // verilator lint_on UNUSEDSIGNAL
  input  phase_ok_t [CFG.NUM_RANKS-1:0]       i_faw,
  // Enables
  input  logic                                i_col_en,
  // Starved entries eligible in stage 1: column commands per rank and bank group, ACTs per rank
  input  logic [CFG.NUM_RANKS*CFG.NUM_BG-1:0] i_starved_col_grp,
  input  logic [CFG.NUM_RANKS-1:0]            i_starved_act_rank,
  // Column pick
  output logic                                o_col_valid,
  output logic [$clog2(N)-1:0]                o_col_idx,
  output logic [$clog2(CFG.NUM_GBANKS)-1:0]   o_col_bank,
  // Row pick
  output logic                                o_row_valid,
  output logic [$clog2(N)-1:0]                o_row_idx,
  output logic [$clog2(CFG.NUM_GBANKS)-1:0]   o_row_bank,
  output logic                                o_row_act      // 1: ACT, 0: PRE
);

  localparam int unsigned NR = CFG.NUM_RANKS;
  localparam int unsigned NBG = CFG.NUM_BG;
  localparam int unsigned IW = $clog2(N);
  localparam int unsigned BIDX_W = $clog2(CFG.NUM_GBANKS);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_sched_pick: unsupported configuration");
  end

  // Answers of the command in the output register for this queue's column command and for an
  // ACT, per relation of the target's bank to it
  logic                       xr_rank_cmd;   // row command in flight is rank-level
  logic                       xr_act;        // row command in flight is an ACT
  logic                       xr_pre;        // row command in flight is a PRE
  logic                       xc_ap;         // column command in flight auto-precharges
  // (the blocked bits: the winners' phases come from their banks, ard_sched)
  logic                       fc_sbg;        // column target, same rank and bank group
  logic                       fc_sr;         // column target, same rank, other bank group
  logic                       fc_dr;         // column target, other rank
  logic                       fa_sbg;        // ACT target, same rank and bank group
  logic                       fa_sr;         // ACT target, same rank, other bank group
  logic                       fp_sr;         // PRE target, same rank (DDR5 tPPD)
  logic [NR-1:0]              col_starved_rank;
  logic [NR-1:0]              col_yield_other;  // a starved column candidate in another rank
  logic [N-1:0]               col_req;
  logic [N-1:0]               act_req;
  logic [N-1:0]               pre_req;
  logic [N-1:0]               row_req;
  logic [N-1:0]               col_gnt;
  logic [N-1:0]               row_gnt;
  logic                       col_any;
  logic                       row_any;

  // verilator lint_off UNUSEDSIGNAL
  // (rank bits above NUM_RANKS are zero and not decoded)
  function automatic logic [BIDX_W-1:0] bidx(input line_addr_t addr);
    logic [GBANK_W-1:0] gb;
    gb = gbank_of(addr);
    return gb[BIDX_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Answers per relation (one table row selected by the in-flight command's kind and phase)
  always_comb begin
    xr_rank_cmd = is_rank_cmd(i_x1_row.cmd);
    xr_act      = i_x1_row.valid && (i_x1_row.cmd == CMD_ACT);
    xr_pre      = i_x1_row.valid && (i_x1_row.cmd == CMD_PRE);
    xc_ap       = is_ap_cmd(i_x1_col.cmd);
    if (IS_WR) begin
      if (is_rd_cmd(i_x1_col.cmd)) begin
        fc_sbg = i_ft1.rw[i_x1_col.phase].blocked;
        fc_sr  = i_ft1.rw[i_x1_col.phase].blocked;
        fc_dr  = i_ft1.rw[i_x1_col.phase].blocked;
      end else begin
        fc_sbg = i_ft1.ww_sbg[i_x1_col.phase].blocked;
        fc_sr  = i_ft1.ww_sr[i_x1_col.phase].blocked;
        fc_dr  = i_ft1.ww_dr[i_x1_col.phase].blocked;
      end
    end else begin
      if (is_rd_cmd(i_x1_col.cmd)) begin
        fc_sbg = i_ft1.rr_sbg[i_x1_col.phase].blocked;
        fc_sr  = i_ft1.rr_sr[i_x1_col.phase].blocked;
        fc_dr  = i_ft1.rr_dr[i_x1_col.phase].blocked;
      end else begin
        fc_sbg = i_ft1.wr_sbg[i_x1_col.phase].blocked;
        fc_sr  = i_ft1.wr_sr[i_x1_col.phase].blocked;
        fc_dr  = i_ft1.wr_dr[i_x1_col.phase].blocked;
      end
    end
    fa_sbg = i_ft1.aa_sbg[i_x1_row.phase].blocked;
    fa_sr  = i_ft1.aa_sr[i_x1_row.phase].blocked;
    fp_sr  = i_ft1.pp_sr[i_x1_row.phase].blocked;
  end

  // Starvation protection: a starved entry that is legal in stage 1 can still be blocked in
  // stage 2 by the previous pick (tCCD_L of its bank group, the rank-switch gap, tRRD, tFAW),
  // and younger picks of that kind could repeat the block every cycle. A candidate that is not
  // starved therefore yields when it would block such an entry: a column command of the starved
  // entry's bank group or of another rank, an ACT of the starved ACT's rank.
  always_comb begin
    for (int k = 0; k < NR; k++) begin
      col_starved_rank[k] = i_starved_col_grp[k*NBG+:NBG] != '0;
    end
    for (int k = 0; k < NR; k++) begin
      col_yield_other[k] = (col_starved_rank & ~(NR'(1) << k)) != '0;
    end
  end

  // Requests: the candidate bits with the in-flight command's answer for the entry's relation
  always_comb begin
    for (int i = 0; i < N; i++) begin
      logic       r_sr;       // same rank as the row command in flight
      logic       r_sbg;
      logic       r_sb;
      logic       c_sr;       // same rank as the column command in flight
      logic       c_sbg;
      logic       c_sb;
      logic       row_blk;    // blocked for any row or column command by the row command
      logic       col_blk;
      logic       act_blk;
      logic       yield_col;
      logic       yield_act;
      logic       cf;
      logic [GBANK_W-1:0] gb;
      int unsigned        rk;
      gb        = gbank_of(i_addr[i]);
      rk        = rank_idx(CFG, gb);
      r_sr      = i_x1_row.valid && (gb_rank(CFG, row_gb(i_x1_row)) == gb_rank(CFG, gb));
      r_sbg     = r_sr && (gb_group(row_gb(i_x1_row)) == gb_group(gb));
      r_sb      = r_sbg && (row_gb(i_x1_row) == gb);
      c_sr      = i_x1_col.valid && (gb_rank(CFG, col_gb(i_x1_col)) == gb_rank(CFG, gb));
      c_sbg     = c_sr && (gb_group(col_gb(i_x1_col)) == gb_group(gb));
      c_sb      = c_sbg && (col_gb(i_x1_col) == gb);
      row_blk   = xr_rank_cmd ? r_sr : r_sb;
      cf        = c_sbg ? fc_sbg : (c_sr ? fc_sr : fc_dr);
      col_blk   = row_blk || (c_sb && xc_ap) || (i_x1_col.valid && cf);
      act_blk   = row_blk || c_sb || i_faw[rk].blocked ||
                  (xr_act && r_sr && (r_sbg ? fa_sbg : fa_sr));
      yield_col = i_starved_col_grp[grp_idx(CFG, gb)] || col_yield_other[rk];
      yield_act = i_starved_act_rank[rk];
      col_req[i] = i_col[i] && i_pending[i] && i_col_en && !col_blk &&
                   !(i_x1_issue_valid && (i_x1_issue_idx == IW'(i))) &&
                   (i_starved[i] || !yield_col);
      act_req[i] = i_act[i] && i_pending[i] && !act_blk && (i_cls_x[i] || !yield_act);
      pre_req[i] = i_pre[i] && i_pending[i] && !(row_blk || c_sb || (xr_pre && r_sr && fp_sr));
    end
    row_req = act_req | pre_req;
  end

  // Priority: the highest class present (starved, then urgent, then any), then age
  function automatic logic [N-1:0] narrow(input logic [N-1:0] req, input logic [N-1:0] st,
                                          input logic [N-1:0] ur);
    if ((req & st) != '0) begin
      return req & st;
    end else if ((req & ur) != '0) begin
      return req & ur;
    end
    return req;
  endfunction

  // verilator lint_off PINCONNECTEMPTY
  // (the grants are one-hot; the valid is the request's OR)
  ard_age_pick #(
    .N(N)
  ) u_col_pick (
    .i_req       (narrow(col_req, i_starved, i_urgent)),
    .i_older     (i_older),
    .o_gnt       (col_gnt),
    .o_gnt_idx   (o_col_idx),
    .o_gnt_valid (col_any)
  );

  ard_age_pick #(
    .N(N)
  ) u_row_pick (
    .i_req       (narrow(row_req, i_starved, i_urgent)),
    .i_older     (i_older),
    .o_gnt       (row_gnt),
    .o_gnt_idx   (o_row_idx),
    .o_gnt_valid (row_any)
  );
  // verilator lint_on PINCONNECTEMPTY

  // Bank index and kind of the winners: per bit one OR over the one-hot grant (balanced trees)
  always_comb begin
    for (int b = 0; b < BIDX_W; b++) begin
      logic [N-1:0] col_bit;
      logic [N-1:0] row_bit;
      for (int i = 0; i < N; i++) begin
        logic [BIDX_W-1:0] bi;
        bi         = bidx(i_addr[i]);
        col_bit[i] = col_gnt[i] && bi[b];
        row_bit[i] = row_gnt[i] && bi[b];
      end
      o_col_bank[b] = |col_bit;
      o_row_bank[b] = |row_bit;
    end
    o_row_act   = (row_gnt & act_req) != '0;
    o_col_valid = col_any;
    o_row_valid = row_any;
  end

`ifndef SYNTHESIS
  // A pick with requests grants exactly one requesting entry (the age order is total).
  a_col_gnt_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (col_req != '0) |-> $onehot(
      col_gnt
  ) && ((col_gnt & col_req) == col_gnt));
  a_row_gnt_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (row_req != '0) |-> $onehot(
      row_gnt
  ) && ((row_gnt & row_req) == row_gnt));
  a_col_gnt_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (col_req == '0) |-> (col_gnt == '0));
  a_row_gnt_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (row_req == '0) |-> (row_gnt == '0));
  // A row candidate is an ACT or a PRE, never both.
  a_act_pre_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_act & i_pre) == '0);
  // The winners are the highest class present: no starved requester loses to one that is not.
  a_col_starved_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((col_req & i_starved) != '0) |-> ((col_gnt & i_starved) != '0));
  a_row_starved_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((row_req & i_starved) != '0) |-> ((row_gnt & i_starved) != '0));
`endif

endmodule
