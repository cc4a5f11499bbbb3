// ard_sched_bsum: per-bank summary of one queue for the scheduler (combinational).
// Function: for every bank, from the queue view: a pending row hit exists (hit), two or more
// pending row hits exist (hit_two), a starved pending row hit exists (hit_st), a starved
// pending entry needs a new row (row_st: in retry or a miss). Hits are pending entries not in
// retry whose row-hit tag is set. Each summary is one balanced OR tree per bank over the
// entries of that bank (the bank decode of every entry is shared); the two-or-more count is a
// balanced tree of (any, two) pairs, so no summary has a serial chain over the entries.
// Latency: combinational. Handshakes: none.
module ard_sched_bsum
  import ard_pkg::*;
#(
  parameter cfg_t        CFG = CFG_SERVER_RDIMM,
  parameter int unsigned N   = 64
) (
  // Queue view
  input  logic [N-1:0]              i_pending,
  input  logic [N-1:0]              i_retry,
  input  logic [N-1:0]              i_row_hit,
  input  line_addr_t [N-1:0]        i_addr,
  input  logic [N-1:0]              i_starved,
  // Per-bank summaries
  output logic [CFG.NUM_GBANKS-1:0] o_hit,
  output logic [CFG.NUM_GBANKS-1:0] o_hit_two,
  output logic [CFG.NUM_GBANKS-1:0] o_hit_st,
  output logic [CFG.NUM_GBANKS-1:0] o_row_st
);

  localparam int unsigned NB = CFG.NUM_GBANKS;
  localparam int unsigned BIDX_W = $clog2(NB);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_sched_bsum: unsupported configuration");
  end
  if ((N < 2) || ((N & (N - 1)) != 0)) begin : g_n_check
    $error("ard_sched_bsum: N must be a power of two and at least 2");
  end

  logic [N-1:0]          hit_e;
  logic [N-1:0]          hit_st_e;
  logic [N-1:0]          row_st_e;
  logic [NB-1:0][N-1:0]  in_bank;

  // verilator lint_off UNUSEDSIGNAL
  // (rank bits above NUM_RANKS are zero and not decoded)
  function automatic logic [BIDX_W-1:0] bidx(input line_addr_t addr);
    logic [GBANK_W-1:0] gb;
    gb = gbank_of(addr);
    return gb[BIDX_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Two or more bits set: balanced tree of (any, two) pairs.
  function automatic logic two_or_more(input logic [N-1:0] v);
    logic [N-1:0] any_a;
    logic [N-1:0] two_a;
    any_a = v;
    two_a = '0;
    for (int s = 1; s < N; s = s * 2) begin
      for (int k = 0; k + s < N; k = k + 2 * s) begin
        two_a[k] = two_a[k] | two_a[k+s] | (any_a[k] & any_a[k+s]);
        any_a[k] = any_a[k] | any_a[k+s];
      end
    end
    return two_a[0];
  endfunction

  // Entry classes and the bank decode of every entry
  always_comb begin
    for (int i = 0; i < N; i++) begin
      hit_e[i]    = i_pending[i] && !i_retry[i] && i_row_hit[i];
      hit_st_e[i] = hit_e[i] && i_starved[i];
      row_st_e[i] = i_pending[i] && i_starved[i] && (i_retry[i] || !i_row_hit[i]);
      for (int b = 0; b < NB; b++) begin
        in_bank[b][i] = (bidx(i_addr[i]) == BIDX_W'(b));
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      o_hit[b]     = |(hit_e & in_bank[b]);
      o_hit_two[b] = two_or_more(hit_e & in_bank[b]);
      o_hit_st[b]  = |(hit_st_e & in_bank[b]);
      o_row_st[b]  = |(row_st_e & in_bank[b]);
    end
  end

endmodule
