// ard_refresh_rank_fv: SymbiYosys top for ard_refresh_rank. The reset is low in the first cycle.
// Every input is free in every cycle (settings, ticks, queue occupancy, software and quiesce
// requests, the mode change's new mode, elapsed intervals and stagger leads) except for the
// rules of ard_refresh that the rank relies on: the maintenance handshake (i_hold only for a
// raised request and kept until the acknowledge, i_ack only for a taken request), the mode
// hold (it rises only after a cycle in which the rank reported o_mode_ready, as ard_refresh
// raises it one cycle after every rank was ready) and the apply (only in the hold, to a mode
// of 1x, 2x or 4x other than the rank's), and the rank enable (populated and the DRAM ready:
// it never falls, and rises outside a mode hold, which starts only once the DRAM is ready).
// The properties come from ard_refresh_rank_props
// through the bind in ard_formal_bind.sv.
module ard_refresh_rank_fv
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_refresh_regs_pkg::*;
(
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  ref_cfg_t         i_cfg,
  input  logic             i_rank_en,
  input  logic [TIM_W-1:0] i_rfc_cyc,
  input  logic [TIM_W-1:0] i_zq_cyc,
  input  logic [TIM_W-1:0] i_zql_cyc,
  input  logic [TIM_W-1:0] i_xsdll_cyc,
  input  logic             i_mode_pend,
  input  logic             i_mode_hold,
  input  logic             i_apply,
  input  logic [1:0]       i_new_shift,
  input  logic             i_apply_tick,
  input  logic [1:0]       i_apply_elapsed,
  input  logic [1:0]       i_lead_old,
  input  logic [1:0]       i_lead_new,
  output logic [1:0]       o_apply_rem,
  input  logic             i_tick,
  input  logic             i_zq_due,
  input  logic             i_sw_ref,
  input  logic             i_sw_zq,
  input  logic             i_ref_unsure,
  input  logic             i_occupied,
  input  logic             i_sr_hold,
  input  logic             i_q_close,
  input  logic             i_q_sr,
  input  logic             i_exit_ok,
  output logic             o_req,
  output cmd_e             o_cmd,
  output logic             o_urgent,
  input  logic             i_hold,
  input  logic             i_ack,
  output logic             o_lp,
  output logic             o_sr,
  output logic             o_wake,
  output logic             o_closed,
  output logic             o_cke,
  output logic             o_post_srx,
  output logic             o_mode_ready,
  output logic [31:0]      o_state_reg,
  output logic [23:0]      o_idle_cnt,
  output logic [31:0]      o_ref_cnt,
  output logic [15:0]      o_busy_cnt,
  output logic [15:0]      o_sr_cnt
);

  logic first_r = 1'b1;  // formal only: set in the initial state
  logic hold_prev_r;
  logic ready_prev_r;
  logic taken_r;  // a request was taken and not yet acknowledged
  logic rank_en_prev_r;

  always_ff @(posedge i_clk) begin
    first_r      <= 1'b0;
    hold_prev_r  <= i_mode_hold;
    ready_prev_r <= o_mode_ready;
    taken_r      <= i_rst_n && o_req && i_hold && !i_ack;
    rank_en_prev_r <= i_rst_n && i_rank_en;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);
  m_hold_req :
  assume property (@(posedge i_clk) !i_hold || o_req);
  m_hold_kept :
  assume property (@(posedge i_clk) !taken_r || i_hold);
  m_ack_taken :
  assume property (@(posedge i_clk) !i_ack || (o_req && i_hold));
  m_mode_hold_rise :
  assume property (@(posedge i_clk) first_r || !i_mode_hold || hold_prev_r || ready_prev_r);
  m_rank_en_kept :
  assume property (@(posedge i_clk) !rank_en_prev_r || i_rank_en || !i_rst_n);
  m_rank_en_rise :
  assume property (@(posedge i_clk) rank_en_prev_r || !i_rank_en || !i_mode_hold);
  m_apply_in_hold :
  assume property (@(posedge i_clk) !i_apply || i_mode_hold);
  m_apply_mode :
  assume property (@(posedge i_clk)
                   !i_apply || ((i_new_shift != 2'd3) && (i_new_shift != u_dut.shift_r)));

  ard_refresh_rank u_dut (.*);

endmodule
