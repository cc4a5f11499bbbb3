// ard_rdret_rden_ddr5: DFI read data enable of one DDR5 subchannel (server-ddr5).
// Function: for every RD/RDA of the final column-command stream (after the command integrity
// monitor; cycle c, on the DFI in c+1 at phase ph) dfi_rddata_en and the target rank's
// dfi_rddata_cs_n are driven on the 8 phases of the BL16 burst, starting trddata_en phases after
// the command's phase (cycle c+1+(ph+trddata_en)/4, phase (ph+trddata_en)%4), across controller
// cycles. Bursts of consecutive reads (8 phases apart) abut without a gap.
// Latency: the enable window is formed in cycle c and delayed by trddata_en phases (up to 63;
// larger values saturate); the outputs are registered, so they line up with the DFI command
// output register of the DFI command stage. The delay line holds each window for 16 cycles: a
// change of trddata_en less than 16 cycles after a RD replays or drops that RD's window (the
// setting is static during traffic).
// Handshakes: none.
module ard_rdret_rden_ddr5
  import ard_pkg::*;
  import ard_ddr5_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_DDR5_CTRL
) (
  input  logic                                     i_clk,
  input  logic                                     i_rst_n,
  // Setting (static during traffic)
  input  logic [TIM_W-1:0]                         i_trddata_en,   // phases
  // Final column commands of the subchannel
  // verilator lint_off UNUSEDSIGNAL
  // (the enable needs the kind, the phase and the rank of the command)
  input  col_cmd_t                                 i_col_cmd,
  // verilator lint_on UNUSEDSIGNAL
  // DFI read data enable
  output logic [DFI_PHASES-1:0]                    o_dfi_rddata_en,
  output logic [DFI_PHASES-1:0][CFG.NUM_RANKS-1:0] o_dfi_rddata_cs_n
);

  if (!cfg_ok(CFG) || (CFG.PROTO != PROTO_DDR5)) begin : g_cfg_check
    $error("ard_rdret_rden_ddr5: unsupported configuration");
  end

  // ---------------------------------------------------------------------------------------------
  // Names
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NR = CFG.NUM_RANKS;
  localparam int unsigned DLY_DEPTH = 16;  // trddata_en up to 63 phases
  localparam int unsigned DLY_W = $clog2(4 * DLY_DEPTH);
  localparam int unsigned DLY_MAX = 4 * DLY_DEPTH - 1;
  localparam int unsigned LEN_W = 4;
  localparam logic [LEN_W-1:0] RDEN_LEN = LEN_W'(DDR5_BURST_BEATS / BEATS_PER_PHASE);  // 8

  // ---------------------------------------------------------------------------------------------
  // Enable window of each read, delayed by trddata_en
  // ---------------------------------------------------------------------------------------------
  logic                          col_rd;
  logic [DLY_W-1:0]              rden_dly;
  logic [NR-1:0]                 rd_rank;
  logic [DFI_PHASES-1:0][NR-1:0] rden_win;
  logic [DFI_PHASES-1:0][NR-1:0] rden_dlyd;

  always_comb begin
    logic [RANK_W-1:0] rank;
    col_rd   = i_col_cmd.valid && is_rd_cmd(i_col_cmd.cmd);
    rden_dly = (i_trddata_en > TIM_W'(DLY_MAX)) ? DLY_W'(DLY_MAX) : DLY_W'(i_trddata_en);
    rank     = gb_rank(CFG, gbank_of(i_col_cmd.addr));
    for (int r = 0; r < NR; r++) begin
      rd_rank[r] = (rank == RANK_W'(r));
    end
  end

  ard_dfi_cmd_win #(
    .NR   (NR),
    .LEN_W(LEN_W)
  ) u_win (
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
  ) u_dly (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_dly  (rden_dly),
    .i_x    (rden_win),
    .o_y    (rden_dlyd)
  );

  // ---------------------------------------------------------------------------------------------
  // Output registers
  // ---------------------------------------------------------------------------------------------
  logic [DFI_PHASES-1:0]         rden_r;
  logic [DFI_PHASES-1:0][NR-1:0] rden_cs_n_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rden_r      <= '0;
      rden_cs_n_r <= '1;
    end else begin
      for (int q = 0; q < DFI_PHASES; q++) begin
        rden_r[q]      <= |rden_dlyd[q];
        rden_cs_n_r[q] <= ~rden_dlyd[q];
      end
    end
  end

  assign o_dfi_rddata_en   = rden_r;
  assign o_dfi_rddata_cs_n = rden_cs_n_r;

`ifndef SYNTHESIS
  // One rank per phase; the enable is the OR of the chip selects.
  for (genvar q = 0; q < DFI_PHASES; q++) begin : g_cs
    a_cs_onehot0 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(~o_dfi_rddata_cs_n[q]));
    a_en_cs :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dfi_rddata_en[q] == !(&o_dfi_rddata_cs_n[q]));
  end
  // Supported delay whenever a read is issued.
  a_dly_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    col_rd |-> (i_trddata_en <= TIM_W'(DLY_MAX)))
  else $error("ard_rdret_rden_ddr5: trddata_en above 63 phases");
`endif

endmodule
