// ard_channel_ddr5_tim: the DDR5 timing engine of a server-ddr5 channel, in the scheduler's terms.
// Function: gives ard_timing_ddr5 the DDR5 form (d5_row_of, d5_col_of) of the scheduler's
// issued commands and maps its answers onto the scheduler's timing inputs. The per-bank
// answers (ACT, PREpb, RD, WR) are already in global bank order {rank, bg, ba} and pass
// unchanged. Per rank: RCMD_PREA takes PREab, RCMD_REF takes REFab, RCMD_MRS takes MRW; the
// other rank classes (ZQ, SRE, SRX, PDE, PDX) have no DDR5 form in this release and are
// answered blocked, so the scheduler never issues them.
// Latency: that of ard_timing_ddr5: a command issued in cycle c is reflected in the
// (registered) answers from cycle c+1; an answer in cycle c is for a command of cycle c+2. The
// conversion and the mapping are combinational wiring around the engine.
// Handshakes: none.
module ard_channel_ddr5_tim
  import ard_pkg::*;
  import ard_ddr5_pkg::*;
  import ard_ddr5_cmd_pkg::*;
  import ard_ddr5_tim_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_DDR5_CTRL
) (
  input  logic                                             i_clk,
  input  logic                                             i_rst_n,
  // DDR5 timing registers of the subchannel and its populated ranks
  input  d5_tim_cfg_t                                      i_tim,
  input  logic      [CFG.NUM_RANKS-1:0]                    i_rank_en,
  // Issued commands: the scheduler's registered outputs
  // verilator lint_off UNUSEDSIGNAL
  // (the DDR5 form carries kind, phase, bank, row and column: not the queue index of a column
  // command, nor the reserved row and address bits)
  input  row_cmd_t                                         i_row_cmd,
  input  col_cmd_t                                         i_col_cmd,
  // verilator lint_on UNUSEDSIGNAL
  // Answers per global bank and per rank class, as the scheduler takes them
  output phase_ok_t [CFG.NUM_GBANKS-1:0]                   o_act_ok,
  output phase_ok_t [CFG.NUM_GBANKS-1:0]                   o_pre_ok,
  output phase_ok_t [CFG.NUM_GBANKS-1:0]                   o_rd_ok,
  output phase_ok_t [CFG.NUM_GBANKS-1:0]                   o_wr_ok,
  output phase_ok_t [CFG.NUM_RANKS-1:0][NUM_RANK_CMDS-1:0] o_rank_ok
);

  localparam ddr5_cfg_t D5_CFG = ddr5_cfg_of(CFG);
  localparam int unsigned NR = CFG.NUM_RANKS;
  // Answer of a class that the engine never allows
  localparam phase_ok_t BLOCKED = '{blocked: 1'b1, phase: '0};

  if (!cfg_ok(CFG) || (CFG.PROTO != PROTO_DDR5)) begin : g_cfg_check
    $error("ard_channel_ddr5_tim: the configuration must be a supported DDR5 one");
  end
  if (D5_CFG.NUM_RANKS * D5_CFG.BANKS_PER_RANK != CFG.NUM_GBANKS) begin : g_bank_check
    $error("ard_channel_ddr5_tim: global bank count differs from the DDR5 engine's");
  end

  phase_ok_t   [NR-1:0][D5_NUM_RANK_CMDS-1:0] d5_rank_ok;
  d5_row_cmd_t                                d5_row_cmd;
  d5_col_cmd_t                                d5_col_cmd;

  assign d5_row_cmd = d5_row_of(i_row_cmd);
  assign d5_col_cmd = d5_col_of(i_col_cmd);

  ard_timing_ddr5 #(
    .CFG(D5_CFG)
  ) u_timing_ddr5 (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_tim     (i_tim),
    .i_rank_en (i_rank_en),
    .i_row_cmd (d5_row_cmd),
    .i_col_cmd (d5_col_cmd),
    .o_act_ok  (o_act_ok),
    .o_pre_ok  (o_pre_ok),
    .o_rd_ok   (o_rd_ok),
    .o_wr_ok   (o_wr_ok),
    .o_rank_ok (d5_rank_ok)
  );

  // Rank classes of the scheduler from the engine's three DDR5 rank classes.
  always_comb begin : c_rank_map
    for (int r = 0; r < NR; r++) begin
      for (int k = 0; k < NUM_RANK_CMDS; k++) begin
        o_rank_ok[r][k] = BLOCKED;
      end
      o_rank_ok[r][RCMD_PREA] = d5_rank_ok[r][D5_RCMD_PREAB];
      o_rank_ok[r][RCMD_REF]  = d5_rank_ok[r][D5_RCMD_REFAB];
      o_rank_ok[r][RCMD_MRS]  = d5_rank_ok[r][D5_RCMD_MRW];
    end
  end

`ifndef SYNTHESIS
  // The scheduler issues no rank command without a DDR5 form (its answers are blocked).
  a_no_d4_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_cmd.valid |-> d5_row_cmd.valid);
`endif

endmodule
