// ard_sched_fv: SymbiYosys top for ard_sched at a small shape (one rank, 4-entry read and write
// queues, make_cfg and with_port_cfg as below). The reset is low in the first cycle. Every input of the scheduler
// (queue views, timing answers, maintenance requests, halt, rank blocks, settings) is an input of
// this wrapper, free in every cycle, connected by name; the only rule assumed is the read return
// path's: a credit returns only for a read command of an earlier cycle whose credit has not
// returned (ard_rdret returns one credit per line it hands off, and a line is captured at the
// earliest one cycle after its RD). The properties come from ard_sched_props through the bind in
// ard_formal_bind.sv. The lemmas (this wrapper's count of reads in flight is the checker's; the
// scheduler's credit count plus the reads in flight is the pool) are the invariant of the
// k-induction; they name internal state, so they live here, not in the checker that the simulations
// bind.
module ard_sched_fv
  import ard_pkg::*;
  import ard_csr_pkg::*;
#(
  parameter int unsigned QDEPTH = 4,
  localparam cfg_t       CFG    = with_port_cfg(make_cfg(1, 128, 32, 8, 1, QDEPTH, QDEPTH, 8, 8, 16), 4, 4)
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  sched_cfg_t                                            i_sched,
  input  tim_cfg_t                                              i_tim,
  input  dfi_cfg_t                                              i_dfi,
  input  logic [CFG.RDQ_DEPTH-1:0]                              i_rq_pending,
  input  logic [CFG.RDQ_DEPTH-1:0]                              i_rq_retry,
  input  logic [CFG.RDQ_DEPTH-1:0]                              i_rq_row_hit,
  input  logic [CFG.RDQ_DEPTH-1:0]                              i_rq_open,
  input  logic [CFG.RDQ_DEPTH-1:0][CFG.NUM_GBANKS-1:0]          i_rq_bank_oh,
  input  line_addr_t [CFG.RDQ_DEPTH-1:0]                        i_rq_addr,
  input  logic [CFG.RDQ_DEPTH-1:0][AXI_QOS_W-1:0]               i_rq_qos,
  input  logic [CFG.RDQ_DEPTH-1:0][CFG.RDQ_DEPTH-1:0]           i_rq_older,
  input  logic [CFG.RDQ_DEPTH-1:0][CFG.RDQ_DEPTH-1:0]           i_rq_same_older,
  input  logic [CFG.RDQ_DEPTH-1:0]                              i_rq_starved,
  input  logic [CFG.RQ_IDX_W:0]                                 i_rq_count,
  input  logic                                                  i_rq_ins_valid,
  input  logic [CFG.RQ_IDX_W-1:0]                               i_rq_ins_idx,
  input  line_addr_t                                            i_rq_ins_addr,
  input  logic                                                  i_rq_ins_hit,
  input  logic [CFG.WRQ_DEPTH-1:0]                              i_wq_pending,
  input  logic [CFG.WRQ_DEPTH-1:0]                              i_wq_row_hit,
  input  logic [CFG.WRQ_DEPTH-1:0]                              i_wq_open,
  input  logic [CFG.WRQ_DEPTH-1:0][CFG.NUM_GBANKS-1:0]          i_wq_bank_oh,
  input  line_addr_t [CFG.WRQ_DEPTH-1:0]                        i_wq_addr,
  input  logic [CFG.WRQ_DEPTH-1:0][AXI_QOS_W-1:0]               i_wq_qos,
  input  logic [CFG.WRQ_DEPTH-1:0][CFG.WRQ_DEPTH-1:0]           i_wq_older,
  input  logic [CFG.WRQ_DEPTH-1:0][CFG.WRQ_DEPTH-1:0]           i_wq_same_older,
  input  logic [CFG.WRQ_DEPTH-1:0]                              i_wq_starved,
  input  logic [CFG.WQ_IDX_W:0]                                 i_wq_count,
  input  phase_ok_t [CFG.NUM_GBANKS-1:0]                        i_act_ok,
  input  phase_ok_t [CFG.NUM_GBANKS-1:0]                        i_pre_ok,
  input  phase_ok_t [CFG.NUM_GBANKS-1:0]                        i_rd_ok,
  input  phase_ok_t [CFG.NUM_GBANKS-1:0]                        i_wr_ok,
  input  phase_ok_t [CFG.NUM_RANKS-1:0][NUM_RANK_CMDS-1:0]      i_rank_ok,
  input  logic [NUM_MNT-1:0]                                    i_mnt_valid,
  input  row_cmd_t [NUM_MNT-1:0]                                i_mnt_cmd,
  input  logic [NUM_MNT-1:0]                                    i_mnt_urgent,
  input  logic [NUM_MNT-1:0]                                    i_mnt_en,
  output logic [NUM_MNT-1:0]                                    o_mnt_ack,
  input  logic                                                  i_halt,
  input  logic [CFG.NUM_RANKS-1:0]                              i_rank_block,
  input  logic                                                  i_rd_credit_return,
  input  logic                                                  i_ph0_busy,
  input  ard_ddr5_tim_pkg::d5_tim_cfg_t                         i_d5_tim,
  output row_cmd_t                                              o_row_cmd,
  output col_cmd_t                                              o_col_cmd,
  output logic                                                  o_rq_issue_valid,
  output logic [CFG.RQ_IDX_W-1:0]                               o_rq_issue_idx,
  output logic                                                  o_wq_issue_valid,
  output logic [CFG.WQ_IDX_W-1:0]                               o_wq_issue_idx,
  output logic                                                  o_row_open_valid,
  output logic [GBANK_W-1:0]                                    o_row_open_bank,
  output logic [ROW_W-1:0]                                      o_row_open_row,
  output logic                                                  o_row_close_valid,
  output logic [GBANK_W-1:0]                                    o_row_close_bank,
  output logic                                                  o_row_close_all_valid,
  output logic [MAX_RANKS-1:0]                                  o_row_close_all_rank,
  output logic                                                  o_row_hit_event,
  output logic                                                  o_admit_hold,
  output logic [CFG.NUM_RANKS-1:0]                              o_wait_pause
);

  logic first_r = 1'b1;  // formal only: set in the initial state
  logic [5:0] flight_r;  // reads issued in earlier cycles whose credit has not returned

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      flight_r <= flight_r + 6'(o_rq_issue_valid) - 6'(i_rd_credit_return);
    end
  end

  m_reset_first :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);
  m_credit_return :
  assume property (@(posedge i_clk) !i_rd_credit_return || (flight_r != '0));

  l_flight :
  assert property (@(posedge i_clk)
                   !i_rst_n || (int'(flight_r) == int'(u_dut.u_sched_props.flight_r)));
  l_credits :
  assert property (@(posedge i_clk)
                   !i_rst_n || (int'(u_dut.credit_r) + int'(flight_r) + int'(o_rq_issue_valid) ==
                                int'(RD_RET_CREDITS)));

  ard_sched #(.CFG(CFG)) u_dut (.*);

endmodule
