// ard_rdq_fv: SymbiYosys top for ard_rdq at the automotive-x8 shape with RDQ_DEPTH entries.
// The reset is low in the first cycle. Every input is free (the settings too, changed at any
// time) except for the users' rules of the queue's interface (doc/units/queues.rst): the
// arbiter inserts a port read only while o_alloc_ok; the write queue and the scrub unit insert
// an RMW (scrub) read only while o_mnt_rmw_ok (o_mnt_scrub_ok), with that kind; the scheduler
// issues only a pending entry that needs no row reopen; the read return path retires or
// retries only an issued entry, never one entry both ways in one cycle. The properties come
// from ard_rdq_props through the bind in ard_formal_bind.sv. The l_* assertions are lemmas for
// the k-induction (the queue's occupancy counters and entry kinds agree with the checker's
// view of the ports); they name the queue's internal state, so they live here, not in the
// checker that the simulations bind.
module ard_rdq_fv
  import ard_pkg::*;
  import ard_csr_pkg::*;
#(
  parameter int unsigned RDQ_DEPTH = 8,
  localparam cfg_t       CFG       = with_port_cfg(make_cfg(2, 128, 32, 8, 1, RDQ_DEPTH, 8, 8, 8, 16), 4, 4)
) (
  input  logic                                        i_clk,
  input  logic                                        i_rst_n,
  input  sched_cfg_t                                  i_sched,
  output logic                                        o_alloc_ok,
  output logic [CFG.RQ_IDX_W-1:0]                     o_alloc_idx,
  input  logic                                        i_ins_valid,
  input  line_addr_t                                  i_ins_addr,
  input  logic [LINE_ADDR_PAR_W-1:0]                  i_ins_addr_par,
  input  logic [CFG.PORT_W-1:0]                       i_ins_port,
  input  logic [CFG.SLOT_W-1:0]                       i_ins_slot,
  input  logic [AXI_QOS_W-1:0]                        i_ins_qos,
  output logic                                        o_ins_hit,
  output logic                                        o_mnt_rmw_ok,
  output logic                                        o_mnt_scrub_ok,
  input  logic                                        i_mnt_ins_valid,
  input  rd_kind_e                                    i_mnt_ins_kind,
  input  line_addr_t                                  i_mnt_ins_addr,
  input  logic [LINE_ADDR_PAR_W-1:0]                  i_mnt_ins_addr_par,
  input  logic [CFG.WQ_IDX_W-1:0]                     i_mnt_ins_wq_idx,
  output logic [CFG.RDQ_DEPTH-1:0]                    o_valid,
  output line_addr_t [CFG.RDQ_DEPTH-1:0]              o_addr,
  output logic [CFG.RDQ_DEPTH-1:0]                    o_pending,
  output logic [CFG.RDQ_DEPTH-1:0]                    o_retry,
  output logic [CFG.RDQ_DEPTH-1:0]                    o_row_hit,
  output logic [CFG.RDQ_DEPTH-1:0]                    o_open,
  output logic [CFG.RDQ_DEPTH-1:0][CFG.NUM_GBANKS-1:0] o_bank_oh,
  output logic [CFG.RDQ_DEPTH-1:0][AXI_QOS_W-1:0]     o_qos,
  output logic [CFG.RDQ_DEPTH-1:0][CFG.RDQ_DEPTH-1:0] o_older,
  output logic [CFG.RDQ_DEPTH-1:0][CFG.RDQ_DEPTH-1:0] o_same_older,
  output logic [CFG.RDQ_DEPTH-1:0]                    o_starved,
  output logic [CFG.RQ_IDX_W:0]                       o_count,
  input  logic                                        i_issue_valid,
  input  logic [CFG.RQ_IDX_W-1:0]                     i_issue_idx,
  input  logic                                        i_row_open_valid,
  input  logic [GBANK_W-1:0]                          i_row_open_bank,
  input  logic [ROW_W-1:0]                            i_row_open_row,
  input  logic                                        i_row_close_valid,
  input  logic [GBANK_W-1:0]                          i_row_close_bank,
  input  logic                                        i_row_close_all_valid,
  input  logic [MAX_RANKS-1:0]                        i_row_close_all_rank,
  input  logic [CFG.RQ_IDX_W-1:0]                     i_lookup_idx,
  output rd_kind_e                                    o_lookup_kind,
  output logic [CFG.PORT_W-1:0]                       o_lookup_port,
  output logic [CFG.SLOT_W-1:0]                       o_lookup_slot,
  output logic [CFG.WQ_IDX_W-1:0]                     o_lookup_wq_idx,
  output logic [LINE_ADDR_PAR_W-1:0]                  o_lookup_addr_par,
  input  logic                                        i_retire_valid,
  input  logic [CFG.RQ_IDX_W-1:0]                     i_retire_idx,
  input  logic                                        i_retry_valid,
  input  logic [CFG.RQ_IDX_W-1:0]                     i_retry_idx,
  input  logic [CFG.NUM_RANKS-1:0]                    i_wait_pause
);

  logic first_r = 1'b1;  // formal only: set in the initial state

  always_ff @(posedge i_clk) first_r <= 1'b0;

  m_reset_first :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);
  m_port_ins :
  assume property (@(posedge i_clk) !i_ins_valid || o_alloc_ok);
  m_mnt_ins :
  assume property (@(posedge i_clk)
                   !i_mnt_ins_valid || ((i_mnt_ins_kind == RD_KIND_RMW) && o_mnt_rmw_ok) ||
                   ((i_mnt_ins_kind == RD_KIND_SCRUB) && o_mnt_scrub_ok));
  m_issue :
  assume property (@(posedge i_clk)
                   !i_issue_valid || (o_pending[i_issue_idx] && !o_retry[i_issue_idx]));
  m_retire :
  assume property (@(posedge i_clk)
                   !i_retire_valid || (o_valid[i_retire_idx] && !o_pending[i_retire_idx]));
  m_retry :
  assume property (@(posedge i_clk)
                   !i_retry_valid || (o_valid[i_retry_idx] && !o_pending[i_retry_idx] &&
                                      !(i_retire_valid && (i_retire_idx == i_retry_idx))));

  localparam int unsigned N = CFG.RDQ_DEPTH;

  logic [N-1:0] kind_ok;
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      kind_ok[i] = !o_valid[i] ||
                   (((u_dut.kind_r[i] == RD_KIND_RMW) == u_dut.u_rdq_props.rmw_eff[i]) &&
                    ((u_dut.kind_r[i] == RD_KIND_SCRUB) == u_dut.u_rdq_props.scrub_eff[i]));
    end
  end

  l_free_cnt :
  assert property (@(posedge i_clk)
                   !i_rst_n || (int'(u_dut.free_cnt_r) == int'(u_dut.u_rdq_props.free_cnt)));
  l_rmw_cnt :
  assert property (@(posedge i_clk)
                   !i_rst_n || (int'(u_dut.rmw_cnt_r) == int'(u_dut.u_rdq_props.rmw_held)));
  l_scrub_cnt :
  assert property (@(posedge i_clk)
                   !i_rst_n || (int'(u_dut.scrub_cnt_r) == int'(u_dut.u_rdq_props.scrub_held)));
  l_kind :
  assert property (@(posedge i_clk) !i_rst_n || (kind_ok == '1));
  ard_rdq #(
    .CFG(CFG)
  ) u_dut (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_sched              (i_sched),
    .o_alloc_ok           (o_alloc_ok),
    .o_alloc_idx          (o_alloc_idx),
    .i_ins_valid          (i_ins_valid),
    .i_ins_addr           (i_ins_addr),
    .i_ins_addr_par       (i_ins_addr_par),
    .i_ins_port           (i_ins_port),
    .i_ins_slot           (i_ins_slot),
    .i_ins_qos            (i_ins_qos),
    .o_ins_hit            (o_ins_hit),
    .o_mnt_rmw_ok         (o_mnt_rmw_ok),
    .o_mnt_scrub_ok       (o_mnt_scrub_ok),
    .i_mnt_ins_valid      (i_mnt_ins_valid),
    .i_mnt_ins_kind       (i_mnt_ins_kind),
    .i_mnt_ins_addr       (i_mnt_ins_addr),
    .i_mnt_ins_addr_par   (i_mnt_ins_addr_par),
    .i_mnt_ins_wq_idx     (i_mnt_ins_wq_idx),
    .o_valid              (o_valid),
    .o_addr               (o_addr),
    .o_pending            (o_pending),
    .o_retry              (o_retry),
    .o_row_hit            (o_row_hit),
    .o_open               (o_open),
    .o_bank_oh            (o_bank_oh),
    .o_qos                (o_qos),
    .o_older              (o_older),
    .o_same_older         (o_same_older),
    .o_starved            (o_starved),
    .o_count              (o_count),
    .i_issue_valid        (i_issue_valid),
    .i_issue_idx          (i_issue_idx),
    .i_row_open_valid     (i_row_open_valid),
    .i_row_open_bank      (i_row_open_bank),
    .i_row_open_row       (i_row_open_row),
    .i_row_close_valid    (i_row_close_valid),
    .i_row_close_bank     (i_row_close_bank),
    .i_row_close_all_valid(i_row_close_all_valid),
    .i_row_close_all_rank (i_row_close_all_rank),
    .i_lookup_idx         (i_lookup_idx),
    .o_lookup_kind        (o_lookup_kind),
    .o_lookup_port        (o_lookup_port),
    .o_lookup_slot        (o_lookup_slot),
    .o_lookup_wq_idx      (o_lookup_wq_idx),
    .o_lookup_addr_par    (o_lookup_addr_par),
    .i_retire_valid       (i_retire_valid),
    .i_retire_idx         (i_retire_idx),
    .i_retry_valid        (i_retry_valid),
    .i_retry_idx          (i_retry_idx),
    .i_wait_pause         (i_wait_pause)
  );

endmodule
