// ard_sched_cand: scheduler stage 1 for the entries of one queue: per-bank candidates.
// Function: every bank has at most two candidates per queue, its oldest pending row hit (a
// column command) and its oldest pending miss (a row command: PRE of an open bank, ACT of a
// closed one), found with the queue's same-bank age relation (o_cand_hit[i]: no older hit of
// the same bank is pending). The oldest entry of a bank is the longest waiting, so it is starved
// whenever any entry of its kind in the bank is. A candidate keeps its bank's class bit of stage
// 1 (ard_sched_elig: timing answers, bank state, blocks), read through the entry's one-hot
// bank: this is the only place where an entry looks at per-bank state. The entry of the
// column command in the output register is not a candidate (the queue still shows it pending).
// Registered per entry: column candidate, ACT candidate, PRE candidate (each with its class
// bit), starved, starved or in retry, urgent.
// Latency: one cycle (registered outputs; o_cand_hit is combinational for the summaries).
// Handshakes: none.
module ard_sched_cand
  import ard_pkg::*;
#(
  parameter cfg_t        CFG = CFG_SERVER_RDIMM,
  parameter int unsigned N   = 64
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  // Queue view
  input  logic [N-1:0]                         i_pending,
  input  logic [N-1:0]                         i_retry,
  input  logic [N-1:0]                         i_row_hit,
  input  logic [N-1:0]                         i_open,       // the entry's bank is open
  input  logic [N-1:0]                         i_starved,
  input  logic [N-1:0]                         i_urgent,
  input  logic [N-1:0][CFG.NUM_GBANKS-1:0]     i_bank_oh,
  input  logic [N-1:0][N-1:0]                  i_same_older, // [j][i]: same bank, j older
  // Entry of the column command in the output register
  input  logic                                 i_x_issue_valid,
  input  logic [$clog2(N)-1:0]                 i_x_issue_idx,
  // Class bits of the bank's candidates (stage 1, combinational)
  input  logic [CFG.NUM_GBANKS-1:0]            i_el_hit,
  input  logic [CFG.NUM_GBANKS-1:0]            i_el_miss,
  // Candidates (combinational): oldest pending hit of its bank
  output logic [N-1:0]                         o_cand_hit,
  // Registered per entry
  output logic [N-1:0]                         o_col,
  output logic [N-1:0]                         o_act,
  output logic [N-1:0]                         o_pre,
  output logic [N-1:0]                         o_starved,
  output logic [N-1:0]                         o_cls_x,      // starved or in retry
  output logic [N-1:0]                         o_urgent
);

  localparam int unsigned IW = $clog2(N);

  logic [N-1:0] hit_e;
  logic [N-1:0] miss_e;
  logic [N-1:0] cand_miss;
  logic [N-1:0] el_hit_e;
  logic [N-1:0] el_miss_e;

  // Entry kinds: a pending hit (not in retry) or a pending miss (in retry, or the tag clear)
  always_comb begin
    for (int i = 0; i < N; i++) begin
      logic x_entry;
      x_entry   = i_x_issue_valid && (i_x_issue_idx == IW'(i));
      hit_e[i]  = i_pending[i] && !i_retry[i] && i_row_hit[i] && !x_entry;
      miss_e[i] = i_pending[i] && (i_retry[i] || !i_row_hit[i]);
    end
  end

  // Oldest of its kind in its bank: no older entry of the same bank and kind (balanced OR trees)
  always_comb begin
    for (int i = 0; i < N; i++) begin
      logic [N-1:0] older_hit;
      logic [N-1:0] older_miss;
      for (int j = 0; j < N; j++) begin
        older_hit[j]  = hit_e[j] && i_same_older[j][i];
        older_miss[j] = miss_e[j] && i_same_older[j][i];
      end
      o_cand_hit[i] = hit_e[i] && (older_hit == '0);
      cand_miss[i]  = miss_e[i] && (older_miss == '0);
    end
  end

  // The class bits of the entry's bank (AND-OR over the one-hot bank)
  always_comb begin
    for (int i = 0; i < N; i++) begin
      el_hit_e[i]  = (i_bank_oh[i] & i_el_hit) != '0;
      el_miss_e[i] = (i_bank_oh[i] & i_el_miss) != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_col <= '0;
      o_act <= '0;
      o_pre <= '0;
    end else begin
      o_col <= o_cand_hit & el_hit_e;
      o_act <= cand_miss & el_miss_e & ~i_open;
      o_pre <= cand_miss & el_miss_e & i_open;
    end
  end

  // Classes of the entries (meaningful with the candidate bits)
  always_ff @(posedge i_clk) begin
    o_starved <= i_starved;
    o_cls_x   <= i_starved | i_retry;
    o_urgent  <= i_urgent;
  end

`ifndef SYNTHESIS
  // At most one candidate of each kind per bank (the same-bank relation is an order).
  for (genvar b = 0; b < CFG.NUM_GBANKS; b++) begin : g_sva
    logic [N-1:0] hit_in_bank;
    logic [N-1:0] miss_in_bank;
    always_comb begin
      for (int i = 0; i < N; i++) begin
        hit_in_bank[i]  = o_cand_hit[i] && i_bank_oh[i][b];
        miss_in_bank[i] = cand_miss[i] && i_bank_oh[i][b];
      end
    end
    a_one_hit_cand :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hit_in_bank));
    a_one_miss_cand :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(miss_in_bank));
  end
`endif

endmodule
