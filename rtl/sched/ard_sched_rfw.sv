// ard_sched_rfw: refresh windows of the ranks, for the queues' wait counters.
// Function: a rank is in refresh from the cycle its REF is in the scheduler's output register
// until tRFC has passed (a per-rank counter loaded with tRFC in controller cycles, rounded up),
// and while an urgent maintenance request drains the rank (its column commands are held). The
// queues hold the wait counters of the rank's entries while o_pause is set, so the starvation
// cap bounds the wait that excludes the rank's refresh time. The rank of a REF is the rank of
// the global bank index in its bank fields (bank 0 of the rank, both protocols).
// Latency: REF in the output register in cycle c to o_pause in c+1 (registered).
// Handshakes: none.
module ard_sched_rfw
  import ard_pkg::*;
  import ard_sched_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic [TIM_W-1:0] i_rfc,          // tRFC in nCK (quasi-static)
  // verilator lint_off UNUSEDSIGNAL
  // (the command, its validity and its rank are read)
  input  row_cmd_t         i_row_cmd,      // the scheduler's output register
  // verilator lint_on UNUSEDSIGNAL
  input  logic [CFG.NUM_RANKS-1:0] i_drain_urgent, // an urgent maintenance request drains it
  output logic [CFG.NUM_RANKS-1:0] o_pause         // wait counters of the rank hold (registered)
);

  localparam int unsigned NR = CFG.NUM_RANKS;
  localparam int unsigned CNT_W = TIM_W;

  logic [CNT_W-1:0]         rfc_cyc_r;  // tRFC in controller cycles, rounded up
  logic [NR-1:0][CNT_W-1:0] cnt_r;
  logic [NR-1:0][CNT_W-1:0] cnt_nxt;
  logic [NR-1:0]            pause_nxt;
  // verilator lint_off UNUSEDSIGNAL
  // (the two low bits are below one cycle and are rounded up by the added 3)
  logic [TIM_W:0]           rfc_sum;
  // verilator lint_on UNUSEDSIGNAL

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_sched_rfw: unsupported configuration");
  end

  // Per rank: loaded by a REF of the rank, then counts down to zero
  always_comb begin
    int unsigned ref_rank;
    ref_rank = rank_idx(CFG, row_gb(i_row_cmd));
    for (int r = 0; r < NR; r++) begin
      cnt_nxt[r] = (cnt_r[r] != '0) ? cnt_r[r] - CNT_W'(1) : '0;
      if (i_row_cmd.valid && (i_row_cmd.cmd == CMD_REF) && (ref_rank == r)) begin
        cnt_nxt[r] = rfc_cyc_r;
      end
      pause_nxt[r] = (cnt_nxt[r] != '0) || i_drain_urgent[r];
    end
  end

  // tRFC rounded up to whole cycles of 4 nCK (a timing register, one cycle behind a write)
  assign rfc_sum = {1'b0, i_rfc} + (TIM_W + 1)'(3);

  always_ff @(posedge i_clk) begin
    rfc_cyc_r <= CNT_W'(rfc_sum[TIM_W:2]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r   <= '0;
      o_pause <= '0;
    end else begin
      cnt_r   <= cnt_nxt;
      o_pause <= pause_nxt;
    end
  end

endmodule
