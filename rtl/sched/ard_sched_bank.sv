// ard_sched_bank: bank and rank state that the scheduler keeps from its own commands.
// Function: per bank, open or closed (ACT opens; PRE, PREA and auto-precharge close), whether
// the open row has had a column access since its ACT (for the row-hit event and the batch
// ends: o_fresh, open with no column access yet) and the hit
// history of the last 8 column accesses (a hit is an access without an ACT of its own); per
// rank, power-down or self-refresh (PDE/SRE to PDX/SRX) and the four-activate window over the
// scheduler's own ACTs, the one in the output register included. Banks are global bank indices
// ({rank, bg, ba} of the commands); the rank of a bank comes from the configuration's bank
// organization (gb_rank), in both protocols.
// Latency: the registers take the command in the scheduler's output register (i_row_cmd /
// i_col_cmd are o_row_cmd / o_col_cmd), so the pick of a cycle does not reach them in that
// cycle. The outputs forward that command: in cycle c they reflect every command up to
// o_row_cmd / o_col_cmd of cycle c, from registers through a few levels of logic.
// o_faw is the earliest phase of an ACT of rank r in cycle c+1 allowed by the window, rounded
// for gear-down; both of its candidates (the output register's row command an ACT of the rank,
// or not) are registered, so o_faw is one selection by that command.
// Handshakes: none.
module ard_sched_bank
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_sched_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  logic [TIM_W-1:0]                    i_faw,        // tFAW in nCK
  input  logic [3:0]                          i_hist_thr,   // hits of 8 that keep a row open
  input  logic                                i_gear_down,  // rounds o_faw to even nCK
  // Commands in the output register
  // verilator lint_off UNUSEDSIGNAL
  // (the bank state needs command, phase and bank, not the row or the entry index)
  input  row_cmd_t                            i_row_cmd,
  input  col_cmd_t                            i_col_cmd,
  // verilator lint_on UNUSEDSIGNAL
  // State with the output register's commands applied
  output logic [CFG.NUM_GBANKS-1:0]           o_open,
  output logic [CFG.NUM_GBANKS-1:0]           o_fresh,      // open, no column access yet
  output logic [CFG.NUM_GBANKS-1:0]           o_hist_low,   // fewer than i_hist_thr hits of 8
  output logic [CFG.NUM_RANKS-1:0]            o_pd,         // power-down or self-refresh
  output phase_ok_t [CFG.NUM_RANKS-1:0]       o_faw,
  // The column command in the output register is a row hit (its row had a column access)
  output logic                                o_col_hit
);

  localparam int unsigned NB = CFG.NUM_GBANKS;
  localparam int unsigned NR = CFG.NUM_RANKS;
  localparam int unsigned BIDX_W = $clog2(NB);
  localparam int unsigned HIST_N = 8;
  localparam int unsigned FAW_N = 4;  // ACTs in one window
  localparam int unsigned REM_W = TIM_W + 1;

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_sched_bank: unsupported configuration");
  end

  logic [NB-1:0]                      open_r;
  logic [NB-1:0]                      open_nxt;
  logic [NB-1:0]                      fresh_r;
  logic [NB-1:0]                      fresh_nxt;
  logic [NB-1:0][HIST_N-1:0]          hist_r;
  logic [NB-1:0][HIST_N-1:0]          hist_nxt;
  logic [NR-1:0]                      pd_r;
  logic [NR-1:0]                      pd_nxt;
  // Per rank, the window left by each of the last four ACTs, most recent first: the earliest
  // phase (may exceed 3) of an ACT in the next cycle if that ACT were the fourth one back.
  logic [NR-1:0][FAW_N-1:0][REM_W-1:0] rem_r;
  logic [NR-1:0][FAW_N-1:0][REM_W-1:0] rem_nxt;
  // Answer of the window for the next cycle if the output register holds an ACT of the rank
  // (the fourth ACT back is then the third one of the registered window) or not
  phase_ok_t [NR-1:0]                 faw_act_r;
  phase_ok_t [NR-1:0]                 faw_idle_r;
  logic [BIDX_W-1:0]                  row_b;
  logic [BIDX_W-1:0]                  col_b;
  logic                               row_act;
  logic                               row_pre;
  logic                               row_prea;
  logic                               col_ap;

  localparam int unsigned BPR = CFG.BANKS_PER_RANK;

  // verilator lint_off UNUSEDSIGNAL
  // (rank bits above NUM_RANKS are zero and not decoded)
  function automatic logic [BIDX_W-1:0] bidx(input logic [GBANK_W-1:0] gb);
    return gb[BIDX_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Rank of the row command
  logic [RANK_W-1:0] row_rank;

  always_comb begin
    row_b    = bidx(row_gb(i_row_cmd));
    col_b    = bidx(col_gb(i_col_cmd));
    row_rank = gb_rank(CFG, row_gb(i_row_cmd));
    row_act  = i_row_cmd.valid && (i_row_cmd.cmd == CMD_ACT);
    row_pre  = i_row_cmd.valid && (i_row_cmd.cmd == CMD_PRE);
    row_prea = i_row_cmd.valid && (i_row_cmd.cmd == CMD_PREA);
    col_ap   = i_col_cmd.valid && is_ap_cmd(i_col_cmd.cmd);
  end

  // Open banks
  always_comb begin
    for (int b = 0; b < NB; b++) begin
      open_nxt[b] = open_r[b];
      if (row_act && (row_b == BIDX_W'(b))) begin
        open_nxt[b] = 1'b1;
      end
      if ((row_pre && (row_b == BIDX_W'(b))) || (col_ap && (col_b == BIDX_W'(b))) ||
          (row_prea && (row_rank == RANK_W'(b / BPR)))) begin
        open_nxt[b] = 1'b0;
      end
    end
  end

  // Row-hit bookkeeping: first column access after an ACT is a miss, later ones are hits.
  always_comb begin
    for (int b = 0; b < NB; b++) begin
      fresh_nxt[b] = fresh_r[b];
      hist_nxt[b]  = hist_r[b];
      if (i_col_cmd.valid && (col_b == BIDX_W'(b))) begin
        fresh_nxt[b] = 1'b0;
        hist_nxt[b]  = {hist_r[b][HIST_N-2:0], !fresh_r[b]};
      end
      if (row_act && (row_b == BIDX_W'(b))) begin
        fresh_nxt[b] = 1'b1;
      end
    end
  end

  // Power-down and self-refresh
  always_comb begin
    for (int r = 0; r < NR; r++) begin
      pd_nxt[r] = pd_r[r];
      if (i_row_cmd.valid && (row_rank == RANK_W'(r))) begin
        if ((i_row_cmd.cmd == CMD_PDE) || (i_row_cmd.cmd == CMD_SRE)) begin
          pd_nxt[r] = 1'b1;
        end
        if ((i_row_cmd.cmd == CMD_PDX) || (i_row_cmd.cmd == CMD_SRX)) begin
          pd_nxt[r] = 1'b0;
        end
      end
    end
  end

  // Four-activate window: every entry ages by 4 nCK per cycle; a new ACT enters with
  // tFAW + phase - 4 (the distance to phase 0 of the next cycle).
  always_comb begin
    for (int r = 0; r < NR; r++) begin
      for (int k = 0; k < FAW_N; k++) begin
        rem_nxt[r][k] = (rem_r[r][k] > REM_W'(4)) ? rem_r[r][k] - REM_W'(4) : '0;
      end
      if (row_act && (row_rank == RANK_W'(r))) begin
        for (int k = FAW_N - 1; k > 0; k--) begin
          rem_nxt[r][k] = (rem_r[r][k-1] > REM_W'(4)) ? rem_r[r][k-1] - REM_W'(4) : '0;
        end
        rem_nxt[r][0] = (REM_W'(i_faw) + REM_W'(i_row_cmd.phase) > REM_W'(4)) ?
                        REM_W'(i_faw) + REM_W'(i_row_cmd.phase) - REM_W'(4) : '0;
      end
    end
  end

  // Window answer of a remaining distance: blocked above phase 3, rounded for gear-down
  function automatic phase_ok_t faw_answer(input logic [REM_W-1:0] rem, input logic gd);
    phase_ok_t       res;
    logic [REM_W-1:0] left;
    left        = (rem > REM_W'(4)) ? rem - REM_W'(4) : '0;
    res.blocked = left > REM_W'(3);
    res.phase   = left[PHASE_W-1:0];
    return gear_down(res, gd);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      faw_act_r  <= '0;
      faw_idle_r <= '0;
    end else begin
      for (int r = 0; r < NR; r++) begin
        faw_act_r[r]  <= faw_answer(rem_nxt[r][FAW_N-2], i_gear_down);
        faw_idle_r[r] <= faw_answer(rem_nxt[r][FAW_N-1], i_gear_down);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= '0;
      fresh_r <= '0;
      hist_r  <= '0;
      pd_r    <= '0;
      rem_r   <= '0;
    end else begin
      open_r  <= open_nxt;
      fresh_r <= fresh_nxt;
      hist_r  <= hist_nxt;
      pd_r    <= pd_nxt;
      rem_r   <= rem_nxt;
    end
  end

  // Outputs: the registered state with the output register's commands applied (forwarding)
  always_comb begin
    o_open  = open_nxt;
    o_fresh = open_nxt & fresh_nxt;
    o_pd    = pd_nxt;
    for (int b = 0; b < NB; b++) begin
      o_hist_low[b] = ($countones(hist_nxt[b]) < int'(i_hist_thr));
    end
    for (int r = 0; r < NR; r++) begin
      o_faw[r] = (row_act && (row_rank == RANK_W'(r))) ? faw_act_r[r] : faw_idle_r[r];
    end
    o_col_hit = i_col_cmd.valid && !fresh_r[col_b];
  end

`ifndef SYNTHESIS
  // Bank-state legality of the scheduler's own commands.
  a_act_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_act |-> !open_r[row_b]);
  a_pre_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_pre |-> open_r[row_b]);
  a_col_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_col_cmd.valid |-> open_r[col_b]);
  a_row_col_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_row_cmd.valid && i_col_cmd.valid && !is_rank_cmd(
      i_row_cmd.cmd
  )) |-> (row_b != col_b));
  a_rank_cmd_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_row_cmd.valid && needs_idle(
      i_row_cmd.cmd
  )) |-> (open_r[row_b&~BIDX_W'(BPR-1)+:BPR] == '0));
`endif

endmodule
