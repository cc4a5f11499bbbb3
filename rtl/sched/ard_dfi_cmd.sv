// ard_dfi_cmd: DFI 1:4 command output stage.
// Function: places the row and column command (the final commands after the command integrity
// monitor's blocking) on their DFI phases (DDR4 truth table: ACT_n, RAS_n/CAS_n/WE_n also on
// A16..A14, BG, BA, A17..A0 with A10 = auto-precharge / all banks and A12 = BL8), deselect
// (CS_n high) on the other phases, the even CA parity over ACT_n, RAS_n, CAS_n, WE_n, BG, BA,
// A17..A0 (with CA parity enabled; i_par_inv inverts it on a phase for the monitor's
// diagnostic injection), CKE per rank (the PDE/PDX/SRE/SRX commands, held low by i_cke), ODT
// per rank from the programmed write/read ODT maps, dfi_rddata_en with dfi_rddata_cs_n on the
// four phases that start trddata_en phases after each RD, and the
// write-data mask: the phases (tphy_wrlat after the WR, 4 or 5 with write CRC) on which the
// write path would send the data of a WR that the monitor blocked (i_wr_drop) or that lost its
// phase to the row command. The scheduler never puts its two commands on one phase (asserted on
// its commands by ard_sched and ard_timing); the monitor's injection can (with checking only,
// the column command is flagged and passes): the row command then takes the phase, and the
// column command is dropped whole (no read data enable, no ODT, its write data masked).
// Latency: a command in i_row_cmd / i_col_cmd in cycle c is on the DFI in cycle c+1; every
// output is registered.
// Handshakes: none (the DFI command interface has no backpressure).
module ard_dfi_cmd
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_dfi_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                                     i_clk,
  input  logic                                     i_rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // (this stage uses the ODT maps, rddata latency, CA parity and CRC enables, CL, CWL and the
  // preambles; the queue index of a column command does not go to the DFI)
  input  dfi_cfg_t                                 i_dfi,
  input  tim_cfg_t                                 i_tim,
  // Commands (the final commands of the command integrity monitor)
  input  row_cmd_t                                 i_row_cmd,
  input  col_cmd_t                                 i_col_cmd,
  // verilator lint_on UNUSEDSIGNAL
  input  logic     [      DFI_PHASES-1:0]          i_par_inv,  // invert the CA parity
  // A WR of the scheduler that the monitor blocked, on its phase (the scheduler's phase, on
  // which the write path sends its data)
  input  logic                                     i_wr_drop,
  input  logic     [         PHASE_W-1:0]          i_wr_drop_phase,
  // Level that holds CKE low (the initialization sequencer's power-up), and RESET_n
  input  logic     [   CFG.NUM_RANKS-1:0]          i_cke,
  input  logic                                     i_reset_n,
  // DFI command interface, per phase
  output logic     [      DFI_PHASES-1:0][DFI_ADDR_W-1:0] o_dfi_address,
  output logic     [      DFI_PHASES-1:0][      BA_W-1:0] o_dfi_bank,
  output logic     [      DFI_PHASES-1:0][      BG_W-1:0] o_dfi_bg,
  output logic     [      DFI_PHASES-1:0]                 o_dfi_act_n,
  output logic     [      DFI_PHASES-1:0]                 o_dfi_ras_n,
  output logic     [      DFI_PHASES-1:0]                 o_dfi_cas_n,
  output logic     [      DFI_PHASES-1:0]                 o_dfi_we_n,
  output logic     [      DFI_PHASES-1:0][CFG.NUM_RANKS-1:0] o_dfi_cs_n,
  output logic     [      DFI_PHASES-1:0][CFG.NUM_RANKS-1:0] o_dfi_cke,
  output logic     [      DFI_PHASES-1:0][CFG.NUM_RANKS-1:0] o_dfi_odt,
  output logic     [      DFI_PHASES-1:0]                 o_dfi_reset_n,
  output logic     [      DFI_PHASES-1:0]                 o_dfi_parity_in,
  // DFI read data enable, per phase
  output logic     [      DFI_PHASES-1:0]                 o_dfi_rddata_en,
  output logic     [      DFI_PHASES-1:0][CFG.NUM_RANKS-1:0] o_dfi_rddata_cs_n,
  // Write data enable mask of blocked WRs, per phase (registered, aligned with the write path's
  // dfi_wrdata_en)
  output logic     [      DFI_PHASES-1:0]                 o_wrdata_mask
);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_dfi_cmd: unsupported configuration");
  end

  localparam int unsigned NR = CFG.NUM_RANKS;

  // Address bits with a fixed meaning outside ACT
  localparam int unsigned A_AP = 10;  // auto-precharge (RD/WR), all banks (PRE), long (ZQ)
  localparam int unsigned A_BL = 12;  // BC_n: 1 = BL8
  localparam int unsigned A_WE = 14;  // WE_n
  localparam int unsigned A_CAS = 15;  // CAS_n
  localparam int unsigned A_RAS = 16;  // RAS_n
  localparam int unsigned A_COL = 3;  // A9..A3 carry C9..C3

  // Delay lines: trddata_en and the read ODT delay (CL - CWL) up to 63 phases.
  localparam int unsigned DLY_DEPTH = 16;
  localparam int unsigned DLY_W = $clog2(4 * DLY_DEPTH);
  localparam int unsigned DLY_MAX = 4 * DLY_DEPTH - 1;
  localparam int unsigned LEN_W = 4;
  // ODT held for 6 nCK from the command for a BL8 burst (one more per 2 nCK preamble and for
  // the CRC beats of a write); the read data enable covers the 4 phases of the burst.
  localparam logic [LEN_W-1:0] ODT_LEN = LEN_W'(6);
  localparam logic [LEN_W-1:0] RDEN_LEN = LEN_W'(BURST_BEATS / 2);

  // One phase of the command bus
  typedef struct packed {
    logic                  act_n;
    logic [BG_W-1:0]       bg;
    logic [BA_W-1:0]       ba;
    logic [DFI_ADDR_W-1:0] addr;  // A16..A14 = RAS_n, CAS_n, WE_n outside ACT
    logic [NR-1:0]         cs_n;
  } ca_t;

  localparam ca_t CA_DESELECT = '{
      act_n: 1'b1,
      bg: '0,
      ba: '0,
      addr: DFI_ADDR_W'(7) << A_WE,
      cs_n: '1
  };

  // RAS_n, CAS_n, WE_n of a non-ACT command
  function automatic logic [DFI_ADDR_W-1:0] rcw(input logic ras_n, input logic cas_n,
                                                input logic we_n);
    return {1'b0, ras_n, cas_n, we_n, 14'd0};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Command encoding of the row and the column slot
  // ---------------------------------------------------------------------------------------------
  ca_t  row_ca;
  logic row_cs;  // the row command selects its rank (PDE, PDX and SRX are deselects)

  always_comb begin
    row_ca      = CA_DESELECT;
    row_cs      = 1'b1;
    row_ca.bg   = i_row_cmd.bg;
    row_ca.ba   = i_row_cmd.ba;
    row_ca.addr = '0;
    unique case (i_row_cmd.cmd)
      CMD_ACT: begin
        row_ca.act_n = 1'b0;
        row_ca.addr  = i_row_cmd.row;
      end
      CMD_PRE:  row_ca.addr = rcw(1'b0, 1'b1, 1'b0);
      CMD_PREA: begin
        row_ca.addr       = rcw(1'b0, 1'b1, 1'b0);
        row_ca.addr[A_AP] = 1'b1;
      end
      CMD_REF, CMD_SRE: row_ca.addr = rcw(1'b0, 1'b0, 1'b1);
      CMD_MRS: begin
        // A17 and A13..A0 carry the op code; BG/BA select the mode register.
        row_ca.addr             = rcw(1'b0, 1'b0, 1'b0);
        row_ca.addr[17]         = i_row_cmd.row[17];
        row_ca.addr[A_WE-1:0]   = i_row_cmd.row[A_WE-1:0];
      end
      CMD_ZQCS: row_ca.addr = rcw(1'b1, 1'b1, 1'b0);
      CMD_ZQCL: begin
        row_ca.addr       = rcw(1'b1, 1'b1, 1'b0);
        row_ca.addr[A_AP] = 1'b1;
      end
      default: begin
        row_ca = CA_DESELECT;
        row_cs = 1'b0;
      end
    endcase
    for (int r = 0; r < NR; r++) begin
      row_ca.cs_n[r] = !(row_cs && (i_row_cmd.rank == RANK_W'(r)));
    end
  end

  ca_t  col_ca;
  logic col_lost;  // the column command is on the row command's phase: the row command wins
  logic col_rd;
  logic col_wr;
  logic wr_mask;   // the write data of the scheduler's WR stay off the DFI

  always_comb begin
    col_lost = i_row_cmd.valid && i_col_cmd.valid && (i_row_cmd.phase == i_col_cmd.phase);
    col_rd   = i_col_cmd.valid && !col_lost && is_rd_cmd(i_col_cmd.cmd);
    col_wr   = i_col_cmd.valid && !col_lost && is_wr_cmd(i_col_cmd.cmd);
    wr_mask  = i_wr_drop || (col_lost && is_wr_cmd(i_col_cmd.cmd));
  end

  always_comb begin
    col_ca               = CA_DESELECT;
    col_ca.bg            = i_col_cmd.addr.bg;
    col_ca.ba            = i_col_cmd.addr.ba;
    col_ca.addr          = rcw(1'b1, 1'b0, is_rd_cmd(i_col_cmd.cmd));  // WE_n high: read
    col_ca.addr[A_AP]    = (i_col_cmd.cmd == CMD_RDA) || (i_col_cmd.cmd == CMD_WRA);
    col_ca.addr[A_BL]    = 1'b1;
    col_ca.addr[A_COL+:COL_W] = i_col_cmd.addr.col;
    for (int r = 0; r < NR; r++) begin
      col_ca.cs_n[r] = (i_col_cmd.addr.rank != RANK_W'(r));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Phases: the row command, the column command, or deselect. Idle phases drive the deselect
  // values (ACT_n, RAS_n, CAS_n, WE_n high, the rest low, parity of those: 0). The parity of
  // each slot's command is formed from the command fields, in parallel with the monitor's
  // valid (its block decision), so that the block reaches only the phase multiplexer.
  // ---------------------------------------------------------------------------------------------
  ca_t  [DFI_PHASES-1:0] ca_nxt;
  logic [DFI_PHASES-1:0] par_nxt;
  logic                  row_par;
  logic                  col_par;
  localparam logic DESELECT_PAR = ca_parity(
      CA_DESELECT.act_n, CA_DESELECT.bg, CA_DESELECT.ba, CA_DESELECT.addr
  );

  always_comb begin
    row_par = ca_parity(row_ca.act_n, row_ca.bg, row_ca.ba, row_ca.addr);
    col_par = ca_parity(col_ca.act_n, col_ca.bg, col_ca.ba, col_ca.addr);
    for (int q = 0; q < DFI_PHASES; q++) begin
      if (i_row_cmd.valid && (i_row_cmd.phase == PHASE_W'(q))) begin
        ca_nxt[q]  = row_ca;
        par_nxt[q] = row_par;
      end else if (i_col_cmd.valid && (i_col_cmd.phase == PHASE_W'(q))) begin
        ca_nxt[q]  = col_ca;
        par_nxt[q] = col_par;
      end else begin
        ca_nxt[q]  = CA_DESELECT;
        par_nxt[q] = DESELECT_PAR;
      end
      par_nxt[q] = i_dfi.ca_parity_en && (par_nxt[q] ^ i_par_inv[q]);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // CKE: low from the phase of a PDE or SRE on, high from the phase of a PDX or SRX on, and
  // low whenever i_cke is low.
  // ---------------------------------------------------------------------------------------------
  logic [NR-1:0]                 cke_state_r;
  logic [NR-1:0]                 cke_state_nxt;
  logic [DFI_PHASES-1:0][NR-1:0] cke_nxt;
  logic                          cke_cmd;
  logic                          cke_level;

  always_comb begin
    cke_cmd = i_row_cmd.valid && ((i_row_cmd.cmd == CMD_PDE) || (i_row_cmd.cmd == CMD_PDX) ||
                                  (i_row_cmd.cmd == CMD_SRE) || (i_row_cmd.cmd == CMD_SRX));
    cke_level = (i_row_cmd.cmd == CMD_PDX) || (i_row_cmd.cmd == CMD_SRX);
    for (int r = 0; r < NR; r++) begin
      cke_state_nxt[r] = (cke_cmd && (i_row_cmd.rank == RANK_W'(r))) ? cke_level : cke_state_r[r];
      for (int q = 0; q < DFI_PHASES; q++) begin
        if (cke_cmd && (i_row_cmd.rank == RANK_W'(r)) && (PHASE_W'(q) >= i_row_cmd.phase)) begin
          cke_nxt[q][r] = i_cke[r] && cke_level;
        end else begin
          cke_nxt[q][r] = i_cke[r] && cke_state_r[r];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cke_state_r <= '1;
    end else begin
      cke_state_r <= cke_state_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // ODT: write ODT from the WR's nCK, read ODT from the RD's nCK + CL - CWL (the DRAM applies
  // the write latency to its ODT pin, so this aligns the termination with the read burst).
  // ---------------------------------------------------------------------------------------------
  logic [LEN_W-1:0]              wr_odt_len;
  logic [LEN_W-1:0]              rd_odt_len;
  logic [NR-1:0]                 wr_odt_mask;
  logic [NR-1:0]                 rd_odt_mask;
  logic [DLY_W-1:0]              rd_odt_dly;
  logic [DFI_PHASES-1:0][NR-1:0] wr_odt_win;
  logic [DFI_PHASES-1:0][NR-1:0] rd_odt_win;
  logic [DFI_PHASES-1:0][NR-1:0] rd_odt_dlyd;
  logic [DFI_PHASES-1:0][NR-1:0] odt_nxt;

  always_comb begin
    wr_odt_len  = ODT_LEN + LEN_W'(i_tim.wr_pre2) + LEN_W'(i_dfi.wr_crc_en);
    rd_odt_len  = ODT_LEN + LEN_W'(i_tim.rd_pre2);
    wr_odt_mask = i_dfi.wr_odt_map[i_col_cmd.addr.rank][NR-1:0];
    rd_odt_mask = i_dfi.rd_odt_map[i_col_cmd.addr.rank][NR-1:0];
    if (i_tim.cl <= i_tim.cwl) begin
      rd_odt_dly = '0;
    end else if (i_tim.cl - i_tim.cwl > TIM_W'(DLY_MAX)) begin
      rd_odt_dly = DLY_W'(DLY_MAX);
    end else begin
      rd_odt_dly = DLY_W'(i_tim.cl - i_tim.cwl);
    end
  end

  ard_dfi_cmd_win #(
    .NR   (NR),
    .LEN_W(LEN_W)
  ) u_wr_odt (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_start(col_wr),
    .i_phase(i_col_cmd.phase),
    .i_mask (wr_odt_mask),
    .i_len  (wr_odt_len),
    .o_win  (wr_odt_win)
  );

  ard_dfi_cmd_win #(
    .NR   (NR),
    .LEN_W(LEN_W)
  ) u_rd_odt (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_start(col_rd),
    .i_phase(i_col_cmd.phase),
    .i_mask (rd_odt_mask),
    .i_len  (rd_odt_len),
    .o_win  (rd_odt_win)
  );

  ard_dfi_cmd_dly #(
    .W    (NR),
    .DEPTH(DLY_DEPTH)
  ) u_rd_odt_dly (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_dly  (rd_odt_dly),
    .i_x    (rd_odt_win),
    .o_y    (rd_odt_dlyd)
  );

  assign odt_nxt = wr_odt_win | rd_odt_dlyd;

  // ---------------------------------------------------------------------------------------------
  // Read data enable: the four phases of each read burst, trddata_en phases after the RD
  // ---------------------------------------------------------------------------------------------
  logic [DLY_W-1:0]              rden_dly;
  logic [NR-1:0]                 rd_rank;
  logic [DFI_PHASES-1:0][NR-1:0] rden_win;
  logic [DFI_PHASES-1:0][NR-1:0] rden_dlyd;
  logic [DFI_PHASES-1:0]         rden_nxt;
  logic [DFI_PHASES-1:0][NR-1:0] rden_cs_n_nxt;

  always_comb begin
    rden_dly = (i_dfi.trddata_en > TIM_W'(DLY_MAX)) ? DLY_W'(DLY_MAX) : DLY_W'(i_dfi.trddata_en);
    for (int r = 0; r < NR; r++) begin
      rd_rank[r] = (i_col_cmd.addr.rank == RANK_W'(r));
    end
  end

  ard_dfi_cmd_win #(
    .NR   (NR),
    .LEN_W(LEN_W)
  ) u_rden (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_start(col_rd),
    .i_phase(i_col_cmd.phase),
    .i_mask (rd_rank),
    .i_len  (RDEN_LEN),
    .o_win  (rden_win)
  );

  ard_dfi_cmd_dly #(
    .W    (NR),
    .DEPTH(DLY_DEPTH)
  ) u_rden_dly (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_dly  (rden_dly),
    .i_x    (rden_win),
    .o_y    (rden_dlyd)
  );

  always_comb begin
    for (int q = 0; q < DFI_PHASES; q++) begin
      rden_nxt[q]      = |rden_dlyd[q];
      rden_cs_n_nxt[q] = ~rden_dlyd[q];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Write-data mask of a blocked or dropped WR: its data phases, tphy_wrlat phases after the
  // scheduler's phase of it
  // ---------------------------------------------------------------------------------------------
  logic [DLY_W-1:0]              wrm_dly;
  logic [LEN_W-1:0]              wrm_len;
  logic [DFI_PHASES-1:0][0:0]    wrm_win;
  logic [DFI_PHASES-1:0][0:0]    wrm_dlyd;
  logic [DFI_PHASES-1:0]         wrm_nxt;

  always_comb begin
    wrm_dly = (i_dfi.tphy_wrlat > TIM_W'(DLY_MAX)) ? DLY_W'(DLY_MAX) : DLY_W'(i_dfi.tphy_wrlat);
    wrm_len = RDEN_LEN + LEN_W'(i_dfi.wr_crc_en);
  end

  ard_dfi_cmd_win #(
    .NR   (1),
    .LEN_W(LEN_W)
  ) u_wrm (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_start(wr_mask),
    .i_phase(i_wr_drop_phase),
    .i_mask (1'b1),
    .i_len  (wrm_len),
    .o_win  (wrm_win)
  );

  ard_dfi_cmd_dly #(
    .W    (1),
    .DEPTH(DLY_DEPTH)
  ) u_wrm_dly (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_dly  (wrm_dly),
    .i_x    (wrm_win),
    .o_y    (wrm_dlyd)
  );

  always_comb begin
    for (int q = 0; q < DFI_PHASES; q++) begin
      wrm_nxt[q] = wrm_dlyd[q][0];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Output registers. The command bus idles in deselect after reset, CKE follows i_cke (the
  // command state resets high), RESET_n follows i_reset_n.
  // ---------------------------------------------------------------------------------------------
  ca_t  [DFI_PHASES-1:0]         ca_r;
  logic [DFI_PHASES-1:0]         par_r;
  logic [DFI_PHASES-1:0][NR-1:0] cke_r;
  logic [DFI_PHASES-1:0][NR-1:0] odt_r;
  logic [DFI_PHASES-1:0]         reset_n_r;
  logic [DFI_PHASES-1:0]         rden_r;
  logic [DFI_PHASES-1:0][NR-1:0] rden_cs_n_r;
  logic [DFI_PHASES-1:0]         wrm_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ca_r        <= {DFI_PHASES{CA_DESELECT}};
      par_r       <= '0;
      cke_r       <= '0;
      odt_r       <= '0;
      reset_n_r   <= '0;
      rden_r      <= '0;
      rden_cs_n_r <= '1;
      wrm_r       <= '0;
    end else begin
      ca_r        <= ca_nxt;
      par_r       <= par_nxt;
      cke_r       <= cke_nxt;
      odt_r       <= odt_nxt;
      reset_n_r   <= {DFI_PHASES{i_reset_n}};
      rden_r      <= rden_nxt;
      rden_cs_n_r <= rden_cs_n_nxt;
      wrm_r       <= wrm_nxt;
    end
  end

  always_comb begin
    for (int q = 0; q < DFI_PHASES; q++) begin
      o_dfi_address[q]     = ca_r[q].addr;
      o_dfi_bank[q]        = ca_r[q].ba;
      o_dfi_bg[q]          = ca_r[q].bg;
      o_dfi_act_n[q]       = ca_r[q].act_n;
      // One pin each with A16..A14: row bits on an ACT, RAS_n/CAS_n/WE_n otherwise.
      o_dfi_ras_n[q]       = ca_r[q].addr[A_RAS];
      o_dfi_cas_n[q]       = ca_r[q].addr[A_CAS];
      o_dfi_we_n[q]        = ca_r[q].addr[A_WE];
      o_dfi_cs_n[q]        = ca_r[q].cs_n;
      o_dfi_cke[q]         = cke_r[q];
      o_dfi_odt[q]         = odt_r[q];
      o_dfi_reset_n[q]     = reset_n_r[q];
      o_dfi_parity_in[q]   = par_r[q];
      o_dfi_rddata_en[q]   = rden_r[q];
      o_dfi_rddata_cs_n[q] = rden_cs_n_r[q];
    end
  end

  assign o_wrdata_mask = wrm_r;

`ifndef SYNTHESIS
  // At most one rank selected on any phase (one-hot or none).
  for (genvar q = 0; q < DFI_PHASES; q++) begin : g_cs_onehot
    a_cs_onehot0 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(~o_dfi_cs_n[q]));
    a_rddata_cs_onehot0 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(~o_dfi_rddata_cs_n[q]));
    a_rddata_en_cs :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_dfi_rddata_en[q] == !(&o_dfi_rddata_cs_n[q]));
  end
`endif

endmodule
