// ard_channel_ddr5_dfi: DFI command side of a server-ddr5 channel (one subchannel).
// Function: the DDR5 DFI command stage (ard_dfi_cmd_ddr5) on the DDR5 form (d5_row_of,
// d5_col_of) of the command integrity monitor's final commands, with the monitor's CA-parity
// inversion and the CA-parity enable of the DFI settings; the read data enable with its chip
// select over the 8 phases of each BL16 read burst, starting trddata_en phases after the
// monitor's RD or RDA (its first phase); the write-data mask over the 8 phases of a WR that the
// monitor blocked, starting tphy_wrlat phases after its phase (the write path sends the data of
// every WR of the scheduler); RESET_n from the DFI sequencer's level on every phase.
// Latency: every DFI output is a register: a command presented in cycle c is on the DFI in
// cycle c+1 (a phase-3 two-cycle command's second word on phase 0 of c+2); the read data
// enable and the write-data mask follow their command by trddata_en and tphy_wrlat phases
// (each saturating at DLY_MAX), the mask on the same cycle grid as the write path's
// dfi_wrdata_en. o_ph0_busy is the command stage's: phase 0 of the next cycle's commands is
// taken.
// Handshakes: none (the DFI has no backpressure).
module ard_channel_ddr5_dfi
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_ddr5_pkg::*;
  import ard_ddr5_cmd_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_DDR5_CTRL
) (
  input  logic                                              i_clk,
  input  logic                                              i_rst_n,
  // DFI settings: CA parity enable, trddata_en and tphy_wrlat (phases)
  // verilator lint_off UNUSEDSIGNAL
  // (ODT maps, read latency, CRC, gear-down and rank settings are not used at DDR5)
  input  dfi_cfg_t                                          i_dfi,
  // Final commands of the command integrity monitor and its parity inversion per phase
  // (of the commands only the fields of the DDR5 form: not a column command's queue index)
  input  row_cmd_t                                          i_row_cmd,
  input  col_cmd_t                                          i_col_cmd,
  // verilator lint_on UNUSEDSIGNAL
  input  logic      [DFI_PHASES-1:0]                        i_par_inv,
  // A WR of the scheduler that the monitor blocked, and its phase
  input  logic                                              i_wr_drop,
  input  logic      [PHASE_W-1:0]                           i_wr_drop_phase,
  // RESET_n level of the DFI sequencer
  input  logic                                              i_reset_n,
  // To the scheduler: phase 0 of the commands it presents in the next cycle is taken
  output logic                                              o_ph0_busy,
  // DFI command interface of the subchannel, per phase
  output logic      [DFI_PHASES-1:0][D5_CA_W-1:0]           o_dfi_ca,
  output logic      [DFI_PHASES-1:0][CFG.NUM_RANKS-1:0]     o_dfi_cs_n,
  output logic      [DFI_PHASES-1:0]                        o_dfi_parity_in,
  output logic      [DFI_PHASES-1:0]                        o_dfi_reset_n,
  // DFI read data enable and its rank, per phase
  output logic      [DFI_PHASES-1:0]                        o_dfi_rddata_en,
  output logic      [DFI_PHASES-1:0][CFG.NUM_RANKS-1:0]     o_dfi_rddata_cs_n,
  // Write data of a blocked WR to be kept off the DFI, per phase
  output logic      [DFI_PHASES-1:0]                        o_wrdata_mask
);

  localparam int unsigned NR = CFG.NUM_RANKS;
  // Delay lines up to 127 phases: trddata_en + tphy_rdlat reaches 120 phases and tphy_wrlat
  // 72 phases at DDR5 (the read capture's and the write path's ranges).
  localparam int unsigned DLY_DEPTH = 32;
  localparam int unsigned DLY_W = $clog2(4 * DLY_DEPTH);
  localparam int unsigned DLY_MAX = 4 * DLY_DEPTH - 1;
  localparam int unsigned LEN_W = 4;
  // A BL16 burst: 16 beats, two per phase, 8 phases
  localparam logic [LEN_W-1:0] BURST_LEN = LEN_W'(DDR5_BURST_BEATS / BEATS_PER_PHASE);

  if (!cfg_ok(CFG) || (CFG.PROTO != PROTO_DDR5)) begin : g_cfg_check
    $error("ard_channel_ddr5_dfi: the configuration must be a supported DDR5 one");
  end
  if ((D5_PHASES != DFI_PHASES) || (D5_PHASE_W != PHASE_W) || (NR > D5_MAX_RANKS))
  begin : g_dfi_check
    $error("ard_channel_ddr5_dfi: DFI phases or ranks differ from the DDR5 command stage's");
  end

  // ---------------------------------------------------------------------------------------------
  // DDR5 command stage
  // ---------------------------------------------------------------------------------------------
  d5_row_cmd_t d5_row_cmd;
  d5_col_cmd_t d5_col_cmd;

  assign d5_row_cmd = d5_row_of(i_row_cmd);
  assign d5_col_cmd = d5_col_of(i_col_cmd);

  ard_dfi_cmd_ddr5 #(
    .NUM_RANKS(NR)
  ) u_dfi_cmd_ddr5 (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_ca_parity_en (i_dfi.ca_parity_en),
    .i_row_cmd      (d5_row_cmd),
    .i_col_cmd      (d5_col_cmd),
    .i_par_inv      (i_par_inv),
    .o_ph0_busy     (o_ph0_busy),
    .o_dfi_address  (o_dfi_ca),
    .o_dfi_cs_n     (o_dfi_cs_n),
    .o_dfi_parity_in(o_dfi_parity_in)
  );

  // ---------------------------------------------------------------------------------------------
  // Read data enable: the 8 phases of each BL16 read, trddata_en phases after the RD's phase
  // ---------------------------------------------------------------------------------------------
  logic                          col_rd;
  logic [NR-1:0]                 rd_rank;
  logic [DLY_W-1:0]              rden_dly;
  logic [DFI_PHASES-1:0][NR-1:0] rden_win;
  logic [DFI_PHASES-1:0][NR-1:0] rden_dlyd;

  always_comb begin : c_rden_start
    col_rd   = d5_col_cmd.valid && ((d5_col_cmd.cmd == D5_RD) || (d5_col_cmd.cmd == D5_RDA));
    rden_dly = (i_dfi.trddata_en > TIM_W'(DLY_MAX)) ? DLY_W'(DLY_MAX) : DLY_W'(i_dfi.trddata_en);
    for (int r = 0; r < NR; r++) begin
      rd_rank[r] = (d5_col_cmd.rank == D5_RANK_W'(r));
    end
  end

  ard_dfi_cmd_win #(
    .NR   (NR),
    .LEN_W(LEN_W)
  ) u_rden (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_start(col_rd),
    .i_phase(d5_col_cmd.phase),
    .i_mask (rd_rank),
    .i_len  (BURST_LEN),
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

  // ---------------------------------------------------------------------------------------------
  // Write-data mask of a blocked WR: its 8 data phases, tphy_wrlat phases after its phase
  // ---------------------------------------------------------------------------------------------
  logic [DLY_W-1:0]           wrm_dly;
  logic [DFI_PHASES-1:0][0:0] wrm_win;
  logic [DFI_PHASES-1:0][0:0] wrm_dlyd;

  assign wrm_dly = (i_dfi.tphy_wrlat > TIM_W'(DLY_MAX)) ? DLY_W'(DLY_MAX) :
      DLY_W'(i_dfi.tphy_wrlat);

  ard_dfi_cmd_win #(
    .NR   (1),
    .LEN_W(LEN_W)
  ) u_wrm (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_start(i_wr_drop),
    .i_phase(i_wr_drop_phase),
    .i_mask (1'b1),
    .i_len  (BURST_LEN),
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

  // ---------------------------------------------------------------------------------------------
  // Output registers: no read enable and RESET_n low after reset
  // ---------------------------------------------------------------------------------------------
  logic [DFI_PHASES-1:0]         rden_r;
  logic [DFI_PHASES-1:0][NR-1:0] rden_cs_n_r;
  logic [DFI_PHASES-1:0]         wrm_r;
  logic [DFI_PHASES-1:0]         reset_n_r;

  always_ff @(posedge i_clk) begin : p_out_regs
    if (!i_rst_n) begin
      rden_r      <= '0;
      rden_cs_n_r <= '1;
      wrm_r       <= '0;
      reset_n_r   <= '0;
    end else begin
      for (int q = 0; q < DFI_PHASES; q++) begin
        rden_r[q]      <= |rden_dlyd[q];
        rden_cs_n_r[q] <= ~rden_dlyd[q];
        wrm_r[q]       <= wrm_dlyd[q][0];
      end
      reset_n_r <= {DFI_PHASES{i_reset_n}};
    end
  end

  assign o_dfi_rddata_en   = rden_r;
  assign o_dfi_rddata_cs_n = rden_cs_n_r;
  assign o_wrdata_mask     = wrm_r;
  assign o_dfi_reset_n     = reset_n_r;

`ifndef SYNTHESIS
  // The monitor passes only commands with a DDR5 form (a blocked or converted-away command is
  // invalid in both slots).
  a_row_d5_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_cmd.valid |-> d5_row_cmd.valid);
  a_col_d5_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_col_cmd.valid |-> d5_col_cmd.valid);
  for (genvar q = 0; q < DFI_PHASES; q++) begin : g_rden
    // Reads of the subchannel do not overlap on the data bus: at most one rank per phase, and
    // the enable is high exactly when a rank is selected.
    a_rddata_cs_onehot0 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(~o_dfi_rddata_cs_n[q]));
    a_rddata_en_cs :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_dfi_rddata_en[q] == !(&o_dfi_rddata_cs_n[q]));
  end
`endif

endmodule
