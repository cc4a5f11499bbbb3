// ard_port_freelist_fv: SymbiYosys top for ard_port_freelist. The reset is low in the first
// cycle; allocations come only while o_avail, and frees only name an allocated index (a shadow
// bitmap of this wrapper), as the free list's users guarantee. The properties come from
// ard_port_freelist_props and ard_sync_fifo_props through the binds in ard_formal_bind.sv.
// The l_* assertions are the lemmas of the k-induction at the shipped sizes: every index is
// exactly once either allocated, never handed out (at or above the initial count) or held in
// the FIFO, and the counters agree; they name the block's internal state, so they live here,
// not in the checker that the simulations bind.
module ard_port_freelist_fv #(
  parameter int unsigned N     = 4,
  parameter int unsigned IDX_W = 2
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_alloc,
  output logic                   o_avail,
  output logic [IDX_W-1:0]       o_idx,
  input  logic                   i_free,
  input  logic [IDX_W-1:0]       i_free_idx,
  output logic [$clog2(N+1)-1:0] o_used
);

  logic         first_r = 1'b1;  // formal only: set in the initial state
  logic [N-1:0] held_r;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (i_free && (int'(i_free_idx) == i)) held_r[i] <= 1'b0;
        if (i_alloc && (int'(o_idx) == i)) held_r[i] <= 1'b1;
      end
    end
  end

  m_reset_first :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);
  m_alloc_avail :
  assume property (@(posedge i_clk) !i_alloc || o_avail);
  m_free_held :
  assume property (@(posedge i_clk)
                   !i_free || ((int'(i_free_idx) < int'(N)) && held_r[i_free_idx]));

  // Lemmas: every FIFO entry (from the read pointer, o_count of them) holds a distinct index
  // that was handed out (below the initial count) and is free; no index at or above the
  // initial count is allocated; the FIFO holds as many entries as there are free handed-out
  // indices. Together: each index is exactly once allocated, not yet handed out or queued.
  localparam int unsigned CNT_W = $clog2(N + 1);
  logic [N-1:0][IDX_W-1:0] slot_idx;  // FIFO entry k, k-th from the read pointer
  logic [N-1:0]            slot_vld;
  logic                    fifo_ok;
  logic                    init_ok;
  always_comb begin
    fifo_ok = 1'b1;
    init_ok = 1'b1;
    for (int unsigned k = 0; k < N; k++) begin
      slot_idx[k] = u_dut.u_fifo.mem_r[(int'(u_dut.u_fifo.rptr_r) + k) % N];
      slot_vld[k] = CNT_W'(k) < u_dut.u_fifo.count_r;
    end
    for (int unsigned k = 0; k < N; k++) begin
      if (slot_vld[k] && ((CNT_W'(slot_idx[k]) >= u_dut.init_cnt_r) || held_r[slot_idx[k]])) begin
        fifo_ok = 1'b0;
      end
      for (int unsigned l = k + 1; l < N; l++) begin
        if (slot_vld[l] && (slot_idx[k] == slot_idx[l])) fifo_ok = 1'b0;
      end
    end
    for (int unsigned i = 0; i < N; i++) begin
      if ((CNT_W'(i) >= u_dut.init_cnt_r) && held_r[i]) init_ok = 1'b0;
    end
  end

  l_init_range :
  assert property (@(posedge i_clk) !i_rst_n || (int'(u_dut.init_cnt_r) <= int'(N)));
  l_fifo :
  assert property (@(posedge i_clk) !i_rst_n || fifo_ok);
  l_init :
  assert property (@(posedge i_clk) !i_rst_n || init_ok);
  l_fifo_count :
  assert property (@(posedge i_clk) !i_rst_n || (u_dut.u_fifo.count_r + CNT_W'($countones(
      held_r
  )) == u_dut.init_cnt_r));
  l_shadow :
  assert property (@(posedge i_clk) !i_rst_n || (u_dut.u_port_freelist_props.alloc_r == held_r));
  l_used :
  assert property (@(posedge i_clk) !i_rst_n || (u_dut.used_r == CNT_W'($countones(held_r))));

  ard_port_freelist #(
    .N    (N),
    .IDX_W(IDX_W)
  ) u_dut (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_alloc   (i_alloc),
    .o_avail   (o_avail),
    .o_idx     (o_idx),
    .i_free    (i_free),
    .i_free_idx(i_free_idx),
    .o_used    (o_used)
  );

endmodule
