// ard_cim_state: shadow bank and rank state of the command integrity monitor.
// Function: per bank open/idle with the open row and the counters ACT-legal (tRC, tRP),
// PRE-legal (tRTP, tWR, tRAS) and column-legal (tRCD); per bank group of a rank ACT (tRRD_L),
// RD (tCCD_L, tWTR_L) and WR (tCCD_L); per rank ACT (tRRD_S, tFAW over the last four ACTs),
// RD and WR (tCCD_S, tWTR_S and the data-bus rules across ranks), the rank-busy counters
// (tRFC, tXP, tXS, tZQ, tMRD, tMOD), tRP before REF/MRS/ZQ/SRE, power-down entry and tCKE,
// and the power-down and self-refresh flags. Updated only from the final commands that the
// monitor lets pass (i_row / i_col with valid = issued on the DFI); a blocked command leaves
// the state unchanged. A column command code outside RD/RDA/WR/WRA is taken as the WR that
// ard_dfi_cmd puts on the bus for it.
// Latency: a command of cycle c is in the outputs from cycle c+1.
// Handshakes: none.
module ard_cim_state
  import ard_pkg::*;
  import ard_cim_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                                  i_clk,
  input  logic                                  i_rst_n,
  // Derived delays of the monitor's timing copy
  // verilator lint_off UNUSEDSIGNAL
  // (gear-down is a check without state; the queue index of a column command has no state)
  input  cim_dly_t                              i_dly,
  // Final commands of this cycle (valid: on the DFI)
  input  row_cmd_t                              i_row,
  input  col_cmd_t                              i_col,
  // verilator lint_on UNUSEDSIGNAL
  // Shadow state (registered)
  output bank_st_t [CFG.NUM_GBANKS-1:0]         o_bank,
  output bg_st_t   [CFG.NUM_RANKS-1:0][NUM_BG-1:0] o_bg,
  output rank_st_t [CFG.NUM_RANKS-1:0]          o_rank
);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_cim_state: unsupported configuration");
  end

  localparam int unsigned NR = CFG.NUM_RANKS;
  localparam int unsigned NB = CFG.NUM_GBANKS;
  localparam int unsigned FAW_N = 4;  // ACTs inside one tFAW window

  // ---------------------------------------------------------------------------------------------
  // Command decode
  // ---------------------------------------------------------------------------------------------
  logic r_act;
  logic r_pre;
  logic r_prea;
  logic r_ref;
  logic r_mrs;
  logic r_zqcs;
  logic r_zqcl;
  logic r_pde;
  logic r_pdx;
  logic r_sre;
  logic r_srx;
  logic c_any;
  logic c_rd;
  logic c_ap;

  always_comb begin
    r_act  = i_row.valid && (i_row.cmd == CMD_ACT);
    r_pre  = i_row.valid && (i_row.cmd == CMD_PRE);
    r_prea = i_row.valid && (i_row.cmd == CMD_PREA);
    r_ref  = i_row.valid && (i_row.cmd == CMD_REF);
    r_mrs  = i_row.valid && (i_row.cmd == CMD_MRS);
    r_zqcs = i_row.valid && (i_row.cmd == CMD_ZQCS);
    r_zqcl = i_row.valid && (i_row.cmd == CMD_ZQCL);
    r_pde  = i_row.valid && (i_row.cmd == CMD_PDE);
    r_pdx  = i_row.valid && (i_row.cmd == CMD_PDX);
    r_sre  = i_row.valid && (i_row.cmd == CMD_SRE);
    r_srx  = i_row.valid && (i_row.cmd == CMD_SRX);
    c_any  = i_col.valid;
    c_rd   = i_col.valid && is_rd_cmd(i_col.cmd);
    c_ap   = (i_col.cmd == CMD_RDA) || (i_col.cmd == CMD_WRA);
  end

  // ---------------------------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------------------------
  logic [NB-1:0]            open_r;
  logic [NB-1:0][ROW_W-1:0] row_r;
  nck_t [NB-1:0]            ap_start;  // auto-precharge start, nCK from this cycle's start

  for (genvar b = 0; b < NB; b++) begin : g_bank
    localparam logic [RANK_W-1:0] BR = RANK_W'(b / BANKS_PER_RANK);
    localparam logic [RBANK_W-1:0] BB = RBANK_W'(b % BANKS_PER_RANK);

    logic row_rank;
    logic row_hit;
    logic col_hit;
    logic pre_here;   // this bank is precharged by the row command
    logic open_nxt;
    nck_t ld_pre_col;

    always_comb begin
      row_rank   = (i_row.rank == BR);
      row_hit    = row_rank && ({i_row.bg, i_row.ba} == BB);
      col_hit    = (i_col.addr.rank == BR) && ({i_col.addr.bg, i_col.addr.ba} == BB);
      pre_here   = open_r[b] && ((r_pre && row_hit) || (r_prea && row_rank));
      ld_pre_col = at_phase(c_rd ? i_dly.rtp : i_dly.wr, i_col.phase);
      // An auto-precharge starts when the equivalent PRE would be legal (tRTP or tWR from
      // the column command, and not before tRAS from the ACT).
      ap_start[b] = (o_bank[b].ras > ld_pre_col) ? o_bank[b].ras : ld_pre_col;
      open_nxt   = open_r[b];
      if (pre_here) begin
        open_nxt = 1'b0;
      end
      if (c_any && col_hit && c_ap) begin
        open_nxt = 1'b0;
      end
      if (r_act && row_hit) begin
        open_nxt = 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        open_r[b] <= 1'b0;
      end else begin
        open_r[b] <= open_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      if (r_act && row_hit) begin
        row_r[b] <= i_row.row;
      end
    end

    // ACT legal: tRC from the ACT (row port), tRP from a PRE/PREA (row port) or from the
    // auto-precharge of a RDA/WRA (column port).
    ard_cim_cnt #(
      .W (BCW + 1),
      .TW(1)
    ) u_act (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a ((r_act && row_hit) || pre_here),
      .i_val_a(r_act ? at_phase(i_dly.rc, i_row.phase) : at_phase(i_dly.rp, i_row.phase)),
      .i_tag_a(r_act ? TAG_ACT_TRC : TAG_ACT_TRP),
      .i_ld_b (c_any && col_hit && c_ap),
      .i_val_b(ap_start[b] + i_dly.rp),
      .i_tag_b(TAG_ACT_TRP),
      .o_val  (o_bank[b].act),
      .o_tag  (o_bank[b].act_tag)
    );

    // PRE legal: tRTP / tWR from a column command.
    ard_cim_cnt #(
      .W (BCW),
      .TW(1)
    ) u_pre (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (c_any && col_hit),
      .i_val_a(ld_pre_col),
      .i_tag_a(c_rd ? TAG_PRE_TRTP : TAG_PRE_TWR),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .i_tag_b(1'b0),
      .o_val  (o_bank[b].pre),
      .o_tag  (o_bank[b].pre_tag)
    );

    // verilator lint_off PINCONNECTEMPTY
    // (single-rule counters have no tag)
    ard_cim_cnt #(
      .W (BCW),
      .TW(1)
    ) u_ras (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (r_act && row_hit),
      .i_val_a(at_phase(i_dly.ras, i_row.phase)),
      .i_tag_a(1'b0),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .i_tag_b(1'b0),
      .o_val  (o_bank[b].ras),
      .o_tag  ()
    );

    ard_cim_cnt #(
      .W (BCW),
      .TW(1)
    ) u_rcd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (r_act && row_hit),
      .i_val_a(at_phase(i_dly.rcd, i_row.phase)),
      .i_tag_a(1'b0),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .i_tag_b(1'b0),
      .o_val  (o_bank[b].col),
      .o_tag  ()
    );
    // verilator lint_on PINCONNECTEMPTY

    assign o_bank[b].open = open_r[b];
    assign o_bank[b].row  = row_r[b];
  end

  // ---------------------------------------------------------------------------------------------
  // Bank groups of each rank
  // ---------------------------------------------------------------------------------------------
  for (genvar r = 0; r < NR; r++) begin : g_rank
    logic row_here;
    logic col_here;

    assign row_here = (i_row.rank == RANK_W'(r));
    assign col_here = (i_col.addr.rank == RANK_W'(r));

    for (genvar g = 0; g < NUM_BG; g++) begin : g_bg
      logic row_bg;
      logic col_bg;

      assign row_bg = row_here && (i_row.bg == BG_W'(g));
      assign col_bg = col_here && (i_col.addr.bg == BG_W'(g));

      // verilator lint_off PINCONNECTEMPTY
      // (single-rule counters have no tag)
      ard_cim_cnt #(
        .W (GCW),
        .TW(1)
      ) u_act (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_ld_a (r_act && row_bg),
        .i_val_a(at_phase(i_dly.rrd_l, i_row.phase)),
        .i_tag_a(1'b0),
        .i_ld_b (1'b0),
        .i_val_b('0),
        .i_tag_b(1'b0),
        .o_val  (o_bg[r][g].act),
        .o_tag  ()
      );

      ard_cim_cnt #(
        .W (GCW),
        .TW(1)
      ) u_wr (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_ld_a (c_any && col_bg),
        .i_val_a(at_phase(c_rd ? i_dly.ccd_l : i_dly.wccd_l, i_col.phase)),
        .i_tag_a(1'b0),
        .i_ld_b (1'b0),
        .i_val_b('0),
        .i_tag_b(1'b0),
        .o_val  (o_bg[r][g].wr),
        .o_tag  ()
      );
      // verilator lint_on PINCONNECTEMPTY

      ard_cim_cnt #(
        .W (GCW),
        .TW(1)
      ) u_rd (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_ld_a (c_any && col_bg),
        .i_val_a(at_phase(c_rd ? i_dly.ccd_l : i_dly.wtr_l, i_col.phase)),
        .i_tag_a(c_rd ? TAG_BG_RD_TCCD : TAG_BG_RD_TWTR),
        .i_ld_b (1'b0),
        .i_val_b('0),
        .i_tag_b(1'b0),
        .o_val  (o_bg[r][g].rd),
        .o_tag  (o_bg[r][g].rd_tag)
      );
    end

    // -------------------------------------------------------------------------------------------
    // Rank: flags
    // -------------------------------------------------------------------------------------------
    logic pd_r;
    logic sr_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pd_r <= 1'b0;
        sr_r <= 1'b0;
      end else if (row_here) begin
        if (r_pde) begin
          pd_r <= 1'b1;
        end
        if (r_pdx) begin
          pd_r <= 1'b0;
        end
        if (r_sre) begin
          sr_r <= 1'b1;
        end
        if (r_srx) begin
          sr_r <= 1'b0;
        end
      end
    end

    assign o_rank[r].pd       = pd_r;
    assign o_rank[r].sr       = sr_r;
    assign o_rank[r].open_any = |open_r[r*BANKS_PER_RANK+:BANKS_PER_RANK];

    // -------------------------------------------------------------------------------------------
    // Rank: ACT spacing and the four-activate window. faw_r[k] holds the window end of one of
    // the last four ACTs; faw_ptr_r points at the oldest, which the next ACT replaces.
    // -------------------------------------------------------------------------------------------
    logic [1:0]             faw_ptr_r;
    nck_t [FAW_N-1:0]       faw_val;

    // verilator lint_off PINCONNECTEMPTY
    // (single-rule counters have no tag)
    ard_cim_cnt #(
      .W (GCW),
      .TW(1)
    ) u_act (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (r_act && row_here),
      .i_val_a(at_phase(i_dly.rrd_s, i_row.phase)),
      .i_tag_a(1'b0),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .i_tag_b(1'b0),
      .o_val  (o_rank[r].act),
      .o_tag  ()
    );

    for (genvar k = 0; k < FAW_N; k++) begin : g_faw
      ard_cim_cnt #(
        .W (GCW),
        .TW(1)
      ) u_faw (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_ld_a (r_act && row_here && (faw_ptr_r == 2'(k))),
        .i_val_a(at_phase(i_dly.faw, i_row.phase)),
        .i_tag_a(1'b0),
        .i_ld_b (1'b0),
        .i_val_b('0),
        .i_tag_b(1'b0),
        .o_val  (faw_val[k]),
        .o_tag  ()
      );
    end
    // verilator lint_on PINCONNECTEMPTY

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        faw_ptr_r <= '0;
      end else if (r_act && row_here) begin
        faw_ptr_r <= faw_ptr_r + 2'd1;
      end
    end

    assign o_rank[r].faw = faw_val[faw_ptr_r];

    // -------------------------------------------------------------------------------------------
    // Rank: column commands and the data bus
    // -------------------------------------------------------------------------------------------
    logic [1:0] rd_tag;
    nck_t       rd_ld;
    nck_t       wr_ld;
    logic       wr_tag;

    always_comb begin
      if (col_here) begin
        rd_ld  = at_phase(c_rd ? i_dly.ccd_s : i_dly.wtr_s, i_col.phase);
        rd_tag = c_rd ? TAG_RK_RD_TCCD : TAG_RK_RD_TWTR;
        wr_ld  = at_phase(c_rd ? i_dly.ccd_s : i_dly.wccd_s, i_col.phase);
        wr_tag = TAG_RK_WR_TCCD;
      end else begin
        rd_ld  = at_phase(c_rd ? i_dly.rd2rd_r : i_dly.wr2rd_r, i_col.phase);
        rd_tag = TAG_RK_RD_BUS;
        wr_ld  = at_phase(c_rd ? i_dly.rd2wr : i_dly.wr2wr_r, i_col.phase);
        wr_tag = TAG_RK_WR_BUS;
      end
    end

    ard_cim_cnt #(
      .W (GCW),
      .TW(2)
    ) u_rd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (c_any),
      .i_val_a(rd_ld),
      .i_tag_a(rd_tag),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .i_tag_b('0),
      .o_val  (o_rank[r].rd),
      .o_tag  (o_rank[r].rd_tag)
    );

    // A read turns the bus around for writes of every rank, its own included.
    ard_cim_cnt #(
      .W (GCW),
      .TW(1)
    ) u_wr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (c_any),
      .i_val_a(wr_ld),
      .i_tag_a(wr_tag),
      .i_ld_b (c_rd && col_here),
      .i_val_b(at_phase(i_dly.rd2wr, i_col.phase)),
      .i_tag_b(TAG_RK_WR_BUS),
      .o_val  (o_rank[r].wr),
      .o_tag  (o_rank[r].wr_tag)
    );

    // -------------------------------------------------------------------------------------------
    // Rank: busy counters
    // -------------------------------------------------------------------------------------------
    logic       any_ld;
    nck_t       any_val;
    logic [1:0] any_tag;
    logic       idle_ap;
    nck_t       idle_ap_val;
    logic       pre_open;     // the PRE of this cycle closes an open bank of the rank

    always_comb begin
      any_ld  = row_here && (r_zqcs || r_zqcl || r_pdx || r_srx);
      any_val = at_phase(i_dly.zqcs, i_row.phase);
      any_tag = TAG_ANY_TZQ;
      if (r_zqcl) begin
        any_val = at_phase(i_dly.zqcl, i_row.phase);
      end
      if (r_pdx) begin
        any_val = at_phase(i_dly.xp, i_row.phase);
        any_tag = TAG_ANY_TXP;
      end
      if (r_srx) begin
        any_val = at_phase(i_dly.xs, i_row.phase);
        any_tag = TAG_ANY_TXS;
      end
    end

    // Auto-precharge of a RDA/WRA to an open bank of this rank: tRP before REF/MRS/ZQ/SRE from
    // its start (the bank's own ACT counter holds the same time).
    always_comb begin
      pre_open    = 1'b0;
      idle_ap     = 1'b0;
      idle_ap_val = '0;
      for (int k = 0; k < BANKS_PER_RANK; k++) begin
        if ({i_row.bg, i_row.ba} == RBANK_W'(k)) begin
          pre_open = open_r[r*BANKS_PER_RANK+k];
        end
      end
      for (int k = 0; k < BANKS_PER_RANK; k++) begin
        if (col_here && c_ap && c_any && ({i_col.addr.bg, i_col.addr.ba} == RBANK_W'(k))) begin
          idle_ap     = open_r[r*BANKS_PER_RANK+k];
          idle_ap_val = ap_start[r*BANKS_PER_RANK+k] + i_dly.rp;
        end
      end
    end

    ard_cim_cnt #(
      .W (RCW),
      .TW(2)
    ) u_any (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (any_ld),
      .i_val_a(any_val),
      .i_tag_a(any_tag),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .i_tag_b('0),
      .o_val  (o_rank[r].any),
      .o_tag  (o_rank[r].any_tag)
    );

    // verilator lint_off PINCONNECTEMPTY
    // (single-rule counters have no tag)
    ard_cim_cnt #(
      .W (RCW),
      .TW(1)
    ) u_rfc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (row_here && r_ref),
      .i_val_a(at_phase(i_dly.rfc, i_row.phase)),
      .i_tag_a(1'b0),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .i_tag_b(1'b0),
      .o_val  (o_rank[r].rfc),
      .o_tag  ()
    );

    ard_cim_cnt #(
      .W (RCW),
      .TW(1)
    ) u_mod (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (row_here && r_mrs),
      .i_val_a(at_phase(i_dly.mod, i_row.phase)),
      .i_tag_a(1'b0),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .i_tag_b(1'b0),
      .o_val  (o_rank[r].mod),
      .o_tag  ()
    );

    ard_cim_cnt #(
      .W (RCW),
      .TW(1)
    ) u_mrd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (row_here && r_mrs),
      .i_val_a(at_phase(i_dly.mrd, i_row.phase)),
      .i_tag_a(1'b0),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .i_tag_b(1'b0),
      .o_val  (o_rank[r].mrd),
      .o_tag  ()
    );

    // tRP before REF, MRS, ZQ and SRE: from a PRE/PREA that closes an open bank of the rank,
    // or from an auto-precharge start.
    ard_cim_cnt #(
      .W (BCW + 1),
      .TW(1)
    ) u_idle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (row_here && ((r_pre && pre_open) || (r_prea && o_rank[r].open_any))),
      .i_val_a(at_phase(i_dly.rp, i_row.phase)),
      .i_tag_a(1'b0),
      .i_ld_b (idle_ap),
      .i_val_b(idle_ap_val),
      .i_tag_b(1'b0),
      .o_val  (o_rank[r].idle),
      .o_tag  ()
    );

    ard_cim_cnt #(
      .W (BCW),
      .TW(1)
    ) u_pden (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (col_here && c_any),
      .i_val_a(at_phase(c_rd ? i_dly.rdpden : i_dly.wrpden, i_col.phase)),
      .i_tag_a(1'b0),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .i_tag_b(1'b0),
      .o_val  (o_rank[r].pden),
      .o_tag  ()
    );

    ard_cim_cnt #(
      .W (GCW),
      .TW(1)
    ) u_cke (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (row_here && (r_pde || r_pdx || r_sre || r_srx)),
      .i_val_a(at_phase(r_sre ? i_dly.ckesr : i_dly.cke, i_row.phase)),
      .i_tag_a(1'b0),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .i_tag_b(1'b0),
      .o_val  (o_rank[r].cke),
      .o_tag  ()
    );
    // verilator lint_on PINCONNECTEMPTY
  end


endmodule
