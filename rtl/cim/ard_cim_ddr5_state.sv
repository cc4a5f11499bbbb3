// ard_cim_ddr5_state: shadow bank and rank state of the DDR5 command integrity monitor (one
// subchannel).
// Function: per bank (global bank index {rank, bank group, bank}) open/idle and one counter per
// rule: tRC, tRP (from every precharge that covers it, or from an auto-precharge: RDA + tRTP +
// tRP, WRA + CWL + 8 + tWR + tRP, and ACT + tRAS + tRP when tRAS delays it), tRAS, tRCD, tRTP,
// tWR, WR to RDA; per bank group of a rank tRRD_L, tCCD_L, tCCD_L_WR, tWTR_L; per rank
// tRRD_S, tFAW (the last four ACTs), tPPD, tCCD_S, tCCD_S_WR, tWTR_S, the data-bus
// turnaround (RD to WR) and the rank switches, tMRD and tMRW; and phase 0 of the next cycle
// held by a two-cycle command on phase 3. Every counter registers its per-phase verdict
// (ard_cim_cnt), so the checks only select; the load values (delay plus phase) are formed
// once per command. REFab, REFsb, MRR and NOP change no state here (their rules are not
// built). Updated only from the final commands (valid: issued on the DFI); a blocked command
// leaves the state unchanged. A command to a rank outside the configuration changes no bank
// or rank state; a column-slot code other than RD/RDA/WR/WRA is the WR that the DFI command
// stage encodes for it; a row-slot code of the column slot is the NOP it encodes. The phase-0
// hold follows the CA words on the bus, whatever the rank.
// Latency: a command of cycle c is in the outputs from cycle c+1.
// Handshakes: none.
module ard_cim_ddr5_state
  import ard_cim_pkg::*;
  import ard_ddr5_pkg::*;
  import ard_ddr5_cmd_pkg::*;
  import ard_cim_ddr5_pkg::*;
#(
  parameter ddr5_cfg_t CFG = CFG_SERVER_DDR5
) (
  input  logic                                          i_clk,
  input  logic                                          i_rst_n,
  // Derived delays of the monitor's timing copy
  input  cim5_dly_t                                     i_dly,
  // Final commands of this cycle (valid: on the DFI)
  // verilator lint_off UNUSEDSIGNAL
  // (the row field of an ACT and the column of a column command have no state: a DDR5
  // column command carries no row; the upper rank bit is zero with two ranks)
  input  d5_row_cmd_t                                   i_row,
  input  d5_col_cmd_t                                   i_col,
  // verilator lint_on UNUSEDSIGNAL
  // Shadow state (registered)
  output bank5_st_t [CFG.NUM_RANKS*CFG.BANKS_PER_RANK-1:0] o_bank,
  output bg5_st_t   [CFG.NUM_RANKS-1:0][CFG.NUM_BG-1:0]    o_bg,
  output rank5_st_t [CFG.NUM_RANKS-1:0]                    o_rank,
  output logic                                          o_ph0_busy  // phase 0 is held
);

  if (!ddr5_cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_cim_ddr5_state: unsupported configuration");
  end

  // Only the tRAS counter's value is read (the WR to RDA rule); every other counter leaves its
  // value output open.
  // verilator lint_off PINCONNECTEMPTY
  localparam int unsigned NR = CFG.NUM_RANKS;
  localparam int unsigned NG = CFG.NUM_BG;
  localparam int unsigned BPR = CFG.BANKS_PER_RANK;
  localparam int unsigned BPG = CFG.BANKS_PER_BG;
  localparam int unsigned NB = NR * BPR;
  localparam int unsigned FAW_N = 4;  // ACTs inside one tFAW window
  localparam logic [D5_PHASE_W-1:0] LAST_PHASE = D5_PHASE_W'(D5_PHASES - 1);

  // ---------------------------------------------------------------------------------------------
  // Command decode
  // ---------------------------------------------------------------------------------------------
  logic r_act;
  logic r_prepb;
  logic r_preab;
  logic r_presb;
  logic r_pre;           // any precharge command
  logic r_mrw;
  logic c_any;
  logic c_rd;
  logic c_wr;
  logic c_ap;
  logic c_rd_code;       // the column code is a read (value selects: no valid in series)
  logic col_before_row;  // both valid, the column command on the earlier phase

  always_comb begin
    r_act          = i_row.valid && (i_row.cmd == D5_ACT);
    r_prepb        = i_row.valid && (i_row.cmd == D5_PREPB);
    r_preab        = i_row.valid && (i_row.cmd == D5_PREAB);
    r_presb        = i_row.valid && (i_row.cmd == D5_PRESB);
    r_pre          = r_prepb || r_preab || r_presb;
    r_mrw          = i_row.valid && (i_row.cmd == D5_MRW);
    c_rd_code      = (i_col.cmd == D5_RD) || (i_col.cmd == D5_RDA);
    // A column command to a rank outside the configuration selects no device.
    c_any          = i_col.valid && (32'(i_col.rank) < NR);
    c_rd           = c_any && c_rd_code;
    c_wr           = c_any && !c_rd_code;
    c_ap           = (i_col.cmd == D5_RDA) || (i_col.cmd == D5_WRA);
    col_before_row = i_row.valid && i_col.valid && (i_col.phase < i_row.phase);
  end

  // ---------------------------------------------------------------------------------------------
  // Load values: delay plus the command's phase, for the next cycle's start (one per delay)
  // ---------------------------------------------------------------------------------------------
  nck_t l_rc;
  nck_t l_rp;
  nck_t l_ras;
  nck_t l_ras_rp;
  nck_t l_rcd;
  nck_t l_rrd_s;
  nck_t l_rrd_l;
  nck_t l_faw;
  nck_t l_ppd;
  nck_t l_mrd;
  nck_t l_mrw;
  nck_t l_rtp;
  nck_t l_wr;
  nck_t l_ap;
  nck_t l_ccd_s;
  nck_t l_ccd_l;
  nck_t l_ccd_s_wr;
  nck_t l_ccd_l_wr;
  nck_t l_wtr_s;
  nck_t l_wtr_l;
  nck_t l_rd2wr;
  nck_t l_rd2rd;
  nck_t l_wr2wr;
  nck_t l_wr2rd;
  nck_t l_wr_rda;
  nck_t wr_end_now;   // end of a WR's write recovery, in nCK from the start of this cycle
  nck_t ras_end_act;  // ACT + tRAS of this cycle's ACT, in nCK from the start of this cycle

  always_comb begin
    l_rc     = ld_next(i_dly.rc, i_row.phase);
    l_rp     = ld_next(i_dly.rp, i_row.phase);
    l_ras    = ld_next(i_dly.ras, i_row.phase);
    l_ras_rp = ld_next(i_dly.ras_rp, i_row.phase);
    l_rcd    = ld_next(i_dly.rcd, i_row.phase);
    l_rrd_s  = ld_next(i_dly.rrd_s, i_row.phase);
    l_rrd_l  = ld_next(i_dly.rrd_l, i_row.phase);
    l_faw    = ld_next(i_dly.faw, i_row.phase);
    l_ppd    = ld_next(i_dly.ppd, i_row.phase);
    l_mrd    = ld_next(i_dly.mrd, i_row.phase);
    l_mrw    = ld_next(i_dly.mrw, i_row.phase);
  end

  always_comb begin
    l_rtp       = ld_next(i_dly.rtp, i_col.phase);
    l_wr        = ld_next(i_dly.wr, i_col.phase);
    l_ap        = ld_next(c_rd_code ? i_dly.rtp_rp : i_dly.wr_rp, i_col.phase);
    l_ccd_s     = ld_next(i_dly.ccd_s, i_col.phase);
    l_ccd_l     = ld_next(i_dly.ccd_l, i_col.phase);
    l_ccd_s_wr  = ld_next(i_dly.ccd_s_wr, i_col.phase);
    l_ccd_l_wr  = ld_next(i_dly.ccd_l_wr, i_col.phase);
    l_wtr_s     = ld_next(i_dly.wtr_s, i_col.phase);
    l_wtr_l     = ld_next(i_dly.wtr_l, i_col.phase);
    l_rd2wr     = ld_next(i_dly.rd2wr, i_col.phase);
    l_rd2rd     = ld_next(i_dly.rd2rd_r, i_col.phase);
    l_wr2wr     = ld_next(i_dly.wr2wr_r, i_col.phase);
    l_wr2rd     = ld_next(i_dly.wr2rd_r, i_col.phase);
    l_wr_rda    = ld_next(i_dly.wr_rda, i_col.phase);
    wr_end_now  = i_dly.wr + nck_t'(i_col.phase);
    ras_end_act = i_dly.ras + nck_t'(i_row.phase);
  end

  // ---------------------------------------------------------------------------------------------
  // Phase 0 of the next cycle: held by the second cycle of a two-cycle command on phase 3
  // ---------------------------------------------------------------------------------------------
  logic ph0_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ph0_busy_r <= 1'b0;
    end else begin
      ph0_busy_r <= (i_row.valid && d5_is_row_cmd(i_row.cmd) && d5_is_two_cycle(i_row.cmd) &&
                     (i_row.phase == LAST_PHASE)) || (i_col.valid && (i_col.phase == LAST_PHASE));
    end
  end

  assign o_ph0_busy = ph0_busy_r;

  // ---------------------------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------------------------
  logic [NB-1:0] open_r;

  for (genvar b = 0; b < NB; b++) begin : g_bank
    localparam logic [D5_RANK_W-1:0] BR = D5_RANK_W'(b / BPR);
    localparam logic [D5_BG_W-1:0] BG = D5_BG_W'((b % BPR) / BPG);
    localparam logic [D5_BA_W-1:0] BA = D5_BA_W'(b % BPG);

    logic  row_rank;
    logic  row_hit;
    logic  col_hit;
    logic  act_here;    // this bank is activated by the row command
    logic  pre_any;     // a precharge command covers this bank, open or not
    logic  pre_here;    // ... and the bank is open
    logic  ap_here;     // this bank is auto-precharged by the column command
    logic  ap_last;     // the auto-precharge comes after this cycle's ACT of the bank, if any
    logic  open_nxt;
    logic  ap_r;        // the bank was closed by an auto-precharge (until its next ACT)
    logic  ap_nxt;
    logic  ap_rd_r;     // ... by an RDA
    logic  ap_rd_nxt;
    busy_t rp_busy;
    busy_t ras_rp_busy;
    nck_t  ras_val;     // nCK to ACT + tRAS
    logic  ras_covers;  // tRAS delays an RDA's auto-precharge past this WR's write recovery
    nck_t  l_rda;

    always_comb begin
      row_rank  = (i_row.rank == BR);
      row_hit   = row_rank && (i_row.bg == BG) && (i_row.ba == BA);
      col_hit   = (i_col.rank == BR) && (i_col.bg == BG) && (i_col.ba == BA);
      act_here  = r_act && row_hit;
      pre_any   = (r_prepb && row_hit) || (r_preab && row_rank) ||
                  (r_presb && row_rank && (i_row.ba == BA));
      pre_here  = open_r[b] && pre_any;
      ap_here   = c_any && col_hit && c_ap;
      ap_last   = ap_here && !(act_here && col_before_row);
      open_nxt  = open_r[b];
      ap_nxt    = ap_r;
      ap_rd_nxt = ap_rd_r;
      if (pre_here) begin
        open_nxt = 1'b0;
      end
      if (act_here) begin
        open_nxt = 1'b1;
        ap_nxt   = 1'b0;
      end
      if (ap_last) begin
        open_nxt  = 1'b0;
        ap_nxt    = 1'b1;
        ap_rd_nxt = c_rd_code;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        open_r[b] <= 1'b0;
        ap_r      <= 1'b0;
        ap_rd_r   <= 1'b0;
      end else begin
        open_r[b] <= open_nxt;
        ap_r      <= ap_nxt;
        ap_rd_r   <= ap_rd_nxt;
      end
    end

    // tRC from the ACT.
    ard_cim_cnt #(
      .W(BCW)
    ) u_rc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (act_here),
      .i_val_a(l_rc),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .o_busy (o_bank[b].act_rc),
      .o_val  ()
    );

    // tRP from every precharge command that covers the bank (row port) or from an
    // auto-precharge (column port, the tRTP/tWR part). A precharge of an idle bank is legal
    // and starts tRP again (the DDR5 standard counts the precharge period from the last
    // precharge command to the bank); the larger value wins.
    ard_cim_cnt #(
      .W       (BCW),
      .KEEP_MAX(1'b1)
    ) u_rp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (pre_any),
      .i_val_a(l_rp),
      .i_ld_b (ap_here),
      .i_val_b(l_ap),
      .o_busy (rp_busy),
      .o_val  ()
    );

    // tRAS + tRP from the ACT: the tRP of an auto-precharge that tRAS delays (used only while
    // the bank is closed by an auto-precharge).
    ard_cim_cnt #(
      .W(BCW)
    ) u_ras_rp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (act_here),
      .i_val_a(l_ras_rp),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .o_busy (ras_rp_busy),
      .o_val  ()
    );

    ard_cim_cnt #(
      .W(BCW)
    ) u_ras (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (act_here),
      .i_val_a(l_ras),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .o_busy (o_bank[b].ras),
      .o_val  (ras_val)
    );

    // WR to RDA: the auto-precharge of an RDA starts tRTP after it, or at ACT + tRAS if that
    // is later; it does not wait for the write recovery of an earlier WR, which must have
    // ended by then. The counter runs wr - rtp from each WR, unless ACT + tRAS already lies
    // at or after the WR's recovery end. An ACT clears it: only the WRs of the current
    // activation count.
    always_comb begin
      ras_covers = (act_here ? ras_end_act : ras_val) >= wr_end_now;
      l_rda      = ras_covers ? '0 : l_wr_rda;
    end

    ard_cim_cnt #(
      .W(BCW)
    ) u_wr_rda (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (c_wr && col_hit),
      .i_val_a(l_rda),
      .i_ld_b (act_here),
      .i_val_b('0),
      .o_busy (o_bank[b].wr_rda),
      .o_val  ()
    );

    ard_cim_cnt #(
      .W(BCW)
    ) u_rcd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (act_here),
      .i_val_a(l_rcd),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .o_busy (o_bank[b].rcd),
      .o_val  ()
    );

    ard_cim_cnt #(
      .W(BCW)
    ) u_rtp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (c_rd && col_hit),
      .i_val_a(l_rtp),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .o_busy (o_bank[b].rtp),
      .o_val  ()
    );

    ard_cim_cnt #(
      .W(BCW)
    ) u_wr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (c_wr && col_hit),
      .i_val_a(l_wr),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .o_busy (o_bank[b].wr),
      .o_val  ()
    );

    assign o_bank[b].open   = open_r[b];
    assign o_bank[b].ap     = ap_r;
    assign o_bank[b].ap_rd  = ap_rd_r;
    assign o_bank[b].act_rp = rp_busy | (ras_rp_busy & {D5_PHASES{ap_r}});
    assign o_bank[b].ras_rp = ras_rp_busy;
  end

  // ---------------------------------------------------------------------------------------------
  // Ranks and their bank groups
  // ---------------------------------------------------------------------------------------------
  for (genvar r = 0; r < NR; r++) begin : g_rank
    logic row_here;
    logic col_here;

    assign row_here = (i_row.rank == D5_RANK_W'(r));
    assign col_here = (i_col.rank == D5_RANK_W'(r));

    for (genvar g = 0; g < NG; g++) begin : g_bg
      logic row_bg;
      logic col_bg;

      assign row_bg = row_here && (i_row.bg == D5_BG_W'(g));
      assign col_bg = col_here && (i_col.bg == D5_BG_W'(g));

      ard_cim_cnt #(
        .W(D5_GCW)
      ) u_act (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_ld_a (r_act && row_bg),
        .i_val_a(l_rrd_l),
        .i_ld_b (1'b0),
        .i_val_b('0),
        .o_busy (o_bg[r][g].act),
        .o_val  ()
      );

      ard_cim_cnt #(
        .W(D5_GCW)
      ) u_ccd (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_ld_a (c_rd && col_bg),
        .i_val_a(l_ccd_l),
        .i_ld_b (1'b0),
        .i_val_b('0),
        .o_busy (o_bg[r][g].ccd),
        .o_val  ()
      );

      ard_cim_cnt #(
        .W(D5_GCW)
      ) u_ccd_wr (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_ld_a (c_wr && col_bg),
        .i_val_a(l_ccd_l_wr),
        .i_ld_b (1'b0),
        .i_val_b('0),
        .o_busy (o_bg[r][g].ccd_wr),
        .o_val  ()
      );

      ard_cim_cnt #(
        .W(D5_GCW)
      ) u_wtr (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_ld_a (c_wr && col_bg),
        .i_val_a(l_wtr_l),
        .i_ld_b (1'b0),
        .i_val_b('0),
        .o_busy (o_bg[r][g].wtr),
        .o_val  ()
      );
    end

    // -------------------------------------------------------------------------------------------
    // Rank: ACT spacing and the four-activate window. faw_busy[k] is the window of one of the
    // last four ACTs; faw_ptr_r points at the oldest, which the next ACT replaces.
    // -------------------------------------------------------------------------------------------
    logic [1:0]        faw_ptr_r;
    busy_t [FAW_N-1:0] faw_busy;

    ard_cim_cnt #(
      .W(D5_GCW)
    ) u_act (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (r_act && row_here),
      .i_val_a(l_rrd_s),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .o_busy (o_rank[r].act),
      .o_val  ()
    );

    for (genvar k = 0; k < FAW_N; k++) begin : g_faw
      ard_cim_cnt #(
        .W(D5_GCW)
      ) u_faw (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_ld_a (r_act && row_here && (faw_ptr_r == 2'(k))),
        .i_val_a(l_faw),
        .i_ld_b (1'b0),
        .i_val_b('0),
        .o_busy (faw_busy[k]),
        .o_val  ()
      );
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        faw_ptr_r <= '0;
      end else if (r_act && row_here) begin
        faw_ptr_r <= faw_ptr_r + 2'd1;
      end
    end

    assign o_rank[r].faw = faw_busy[faw_ptr_r];

    // Precharge to precharge (PREpb, PREab, PREsb) of the rank.
    ard_cim_cnt #(
      .W(D5_GCW)
    ) u_ppd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (r_pre && row_here),
      .i_val_a(l_ppd),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .o_busy (o_rank[r].ppd),
      .o_val  ()
    );

    // -------------------------------------------------------------------------------------------
    // Rank: column commands and the data bus
    // -------------------------------------------------------------------------------------------
    ard_cim_cnt #(
      .W(D5_GCW)
    ) u_ccd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (c_rd && col_here),
      .i_val_a(l_ccd_s),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .o_busy (o_rank[r].ccd),
      .o_val  ()
    );

    ard_cim_cnt #(
      .W(D5_GCW)
    ) u_ccd_wr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (c_wr && col_here),
      .i_val_a(l_ccd_s_wr),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .o_busy (o_rank[r].ccd_wr),
      .o_val  ()
    );

    ard_cim_cnt #(
      .W(D5_GCW)
    ) u_wtr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (c_wr && col_here),
      .i_val_a(l_wtr_s),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .o_busy (o_rank[r].wtr),
      .o_val  ()
    );

    // A write of this rank after a read of any rank.
    ard_cim_cnt #(
      .W(D5_GCW)
    ) u_rtw (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (c_rd),
      .i_val_a(l_rd2wr),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .o_busy (o_rank[r].rtw),
      .o_val  ()
    );

    // A read of this rank after a burst of another rank (two delays: the larger wins).
    ard_cim_cnt #(
      .W       (D5_GCW),
      .KEEP_MAX(1'b1)
    ) u_rsw_rd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (c_any && !col_here),
      .i_val_a(c_rd_code ? l_rd2rd : l_wr2rd),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .o_busy (o_rank[r].rsw_rd),
      .o_val  ()
    );

    // A write of this rank after a write of another rank.
    ard_cim_cnt #(
      .W(D5_GCW)
    ) u_rsw_wr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (c_wr && !col_here),
      .i_val_a(l_wr2wr),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .o_busy (o_rank[r].rsw_wr),
      .o_val  ()
    );

    // -------------------------------------------------------------------------------------------
    // Rank: mode register writes
    // -------------------------------------------------------------------------------------------
    ard_cim_cnt #(
      .W(D5_GCW)
    ) u_mrd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (r_mrw && row_here),
      .i_val_a(l_mrd),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .o_busy (o_rank[r].mrd),
      .o_val  ()
    );

    ard_cim_cnt #(
      .W(D5_GCW)
    ) u_mrw (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (r_mrw && row_here),
      .i_val_a(l_mrw),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .o_busy (o_rank[r].mrw),
      .o_val  ()
    );
  end

  // verilator lint_on PINCONNECTEMPTY

`ifndef SYNTHESIS
  localparam int unsigned BIDX_W = $clog2(NB);
  // verilator lint_off UNUSEDSIGNAL
  // (the upper rank bit names no bank with two ranks)
  logic [D5_RANK_W+D5_BG_W+D5_BA_W-1:0] act_gidx;
  // verilator lint_on UNUSEDSIGNAL
  logic [BIDX_W-1:0]                    act_bidx;
  assign act_gidx = {i_row.rank, i_row.bg, i_row.ba};
  assign act_bidx = act_gidx[BIDX_W-1:0];

  // An ACT opens its bank and a precharge closes the banks it covers.
  a_act_opens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (r_act && !(i_col.valid && c_ap && (i_col.rank == i_row.rank) &&
                               (i_col.bg == i_row.bg) && (i_col.ba == i_row.ba)) &&
                    (32'(i_row.rank) < NR)) |=>
                   open_r[$past(
      act_bidx
  )]);
  a_preab_closes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (r_preab && (i_row.rank == '0)) |=> (open_r[BPR-1:0] == '0));
`endif

endmodule
