// ard_cim_state_rank: shadow state of one rank and its bank groups for the command integrity
// monitor.
// Function: per bank group tRRD_L, tCCD_L (RD to RD, WR to WR), tWTR_L; per rank tRRD_S, tFAW
// (the last four ACTs), tCCD_S (RD to RD, WR to WR), tWTR_S, the data-bus rules across ranks,
// tXP, tXS, tXSDLL, tZQ, tRFC, tMOD, tMRD, power-down entry, tCKE, the power-down and
// self-refresh flags, the REF owed between SRX and SRE and the extra REFs of the 2x / 4x mode
// owed after SRX (none after an SRX while a recovery has left the rank's REF count
// uncertain); the idle rule (tRP of every bank) and the open flag of the rank from its banks'
// state. The load values come formed from ard_cim_state.
// Updated only from the final commands that the monitor lets pass.
// Latency: a command of cycle c is in o_rank / o_bg from cycle c+1.
// Handshakes: none.
module ard_cim_state_rank
  import ard_pkg::*;
  import ard_cim_pkg::*;
#(
  parameter cfg_t        CFG  = CFG_SERVER_RDIMM,
  parameter int unsigned RANK = 0
) (
  input  logic                                  i_clk,
  input  logic                                  i_rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // (each block reads only its own fields of the shared decode, load values and commands)
  // Command of this cycle: decoded strobes and load values of ard_cim_state
  input  cim_cmd_t                              i_cmd,
  input  cim_ld_t                               i_ld,
  input  row_cmd_t                              i_row,
  input  col_cmd_t                              i_col,
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // (only the refresh mode is read of the delays; the counters take the load values)
  input  cim_dly_t                              i_dly,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                                  i_mpr,          // the rank is in MPR mode
  input  logic                                  i_ref_unsure,   // pulse: REF count uncertain
  input  logic  [BANKS_PER_RANK-1:0]            i_bank_open,    // open flags of its banks
  input  busy_t [BANKS_PER_RANK-1:0]            i_bank_act_rp,  // tRP verdicts of its banks
  output bg_st_t [NUM_BG-1:0]                   o_bg,
  output rank_st_t                              o_rank
);

  if (!cfg_ok(CFG) || (RANK >= CFG.NUM_RANKS)) begin : g_cfg_check
    $error("ard_cim_state_rank: unsupported configuration or rank index");
  end

  localparam int unsigned FAW_N = 4;  // ACTs inside one tFAW window

  // verilator lint_off PINCONNECTEMPTY
  logic row_here;
  logic col_here;

  assign row_here = (i_row.rank == RANK_W'(RANK));
  assign col_here = (i_col.addr.rank == RANK_W'(RANK));

  for (genvar g = 0; g < NUM_BG; g++) begin : g_bg
    logic row_bg;
    logic col_bg;

    assign row_bg = row_here && (i_row.bg == BG_W'(g));
    assign col_bg = col_here && (i_col.addr.bg == BG_W'(g));

    ard_cim_cnt #(
      .W(GCW)
    ) u_act (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (i_cmd.row_act && row_bg),
      .i_val_a(i_ld.rrd_l),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .o_busy (o_bg[g].act),
      .o_val  ()
    );

    // tCCD_L holds between two reads and between two writes (a write after a read waits for
    // the read-to-write turnaround, a read after a write for tWTR_L), as in the timing engine.
    ard_cim_cnt #(
      .W(GCW)
    ) u_ccd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (i_cmd.col_rd && col_bg),
      .i_val_a(i_ld.ccd_l),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .o_busy (o_bg[g].ccd),
      .o_val  ()
    );

    ard_cim_cnt #(
      .W(GCW)
    ) u_ccd_wr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (i_cmd.col_wr && col_bg),
      .i_val_a(i_ld.ccd_l),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .o_busy (o_bg[g].ccd_wr),
      .o_val  ()
    );

    ard_cim_cnt #(
      .W(GCW)
    ) u_wtr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (i_cmd.col_wr && col_bg),
      .i_val_a(i_ld.wtr_l),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .o_busy (o_bg[g].wtr),
      .o_val  ()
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
      if (i_cmd.row_pde) begin
        pd_r <= 1'b1;
      end
      if (i_cmd.row_pdx) begin
        pd_r <= 1'b0;
      end
      if (i_cmd.row_sre) begin
        sr_r <= 1'b1;
      end
      if (i_cmd.row_srx) begin
        sr_r <= 1'b0;
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Rank: refresh around self-refresh (DDR4 SDRAM standard, "Self-Refresh Operation" and
  // "Fine Granularity Refresh Mode"). At least one REF between an SRX and the next SRE. In
  // 2x (4x) mode, a count of REFs since the last SRX or refresh-mode change that is not a
  // multiple of 2 (4) at the SRX asks for 2 (4) extra REFs before the next ACT or column
  // command. The mode is MR3 A8:A6 of the last MRS to MR3 of the rank on the bus, or
  // REF_CTRL before the first one; the count restarts when the mode changes. An ACT or
  // column command that passes with REFs owed clears them (the DRAM's refresh state is lost
  // anyway; it is flagged once). After a recovery that re-issued a REF of the alert window
  // (i_ref_unsure) the DRAM may have executed fewer REFs than the monitor let pass: the count
  // is uncertain until it restarts, and an SRX in that time asks for no extra REF (the
  // monitor is never stricter than the standard; the refresh manager sends them).
  // -------------------------------------------------------------------------------------------
  logic       need_ref_r;
  logic       unsure_r;    // the REF count since the last SRX or mode change is uncertain
  logic       mr3_seen_r;
  logic [1:0] mr3_mode_r;
  logic [1:0] cmode_r;     // the mode the REFs were counted in
  logic [1:0] rcnt_r;      // REFs since the last SRX or mode change, modulo 4
  logic [2:0] extra_r;     // extra REFs owed after SRX
  logic [1:0] mode_now;
  logic [1:0] mr3_new;

  assign mode_now = mr3_seen_r ? mr3_mode_r : i_dly.fgr;
  assign mr3_new  = mr3_fgr(i_row.row[MR3_FGR_LSB+:3]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      need_ref_r <= 1'b0;
      mr3_seen_r <= 1'b0;
      mr3_mode_r <= FGR_MODE_1X;
      cmode_r    <= FGR_MODE_1X;
      rcnt_r     <= '0;
      extra_r    <= '0;
      unsure_r   <= 1'b0;
    end else begin
      if (i_ref_unsure) begin
        unsure_r <= 1'b1;
      end
      if (row_here && i_cmd.row_mr3) begin
        mr3_seen_r <= 1'b1;
        mr3_mode_r <= mr3_new;
        if (mr3_new != cmode_r) begin
          cmode_r  <= mr3_new;
          rcnt_r   <= '0;
          unsure_r <= 1'b0;
        end
      end
      if (row_here && i_cmd.row_ref) begin
        need_ref_r <= 1'b0;
        if (mode_now != cmode_r) begin
          cmode_r  <= mode_now;
          rcnt_r   <= 2'd1;
          unsure_r <= 1'b0;
        end else begin
          rcnt_r <= rcnt_r + 2'd1;
        end
        if (extra_r != '0) begin
          extra_r <= extra_r - 3'd1;
        end
      end
      if (row_here && i_cmd.row_sre && (mode_now != cmode_r)) begin
        cmode_r  <= mode_now;
        rcnt_r   <= '0;
        unsure_r <= 1'b0;
      end
      // Only an exit from self-refresh restarts the count (an SRX outside self-refresh,
      // flagged, is a CKE rise that the DRAM does not act on).
      if (row_here && i_cmd.row_srx && sr_r) begin
        need_ref_r <= 1'b1;
        rcnt_r     <= '0;
        unsure_r   <= 1'b0;
        if (unsure_r || i_ref_unsure) begin
          extra_r <= '0;
        end else if ((cmode_r == FGR_MODE_2X) && rcnt_r[0]) begin
          extra_r <= 3'd2;
        end else if ((cmode_r == FGR_MODE_4X) && (rcnt_r != '0)) begin
          extra_r <= 3'd4;
        end else begin
          extra_r <= '0;
        end
      end
      if ((row_here && i_cmd.row_act) || (col_here && i_cmd.col_any)) begin
        extra_r <= '0;
      end
    end
  end

  assign o_rank.sre_ref  = need_ref_r;
  assign o_rank.srx_ref  = (extra_r != '0);
  assign o_rank.pd       = pd_r;
  assign o_rank.mpr      = i_mpr;
  assign o_rank.sr       = sr_r;
  assign o_rank.open_any = |i_bank_open;

  // tRP before REF, MRS, ZQ and SRE: the tRP verdict of every bank of the rank.
  always_comb begin
    o_rank.idle = '0;
    for (int k = 0; k < BANKS_PER_RANK; k++) begin
      o_rank.idle |= i_bank_act_rp[k];
    end
  end

  // -------------------------------------------------------------------------------------------
  // Rank: ACT spacing and the four-activate window. faw_busy[k] is the window of one of the
  // last four ACTs; faw_ptr_r points at the oldest, which the next ACT replaces.
  // -------------------------------------------------------------------------------------------
  logic [1:0]              faw_ptr_r;
  busy_t [FAW_N-1:0]       faw_busy;

  ard_cim_cnt #(
    .W(GCW)
  ) u_act (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ld_a (i_cmd.row_act && row_here),
    .i_val_a(i_ld.rrd_s),
    .i_ld_b (1'b0),
    .i_val_b('0),
    .o_busy (o_rank.act),
    .o_val  ()
  );

  for (genvar k = 0; k < FAW_N; k++) begin : g_faw
    ard_cim_cnt #(
      .W(GCW)
    ) u_faw (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_a (i_cmd.row_act && row_here && (faw_ptr_r == 2'(k))),
      .i_val_a(i_ld.faw),
      .i_ld_b (1'b0),
      .i_val_b('0),
      .o_busy (faw_busy[k]),
      .o_val  ()
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      faw_ptr_r <= '0;
    end else if (i_cmd.row_act && row_here) begin
      faw_ptr_r <= faw_ptr_r + 2'd1;
    end
  end

  assign o_rank.faw = faw_busy[faw_ptr_r];

  // -------------------------------------------------------------------------------------------
  // Rank: column commands and the data bus
  // -------------------------------------------------------------------------------------------
  // tCCD_S: read to read and write to write only, like tCCD_L above.
  ard_cim_cnt #(
    .W(GCW)
  ) u_ccd (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ld_a (i_cmd.col_rd && col_here),
    .i_val_a(i_ld.ccd_s),
    .i_ld_b (1'b0),
    .i_val_b('0),
    .o_busy (o_rank.ccd),
    .o_val  ()
  );

  ard_cim_cnt #(
    .W(GCW)
  ) u_ccd_wr (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ld_a (i_cmd.col_wr && col_here),
    .i_val_a(i_ld.ccd_s),
    .i_ld_b (1'b0),
    .i_val_b('0),
    .o_busy (o_rank.ccd_wr),
    .o_val  ()
  );

  ard_cim_cnt #(
    .W(GCW)
  ) u_wtr (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ld_a (i_cmd.col_wr && col_here),
    .i_val_a(i_ld.wtr_s),
    .i_ld_b (1'b0),
    .i_val_b('0),
    .o_busy (o_rank.wtr),
    .o_val  ()
  );

  // A read of this rank after a burst of another rank (different delays: the larger wins).
  ard_cim_cnt #(
    .W       (GCW),
    .KEEP_MAX(1'b1)
  ) u_bus_rd (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ld_a (i_cmd.col_any && !col_here),
    .i_val_a(i_cmd.col_rd_code ? i_ld.rd2rd : i_ld.wr2rd),
    .i_ld_b (1'b0),
    .i_val_b('0),
    .o_busy (o_rank.bus_rd),
    .o_val  ()
  );

  // A write of this rank after a read of any rank, a write of another rank, or the write
  // burst of this rank (10 beats with write CRC).
  ard_cim_cnt #(
    .W       (GCW),
    .KEEP_MAX(1'b1)
  ) u_bus_wr (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ld_a (i_cmd.col_any),
    .i_val_a(i_cmd.col_rd_code ? i_ld.rd2wr : (col_here ? i_ld.wburst : i_ld.wr2wr)),
    .i_ld_b (1'b0),
    .i_val_b('0),
    .o_busy (o_rank.bus_wr),
    .o_val  ()
  );

  ard_cim_cnt #(
    .W(BCW)
  ) u_pden_rd (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ld_a (i_cmd.col_rd && col_here),
    .i_val_a(i_ld.rdpden),
    .i_ld_b (1'b0),
    .i_val_b('0),
    .o_busy (o_rank.pden_rd),
    .o_val  ()
  );

  ard_cim_cnt #(
    .W(BCW)
  ) u_pden_wr (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ld_a (i_cmd.col_wr && col_here),
    .i_val_a(i_ld.wrpden),
    .i_ld_b (1'b0),
    .i_val_b('0),
    .o_busy (o_rank.pden_wr),
    .o_val  ()
  );

  // -------------------------------------------------------------------------------------------
  // Rank: busy counters
  // -------------------------------------------------------------------------------------------
  ard_cim_cnt #(
    .W(RCW)
  ) u_xp (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ld_a (row_here && i_cmd.row_pdx),
    .i_val_a(i_ld.xp),
    .i_ld_b (1'b0),
    .i_val_b('0),
    .o_busy (o_rank.xp),
    .o_val  ()
  );

  ard_cim_cnt #(
    .W(RCW)
  ) u_xs (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ld_a (row_here && i_cmd.row_srx),
    .i_val_a(i_ld.xs),
    .i_ld_b (1'b0),
    .i_val_b('0),
    .o_busy (o_rank.xs),
    .o_val  ()
  );

  // tXSDLL: SRX to the first command that needs the DLL locked (a read).
  ard_cim_cnt #(
    .W(RCW)
  ) u_xsdll (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ld_a (row_here && i_cmd.row_srx),
    .i_val_a(i_ld.xsdll),
    .i_ld_b (1'b0),
    .i_val_b('0),
    .o_busy (o_rank.xsdll),
    .o_val  ()
  );

  ard_cim_cnt #(
    .W(RCW)
  ) u_zq (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ld_a (row_here && i_cmd.row_zq),
    .i_val_a(i_ld.zq),
    .i_ld_b (1'b0),
    .i_val_b('0),
    .o_busy (o_rank.zq),
    .o_val  ()
  );

  ard_cim_cnt #(
    .W(RCW)
  ) u_rfc (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ld_a (row_here && i_cmd.row_ref),
    .i_val_a(i_ld.rfc),
    .i_ld_b (1'b0),
    .i_val_b('0),
    .o_busy (o_rank.rfc),
    .o_val  ()
  );

  ard_cim_cnt #(
    .W(RCW)
  ) u_mod (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ld_a (row_here && i_cmd.row_mrs),
    .i_val_a(i_ld.mod),
    .i_ld_b (1'b0),
    .i_val_b('0),
    .o_busy (o_rank.mod),
    .o_val  ()
  );

  ard_cim_cnt #(
    .W(RCW)
  ) u_mrd (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ld_a (row_here && i_cmd.row_mrs),
    .i_val_a(i_ld.mrd),
    .i_ld_b (1'b0),
    .i_val_b('0),
    .o_busy (o_rank.mrd),
    .o_val  ()
  );

  // tCKE and tCKESR (tCKE + 1): one delay apart, so a later load never falls below an
  // earlier one.
  ard_cim_cnt #(
    .W(GCW)
  ) u_cke (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ld_a (row_here && (i_cmd.row_pde || i_cmd.row_pdx || i_cmd.row_sre || i_cmd.row_srx)),
    .i_val_a(i_ld.cke),
    .i_ld_b (1'b0),
    .i_val_b('0),
    .o_busy (o_rank.cke),
    .o_val  ()
  );
  // verilator lint_on PINCONNECTEMPTY

endmodule
