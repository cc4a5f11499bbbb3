// ard_cim_state_bank: shadow state of one bank for the command integrity monitor.
// Function: open/idle with the open row, the auto-precharge flags and one counter per rule:
// tRC, tRP (from every PRE/PREA to the bank, or from an auto-precharge: RDA/WRA + tRTP/tWR +
// tRP, and ACT + tRAS + tRP when tRAS delays it), tRAS, tRCD, tRTP, tWR and WR to RDA. Every
// counter registers its per-phase verdict (ard_cim_cnt). The load values come formed from
// ard_cim_state (once per command for all banks).
// Updated only from the final commands that the monitor lets pass.
// Latency: a command of cycle c is in o_bank from cycle c+1.
// Handshakes: none.
module ard_cim_state_bank
  import ard_pkg::*;
  import ard_cim_pkg::*;
#(
  parameter cfg_t        CFG  = CFG_SERVER_RDIMM,
  parameter int unsigned BANK = 0  // global bank index {rank, bank group, bank}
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
  input  logic                                  i_mpr,   // the bank's rank is in MPR mode
  output bank_st_t                              o_bank
);

  if (!cfg_ok(CFG) || (BANK >= CFG.NUM_GBANKS)) begin : g_cfg_check
    $error("ard_cim_state_bank: unsupported configuration or bank index");
  end

  // Only the tRAS counter's value is read (the WR to RDA rule).
  // verilator lint_off PINCONNECTEMPTY
  localparam logic [RANK_W-1:0] BR = RANK_W'(BANK / BANKS_PER_RANK);
  localparam logic [RBANK_W-1:0] BB = RBANK_W'(BANK % BANKS_PER_RANK);

  logic             open_r;
  logic [ROW_W-1:0] row_r;
  busy_t            act_rp;  // tRP verdict (ACT, and the rank's idle rule)

  logic  row_rank;
  logic  row_hit;
  logic  col_hit;
  logic  act_here;   // this bank is activated by the row command
  logic  pre_here;   // this bank is precharged by the row command
  logic  pre_any;    // the row command is a PRE or PREA to this bank, open or not
  logic  ap_here;    // this bank is auto-precharged by the column command
  logic  ap_last;    // the auto-precharge comes after this cycle's ACT of the bank, if any
  logic  open_nxt;
  logic  ap_r;       // the bank was closed by an auto-precharge (until its next ACT)
  logic  ap_nxt;
  logic  ap_rd_r;    // ... by an RDA
  logic  ap_rd_nxt;
  busy_t rp_busy;
  busy_t ras_rp_busy;
  nck_t  ras_val;    // nCK to ACT + tRAS
  logic  ras_covers; // tRAS delays an RDA's auto-precharge past this WR's write recovery
  nck_t  l_rda;

  always_comb begin
    row_rank = (i_row.rank == BR);
    row_hit  = row_rank && ({i_row.bg, i_row.ba} == BB);
    col_hit  = (i_col.addr.rank == BR) && ({i_col.addr.bg, i_col.addr.ba} == BB);
    act_here = i_cmd.row_act && row_hit;
    pre_any  = (i_cmd.row_pre && row_hit) || (i_cmd.row_prea && row_rank);
    pre_here = open_r && pre_any;
    ap_here  = i_cmd.col_any && col_hit && i_cmd.col_ap && !i_mpr;
    ap_last  = ap_here && !(act_here && i_cmd.col_first);
    open_nxt = open_r;
    ap_nxt   = ap_r;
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
      ap_rd_nxt = i_cmd.col_rd_code;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      ap_r      <= 1'b0;
      ap_rd_r   <= 1'b0;
    end else begin
      open_r <= open_nxt;
      ap_r      <= ap_nxt;
      ap_rd_r   <= ap_rd_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (act_here) begin
      row_r <= i_row.row;
    end
  end

  // tRC from the ACT.
  ard_cim_cnt #(
    .W(BCW)
  ) u_rc (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ld_a (act_here),
    .i_val_a(i_ld.rc),
    .i_ld_b (1'b0),
    .i_val_b('0),
    .o_busy (o_bank.act_rc),
    .o_val  ()
  );

  // tRP from every PRE/PREA to the bank (row port) or from an auto-precharge (column port,
  // the tRTP/tWR part). The DDR4 SDRAM standard ("Precharge Command") allows a PRE to an idle
  // bank and to one whose row is already precharging, and counts the precharge period from
  // the last precharge command to the bank: a PRE to a closed bank starts tRP again. The
  // larger value wins (a PRE before the auto-precharge starts, flagged, shortens nothing).
  ard_cim_cnt #(
    .W       (BCW),
    .KEEP_MAX(1'b1)
  ) u_rp (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ld_a (pre_any),
    .i_val_a(i_ld.rp),
    .i_ld_b (ap_here),
    .i_val_b(i_ld.ap),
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
    .i_val_a(i_ld.ras_rp),
    .i_ld_b (1'b0),
    .i_val_b('0),
    .o_busy (ras_rp_busy),
    .o_val  ()
  );

  assign act_rp = rp_busy | (ras_rp_busy & {DFI_PHASES{ap_r}});

  ard_cim_cnt #(
    .W(BCW)
  ) u_ras (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ld_a (act_here),
    .i_val_a(i_ld.ras),
    .i_ld_b (1'b0),
    .i_val_b('0),
    .o_busy (o_bank.ras),
    .o_val  (ras_val)
  );

  // WR to RDA: the auto-precharge of an RDA starts AL + tRTP after it, or at ACT + tRAS if
  // that is later; it does not wait for the write recovery of an earlier WR, which must have
  // ended by then (DDR4 SDRAM standard: WR to precharge AL + CWL + BL/2 + tWR). The counter
  // runs wr - rtp from each WR, unless ACT + tRAS already lies at or after the WR's recovery
  // end (the compare is of values only; the block decision is the load enable). An ACT
  // clears it: only the WRs of the current activation count.
  always_comb begin
    ras_covers = (act_here ? i_ld.ras_end_act : ras_val) >= i_ld.wr_end_now;
    l_rda      = ras_covers ? '0 : i_ld.wr_rda;
  end

  ard_cim_cnt #(
    .W(BCW)
  ) u_wr_rda (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ld_a (i_cmd.col_wr && col_hit),
    .i_val_a(l_rda),
    .i_ld_b (act_here),
    .i_val_b('0),
    .o_busy (o_bank.wr_rda),
    .o_val  ()
  );

  ard_cim_cnt #(
    .W(BCW)
  ) u_rcd (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ld_a (act_here),
    .i_val_a(i_ld.rcd),
    .i_ld_b (1'b0),
    .i_val_b('0),
    .o_busy (o_bank.rcd),
    .o_val  ()
  );

  ard_cim_cnt #(
    .W(BCW)
  ) u_rtp (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ld_a (i_cmd.col_rd && col_hit),
    .i_val_a(i_ld.rtp),
    .i_ld_b (1'b0),
    .i_val_b('0),
    .o_busy (o_bank.rtp),
    .o_val  ()
  );

  ard_cim_cnt #(
    .W(BCW)
  ) u_wr (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ld_a (i_cmd.col_wr && col_hit),
    .i_val_a(i_ld.wr),
    .i_ld_b (1'b0),
    .i_val_b('0),
    .o_busy (o_bank.wr),
    .o_val  ()
  );

  assign o_bank.open   = open_r;
  assign o_bank.ap     = ap_r;
  assign o_bank.ap_rd  = ap_rd_r;
  assign o_bank.row    = row_r;
  assign o_bank.act_rp = act_rp;
  // verilator lint_on PINCONNECTEMPTY

endmodule
