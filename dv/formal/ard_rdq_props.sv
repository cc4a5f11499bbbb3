// ard_rdq_props: reservation accounting of ard_rdq, bound into every instance.
// Function: the checker keeps, from the ports alone, which valid entries hold RMW and scrub
// reads (an entry that turns valid is the port insert's o_alloc_idx or the maintenance
// insert's entry), and from them the reservations left, R = max(0, rsv_rmw - RMW reads held)
// and S likewise for scrub, and the free entries F = N - valid. Properties: inserts land in
// free entries (one each) and only a retire frees one; o_count counts the valid entries;
// with the reservation settings at most N together, whatever their changes under traffic: a
// port read is offered an entry only when F > R + S (ordinary reads never take a reserved
// entry); with the settings also not changed while the queue held an entry: F >= R + S
// (every unused reservation has a free entry), and an RMW (scrub) read is always offered an
// entry while R > 0 (S > 0): a partial write always gets its RMW read. The users' rules
// (insert only when offered, issue a pending entry, retire or retry an issued one) are
// asserted here in simulation and assumed in the proof (dv/formal/ard_rdq_fv.sv). Each property is a clocked assertion of one expression.
// Latency: none; the checker only observes.
module ard_rdq_props
  import ard_pkg::*;
  import ard_csr_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input logic                        i_clk,
  input logic                        i_rst_n,
  // verilator lint_off UNUSEDSIGNAL
  input sched_cfg_t                  i_sched,
  // verilator lint_on UNUSEDSIGNAL
  input logic                        o_alloc_ok,
  input logic [CFG.RQ_IDX_W-1:0]     o_alloc_idx,
  input logic                        i_ins_valid,
  input logic                        o_mnt_rmw_ok,
  input logic                        o_mnt_scrub_ok,
  input logic                        i_mnt_ins_valid,
  input rd_kind_e                    i_mnt_ins_kind,
  input logic [CFG.RDQ_DEPTH-1:0]    o_valid,
  input logic [CFG.RDQ_DEPTH-1:0]    o_pending,
  input logic [CFG.RDQ_DEPTH-1:0]    o_retry,
  input logic [CFG.RQ_IDX_W:0]       o_count,
  input logic                        i_issue_valid,
  input logic [CFG.RQ_IDX_W-1:0]     i_issue_idx,
  input logic                        i_retire_valid,
  input logic [CFG.RQ_IDX_W-1:0]     i_retire_idx,
  input logic                        i_retry_valid,
  input logic [CFG.RQ_IDX_W-1:0]     i_retry_idx
);

  localparam int unsigned N = CFG.RDQ_DEPTH;
  localparam int unsigned IW = CFG.RQ_IDX_W;
  localparam int unsigned CW = IW + 6;  // counts and the sum of two 4-bit settings

  // Last cycle's inserts, retire and valid entries; the kind of each held entry.
  logic          port_ins_r;
  logic [IW-1:0] port_idx_r;
  logic          mnt_ins_r;
  rd_kind_e      mnt_kind_r;
  logic          retire_r;
  logic [IW-1:0] retire_idx_r;
  logic [N-1:0]  valid_q_r;
  logic [N-1:0]  rmw_r;
  logic [N-1:0]  scrub_r;
  logic [7:0]    rsv_q_r;
  logic          rsv_dirty_r;

  logic [N-1:0]  new_vec;     // entries inserted last cycle
  logic [N-1:0]  port_vec;
  logic [N-1:0]  mnt_vec;
  logic [N-1:0]  freed_vec;   // entries freed last cycle
  logic [N-1:0]  retire_vec;
  logic [N-1:0]  rmw_eff;
  logic [N-1:0]  scrub_eff;
  logic [CW-1:0] free_cnt;
  logic [CW-1:0] rmw_held;
  logic [CW-1:0] scrub_held;
  logic [CW-1:0] rmw_left;
  logic [CW-1:0] scrub_left;
  logic          rsv_changed;
  logic          rsv_dirty;
  logic          rsv_fit;     // settings within the queue
  logic          rsv_rule;    // settings within the queue and not changed under traffic

  always_comb begin
    new_vec    = o_valid & ~valid_q_r;
    port_vec   = '0;
    retire_vec = '0;
    port_vec[port_idx_r]     = port_ins_r;
    retire_vec[retire_idx_r] = retire_r;
    mnt_vec    = new_vec & ~port_vec;
    freed_vec  = valid_q_r & ~o_valid;
    for (int unsigned i = 0; i < N; i++) begin
      rmw_eff[i]   = new_vec[i] ? (mnt_vec[i] && (mnt_kind_r == RD_KIND_RMW)) : rmw_r[i];
      scrub_eff[i] = new_vec[i] ? (mnt_vec[i] && (mnt_kind_r == RD_KIND_SCRUB)) : scrub_r[i];
    end
    free_cnt    = CW'(N) - CW'($countones(o_valid));
    rmw_held    = CW'($countones(o_valid & rmw_eff));
    scrub_held  = CW'($countones(o_valid & scrub_eff));
    rmw_left    = (CW'(i_sched.rsv_rmw) > rmw_held) ? CW'(i_sched.rsv_rmw) - rmw_held : '0;
    scrub_left  = (CW'(i_sched.rsv_scrub) > scrub_held) ? CW'(i_sched.rsv_scrub) - scrub_held :
        '0;
    rsv_changed = {i_sched.rsv_rmw, i_sched.rsv_scrub} != rsv_q_r;
    rsv_dirty   = (rsv_dirty_r || rsv_changed) && (o_valid != '0);
    rsv_fit     = (CW'(i_sched.rsv_rmw) + CW'(i_sched.rsv_scrub)) <= CW'(N);
    rsv_rule    = !rsv_dirty && rsv_fit;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_ins_r  <= 1'b0;
      mnt_ins_r   <= 1'b0;
      retire_r    <= 1'b0;
      valid_q_r   <= '0;
      rmw_r       <= '0;
      scrub_r     <= '0;
      rsv_dirty_r <= 1'b0;
    end else begin
      port_ins_r  <= i_ins_valid;
      mnt_ins_r   <= i_mnt_ins_valid;
      retire_r    <= i_retire_valid;
      valid_q_r   <= o_valid;
      rmw_r       <= rmw_eff;
      scrub_r     <= scrub_eff;
      rsv_dirty_r <= rsv_dirty;
    end
    port_idx_r   <= o_alloc_idx;
    mnt_kind_r   <= i_mnt_ins_kind;
    retire_idx_r <= i_retire_idx;
    rsv_q_r      <= {i_sched.rsv_rmw, i_sched.rsv_scrub};
  end

  // Users' rules
  p_port_ins_rule :
  assert property (@(posedge i_clk) !i_rst_n || !i_ins_valid || o_alloc_ok);
  p_mnt_ins_rule :
  assert property (@(posedge i_clk)
                   !i_rst_n || !i_mnt_ins_valid ||
                   ((i_mnt_ins_kind == RD_KIND_RMW) && o_mnt_rmw_ok) ||
                   ((i_mnt_ins_kind == RD_KIND_SCRUB) && o_mnt_scrub_ok));
  p_issue_rule :
  assert property (@(posedge i_clk)
                   !i_rst_n || !i_issue_valid || (o_pending[i_issue_idx] && !o_retry[i_issue_idx]));
  p_retire_rule :
  assert property (@(posedge i_clk)
                   !i_rst_n || !i_retire_valid ||
                   (o_valid[i_retire_idx] && !o_pending[i_retire_idx]));
  p_retry_rule :
  assert property (@(posedge i_clk)
                   !i_rst_n || !i_retry_valid ||
                   (o_valid[i_retry_idx] && !o_pending[i_retry_idx] &&
                    !(i_retire_valid && (i_retire_idx == i_retry_idx))));
  // Entries
  p_alloc_free :
  assert property (@(posedge i_clk) !i_rst_n || !o_alloc_ok || !o_valid[o_alloc_idx]);
  p_ins_land :
  assert property (@(posedge i_clk)
                   !i_rst_n || ((new_vec & port_vec) == port_vec) &&
                   (CW'($countones(
      new_vec
  )) == CW'(port_ins_r) + CW'(mnt_ins_r)));
  p_free_retire :
  assert property (@(posedge i_clk) !i_rst_n || (freed_vec == retire_vec));
  p_count :
  assert property (@(posedge i_clk) !i_rst_n || (CW'(o_count) == CW'($countones(o_valid))));
  p_two_fit :
  assert property (@(posedge i_clk)
                   !i_rst_n || !(o_alloc_ok && (o_mnt_rmw_ok || o_mnt_scrub_ok)) ||
                   (free_cnt >= CW'(2)));
  // Reservations
  p_rsv_kept :
  assert property (@(posedge i_clk) !i_rst_n || !rsv_rule || (free_cnt >= rmw_left + scrub_left));
  p_port_rsv :
  assert property (@(posedge i_clk)
                   !i_rst_n || !rsv_fit || !o_alloc_ok || (free_cnt > rmw_left + scrub_left));
  p_rmw_slot :
  assert property (@(posedge i_clk) !i_rst_n || !rsv_rule || (rmw_left == '0) || o_mnt_rmw_ok);
  p_scrub_slot :
  assert property (@(posedge i_clk) !i_rst_n || !rsv_rule || (scrub_left == '0) || o_mnt_scrub_ok);

endmodule
