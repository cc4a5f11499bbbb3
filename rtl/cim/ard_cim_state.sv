// ard_cim_state: shadow bank and rank state of the command integrity monitor.
// Function: per bank open/idle with the open row and one counter per rule: tRC, tRP (from every
// PRE/PREA to it, or from an auto-precharge: RDA/WRA + tRTP/tWR + tRP, and ACT + tRAS + tRP
// when tRAS delays it), tRAS, tRCD, tRTP, tWR, WR to RDA; per bank group of a rank tRRD_L,
// tCCD_L (RD to RD, WR to WR), tWTR_L; per rank tRRD_S, tFAW (the last four ACTs), tCCD_S (RD
// to RD, WR to WR), tWTR_S, the data-bus rules across ranks, tXP, tXS, tZQ, tRFC, tMOD, tMRD,
// power-down entry, tCKE, the power-down and self-refresh flags, the MPR mode (MRS to MR3), the
// REF owed between SRX and SRE and the extra REFs of the 2x / 4x mode owed after SRX (none
// while a recovery has left the REF count uncertain, i_ref_unsure). Every counter registers its
// per-phase verdict (ard_cim_cnt), so the checks only select. The load values (delay plus
// phase) are formed once per command, not per counter.
// Updated only from the final commands that the monitor lets pass (i_row / i_col with valid =
// issued on the DFI); a blocked command leaves the state unchanged. A column command code
// outside RD/RDA/WR/WRA is taken as the WR that ard_dfi_cmd puts on the bus for it.
// Structure: the command decode and the load values here, one ard_cim_state_bank per bank and
// one ard_cim_state_rank per rank.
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
  // Recovery: pulse per rank, its REF count since the last SRX or mode change is uncertain
  input  logic     [CFG.NUM_RANKS-1:0]          i_ref_unsure,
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

  // ---------------------------------------------------------------------------------------------
  // Command decode
  // ---------------------------------------------------------------------------------------------
  cim_cmd_t cmd;

  always_comb begin
    cmd.row_act     = i_row.valid && (i_row.cmd == CMD_ACT);
    cmd.row_pre     = i_row.valid && (i_row.cmd == CMD_PRE);
    cmd.row_prea    = i_row.valid && (i_row.cmd == CMD_PREA);
    cmd.row_ref     = i_row.valid && (i_row.cmd == CMD_REF);
    cmd.row_mrs     = i_row.valid && (i_row.cmd == CMD_MRS);
    cmd.row_mr3     = cmd.row_mrs && ({i_row.bg[0], i_row.ba} == MR_ADDR_MR3);
    cmd.row_zq      = i_row.valid && ((i_row.cmd == CMD_ZQCS) || (i_row.cmd == CMD_ZQCL));
    cmd.row_pde     = i_row.valid && (i_row.cmd == CMD_PDE);
    cmd.row_pdx     = i_row.valid && (i_row.cmd == CMD_PDX);
    cmd.row_sre     = i_row.valid && (i_row.cmd == CMD_SRE);
    cmd.row_srx     = i_row.valid && (i_row.cmd == CMD_SRX);
    cmd.col_any     = i_col.valid;
    cmd.col_rd      = i_col.valid && is_rd_cmd(i_col.cmd);
    cmd.col_wr      = i_col.valid && !is_rd_cmd(i_col.cmd);
    cmd.col_ap      = (i_col.cmd == CMD_RDA) || (i_col.cmd == CMD_WRA);
    cmd.col_rd_code = is_rd_cmd(i_col.cmd);
    cmd.col_first   = i_row.valid && i_col.valid && (i_col.phase < i_row.phase);
  end

  // ---------------------------------------------------------------------------------------------
  // Load values: delay plus the command's phase, for the next cycle's start (one per delay)
  // ---------------------------------------------------------------------------------------------
  cim_ld_t ld;

  // Row command
  always_comb begin
    ld.rc     = ld_next(i_dly.rc, i_row.phase);
    ld.rp     = ld_next(i_dly.rp, i_row.phase);
    ld.ras    = ld_next(i_dly.ras, i_row.phase);
    ld.ras_rp = ld_next(i_dly.ras_rp, i_row.phase);
    ld.rcd    = ld_next(i_dly.rcd, i_row.phase);
    ld.rrd_s  = ld_next(i_dly.rrd_s, i_row.phase);
    ld.rrd_l  = ld_next(i_dly.rrd_l, i_row.phase);
    ld.faw    = ld_next(i_dly.faw, i_row.phase);
    ld.rfc    = ld_next(i_dly.rfc, i_row.phase);
    ld.xs     = ld_next(i_dly.xs, i_row.phase);
    ld.xsdll  = ld_next(i_dly.xsdll, i_row.phase);
    ld.xp     = ld_next(i_dly.xp, i_row.phase);
    ld.mrd    = ld_next(i_dly.mrd, i_row.phase);
    ld.mod    = ld_next(i_dly.mod, i_row.phase);
    ld.zq     = ld_next((i_row.cmd == CMD_ZQCL) ? i_dly.zqcl : i_dly.zqcs, i_row.phase);
    ld.cke    = ld_next((i_row.cmd == CMD_SRE) ? i_dly.ckesr : i_dly.cke, i_row.phase);
    ld.ras_end_act = i_dly.ras + nck_t'(i_row.phase);
  end

  // Column command
  always_comb begin
    ld.rtp    = ld_next(i_dly.rtp, i_col.phase);
    ld.wr     = ld_next(i_dly.wr, i_col.phase);
    ld.ap     = ld_next(is_rd_cmd(i_col.cmd) ? i_dly.rtp_rp : i_dly.wr_rp, i_col.phase);
    ld.ccd_s  = ld_next(i_dly.ccd_s, i_col.phase);
    ld.ccd_l  = ld_next(i_dly.ccd_l, i_col.phase);
    ld.wtr_s  = ld_next(i_dly.wtr_s, i_col.phase);
    ld.wtr_l  = ld_next(i_dly.wtr_l, i_col.phase);
    ld.wburst = ld_next(i_dly.wburst, i_col.phase);
    ld.rd2rd  = ld_next(i_dly.rd2rd_r, i_col.phase);
    ld.wr2wr  = ld_next(i_dly.wr2wr_r, i_col.phase);
    ld.wr2rd  = ld_next(i_dly.wr2rd_r, i_col.phase);
    ld.rd2wr  = ld_next(i_dly.rd2wr, i_col.phase);
    ld.rdpden = ld_next(i_dly.rdpden, i_col.phase);
    ld.wrpden = ld_next(i_dly.wrpden, i_col.phase);
    ld.wr_rda = ld_next(i_dly.wr_rda, i_col.phase);
    ld.wr_end_now = i_dly.wr + nck_t'(i_col.phase);
  end

  // ---------------------------------------------------------------------------------------------
  // MPR mode per rank: an MRS to MR3 sets it with A2 = 1 and clears it with A2 = 0. Its timing
  // (tMRD, tMOD to the MPR read and after the exit) is the rank's tMOD and tMRD counters. In MPR
  // mode a RDA is a RD (the standard ignores its auto-precharge), so it closes no bank.
  // ---------------------------------------------------------------------------------------------
  logic [NR-1:0] mpr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mpr_r <= '0;
    end else begin
      for (int r = 0; r < NR; r++) begin
        if (cmd.row_mr3 && (i_row.rank == RANK_W'(r))) begin
          mpr_r[r] <= i_row.row[MR3_MPR_BIT];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Banks (ard_cim_state_bank), then ranks and their bank groups (ard_cim_state_rank), which
  // read their banks' open flags and tRP verdicts
  // ---------------------------------------------------------------------------------------------
  for (genvar b = 0; b < NB; b++) begin : g_bank
    ard_cim_state_bank #(
      .CFG (CFG),
      .BANK(b)
    ) u_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_cmd  (cmd),
      .i_ld   (ld),
      .i_row  (i_row),
      .i_col  (i_col),
      .i_mpr  (mpr_r[b/BANKS_PER_RANK]),
      .o_bank (o_bank[b])
    );
  end

  for (genvar r = 0; r < NR; r++) begin : g_rank
    logic  [BANKS_PER_RANK-1:0] bank_open;
    busy_t [BANKS_PER_RANK-1:0] bank_act_rp;

    always_comb begin
      for (int k = 0; k < BANKS_PER_RANK; k++) begin
        bank_open[k]   = o_bank[r*BANKS_PER_RANK+k].open;
        bank_act_rp[k] = o_bank[r*BANKS_PER_RANK+k].act_rp;
      end
    end

    ard_cim_state_rank #(
      .CFG (CFG),
      .RANK(r)
    ) u_rank (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cmd        (cmd),
      .i_ld         (ld),
      .i_row        (i_row),
      .i_col        (i_col),
      .i_dly        (i_dly),
      .i_mpr        (mpr_r[r]),
      .i_ref_unsure (i_ref_unsure[r]),
      .i_bank_open  (bank_open),
      .i_bank_act_rp(bank_act_rp),
      .o_bg         (o_bg[r]),
      .o_rank       (o_rank[r])
    );
  end

endmodule
